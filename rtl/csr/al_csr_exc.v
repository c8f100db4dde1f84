// Exception staging and the 4 KB exception FIFO
//
// Each of al_enc, al_ras and al_dec stages its reports in two slots of 11
// beats, used in turn, so a new report can fill one slot while the last one
// is still being copied out of the other. Complete reports are copied into
// the FIFO in each source's own order, round-robin between sources, and a
// report is dropped when both slots of its source are held at its first beat
// or when the FIFO has no room for the whole report at its turn. The beat
// count and the last tkeep come from the snapshot length in beat 0, so the
// FIFO stays 64 bits wide and framing is rebuilt at its output.
module al_csr_exc (
    clk,
    rst_n,
    enc_exc_valid,
    enc_exc_data,
    enc_exc_keep,
    enc_exc_last,
    ras_exc_valid,
    ras_exc_data,
    ras_exc_keep,
    ras_exc_last,
    dec_exc_valid,
    dec_exc_data,
    dec_exc_keep,
    dec_exc_last,
    m_exc_tdata,
    m_exc_tkeep,
    m_exc_tlast,
    m_exc_tvalid,
    m_exc_tready,
    csr_exc_queued,
    csr_exc_lost
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, only a few are used here
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SOURCES = 3;
  localparam SRC_W = 2;
  localparam SRC_ENC = 2'd0;
  localparam SRC_RAS = 2'd1;
  localparam SRC_DEC = 2'd2;
  localparam SLOTS = 2;
  localparam SLOT_W = 1;
  localparam SLOT_COUNT = SOURCES * SLOTS;
  localparam BEAT_W = 4;
  localparam MAX_BEATS = AL_EXC_HDR_BEATS + AL_EXC_SNAP_BYTES / AL_BEAT_BYTES;
  localparam SNAP_W = 8;
  localparam BYTE_SEL_W = 3;
  localparam LOST_W = 3;
  localparam FIFO_DEPTH = 512;
  localparam FIFO_PTR_W = 9;

  input wire clk;
  input wire rst_n;
  input wire enc_exc_valid;
  input wire [AL_DATA_W-1:0] enc_exc_data;
  input wire [AL_KEEP_W-1:0] enc_exc_keep;
  input wire enc_exc_last;
  input wire ras_exc_valid;
  input wire [AL_DATA_W-1:0] ras_exc_data;
  input wire [AL_KEEP_W-1:0] ras_exc_keep;
  input wire ras_exc_last;
  input wire dec_exc_valid;
  input wire [AL_DATA_W-1:0] dec_exc_data;
  input wire [AL_KEEP_W-1:0] dec_exc_keep;
  input wire dec_exc_last;
  output wire [AL_DATA_W-1:0] m_exc_tdata;
  output wire [AL_KEEP_W-1:0] m_exc_tkeep;
  output wire m_exc_tlast;
  output wire m_exc_tvalid;
  input wire m_exc_tready;
  output wire csr_exc_queued;
  output wire [LOST_W-1:0] csr_exc_lost;

  // Snapshot byte count of beat 0, at most 64
  function [SNAP_W-2:0] snap_bytes;
    input [SNAP_W-1:0] field;
    begin
      if (field > AL_EXC_SNAP_BYTES[SNAP_W-1:0]) begin
        snap_bytes = AL_EXC_SNAP_BYTES[SNAP_W-2:0];
      end else begin
        snap_bytes = field[SNAP_W-2:0];
      end
    end
  endfunction

  // Report length in beats
  function [BEAT_W-1:0] report_beats;
    input [SNAP_W-1:0] field;
    reg [SNAP_W-2:0] snap;
    begin
      snap = snap_bytes(field);
      report_beats = AL_EXC_HDR_BEATS[BEAT_W-1:0] + snap[SNAP_W-2:BYTE_SEL_W]
          + {{(BEAT_W - 1) {1'b0}}, |snap[BYTE_SEL_W-1:0]};
    end
  endfunction

  // tkeep of the last beat, all ones for a whole last beat or a capped count
  function [AL_KEEP_W-1:0] report_keep;
    input [SNAP_W-1:0] field;
    begin
      if ((field > AL_EXC_SNAP_BYTES[SNAP_W-1:0])
          || (field[BYTE_SEL_W-1:0] == {BYTE_SEL_W{1'b0}})) begin
        report_keep = {AL_KEEP_W{1'b1}};
      end else begin
        report_keep = ~({AL_KEEP_W{1'b1}} << field[BYTE_SEL_W-1:0]);
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Framing comes from beat 0, so the source tkeep is not needed
  wire [SOURCES*AL_KEEP_W-1:0] src_keep = {dec_exc_keep, ras_exc_keep, enc_exc_keep};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SOURCES-1:0] src_valid = {dec_exc_valid, ras_exc_valid, enc_exc_valid};
  wire [SOURCES-1:0] src_last = {dec_exc_last, ras_exc_last, enc_exc_last};
  wire [SOURCES*AL_DATA_W-1:0] src_data = {dec_exc_data, ras_exc_data, enc_exc_data};

  // Staging state per source
  reg [SOURCES-1:0] fill_q;
  reg [SOURCES-1:0] skip_q;
  reg [SOURCES*BEAT_W-1:0] count_q;
  reg [SOURCES-1:0] wr_slot_q;
  reg [SOURCES-1:0] rd_slot_q;

  // Slot state, slot s*SLOTS+k is slot k of source s
  reg [SLOT_COUNT-1:0] slot_full_q;
  reg [SLOT_COUNT*BEAT_W-1:0] slot_len_q;
  wire [SLOT_COUNT-1:0] slot_set;
  wire [SLOT_COUNT-1:0] slot_clear;
  wire [AL_DATA_W-1:0] slot_rd_data[0:SLOT_COUNT-1];

  wire [SOURCES-1:0] beat_start;
  wire [SOURCES-1:0] start_lost;
  wire [SOURCES-1:0] stage_accept;
  wire [SOURCES-1:0] beat_store;
  wire [SOURCES-1:0] stage_done;
  wire [SOURCES-1:0] head_ready;
  wire [SOURCES-1:0] head_fits;
  wire [SOURCES*BEAT_W-1:0] head_len;

  // Mover and arbiter
  reg mov_active_q;
  reg [SRC_W-1:0] mov_src_q;
  reg [SLOT_W-1:0] mov_slot_q;
  reg [BEAT_W-1:0] mov_beat_q;
  reg [BEAT_W-1:0] mov_len_q;
  reg [SRC_W-1:0] rr_last_q;

  reg pick_valid;
  reg [SRC_W-1:0] pick;
  wire pick_fits;
  wire mov_last;
  wire mov_free;
  wire take;
  wire grant;
  wire grant_lost;

  wire [FIFO_PTR_W:0] fifo_level;
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [AL_DATA_W-1:0] fifo_out_data;
  wire fifo_out_ready;

  genvar s;
  genvar k;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_src
      localparam [SRC_W-1:0] SRC = s;
      wire [BEAT_W-1:0] count = count_q[s*BEAT_W+:BEAT_W];
      wire [BEAT_W-1:0] store_beat = beat_start[s] ? {BEAT_W{1'b0}} : count;
      wire [BEAT_W-1:0] header_len = report_beats(src_data[s*AL_DATA_W+AL_EXC_SNAP_LSB+:SNAP_W]);
      wire [SLOT_W-1:0] wr_slot = wr_slot_q[s];
      wire [SLOT_W-1:0] rd_slot = rd_slot_q[s];
      wire wr_full = wr_slot ? slot_full_q[s*SLOTS+1] : slot_full_q[s*SLOTS];
      wire rd_full = rd_slot ? slot_full_q[s*SLOTS+1] : slot_full_q[s*SLOTS];
      wire [FIFO_PTR_W:0] fits_limit;

      // Slots fill in turn, and a slot still held stops the next report
      assign beat_start[s] = src_valid[s] && !fill_q[s] && !skip_q[s];
      assign start_lost[s] = beat_start[s] && wr_full;
      assign stage_accept[s] = beat_start[s] && !wr_full;
      assign beat_store[s] = stage_accept[s]
          || (src_valid[s] && fill_q[s] && (count < MAX_BEATS[BEAT_W-1:0]));
      assign stage_done[s] = src_valid[s] && src_last[s] && (fill_q[s] || stage_accept[s]);

      // Oldest report of the source, offered in its completion cycle when no other waits
      assign head_ready[s] = rd_full
          || (src_valid[s] && src_last[s] && fill_q[s] && (wr_slot == rd_slot));
      assign head_len[s*BEAT_W+:BEAT_W] = rd_slot ? slot_len_q[(s*SLOTS+1)*BEAT_W+:BEAT_W]
          : slot_len_q[s*SLOTS*BEAT_W+:BEAT_W];

      // Room for the whole report, counting the beat the mover writes now
      assign fits_limit = FIFO_DEPTH[FIFO_PTR_W:0]
          - {{(FIFO_PTR_W + 1 - BEAT_W) {1'b0}}, head_len[s*BEAT_W+:BEAT_W]}
          - {{FIFO_PTR_W{1'b0}}, mov_active_q};
      assign head_fits[s] = (fifo_level <= fits_limit);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_q[s] <= 1'b0;
          skip_q[s] <= 1'b0;
          count_q[s*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
        end else if (src_valid[s]) begin
          if (start_lost[s]) begin
            skip_q[s] <= !src_last[s];
          end else if (skip_q[s]) begin
            skip_q[s] <= !src_last[s];
          end else begin
            fill_q[s] <= !src_last[s];
            if (beat_start[s]) begin
              count_q[s*BEAT_W+:BEAT_W] <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
            end else if (beat_store[s]) begin
              count_q[s*BEAT_W+:BEAT_W] <= count + 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_slot_q[s] <= 1'b0;
          rd_slot_q[s] <= 1'b0;
        end else begin
          if (stage_done[s]) begin
            wr_slot_q[s] <= !wr_slot_q[s];
          end
          if (take && (pick == SRC)) begin
            rd_slot_q[s] <= !rd_slot_q[s];
          end
        end
      end

      for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
        localparam [SLOT_W-1:0] SLOT = k;
        localparam INDEX = s * SLOTS + k;

        // Staged beats, data only
        reg [AL_DATA_W-1:0] beat_q[0:MAX_BEATS-1];

        wire slot_write = beat_store[s] && (wr_slot == SLOT);

        assign slot_set[INDEX] = stage_done[s] && (wr_slot == SLOT);
        assign slot_clear[INDEX] = (mov_last && (mov_src_q == SRC) && (mov_slot_q == SLOT))
            || (grant_lost && (pick == SRC) && (rd_slot == SLOT));
        assign slot_rd_data[INDEX] = beat_q[mov_beat_q];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            slot_len_q[INDEX*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
          end else if (stage_accept[s] && (wr_slot == SLOT)) begin
            slot_len_q[INDEX*BEAT_W+:BEAT_W] <= header_len;
          end
        end

        always @(posedge clk) begin
          if (slot_write) begin
            beat_q[store_beat] <= src_data[s*AL_DATA_W+:AL_DATA_W];
          end
        end
      end
    end
  endgenerate

  // A slot is held from its report's completion until its copy ends or it is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= {SLOT_COUNT{1'b0}};
    end else begin
      slot_full_q <= (slot_full_q | slot_set) & ~slot_clear;
    end
  end

  // Round-robin pick among waiting sources, starting after the last one taken
  always @(*) begin
    pick_valid = |head_ready;
    pick = SRC_ENC;
    case (rr_last_q)
      SRC_ENC: begin
        if (head_ready[SRC_RAS]) pick = SRC_RAS;
        else if (head_ready[SRC_DEC]) pick = SRC_DEC;
        else pick = SRC_ENC;
      end
      SRC_RAS: begin
        if (head_ready[SRC_DEC]) pick = SRC_DEC;
        else if (head_ready[SRC_ENC]) pick = SRC_ENC;
        else pick = SRC_RAS;
      end
      default: begin
        if (head_ready[SRC_ENC]) pick = SRC_ENC;
        else if (head_ready[SRC_RAS]) pick = SRC_RAS;
        else pick = SRC_DEC;
      end
    endcase
  end

  // The next copy starts in the cycle after the last beat of the current one
  assign pick_fits = head_fits[pick];
  assign mov_last = mov_active_q && (mov_beat_q == mov_len_q - 1'b1);
  assign mov_free = !mov_active_q || mov_last;
  assign take = pick_valid && mov_free;
  assign grant = take && pick_fits;
  assign grant_lost = take && !pick_fits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mov_active_q <= 1'b0;
      mov_src_q <= SRC_ENC;
      mov_slot_q <= {SLOT_W{1'b0}};
      mov_beat_q <= {BEAT_W{1'b0}};
      mov_len_q <= {BEAT_W{1'b0}};
      rr_last_q <= SRC_DEC;
    end else begin
      if (take) begin
        rr_last_q <= pick;
      end
      if (grant) begin
        mov_active_q <= 1'b1;
        mov_src_q <= pick;
        mov_slot_q <= rd_slot_q[pick];
        mov_beat_q <= {BEAT_W{1'b0}};
        mov_len_q <= head_len[pick*BEAT_W+:BEAT_W];
      end else if (mov_last) begin
        mov_active_q <= 1'b0;
      end else if (mov_active_q) begin
        mov_beat_q <= mov_beat_q + 1'b1;
      end
    end
  end

  // Events for the counters and the interrupt
  assign csr_exc_queued = mov_last;
  assign csr_exc_lost = {{(LOST_W - 1) {1'b0}}, start_lost[SRC_ENC]}
      + {{(LOST_W - 1) {1'b0}}, start_lost[SRC_RAS]}
      + {{(LOST_W - 1) {1'b0}}, start_lost[SRC_DEC]}
      + {{(LOST_W - 1) {1'b0}}, grant_lost};

  // Exception FIFO, two 2P 512x32 macros
  /* verilator lint_off UNUSEDSIGNAL */
  // The room check makes every push fit, so in_ready is only checked by assertion
  wire fifo_push_ready = fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  al_fifo_ram #(
      .WIDTH(AL_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wclk(clk),
      .rclk(clk),
      .rst_n(rst_n),
      .in_valid(mov_active_q),
      .in_ready(fifo_in_ready),
      .in_data(slot_rd_data[{mov_src_q, mov_slot_q}]),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .ram_level(fifo_level)
  );

  // Output framing rebuilt from beat 0
  reg [BEAT_W-1:0] out_beat_q;
  reg [BEAT_W-1:0] out_len_q;
  reg [AL_KEEP_W-1:0] out_keep_q;

  wire [BEAT_W-1:0] out_header_len = report_beats(fifo_out_data[AL_EXC_SNAP_LSB+:SNAP_W]);
  wire [AL_KEEP_W-1:0] out_header_keep = report_keep(fifo_out_data[AL_EXC_SNAP_LSB+:SNAP_W]);
  wire out_pop = fifo_out_valid && m_exc_tready;
  wire out_first = (out_beat_q == {BEAT_W{1'b0}});
  wire out_last = !out_first && (out_beat_q == out_len_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= {BEAT_W{1'b0}};
      out_len_q  <= {BEAT_W{1'b0}};
      out_keep_q <= {AL_KEEP_W{1'b0}};
    end else if (out_pop) begin
      if (out_first) begin
        out_beat_q <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
        out_len_q  <= out_header_len;
        out_keep_q <= out_header_keep;
      end else if (out_last) begin
        out_beat_q <= {BEAT_W{1'b0}};
      end else begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  assign fifo_out_ready = m_exc_tready;
  assign m_exc_tvalid = fifo_out_valid;
  assign m_exc_tdata = fifo_out_data;
  assign m_exc_tlast = out_last;
  assign m_exc_tkeep = out_last ? out_keep_q : {AL_KEEP_W{1'b1}};

endmodule
