// Order of keys and table tokens through the al_pcl lookup pipeline
//
// Every memory must be read or written by the slot that the issue history
// places at its stage and by no other, so reads and writes meet it in issue
// order. One picked token and one picked key are followed by their ages, and
// the picked key's verdict is checked against the default rule of its issue.
// The assertions read the asynchronous reset as a plain condition
/* verilator lint_off SYNCASYNCNET */
module al_fv_pcl_order (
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
    pick_token,
    pick_key
);

  `include "al_pcl_defs.vh"

  localparam ROWS = 4;
  localparam NODES = 4;
  localparam RULES = 4;
  localparam ROW_W = $clog2(ROWS);
  localparam NODE_ADDR_W = $clog2(NODES * 16);
  localparam RULE_ADDR_W = $clog2(RULES);
  localparam MEMS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam LEVELS = PCL_TRIE_LEVELS;
  localparam LEVEL0_W = $clog2(PCL_TRIE_L0_ENTRIES);

  // Stages, counted in cycles from the issue register
  localparam EXACT_STAGE = 1;
  localparam TRIE_FIRST_STAGE = 1;
  localparam TRIE_LEVEL_STAGES = 3;
  localparam RULE_STAGE = PCL_LAT_LOOKUP + 1;
  localparam VERDICT_STAGE = PCL_LAT_LOOKUP + 4;
  localparam DEPTH = VERDICT_STAGE + 1;
  localparam RING = PCL_LAT_LOOKUP - 1;
  localparam RING_PTR_W = $clog2(RING);
  localparam INFO_W = PCL_PROTO_W + 1 + PCL_SA_W;
  localparam AGE_W = 5;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  input logic clk;
  input logic rst_n;
  input logic par_key_valid;
  input logic [PCL_KEY_W-1:0] par_key;
  input logic [PCL_SA_W-1:0] par_key_sa;
  input logic par_key_prot;
  input logic csr_tok_valid;
  input logic [PCL_KIND_W-1:0] csr_tok_kind;
  input logic [PCL_LOC_W-1:0] csr_tok_loc;
  input logic [PCL_TOK_DATA_W-1:0] csr_tok_data;
  input logic pick_token;
  input logic pick_key;

  // Pipeline under proof
  logic iss_tok_ready;
  logic [PCL_KIND_W-1:0] iss_kind;
  logic [PCL_KEY_W-1:0] iss_key;
  logic [PCL_ADDR_W-1:0] iss_addr;
  logic [PCL_SA_W-1:0] iss_sa;
  logic iss_prot;
  logic [PCL_LOC_W-1:0] iss_loc;
  logic [PCL_TOK_DATA_W-1:0] iss_data;
  logic iss_addr_sel;
  logic exa_hit;
  logic [PCL_RULE_IDX_W-1:0] exa_rule;
  logic exa_ret_valid;
  logic [MEMS-1:0] exa_ret_match;
  logic [MEMS-1:0] exa_ret_free;
  logic [PCL_EXACT_ROW_W-1:0] exa_ret_row0;
  logic [PCL_EXACT_ROW_W-1:0] exa_ret_row1;
  logic [PCL_EXACT_ENTRY_W-1:0] exa_ret_entry;
  logic exa_busy;
  logic tri_hit;
  logic [PCL_RULE_IDX_W-1:0] tri_rule;
  logic tri_ret_valid;
  logic [PCL_TRIE_ENTRY_W-1:0] tri_ret_entry;
  logic tri_busy;
  logic rul_vd_valid;
  logic [PCL_VERDICT_W-1:0] rul_vd_data;
  logic rul_ret_valid;
  logic [PCL_RULE_W-1:0] rul_ret_word;
  logic rul_busy;

  al_pcl_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .par_key_valid(par_key_valid),
      .par_key      (par_key),
      .par_key_sa   (par_key_sa),
      .par_key_prot (par_key_prot),
      .csr_tok_valid(csr_tok_valid),
      .csr_tok_kind (csr_tok_kind),
      .csr_tok_loc  (csr_tok_loc),
      .csr_tok_data (csr_tok_data),
      .iss_tok_ready(iss_tok_ready),
      .iss_kind     (iss_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .iss_addr_sel (iss_addr_sel),
      .iss_busy     ()
  );

  al_pcl_exact #(
      .ROWS(ROWS)
  ) u_exact (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (iss_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .exa_hit      (exa_hit),
      .exa_rule     (exa_rule),
      .exa_ret_valid(exa_ret_valid),
      .exa_ret_match(exa_ret_match),
      .exa_ret_free (exa_ret_free),
      .exa_ret_row0 (exa_ret_row0),
      .exa_ret_row1 (exa_ret_row1),
      .exa_ret_entry(exa_ret_entry),
      .exa_busy     (exa_busy)
  );

  al_pcl_trie #(
      .NODES(NODES)
  ) u_trie (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (iss_kind),
      .iss_key      (iss_key),
      .iss_addr     (iss_addr),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .tri_hit      (tri_hit),
      .tri_rule     (tri_rule),
      .tri_ret_valid(tri_ret_valid),
      .tri_ret_entry(tri_ret_entry),
      .tri_busy     (tri_busy)
  );

  al_pcl_rule #(
      .RULES(RULES)
  ) u_rule (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_kind     (iss_kind),
      .iss_key      (iss_key),
      .iss_sa       (iss_sa),
      .iss_prot     (iss_prot),
      .iss_loc      (iss_loc),
      .iss_data     (iss_data),
      .exa_hit      (exa_hit),
      .exa_rule     (exa_rule),
      .tri_hit      (tri_hit),
      .tri_rule     (tri_rule),
      .rul_vd_valid (rul_vd_valid),
      .rul_vd_data  (rul_vd_data),
      .rul_ret_valid(rul_ret_valid),
      .rul_ret_word (rul_ret_word),
      .rul_busy     (rul_busy)
  );

  function automatic logic writes_table(input logic [PCL_KIND_W-1:0] kind);
    return kind == PCL_KIND_XWRITE || kind == PCL_KIND_XCLEAR || kind == PCL_KIND_TWRITE ||
        kind == PCL_KIND_RWRITE || kind == PCL_KIND_DEFAULT || kind == PCL_KIND_ADDR_SEL;
  endfunction

  // Reset once, in the first cycle
  // The proof starts from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Neighbours: keys at least three cycles apart, tokens held until taken
  // and with fields in range
  logic key_q1;
  logic key_q2;
  logic tok_wait_q;
  logic [PCL_KIND_W-1:0] tok_kind_q;
  logic [PCL_LOC_W-1:0] tok_loc_q;
  logic [PCL_TOK_DATA_W-1:0] tok_data_q;
  logic [PCL_TRIE_LEVEL_W-1:0] tok_level;
  logic [PCL_TRIE_INDEX_W-1:0] tok_index;
  logic tok_in_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q1 <= 1'b0;
      key_q2 <= 1'b0;
      tok_wait_q <= 1'b0;
    end else begin
      key_q1 <= par_key_valid;
      key_q2 <= key_q1;
      tok_wait_q <= csr_tok_valid && !iss_tok_ready;
    end
  end

  always_ff @(posedge clk) begin
    tok_kind_q <= csr_tok_kind;
    tok_loc_q  <= csr_tok_loc;
    tok_data_q <= csr_tok_data;
  end

  assign tok_level = csr_tok_loc[PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W];
  assign tok_index = csr_tok_loc[PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W];

  always @(*) begin
    case (csr_tok_kind)
      PCL_KIND_XPROBE, PCL_KIND_DEFAULT, PCL_KIND_ADDR_SEL: tok_in_range = 1'b1;
      PCL_KIND_XREAD, PCL_KIND_XWRITE, PCL_KIND_XCLEAR: tok_in_range = tok_index < ROWS;
      PCL_KIND_TREAD, PCL_KIND_TWRITE:
      tok_in_range = tok_level < LEVELS && (tok_level == 0 ? tok_index < PCL_TRIE_L0_ENTRIES :
                                            tok_index < NODES * 16) &&
          !(csr_tok_kind == PCL_KIND_TWRITE && tok_level == LEVELS - 1 &&
            csr_tok_data[PCL_TENT_CHILD_VALID]);
      PCL_KIND_RREAD, PCL_KIND_RWRITE: tok_in_range = tok_index < RULES;
      default: tok_in_range = 1'b0;
    endcase
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(par_key_valid && (key_q1 || key_q2)));
      if (tok_wait_q) begin
        assume (csr_tok_valid && csr_tok_kind == tok_kind_q && csr_tok_loc == tok_loc_q &&
                csr_tok_data == tok_data_q);
      end
      if (csr_tok_valid) begin
        assume (tok_in_range);
      end
    end
  end

  // Issue: a key always takes the slot, a token takes a free one, and a key
  // carries the address picked by the ADDR_SEL tokens before it
  logic sel_q;
  logic took_key_q;
  logic took_tok_q;
  logic [PCL_KEY_W-1:0] key_q;
  logic [PCL_SA_W-1:0] sa_q;
  logic prot_q;
  logic [PCL_ADDR_W-1:0] addr_q;
  logic [PCL_KIND_W-1:0] kind_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= 1'b0;
      took_key_q <= 1'b0;
      took_tok_q <= 1'b0;
    end else begin
      took_key_q <= par_key_valid;
      took_tok_q <= csr_tok_valid && iss_tok_ready;
      if (csr_tok_valid && iss_tok_ready && csr_tok_kind == PCL_KIND_ADDR_SEL) begin
        sel_q <= csr_tok_data[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    key_q <= par_key;
    sa_q <= par_key_sa;
    prot_q <= par_key_prot;
    addr_q <= sel_q ? par_key[PCL_KEY_DST_LSB+:PCL_ADDR_W] : par_key[PCL_KEY_SRC_LSB+:PCL_ADDR_W];
    kind_taken_q <= csr_tok_kind;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_iss_sel : assert (iss_addr_sel == sel_q);
      a_iss_tok_ready : assert (!(iss_tok_ready && par_key_valid));
      a_iss_tok_taken : assert (!csr_tok_valid || par_key_valid || iss_tok_ready);
      a_iss_key :
      assert (!took_key_q || (iss_kind == PCL_KIND_KEY && iss_key == key_q &&
                                          iss_sa == sa_q && iss_prot == prot_q &&
                                          iss_addr == addr_q));
      a_iss_tok :
      assert (!took_tok_q || (iss_kind == kind_taken_q && iss_loc == tok_loc_q &&
                                          iss_data == tok_data_q));
      a_iss_probe_key :
      assert (!took_tok_q || kind_taken_q != PCL_KIND_XPROBE ||
                                iss_key == tok_data_q[PCL_XENT_KEY_LSB+:PCL_KEY_W]);
      a_iss_empty : assert (took_key_q || took_tok_q || iss_kind == PCL_KIND_NONE);
    end
  end

  // History of the issue register, entry s holds the slot issued s cycles ago
  logic [PCL_KIND_W-1:0] kind_h[DEPTH];
  logic [ PCL_LOC_W-1:0] loc_h [DEPTH];
  logic [  LEVEL0_W-1:0] top_q;

  assign kind_h[0] = iss_kind;
  assign loc_h[0]  = iss_loc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s < DEPTH; s++) kind_h[s] <= PCL_KIND_NONE;
    end else begin
      for (int s = 1; s < DEPTH; s++) kind_h[s] <= kind_h[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s < DEPTH; s++) loc_h[s] <= loc_h[s-1];
    top_q <= iss_addr[PCL_ADDR_W-1-:LEVEL0_W];
  end

  // Picked token and picked key, with their ages
  logic w_seen_q;
  logic [AGE_W-1:0] w_age_q;
  logic [PCL_KIND_W-1:0] w_kind_q;
  logic [PCL_LOC_W-1:0] w_loc_q;
  logic k_seen_q;
  logic [AGE_W-1:0] k_age_q;
  logic k_after_w_q;
  logic w_pick;
  logic k_pick;

  assign w_pick = !w_seen_q && pick_token && writes_table(iss_kind);
  assign k_pick = !k_seen_q && pick_key && iss_kind == PCL_KIND_KEY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_seen_q <= 1'b0;
      w_age_q <= '0;
      k_seen_q <= 1'b0;
      k_age_q <= '0;
      k_after_w_q <= 1'b0;
    end else begin
      if (w_pick) begin
        w_seen_q <= 1'b1;
        w_age_q  <= AGE_W'(1);
      end else if (w_seen_q && w_age_q != AGE_MAX) begin
        w_age_q <= w_age_q + AGE_W'(1);
      end
      if (k_pick) begin
        k_seen_q <= 1'b1;
        k_age_q <= AGE_W'(1);
        k_after_w_q <= w_seen_q;
      end else if (k_seen_q && k_age_q != AGE_MAX) begin
        k_age_q <= k_age_q + AGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_pick) begin
      w_kind_q <= iss_kind;
      w_loc_q  <= iss_loc;
    end
  end

  // The ghosts agree with the history
  always @(posedge clk) begin
    if (rst_n) begin
      h_w_age :
      assert (!w_seen_q || w_age_q == 0 || int'(w_age_q) >= DEPTH ||
                        (kind_h[w_age_q] == w_kind_q && loc_h[w_age_q] == w_loc_q));
      h_k_age :
      assert (!k_seen_q || k_age_q == 0 || int'(k_age_q) >= DEPTH ||
                        kind_h[k_age_q] == PCL_KIND_KEY);
      h_w_zero : assert (w_seen_q == (w_age_q != 0));
      h_k_zero : assert (k_seen_q == (k_age_q != 0));
      h_k_order :
      assert (!k_seen_q || !w_seen_q || (k_age_q == AGE_MAX && w_age_q == AGE_MAX) ||
                          k_after_w_q == (w_age_q > k_age_q));
      h_k_before : assert ((k_seen_q && w_seen_q) || !k_after_w_q);
      h_w_kind : assert (!w_seen_q || writes_table(w_kind_q));
    end
  end

  // Exact table: every slot meets the four memories at one stage. The row
  // that a lookup reads is checked in simulation only, because proving two
  // 105-bit XOR trees equal stalls the solver.
  logic exact_lookup;
  logic [ROW_W-1:0] exact_row;
  logic [1:0] exact_mem;

  assign exact_lookup = kind_h[EXACT_STAGE] == PCL_KIND_KEY ||
      kind_h[EXACT_STAGE] == PCL_KIND_XPROBE;
  assign exact_row = loc_h[EXACT_STAGE][PCL_LOC_INDEX_LSB+:ROW_W];
  assign exact_mem = {loc_h[EXACT_STAGE][PCL_LOC_BANK], loc_h[EXACT_STAGE][PCL_LOC_WAY]};

  for (genvar m = 0; m < MEMS; m++) begin : g_exact
    logic cs;
    logic we;
    logic [ROW_W-1:0] addr;
    logic entry;
    logic w_targets;
    logic written_q;

    if (m == 0) begin : g_mem0
      assign cs   = u_exact.g_mem[0].u_ram.ram_cs;
      assign we   = u_exact.g_mem[0].u_ram.ram_we;
      assign addr = u_exact.g_mem[0].u_ram.ram_addr;
    end else if (m == 1) begin : g_mem1
      assign cs   = u_exact.g_mem[1].u_ram.ram_cs;
      assign we   = u_exact.g_mem[1].u_ram.ram_we;
      assign addr = u_exact.g_mem[1].u_ram.ram_addr;
    end else if (m == 2) begin : g_mem2
      assign cs   = u_exact.g_mem[2].u_ram.ram_cs;
      assign we   = u_exact.g_mem[2].u_ram.ram_we;
      assign addr = u_exact.g_mem[2].u_ram.ram_addr;
    end else begin : g_mem3
      assign cs   = u_exact.g_mem[3].u_ram.ram_cs;
      assign we   = u_exact.g_mem[3].u_ram.ram_we;
      assign addr = u_exact.g_mem[3].u_ram.ram_addr;
    end

    assign entry = exact_mem == 2'(m);
    assign w_targets = w_kind_q == PCL_KIND_XCLEAR ||
        (w_kind_q == PCL_KIND_XWRITE && {w_loc_q[PCL_LOC_BANK], w_loc_q[PCL_LOC_WAY]} == 2'(m));

    // The picked token's write, as seen at the memory
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q <= 1'b0;
      end else if (w_seen_q && w_targets && w_age_q == AGE_W'(EXACT_STAGE) && cs && we) begin
        written_q <= 1'b1;
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_exact_lookup : assert (!exact_lookup || (cs && !we));
        a_exact_read :
        assert (!(kind_h[EXACT_STAGE] == PCL_KIND_XREAD && entry) ||
                               (cs && !we && addr == exact_row));
        a_exact_write :
        assert (!(kind_h[EXACT_STAGE] == PCL_KIND_XWRITE && entry) ||
                                (cs && we && addr == exact_row));
        a_exact_clear :
        assert (kind_h[EXACT_STAGE] != PCL_KIND_XCLEAR || (cs && we && addr == exact_row));
        a_exact_select :
        assert (!cs || exact_lookup ||
                                 kind_h[EXACT_STAGE] == PCL_KIND_XCLEAR ||
                                 ((kind_h[EXACT_STAGE] == PCL_KIND_XREAD ||
                                   kind_h[EXACT_STAGE] == PCL_KIND_XWRITE) && entry));
        a_exact_order :
        assert (!(k_seen_q && k_age_q == AGE_W'(EXACT_STAGE) && cs && !we &&
                                  w_seen_q && w_targets) || written_q == k_after_w_q);
        h_exact_written :
        assert (written_q == (w_seen_q && w_targets && w_age_q > AGE_W'(EXACT_STAGE)));
      end
    end
  end

  // Trie: level L meets every slot at its own stage
  for (genvar l = 0; l < LEVELS; l++) begin : g_trie
    localparam STAGE = TRIE_FIRST_STAGE + TRIE_LEVEL_STAGES * l;

    logic cs;
    logic we;
    logic [PCL_TRIE_INDEX_W-1:0] addr;
    logic key;
    logic mine;
    logic w_targets;
    logic written_q;
    logic [PCL_TRIE_INDEX_W-1:0] index;

    if (l == 0) begin : g_level0
      assign cs   = u_trie.u_level0.u_ram.ram_cs;
      assign we   = u_trie.u_level0.u_ram.ram_we;
      assign addr = PCL_TRIE_INDEX_W'(u_trie.u_level0.u_ram.ram_addr);
    end else begin : g_level
      assign cs   = u_trie.g_level[l].u_level.u_ram.ram_cs;
      assign we   = u_trie.g_level[l].u_level.u_ram.ram_we;
      assign addr = PCL_TRIE_INDEX_W'(u_trie.g_level[l].u_level.u_ram.ram_addr);
    end

    assign key = kind_h[STAGE] == PCL_KIND_KEY;
    assign mine = loc_h[STAGE][PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W] == PCL_TRIE_LEVEL_W'(l);
    assign index = loc_h[STAGE][PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W];
    assign w_targets = w_kind_q == PCL_KIND_TWRITE &&
        w_loc_q[PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W] == PCL_TRIE_LEVEL_W'(l);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q <= 1'b0;
      end else if (w_seen_q && w_targets && w_age_q == AGE_W'(STAGE) && cs && we) begin
        written_q <= 1'b1;
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_trie_write :
        assert (!(kind_h[STAGE] == PCL_KIND_TWRITE && mine) || (cs && we && addr == index));
        a_trie_read :
        assert (!(kind_h[STAGE] == PCL_KIND_TREAD && mine) || (cs && !we && addr == index));
        a_trie_key : assert (!key || !(cs && we));
        a_trie_select :
        assert (!cs || key || ((kind_h[STAGE] == PCL_KIND_TREAD ||
                                                kind_h[STAGE] == PCL_KIND_TWRITE) && mine));
        a_trie_order :
        assert (!(k_seen_q && k_age_q == AGE_W'(STAGE) && cs && !we &&
                                 w_seen_q && w_targets) || written_q == k_after_w_q);
        h_trie_written : assert (written_q == (w_seen_q && w_targets && w_age_q > AGE_W'(STAGE)));
      end
    end

    if (l == 0) begin : g_top
      always @(posedge clk) begin
        if (rst_n) begin
          a_trie_top : assert (!key || (cs && !we && addr == PCL_TRIE_INDEX_W'(top_q)));
        end
      end
    end
  end

  // Rule table
  logic rule_cs;
  logic rule_we;
  logic [RULE_ADDR_W-1:0] rule_addr;
  logic rule_mine;
  logic [RULE_ADDR_W-1:0] rule_index;
  logic rule_w_targets;
  logic rule_written_q;

  assign rule_cs = u_rule.u_rules.ram_cs;
  assign rule_we = u_rule.u_rules.ram_we;
  assign rule_addr = u_rule.u_rules.ram_addr;
  assign rule_mine = kind_h[RULE_STAGE] == PCL_KIND_RREAD || kind_h[RULE_STAGE] == PCL_KIND_RWRITE;
  assign rule_index = loc_h[RULE_STAGE][PCL_LOC_INDEX_LSB+:RULE_ADDR_W];
  assign rule_w_targets = w_kind_q == PCL_KIND_RWRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_written_q <= 1'b0;
    end else if (w_seen_q && rule_w_targets && w_age_q == AGE_W'(RULE_STAGE) && rule_cs &&
                 rule_we) begin
      rule_written_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_rule_write :
      assert (kind_h[RULE_STAGE] != PCL_KIND_RWRITE ||
                             (rule_cs && rule_we && rule_addr == rule_index));
      a_rule_read :
      assert (kind_h[RULE_STAGE] != PCL_KIND_RREAD ||
                            (rule_cs && !rule_we && rule_addr == rule_index));
      a_rule_key : assert (kind_h[RULE_STAGE] != PCL_KIND_KEY || !(rule_cs && rule_we));
      a_rule_select : assert (!rule_cs || rule_mine || kind_h[RULE_STAGE] == PCL_KIND_KEY);
      a_rule_order :
      assert (!(k_seen_q && k_age_q == AGE_W'(RULE_STAGE) && rule_cs &&
                               !rule_we && w_seen_q && rule_w_targets) ||
                             rule_written_q == k_after_w_q);
      a_rule_written :
      assert (rule_written_q == (w_seen_q && rule_w_targets && w_age_q > AGE_W'(RULE_STAGE)));
    end
  end

  // Verdicts: one per key, at one stage, so in key order
  always @(posedge clk) begin
    if (rst_n) begin
      a_verdict_order : assert (rul_vd_valid == (kind_h[VERDICT_STAGE] == PCL_KIND_KEY));
    end
  end

  // Picked key: fields at issue, the default rule then in force, and the
  // table hits at the rule choice
  logic [PCL_RULE_W-1:0] default_q;
  logic [PCL_RULE_W-1:0] k_default_q;
  logic [PCL_SA_W-1:0] k_sa_q;
  logic k_prot_q;
  logic [PCL_PROTO_W-1:0] k_proto_q;
  logic [INFO_W-1:0] k_info;
  logic k_exact_q;
  logic k_prefix_q;
  logic [PCL_HIT_W-1:0] k_hit;

  always_ff @(posedge clk) begin
    if (k_pick) begin
      k_default_q <= default_q;
      k_sa_q <= iss_sa;
      k_prot_q <= iss_prot;
      k_proto_q <= iss_key[PCL_KEY_PROTO_LSB+:PCL_PROTO_W];
    end
    if (k_seen_q && k_age_q == AGE_W'(PCL_LAT_LOOKUP)) begin
      k_exact_q  <= exa_hit;
      k_prefix_q <= tri_hit;
    end
  end

  assign k_info = {k_proto_q, k_prot_q, k_sa_q};
  assign k_hit  = k_exact_q ? PCL_HIT_EXACT : k_prefix_q ? PCL_HIT_PREFIX : PCL_HIT_DEFAULT;

  always @(posedge clk) begin
    if (rst_n && k_seen_q && k_age_q == AGE_W'(VERDICT_STAGE)) begin
      a_verdict_picked : assert (rul_vd_valid);
      a_verdict_source : assert (rul_vd_data[PCL_VERDICT_HIT_LSB+:PCL_HIT_W] == k_hit);
    end
  end

  // ADDR_SEL model, set by the tokens as they are issued
  logic addr_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_sel_q <= 1'b0;
    end else if (iss_kind == PCL_KIND_ADDR_SEL) begin
      addr_sel_q <= iss_data[0];
    end
  end

  // The issue unit takes the new setting one cycle ahead of the model, as the
  // token enters the issue register
  always @(posedge clk) begin
    if (rst_n) begin
      h_addr_sel :
      assert (u_issue.iss_addr_sel == (iss_kind == PCL_KIND_ADDR_SEL ? iss_data[0] : addr_sel_q));
      a_config_addr :
      assert (iss_kind != PCL_KIND_KEY || iss_addr == (addr_sel_q ?
          iss_key[PCL_KEY_DST_LSB+:PCL_ADDR_W] : iss_key[PCL_KEY_SRC_LSB+:PCL_ADDR_W]));
    end
  end

  // DEFAULT model, set by the tokens as they are issued, and its history
  logic [PCL_RULE_W-1:0] default_h[PCL_LAT_LOOKUP+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_q <= '0;
    end else if (iss_kind == PCL_KIND_DEFAULT) begin
      default_q <= iss_data[PCL_RULE_W-1:0];
    end
  end

  assign default_h[0] = default_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= PCL_LAT_LOOKUP; s++) default_h[s] <= '0;
    end else begin
      for (int s = 1; s <= PCL_LAT_LOOKUP; s++) default_h[s] <= default_h[s-1];
    end
  end

  // Rule unit sideband ring: the slot issued s cycles ago sits s entries
  // behind the pointer
  for (genvar s = 1; s <= RING; s++) begin : g_ring
    logic [ RING_PTR_W-1:0] entry;
    logic [ PCL_KIND_W-1:0] kind;
    logic [ PCL_RULE_W-1:0] word;
    logic [RULE_ADDR_W-1:0] index;

    assign entry = u_rule.ring_ptr_q >= RING_PTR_W'(s) ? u_rule.ring_ptr_q - RING_PTR_W'(s) :
        u_rule.ring_ptr_q + RING_PTR_W'(RING - s);
    assign kind = u_rule.ring_kind_q[entry];
    assign word = u_rule.ring_word_q[entry];
    assign index = u_rule.ring_index_q[entry];

    always @(posedge clk) begin
      if (rst_n) begin
        h_ring_kind : assert (kind == kind_h[s]);
        h_ring_index :
        assert (!(kind_h[s] == PCL_KIND_RREAD || kind_h[s] == PCL_KIND_RWRITE) ||
                               index == loc_h[s][PCL_LOC_INDEX_LSB+:RULE_ADDR_W]);
        h_ring_chain :
        assert (default_h[s-1] == (kind_h[s] == PCL_KIND_DEFAULT ? word : default_h[s]));
        h_ring_key :
        assert (!(k_seen_q && k_age_q == AGE_W'(s)) ||
                             (word[INFO_W-1:0] == k_info && default_h[s] == k_default_q));
      end
    end
  end

  // Choice register, the default register and the key stages behind them
  always @(posedge clk) begin
    if (rst_n) begin
      h_ring_ptr : assert (u_rule.ring_ptr_q < RING_PTR_W'(RING));
      h_ring_side_kind : assert (u_rule.side_kind_q == kind_h[PCL_LAT_LOOKUP]);
      h_ring_side_index :
      assert (!(kind_h[PCL_LAT_LOOKUP] == PCL_KIND_RREAD ||
                                   kind_h[PCL_LAT_LOOKUP] == PCL_KIND_RWRITE) ||
                                 u_rule.side_index_q ==
                                 loc_h[PCL_LAT_LOOKUP][PCL_LOC_INDEX_LSB+:RULE_ADDR_W]);
      h_ring_side_chain :
      assert (default_h[PCL_LAT_LOOKUP-1] == (kind_h[PCL_LAT_LOOKUP] == PCL_KIND_DEFAULT ?
          u_rule.side_word_q : default_h[PCL_LAT_LOOKUP]));
      h_ring_side_key :
      assert (!(k_seen_q && k_age_q == AGE_W'(PCL_LAT_LOOKUP)) ||
                               (u_rule.side_word_q[INFO_W-1:0] == k_info &&
                                default_h[PCL_LAT_LOOKUP] == k_default_q));
      h_ring_default : assert (u_rule.default_q == default_h[PCL_LAT_LOOKUP]);
      h_ring_key_s1 : assert (u_rule.key_s1 == (kind_h[PCL_LAT_LOOKUP+1] == PCL_KIND_KEY));
      h_ring_key_s2 : assert (u_rule.key_s2 == (kind_h[PCL_LAT_LOOKUP+2] == PCL_KIND_KEY));
      h_ring_key_s3 : assert (u_rule.key_s3 == (kind_h[PCL_LAT_LOOKUP+3] == PCL_KIND_KEY));
      h_ring_pick_s1 :
      assert (!(k_seen_q && k_age_q == AGE_W'(PCL_LAT_LOOKUP + 1)) ||
                              (u_rule.info_s1 == k_info && u_rule.default_s1 == k_default_q &&
                               u_rule.hit_s1 == k_hit &&
                               u_rule.table_s1 == (k_exact_q || k_prefix_q)));
      h_ring_pick_s2 :
      assert (!(k_seen_q && k_age_q == AGE_W'(PCL_LAT_LOOKUP + 2)) ||
                              (u_rule.info_s2 == k_info && u_rule.default_s2 == k_default_q &&
                               u_rule.hit_s2 == k_hit &&
                               u_rule.table_s2 == (k_exact_q || k_prefix_q)));
      h_ring_pick_s3 :
      assert (!(k_seen_q && k_age_q == AGE_W'(PCL_LAT_LOOKUP + 3)) ||
                              (u_rule.info_s3 == k_info && u_rule.default_s3 == k_default_q &&
                               u_rule.hit_s3 == k_hit &&
                               u_rule.table_s3 == (k_exact_q || k_prefix_q)));
    end
  end

  // The picked key without a table hit gets the default rule of its issue
  logic [PCL_REASON_W-1:0] want_reason;
  logic want_permit;

  always @(*) begin
    want_permit = 1'b0;
    if (!k_default_q[PCL_RULE_PERMIT]) begin
      want_reason = PCL_REASON_DEFAULT;
    end else if (k_default_q[PCL_RULE_SA_CHECK] &&
                 (!k_prot_q || k_sa_q != k_default_q[PCL_RULE_SA_LSB+:PCL_SA_W])) begin
      want_reason = PCL_REASON_SA;
    end else if (k_default_q[PCL_RULE_PROTO_CHECK] &&
                 k_proto_q != k_default_q[PCL_RULE_PROTO_LSB+:PCL_PROTO_W]) begin
      want_reason = PCL_REASON_PROTO;
    end else begin
      want_reason = PCL_REASON_NONE;
      want_permit = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && k_seen_q && k_age_q == AGE_W'(VERDICT_STAGE)) begin
      a_config_default :
      assert (k_exact_q || k_prefix_q ||
                                 (rul_vd_data[PCL_VERDICT_PERMIT] == want_permit &&
                                  rul_vd_data[PCL_VERDICT_REASON_LSB+:PCL_REASON_W] ==
                                  want_reason && (!want_permit ||
                                  rul_vd_data[PCL_VERDICT_CLASS_LSB+:PCL_CLASS_W] ==
                                  k_default_q[PCL_RULE_CLASS_LSB+:PCL_CLASS_W])));
    end
  end

endmodule
