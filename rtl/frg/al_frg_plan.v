// The planner turns each header entry into one descriptor per frame. A packet
// that fits the MTU keeps its header untouched, and a larger one is cut into
// fragments of (MTU - 20) & ~7 payload bytes whose headers get their own total
// length, MF, offset and checksum, with DF clear. The entry stays at the FIFO
// head until its last fragment has been planned.
module al_frg_plan (
    clk,
    rst_n,
    frg_hdrq_valid,
    frg_hdrq_hdr,
    frg_hdrq_mtu,
    frg_hdrq_count,
    frg_hdrq_pop,
    frg_plan_valid,
    frg_plan_ready,
    frg_plan_hdr,
    frg_plan_beats,
    frg_plan_last,
    frg_plan_count
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HDR_W = AL_IPV4_HDR_BYTES * 8;
  localparam BEATS_W = AL_LEN_W - 3;

  input wire clk;
  input wire rst_n;
  input wire frg_hdrq_valid;
  input wire [HDR_W-1:0] frg_hdrq_hdr;
  input wire [AL_LEN_W-1:0] frg_hdrq_mtu;
  input wire frg_hdrq_count;
  output wire frg_hdrq_pop;
  output wire frg_plan_valid;
  input wire frg_plan_ready;
  output reg [HDR_W-1:0] frg_plan_hdr;
  output wire [BEATS_W-1:0] frg_plan_beats;
  output wire frg_plan_last;
  output wire frg_plan_count;

  // Header words, numbered by their first byte
  localparam WORD_W = 16;
  localparam SUM_W = WORD_W + 2;
  localparam TOTAL_BYTE = 2;
  localparam FLAGS_BYTE = 6;
  localparam CSUM_BYTE = 10;
  localparam RESERVED_BIT = 15;
  localparam OFFSET_W = 13;
  localparam OFFSET_SHIFT = 3;
  localparam [AL_LEN_W-1:0] HDR_LEN = AL_IPV4_HDR_BYTES;
  localparam [AL_LEN_W-1:0] UNIT_MASK = {{(AL_LEN_W - OFFSET_SHIFT) {1'b1}}, {OFFSET_SHIFT{1'b0}}};

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] PLN_IDLE = 3'd0;
  localparam [STATE_W-1:0] PLN_BASE = 3'd1;
  localparam [STATE_W-1:0] PLN_REM = 3'd2;
  localparam [STATE_W-1:0] PLN_LEN = 3'd3;
  localparam [STATE_W-1:0] PLN_TOTAL = 3'd4;
  localparam [STATE_W-1:0] PLN_SUM = 3'd5;
  localparam [STATE_W-1:0] PLN_PUSH = 3'd6;

  function [WORD_W-1:0] header_word;
    input [HDR_W-1:0] header;
    input integer first_byte;
    begin
      header_word = {header[8*first_byte+:8], header[8*(first_byte+1)+:8]};
    end
  endfunction

  // End-around carry of an 18-bit sum of 16-bit words
  function [WORD_W-1:0] fold;
    input [SUM_W-1:0] sum;
    reg [WORD_W:0] partial;
    begin
      partial = {1'b0, sum[WORD_W-1:0]} + {{(WORD_W - 1) {1'b0}}, sum[SUM_W-1:WORD_W]};
      fold = partial[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, partial[WORD_W]};
    end
  endfunction

  reg  [ STATE_W-1:0] frg_state_q;
  reg  [AL_LEN_W-1:0] frg_esp_len_q;
  reg  [AL_LEN_W-1:0] frg_payload_q;
  reg  [   SUM_W-1:0] frg_base_sum_q;
  reg  [  WORD_W-1:0] frg_base_q;
  reg  [AL_LEN_W-1:0] frg_offset_q;
  reg  [AL_LEN_W-1:0] frg_rem_q;
  reg                 frg_last_q;
  reg  [  WORD_W-1:0] frg_total_q;
  reg  [  WORD_W-1:0] frg_flags_q;
  reg  [   SUM_W-1:0] frg_sum_q;

  wire [  WORD_W-1:0] frg_head_total;
  wire [  WORD_W-1:0] frg_head_flags;
  wire [  WORD_W-1:0] frg_head_csum;
  wire                frg_head_fits;
  wire                frg_pass_whole;
  wire [  WORD_W-1:0] frg_csum;
  wire [  WORD_W-1:0] frg_base_fold;
  wire [AL_LEN_W-1:0] frg_frag_len;
  wire [AL_LEN_W-1:0] frg_mtu_room;

  assign frg_head_total = header_word(frg_hdrq_hdr, TOTAL_BYTE);
  assign frg_head_flags = header_word(frg_hdrq_hdr, FLAGS_BYTE);
  assign frg_head_csum = header_word(frg_hdrq_hdr, CSUM_BYTE);
  assign frg_head_fits = (frg_head_total <= {{(WORD_W - AL_LEN_W) {1'b0}}, frg_hdrq_mtu});
  assign frg_pass_whole = (frg_state_q == PLN_IDLE) && frg_hdrq_valid && frg_head_fits;

  // Descriptor out
  assign frg_plan_valid = frg_pass_whole || (frg_state_q == PLN_PUSH);
  assign frg_plan_beats = frg_payload_q[AL_LEN_W-1:OFFSET_SHIFT];
  assign frg_plan_last = frg_pass_whole || frg_last_q;
  assign frg_plan_count = frg_hdrq_count;
  assign frg_hdrq_pop = frg_plan_valid && frg_plan_ready && frg_plan_last;

  assign frg_csum = ~fold(frg_sum_q);
  assign frg_base_fold = fold(frg_base_sum_q);

  always @(*) begin
    frg_plan_hdr = frg_hdrq_hdr;
    if (!frg_pass_whole) begin
      frg_plan_hdr[8*TOTAL_BYTE+:8] = frg_total_q[15:8];
      frg_plan_hdr[8*(TOTAL_BYTE+1)+:8] = frg_total_q[7:0];
      frg_plan_hdr[8*FLAGS_BYTE+:8] = frg_flags_q[15:8];
      frg_plan_hdr[8*(FLAGS_BYTE+1)+:8] = frg_flags_q[7:0];
      frg_plan_hdr[8*CSUM_BYTE+:8] = frg_csum[15:8];
      frg_plan_hdr[8*(CSUM_BYTE+1)+:8] = frg_csum[7:0];
    end
  end

  assign frg_mtu_room = frg_hdrq_mtu - HDR_LEN;
  assign frg_frag_len = frg_last_q ? frg_rem_q : frg_payload_q;

  // Fragment sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frg_state_q    <= PLN_IDLE;
      frg_esp_len_q  <= {AL_LEN_W{1'b0}};
      frg_payload_q  <= {AL_LEN_W{1'b0}};
      frg_base_sum_q <= {SUM_W{1'b0}};
      frg_base_q     <= {WORD_W{1'b0}};
      frg_offset_q   <= {AL_LEN_W{1'b0}};
      frg_rem_q      <= {AL_LEN_W{1'b0}};
      frg_last_q     <= 1'b0;
      frg_total_q    <= {WORD_W{1'b0}};
      frg_flags_q    <= {WORD_W{1'b0}};
      frg_sum_q      <= {SUM_W{1'b0}};
    end else begin
      case (frg_state_q)
        PLN_IDLE: begin
          if (frg_hdrq_valid && !frg_head_fits) begin
            frg_esp_len_q <= frg_head_total[AL_LEN_W-1:0] - HDR_LEN;
            frg_payload_q <= frg_mtu_room & UNIT_MASK;
            // Take the length and flags words back out of the old checksum
            frg_base_sum_q <= {2'b00, ~frg_head_csum} + {2'b00, ~frg_head_total} +
                {2'b00, ~frg_head_flags};
            frg_state_q <= PLN_BASE;
          end
        end
        PLN_BASE: begin
          frg_base_q   <= frg_base_fold;
          frg_offset_q <= {AL_LEN_W{1'b0}};
          frg_state_q  <= PLN_REM;
        end
        PLN_REM: begin
          frg_rem_q   <= frg_esp_len_q - frg_offset_q;
          frg_state_q <= PLN_LEN;
        end
        PLN_LEN: begin
          frg_last_q  <= (frg_rem_q <= frg_payload_q);
          frg_state_q <= PLN_TOTAL;
        end
        PLN_TOTAL: begin
          frg_total_q <= {{(WORD_W - AL_LEN_W) {1'b0}}, frg_frag_len + HDR_LEN};
          frg_flags_q <= {
            frg_head_flags[RESERVED_BIT],
            1'b0,
            !frg_last_q,
            {(OFFSET_W - BEATS_W) {1'b0}},
            frg_offset_q[AL_LEN_W-1:OFFSET_SHIFT]
          };
          frg_state_q <= PLN_SUM;
        end
        PLN_SUM: begin
          frg_sum_q   <= {2'b00, frg_base_q} + {2'b00, frg_total_q} + {2'b00, frg_flags_q};
          frg_state_q <= PLN_PUSH;
        end
        PLN_PUSH: begin
          if (frg_plan_ready) begin
            frg_offset_q <= frg_offset_q + frg_payload_q;
            frg_state_q  <= frg_last_q ? PLN_IDLE : PLN_REM;
          end
        end
        default: begin
          frg_state_q <= PLN_IDLE;
        end
      endcase
    end
  end

endmodule
