// Bound assertions for al_pwr_csr

// The assertions sample the asynchronous reset in disable iff
/* verilator lint_off SYNCASYNCNET */
module al_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic [7:0] pwr_en,
    input logic stats_busy,
    input logic [47:0] stats_hit,
    input logic csr_cmd_pending,
    input logic m_exc_tvalid,
    input logic m_exc_tready,
    input logic [63:0] m_exc_tdata,
    input logic [7:0] m_exc_tkeep,
    input logic m_exc_tlast,
    input logic csr_cmd_valid,
    input logic [1:0] csr_cmd_op,
    input logic csr_cmd_dir,
    input logic [7:0] csr_cmd_index,
    input logic [255:0] csr_cmd_key,
    input logic [31:0] csr_cmd_spi,
    input logic [31:0] csr_cmd_mode,
    input logic [63:0] csr_cmd_seq,
    input logic sad_cmd_done,
    input logic enc_stat_drop_valid,
    input logic [5:0] enc_stat_drop_id,
    input logic enc_stat_note_valid,
    input logic [5:0] enc_stat_note_id,
    input logic ras_stat_drop_valid,
    input logic [5:0] ras_stat_drop_id,
    input logic ras_stat_note_valid,
    input logic [5:0] ras_stat_note_id,
    input logic dec_stat_drop_valid,
    input logic [5:0] dec_stat_drop_id,
    input logic [2:0] exc_valid,
    input logic [2:0] exc_last,
    input logic [23:0] exc_snap,
    input logic fifo_push,
    input logic fifo_push_ready,
    input logic [9:0] fifo_level,
    input logic fifo_ram_ren,
    input logic [2:0] stage_accept,
    input logic [2:0] start_lost,
    input logic [2:0] wr_slot,
    input logic [2:0] rd_slot,
    input logic [5:0] slot_full,
    input logic take,
    input logic grant_lost,
    input logic [1:0] pick,
    input logic mov_last,
    input logic [1:0] mov_src,
    input logic mov_slot,
    input logic [63:0] stat_count[48]
);

  localparam int NUM_STATS = 48;
  localparam int SOURCES = 3;
  localparam int MAX_BEATS = 11;
  localparam int FIFO_DEPTH = 512;
  localparam int SLOTS = 2;
  localparam int PWR_SAD = 3;
  localparam int PWR_STATS = 7;
  localparam logic [11:0] STATS_FIRST = 12'h400;
  localparam logic [11:0] STATS_LAST = 12'h57C;

  // APB protocol
  // An access phase follows a setup phase or a waiting access phase
  property p_access_after_setup;
    @(posedge clk) disable iff (!rst_n) (psel && penable) |-> $past(
        psel && (!penable || !pready)
    );
  endproperty
  a_access_after_setup :
  assert property (p_access_after_setup)
  else $error("penable without a setup phase");

  property p_penable_needs_psel;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_penable_needs_psel :
  assert property (p_penable_needs_psel)
  else $error("penable without psel");

  property p_setup_held;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ));
  endproperty
  a_setup_held :
  assert property (p_setup_held)
  else $error("APB setup not followed by a stable access phase");

  // pready is low only in the first cycle out of reset and in the one wait
  // state of a statistics read, the first live cycle of its access phase
  logic live_q;
  logic stat_waited_q;
  logic [11:0] word_addr;
  logic stat_wait;

  assign word_addr = {paddr[11:2], 2'b00};
  assign stat_wait = live_q && psel && penable && !pwrite && word_addr >= STATS_FIRST &&
      word_addr <= STATS_LAST && !stat_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      stat_waited_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      stat_waited_q <= psel && penable && (stat_waited_q || stat_wait);
    end
  end

  property p_ready;
    @(posedge clk) disable iff (!rst_n) !pready |-> !live_q || stat_wait;
  endproperty
  a_ready :
  assert property (p_ready)
  else $error("pready low outside reset and the statistics wait state");

  property p_stat_wait;
    @(posedge clk) disable iff (!rst_n) stat_wait |-> !pready;
  endproperty
  a_stat_wait :
  assert property (p_stat_wait)
  else $error("statistics read without its wait state");

  property p_error_with_ready;
    @(posedge clk) disable iff (!rst_n) pslverr |-> (psel && penable && pready);
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready)
  else $error("pslverr outside the last cycle of an access");

  // Power control
  a_reset_enables :
  assert property (@(posedge clk) !rst_n |-> pwr_en == 8'hff)
  else $error("a clock enable is low in reset");

  // csr_cmd_valid has no ready, so it only goes out to a running SA store
  a_cmd_sad_running :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cmd_valid |-> pwr_en[PWR_SAD])
  else $error("SA command sent while the SA store clock is stopped");

  a_cmd_wake :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cmd_pending && !csr_cmd_valid |=>
      csr_cmd_valid)
  else $error("pending SA command not sent in the next cycle");

  // An increment in the channel registers or the increment stage always has
  // the statistics clock, so it is added exactly once
  a_stats_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (stats_busy || |stats_hit) |->
      pwr_en[PWR_STATS])
  else $error("statistics increment held while the statistics clock is stopped");

  // One command outstanding, its payload steady until done
  logic cmd_out_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_out_q <= 1'b0;
    else if (csr_cmd_valid) cmd_out_q <= 1'b1;
    else if (sad_cmd_done) cmd_out_q <= 1'b0;
  end

  property p_one_command;
    @(posedge clk) disable iff (!rst_n) csr_cmd_valid |-> !cmd_out_q;
  endproperty
  a_one_command :
  assert property (p_one_command)
  else $error("command sent while one is outstanding");

  property p_done_expected;
    @(posedge clk) disable iff (!rst_n) sad_cmd_done |-> cmd_out_q;
  endproperty
  a_done_expected :
  assert property (p_done_expected)
  else $error("sad_cmd_done without a command");

  property p_cmd_stable;
    @(posedge clk) disable iff (!rst_n)
    ((csr_cmd_valid || cmd_out_q) && !sad_cmd_done) |=> ($stable(
        csr_cmd_op
    ) && $stable(
        csr_cmd_dir
    ) && $stable(
        csr_cmd_index
    ) && $stable(
        csr_cmd_key
    ) && $stable(
        csr_cmd_spi
    ) && $stable(
        csr_cmd_mode
    ) && $stable(
        csr_cmd_seq
    ));
  endproperty
  a_cmd_stable :
  assert property (p_cmd_stable)
  else $error("command payload changed before sad_cmd_done");

  // Exception output handshake
  property p_exc_hold;
    @(posedge clk) disable iff (!rst_n)
    (m_exc_tvalid && !m_exc_tready) |=> (m_exc_tvalid && $stable(
        m_exc_tdata
    ) && $stable(
        m_exc_tkeep
    ) && $stable(
        m_exc_tlast
    ));
  endproperty
  a_exc_hold :
  assert property (p_exc_hold)
  else $error("m_exc beat changed before tready");

  // Exception FIFO never overflows
  property p_fifo_push_fits;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_push_ready;
  endproperty
  a_fifo_push_fits :
  assert property (p_fifo_push_fits)
  else $error("exception FIFO overflow");

  property p_fifo_level;
    @(posedge clk) disable iff (!rst_n) fifo_level <= 10'(FIFO_DEPTH);
  endproperty
  a_fifo_level :
  assert property (p_fifo_level)
  else $error("exception FIFO level out of range");

  // Exception FIFO macros selected only to read a stored entry
  property p_fifo_ram_read;
    @(posedge clk) disable iff (!rst_n) fifo_ram_ren |-> (fifo_level != 10'd0);
  endproperty
  a_fifo_ram_read :
  assert property (p_fifo_ram_read)
  else $error("exception FIFO RAM read with nothing stored");

  // A drop for room happens only with the FIFO close to full
  property p_drop_needs_room;
    @(posedge clk) disable iff (!rst_n) grant_lost |-> (fifo_level > 10'(FIFO_DEPTH - MAX_BEATS - 1));
  endproperty
  a_drop_needs_room :
  assert property (p_drop_needs_room)
  else $error("exception report dropped with room in the FIFO");

  // The mover copies only a held slot
  property p_copy_held;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> slot_full[{
      mov_src, mov_slot
    }];
  endproperty
  a_copy_held :
  assert property (p_copy_held)
  else $error("exception mover copies a free slot");

  // Staging slots, occupancy and per-source order
  for (genvar s = 0; s < SOURCES; s++) begin : g_stage
    logic [1:0] held_q;
    logic [7:0] accept_seq_q;
    logic [7:0] take_seq_q;
    logic [7:0] slot_seq_q[SLOTS];
    logic source_release;
    logic source_take;

    assign source_take = take && (pick == 2'(s));
    assign source_release = (mov_last && (mov_src == 2'(s))) || (grant_lost && (pick == 2'(s)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
        accept_seq_q <= '0;
        take_seq_q <= '0;
      end else begin
        held_q <= held_q + 2'(stage_accept[s]) - 2'(source_release);
        if (stage_accept[s]) accept_seq_q <= accept_seq_q + 8'd1;
        if (source_take) take_seq_q <= take_seq_q + 8'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_accept[s]) slot_seq_q[wr_slot[s]] <= accept_seq_q;
    end

    property p_occupancy;
      @(posedge clk) disable iff (!rst_n) held_q <= 2'd2;
    endproperty
    a_occupancy :
    assert property (p_occupancy)
    else $error("more than two exception reports held for one source");

    property p_lost_when_held;
      @(posedge clk) disable iff (!rst_n) start_lost[s] |-> (held_q == 2'd2);
    endproperty
    a_lost_when_held :
    assert property (p_lost_when_held)
    else $error("exception report lost with a staging slot free");

    property p_full_count;
      @(posedge clk) disable iff (!rst_n) (held_q == 2'd2) |-> (slot_full[s*SLOTS+:SLOTS] != 2'b00);
    endproperty
    a_full_count :
    assert property (p_full_count)
    else $error("two reports held without a complete slot");

    property p_source_order;
      @(posedge clk) disable iff (!rst_n) source_take |-> (slot_seq_q[rd_slot[s]] == take_seq_q);
    endproperty
    a_source_order :
    assert property (p_source_order)
    else $error("exception reports of one source taken out of order");

    property p_take_after_accept;
      @(posedge clk) disable iff (!rst_n) source_take |-> (take_seq_q != accept_seq_q);
    endproperty
    a_take_after_accept :
    assert property (p_take_after_accept)
    else $error("exception report taken before it was staged");
  end

  // Each counter belongs to one unit
  property p_enc_ids;
    @(posedge clk) disable iff (!rst_n)
    (enc_stat_drop_valid |-> (enc_stat_drop_id >= 6'd6 && enc_stat_drop_id <= 6'd12))
    and (enc_stat_note_valid |-> (enc_stat_note_id >= 6'd6 && enc_stat_note_id <= 6'd12));
  endproperty
  a_enc_ids :
  assert property (p_enc_ids)
  else $error("al_enc names a counter it does not own");

  property p_ras_ids;
    @(posedge clk) disable iff (!rst_n)
    (ras_stat_drop_valid |-> (ras_stat_drop_id >= 6'd22 && ras_stat_drop_id <= 6'd33))
    and (ras_stat_note_valid |->
        ((ras_stat_note_id >= 6'd22 && ras_stat_note_id <= 6'd33) || ras_stat_note_id == 6'd47));
  endproperty
  a_ras_ids :
  assert property (p_ras_ids)
  else $error("al_ras names a counter it does not own");

  property p_dec_ids;
    @(posedge clk) disable iff (!rst_n)
    dec_stat_drop_valid |-> (dec_stat_drop_id >= 6'd34 && dec_stat_drop_id <= 6'd44);
  endproperty
  a_dec_ids :
  assert property (p_dec_ids)
  else $error("al_dec names a counter it does not own");

  // Reports carry the beat count that their header announces
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic [3:0] beats_q;
    logic [3:0] expect_q;
    logic [7:0] snap;
    logic [3:0] expect_first;

    assign snap = exc_snap[s*8+:8];
    assign expect_first = 4'd3 + 4'((snap + 8'd7) >> 3);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_q  <= '0;
        expect_q <= '0;
      end else if (exc_valid[s]) begin
        if (beats_q == 4'd0) expect_q <= expect_first;
        beats_q <= exc_last[s] ? 4'd0 : beats_q + 4'd1;
      end
    end

    property p_report_length;
      @(posedge clk) disable iff (!rst_n)
      (exc_valid[s] && exc_last[s]) |->
          ((beats_q == 4'd0) ? (expect_first == 4'd1) : (beats_q + 4'd1 == expect_q));
    endproperty
    a_report_length :
    assert property (p_report_length)
    else $error("exception report length differs from its header");

    property p_snap_range;
      @(posedge clk) disable iff (!rst_n) (exc_valid[s] && beats_q == 4'd0) |-> (snap <= 8'd64);
    endproperty
    a_snap_range :
    assert property (p_snap_range)
    else $error("exception snapshot longer than 64 bytes");

    property p_report_beats;
      @(posedge clk) disable iff (!rst_n) exc_valid[s] |-> (beats_q < 4'(MAX_BEATS));
    endproperty
    a_report_beats :
    assert property (p_report_beats)
    else $error("exception report longer than 11 beats");
  end

  // Counters never decrease, against a copy of the last cycle's value
  for (genvar n = 0; n < NUM_STATS; n++) begin : g_counter
    logic [63:0] value;
    logic [63:0] last_q;
    assign value = stat_count[n];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) last_q <= '0;
      else last_q <= value;
    end

    property p_monotonic;
      @(posedge clk) disable iff (!rst_n) value >= last_q;
    endproperty
    a_monotonic :
    assert property (p_monotonic)
    else $error("counter %0d decreased", n);
  end

endmodule

bind al_pwr_csr al_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .pwr_en(pwr_en),
    .stats_busy(stats_busy),
    .stats_hit(u_stats.hit_s2),
    .csr_cmd_pending(csr_cmd_pending),
    .m_exc_tvalid(m_exc_tvalid),
    .m_exc_tready(m_exc_tready),
    .m_exc_tdata(m_exc_tdata),
    .m_exc_tkeep(m_exc_tkeep),
    .m_exc_tlast(m_exc_tlast),
    .csr_cmd_valid(csr_cmd_valid),
    .csr_cmd_op(csr_cmd_op),
    .csr_cmd_dir(csr_cmd_dir),
    .csr_cmd_index(csr_cmd_index),
    .csr_cmd_key(csr_cmd_key),
    .csr_cmd_spi(csr_cmd_spi),
    .csr_cmd_mode(csr_cmd_mode),
    .csr_cmd_seq(csr_cmd_seq),
    .sad_cmd_done(sad_cmd_done),
    .enc_stat_drop_valid(enc_stat_drop_valid),
    .enc_stat_drop_id(enc_stat_drop_id),
    .enc_stat_note_valid(enc_stat_note_valid),
    .enc_stat_note_id(enc_stat_note_id),
    .ras_stat_drop_valid(ras_stat_drop_valid),
    .ras_stat_drop_id(ras_stat_drop_id),
    .ras_stat_note_valid(ras_stat_note_valid),
    .ras_stat_note_id(ras_stat_note_id),
    .dec_stat_drop_valid(dec_stat_drop_valid),
    .dec_stat_drop_id(dec_stat_drop_id),
    .exc_valid({dec_exc_valid, ras_exc_valid, enc_exc_valid}),
    .exc_last({dec_exc_last, ras_exc_last, enc_exc_last}),
    .exc_snap({dec_exc_data[55:48], ras_exc_data[55:48], enc_exc_data[55:48]}),
    .fifo_push(u_exc.mov_active_q),
    .fifo_push_ready(u_exc.fifo_in_ready),
    .fifo_level(u_exc.fifo_level),
    .fifo_ram_ren(u_exc.u_fifo.issue),
    .stage_accept(u_exc.stage_accept),
    .start_lost(u_exc.start_lost),
    .wr_slot(u_exc.wr_slot_q),
    .rd_slot(u_exc.rd_slot_q),
    .slot_full(u_exc.slot_full_q),
    .take(u_exc.take),
    .grant_lost(u_exc.grant_lost),
    .pick(u_exc.pick),
    .mov_last(u_exc.mov_last),
    .mov_src(u_exc.mov_src_q),
    .mov_slot(u_exc.mov_slot_q),
    .stat_count(u_stats.stat_count_q)
);
