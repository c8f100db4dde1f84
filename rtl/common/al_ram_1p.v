// Single-port RAM wrapper with one-cycle read latency
//
// The chip select is asserted only in cycles with an access. Read data
// appears in the cycle after the read and holds until the next read. In
// synthesis, arrays above 4,096 bits map onto IHP SG13G2 1P macros placed
// side by side; smaller arrays become flops.
module al_ram_1p #(
    parameter WORDS = 256,
    parameter BITS  = 64,
    parameter ADDR_W = $clog2(WORDS)
) (
    input  wire              clk,
    input  wire              ram_cs,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [  BITS-1:0] ram_wdata,
    output wire [  BITS-1:0] ram_rdata
);

`ifdef SYNTHESIS
  localparam USE_MACRO = (WORDS * BITS) > 4096;
  localparam MACRO_W = (WORDS == 4096) ? 16 :
                       (WORDS == 8192) ? 32 :
                       (WORDS == 256 && BITS == 48) ? 48 :
                       (BITS <= 16) ? 16 :
                       (BITS <= 32 && WORDS != 2048 && WORDS != 64) ? 32 : 64;
  localparam SLICES = (BITS + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = SLICES * MACRO_W;

  generate
    if (USE_MACRO) begin : g_macro
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_pad;
      assign wdata_pad = {{(PAD_W - BITS) {1'b0}}, ram_wdata};
      assign ram_rdata = rdata_pad[BITS-1:0];

      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        wire [MACRO_W-1:0] din;
        wire [MACRO_W-1:0] dout;
        assign din = wdata_pad[slice*MACRO_W+:MACRO_W];
        assign rdata_pad[slice*MACRO_W+:MACRO_W] = dout;
        al_sram_1p_macro #(
            .WORDS  (WORDS),
            .BITS   (MACRO_W),
            .ADDR_W (ADDR_W)
        ) u_macro (
            .clk      (clk),
            .ram_cs   (ram_cs),
            .ram_we   (ram_we),
            .ram_addr (ram_addr),
            .ram_wdata(din),
            .ram_rdata(dout)
        );
      end
    end else begin : g_flops
      reg [BITS-1:0] mem_q[0:WORDS-1];
      reg [BITS-1:0] rdata_q;
      always @(posedge clk) begin
        if (ram_cs && ram_we) begin
          mem_q[ram_addr] <= ram_wdata;
        end
        if (ram_cs && !ram_we) begin
          rdata_q <= mem_q[ram_addr];
        end
      end
      assign ram_rdata = rdata_q;
    end
  endgenerate
`else
  reg [BITS-1:0] mem_q[0:WORDS-1];
  reg [BITS-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_cs && ram_we) begin
      mem_q[ram_addr] <= ram_wdata;
    end
    if (ram_cs && !ram_we) begin
      rdata_q <= mem_q[ram_addr];
    end
  end

  assign ram_rdata = rdata_q;
`endif

endmodule
