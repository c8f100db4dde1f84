// Retirement order of one keystream queue with four slots
//
// The lanes are replaced by a model that may finish any issued block in any
// cycle after its issue, on either write port. The queue must retire its
// slots in allocation order, each only after it was written and with the
// value written for it, and never hold more than its depth.
// The assertions read the asynchronous reset as a plain condition
/* verilator lint_off SYNCASYNCNET */
module al_fv_gcm_ksq (
    input logic clk,
    input logic rst_n,
    input logic ksq_alloc,
    input logic wr_a_valid,
    input logic [1:0] wr_a_slot,
    input logic [127:0] wr_a_data,
    input logic wr_b_valid,
    input logic [1:0] wr_b_slot,
    input logic [127:0] wr_b_data,
    input logic ksq_retire
);

  localparam int DEPTH = 4;
  localparam int SLOT_W = 2;
  localparam int BLOCK_W = 128;
  localparam logic [SLOT_W:0] FULL = 3'd4;

  logic [SLOT_W-1:0] alloc_slot;
  logic free;
  logic head_valid;
  logic [SLOT_W-1:0] head_slot;
  logic [BLOCK_W-1:0] head_data;
  logic [SLOT_W:0] level;

  al_gcm_ksq #(
      .DEPTH (DEPTH),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ksq_alloc(ksq_alloc),
      .ksq_alloc_slot(alloc_slot),
      .ksq_free(free),
      .ksq_wr_a_valid(wr_a_valid),
      .ksq_wr_a_slot(wr_a_slot),
      .ksq_wr_a_data(wr_a_data),
      .ksq_wr_b_valid(wr_b_valid),
      .ksq_wr_b_slot(wr_b_slot),
      .ksq_wr_b_data(wr_b_data),
      .ksq_head_valid(head_valid),
      .ksq_head_slot(head_slot),
      .ksq_head_data(head_data),
      .ksq_retire(ksq_retire),
      .ksq_level(level)
  );

  // Reset once, in the first cycle
  // The proof starts from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Reference queue
  // order_q holds the slots in allocation order, oldest first.
  logic [SLOT_W-1:0] order_q[DEPTH];
  logic [SLOT_W:0] count_q;
  logic [DEPTH-1:0] issued_q;
  logic [DEPTH-1:0] written_q;
  logic [BLOCK_W-1:0] data_q[DEPTH];
  logic [DEPTH*BLOCK_W-1:0] slot_rows;

  wire [SLOT_W:0] count_next = count_q + (SLOT_W + 1)'(ksq_alloc) - (SLOT_W + 1)'(ksq_retire);

  assign slot_rows = dut.u_peek.rows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      issued_q  <= '0;
      written_q <= '0;
    end else begin
      count_q <= count_next;
      for (int i = 0; i < DEPTH; i++) begin
        if (ksq_retire) begin
          order_q[i] <= (i + 1 < DEPTH) ? order_q[i+1] : order_q[i];
        end
      end
      if (ksq_alloc) begin
        order_q[SLOT_W'(count_q-(SLOT_W+1)'(ksq_retire))] <= alloc_slot;
      end
      issued_q <= (issued_q | (DEPTH'(ksq_alloc) << alloc_slot)) &
          ~(DEPTH'(ksq_retire) << head_slot);
      written_q <= (written_q | (DEPTH'(wr_a_valid) << wr_a_slot) |
          (DEPTH'(wr_b_valid) << wr_b_slot)) & ~(DEPTH'(ksq_retire) << head_slot);
    end
  end

  always @(posedge clk) begin
    if (wr_a_valid) begin
      data_q[wr_a_slot] <= wr_a_data;
    end
    if (wr_b_valid) begin
      data_q[wr_b_slot] <= wr_b_data;
    end
  end

  // Dispatcher and lanes
  // A block is issued only into a free slot, and a lane writes a slot once,
  // in a later cycle than its allocation. The combiner retires only a valid head.
  always @(*) begin
    if (rst_n) begin
      assume (!ksq_alloc || free);
      assume (!wr_a_valid || (issued_q[wr_a_slot] && !written_q[wr_a_slot]));
      assume (!wr_b_valid || (issued_q[wr_b_slot] && !written_q[wr_b_slot]));
      assume (!(wr_a_valid && wr_b_valid) || (wr_a_slot != wr_b_slot));
      assume (!ksq_retire || head_valid);
    end
  end

  // Order, occupancy and data
  always @(posedge clk) begin
    if (rst_n) begin
      a_level : assert (level == count_q);
      a_free : assert (free == (count_q != FULL));
      a_alloc_unused : assert (!ksq_alloc || !issued_q[alloc_slot]);
      a_head_order : assert (count_q == '0 || head_slot == order_q[0]);
      a_head_filled : assert (head_valid == ((count_q != '0) && written_q[order_q[0]]));
      a_head_data : assert (!ksq_retire || head_data == data_q[head_slot]);
    end
  end

  // Helper invariants for the induction
  always @(posedge clk) begin
    if (rst_n) begin
      a_count_bound : assert (count_q <= FULL);
      a_written_issued : assert ((written_q & ~issued_q) == '0);
      a_filled : assert (dut.filled_q == written_q);
      for (int i = 0; i < DEPTH; i++) begin
        assert (i >= count_q || order_q[i] == SLOT_W'(head_slot + i));
        assert (issued_q[SLOT_W'(head_slot+i)] == (i < count_q));
        assert (!written_q[i] || slot_rows[i*BLOCK_W+:BLOCK_W] == data_q[i]);
      end
    end
  end

endmodule

bind al_gcm_ksq al_fv_peek #(
    .WIDTH(AL_BLOCK_W),
    .ROWS (DEPTH)
) u_peek (.rows({slot_data[3], slot_data[2], slot_data[1], slot_data[0]}));
