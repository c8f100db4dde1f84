// GHASH with one 128x64 multiplier takes two cycles per block. We split
// A = Y xor X into halves A0 and A1, so A.H = A0.H + A1.(H.x^64), and the
// first step puts A0.H into Z while the second adds A1.(H.x^64) to give the
// new Y. The caller hands in H or H.x^64 with each step. Bit order is that
// of NIST SP 800-38D (bit 0 is the MSB of byte 0).
module al_gcm_ghash (
    clk,
    ghash_op_valid,
    ghash_op_second,
    ghash_op_clear,
    ghash_op_data,
    ghash_element,
    ghash_y_next
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = AL_BLOCK_W / 2;
  localparam WIDE_W = AL_BLOCK_W + HALF_W;

  input wire clk;
  input wire ghash_op_valid;
  input wire ghash_op_second;
  input wire ghash_op_clear;
  input wire [HALF_W-1:0] ghash_op_data;
  input wire [AL_BLOCK_W-1:0] ghash_element;
  output wire [AL_BLOCK_W-1:0] ghash_y_next;

  // Multiply a 64-bit half by a field element
  // The 191-bit carry-less product keeps x^k at bit WIDE_W-1-k. Its low 64
  // bits are the x^128 and higher terms, folded once by x^128 = x^7+x^2+x+1.
  function [AL_BLOCK_W-1:0] mul_half;
    input [HALF_W-1:0] half;
    input [AL_BLOCK_W-1:0] element;
    reg [WIDE_W-1:0] product;
    reg [AL_BLOCK_W-1:0] fold;
    integer i;
    begin
      product = {WIDE_W{1'b0}};
      for (i = 0; i < HALF_W; i = i + 1) begin
        if (half[HALF_W-1-i]) begin
          product = product ^ ({element, {HALF_W{1'b0}}} >> i);
        end
      end
      fold = {product[HALF_W-1:0], {HALF_W{1'b0}}};
      mul_half = product[WIDE_W-1:HALF_W] ^ fold ^ (fold >> 1) ^ (fold >> 2) ^ (fold >> 7);
    end
  endfunction

  reg [AL_BLOCK_W-1:0] y_q;
  reg [AL_BLOCK_W-1:0] z_q;

  wire [AL_BLOCK_W-1:0] y_start;
  wire [HALF_W-1:0] operand;
  wire [AL_BLOCK_W-1:0] product;

  // A cleared step starts a new message from Y = 0
  assign y_start = ghash_op_clear ? {AL_BLOCK_W{1'b0}} : y_q;
  assign operand = ghash_op_data ^ (ghash_op_second ? y_start[HALF_W-1:0] : y_start[AL_BLOCK_W-1:HALF_W]);
  assign product = mul_half(operand, ghash_element);
  assign ghash_y_next = z_q ^ product;

  always @(posedge clk) begin
    if (ghash_op_valid) begin
      if (ghash_op_second) begin
        y_q <= ghash_y_next;
      end else begin
        z_q <= product;
      end
    end
  end

endmodule
