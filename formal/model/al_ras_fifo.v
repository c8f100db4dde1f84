// Counting stand-in for the al_ras FIFO in the page allocator proof
//
// It keeps only the number of entries. Ready, valid, data, level and
// fifo_filling are left undriven on purpose, so the solver picks them in
// every cycle and the proof constrains them to what the FIFO proof guarantees.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
module al_ras_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 256,
    parameter PTR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [  PTR_W:0] ram_level,
    output wire             fifo_filling
);

  reg [PTR_W+1:0] entries_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= {(PTR_W + 2) {1'b0}};
    end else begin
      entries_q <= entries_q + {{(PTR_W + 1) {1'b0}}, push} - {{(PTR_W + 1) {1'b0}}, pop};
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
