// Packets that passed the outer checks are written cut-through into the 8 KB
// whole-packet FIFO, trimmed to their total length, and each packet's end
// (last beat index, keep, short flag, ingress length) goes into a small end
// queue when its stream ends. The read side takes tlast, tkeep and tuser from
// that queue. We hold back the beat that completes the total length until the
// stream's tlast, so the end entry is always queued with the last data beat
// and is visible well before that beat reaches the read side.
module al_ras_whole (
    clk,
    rst_n,
    ras_whl_in_tdata,
    ras_whl_in_tkeep,
    ras_whl_in_tlast,
    ras_whl_in_tvalid,
    ras_whl_in_tready,
    ras_whl_in_total,
    ras_whl_in_ingress,
    ras_whl_tdata,
    ras_whl_tkeep,
    ras_whl_tlast,
    ras_whl_tvalid,
    ras_whl_tuser,
    ras_whl_tready,
    ras_whl_busy
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [AL_DATA_W-1:0] ras_whl_in_tdata;
  input wire [AL_KEEP_W-1:0] ras_whl_in_tkeep;
  input wire ras_whl_in_tlast;
  input wire ras_whl_in_tvalid;
  output wire ras_whl_in_tready;
  input wire [AL_LEN_W-1:0] ras_whl_in_total;
  input wire [AL_LEN_W-1:0] ras_whl_in_ingress;
  output wire [AL_DATA_W-1:0] ras_whl_tdata;
  output wire [AL_KEEP_W-1:0] ras_whl_tkeep;
  output wire ras_whl_tlast;
  output wire ras_whl_tvalid;
  output wire [AL_PKT_USER_W-1:0] ras_whl_tuser;
  input wire ras_whl_tready;
  output wire ras_whl_busy;

  localparam FIFO_DEPTH = 1024;
  localparam FIFO_LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam BEAT_SHIFT = 3;
  localparam BEAT_W = AL_LEN_W - BEAT_SHIFT;
  localparam ENDQ_DEPTH = 16;
  localparam ENDQ_LEVEL_W = $clog2(ENDQ_DEPTH) + 1;
  localparam ENDQ_W = BEAT_W + AL_KEEP_W + 1 + AL_LEN_W;
  localparam [AL_LEN_W-1:0] ONE_BYTE = 1;
  localparam [BEAT_W-1:0] BEAT_SAT = {BEAT_W{1'b1}};
  localparam [AL_KEEP_W-1:0] FULL_KEEP = {AL_KEEP_W{1'b1}};

  // Write side
  reg  [   BEAT_W-1:0] ras_wr_beat_q;
  reg  [AL_DATA_W-1:0] ras_hold_q;
  wire [ AL_LEN_W-1:0] ras_total_m1;
  wire [   BEAT_W-1:0] ras_last_beat;
  wire [AL_KEEP_W-1:0] ras_last_keep;
  wire                 ras_before_last;
  wire                 ras_at_last;
  wire                 ras_cut_short;
  wire                 ras_in_fire;
  wire                 ras_fifo_in_ready;
  wire                 ras_endq_in_ready;
  wire                 ras_fifo_push;
  wire [AL_DATA_W-1:0] ras_fifo_wdata;
  wire                 ras_endq_push;
  wire [   BEAT_W-1:0] ras_end_beat;
  wire [AL_KEEP_W-1:0] ras_end_keep;
  wire                 ras_end_short;
  reg                  ras_in_range_q;

  assign ras_total_m1 = ras_whl_in_total - ONE_BYTE;
  assign ras_last_beat = ras_total_m1[AL_LEN_W-1:BEAT_SHIFT];
  assign ras_last_keep = FULL_KEEP >> (~ras_total_m1[BEAT_SHIFT-1:0]);
  assign ras_before_last = (ras_wr_beat_q < ras_last_beat);
  assign ras_at_last = (ras_wr_beat_q == ras_last_beat);
  assign ras_cut_short = ((ras_whl_in_tkeep & ras_last_keep) != ras_last_keep);

  assign ras_whl_in_tready = ras_fifo_in_ready && ras_endq_in_ready;
  assign ras_in_fire = ras_whl_in_tvalid && ras_whl_in_tready;
  assign ras_fifo_push = ras_in_fire && (ras_before_last || ras_whl_in_tlast);
  assign ras_fifo_wdata = ras_in_range_q ? ras_whl_in_tdata : ras_hold_q;
  assign ras_endq_push = ras_in_fire && ras_whl_in_tlast;

  assign ras_end_beat = (ras_before_last || ras_at_last) ? ras_wr_beat_q : ras_last_beat;
  assign ras_end_short = ras_before_last || (ras_at_last && ras_cut_short);
  assign ras_end_keep = ras_end_short ? ras_whl_in_tkeep : ras_last_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (ras_in_fire) begin
      if (ras_whl_in_tlast) begin
        ras_wr_beat_q <= {BEAT_W{1'b0}};
      end else if (ras_wr_beat_q != BEAT_SAT) begin
        ras_wr_beat_q <= ras_wr_beat_q + 1'b1;
      end
    end
  end

  // Beat index at or below the last beat, kept a cycle ahead. The first beat
  // of a packet is always in range, and the total holds for the rest of it, so
  // the FIFO write data select comes from a flop and not from the length
  // compare, which leaves the wire to the macro most of the cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_in_range_q <= 1'b1;
    end else if (ras_in_fire) begin
      if (ras_whl_in_tlast) begin
        ras_in_range_q <= 1'b1;
      end else if (ras_wr_beat_q != BEAT_SAT) begin
        ras_in_range_q <= ras_before_last;
      end else begin
        ras_in_range_q <= ras_at_last;
      end
    end
  end

  // Beat at the total length, waiting for the stream to end
  always @(posedge clk) begin
    if (ras_in_fire && ras_at_last) begin
      ras_hold_q <= ras_whl_in_tdata;
    end
  end

  // Whole-packet FIFO and end queue
  wire                    ras_fifo_valid;
  wire                    ras_fifo_pop;
  wire [FIFO_LEVEL_W-1:0] ras_fifo_level;
  wire                    ras_fifo_filling;
  wire [ENDQ_LEVEL_W-1:0] ras_endq_level;
  wire                    ras_endq_valid;
  wire                    ras_endq_pop;
  wire [      ENDQ_W-1:0] ras_endq_data;
  wire [      BEAT_W-1:0] ras_endq_beat;
  wire [   AL_KEEP_W-1:0] ras_endq_keep;
  wire                    ras_endq_short;
  wire [    AL_LEN_W-1:0] ras_endq_ingress;

  al_ras_fifo #(
      .WIDTH(AL_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ras_fifo_push),
      .in_ready    (ras_fifo_in_ready),
      .in_data     (ras_fifo_wdata),
      .out_valid   (ras_fifo_valid),
      .out_ready   (ras_fifo_pop),
      .out_data    (ras_whl_tdata),
      .ram_level   (ras_fifo_level),
      .fifo_filling(ras_fifo_filling)
  );

  al_fifo #(
      .WIDTH(ENDQ_W),
      .DEPTH(ENDQ_DEPTH)
  ) u_endq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ras_endq_push),
      .in_ready(ras_endq_in_ready),
      .in_data({ras_whl_in_ingress, ras_end_short, ras_end_keep, ras_end_beat}),
      .out_valid(ras_endq_valid),
      .out_ready(ras_endq_pop),
      .out_data(ras_endq_data),
      .level(ras_endq_level)
  );

  assign {ras_endq_ingress, ras_endq_short, ras_endq_keep, ras_endq_beat} = ras_endq_data;

  // Read side
  reg  [BEAT_W-1:0] ras_rd_beat_q;
  wire              ras_out_fire;

  assign ras_whl_tvalid = ras_fifo_valid;
  assign ras_whl_tlast = ras_endq_valid && (ras_rd_beat_q == ras_endq_beat);
  assign ras_whl_tkeep = ras_whl_tlast ? ras_endq_keep : FULL_KEEP;
  assign ras_whl_tuser = ras_whl_tlast ? {ras_endq_ingress, ras_endq_short} : {AL_PKT_USER_W{1'b0}};
  assign ras_out_fire = ras_whl_tvalid && ras_whl_tready;
  assign ras_fifo_pop = ras_whl_tready;
  assign ras_endq_pop = ras_out_fire && ras_whl_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_rd_beat_q <= {BEAT_W{1'b0}};
    end else if (ras_out_fire) begin
      ras_rd_beat_q <= ras_whl_tlast ? {BEAT_W{1'b0}} : ras_rd_beat_q + 1'b1;
    end
  end

  // Busy while a packet is partly in or anything is stored
  assign ras_whl_busy = (ras_wr_beat_q != {BEAT_W{1'b0}}) || (ras_fifo_level != {FIFO_LEVEL_W{1'b0}}) ||
      ras_fifo_filling || ras_fifo_valid || (ras_endq_level != {ENDQ_LEVEL_W{1'b0}});

endmodule
