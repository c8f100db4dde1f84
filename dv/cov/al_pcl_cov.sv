// Cover points of the al_pcl test plan, on the ports of al_pcl and of its units
module al_pcl_cov (
    clk,
    rst_n,
    pcl_rst_n,
    gclk,
    csr_clk_en,
    csr_run,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    par_key_valid,
    par_key,
    par_desc_valid,
    par_desc_data,
    fifo_in_ready,
    out_desc_room,
    iss_kind,
    iss_loc,
    iss_addr_sel,
    out_evt_valid,
    out_evt_malformed,
    out_evt_hit,
    out_evt_reason
);

  /* verilator lint_off UNUSEDPARAM */
  `include "al_pcl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VERSION_LSB = 4;
  localparam VERSION_W = 4;
  localparam IHL_W = 4;
  localparam [PCL_APB_ADDR_W-1:0] CNT_END = PCL_REG_CNT_BASE + 8 * PCL_COUNTERS;
  localparam [PCL_TRIE_INDEX_W-1:0] LAST_ROW = PCL_EXACT_ROWS - 1;
  localparam [PCL_TRIE_INDEX_W-1:0] LAST_L0_ENTRY = PCL_TRIE_L0_ENTRIES - 1;
  localparam [PCL_TRIE_INDEX_W-1:0] LAST_RULE = PCL_RULES - 1;
  localparam [PCL_TRIE_LEVEL_W-1:0] LAST_LEVEL = PCL_TRIE_LEVELS - 1;

  // Buses of which only some fields are covered
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk;
  input logic rst_n;
  input logic pcl_rst_n;
  input logic gclk;
  input logic csr_clk_en;
  input logic csr_run;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [PCL_DATA_W-1:0] s_axis_tdata;
  input logic s_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic m_axis_tlast;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [PCL_APB_ADDR_W-1:0] paddr;
  input logic [PCL_APB_DATA_W-1:0] pwdata;
  input logic [PCL_APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic par_key_valid;
  input logic [PCL_KEY_W-1:0] par_key;
  input logic par_desc_valid;
  input logic [PCL_DESC_W-1:0] par_desc_data;
  input logic fifo_in_ready;
  input logic out_desc_room;
  input logic [PCL_KIND_W-1:0] iss_kind;
  input logic [PCL_LOC_W-1:0] iss_loc;
  input logic iss_addr_sel;
  input logic out_evt_valid;
  input logic out_evt_malformed;
  input logic [PCL_HIT_W-1:0] out_evt_hit;
  input logic [PCL_REASON_W-1:0] out_evt_reason;
  /* verilator lint_on UNUSEDSIGNAL */

  // disable iff samples the reset on the clock, which the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  // Header of the packet the parser is in
  logic s_fire;
  logic first_beat_q;
  logic [VERSION_W-1:0] version_q;
  logic [IHL_W-1:0] ihl_q;

  assign s_fire = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge gclk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      first_beat_q <= 1'b1;
      version_q <= PCL_IP_VERSION;
      ihl_q <= PCL_IHL_MIN;
    end else if (s_fire) begin
      first_beat_q <= s_axis_tlast;
      if (first_beat_q) begin
        version_q <= s_axis_tdata[VERSION_LSB+:VERSION_W];
        ihl_q <= s_axis_tdata[IHL_W-1:0];
      end
    end
  end

  // The descriptor and key of a packet come one cycle after its deciding
  // beat, before the header flops can move on to the next packet.
  logic malformed_desc;
  logic key_ports;
  logic [PCL_PROTO_W-1:0] key_proto;

  assign malformed_desc = par_desc_valid && par_desc_data[PCL_DESC_MALFORMED];
  assign key_proto = par_key[PCL_KEY_PROTO_LSB+:PCL_PROTO_W];
  assign key_ports = !par_key[PCL_KEY_FRAG] && (key_proto == PCL_PROTO_TCP ||
      key_proto == PCL_PROTO_UDP || key_proto == PCL_PROTO_SCTP);

  c_pcl_malformed_version :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) malformed_desc &&
      version_q != PCL_IP_VERSION);
  c_pcl_malformed_ihl :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) malformed_desc &&
      version_q == PCL_IP_VERSION && ihl_q < PCL_IHL_MIN);
  c_pcl_malformed_short :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) malformed_desc &&
      version_q == PCL_IP_VERSION && ihl_q >= PCL_IHL_MIN);
  c_pcl_options :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) par_key_valid && key_ports &&
      ihl_q > PCL_IHL_MIN);
  c_pcl_fragment :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) par_key_valid && par_key[PCL_KEY_FRAG]);

  // Outcome of every packet
  logic looked_up;

  assign looked_up = out_evt_valid && !out_evt_malformed;

  c_pcl_hit_exact :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_hit == PCL_HIT_EXACT);
  c_pcl_hit_prefix :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_hit == PCL_HIT_PREFIX);
  c_pcl_hit_default :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_hit == PCL_HIT_DEFAULT);
  c_pcl_drop_malformed :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) out_evt_valid && out_evt_malformed);
  c_pcl_drop_discard :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_reason == PCL_REASON_DISCARD);
  c_pcl_drop_default :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_reason == PCL_REASON_DEFAULT);
  c_pcl_drop_sa :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_reason == PCL_REASON_SA);
  c_pcl_drop_proto :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) looked_up &&
      out_evt_reason == PCL_REASON_PROTO);

  // APB access phases
  logic [PCL_APB_ADDR_W-1:0] word_addr;
  logic access_end;
  logic refused;
  logic cmd_write;
  logic cmd_accepted;
  logic status_read;
  logic [PCL_CMD_CODE_W-1:0] cmd_code;
  logic code_legal;
  logic in_counters;
  logic read_only;
  logic staging;
  logic mapped;

  assign word_addr = {paddr[PCL_APB_ADDR_W-1:2], 2'b00};
  assign access_end = psel && penable && pready;
  assign refused = access_end && pslverr;
  assign cmd_write = access_end && pwrite && word_addr == PCL_REG_CMD;
  assign cmd_accepted = cmd_write && !pslverr;
  assign status_read = access_end && !pwrite && !pslverr && word_addr == PCL_REG_STATUS;
  assign cmd_code = pwdata[PCL_CMD_CODE_W-1:0];
  assign code_legal = cmd_code >= PCL_CMD_XINSERT && cmd_code <= PCL_CMD_CONFIG;
  assign in_counters = word_addr >= PCL_REG_CNT_BASE && word_addr < CNT_END;
  assign read_only = in_counters ||
      word_addr inside {PCL_REG_ID, PCL_REG_STATUS, PCL_REG_DEFAULT_RULE};
  assign staging = word_addr inside {PCL_REG_KEY0, PCL_REG_KEY1, PCL_REG_KEY2, PCL_REG_KEY3,
      PCL_REG_LOC, PCL_REG_DATA};
  assign mapped = read_only || staging ||
      word_addr inside {PCL_REG_CMD, PCL_REG_IRQ_STATUS, PCL_REG_IRQ_ENABLE, PCL_REG_HYST};

  // LOC as the host wrote it, the init pass, and whether a STATUS read has
  // shown the engine idle since the last accepted command
  logic [PCL_TRIE_INDEX_W-1:0] loc_index_q;
  logic [PCL_TRIE_LEVEL_W-1:0] loc_level_q;
  logic init_q;
  logic init_setup_q;
  logic idle_known_q;

  always_ff @(posedge clk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      loc_index_q <= '0;
      loc_level_q <= '0;
      init_q <= 1'b1;
      init_setup_q <= 1'b1;
      idle_known_q <= 1'b0;
    end else begin
      if (access_end && pwrite && !pslverr && word_addr == PCL_REG_LOC) begin
        loc_index_q <= pwdata[PCL_LOCREG_INDEX_LSB+:PCL_TRIE_INDEX_W];
        loc_level_q <= pwdata[PCL_LOCREG_LEVEL_LSB+:PCL_TRIE_LEVEL_W];
      end
      if (csr_run) begin
        init_q <= 1'b0;
      end
      if (psel && !penable) begin
        init_setup_q <= init_q;
      end
      if (cmd_accepted) begin
        idle_known_q <= 1'b0;
      end else if (status_read && !prdata[PCL_STATUS_INIT] && !prdata[PCL_STATUS_BUSY]) begin
        idle_known_q <= 1'b1;
      end
    end
  end

  // LOC fields of the written code inside their ranges, the level-6 child
  // check of TWRITE left out
  logic loc_ok;

  always_comb begin
    case (cmd_code)
      PCL_CMD_XREAD, PCL_CMD_XWRITE: loc_ok = loc_index_q <= LAST_ROW;
      PCL_CMD_TREAD, PCL_CMD_TWRITE:
      loc_ok = loc_level_q <= LAST_LEVEL && (loc_level_q != '0 || loc_index_q <= LAST_L0_ENTRY);
      PCL_CMD_RREAD, PCL_CMD_RWRITE: loc_ok = loc_index_q <= LAST_RULE;
      default: loc_ok = 1'b1;
    endcase
  end

  // Refused accesses, one point for each cause
  logic cmd_refused;

  assign cmd_refused = cmd_write && pslverr && code_legal;

  c_pcl_err_unmapped :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) refused && !mapped);
  c_pcl_err_read_only :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) refused && pwrite && read_only);
  c_pcl_err_code :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_write && pslverr && !code_legal);
  c_pcl_err_loc :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_refused && !loc_ok &&
      idle_known_q && !init_setup_q);
  c_pcl_err_cmd_busy :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_refused && loc_ok &&
      cmd_code != PCL_CMD_TWRITE && !idle_known_q && !init_setup_q);
  c_pcl_err_init :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_refused && init_setup_q);
  c_pcl_err_staging_busy :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) refused && pwrite && staging);

  // Commands started
  c_pcl_cmd_xinsert :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_XINSERT);
  c_pcl_cmd_xdelete :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_XDELETE);
  c_pcl_cmd_xread :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_XREAD);
  c_pcl_cmd_xwrite :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_XWRITE);
  c_pcl_cmd_tread :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_TREAD);
  c_pcl_cmd_twrite :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_TWRITE);
  c_pcl_cmd_rread :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_RREAD);
  c_pcl_cmd_rwrite :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_RWRITE);
  c_pcl_cmd_clear :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_CLEAR);
  c_pcl_cmd_config :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) cmd_accepted &&
      cmd_code == PCL_CMD_CONFIG);

  // Results, as a STATUS read of a completed command shows them
  logic status_done;
  logic [PCL_RESULT_W-1:0] status_result;

  assign status_done   = status_read && prdata[PCL_STATUS_DONE] && !prdata[PCL_STATUS_BUSY];
  assign status_result = prdata[PCL_STATUS_RESULT_LSB+:PCL_RESULT_W];

  c_pcl_result_inserted :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) status_done &&
      status_result == PCL_RESULT_INSERTED);
  c_pcl_result_updated :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) status_done &&
      status_result == PCL_RESULT_UPDATED);
  c_pcl_result_full :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) status_done &&
      status_result == PCL_RESULT_FULL);
  c_pcl_result_deleted :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) status_done &&
      status_result == PCL_RESULT_DELETED);
  c_pcl_result_not_found :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) status_done &&
      status_result == PCL_RESULT_NOT_FOUND);

  // Issue register: a key right behind a write token, keys during the exact
  // walk of CLEAR, and ADDR_SEL changing
  logic write_token_q;
  logic clearing_q;
  logic addr_sel_q;

  always_ff @(posedge gclk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      write_token_q <= 1'b0;
      clearing_q <= 1'b0;
      addr_sel_q <= 1'b0;
    end else begin
      write_token_q <= iss_kind inside {PCL_KIND_XWRITE, PCL_KIND_XCLEAR, PCL_KIND_TWRITE,
          PCL_KIND_RWRITE, PCL_KIND_DEFAULT, PCL_KIND_ADDR_SEL};
      if (iss_kind == PCL_KIND_XCLEAR) begin
        clearing_q <= iss_loc[PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W] != LAST_ROW;
      end
      addr_sel_q <= iss_addr_sel;
    end
  end

  c_pcl_key_after_write :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) iss_kind == PCL_KIND_KEY &&
      write_token_q);
  c_pcl_clear_traffic :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) iss_kind == PCL_KIND_KEY && clearing_q);
  c_pcl_addr_sel_change :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) iss_addr_sel != addr_sel_q);

  // Queues
  c_pcl_desc_near_full :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) !out_desc_room);
  c_pcl_fifo_full_stalled :
  cover property (@(posedge gclk) disable iff (!pcl_rst_n) !fifo_in_ready && m_axis_tvalid &&
      !m_axis_tready);

  // Wake of the datapath clock after the init pass
  logic clk_en_prev_q;
  logic valid_prev_q;
  logic cmd_prev_q;
  logic woken;

  always_ff @(posedge clk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      clk_en_prev_q <= 1'b0;
      valid_prev_q <= 1'b0;
      cmd_prev_q <= 1'b0;
    end else begin
      clk_en_prev_q <= csr_clk_en;
      valid_prev_q <= s_axis_tvalid;
      cmd_prev_q <= cmd_accepted;
    end
  end

  assign woken = csr_clk_en && !clk_en_prev_q && !init_q;

  c_pcl_wake_packet :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) woken && valid_prev_q);
  c_pcl_wake_cmd :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) woken && cmd_prev_q);

  // Packets part way through either stream, and the first cycles after reset
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLED = {SETTLE_W{1'b1}};

  logic s_open_q;
  logic m_open_q;
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk or negedge pcl_rst_n) begin
    if (!pcl_rst_n) begin
      s_open_q <= 1'b0;
      m_open_q <= 1'b0;
      settle_q <= '0;
    end else begin
      if (settle_q != SETTLED) begin
        settle_q <= settle_q + 1'b1;
      end
      if (s_fire) begin
        s_open_q <= !s_axis_tlast;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        m_open_q <= !m_axis_tlast;
      end
    end
  end

  // Flops start random in the testbench, so we count only after a first
  // reset, and these two start from their declarations. The testbench turns
  // cover points off while the internal reset is held, so cut_q keeps the
  // open packet from before the reset and the point counts in the first
  // cycles after it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  logic cut_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
    if (pcl_rst_n && settle_q == SETTLED) cut_q <= reset_seen_q && (s_open_q || m_open_q);
  end

  c_pcl_reset_mid_packet :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) settle_q != SETTLED && cut_q);
  c_pcl_access_first_cycle :
  cover property (@(posedge clk) disable iff (!pcl_rst_n) reset_seen_q && settle_q == '0 && psel);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind al_pcl al_pcl_cov u_al_pcl_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .pcl_rst_n        (pcl_rst_n),
    .gclk             (gclk),
    .csr_clk_en       (csr_clk_en),
    .csr_run          (csr_run),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tlast     (s_axis_tlast),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tlast     (m_axis_tlast),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .par_key_valid    (par_key_valid),
    .par_key          (par_key),
    .par_desc_valid   (par_desc_valid),
    .par_desc_data    (par_desc_data),
    .fifo_in_ready    (fifo_in_ready),
    .out_desc_room    (out_desc_room),
    .iss_kind         (iss_kind),
    .iss_loc          (iss_loc),
    .iss_addr_sel     (iss_addr_sel),
    .out_evt_valid    (out_evt_valid),
    .out_evt_malformed(out_evt_malformed),
    .out_evt_hit      (out_evt_hit),
    .out_evt_reason   (out_evt_reason)
);
