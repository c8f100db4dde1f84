// al_pcl_exact at full size and at four rows, one of them driven at a time
module al_pcl_exact_tb (
    clk,
    rst_n,
    use_small,
    iss_kind,
    iss_key,
    iss_addr,
    iss_sa,
    iss_prot,
    iss_loc,
    iss_data,
    exa_hit,
    exa_rule,
    exa_ret_valid,
    exa_ret_match,
    exa_ret_free,
    exa_ret_row0,
    exa_ret_row1,
    exa_ret_entry,
    exa_busy
);

  `include "al_pcl_defs.vh"

  localparam SMALL_ROWS = 4;
  localparam MEMS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;

  input logic clk;
  input logic rst_n;
  input logic use_small;
  input logic [PCL_KIND_W-1:0] iss_kind;
  input logic [PCL_KEY_W-1:0] iss_key;
  input logic [PCL_ADDR_W-1:0] iss_addr;
  input logic [PCL_SA_W-1:0] iss_sa;
  input logic iss_prot;
  input logic [PCL_LOC_W-1:0] iss_loc;
  input logic [PCL_TOK_DATA_W-1:0] iss_data;
  output logic exa_hit;
  output logic [PCL_RULE_IDX_W-1:0] exa_rule;
  output logic exa_ret_valid;
  output logic [MEMS-1:0] exa_ret_match;
  output logic [MEMS-1:0] exa_ret_free;
  output logic [PCL_EXACT_ROW_W-1:0] exa_ret_row0;
  output logic [PCL_EXACT_ROW_W-1:0] exa_ret_row1;
  output logic [PCL_EXACT_ENTRY_W-1:0] exa_ret_entry;
  output logic exa_busy;

  logic [PCL_KIND_W-1:0] full_kind;
  logic [PCL_KIND_W-1:0] small_kind;

  logic full_hit;
  logic [PCL_RULE_IDX_W-1:0] full_rule;
  logic full_ret_valid;
  logic [MEMS-1:0] full_ret_match;
  logic [MEMS-1:0] full_ret_free;
  logic [PCL_EXACT_ROW_W-1:0] full_ret_row0;
  logic [PCL_EXACT_ROW_W-1:0] full_ret_row1;
  logic [PCL_EXACT_ENTRY_W-1:0] full_ret_entry;
  logic full_busy;

  logic small_hit;
  logic [PCL_RULE_IDX_W-1:0] small_rule;
  logic small_ret_valid;
  logic [MEMS-1:0] small_ret_match;
  logic [MEMS-1:0] small_ret_free;
  logic [PCL_EXACT_ROW_W-1:0] small_ret_row0;
  logic [PCL_EXACT_ROW_W-1:0] small_ret_row1;
  logic [PCL_EXACT_ENTRY_W-1:0] small_ret_entry;
  logic small_busy;

  // The idle instance sees empty slots
  assign full_kind  = use_small ? PCL_KIND_NONE : iss_kind;
  assign small_kind = use_small ? iss_kind : PCL_KIND_NONE;

  al_pcl_exact u_full (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (full_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .exa_hit      (full_hit),
      .exa_rule     (full_rule),
      .exa_ret_valid(full_ret_valid),
      .exa_ret_match(full_ret_match),
      .exa_ret_free (full_ret_free),
      .exa_ret_row0 (full_ret_row0),
      .exa_ret_row1 (full_ret_row1),
      .exa_ret_entry(full_ret_entry),
      .exa_busy     (full_busy)
  );

  al_pcl_exact #(
      .ROWS(SMALL_ROWS)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (small_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .exa_hit      (small_hit),
      .exa_rule     (small_rule),
      .exa_ret_valid(small_ret_valid),
      .exa_ret_match(small_ret_match),
      .exa_ret_free (small_ret_free),
      .exa_ret_row0 (small_ret_row0),
      .exa_ret_row1 (small_ret_row1),
      .exa_ret_entry(small_ret_entry),
      .exa_busy     (small_busy)
  );

  assign exa_hit = use_small ? small_hit : full_hit;
  assign exa_rule = use_small ? small_rule : full_rule;
  assign exa_ret_valid = use_small ? small_ret_valid : full_ret_valid;
  assign exa_ret_match = use_small ? small_ret_match : full_ret_match;
  assign exa_ret_free = use_small ? small_ret_free : full_ret_free;
  assign exa_ret_row0 = use_small ? small_ret_row0 : full_ret_row0;
  assign exa_ret_row1 = use_small ? small_ret_row1 : full_ret_row1;
  assign exa_ret_entry = use_small ? small_ret_entry : full_ret_entry;
  assign exa_busy = use_small ? small_busy : full_busy;

endmodule
