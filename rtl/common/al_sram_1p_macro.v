// Selects the IHP SG13G2 single-port macro for one slice of al_ram_1p
module al_sram_1p_macro #(
    parameter WORDS  = 256,
    parameter BITS   = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_cs,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [  BITS-1:0] ram_wdata,
    output wire [  BITS-1:0] ram_rdata
);

  wire [BITS-1:0] zero_bits = {BITS{1'b0}};
  wire [BITS-1:0] all_bits = {BITS{1'b1}};
  wire [ADDR_W-1:0] zero_addr = {ADDR_W{1'b0}};

`define AL_SRAM_1P_PORTS \
      .A_CLK(clk), .A_MEN(ram_cs), .A_WEN(ram_cs & ram_we), .A_REN(ram_cs & ~ram_we), \
      .A_ADDR(ram_addr), .A_DIN(ram_wdata), .A_DLY(1'b1), .A_DOUT(ram_rdata), .A_BM(all_bits), \
      .A_BIST_CLK(1'b0), .A_BIST_EN(1'b0), .A_BIST_MEN(1'b0), .A_BIST_WEN(1'b0), \
      .A_BIST_REN(1'b0), .A_BIST_ADDR(zero_addr), .A_BIST_DIN(zero_bits), .A_BIST_BM(zero_bits)

  generate
    if (WORDS == 64 && BITS == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 256 && BITS == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 256 && BITS == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 256 && BITS == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 256 && BITS == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 512 && BITS == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 512 && BITS == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 512 && BITS == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 1024 && BITS == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 1024 && BITS == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 1024 && BITS == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 2048 && BITS == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else if (WORDS == 4096 && BITS == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (`AL_SRAM_1P_PORTS);
    end else begin : g_unsupported
      // No macro of this shape, so elaboration stops here
      al_sram_shape_not_in_pdk u_missing ();
    end
  endgenerate

`undef AL_SRAM_1P_PORTS

endmodule
