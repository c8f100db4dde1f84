// Clock-enable probe for the power tests, bound to the registers unit
module al_pcl_tb_probe (
    input logic clk,
    input logic csr_clk_en
);
  import "DPI-C" function void pcl_tb_clk_en(input bit enabled);

  // The gated clock has an edge at the end of every cycle with the enable high
  always @(posedge clk) pcl_tb_clk_en(csr_clk_en);
endmodule

bind al_pcl_csr al_pcl_tb_probe u_pcl_tb_probe (
    .clk(clk),
    .csr_clk_en(csr_clk_en)
);
