// Issue register at the head of the al_pcl lookup pipeline
//
// A key from the parser always takes the slot, and a command token from
// al_pcl_csr takes it only in a cycle without a key. The unit also holds
// ADDR_SEL, which an ADDR_SEL token changes, and picks the prefix address of
// every key as it is issued, so each key carries the setting of its place in
// the token order.
module al_pcl_issue (
    clk,
    rst_n,
    par_key_valid,
    par_key,
    par_key_sa,
    par_key_prot,
    csr_tok_valid,
    csr_tok_kind,
    csr_tok_loc,
    csr_tok_data,
    iss_tok_ready,
    iss_kind,
    iss_key,
    iss_addr,
    iss_sa,
    iss_prot,
    iss_loc,
    iss_data,
    iss_addr_sel,
    iss_busy
);

  `include "al_pcl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire par_key_valid;
  input wire [PCL_KEY_W-1:0] par_key;
  input wire [PCL_SA_W-1:0] par_key_sa;
  input wire par_key_prot;
  input wire csr_tok_valid;
  input wire [PCL_KIND_W-1:0] csr_tok_kind;
  input wire [PCL_LOC_W-1:0] csr_tok_loc;
  input wire [PCL_TOK_DATA_W-1:0] csr_tok_data;
  output wire iss_tok_ready;
  output reg [PCL_KIND_W-1:0] iss_kind;
  output reg [PCL_KEY_W-1:0] iss_key;
  output reg [PCL_ADDR_W-1:0] iss_addr;
  output reg [PCL_SA_W-1:0] iss_sa;
  output reg iss_prot;
  output reg [PCL_LOC_W-1:0] iss_loc;
  output reg [PCL_TOK_DATA_W-1:0] iss_data;
  output reg iss_addr_sel;
  output wire iss_busy;

  wire tok_take = csr_tok_valid && !par_key_valid;
  wire [PCL_KEY_W-1:0] tok_key = csr_tok_data[PCL_XENT_KEY_LSB+:PCL_KEY_W];
  wire [PCL_ADDR_W-1:0] key_addr = iss_addr_sel ? par_key[PCL_KEY_DST_LSB+:PCL_ADDR_W] :
      par_key[PCL_KEY_SRC_LSB+:PCL_ADDR_W];

  assign iss_tok_ready = tok_take;

  // Slot kind and ADDR_SEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_kind <= PCL_KIND_NONE;
      iss_addr_sel <= 1'b0;
    end else begin
      if (par_key_valid) begin
        iss_kind <= PCL_KIND_KEY;
      end else if (tok_take) begin
        iss_kind <= csr_tok_kind;
      end else begin
        iss_kind <= PCL_KIND_NONE;
      end

      if (tok_take && csr_tok_kind == PCL_KIND_ADDR_SEL) begin
        iss_addr_sel <= csr_tok_data[0];
      end
    end
  end

  // Key fields
  always @(posedge clk) begin
    if (par_key_valid) begin
      iss_key  <= par_key;
      iss_addr <= key_addr;
      iss_sa   <= par_key_sa;
      iss_prot <= par_key_prot;
    end else if (tok_take) begin
      iss_key <= tok_key;
    end
  end

  // Token fields
  always @(posedge clk) begin
    if (tok_take) begin
      iss_loc  <= csr_tok_loc;
      iss_data <= csr_tok_data;
    end
  end

  // Slot held, for the clock enable
  // A write command is done as soon as its token is taken, so nothing else
  // keeps the clock running while the token sits here. The flag comes from
  // iss_kind alone to keep it off every input port.
  assign iss_busy = iss_kind != PCL_KIND_NONE;

endmodule
