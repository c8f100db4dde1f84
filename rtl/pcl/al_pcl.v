// al_pcl top: inbound policy classifier
//
// The register unit runs on the free-running clock and enables the gated
// clock of the parser, the packet FIFO, the lookup pipeline and the output
// stage. Both clocks come from clk, so nothing crosses through a
// synchronizer, only through the enable and tick rules of al_pcl_csr.
module al_pcl (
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
    pstrb,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "al_pcl_defs.vh"

  localparam SLOTS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam EVT_BYTES_W = 14;
  localparam FIFO_PTR_W = $clog2(PCL_FIFO_DEPTH);
  localparam FIFO_COUNT_W = $clog2(PCL_FIFO_DEPTH + 2) + 1;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [PCL_DATA_W-1:0] s_axis_tdata;
  input wire [PCL_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [PCL_S_USER_W-1:0] s_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [PCL_DATA_W-1:0] m_axis_tdata;
  output wire [PCL_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [PCL_M_USER_W-1:0] m_axis_tuser;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PCL_APB_ADDR_W-1:0] paddr;
  input wire [PCL_APB_DATA_W-1:0] pwdata;
  input wire [PCL_APB_DATA_W/8-1:0] pstrb;
  output wire [PCL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Clock and reset
  wire pcl_rst_n;
  wire gclk;
  wire csr_clk_en;
  wire csr_run;

  al_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(pcl_rst_n)
  );

  al_clk_gate u_clk_gate (
      .clk_in (clk),
      .clk_en (csr_clk_en),
      .test_en(1'b0),
      .clk_out(gclk)
  );

  // Parser
  wire par_s_ready;
  wire par_fifo_valid;
  wire [PCL_FIFO_W-1:0] par_fifo_data;
  wire par_key_valid;
  wire [PCL_KEY_W-1:0] par_key;
  wire [PCL_SA_W-1:0] par_key_sa;
  wire par_key_prot;
  wire par_desc_valid;
  wire [PCL_DESC_W-1:0] par_desc_data;
  wire par_busy;

  // Packet FIFO
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [PCL_FIFO_W-1:0] fifo_out_data;
  wire fifo_busy;

  // Tokens and issue bus
  wire csr_tok_valid;
  wire [PCL_KIND_W-1:0] csr_tok_kind;
  wire [PCL_LOC_W-1:0] csr_tok_loc;
  wire [PCL_TOK_DATA_W-1:0] csr_tok_data;
  wire iss_tok_ready;
  wire [PCL_KIND_W-1:0] iss_kind;
  wire [PCL_KEY_W-1:0] iss_key;
  wire [PCL_ADDR_W-1:0] iss_addr;
  wire [PCL_SA_W-1:0] iss_sa;
  wire iss_prot;
  wire [PCL_LOC_W-1:0] iss_loc;
  wire [PCL_TOK_DATA_W-1:0] iss_data;
  wire iss_addr_sel;
  wire iss_busy;

  // Exact table
  wire exa_hit;
  wire [PCL_RULE_IDX_W-1:0] exa_rule;
  wire exa_ret_valid;
  wire [SLOTS-1:0] exa_ret_match;
  wire [SLOTS-1:0] exa_ret_free;
  wire [PCL_EXACT_ROW_W-1:0] exa_ret_row0;
  wire [PCL_EXACT_ROW_W-1:0] exa_ret_row1;
  wire [PCL_EXACT_ENTRY_W-1:0] exa_ret_entry;
  wire exa_busy;

  // Prefix trie
  wire tri_hit;
  wire [PCL_RULE_IDX_W-1:0] tri_rule;
  wire tri_ret_valid;
  wire [PCL_TRIE_ENTRY_W-1:0] tri_ret_entry;
  wire tri_busy;

  // Rule stage
  wire rul_vd_valid;
  wire [PCL_VERDICT_W-1:0] rul_vd_data;
  wire rul_ret_valid;
  wire [PCL_RULE_W-1:0] rul_ret_word;
  wire rul_busy;

  // Output stage
  wire out_desc_room;
  wire out_fifo_ready;
  wire out_m_tvalid;
  wire out_evt_valid;
  wire out_evt_malformed;
  wire [PCL_HIT_W-1:0] out_evt_hit;
  wire [PCL_REASON_W-1:0] out_evt_reason;
  wire [EVT_BYTES_W-1:0] out_evt_bytes;
  wire out_busy;

  // Registers, free-running clock
  al_pcl_csr u_csr (
      .clk              (clk),
      .rst_n            (pcl_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .s_axis_tvalid    (s_axis_tvalid),
      .csr_clk_en       (csr_clk_en),
      .csr_run          (csr_run),
      .csr_tok_valid    (csr_tok_valid),
      .csr_tok_kind     (csr_tok_kind),
      .csr_tok_loc      (csr_tok_loc),
      .csr_tok_data     (csr_tok_data),
      .iss_tok_ready    (iss_tok_ready),
      .iss_addr_sel     (iss_addr_sel),
      .exa_ret_valid    (exa_ret_valid),
      .exa_ret_match    (exa_ret_match),
      .exa_ret_free     (exa_ret_free),
      .exa_ret_row0     (exa_ret_row0),
      .exa_ret_row1     (exa_ret_row1),
      .exa_ret_entry    (exa_ret_entry),
      .tri_ret_valid    (tri_ret_valid),
      .tri_ret_entry    (tri_ret_entry),
      .rul_ret_valid    (rul_ret_valid),
      .rul_ret_word     (rul_ret_word),
      .out_evt_valid    (out_evt_valid),
      .out_evt_malformed(out_evt_malformed),
      .out_evt_hit      (out_evt_hit),
      .out_evt_reason   (out_evt_reason),
      .out_evt_bytes    (out_evt_bytes),
      .par_busy         (par_busy),
      .fifo_busy        (fifo_busy),
      .iss_busy         (iss_busy),
      .exa_busy         (exa_busy),
      .tri_busy         (tri_busy),
      .rul_busy         (rul_busy),
      .out_busy         (out_busy)
  );

  // Datapath, gated clock
  al_pcl_parse u_parse (
      .clk           (gclk),
      .rst_n         (pcl_rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .par_s_ready   (par_s_ready),
      .csr_run       (csr_run),
      .par_fifo_valid(par_fifo_valid),
      .par_fifo_data (par_fifo_data),
      .fifo_in_ready (fifo_in_ready),
      .par_key_valid (par_key_valid),
      .par_key       (par_key),
      .par_key_sa    (par_key_sa),
      .par_key_prot  (par_key_prot),
      .par_desc_valid(par_desc_valid),
      .par_desc_data (par_desc_data),
      .out_desc_room (out_desc_room),
      .par_busy      (par_busy)
  );

  assign s_axis_tready = par_s_ready && csr_run;

  // The RAM write pins are registered because the beat comes straight from
  // the s_axis input pins. The extra cycle fits the latency budget.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIFO_PTR_W:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  al_fifo_ram #(
      .WIDTH    (PCL_FIFO_W),
      .DEPTH    (PCL_FIFO_DEPTH),
      .WRITE_REG(1)
  ) u_fifo (
      .wclk     (gclk),
      .rclk     (gclk),
      .rst_n    (pcl_rst_n),
      .in_valid (par_fifo_valid),
      .in_ready (fifo_in_ready),
      .in_data  (par_fifo_data),
      .out_valid(fifo_out_valid),
      .out_ready(out_fifo_ready),
      .out_data (fifo_out_data),
      .ram_level(fifo_level)
  );

  // Beats held by the FIFO, RAM and prefetch stage together
  // The FIFO's own level leaves out a read in flight to its prefetch stage,
  // and a clock stopped in that cycle would strand the beat, so we count
  // pushes and pops here instead.
  reg [FIFO_COUNT_W-1:0] fifo_count_q;
  wire fifo_push = par_fifo_valid && fifo_in_ready;
  wire fifo_pop = fifo_out_valid && out_fifo_ready;

  always @(posedge gclk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      fifo_count_q <= {FIFO_COUNT_W{1'b0}};
    end else if (fifo_push != fifo_pop) begin
      fifo_count_q <= fifo_push ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
    end
  end

  assign fifo_busy = (fifo_count_q != {FIFO_COUNT_W{1'b0}});

  al_pcl_issue u_issue (
      .clk          (gclk),
      .rst_n        (pcl_rst_n),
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
      .iss_busy     (iss_busy)
  );

  al_pcl_exact u_exact (
      .clk          (gclk),
      .rst_n        (pcl_rst_n),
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

  al_pcl_trie u_trie (
      .clk          (gclk),
      .rst_n        (pcl_rst_n),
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

  al_pcl_rule u_rule (
      .clk          (gclk),
      .rst_n        (pcl_rst_n),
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

  al_pcl_out u_out (
      .clk              (gclk),
      .rst_n            (pcl_rst_n),
      .par_desc_valid   (par_desc_valid),
      .par_desc_data    (par_desc_data),
      .out_desc_room    (out_desc_room),
      .rul_vd_valid     (rul_vd_valid),
      .rul_vd_data      (rul_vd_data),
      .fifo_out_valid   (fifo_out_valid),
      .fifo_out_data    (fifo_out_data),
      .out_fifo_ready   (out_fifo_ready),
      .m_axis_tvalid    (out_m_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .out_evt_valid    (out_evt_valid),
      .out_evt_malformed(out_evt_malformed),
      .out_evt_hit      (out_evt_hit),
      .out_evt_reason   (out_evt_reason),
      .out_evt_bytes    (out_evt_bytes),
      .out_busy         (out_busy)
  );

  // A beat is offered only in a cycle that ends in a datapath edge, so a
  // transfer can never be seen by the sink and missed by al_pcl_out.
  assign m_axis_tvalid = out_m_tvalid && csr_clk_en;

endmodule
