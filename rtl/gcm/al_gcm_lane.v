// An AES lane takes a counter block with its own copy of the key and runs one
// round per cycle, expanding the key on the fly one round ahead, so every
// round reads its round key from a register. The load expands round key 1,
// and round 1 runs in the cycle after the load. The last round writes a
// separate result register, so the next block can be loaded during that
// round and a block still takes Nr cycles.
module al_gcm_lane #(
    parameter TAG_W = 6
) (
    clk,
    rst_n,
    lane_load,
    lane_key,
    lane_aes256,
    lane_block,
    lane_tag_in,
    lane_hyst,
    lane_force,
    lane_avail,
    lane_busy,
    lane_final,
    lane_en,
    lane_done,
    lane_done_aes256,
    lane_result,
    lane_tag
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lane_load;
  input wire [AL_KEY_W-1:0] lane_key;
  input wire lane_aes256;
  input wire [AL_BLOCK_W-1:0] lane_block;
  input wire [TAG_W-1:0] lane_tag_in;
  input wire [AL_LANE_HYST_W-1:0] lane_hyst;
  input wire lane_force;
  output wire lane_avail;
  output wire lane_busy;
  output wire lane_final;
  output wire lane_en;
  output wire lane_done;
  output wire lane_done_aes256;
  output wire [AL_BLOCK_W-1:0] lane_result;
  output wire [TAG_W-1:0] lane_tag;

  localparam BYTE_W = 8;
  localparam WORD_W = 32;
  localparam BLOCK_BYTES = AL_BLOCK_W / BYTE_W;
  localparam ROUND_W = 4;
  localparam [ROUND_W-1:0] ROUNDS_128 = AL_AES128_ROUNDS;
  localparam [ROUND_W-1:0] ROUNDS_256 = AL_AES256_ROUNDS;
  localparam [ROUND_W-1:0] FIRST_ROUND = 1;
  localparam [BYTE_W-1:0] AES_POLY = 8'h1b;
  localparam [BYTE_W-1:0] RCON_FIRST = 8'h01;

  function [BYTE_W-1:0] xtime;
    input [BYTE_W-1:0] value;
    begin
      xtime = {value[BYTE_W-2:0], 1'b0} ^ (value[BYTE_W-1] ? AES_POLY : {BYTE_W{1'b0}});
    end
  endfunction

  function [WORD_W-1:0] mix_column;
    input [WORD_W-1:0] column;
    reg [BYTE_W-1:0] a0;
    reg [BYTE_W-1:0] a1;
    reg [BYTE_W-1:0] a2;
    reg [BYTE_W-1:0] a3;
    begin
      a0 = column[3*BYTE_W+:BYTE_W];
      a1 = column[2*BYTE_W+:BYTE_W];
      a2 = column[BYTE_W+:BYTE_W];
      a3 = column[0+:BYTE_W];
      mix_column[3*BYTE_W+:BYTE_W] = xtime(a0 ^ a1) ^ a1 ^ a2 ^ a3;
      mix_column[2*BYTE_W+:BYTE_W] = xtime(a1 ^ a2) ^ a0 ^ a2 ^ a3;
      mix_column[BYTE_W+:BYTE_W] = xtime(a2 ^ a3) ^ a0 ^ a1 ^ a3;
      mix_column[0+:BYTE_W] = xtime(a3 ^ a0) ^ a0 ^ a1 ^ a2;
    end
  endfunction

  // Running XOR of the key words from the first, {w0^w1, w0^w1^w2, w0^w1^w2^w3}
  function [3*WORD_W-1:0] prefix_sums;
    input [AL_BLOCK_W-1:0] key;
    reg [WORD_W-1:0] sum1;
    reg [WORD_W-1:0] sum2;
    begin
      sum1 = key[3*WORD_W+:WORD_W] ^ key[2*WORD_W+:WORD_W];
      sum2 = sum1 ^ key[WORD_W+:WORD_W];
      prefix_sums = {sum1, sum2, sum2 ^ key[0+:WORD_W]};
    end
  endfunction

  wire lane_clk;

  reg [AL_BLOCK_W-1:0] state_q;
  reg [AL_BLOCK_W-1:0] key_a_q;
  reg [AL_BLOCK_W-1:0] key_b_q;
  reg [3*WORD_W-1:0] key_sum_q;
  reg [BYTE_W-1:0] rcon_q;
  reg [ROUND_W-1:0] round_q;
  reg aes256_q;
  reg [TAG_W-1:0] tag_q;
  reg running_q;
  reg [AL_BLOCK_W-1:0] result_q;
  reg result_aes256_q;
  reg [TAG_W-1:0] result_tag_q;
  reg done_q;
  reg [AL_LANE_HYST_W-1:0] hold_q;

  wire [ROUND_W-1:0] last_round;
  wire final_round;
  wire [AL_BLOCK_W-1:0] load_key_a;
  wire [AL_BLOCK_W-1:0] load_key_b;

  wire sched_aes256;
  wire [AL_BLOCK_W-1:0] sched_a;
  wire [AL_BLOCK_W-1:0] sched_b;
  wire [BYTE_W-1:0] sched_rcon;
  wire [WORD_W-1:0] sub_word;
  wire rotate;
  wire direct_b;
  wire [WORD_W-1:0] schedule_word;
  wire [3*WORD_W-1:0] sched_sum;
  wire [WORD_W-1:0] key_word0;
  wire [WORD_W-1:0] key_sum1;
  wire [WORD_W-1:0] key_sum2;
  wire [WORD_W-1:0] key_sum3;
  wire [3*WORD_W-1:0] expanded_sum;
  wire [3*WORD_W-1:0] next_sum;
  wire [WORD_W-1:0] word0;
  wire [WORD_W-1:0] word1;
  wire [WORD_W-1:0] word2;
  wire [WORD_W-1:0] word3;
  wire [AL_BLOCK_W-1:0] expanded;

  wire [AL_BLOCK_W-1:0] sub_bytes;
  wire [AL_BLOCK_W-1:0] shift_rows;
  wire [AL_BLOCK_W-1:0] mix_columns;
  wire [AL_BLOCK_W-1:0] round_out;

  // Lane clock
  assign lane_en = lane_load | running_q | done_q | (hold_q != {AL_LANE_HYST_W{1'b0}}) | lane_force;

  al_clk_gate u_clk_gate (
      .clk_in (clk),
      .clk_en (lane_en),
      .test_en(1'b0),
      .clk_out(lane_clk)
  );

  // Round control
  // The dispatcher repeats the upper key half in the lower one for AES-128.
  assign last_round = aes256_q ? ROUNDS_256 : ROUNDS_128;
  assign final_round = (round_q == last_round);
  assign load_key_a = lane_key[AL_KEY_W-1-:AL_BLOCK_W];
  assign load_key_b = lane_key[AL_BLOCK_W-1:0];

  // Key schedule step for the next round
  // key_b holds the key of the running round, and AES-128 keeps key_a equal
  // to it. AES-256 keeps the two previous round keys and takes the low key
  // half unchanged as round key 1. A load starts the step from the issued
  // key, a running lane from its own registers.
  assign sched_aes256 = lane_load ? lane_aes256 : aes256_q;
  assign sched_a = lane_load ? load_key_a : key_a_q;
  assign sched_b = lane_load ? load_key_b : key_b_q;
  assign sched_rcon = lane_load ? RCON_FIRST : rcon_q;
  assign sched_sum = lane_load ? prefix_sums(load_key_a) : key_sum_q;

  genvar k;
  generate
    for (k = 0; k < WORD_W / BYTE_W; k = k + 1) begin : g_key_sbox
      al_gcm_sbox u_sbox (
          .sbox_in (sched_b[k*BYTE_W+:BYTE_W]),
          .sbox_out(sub_word[k*BYTE_W+:BYTE_W])
      );
    end
  endgenerate

  // The next round is odd after round_q is even, and round 1 follows a load
  assign rotate = ~sched_aes256 | (~lane_load & round_q[0]);
  assign direct_b = sched_aes256 & lane_load;
  assign schedule_word = rotate ? ({sub_word[WORD_W-BYTE_W-1:0], sub_word[WORD_W-1-:BYTE_W]} ^
                                   {sched_rcon, {(WORD_W - BYTE_W) {1'b0}}}) : sub_word;

  // Key word sums
  // The running sums of the key_a words are kept in key_sum, so every new
  // key word is one XOR behind the schedule word. Summed in the same cycle,
  // the synthesis shared them with the new words and put a chain of four
  // XORs behind the S-box. The sums of expanded words follow from the old
  // ones, and only the middle one needs the schedule word.
  assign key_word0 = sched_a[3*WORD_W+:WORD_W];
  assign key_sum1 = sched_sum[2*WORD_W+:WORD_W];
  assign key_sum2 = sched_sum[WORD_W+:WORD_W];
  assign key_sum3 = sched_sum[0+:WORD_W];
  assign word0 = key_word0 ^ schedule_word;
  assign word1 = key_sum1 ^ schedule_word;
  assign word2 = key_sum2 ^ schedule_word;
  assign word3 = key_sum3 ^ schedule_word;
  assign expanded = {word0, word1, word2, word3};
  assign expanded_sum = {
    key_word0 ^ key_sum1,
    key_word0 ^ key_sum1 ^ key_sum2 ^ schedule_word,
    key_word0 ^ key_sum1 ^ key_sum2 ^ key_sum3
  };
  assign next_sum = ~sched_aes256 ? expanded_sum : direct_b ? sched_sum : prefix_sums(sched_b);

  // SubBytes and ShiftRows, byte 0 in the top bits
  genvar n;
  generate
    for (n = 0; n < BLOCK_BYTES; n = n + 1) begin : g_state_sbox
      al_gcm_sbox u_sbox (
          .sbox_in (state_q[AL_BLOCK_W-1-n*BYTE_W-:BYTE_W]),
          .sbox_out(sub_bytes[AL_BLOCK_W-1-n*BYTE_W-:BYTE_W])
      );
      assign shift_rows[AL_BLOCK_W-1-n*BYTE_W-:BYTE_W] =
          sub_bytes[AL_BLOCK_W-1-(4*(((n/4)+(n%4))%4)+(n%4))*BYTE_W-:BYTE_W];
    end
  endgenerate

  // MixColumns and AddRoundKey
  genvar c;
  generate
    for (c = 0; c < BLOCK_BYTES / 4; c = c + 1) begin : g_mix
      assign mix_columns[AL_BLOCK_W-1-c*WORD_W-:WORD_W] = mix_column(
          shift_rows[AL_BLOCK_W-1-c*WORD_W-:WORD_W]
      );
    end
  endgenerate

  assign round_out = (final_round ? shift_rows : mix_columns) ^ key_b_q;

  // Round registers
  // The load select sits behind the round logic, so the issue bus and its
  // fan-out never pass through a round. They do pass through one key
  // schedule step, which is far shorter.
  always @(posedge lane_clk) begin
    if (lane_load | running_q) begin
      key_a_q <= sched_aes256 ? (direct_b ? sched_a : sched_b) : expanded;
      key_b_q <= direct_b ? sched_b : expanded;
      key_sum_q <= next_sum;
      rcon_q <= rotate ? xtime(sched_rcon) : sched_rcon;
    end
    if (lane_load) begin
      state_q <= lane_block ^ load_key_a;
      round_q <= FIRST_ROUND;
      tag_q   <= lane_tag_in;
    end else if (running_q) begin
      state_q <= round_out;
      round_q <= round_q + 1'b1;
    end
  end

  // Result registers
  always @(posedge lane_clk) begin
    if (running_q & final_round) begin
      result_q <= round_out;
      result_tag_q <= tag_q;
    end
  end

  // Control
  always @(posedge lane_clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      aes256_q <= 1'b0;
      done_q <= 1'b0;
      result_aes256_q <= 1'b0;
      hold_q <= {AL_LANE_HYST_W{1'b0}};
    end else begin
      running_q <= lane_load | (running_q & ~final_round);
      done_q <= running_q & final_round;
      if (lane_load) begin
        aes256_q <= lane_aes256;
      end
      if (running_q & final_round) begin
        result_aes256_q <= aes256_q;
      end
      if (done_q) begin
        hold_q <= lane_hyst;
      end else if (hold_q != {AL_LANE_HYST_W{1'b0}}) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // Free for a load in the next cycle, which is idle or the last round
  assign lane_avail = ~lane_load & (~running_q | final_round | (round_q == last_round - 1'b1));
  assign lane_busy = running_q;
  assign lane_final = running_q & final_round;
  assign lane_done = done_q;
  assign lane_done_aes256 = result_aes256_q;
  assign lane_result = result_q;
  assign lane_tag = result_tag_q;

endmodule
