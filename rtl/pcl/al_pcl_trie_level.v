// One level of the al_pcl prefix trie, three cycles deep
//
// A slot passes the address register (_s1), the RAM read (_s2) and the
// landing register (_s3), and the decode of the landing register feeds the
// address register of the level below. Keys read here only where the level
// above gave them a child, and a TREAD or TWRITE token uses the RAM only at
// its own level, in the cycle a key would read it, so the RAM sees every
// slot in issue order and a write is hitless.
module al_pcl_trie_level (
    clk,
    rst_n,
    up_key,
    up_read,
    up_write,
    up_access,
    up_ram_addr,
    up_addr,
    up_rule_valid,
    up_rule,
    up_loc_level,
    up_loc_index,
    up_data,
    down_key,
    down_read,
    down_write,
    down_access,
    down_ram_addr,
    down_addr,
    down_rule_valid,
    down_rule,
    down_loc_level,
    down_loc_index,
    down_data,
    lvl_busy
);

  `include "al_pcl_defs.vh"

  parameter LEVEL = 0;
  parameter WORDS = PCL_TRIE_L0_ENTRIES;
  parameter NODES = PCL_TRIE_NODES;

  localparam RAM_ADDR_W = $clog2(WORDS);
  localparam NODE_W = $clog2(NODES);
  localparam NEXT_ADDR_W = NODE_W + PCL_TRIE_STRIDE;
  localparam REST_W = PCL_ADDR_W - $clog2(PCL_TRIE_L0_ENTRIES);
  localparam ENTRY_W = PCL_TRIE_ENTRY_W;
  localparam RULE_W = PCL_RULE_IDX_W;
  localparam LEVEL_W = PCL_TRIE_LEVEL_W;
  localparam INDEX_W = PCL_TRIE_INDEX_W;
  localparam [LEVEL_W-1:0] NEXT_LEVEL = LEVEL + 1;

  input wire clk;
  input wire rst_n;
  input wire up_key;
  input wire up_read;
  input wire up_write;
  input wire up_access;
  input wire [RAM_ADDR_W-1:0] up_ram_addr;
  input wire [REST_W-1:0] up_addr;
  input wire up_rule_valid;
  input wire [RULE_W-1:0] up_rule;
  input wire [LEVEL_W-1:0] up_loc_level;
  input wire [INDEX_W-1:0] up_loc_index;
  input wire [ENTRY_W-1:0] up_data;
  output wire down_key;
  output wire down_read;
  output wire down_write;
  output wire down_access;
  output wire [NEXT_ADDR_W-1:0] down_ram_addr;
  output wire [REST_W-1:0] down_addr;
  output wire down_rule_valid;
  output wire [RULE_W-1:0] down_rule;
  output wire [LEVEL_W-1:0] down_loc_level;
  output wire [INDEX_W-1:0] down_loc_index;
  output wire [ENTRY_W-1:0] down_data;
  output wire lvl_busy;

  // Slot kind per stage
  reg key_s1;
  reg key_s2;
  reg key_s3;
  reg read_s1;
  reg read_s2;
  reg read_s3;
  reg write_s1;
  reg write_s2;
  reg write_s3;

  // RAM access
  reg ram_cs_s1;
  reg ram_we_s1;
  reg [RAM_ADDR_W-1:0] ram_addr_s1;
  wire [ENTRY_W-1:0] ram_rdata;
  reg fetch_s2;
  reg fetch_s3;

  // Child node and token index are wider than the RAM when NODES is below 256
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRY_W-1:0] entry_s3;
  reg [INDEX_W-1:0] loc_index_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot payload
  reg [REST_W-1:0] addr_s1;
  reg [REST_W-1:0] addr_s2;
  reg [REST_W-1:0] addr_s3;
  reg rule_valid_s1;
  reg rule_valid_s2;
  reg rule_valid_s3;
  reg [RULE_W-1:0] rule_s1;
  reg [RULE_W-1:0] rule_s2;
  reg [RULE_W-1:0] rule_s3;
  reg [LEVEL_W-1:0] loc_level_s1;
  reg [LEVEL_W-1:0] loc_level_s2;
  reg [LEVEL_W-1:0] loc_level_s3;
  reg [INDEX_W-1:0] loc_index_s1;
  reg [INDEX_W-1:0] loc_index_s2;
  reg [ENTRY_W-1:0] data_s1;
  reg [ENTRY_W-1:0] data_s2;
  reg [ENTRY_W-1:0] data_s3;

  // Slot kind and access flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s1    <= 1'b0;
      key_s2    <= 1'b0;
      key_s3    <= 1'b0;
      read_s1   <= 1'b0;
      read_s2   <= 1'b0;
      read_s3   <= 1'b0;
      write_s1  <= 1'b0;
      write_s2  <= 1'b0;
      write_s3  <= 1'b0;
      ram_cs_s1 <= 1'b0;
      ram_we_s1 <= 1'b0;
      fetch_s2  <= 1'b0;
      fetch_s3  <= 1'b0;
    end else begin
      key_s1    <= up_key;
      key_s2    <= key_s1;
      key_s3    <= key_s2;
      read_s1   <= up_read;
      read_s2   <= read_s1;
      read_s3   <= read_s2;
      write_s1  <= up_write;
      write_s2  <= write_s1;
      write_s3  <= write_s2;
      ram_cs_s1 <= up_access;
      ram_we_s1 <= up_access && up_write;
      fetch_s2  <= ram_cs_s1 && !ram_we_s1;
      fetch_s3  <= fetch_s2;
    end
  end

  // Address register
  always @(posedge clk) begin
    if (up_access) begin
      ram_addr_s1 <= up_ram_addr;
    end
  end

  // Entry memory
  al_ram_1p #(
      .WORDS (WORDS),
      .BITS  (ENTRY_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk      (clk),
      .ram_cs   (ram_cs_s1),
      .ram_we   (ram_we_s1),
      .ram_addr (ram_addr_s1),
      .ram_wdata(data_s1),
      .ram_rdata(ram_rdata)
  );

  // Landing register, loaded every cycle and qualified by fetch_s3
  always @(posedge clk) begin
    entry_s3 <= ram_rdata;
  end

  // Payload delay
  always @(posedge clk) begin
    addr_s1       <= up_addr;
    addr_s2       <= addr_s1;
    addr_s3       <= addr_s2;
    rule_valid_s1 <= up_rule_valid;
    rule_valid_s2 <= rule_valid_s1;
    rule_valid_s3 <= rule_valid_s2;
    rule_s1       <= up_rule;
    rule_s2       <= rule_s1;
    rule_s3       <= rule_s2;
    loc_level_s1  <= up_loc_level;
    loc_level_s2  <= loc_level_s1;
    loc_level_s3  <= loc_level_s2;
    loc_index_s1  <= up_loc_index;
    loc_index_s2  <= loc_index_s1;
    loc_index_s3  <= loc_index_s2;
    data_s1       <= up_data;
    data_s2       <= data_s1;
    data_s3       <= data_s2;
  end

  // Entry fields
  wire entry_child_valid = entry_s3[PCL_TENT_CHILD_VALID];
  wire [NODE_W-1:0] entry_child = entry_s3[PCL_TENT_CHILD_LSB+:NODE_W];
  wire entry_rule_valid = entry_s3[PCL_TENT_RULE_VALID];
  wire [RULE_W-1:0] entry_rule = entry_s3[PCL_TENT_RULE_LSB+:RULE_W];

  // Decode into the next level
  wire key_found = key_s3 && fetch_s3;
  wire rule_found = key_found && entry_rule_valid;
  wire token_next = (read_s3 || write_s3) && loc_level_s3 == NEXT_LEVEL;
  wire [PCL_TRIE_STRIDE-1:0] next_nibble = addr_s3[REST_W-1-:PCL_TRIE_STRIDE];

  assign down_key = key_s3;
  assign down_read = read_s3;
  assign down_write = write_s3;
  assign down_access = (key_found && entry_child_valid) || token_next;
  assign down_ram_addr = token_next ? loc_index_s3[NEXT_ADDR_W-1:0] : {entry_child, next_nibble};
  assign down_addr = {addr_s3[REST_W-PCL_TRIE_STRIDE-1:0], {PCL_TRIE_STRIDE{1'b0}}};
  assign down_rule_valid = rule_found || rule_valid_s3;
  assign down_rule = rule_found ? entry_rule : rule_s3;
  assign down_loc_level = loc_level_s3;
  assign down_loc_index = loc_index_s3;
  assign down_data = (read_s3 && fetch_s3) ? entry_s3 : data_s3;

  assign lvl_busy = key_s1 || key_s2 || key_s3 || read_s1 || read_s2 || read_s3 || write_s1 ||
      write_s2 || write_s3;

endmodule
