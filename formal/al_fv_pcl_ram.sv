// Stand-in for the single-port RAM wrapper in the al_pcl ordering proof
//
// The proof is about when each memory is accessed, not about what it holds,
// so nothing is stored. The read output is left undriven on purpose, which
// the solver treats as any value in every cycle, so every walk and every hit
// pattern is covered.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
module al_ram_1p #(
    parameter WORDS  = 256,
    parameter BITS   = 64,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              clk,
    input  wire              ram_cs,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [  BITS-1:0] ram_wdata,
    output wire [  BITS-1:0] ram_rdata
);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
