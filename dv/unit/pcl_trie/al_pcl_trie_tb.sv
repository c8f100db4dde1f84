// al_pcl_trie at full size and at four nodes a level, one of them driven at a time
module al_pcl_trie_tb (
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
    tri_hit,
    tri_rule,
    tri_ret_valid,
    tri_ret_entry,
    tri_busy
);

  `include "al_pcl_defs.vh"

  localparam SMALL_NODES = 4;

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
  output logic tri_hit;
  output logic [PCL_RULE_IDX_W-1:0] tri_rule;
  output logic tri_ret_valid;
  output logic [PCL_TRIE_ENTRY_W-1:0] tri_ret_entry;
  output logic tri_busy;

  logic [PCL_KIND_W-1:0] full_kind;
  logic [PCL_KIND_W-1:0] small_kind;

  logic full_hit;
  logic [PCL_RULE_IDX_W-1:0] full_rule;
  logic full_ret_valid;
  logic [PCL_TRIE_ENTRY_W-1:0] full_ret_entry;
  logic full_busy;

  logic small_hit;
  logic [PCL_RULE_IDX_W-1:0] small_rule;
  logic small_ret_valid;
  logic [PCL_TRIE_ENTRY_W-1:0] small_ret_entry;
  logic small_busy;

  // The idle instance sees empty slots
  assign full_kind  = use_small ? PCL_KIND_NONE : iss_kind;
  assign small_kind = use_small ? iss_kind : PCL_KIND_NONE;

  al_pcl_trie u_full (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (full_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .tri_hit      (full_hit),
      .tri_rule     (full_rule),
      .tri_ret_valid(full_ret_valid),
      .tri_ret_entry(full_ret_entry),
      .tri_busy     (full_busy)
  );

  al_pcl_trie #(
      .NODES(SMALL_NODES)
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
      .tri_hit      (small_hit),
      .tri_rule     (small_rule),
      .tri_ret_valid(small_ret_valid),
      .tri_ret_entry(small_ret_entry),
      .tri_busy     (small_busy)
  );

  assign tri_hit = use_small ? small_hit : full_hit;
  assign tri_rule = use_small ? small_rule : full_rule;
  assign tri_ret_valid = use_small ? small_ret_valid : full_ret_valid;
  assign tri_ret_entry = use_small ? small_ret_entry : full_ret_entry;
  assign tri_busy = use_small ? small_busy : full_busy;

endmodule
