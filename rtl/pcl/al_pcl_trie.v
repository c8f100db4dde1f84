// Prefix trie of al_pcl, seven levels of one RAM each
//
// A key walks all seven levels in lockstep, three cycles a level, reading a
// level only where the level above gave it a child and keeping the rule of
// the deepest entry that has one. Every walk takes the same time, so results
// leave in issue order PCL_LAT_LOOKUP cycles after issue. TREAD and
// TWRITE tokens ride the same pipeline and touch only their own level, in
// the cycle a key issued with them would read it.
module al_pcl_trie (
    clk,
    rst_n,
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

  parameter NODES = PCL_TRIE_NODES;

  localparam LEVELS = PCL_TRIE_LEVELS;
  localparam NODE_W = $clog2(NODES);
  localparam NODE_ADDR_W = NODE_W + PCL_TRIE_STRIDE;
  localparam NODE_WORDS = NODES * (1 << PCL_TRIE_STRIDE);
  localparam ROOT_ADDR_W = $clog2(PCL_TRIE_L0_ENTRIES);
  localparam REST_W = PCL_ADDR_W - ROOT_ADDR_W;
  localparam ENTRY_W = PCL_TRIE_ENTRY_W;
  localparam RULE_W = PCL_RULE_IDX_W;
  localparam LEVEL_W = PCL_TRIE_LEVEL_W;
  localparam INDEX_W = PCL_TRIE_INDEX_W;
  localparam WALK_CYCLES = 1 + 3 * LEVELS;

  input wire clk;
  input wire rst_n;
  input wire [PCL_KIND_W-1:0] iss_kind;
  // Only the prefix address, the location and the entry bits matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCL_KEY_W-1:0] iss_key;
  input wire [PCL_ADDR_W-1:0] iss_addr;
  input wire [PCL_SA_W-1:0] iss_sa;
  input wire iss_prot;
  input wire [PCL_LOC_W-1:0] iss_loc;
  input wire [PCL_TOK_DATA_W-1:0] iss_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg tri_hit;
  output reg [RULE_W-1:0] tri_rule;
  output reg tri_ret_valid;
  output reg [ENTRY_W-1:0] tri_ret_entry;
  output wire tri_busy;

  // Links between levels, link n feeding level n. The walk ends at level 6,
  // so the next-level access fields of the last link go nowhere.
  wire link_key[0:LEVELS];
  wire link_read[0:LEVELS];
  /* verilator lint_off UNUSEDSIGNAL */
  wire link_write[0:LEVELS];
  wire link_access[0:LEVELS];
  wire [NODE_ADDR_W-1:0] link_ram_addr[1:LEVELS];
  wire [REST_W-1:0] link_addr[0:LEVELS];
  wire [LEVEL_W-1:0] link_loc_level[0:LEVELS];
  wire [INDEX_W-1:0] link_loc_index[0:LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire link_rule_valid[0:LEVELS];
  wire [RULE_W-1:0] link_rule[0:LEVELS];
  wire [ENTRY_W-1:0] link_data[0:LEVELS];
  wire [LEVELS-1:0] level_busy;

  reg slot_out_q;

  // Elaboration stops here if the shared latency does not match the walk
  generate
    if (WALK_CYCLES != PCL_LAT_LOOKUP) begin : g_latency_mismatch
      al_pcl_trie_latency_mismatch u_missing ();
    end
  endgenerate

  // Issue slot decode
  wire slot_key = iss_kind == PCL_KIND_KEY;
  wire slot_read = iss_kind == PCL_KIND_TREAD;
  wire slot_write = iss_kind == PCL_KIND_TWRITE;
  wire [LEVEL_W-1:0] loc_level = iss_loc[PCL_LOC_LEVEL_LSB+:LEVEL_W];
  wire [INDEX_W-1:0] loc_index = iss_loc[PCL_LOC_INDEX_LSB+:INDEX_W];
  wire root_token = (slot_read || slot_write) && loc_level == {LEVEL_W{1'b0}};
  wire [ROOT_ADDR_W-1:0] root_ram_addr = root_token ? loc_index[ROOT_ADDR_W-1:0] :
      iss_addr[PCL_ADDR_W-1-:ROOT_ADDR_W];

  assign link_key[0] = slot_key;
  assign link_read[0] = slot_read;
  assign link_write[0] = slot_write;
  assign link_access[0] = slot_key || root_token;
  assign link_addr[0] = iss_addr[REST_W-1:0];
  assign link_rule_valid[0] = 1'b0;
  assign link_rule[0] = {RULE_W{1'b0}};
  assign link_loc_level[0] = loc_level;
  assign link_loc_index[0] = loc_index;
  assign link_data[0] = iss_data[ENTRY_W-1:0];

  // Level 0, indexed by the top address byte
  al_pcl_trie_level #(
      .LEVEL(0),
      .WORDS(PCL_TRIE_L0_ENTRIES),
      .NODES(NODES)
  ) u_level0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .up_key         (link_key[0]),
      .up_read        (link_read[0]),
      .up_write       (link_write[0]),
      .up_access      (link_access[0]),
      .up_ram_addr    (root_ram_addr),
      .up_addr        (link_addr[0]),
      .up_rule_valid  (link_rule_valid[0]),
      .up_rule        (link_rule[0]),
      .up_loc_level   (link_loc_level[0]),
      .up_loc_index   (link_loc_index[0]),
      .up_data        (link_data[0]),
      .down_key       (link_key[1]),
      .down_read      (link_read[1]),
      .down_write     (link_write[1]),
      .down_access    (link_access[1]),
      .down_ram_addr  (link_ram_addr[1]),
      .down_addr      (link_addr[1]),
      .down_rule_valid(link_rule_valid[1]),
      .down_rule      (link_rule[1]),
      .down_loc_level (link_loc_level[1]),
      .down_loc_index (link_loc_index[1]),
      .down_data      (link_data[1]),
      .lvl_busy       (level_busy[0])
  );

  // Levels 1 to 6, indexed by node and nibble
  genvar level;
  generate
    for (level = 1; level < LEVELS; level = level + 1) begin : g_level
      al_pcl_trie_level #(
          .LEVEL(level),
          .WORDS(NODE_WORDS),
          .NODES(NODES)
      ) u_level (
          .clk            (clk),
          .rst_n          (rst_n),
          .up_key         (link_key[level]),
          .up_read        (link_read[level]),
          .up_write       (link_write[level]),
          .up_access      (link_access[level]),
          .up_ram_addr    (link_ram_addr[level]),
          .up_addr        (link_addr[level]),
          .up_rule_valid  (link_rule_valid[level]),
          .up_rule        (link_rule[level]),
          .up_loc_level   (link_loc_level[level]),
          .up_loc_index   (link_loc_index[level]),
          .up_data        (link_data[level]),
          .down_key       (link_key[level+1]),
          .down_read      (link_read[level+1]),
          .down_write     (link_write[level+1]),
          .down_access    (link_access[level+1]),
          .down_ram_addr  (link_ram_addr[level+1]),
          .down_addr      (link_addr[level+1]),
          .down_rule_valid(link_rule_valid[level+1]),
          .down_rule      (link_rule[level+1]),
          .down_loc_level (link_loc_level[level+1]),
          .down_loc_index (link_loc_index[level+1]),
          .down_data      (link_data[level+1]),
          .lvl_busy       (level_busy[level])
      );
    end
  endgenerate

  // Results, zero outside key slots
  wire walk_key = link_key[LEVELS];
  wire walk_hit = walk_key && link_rule_valid[LEVELS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tri_hit       <= 1'b0;
      tri_rule      <= {RULE_W{1'b0}};
      tri_ret_valid <= 1'b0;
      slot_out_q    <= 1'b0;
    end else begin
      tri_hit       <= walk_hit;
      tri_rule      <= walk_hit ? link_rule[LEVELS] : {RULE_W{1'b0}};
      tri_ret_valid <= link_read[LEVELS];
      slot_out_q    <= walk_key || link_read[LEVELS] || link_write[LEVELS];
    end
  end

  // TREAD return
  always @(posedge clk) begin
    if (link_read[LEVELS]) begin
      tri_ret_entry <= link_data[LEVELS];
    end
  end

  // Flops only, because the issue register counts in iss_busy
  assign tri_busy = |level_busy || slot_out_q;

endmodule
