// Rule stage of al_pcl: rule choice, rule table and policy checks
//
// The slot's sideband waits in a ring of flops and comes back in cycle
// PCL_LAT_LOOKUP, next to the exact and prefix results of the same slot. There
// the rule is chosen (exact, else prefix, else the default register) and a
// table rule is read from the rule memory, whose access stage is also where
// rule tokens write and read it. The checks run on the landed word and the
// verdict leaves four cycles after the choice, one per key and in key order.
module al_pcl_rule (
    clk,
    rst_n,
    iss_kind,
    iss_key,
    iss_sa,
    iss_prot,
    iss_loc,
    iss_data,
    exa_hit,
    exa_rule,
    tri_hit,
    tri_rule,
    rul_vd_valid,
    rul_vd_data,
    rul_ret_valid,
    rul_ret_word,
    rul_busy
);

  `include "al_pcl_defs.vh"

  parameter RULES = PCL_RULES;

  localparam RULE_ADDR_W = $clog2(RULES);
  localparam RING = PCL_LAT_LOOKUP - 1;
  localparam RING_PTR_W = $clog2(RING);
  localparam [RING_PTR_W-1:0] RING_LAST = RING - 1;

  // A key has no rule word, so its protocol, flag and SA ride in that field
  localparam INFO_W = PCL_PROTO_W + 1 + PCL_SA_W;
  localparam INFO_SA_LSB = 0;
  localparam INFO_PROT = PCL_SA_W;
  localparam INFO_PROTO_LSB = PCL_SA_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [PCL_KIND_W-1:0] iss_kind;
  input wire [PCL_SA_W-1:0] iss_sa;
  input wire iss_prot;
  // Only the protocol of the key and the rule index and word of a token are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCL_KEY_W-1:0] iss_key;
  input wire [PCL_LOC_W-1:0] iss_loc;
  input wire [PCL_TOK_DATA_W-1:0] iss_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire exa_hit;
  input wire [PCL_RULE_IDX_W-1:0] exa_rule;
  input wire tri_hit;
  input wire [PCL_RULE_IDX_W-1:0] tri_rule;
  output reg rul_vd_valid;
  output reg [PCL_VERDICT_W-1:0] rul_vd_data;
  output reg rul_ret_valid;
  output reg [PCL_RULE_W-1:0] rul_ret_word;
  output wire rul_busy;

  // Sideband ring
  reg [PCL_KIND_W-1:0] ring_kind_q[0:RING-1];
  reg [PCL_RULE_W-1:0] ring_word_q[0:RING-1];
  reg [RULE_ADDR_W-1:0] ring_index_q[0:RING-1];
  reg [RING_PTR_W-1:0] ring_ptr_q;
  wire [RING-1:0] ring_busy;
  integer slot;

  // Selection stage, cycle PCL_LAT_LOOKUP
  reg [PCL_KIND_W-1:0] side_kind_q;
  reg [PCL_RULE_W-1:0] side_word_q;
  reg [RULE_ADDR_W-1:0] side_index_q;
  reg [PCL_RULE_W-1:0] default_q;

  // Rule memory access
  reg ram_cs_q;
  reg ram_we_q;
  reg [RULE_ADDR_W-1:0] ram_addr_q;
  reg [PCL_RULE_W-1:0] ram_wdata_q;
  wire [PCL_RULE_W-1:0] ram_rdata;
  reg [PCL_RULE_W-1:0] rule_s3;

  // Slots behind the choice
  reg key_s1;
  reg key_s2;
  reg key_s3;
  reg read_s1;
  reg read_s2;
  reg read_s3;
  reg table_s1;
  reg table_s2;
  reg table_s3;
  reg [PCL_HIT_W-1:0] hit_s1;
  reg [PCL_HIT_W-1:0] hit_s2;
  reg [PCL_HIT_W-1:0] hit_s3;
  reg [INFO_W-1:0] info_s1;
  reg [INFO_W-1:0] info_s2;
  reg [INFO_W-1:0] info_s3;
  reg [PCL_RULE_W-1:0] default_s1;
  reg [PCL_RULE_W-1:0] default_s2;
  reg [PCL_RULE_W-1:0] default_s3;

  // Issue decode
  wire iss_key_slot = iss_kind == PCL_KIND_KEY;
  wire iss_rule_token = iss_kind == PCL_KIND_RREAD || iss_kind == PCL_KIND_RWRITE ||
      iss_kind == PCL_KIND_DEFAULT;
  wire [INFO_W-1:0] iss_info = {iss_key[PCL_KEY_PROTO_LSB+:PCL_PROTO_W], iss_prot, iss_sa};

  wire [PCL_KIND_W-1:0] ring_kind = ring_kind_q[ring_ptr_q];
  wire ring_rule_slot = ring_kind == PCL_KIND_KEY || ring_kind == PCL_KIND_RREAD ||
      ring_kind == PCL_KIND_RWRITE || ring_kind == PCL_KIND_DEFAULT;

  // Sideband ring, read one cycle early and landed in the side registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_ptr_q <= {RING_PTR_W{1'b0}};
      for (slot = 0; slot < RING; slot = slot + 1) begin
        ring_kind_q[slot] <= PCL_KIND_NONE;
      end
      side_kind_q <= PCL_KIND_NONE;
    end else begin
      ring_ptr_q <= (ring_ptr_q == RING_LAST) ? {RING_PTR_W{1'b0}} : ring_ptr_q + 1'b1;
      ring_kind_q[ring_ptr_q] <= iss_kind;
      side_kind_q <= ring_kind;
    end
  end

  always @(posedge clk) begin
    if (iss_key_slot) begin
      ring_word_q[ring_ptr_q] <= {{(PCL_RULE_W - INFO_W) {1'b0}}, iss_info};
    end else if (iss_rule_token) begin
      ring_word_q[ring_ptr_q]  <= iss_data[PCL_RULE_W-1:0];
      ring_index_q[ring_ptr_q] <= iss_loc[PCL_LOC_INDEX_LSB+:RULE_ADDR_W];
    end
    if (ring_rule_slot) begin
      side_word_q  <= ring_word_q[ring_ptr_q];
      side_index_q <= ring_index_q[ring_ptr_q];
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < RING; entry = entry + 1) begin : g_ring_busy
      assign ring_busy[entry] = ring_kind_q[entry] != PCL_KIND_NONE;
    end
  endgenerate

  // Rule choice
  wire sel_key = side_kind_q == PCL_KIND_KEY;
  wire sel_read = side_kind_q == PCL_KIND_RREAD;
  wire sel_write = side_kind_q == PCL_KIND_RWRITE;
  wire sel_default = side_kind_q == PCL_KIND_DEFAULT;
  wire sel_table = sel_key && (exa_hit || tri_hit);
  wire [PCL_HIT_W-1:0] sel_hit = exa_hit ? PCL_HIT_EXACT : tri_hit ? PCL_HIT_PREFIX :
      PCL_HIT_DEFAULT;
  wire [RULE_ADDR_W-1:0] sel_rule = exa_hit ? exa_rule[RULE_ADDR_W-1:0] : tri_rule[RULE_ADDR_W-1:0];

  // The command engine masks the reserved bits of the word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_q <= {PCL_RULE_W{1'b0}};
    end else if (sel_default) begin
      default_q <= side_word_q;
    end
  end

  // Rule memory, chip select only for a table rule or a rule token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_cs_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_cs_q <= sel_table || sel_read || sel_write;
      ram_we_q <= sel_write;
    end
  end

  always @(posedge clk) begin
    if (sel_table) begin
      ram_addr_q <= sel_rule;
    end else if (sel_read || sel_write) begin
      ram_addr_q <= side_index_q;
    end
    if (sel_write) begin
      ram_wdata_q <= side_word_q & PCL_RULE_MASK;
    end
  end

  al_ram_1p #(
      .WORDS (RULES),
      .BITS  (PCL_RULE_W),
      .ADDR_W(RULE_ADDR_W)
  ) u_rules (
      .clk      (clk),
      .ram_cs   (ram_cs_q),
      .ram_we   (ram_we_q),
      .ram_addr (ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

  // Landing register
  always @(posedge clk) begin
    rule_s3 <= ram_rdata;
  end

  // Slot flags behind the choice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s1  <= 1'b0;
      key_s2  <= 1'b0;
      key_s3  <= 1'b0;
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
      read_s3 <= 1'b0;
    end else begin
      key_s1  <= sel_key;
      key_s2  <= key_s1;
      key_s3  <= key_s2;
      read_s1 <= sel_read;
      read_s2 <= read_s1;
      read_s3 <= read_s2;
    end
  end

  // Key payload, the default rule as it stood at the choice
  always @(posedge clk) begin
    if (sel_key) begin
      table_s1   <= sel_table;
      hit_s1     <= sel_hit;
      info_s1    <= side_word_q[INFO_W-1:0];
      default_s1 <= default_q;
    end
    if (key_s1) begin
      table_s2   <= table_s1;
      hit_s2     <= hit_s1;
      info_s2    <= info_s1;
      default_s2 <= default_s1;
    end
    if (key_s2) begin
      table_s3   <= table_s2;
      hit_s3     <= hit_s2;
      info_s3    <= info_s2;
      default_s3 <= default_s2;
    end
  end

  // Checks, in order of precedence
  wire [PCL_RULE_W-1:0] rule_word = table_s3 ? rule_s3 : default_s3;
  wire rule_permit = rule_word[PCL_RULE_PERMIT];
  wire sa_fail = rule_word[PCL_RULE_SA_CHECK] && (!info_s3[INFO_PROT] ||
      info_s3[INFO_SA_LSB+:PCL_SA_W] != rule_word[PCL_RULE_SA_LSB+:PCL_SA_W]);
  wire proto_fail = rule_word[PCL_RULE_PROTO_CHECK] &&
      info_s3[INFO_PROTO_LSB+:PCL_PROTO_W] != rule_word[PCL_RULE_PROTO_LSB+:PCL_PROTO_W];
  reg [PCL_REASON_W-1:0] reason;

  always @(*) begin
    if (!rule_permit) begin
      reason = (hit_s3 == PCL_HIT_DEFAULT) ? PCL_REASON_DEFAULT : PCL_REASON_DISCARD;
    end else if (sa_fail) begin
      reason = PCL_REASON_SA;
    end else if (proto_fail) begin
      reason = PCL_REASON_PROTO;
    end else begin
      reason = PCL_REASON_NONE;
    end
  end

  // Verdict and read return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rul_vd_valid  <= 1'b0;
      rul_ret_valid <= 1'b0;
    end else begin
      rul_vd_valid  <= key_s3;
      rul_ret_valid <= read_s3;
    end
  end

  always @(posedge clk) begin
    if (key_s3) begin
      rul_vd_data[PCL_VERDICT_PERMIT] <= reason == PCL_REASON_NONE;
      rul_vd_data[PCL_VERDICT_REASON_LSB+:PCL_REASON_W] <= reason;
      rul_vd_data[PCL_VERDICT_HIT_LSB+:PCL_HIT_W] <= hit_s3;
      rul_vd_data[PCL_VERDICT_CLASS_LSB+:PCL_CLASS_W] <= rule_word[PCL_RULE_CLASS_LSB+:PCL_CLASS_W];
    end
    if (read_s3) begin
      rul_ret_word <= rule_s3;
    end
  end

  // Busy from the ring to the verdict. We leave the issue register out so
  // that no path runs from iss_kind to rul_busy. al_pcl_issue counts its
  // own slot in iss_busy.
  assign rul_busy = |ring_busy || side_kind_q != PCL_KIND_NONE || ram_we_q ||
      key_s1 || key_s2 || key_s3 || read_s1 || read_s2 || read_s3 || rul_vd_valid ||
      rul_ret_valid;

endmodule
