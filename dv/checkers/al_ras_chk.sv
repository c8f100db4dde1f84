// Bound assertions for al_ras

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
module al_ras_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] s_black_tdata,
    input logic [ 7:0] s_black_tkeep,
    input logic        s_black_tlast,
    input logic        s_black_tvalid,
    input logic        s_black_tready,
    input logic        csr_init_done,
    input logic [63:0] ras_pkt_tdata,
    input logic [ 7:0] ras_pkt_tkeep,
    input logic        ras_pkt_tlast,
    input logic        ras_pkt_tvalid,
    input logic [14:0] ras_pkt_tuser,
    input logic        dec_pkt_tready,
    input logic        ras_stat_rx_valid,
    input logic        ras_stat_drop_valid,
    input logic        ras_exc_valid,
    input logic        ras_exc_last,
    input logic [ 3:0] beatq_level,
    input logic [ 3:0] verdq_level,
    input logic        verdq_push,
    input logic        verdq_in_ready,
    input logic        prs_fire,
    input logic        prs_tlast,
    input logic [10:0] fifo_level,
    input logic        fifo_push,
    input logic        fifo_in_ready,
    input logic        endq_pop,
    input logic        endq_valid,
    input logic [ 4:0] endq_level,
    input logic        endq_push,
    input logic        endq_in_ready,
    input logic [ 1:0] outq_level
);

  localparam int ExcBeatsMax = 3 + 8;

  function automatic int keep_bytes(input logic [7:0] keep);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(keep[i]);
    return count;
  endfunction

  // Handshakes
  property p_stable_black;
    @(posedge clk) disable iff (!rst_n)
    s_black_tvalid && !s_black_tready |=> s_black_tvalid && $stable(
        s_black_tdata
    ) && $stable(
        s_black_tkeep
    ) && $stable(
        s_black_tlast
    );
  endproperty
  a_stable_black :
  assert property (p_stable_black);

  property p_stable_pkt;
    @(posedge clk) disable iff (!rst_n)
    ras_pkt_tvalid && !dec_pkt_tready |=> ras_pkt_tvalid && $stable(
        ras_pkt_tdata
    ) && $stable(
        ras_pkt_tkeep
    ) && $stable(
        ras_pkt_tlast
    ) && $stable(
        ras_pkt_tuser
    );
  endproperty
  a_stable_pkt :
  assert property (p_stable_pkt);

  a_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_init_done |-> !s_black_tready);
  a_pkt_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_pkt_tvalid && !ras_pkt_tlast |-> ras_pkt_tkeep == 8'hff && ras_pkt_tuser == '0);
  a_drop_counted_rx :
  assert property (@(posedge clk) disable iff (!rst_n) ras_stat_drop_valid |-> ras_stat_rx_valid);

  // Queues never overflow or underflow
  a_beatq_level :
  assert property (@(posedge clk) disable iff (!rst_n) beatq_level <= 4'd8);
  a_verdq_level :
  assert property (@(posedge clk) disable iff (!rst_n) verdq_level <= 4'd8);
  a_verdq_push :
  assert property (@(posedge clk) disable iff (!rst_n) verdq_push |-> verdq_in_ready);
  a_verdict_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_fire && prs_tlast |-> verdq_level != 4'd0);
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= 11'd1024);
  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);
  a_endq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) endq_pop |-> endq_valid);
  a_endq_level :
  assert property (@(posedge clk) disable iff (!rst_n) endq_level <= 5'd16);
  a_endq_push :
  assert property (@(posedge clk) disable iff (!rst_n) endq_push |-> endq_in_ready);
  a_outq_level :
  assert property (@(posedge clk) disable iff (!rst_n) outq_level <= 2'd2);

  // Every packet out is at most its total length, and short exactly when less
  int          pkt_bytes_q;
  int          exc_beats_q;
  logic [15:0] pkt_total_q;
  int          pkt_total;
  int          pkt_length;

  always_comb begin
    pkt_total  = (pkt_bytes_q == 0) ? int'({ras_pkt_tdata[23:16], ras_pkt_tdata[31:24]}) :
        int'(pkt_total_q);
    pkt_length = pkt_bytes_q + keep_bytes(ras_pkt_tkeep);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_bytes_q <= 0;
      pkt_total_q <= '0;
      exc_beats_q <= 0;
    end else begin
      if (ras_pkt_tvalid && dec_pkt_tready) begin
        if (pkt_bytes_q == 0) begin
          pkt_total_q <= {ras_pkt_tdata[23:16], ras_pkt_tdata[31:24]};
        end
        if (ras_pkt_tlast) begin
          a_pkt_total :
          assert (pkt_length <= pkt_total)
          else $error("packet longer than its total length");
          a_pkt_short :
          assert (ras_pkt_tuser[0] == (pkt_length < pkt_total))
          else $error("short flag does not match the packet length");
          pkt_bytes_q <= 0;
        end else begin
          pkt_bytes_q <= pkt_bytes_q + 8;
        end
      end

      if (ras_exc_valid) begin
        a_exc_length :
        assert (exc_beats_q < ExcBeatsMax)
        else $error("exception report too long");
        exc_beats_q <= ras_exc_last ? 0 : exc_beats_q + 1;
      end
    end
  end

endmodule

bind al_ras al_ras_chk u_ras_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_black_tdata(s_black_tdata),
    .s_black_tkeep(s_black_tkeep),
    .s_black_tlast(s_black_tlast),
    .s_black_tvalid(s_black_tvalid),
    .s_black_tready(s_black_tready),
    .csr_init_done(csr_init_done),
    .ras_pkt_tdata(ras_pkt_tdata),
    .ras_pkt_tkeep(ras_pkt_tkeep),
    .ras_pkt_tlast(ras_pkt_tlast),
    .ras_pkt_tvalid(ras_pkt_tvalid),
    .ras_pkt_tuser(ras_pkt_tuser),
    .dec_pkt_tready(dec_pkt_tready),
    .ras_stat_rx_valid(ras_stat_rx_valid),
    .ras_stat_drop_valid(ras_stat_drop_valid),
    .ras_exc_valid(ras_exc_valid),
    .ras_exc_last(ras_exc_last),
    .beatq_level(u_parse.ras_beatq_level),
    .verdq_level(u_parse.ras_verdq_level),
    .verdq_push(u_parse.ras_dec_s2),
    .verdq_in_ready(u_parse.ras_verdq_in_ready),
    .prs_fire(ras_prs_fire),
    .prs_tlast(ras_prs_tlast),
    .fifo_level(u_whole.ras_fifo_level),
    .fifo_push(u_whole.ras_fifo_push),
    .fifo_in_ready(u_whole.ras_fifo_in_ready),
    .endq_pop(u_whole.ras_endq_pop),
    .endq_valid(u_whole.ras_endq_valid),
    .endq_level(u_whole.ras_endq_level),
    .endq_push(u_whole.ras_endq_push),
    .endq_in_ready(u_whole.ras_endq_in_ready),
    .outq_level(u_merge.ras_outq_level)
);
