// The keystream queue of one direction hands finished blocks to the combiner
// in issue order. The dispatcher allocates the tail slot at issue, the slot
// index travels with the block as its tag, and the lane writes its result
// into that slot, as in the Transaction Sorter of the CESNET thesis on a TX
// DMA module for 100 Gb/s PCIe (section 5.4). The head retires only once it
// is filled, so lanes may finish in any order.
module al_gcm_ksq #(
    parameter DEPTH  = 16,
    parameter SLOT_W = 4
) (
    clk,
    rst_n,
    ksq_alloc,
    ksq_alloc_slot,
    ksq_free,
    ksq_wr_a_valid,
    ksq_wr_a_slot,
    ksq_wr_a_data,
    ksq_wr_b_valid,
    ksq_wr_b_slot,
    ksq_wr_b_data,
    ksq_head_valid,
    ksq_head_slot,
    ksq_head_data,
    ksq_retire,
    ksq_level
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ksq_alloc;
  output wire [SLOT_W-1:0] ksq_alloc_slot;
  output wire ksq_free;
  input wire ksq_wr_a_valid;
  input wire [SLOT_W-1:0] ksq_wr_a_slot;
  input wire [AL_BLOCK_W-1:0] ksq_wr_a_data;
  input wire ksq_wr_b_valid;
  input wire [SLOT_W-1:0] ksq_wr_b_slot;
  input wire [AL_BLOCK_W-1:0] ksq_wr_b_data;
  output wire ksq_head_valid;
  output wire [SLOT_W-1:0] ksq_head_slot;
  output wire [AL_BLOCK_W-1:0] ksq_head_data;
  input wire ksq_retire;
  output wire [SLOT_W:0] ksq_level;

  reg [AL_BLOCK_W-1:0] slot_data[0:DEPTH-1];
  reg [DEPTH-1:0] filled_q;
  reg [SLOT_W:0] head_q;
  reg [SLOT_W:0] tail_q;

  wire [DEPTH-1:0] hit_a;
  wire [DEPTH-1:0] hit_b;
  wire [DEPTH-1:0] head_onehot;

  // Slot decode
  // At most one AES-128 and one AES-256 block finish in a cycle, so two
  // write ports are enough.
  genvar s;
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_slot
      assign hit_a[s] = ksq_wr_a_valid & (ksq_wr_a_slot == s);
      assign hit_b[s] = ksq_wr_b_valid & (ksq_wr_b_slot == s);
      assign head_onehot[s] = (head_q[SLOT_W-1:0] == s);

      always @(posedge clk) begin
        if (hit_a[s]) begin
          slot_data[s] <= ksq_wr_a_data;
        end else if (hit_b[s]) begin
          slot_data[s] <= ksq_wr_b_data;
        end
      end
    end
  endgenerate

  // Pointers and filled flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= {(SLOT_W + 1) {1'b0}};
      tail_q   <= {(SLOT_W + 1) {1'b0}};
      filled_q <= {DEPTH{1'b0}};
    end else begin
      if (ksq_alloc) begin
        tail_q <= tail_q + 1'b1;
      end
      if (ksq_retire) begin
        head_q <= head_q + 1'b1;
      end
      filled_q <= (filled_q | hit_a | hit_b) & ~(head_onehot &{DEPTH{ksq_retire}});
    end
  end

  assign ksq_level = tail_q - head_q;
  assign ksq_free = (ksq_level != DEPTH[SLOT_W:0]);
  assign ksq_alloc_slot = tail_q[SLOT_W-1:0];
  assign ksq_head_slot = head_q[SLOT_W-1:0];
  assign ksq_head_valid = |(filled_q & head_onehot);
  assign ksq_head_data = slot_data[head_q[SLOT_W-1:0]];

endmodule
