// Exact flow table of al_pcl, two hashed banks of two-way rows
//
// Every slot takes the same path: the issue cycle loads the address, chip
// select and write data registers of the four entry memories, the memories
// are accessed in the next cycle and the entries land in registers one cycle
// later. Because keys and write tokens meet each memory at the same offset
// from issue, a key sees exactly the writes issued before it. The compare
// and priority stage follows the landing registers, and a delay line brings
// the key result out PCL_LAT_LOOKUP cycles after issue.
module al_pcl_exact (
    clk,
    rst_n,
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

  // A power of two up to PCL_EXACT_ROWS. Smaller tables, for the unit test
  // and the proof, keep the low bits of each hash.
  parameter ROWS = PCL_EXACT_ROWS;

  localparam ROW_W = $clog2(ROWS);
  localparam MEMS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam MEM_SEL_W = 2;
  localparam ENTRY_W = PCL_EXACT_ENTRY_W;
  localparam RULE_W = PCL_RULE_IDX_W;
  localparam [PCL_EXACT_ROW_W-1:0] ROW_MASK = {PCL_EXACT_ROW_W{1'b1}} >> (PCL_EXACT_ROW_W - ROW_W);

  // Stages after issue: access 1, landing 3, first result register 4
  localparam PROBE_STAGES = 3;
  localparam RESULT_STAGE = 4;
  localparam LINE_STAGES = PCL_LAT_LOOKUP - RESULT_STAGE + 1;

  input wire clk;
  input wire rst_n;
  input wire [PCL_KIND_W-1:0] iss_kind;
  input wire [PCL_KEY_W-1:0] iss_key;
  // The prefix address, SA, protected flag and trie level are for other units
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCL_ADDR_W-1:0] iss_addr;
  input wire [PCL_SA_W-1:0] iss_sa;
  input wire iss_prot;
  input wire [PCL_LOC_W-1:0] iss_loc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PCL_TOK_DATA_W-1:0] iss_data;
  output wire exa_hit;
  output wire [RULE_W-1:0] exa_rule;
  output reg exa_ret_valid;
  output reg [MEMS-1:0] exa_ret_match;
  output reg [MEMS-1:0] exa_ret_free;
  output reg [PCL_EXACT_ROW_W-1:0] exa_ret_row0;
  output reg [PCL_EXACT_ROW_W-1:0] exa_ret_row1;
  output reg [ENTRY_W-1:0] exa_ret_entry;
  output wire exa_busy;

  wire [PCL_EXACT_ROW_W-1:0] hash0;
  wire [PCL_EXACT_ROW_W-1:0] hash1;

  reg [MEMS-1:0] ram_cs_q;
  reg ram_we_q;
  reg [MEMS*ROW_W-1:0] ram_addr_q;
  reg [ENTRY_W-1:0] ram_wdata_q;
  wire [MEMS*ENTRY_W-1:0] ram_rdata;

  reg [PCL_KEY_W-1:0] key_s1;
  reg [PCL_KEY_W-1:0] key_s2;
  reg [PCL_KEY_W-1:0] key_s3;
  reg [PCL_EXACT_ROW_W-1:0] row0_s1;
  reg [PCL_EXACT_ROW_W-1:0] row0_s2;
  reg [PCL_EXACT_ROW_W-1:0] row0_s3;
  reg [PCL_EXACT_ROW_W-1:0] row1_s1;
  reg [PCL_EXACT_ROW_W-1:0] row1_s2;
  reg [PCL_EXACT_ROW_W-1:0] row1_s3;
  reg [MEM_SEL_W-1:0] sel_s1;
  reg [MEM_SEL_W-1:0] sel_s2;
  reg [MEM_SEL_W-1:0] sel_s3;
  reg [MEMS*ENTRY_W-1:0] entry_s3;

  reg [PCL_LAT_LOOKUP-1:0] key_line_q;
  reg [PROBE_STAGES-1:0] probe_line_q;
  reg [PROBE_STAGES-1:0] read_line_q;
  reg [LINE_STAGES-1:0] hit_line_q;
  reg [LINE_STAGES*RULE_W-1:0] rule_line_q;

  wire [MEMS-1:0] entry_valid;
  wire [MEMS-1:0] entry_match;
  wire [MEMS*RULE_W-1:0] entry_rule;
  reg [RULE_W-1:0] match_rule;
  integer pick;

  // Slot decode
  wire slot_key = iss_kind == PCL_KIND_KEY;
  wire slot_probe = iss_kind == PCL_KIND_XPROBE;
  wire slot_read = iss_kind == PCL_KIND_XREAD;
  wire slot_write = iss_kind == PCL_KIND_XWRITE;
  wire slot_clear = iss_kind == PCL_KIND_XCLEAR;
  wire slot_lookup = slot_key || slot_probe;

  wire [MEM_SEL_W-1:0] loc_sel = {iss_loc[PCL_LOC_BANK], iss_loc[PCL_LOC_WAY]};
  wire [ROW_W-1:0] loc_row = iss_loc[PCL_LOC_INDEX_LSB+:ROW_W];
  wire [PCL_EXACT_ROW_W-1:0] probe_row0 = hash0 & ROW_MASK;
  wire [PCL_EXACT_ROW_W-1:0] probe_row1 = hash1 & ROW_MASK;

  // Row hashes
  al_pcl_hash #(
      .POLY(PCL_HASH_POLY0)
  ) u_hash0 (
      .hash_key(iss_key),
      .hash_row(hash0)
  );

  al_pcl_hash #(
      .POLY(PCL_HASH_POLY1)
  ) u_hash1 (
      .hash_key(iss_key),
      .hash_row(hash1)
  );

  // Memory access registers
  genvar mem;
  generate
    for (mem = 0; mem < MEMS; mem = mem + 1) begin : g_mem
      localparam [MEM_SEL_W-1:0] SEL = mem;
      wire [ROW_W-1:0] hash_row = (mem < PCL_EXACT_WAYS) ? hash0[ROW_W-1:0] : hash1[ROW_W-1:0];
      wire mem_select = slot_lookup || slot_clear || ((slot_read || slot_write) && loc_sel == SEL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_cs_q[mem] <= 1'b0;
        end else begin
          ram_cs_q[mem] <= mem_select;
        end
      end

      always @(posedge clk) begin
        if (mem_select) begin
          ram_addr_q[mem*ROW_W+:ROW_W] <= slot_lookup ? hash_row : loc_row;
        end
      end

      al_ram_1p #(
          .WORDS (ROWS),
          .BITS  (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk      (clk),
          .ram_cs   (ram_cs_q[mem]),
          .ram_we   (ram_we_q),
          .ram_addr (ram_addr_q[mem*ROW_W+:ROW_W]),
          .ram_wdata(ram_wdata_q),
          .ram_rdata(ram_rdata[mem*ENTRY_W+:ENTRY_W])
      );

      // Entry fields
      assign entry_valid[mem] = entry_s3[mem*ENTRY_W+PCL_XENT_VALID];
      assign entry_rule[mem*RULE_W+:RULE_W] = entry_s3[mem*ENTRY_W+PCL_XENT_RULE_LSB+:RULE_W];
      assign entry_match[mem] = entry_valid[mem] &&
          entry_s3[mem*ENTRY_W+PCL_XENT_KEY_LSB+:PCL_KEY_W] == key_s3;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_q <= 1'b0;
    end else begin
      ram_we_q <= slot_write || slot_clear;
    end
  end

  // XCLEAR writes an all-zero entry, which is invalid
  always @(posedge clk) begin
    if (slot_write) begin
      ram_wdata_q <= iss_data;
    end else if (slot_clear) begin
      ram_wdata_q <= {ENTRY_W{1'b0}};
    end
  end

  // Key and probe payload
  always @(posedge clk) begin
    if (slot_lookup) begin
      key_s1 <= iss_key;
    end
    if (slot_probe) begin
      row0_s1 <= probe_row0;
      row1_s1 <= probe_row1;
    end
    if (slot_read) begin
      sel_s1 <= loc_sel;
    end

    key_s2  <= key_s1;
    row0_s2 <= row0_s1;
    row1_s2 <= row1_s1;
    sel_s2  <= sel_s1;

    key_s3  <= key_s2;
    row0_s3 <= row0_s2;
    row1_s3 <= row1_s2;
    sel_s3  <= sel_s2;
  end

  // Landing registers
  always @(posedge clk) begin
    entry_s3 <= ram_rdata;
  end

  // Priority b0w0, b0w1, b1w0, b1w1
  always @(*) begin
    match_rule = {RULE_W{1'b0}};
    for (pick = MEMS - 1; pick >= 0; pick = pick - 1) begin
      if (entry_match[pick]) begin
        match_rule = entry_rule[pick*RULE_W+:RULE_W];
      end
    end
  end

  // Slot tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_line_q   <= {PCL_LAT_LOOKUP{1'b0}};
      probe_line_q <= {PROBE_STAGES{1'b0}};
      read_line_q  <= {PROBE_STAGES{1'b0}};
    end else begin
      key_line_q   <= {key_line_q[PCL_LAT_LOOKUP-2:0], slot_key};
      probe_line_q <= {probe_line_q[PROBE_STAGES-2:0], slot_probe};
      read_line_q  <= {read_line_q[PROBE_STAGES-2:0], slot_read};
    end
  end

  // Result delay line, zero outside key slots
  wire key_s3_valid = key_line_q[RESULT_STAGE-2];
  wire hit_s3 = key_s3_valid && |entry_match;
  wire [RULE_W-1:0] rule_s3 = key_s3_valid ? match_rule : {RULE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_line_q  <= {LINE_STAGES{1'b0}};
      rule_line_q <= {(LINE_STAGES * RULE_W) {1'b0}};
    end else begin
      hit_line_q  <= {hit_line_q[LINE_STAGES-2:0], hit_s3};
      rule_line_q <= {rule_line_q[(LINE_STAGES-1)*RULE_W-1:0], rule_s3};
    end
  end

  assign exa_hit  = hit_line_q[LINE_STAGES-1];
  assign exa_rule = rule_line_q[(LINE_STAGES-1)*RULE_W+:RULE_W];

  // Probe and read returns
  wire probe_s3_valid = probe_line_q[PROBE_STAGES-1];
  wire read_s3_valid = read_line_q[PROBE_STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exa_ret_valid <= 1'b0;
    end else begin
      exa_ret_valid <= probe_s3_valid || read_s3_valid;
    end
  end

  always @(posedge clk) begin
    if (probe_s3_valid) begin
      exa_ret_match <= entry_match;
      exa_ret_free  <= ~entry_valid;
      exa_ret_row0  <= row0_s3;
      exa_ret_row1  <= row1_s3;
    end
    if (read_s3_valid) begin
      exa_ret_entry <= entry_s3[sel_s3*ENTRY_W+:ENTRY_W];
    end
  end

  // The issue register counts in iss_busy, so exa_busy starts one cycle
  // after issue and stays off every input port
  assign exa_busy = |ram_cs_q || |key_line_q || |probe_line_q || |read_line_q || exa_ret_valid;

endmodule
