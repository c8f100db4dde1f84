// al_ras checks the outer IPv4 header of every black packet, passes ESP
// packets cut-through to al_dec through the whole-packet FIFO, and drops the
// rest with a count (and, for packets that are not ESP, an exception report).
// The header parser, the whole-packet path, the drop path and the output
// merger are separate modules, so that the fragment path (context CAM, page
// buffer and ready queue) can be added beside the whole-packet path and feed
// the merger's datagram class. Until then every fragment is dropped as
// RAS_FRAG_OFF, whatever CTRL.RAS_EN says.
module al_ras (
    clk,
    rst_n,
    s_black_tdata,
    s_black_tkeep,
    s_black_tlast,
    s_black_tvalid,
    s_black_tready,
    csr_init_done,
    csr_ras_enable,
    csr_ras_timeout,
    csr_ras_prescale,
    ras_init_done,
    ras_pkt_tdata,
    ras_pkt_tkeep,
    ras_pkt_tlast,
    ras_pkt_tvalid,
    ras_pkt_tuser,
    dec_pkt_tready,
    ras_stat_rx_valid,
    ras_stat_rx_bytes,
    ras_stat_drop_valid,
    ras_stat_drop_id,
    ras_stat_drop_bytes,
    ras_stat_note_valid,
    ras_stat_note_id,
    ras_exc_valid,
    ras_exc_data,
    ras_exc_keep,
    ras_exc_last
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [AL_DATA_W-1:0] s_black_tdata;
  input wire [AL_KEEP_W-1:0] s_black_tkeep;
  input wire s_black_tlast;
  input wire s_black_tvalid;
  output wire s_black_tready;
  input wire csr_init_done;
  // Reassembly controls, unused until the fragment path is built
  /* verilator lint_off UNUSEDSIGNAL */
  input wire csr_ras_enable;
  input wire [AL_TIMER_W-1:0] csr_ras_timeout;
  input wire [AL_TIMER_W-1:0] csr_ras_prescale;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ras_init_done;
  output wire [AL_DATA_W-1:0] ras_pkt_tdata;
  output wire [AL_KEEP_W-1:0] ras_pkt_tkeep;
  output wire ras_pkt_tlast;
  output wire ras_pkt_tvalid;
  output wire [AL_PKT_USER_W-1:0] ras_pkt_tuser;
  input wire dec_pkt_tready;
  output wire ras_stat_rx_valid;
  output wire [AL_LEN_W-1:0] ras_stat_rx_bytes;
  output wire ras_stat_drop_valid;
  output wire [AL_STAT_ID_W-1:0] ras_stat_drop_id;
  output wire [AL_LEN_W-1:0] ras_stat_drop_bytes;
  output wire ras_stat_note_valid;
  output wire [AL_STAT_ID_W-1:0] ras_stat_note_id;
  output wire ras_exc_valid;
  output wire [AL_DATA_W-1:0] ras_exc_data;
  output wire [AL_KEEP_W-1:0] ras_exc_keep;
  output wire ras_exc_last;

  localparam SNAP_W = 7;

  // Header parse
  wire [   AL_DATA_W-1:0] ras_prs_tdata;
  wire [   AL_KEEP_W-1:0] ras_prs_tkeep;
  wire                    ras_prs_tlast;
  wire                    ras_prs_tvalid;
  wire                    ras_prs_tready;
  wire                    ras_prs_pass;
  wire [AL_STAT_ID_W-1:0] ras_prs_drop_id;
  wire                    ras_prs_report;
  wire [    AL_LEN_W-1:0] ras_prs_total;
  wire [      SNAP_W-1:0] ras_prs_snap;
  wire [    AL_LEN_W-1:0] ras_prs_ingress;

  al_ras_parse u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_black_tdata  (s_black_tdata),
      .s_black_tkeep  (s_black_tkeep),
      .s_black_tlast  (s_black_tlast),
      .s_black_tvalid (s_black_tvalid),
      .s_black_tready (s_black_tready),
      .csr_init_done  (csr_init_done),
      .ras_prs_tdata  (ras_prs_tdata),
      .ras_prs_tkeep  (ras_prs_tkeep),
      .ras_prs_tlast  (ras_prs_tlast),
      .ras_prs_tvalid (ras_prs_tvalid),
      .ras_prs_tready (ras_prs_tready),
      .ras_prs_pass   (ras_prs_pass),
      .ras_prs_drop_id(ras_prs_drop_id),
      .ras_prs_report (ras_prs_report),
      .ras_prs_total  (ras_prs_total),
      .ras_prs_snap   (ras_prs_snap),
      .ras_prs_ingress(ras_prs_ingress)
  );

  // Steering by verdict
  wire ras_whl_in_tvalid;
  wire ras_whl_in_tready;
  wire ras_drp_tvalid;
  wire ras_drp_tready;
  wire ras_prs_fire;

  assign ras_whl_in_tvalid = ras_prs_tvalid && ras_prs_pass;
  assign ras_drp_tvalid = ras_prs_tvalid && !ras_prs_pass;
  assign ras_prs_tready = ras_prs_pass ? ras_whl_in_tready : ras_drp_tready;
  assign ras_prs_fire = ras_prs_tvalid && ras_prs_tready;

  // Whole-packet path
  wire [    AL_DATA_W-1:0] ras_whl_tdata;
  wire [    AL_KEEP_W-1:0] ras_whl_tkeep;
  wire                     ras_whl_tlast;
  wire                     ras_whl_tvalid;
  wire [AL_PKT_USER_W-1:0] ras_whl_tuser;
  wire                     ras_whl_tready;

  al_ras_whole u_whole (
      .clk               (clk),
      .rst_n             (rst_n),
      .ras_whl_in_tdata  (ras_prs_tdata),
      .ras_whl_in_tkeep  (ras_prs_tkeep),
      .ras_whl_in_tlast  (ras_prs_tlast),
      .ras_whl_in_tvalid (ras_whl_in_tvalid),
      .ras_whl_in_tready (ras_whl_in_tready),
      .ras_whl_in_total  (ras_prs_total),
      .ras_whl_in_ingress(ras_prs_ingress),
      .ras_whl_tdata     (ras_whl_tdata),
      .ras_whl_tkeep     (ras_whl_tkeep),
      .ras_whl_tlast     (ras_whl_tlast),
      .ras_whl_tvalid    (ras_whl_tvalid),
      .ras_whl_tuser     (ras_whl_tuser),
      .ras_whl_tready    (ras_whl_tready)
  );

  // Drop path and exception reports
  al_ras_drop u_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .ras_drp_tdata (ras_prs_tdata),
      .ras_drp_tkeep (ras_prs_tkeep),
      .ras_drp_tlast (ras_prs_tlast),
      .ras_drp_tvalid(ras_drp_tvalid),
      .ras_drp_tready(ras_drp_tready),
      .ras_drp_report(ras_prs_report),
      .ras_drp_total (ras_prs_total),
      .ras_drp_snap  (ras_prs_snap),
      .ras_exc_valid (ras_exc_valid),
      .ras_exc_data  (ras_exc_data),
      .ras_exc_keep  (ras_exc_keep),
      .ras_exc_last  (ras_exc_last)
  );

  // Datagram class, idle until reassembly is built
  wire [    AL_DATA_W-1:0] ras_dgm_tdata;
  wire [    AL_KEEP_W-1:0] ras_dgm_tkeep;
  wire                     ras_dgm_tlast;
  wire                     ras_dgm_tvalid;
  wire [AL_PKT_USER_W-1:0] ras_dgm_tuser;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     ras_dgm_tready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ras_dgm_tdata  = {AL_DATA_W{1'b0}};
  assign ras_dgm_tkeep  = {AL_KEEP_W{1'b0}};
  assign ras_dgm_tlast  = 1'b0;
  assign ras_dgm_tvalid = 1'b0;
  assign ras_dgm_tuser  = {AL_PKT_USER_W{1'b0}};

  // Output merger
  al_ras_merge u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .ras_whl_tdata (ras_whl_tdata),
      .ras_whl_tkeep (ras_whl_tkeep),
      .ras_whl_tlast (ras_whl_tlast),
      .ras_whl_tvalid(ras_whl_tvalid),
      .ras_whl_tuser (ras_whl_tuser),
      .ras_whl_tready(ras_whl_tready),
      .ras_dgm_tdata (ras_dgm_tdata),
      .ras_dgm_tkeep (ras_dgm_tkeep),
      .ras_dgm_tlast (ras_dgm_tlast),
      .ras_dgm_tvalid(ras_dgm_tvalid),
      .ras_dgm_tuser (ras_dgm_tuser),
      .ras_dgm_tready(ras_dgm_tready),
      .ras_pkt_tdata (ras_pkt_tdata),
      .ras_pkt_tkeep (ras_pkt_tkeep),
      .ras_pkt_tlast (ras_pkt_tlast),
      .ras_pkt_tvalid(ras_pkt_tvalid),
      .ras_pkt_tuser (ras_pkt_tuser),
      .dec_pkt_tready(dec_pkt_tready)
  );

  // Statistics at each packet's tlast
  reg                    ras_rx_q;
  reg                    ras_drop_q;
  reg [AL_STAT_ID_W-1:0] ras_drop_id_q;
  reg [    AL_LEN_W-1:0] ras_bytes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_rx_q      <= 1'b0;
      ras_drop_q    <= 1'b0;
      ras_drop_id_q <= {AL_STAT_ID_W{1'b0}};
      ras_bytes_q   <= {AL_LEN_W{1'b0}};
    end else begin
      ras_rx_q   <= ras_prs_fire && ras_prs_tlast;
      ras_drop_q <= ras_prs_fire && ras_prs_tlast && !ras_prs_pass;
      if (ras_prs_fire && ras_prs_tlast) begin
        ras_drop_id_q <= ras_prs_drop_id;
        ras_bytes_q   <= ras_prs_ingress;
      end
    end
  end

  assign ras_stat_rx_valid   = ras_rx_q;
  assign ras_stat_rx_bytes   = ras_bytes_q;
  assign ras_stat_drop_valid = ras_drop_q;
  assign ras_stat_drop_id    = ras_drop_id_q;
  assign ras_stat_drop_bytes = ras_bytes_q;
  assign ras_stat_note_valid = 1'b0;
  assign ras_stat_note_id    = {AL_STAT_ID_W{1'b0}};

  // Nothing to clear after reset yet
  reg ras_init_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_init_q <= 1'b0;
    end else begin
      ras_init_q <= 1'b1;
    end
  end

  assign ras_init_done = ras_init_q;

endmodule
