// al_top with its red out feeding al_pcl, on one clock and one reset
module al_pcl_chain_tb #(
    parameter DATA_W = 64,
    parameter KEEP_W = 8,
    parameter SA_W = 8,
    parameter CLASS_W = 8,
    parameter APB_ADDR_W = 12,
    parameter APB_DATA_W = 32
) (
    input wire clk,
    input wire rst_n,

    // al_top red in
    input wire [DATA_W-1:0] s_red_tdata,
    input wire [KEEP_W-1:0] s_red_tkeep,
    input wire s_red_tlast,
    input wire s_red_tvalid,
    input wire [SA_W-1:0] s_red_tuser,
    output wire s_red_tready,

    // al_top red out, as al_pcl takes it
    output wire [DATA_W-1:0] m_red_tdata,
    output wire [KEEP_W-1:0] m_red_tkeep,
    output wire m_red_tlast,
    output wire m_red_tvalid,
    output wire [SA_W-1:0] m_red_tuser,
    input wire m_red_tready,

    // al_top black in and out
    input wire [DATA_W-1:0] s_black_tdata,
    input wire [KEEP_W-1:0] s_black_tkeep,
    input wire s_black_tlast,
    input wire s_black_tvalid,
    output wire s_black_tready,
    output wire [DATA_W-1:0] m_black_tdata,
    output wire [KEEP_W-1:0] m_black_tkeep,
    output wire m_black_tlast,
    output wire m_black_tvalid,
    output wire m_black_tuser,
    input wire m_black_tready,

    // al_top exceptions
    output wire [DATA_W-1:0] m_exc_tdata,
    output wire [KEEP_W-1:0] m_exc_tkeep,
    output wire m_exc_tlast,
    output wire m_exc_tvalid,
    input wire m_exc_tready,

    // al_top APB
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [APB_ADDR_W-1:0] paddr,
    input wire [APB_DATA_W-1:0] pwdata,
    input wire [APB_DATA_W/8-1:0] pstrb,
    output wire [APB_DATA_W-1:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq,

    // al_pcl m_axis and APB outputs
    output wire pcl_m_axis_tvalid,
    output wire [DATA_W-1:0] pcl_m_axis_tdata,
    output wire [KEEP_W-1:0] pcl_m_axis_tkeep,
    output wire pcl_m_axis_tlast,
    output wire [SA_W+CLASS_W:0] pcl_m_axis_tuser,
    output wire [APB_DATA_W-1:0] pcl_prdata,
    output wire pcl_pready,
    output wire pcl_pslverr,
    output wire pcl_irq
);

  // The IPsec harness drives only al_top's pins and owns the cycle loop, so
  // al_pcl's APB inputs and m_axis_tready come from this call at every
  // rising edge. It sees the values the flops sample and returns the inputs
  // of the next cycle.
  import "DPI-C" function void al_pcl_chain_edge(
    input bit rst_n,
    input bit pready,
    input int unsigned prdata,
    input bit pslverr,
    input bit m_valid,
    input longint unsigned m_data,
    input byte unsigned m_keep,
    input bit m_last,
    input int unsigned m_user,
    output bit psel,
    output bit penable,
    output bit pwrite,
    output shortint unsigned paddr,
    output int unsigned pwdata,
    output bit m_ready
  );

  // Red link
  wire [DATA_W-1:0] red_tdata;
  wire [KEEP_W-1:0] red_tkeep;
  wire red_tlast;
  wire red_tvalid;
  wire [SA_W-1:0] red_tuser;
  wire red_tready;

  // al_pcl inputs from the edge call
  reg pcl_psel;
  reg pcl_penable;
  reg pcl_pwrite;
  reg [APB_ADDR_W-1:0] pcl_paddr;
  reg [APB_DATA_W-1:0] pcl_pwdata;
  reg pcl_m_axis_tready;

  bit next_psel;
  bit next_penable;
  bit next_pwrite;
  shortint unsigned next_paddr;
  int unsigned next_pwdata;
  bit next_m_ready;

  al_top u_al_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_red_tdata   (s_red_tdata),
      .s_red_tkeep   (s_red_tkeep),
      .s_red_tlast   (s_red_tlast),
      .s_red_tvalid  (s_red_tvalid),
      .s_red_tuser   (s_red_tuser),
      .s_red_tready  (s_red_tready),
      .m_red_tdata   (red_tdata),
      .m_red_tkeep   (red_tkeep),
      .m_red_tlast   (red_tlast),
      .m_red_tvalid  (red_tvalid),
      .m_red_tuser   (red_tuser),
      .m_red_tready  (red_tready),
      .s_black_tdata (s_black_tdata),
      .s_black_tkeep (s_black_tkeep),
      .s_black_tlast (s_black_tlast),
      .s_black_tvalid(s_black_tvalid),
      .s_black_tready(s_black_tready),
      .m_black_tdata (m_black_tdata),
      .m_black_tkeep (m_black_tkeep),
      .m_black_tlast (m_black_tlast),
      .m_black_tvalid(m_black_tvalid),
      .m_black_tuser (m_black_tuser),
      .m_black_tready(m_black_tready),
      .m_exc_tdata   (m_exc_tdata),
      .m_exc_tkeep   (m_exc_tkeep),
      .m_exc_tlast   (m_exc_tlast),
      .m_exc_tvalid  (m_exc_tvalid),
      .m_exc_tready  (m_exc_tready),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  al_pcl u_al_pcl (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(red_tvalid),
      .s_axis_tready(red_tready),
      .s_axis_tdata (red_tdata),
      .s_axis_tkeep (red_tkeep),
      .s_axis_tlast (red_tlast),
      .s_axis_tuser ({1'b1, red_tuser}),
      .m_axis_tvalid(pcl_m_axis_tvalid),
      .m_axis_tready(pcl_m_axis_tready),
      .m_axis_tdata (pcl_m_axis_tdata),
      .m_axis_tkeep (pcl_m_axis_tkeep),
      .m_axis_tlast (pcl_m_axis_tlast),
      .m_axis_tuser (pcl_m_axis_tuser),
      .psel         (pcl_psel),
      .penable      (pcl_penable),
      .pwrite       (pcl_pwrite),
      .paddr        (pcl_paddr),
      .pwdata       (pcl_pwdata),
      .pstrb        ({(APB_DATA_W / 8) {1'b1}}),
      .prdata       (pcl_prdata),
      .pready       (pcl_pready),
      .pslverr      (pcl_pslverr),
      .irq          (pcl_irq)
  );

  // The red out monitor shows a beat only in the cycle al_pcl takes it, so
  // the harness sink sees every beat once. Its m_red_tready goes nowhere and
  // must be held high.
  assign m_red_tdata  = red_tdata;
  assign m_red_tkeep  = red_tkeep;
  assign m_red_tlast  = red_tlast;
  assign m_red_tvalid = red_tvalid & red_tready;
  assign m_red_tuser  = red_tuser;

  // al_pcl host and sink
  always @(posedge clk) begin
    al_pcl_chain_edge(rst_n, pcl_pready, pcl_prdata, pcl_pslverr, pcl_m_axis_tvalid,
                      pcl_m_axis_tdata, pcl_m_axis_tkeep, pcl_m_axis_tlast, 32'(pcl_m_axis_tuser),
                      next_psel, next_penable, next_pwrite, next_paddr, next_pwdata, next_m_ready);
    pcl_psel <= next_psel;
    pcl_penable <= next_penable;
    pcl_pwrite <= next_pwrite;
    pcl_paddr <= next_paddr[APB_ADDR_W-1:0];
    pcl_pwdata <= next_pwdata;
    pcl_m_axis_tready <= next_m_ready;
  end

endmodule
