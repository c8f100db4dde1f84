// Clock gate wrapper, the only source of gated clocks
module al_clk_gate (
    input  wire clk_in,
    input  wire clk_en,
    input  wire test_en,
    output wire clk_out
);

`ifdef SYNTHESIS
  sg13g2_lgcp_1 u_cell (
      .CLK (clk_in),
      .GATE(clk_en | test_en),
      .GCLK(clk_out)
  );
`else
  reg enable_latched;

  // Latch is transparent while the clock is low, the standard glitch-free gate
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk_in) begin
      enable_latched = clk_en | test_en;
    end
  end

  /* verilator lint_on LATCH */

  assign clk_out = clk_in & enable_latched;
`endif

endmodule
