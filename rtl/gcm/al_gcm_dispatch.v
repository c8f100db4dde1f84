// The dispatcher issues at most one block per cycle to the lowest-numbered
// lane that will be free in the next cycle. H requests go first, then the two
// directions alternate when both have work, and one direction gets every slot
// while the other is idle. A direction is served only while its keystream
// queue has a free slot.
module al_gcm_dispatch #(
    parameter LANES  = 8,
    parameter SLOT_W = 4,
    parameter TAG_W  = 6,
    parameter CTR_W  = 11
) (
    clk,
    rst_n,
    disp_active,
    disp_out_valid,
    disp_out_key,
    disp_out_aes256,
    disp_out_salt,
    disp_out_iv,
    disp_out_last_ctr,
    disp_out_advance,
    disp_out_free,
    disp_out_slot,
    disp_out_alloc,
    disp_in_valid,
    disp_in_key,
    disp_in_aes256,
    disp_in_salt,
    disp_in_iv,
    disp_in_last_ctr,
    disp_in_advance,
    disp_in_free,
    disp_in_slot,
    disp_in_alloc,
    sad_h_valid,
    sad_h_key,
    sad_h_aes256,
    gcm_h_ready,
    disp_lane_avail,
    disp_issue_valid,
    disp_issue_lane,
    disp_issue_key,
    disp_issue_aes256,
    disp_issue_block,
    disp_issue_tag
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SALT_W = 32;
  localparam IV_W = 64;
  localparam COUNTER_W = 32;
  localparam [CTR_W-1:0] CTR_J0 = 1;

  // An AES-128 key goes out with its upper half repeated in the lower half,
  // so a lane starts its key schedule from the lower half without a select
  // on the key size.
  function [AL_KEY_W-1:0] issue_key;
    input [AL_KEY_W-1:0] key;
    input aes256;
    begin
      issue_key = {
        key[AL_KEY_W-1-:AL_BLOCK_W], aes256 ? key[AL_BLOCK_W-1:0] : key[AL_KEY_W-1-:AL_BLOCK_W]
      };
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire disp_active;
  input wire disp_out_valid;
  input wire [AL_KEY_W-1:0] disp_out_key;
  input wire disp_out_aes256;
  input wire [SALT_W-1:0] disp_out_salt;
  input wire [IV_W-1:0] disp_out_iv;
  input wire [CTR_W-1:0] disp_out_last_ctr;
  output wire disp_out_advance;
  input wire disp_out_free;
  input wire [SLOT_W-1:0] disp_out_slot;
  output wire disp_out_alloc;
  input wire disp_in_valid;
  input wire [AL_KEY_W-1:0] disp_in_key;
  input wire disp_in_aes256;
  input wire [SALT_W-1:0] disp_in_salt;
  input wire [IV_W-1:0] disp_in_iv;
  input wire [CTR_W-1:0] disp_in_last_ctr;
  output wire disp_in_advance;
  input wire disp_in_free;
  input wire [SLOT_W-1:0] disp_in_slot;
  output wire disp_in_alloc;
  input wire sad_h_valid;
  input wire [AL_KEY_W-1:0] sad_h_key;
  input wire sad_h_aes256;
  output wire gcm_h_ready;
  input wire [LANES-1:0] disp_lane_avail;
  output reg disp_issue_valid;
  output reg [LANES-1:0] disp_issue_lane;
  output reg [AL_KEY_W-1:0] disp_issue_key;
  output reg disp_issue_aes256;
  output reg [AL_BLOCK_W-1:0] disp_issue_block;
  output reg [TAG_W-1:0] disp_issue_tag;

  reg [CTR_W-1:0] out_ctr_q;
  reg [CTR_W-1:0] in_ctr_q;
  reg last_in_q;

  wire lane_free;
  wire [LANES-1:0] lane_pick;
  wire out_work;
  wire in_work;
  wire issue_h;
  wire issue_out;
  wire issue_in;
  wire issue;
  wire out_last;
  wire in_last;

  // Lowest free lane
  assign lane_free = disp_active & (|disp_lane_avail);
  assign lane_pick = disp_lane_avail & (~disp_lane_avail + 1'b1);

  // Arbitration
  assign out_work = disp_out_valid & disp_out_free;
  assign in_work = disp_in_valid & disp_in_free;
  assign issue_h = lane_free & sad_h_valid;
  assign issue_out = lane_free & ~sad_h_valid & out_work & (~in_work | last_in_q);
  assign issue_in = lane_free & ~sad_h_valid & in_work & (~out_work | ~last_in_q);
  assign issue = issue_h | issue_out | issue_in;
  assign gcm_h_ready = lane_free;

  // The payload follows the arbitration in every cycle with work, whether a
  // lane is free or not, so the lane availability chain ends at the valid and
  // lane bits. A lane takes the payload only with its load bit.
  wire pick_out;
  wire pick_any;
  assign pick_out = ~sad_h_valid & out_work & (~in_work | last_in_q);
  assign pick_any = sad_h_valid | out_work | in_work;

  // Counter walk
  assign out_last = (out_ctr_q == disp_out_last_ctr);
  assign in_last = (in_ctr_q == disp_in_last_ctr);
  assign disp_out_advance = issue_out & out_last;
  assign disp_in_advance = issue_in & in_last;
  assign disp_out_alloc = issue_out;
  assign disp_in_alloc = issue_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ctr_q <= CTR_J0;
      in_ctr_q  <= CTR_J0;
      last_in_q <= 1'b0;
    end else begin
      if (issue_out) begin
        out_ctr_q <= out_last ? CTR_J0 : out_ctr_q + 1'b1;
        last_in_q <= 1'b0;
      end
      if (issue_in) begin
        in_ctr_q  <= in_last ? CTR_J0 : in_ctr_q + 1'b1;
        last_in_q <= 1'b1;
      end
    end
  end

  // Issue register toward the lanes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_issue_valid <= 1'b0;
      disp_issue_lane  <= {LANES{1'b0}};
    end else begin
      disp_issue_valid <= issue;
      disp_issue_lane  <= issue ? lane_pick : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (pick_any) begin
      if (sad_h_valid) begin
        disp_issue_key <= issue_key(sad_h_key, sad_h_aes256);
        disp_issue_aes256 <= sad_h_aes256;
        disp_issue_block <= {AL_BLOCK_W{1'b0}};
        disp_issue_tag <= {1'b1, 1'b0, {SLOT_W{1'b0}}};
      end else if (pick_out) begin
        disp_issue_key <= issue_key(disp_out_key, disp_out_aes256);
        disp_issue_aes256 <= disp_out_aes256;
        disp_issue_block <= {disp_out_salt, disp_out_iv, {(COUNTER_W - CTR_W) {1'b0}}, out_ctr_q};
        disp_issue_tag <= {1'b0, AL_DIR_OUT, disp_out_slot};
      end else begin
        disp_issue_key <= issue_key(disp_in_key, disp_in_aes256);
        disp_issue_aes256 <= disp_in_aes256;
        disp_issue_block <= {disp_in_salt, disp_in_iv, {(COUNTER_W - CTR_W) {1'b0}}, in_ctr_q};
        disp_issue_tag <= {1'b0, AL_DIR_IN, disp_in_slot};
      end
    end
  end

endmodule
