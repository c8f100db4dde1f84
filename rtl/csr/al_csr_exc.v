// Exception staging and the 4 KB exception FIFO
//
// Each of al_enc, al_ras and al_dec gets one staging buffer of 11 beats.
// A complete report waits there until a round-robin arbiter either copies
// it into the FIFO, when the FIFO has room for the whole report, or drops
// it. The beat count and the last tkeep come from the snapshot length in
// beat 0, so the FIFO stays 64 bits wide and framing is rebuilt at its
// output.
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
  reg [SOURCES-1:0] full_q;
  reg [SOURCES*BEAT_W-1:0] count_q;
  reg [SOURCES*BEAT_W-1:0] len_q;

  // Staged beats, addressed by source and beat, data only
  reg [AL_DATA_W-1:0] stage_q[0:(1<<(SRC_W+BEAT_W))-1];

  wire [SOURCES-1:0] beat_start;
  wire [SOURCES-1:0] beat_store;
  wire [SOURCES-1:0] start_lost;
  wire [SOURCES-1:0] stage_done;

  // Mover and arbiter
  reg mov_active_q;
  reg [SRC_W-1:0] mov_src_q;
  reg [BEAT_W-1:0] mov_beat_q;
  reg [BEAT_W-1:0] mov_len_q;
  reg [SRC_W-1:0] rr_last_q;

  wire [FIFO_PTR_W:0] fifo_level;
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [AL_DATA_W-1:0] fifo_out_data;
  wire fifo_out_ready;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_src
      localparam [SRC_W-1:0] SRC = s;
      wire [BEAT_W-1:0] count = count_q[s*BEAT_W+:BEAT_W];
      wire [BEAT_W-1:0] header_len = report_beats(src_data[s*AL_DATA_W+AL_EXC_SNAP_LSB+:SNAP_W]);

      assign beat_start[s] = src_valid[s] && !fill_q[s] && !skip_q[s];
      assign start_lost[s] = beat_start[s] && full_q[s];
      assign beat_store[s] = src_valid[s] && ((beat_start[s] && !full_q[s])
          || (fill_q[s] && (count < MAX_BEATS[BEAT_W-1:0])));
      assign stage_done[s] = src_valid[s] && src_last[s] && (fill_q[s] || (beat_start[s] && !full_q[s]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_q[s] <= 1'b0;
          skip_q[s] <= 1'b0;
          count_q[s*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
          len_q[s*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
        end else if (src_valid[s]) begin
          if (start_lost[s]) begin
            skip_q[s] <= !src_last[s];
          end else if (skip_q[s]) begin
            skip_q[s] <= !src_last[s];
          end else begin
            fill_q[s] <= !src_last[s];
            if (beat_start[s]) begin
              count_q[s*BEAT_W+:BEAT_W] <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
              len_q[s*BEAT_W+:BEAT_W]   <= header_len;
            end else if (beat_store[s]) begin
              count_q[s*BEAT_W+:BEAT_W] <= count + 1'b1;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (beat_store[s]) begin
          stage_q[{SRC, beat_start[s]?{BEAT_W{1'b0}} : count}] <= src_data[s*AL_DATA_W+:AL_DATA_W];
        end
      end
    end
  endgenerate

  // Round-robin pick among complete reports, starting after the last grant
  wire [SOURCES-1:0] waiting = full_q & ~({SOURCES{mov_active_q}});
  reg pick_valid;
  reg [SRC_W-1:0] pick;

  always @(*) begin
    pick_valid = |waiting;
    pick = SRC_ENC;
    case (rr_last_q)
      SRC_ENC: begin
        if (waiting[SRC_RAS]) pick = SRC_RAS;
        else if (waiting[SRC_DEC]) pick = SRC_DEC;
        else pick = SRC_ENC;
      end
      SRC_RAS: begin
        if (waiting[SRC_DEC]) pick = SRC_DEC;
        else if (waiting[SRC_ENC]) pick = SRC_ENC;
        else pick = SRC_RAS;
      end
      default: begin
        if (waiting[SRC_ENC]) pick = SRC_ENC;
        else if (waiting[SRC_RAS]) pick = SRC_RAS;
        else pick = SRC_DEC;
      end
    endcase
  end

  wire [BEAT_W-1:0] pick_len = len_q[pick*BEAT_W+:BEAT_W];
  wire [FIFO_PTR_W:0] fifo_free = FIFO_DEPTH[FIFO_PTR_W:0] - fifo_level;
  wire pick_fits = (fifo_free >= {{(FIFO_PTR_W + 1 - BEAT_W) {1'b0}}, pick_len});
  wire grant = pick_valid && pick_fits;
  wire grant_lost = pick_valid && !pick_fits;
  wire mov_last = mov_active_q && (mov_beat_q == mov_len_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mov_active_q <= 1'b0;
      mov_src_q <= SRC_ENC;
      mov_beat_q <= {BEAT_W{1'b0}};
      mov_len_q <= {BEAT_W{1'b0}};
      rr_last_q <= SRC_DEC;
    end else begin
      if (pick_valid) begin
        rr_last_q <= pick;
      end
      if (grant) begin
        mov_active_q <= 1'b1;
        mov_src_q <= pick;
        mov_beat_q <= {BEAT_W{1'b0}};
        mov_len_q <= pick_len;
      end else if (mov_last) begin
        mov_active_q <= 1'b0;
      end else if (mov_active_q) begin
        mov_beat_q <= mov_beat_q + 1'b1;
      end
    end
  end

  // A staged report is released when its copy ends or when it is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= {SOURCES{1'b0}};
    end else begin
      full_q <= (full_q | stage_done)
          & ~(mov_last ? ({{(SOURCES - 1) {1'b0}}, 1'b1} << mov_src_q) : {SOURCES{1'b0}})
          & ~(grant_lost ? ({{(SOURCES - 1) {1'b0}}, 1'b1} << pick) : {SOURCES{1'b0}});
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
      .in_data(stage_q[{mov_src_q, mov_beat_q}]),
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
