// Bound assertions for al_pcl

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
// Whole buses come in and only some fields are checked
/* verilator lint_off UNUSEDSIGNAL */
module al_pcl_chk (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pready,
    pslverr,
    irq,
    run_n,
    clk_en,
    key_valid,
    desc_push,
    desc_ready,
    desc_level,
    verdict_push,
    verdict_ready,
    verdict_level,
    fifo_push,
    fifo_ready,
    ram_cs,
    fifo_wen,
    fifo_ren,
    iss_kind,
    iss_key,
    iss_addr,
    iss_addr_sel,
    tok_valid,
    tok_kind,
    tok_data,
    tok_ready,
    rule_cs,
    rule_we,
    verdict_valid,
    iss_sa,
    iss_prot,
    iss_data,
    exa_hit,
    tri_hit,
    verdict_data
);

  `include "al_pcl_defs.vh"

  // Four exact memories, seven trie levels and the rule table
  localparam RAMS = PCL_EXACT_BANKS * PCL_EXACT_WAYS + PCL_TRIE_LEVELS + 1;
  localparam QUEUE_W = 7;
  localparam KEY_GAP = 3;
  localparam RULE_STAGE = PCL_LAT_LOOKUP + 1;
  localparam VERDICT_STAGE = PCL_LAT_LOOKUP + 4;

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [PCL_DATA_W-1:0] s_axis_tdata;
  input logic [PCL_KEEP_W-1:0] s_axis_tkeep;
  input logic s_axis_tlast;
  input logic [PCL_S_USER_W-1:0] s_axis_tuser;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [PCL_DATA_W-1:0] m_axis_tdata;
  input logic [PCL_KEEP_W-1:0] m_axis_tkeep;
  input logic m_axis_tlast;
  input logic [PCL_M_USER_W-1:0] m_axis_tuser;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [PCL_APB_ADDR_W-1:0] paddr;
  input logic [PCL_APB_DATA_W-1:0] pwdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic run_n;
  input logic clk_en;
  input logic key_valid;
  input logic desc_push;
  input logic desc_ready;
  input logic [QUEUE_W-1:0] desc_level;
  input logic verdict_push;
  input logic verdict_ready;
  input logic [QUEUE_W-1:0] verdict_level;
  input logic fifo_push;
  input logic fifo_ready;
  input logic [RAMS-1:0] ram_cs;
  input logic fifo_wen;
  input logic fifo_ren;
  input logic [PCL_KIND_W-1:0] iss_kind;
  input logic [PCL_KEY_W-1:0] iss_key;
  input logic [PCL_ADDR_W-1:0] iss_addr;
  input logic iss_addr_sel;
  input logic tok_valid;
  input logic [PCL_KIND_W-1:0] tok_kind;
  input logic [PCL_TOK_DATA_W-1:0] tok_data;
  input logic tok_ready;
  input logic rule_cs;
  input logic rule_we;
  input logic verdict_valid;
  input logic [PCL_SA_W-1:0] iss_sa;
  input logic iss_prot;
  input logic [PCL_TOK_DATA_W-1:0] iss_data;
  input logic exa_hit;
  input logic tri_hit;
  input logic [PCL_VERDICT_W-1:0] verdict_data;

  logic m_stall;
  logic s_stall;
  logic [PCL_DATA_W+PCL_KEEP_W+1+PCL_M_USER_W-1:0] m_payload;
  logic [PCL_DATA_W+PCL_KEEP_W+1+PCL_S_USER_W-1:0] s_payload;

  assign m_stall   = m_axis_tvalid && !m_axis_tready;
  assign s_stall   = s_axis_tvalid && !s_axis_tready;
  assign m_payload = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};
  assign s_payload = {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser};

  // Datapath signals are sampled on clk in cycles with clk_en set, which end
  // in a gated clock edge. Sampling on the gated clock itself raced with the
  // flops that clk updates in the same step.

  // A reset that is low from time zero has no falling edge, so the flops
  // behind it are reset only at the first clock edge. The reset checks start
  // after that edge.
  /* verilator lint_off PROCASSINIT */
  logic primed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    primed_q <= 1'b1;
  end

  // Checks start when rst_n rises after a falling edge of the internal
  // reset. Before that the flops behind it hold their power-up state, which
  // no property describes, and the internal reset can rise from its power-up
  // value with no reset applied. A run that never gives that edge is reported.
  /* verilator lint_off PROCASSINIT */
  logic fallen_q = 1'b0;
  logic armed_q = 1'b0;
  int   unarmed_edges = 0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always @(negedge run_n) begin
    fallen_q <= 1'b1;
  end

  always @(posedge rst_n) begin
    if (fallen_q) armed_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !armed_q && unarmed_edges < 64) begin
      unarmed_edges <= unarmed_edges + 1;
      if (unarmed_edges == 63) $error("no falling edge of run_n seen, so the checks are off");
    end
  end

  assign armed = run_n && armed_q;

  // Streams
  // Multi-cycle properties go through flops that the reset clears, so that
  // no value kept by the tool from before a reset is compared after it
  logic s_stall_q;
  logic m_stall_q;
  logic [$bits(s_payload)-1:0] s_payload_q;
  logic [$bits(m_payload)-1:0] m_payload_q;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      s_stall_q <= 1'b0;
      m_stall_q <= 1'b0;
    end else begin
      s_stall_q <= s_stall;
      m_stall_q <= m_stall;
    end
  end

  always_ff @(posedge clk) begin
    s_payload_q <= s_payload;
    m_payload_q <= m_payload;
  end

  a_s_held :
  assert property (@(posedge clk) disable iff (!armed)
      s_stall_q |-> s_axis_tvalid && s_payload == s_payload_q)
  else $error("s_axis source dropped tvalid or changed its payload before tready");

  a_m_held :
  assert property (@(posedge clk) disable iff (!armed)
      m_stall_q |-> m_axis_tvalid && m_payload == m_payload_q)
  else $error("m_axis_tvalid dropped or payload changed before tready");

  a_s_reset :
  assert property (@(posedge clk) primed_q && !run_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_m_reset :
  assert property (@(posedge clk) primed_q && !run_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_m_keep :
  assert property (@(posedge clk) disable iff (!armed)
      m_axis_tvalid |-> m_axis_tkeep != '0 && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0) &&
      (m_axis_tlast || m_axis_tkeep == '1))
  else $error("m_axis_tkeep %b not contiguous from bit 0 or partial before tlast", m_axis_tkeep);

  // tuser holds on every beat of a packet
  logic m_inside_q;
  logic [PCL_M_USER_W-1:0] m_user_q;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      m_inside_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      m_inside_q <= !m_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready) m_user_q <= m_axis_tuser;
  end

  a_m_user :
  assert property (@(posedge clk) disable iff (!armed)
      m_axis_tvalid && m_inside_q |-> m_axis_tuser == m_user_q)
  else $error("m_axis_tuser changed within a packet");

  // APB: no wait state outside reset, responses only in the access phase
  logic setup_q;
  logic setup_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      setup_run_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
      setup_run_q <= psel && !penable && run_n;
    end
  end

  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!armed)
      setup_q && setup_run_q && psel && penable |-> pready)
  else $error("APB access phase at 0x%03h without pready", paddr);

  a_apb_ready_access :
  assert property (@(posedge clk) disable iff (!armed) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_apb_error_ready :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> pready)
  else $error("pslverr without pready");

  a_apb_reset :
  assert property (@(posedge clk) primed_q && !run_n |-> !pready && !irq)
  else $error("pready or irq high in reset");

  logic [PCL_APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [PCL_APB_DATA_W-1:0] pwdata_q;

  always_ff @(posedge clk) begin
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
  end

  a_apb_master :
  assert property (@(posedge clk) disable iff (!armed)
      setup_q |-> psel && penable && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q)
  else $error("APB master left the setup phase without a stable access phase");

  // Queues and the packet FIFO are never pushed while full
  a_desc_room :
  assert property (@(posedge clk) disable iff (!armed) clk_en && desc_push |-> desc_ready)
  else $error("descriptor pushed into a full queue");

  a_desc_depth :
  assert property (@(posedge clk) disable iff (!armed) clk_en |-> desc_level <= QUEUE_W'(PCL_DESC_DEPTH))
  else $error("descriptor queue holds %0d", desc_level);

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!armed) clk_en && verdict_push |-> verdict_ready)
  else $error("verdict pushed into a full queue");

  a_verdict_depth :
  assert property (@(posedge clk) disable iff (!armed) clk_en |-> verdict_level <= QUEUE_W'(PCL_VERDICT_DEPTH))
  else $error("verdict queue holds %0d", verdict_level);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!armed) clk_en && fifo_push |-> fifo_ready)
  else $error("beat pushed into a full packet FIFO");

  // Keys at least three cycles apart, at the parser
  logic key_q1;
  logic key_q2;
  logic sel_taken_q;
  logic sel_data_q;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      key_q1 <= 1'b0;
      key_q2 <= 1'b0;
      sel_taken_q <= 1'b0;
    end else if (clk_en) begin
      key_q1 <= key_valid;
      key_q2 <= key_q1;
      sel_taken_q <= tok_valid && tok_ready && tok_kind == PCL_KIND_ADDR_SEL;
    end
  end

  always_ff @(posedge clk) begin
    if (clk_en) sel_data_q <= tok_data[0];
  end

  a_key_spacing :
  assert property (@(posedge clk) disable iff (!armed) clk_en && key_valid |-> !key_q1 && !key_q2)
  else $error("parser keys less than %0d cycles apart", KEY_GAP);

  // A chip select in a cycle without a gated clock edge is no access
  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    a_ram_clock :
    assert property (@(posedge clk) disable iff (!armed) ram_cs[r] |-> clk_en)
    else $error("RAM %0d selected while the datapath clock is stopped", r);
  end

  a_fifo_clock :
  assert property (@(posedge clk) disable iff (!armed) fifo_wen || fifo_ren |-> clk_en)
  else $error("packet FIFO RAM enabled while the datapath clock is stopped");

  // Issue: a key takes the slot, a token only a free one, and a key carries
  // the address picked by the ADDR_SEL tokens issued before it
  logic addr_sel_q;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      addr_sel_q <= 1'b0;
    end else if (clk_en && iss_kind == PCL_KIND_ADDR_SEL) begin
      addr_sel_q <= iss_data[0];
    end
  end

  a_token_slot :
  assert property (@(posedge clk) disable iff (!armed) clk_en && tok_ready |-> !key_valid)
  else $error("token taken beside a key");

  a_key_slot :
  assert property (@(posedge clk) disable iff (!armed) clk_en && key_q1 |-> iss_kind == PCL_KIND_KEY)
  else $error("key did not take the issue slot");

  a_key_address :
  assert property (@(posedge clk) disable iff (!armed) clk_en && iss_kind == PCL_KIND_KEY |-> iss_addr == (addr_sel_q ?
      iss_key[PCL_KEY_DST_LSB+:PCL_ADDR_W] : iss_key[PCL_KEY_SRC_LSB+:PCL_ADDR_W]))
  else $error("key issued with the address that ADDR_SEL %0d did not pick", addr_sel_q);

  a_addr_sel_held :
  assert property (@(posedge clk) disable iff (!armed) clk_en |-> iss_addr_sel == (iss_kind == PCL_KIND_ADDR_SEL ?
      iss_data[0] : addr_sel_q))
  else $error("iss_addr_sel moved without an ADDR_SEL token");

  a_addr_sel :
  assert property (@(posedge clk) disable iff (!armed) clk_en && sel_taken_q |-> iss_addr_sel == sel_data_q)
  else $error("ADDR_SEL token did not set iss_addr_sel");

  // Rule table at one stage for keys and tokens, one verdict per key in order
  logic [PCL_KIND_W-1:0] kind_h[VERDICT_STAGE+1];

  assign kind_h[0] = iss_kind;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      for (int s = 1; s <= VERDICT_STAGE; s++) kind_h[s] <= PCL_KIND_NONE;
    end else if (clk_en) begin
      for (int s = 1; s <= VERDICT_STAGE; s++) kind_h[s] <= kind_h[s-1];
    end
  end

  a_rule_write :
  assert property (@(posedge clk) disable iff (!armed) clk_en && kind_h[RULE_STAGE] == PCL_KIND_RWRITE |-> rule_cs && rule_we)
  else $error("RWRITE did not write the rule table at stage %0d", RULE_STAGE);

  a_rule_read :
  assert property (@(posedge clk) disable iff (!armed) clk_en && kind_h[RULE_STAGE] == PCL_KIND_RREAD |-> rule_cs && !rule_we)
  else $error("RREAD did not read the rule table at stage %0d", RULE_STAGE);

  a_rule_select :
  assert property (@(posedge clk) disable iff (!armed) clk_en && rule_cs |-> kind_h[RULE_STAGE] == PCL_KIND_KEY || kind_h[RULE_STAGE] == PCL_KIND_RREAD ||
      kind_h[RULE_STAGE] == PCL_KIND_RWRITE)
  else $error("rule table selected with no slot that uses it");

  a_rule_key :
  assert property (@(posedge clk) disable iff (!armed) clk_en && kind_h[RULE_STAGE] == PCL_KIND_KEY |-> !(rule_cs && rule_we))
  else $error("rule table written by a key");

  a_verdict_order :
  assert property (@(posedge clk) disable iff (!armed) clk_en |-> verdict_valid == (kind_h[VERDICT_STAGE] == PCL_KIND_KEY))
  else $error("verdict not %0d cycles after its key", VERDICT_STAGE);

  // Every key's verdict names the source of its rule, and a key without a hit
  // gets the default rule as of its issue
  logic [PCL_RULE_W-1:0] default_q;
  logic [PCL_RULE_W-1:0] rule_h[VERDICT_STAGE+1];
  logic [PCL_SA_W-1:0] sa_h[VERDICT_STAGE+1];
  logic prot_h[VERDICT_STAGE+1];
  logic [PCL_PROTO_W-1:0] proto_h[VERDICT_STAGE+1];
  logic exact_h[VERDICT_STAGE+1];
  logic prefix_h[VERDICT_STAGE+1];
  logic [PCL_RULE_W-1:0] rule;
  logic [PCL_REASON_W-1:0] want_reason;
  logic want_permit;
  logic [PCL_HIT_W-1:0] want_hit;

  always_ff @(posedge clk or negedge run_n) begin
    if (!run_n) begin
      default_q <= '0;
    end else if (clk_en && iss_kind == PCL_KIND_DEFAULT) begin
      default_q <= iss_data[PCL_RULE_W-1:0];
    end
  end

  assign rule_h[0] = default_q;
  assign sa_h[0] = iss_sa;
  assign prot_h[0] = iss_prot;
  assign proto_h[0] = iss_key[PCL_KEY_PROTO_LSB+:PCL_PROTO_W];
  assign exact_h[0] = 1'b0;
  assign prefix_h[0] = 1'b0;

  always_ff @(posedge clk) begin
    if (clk_en) begin
      for (int s = 1; s <= VERDICT_STAGE; s++) begin
        rule_h[s] <= rule_h[s-1];
        sa_h[s] <= sa_h[s-1];
        prot_h[s] <= prot_h[s-1];
        proto_h[s] <= proto_h[s-1];
        exact_h[s] <= s == PCL_LAT_LOOKUP + 1 ? exa_hit : exact_h[s-1];
        prefix_h[s] <= s == PCL_LAT_LOOKUP + 1 ? tri_hit : prefix_h[s-1];
      end
    end
  end


  assign rule = rule_h[VERDICT_STAGE];
  assign want_hit = exact_h[VERDICT_STAGE] ? PCL_HIT_EXACT :
      prefix_h[VERDICT_STAGE] ? PCL_HIT_PREFIX : PCL_HIT_DEFAULT;

  always_comb begin
    want_permit = 1'b0;
    if (!rule[PCL_RULE_PERMIT]) begin
      want_reason = PCL_REASON_DEFAULT;
    end else if (rule[PCL_RULE_SA_CHECK] &&
                 (!prot_h[VERDICT_STAGE] || sa_h[VERDICT_STAGE] != rule[PCL_RULE_SA_LSB+:PCL_SA_W])) begin
      want_reason = PCL_REASON_SA;
    end else if (rule[PCL_RULE_PROTO_CHECK] &&
                 proto_h[VERDICT_STAGE] != rule[PCL_RULE_PROTO_LSB+:PCL_PROTO_W]) begin
      want_reason = PCL_REASON_PROTO;
    end else begin
      want_reason = PCL_REASON_NONE;
      want_permit = 1'b1;
    end
  end

  a_verdict_source :
  assert property (@(posedge clk) disable iff (!armed) clk_en && verdict_valid |-> verdict_data[PCL_VERDICT_HIT_LSB+:PCL_HIT_W] == want_hit)
  else
    $error(
        "verdict hit source %0d, want %0d", verdict_data[PCL_VERDICT_HIT_LSB+:PCL_HIT_W], want_hit
    );

  a_verdict_default :
  assert property (@(posedge clk) disable iff (!armed) clk_en && verdict_valid && want_hit == PCL_HIT_DEFAULT |->
      verdict_data[PCL_VERDICT_PERMIT] == want_permit &&
      verdict_data[PCL_VERDICT_REASON_LSB+:PCL_REASON_W] == want_reason &&
      (!want_permit || verdict_data[PCL_VERDICT_CLASS_LSB+:PCL_CLASS_W] ==
       rule[PCL_RULE_CLASS_LSB+:PCL_CLASS_W]))
  else $error("default verdict %04h against default rule %08h", verdict_data, rule);

endmodule

bind al_pcl al_pcl_chk u_pcl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .run_n(u_rst_sync.rst_n_out),
    .clk_en(u_clk_gate.clk_en),
    .key_valid(u_parse.par_key_valid),
    .desc_push(u_out.u_desc_queue.in_valid),
    .desc_ready(u_out.u_desc_queue.in_ready),
    .desc_level(7'(u_out.u_desc_queue.level)),
    .verdict_push(u_out.u_verdict_queue.in_valid),
    .verdict_ready(u_out.u_verdict_queue.in_ready),
    .verdict_level(7'(u_out.u_verdict_queue.level)),
    .fifo_push(u_fifo.in_valid),
    .fifo_ready(u_fifo.in_ready),
    .ram_cs({
      u_rule.u_rules.ram_cs,
      u_trie.g_level[6].u_level.u_ram.ram_cs,
      u_trie.g_level[5].u_level.u_ram.ram_cs,
      u_trie.g_level[4].u_level.u_ram.ram_cs,
      u_trie.g_level[3].u_level.u_ram.ram_cs,
      u_trie.g_level[2].u_level.u_ram.ram_cs,
      u_trie.g_level[1].u_level.u_ram.ram_cs,
      u_trie.u_level0.u_ram.ram_cs,
      u_exact.g_mem[3].u_ram.ram_cs,
      u_exact.g_mem[2].u_ram.ram_cs,
      u_exact.g_mem[1].u_ram.ram_cs,
      u_exact.g_mem[0].u_ram.ram_cs
    }),
    .fifo_wen(u_fifo.u_ram.ram_wen),
    .fifo_ren(u_fifo.u_ram.ram_ren),
    .iss_kind(u_issue.iss_kind),
    .iss_key(u_issue.iss_key),
    .iss_addr(u_issue.iss_addr),
    .iss_addr_sel(u_issue.iss_addr_sel),
    .tok_valid(u_issue.csr_tok_valid),
    .tok_kind(u_issue.csr_tok_kind),
    .tok_data(u_issue.csr_tok_data),
    .tok_ready(u_issue.iss_tok_ready),
    .rule_cs(u_rule.u_rules.ram_cs),
    .rule_we(u_rule.u_rules.ram_we),
    .verdict_valid(u_rule.rul_vd_valid),
    .iss_sa(u_issue.iss_sa),
    .iss_prot(u_issue.iss_prot),
    .iss_data(u_issue.iss_data),
    .exa_hit(u_exact.exa_hit),
    .tri_hit(u_trie.tri_hit),
    .verdict_data(u_rule.rul_vd_data)
);
