// Output stage of al_pcl: every packet forwarded or dropped in arrival order
//
// The packet at the head of the packet FIFO takes the head descriptor and,
// when it was looked up, the head verdict, and both are popped with its
// first beat. A permitted packet streams to m_axis through a registered stage
// with a skid buffer, and any other packet is read out of the FIFO at one
// beat per cycle without being sent. The counter event of a forwarded packet
// follows its last beat on m_axis, that of a dropped one its last FIFO read.
module al_pcl_out (
    clk,
    rst_n,
    par_desc_valid,
    par_desc_data,
    out_desc_room,
    rul_vd_valid,
    rul_vd_data,
    fifo_out_valid,
    fifo_out_data,
    out_fifo_ready,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    out_evt_valid,
    out_evt_malformed,
    out_evt_hit,
    out_evt_reason,
    out_evt_bytes,
    out_busy
);

  `include "al_pcl_defs.vh"

  localparam DESC_PTR_W = $clog2(PCL_DESC_DEPTH);
  localparam [DESC_PTR_W:0] DESC_ROOM_LEVEL = PCL_DESC_DEPTH - 2;

  // al_fifo wants a power-of-two depth, so the verdict queue is built that big
  localparam VERDICT_PTR_W = $clog2(PCL_VERDICT_DEPTH);
  localparam VERDICT_SLOTS = 1 << VERDICT_PTR_W;

  localparam BYTES_W = 14;
  localparam SUM_W = BYTES_W + 1;
  localparam [BYTES_W-1:0] BYTES_MAX = {BYTES_W{1'b1}};
  localparam COUNT_W = $clog2(PCL_KEEP_W + 1);

  // Beat fields in the FIFO and in the output stage
  localparam FIFO_KEEP_LSB = PCL_DATA_W;
  localparam FIFO_LAST = PCL_DATA_W + PCL_KEEP_W;
  localparam STAGE_W = PCL_M_USER_W + PCL_FIFO_W;
  localparam STAGE_USER_LSB = PCL_FIFO_W;

  input wire clk;
  input wire rst_n;
  input wire par_desc_valid;
  input wire [PCL_DESC_W-1:0] par_desc_data;
  output reg out_desc_room;
  input wire rul_vd_valid;
  input wire [PCL_VERDICT_W-1:0] rul_vd_data;
  input wire fifo_out_valid;
  input wire [PCL_FIFO_W-1:0] fifo_out_data;
  output wire out_fifo_ready;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [PCL_DATA_W-1:0] m_axis_tdata;
  output wire [PCL_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [PCL_M_USER_W-1:0] m_axis_tuser;
  output reg out_evt_valid;
  output reg out_evt_malformed;
  output reg [PCL_HIT_W-1:0] out_evt_hit;
  output reg [PCL_REASON_W-1:0] out_evt_reason;
  output reg [BYTES_W-1:0] out_evt_bytes;
  output wire out_busy;

  // Queues
  wire desc_in_ready;
  wire desc_valid;
  wire desc_pop;
  wire [PCL_DESC_W-1:0] desc_head;
  wire [DESC_PTR_W:0] desc_level;
  wire vd_valid;
  wire vd_pop;
  wire [PCL_VERDICT_W-1:0] vd_head;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire vd_in_ready;
  wire [VERDICT_PTR_W:0] vd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Packet in progress
  reg packet_q;
  reg drop_q;
  reg malformed_q;
  reg [PCL_HIT_W-1:0] hit_q;
  reg [PCL_REASON_W-1:0] reason_q;
  reg [PCL_M_USER_W-1:0] user_q;
  reg [BYTES_W-1:0] bytes_q;

  // Output stage
  reg stage_valid_q;
  reg [STAGE_W-1:0] stage_data_q;
  reg skid_valid_q;
  reg [STAGE_W-1:0] skid_data_q;

  // Events
  reg [PCL_HIT_W-1:0] forward_hit_q;
  reg [BYTES_W-1:0] forward_bytes_q;
  reg drop_pend_q;
  reg drop_malformed_q;
  reg [PCL_HIT_W-1:0] drop_hit_q;
  reg [PCL_REASON_W-1:0] drop_reason_q;
  reg [BYTES_W-1:0] drop_bytes_q;

  al_fifo #(
      .WIDTH(PCL_DESC_W),
      .DEPTH(PCL_DESC_DEPTH)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (par_desc_valid),
      .in_ready (desc_in_ready),
      .in_data  (par_desc_data),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .level    (desc_level)
  );

  al_fifo #(
      .WIDTH(PCL_VERDICT_W),
      .DEPTH(VERDICT_SLOTS)
  ) u_verdict_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rul_vd_valid),
      .in_ready (vd_in_ready),
      .in_data  (rul_vd_data),
      .out_valid(vd_valid),
      .out_ready(vd_pop),
      .out_data (vd_head),
      .level    (vd_level)
  );

  // Descriptor room, with the level this cycle's push and pop leave behind
  wire desc_push = par_desc_valid && desc_in_ready;
  wire [DESC_PTR_W:0] desc_level_next = desc_level + {{DESC_PTR_W{1'b0}}, desc_push} -
      {{DESC_PTR_W{1'b0}}, desc_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_desc_room <= 1'b1;
    end else begin
      out_desc_room <= desc_level_next <= DESC_ROOM_LEVEL;
    end
  end

  // Head packet
  wire head_lookup = desc_head[PCL_DESC_LOOKUP];
  wire head_ready = desc_valid && (!head_lookup || vd_valid);
  wire head_drop = !head_lookup || !vd_head[PCL_VERDICT_PERMIT];
  wire [PCL_HIT_W-1:0] head_hit = head_lookup ? vd_head[PCL_VERDICT_HIT_LSB+:PCL_HIT_W] :
      PCL_HIT_DEFAULT;
  wire [PCL_REASON_W-1:0] head_reason = head_lookup ?
      vd_head[PCL_VERDICT_REASON_LSB+:PCL_REASON_W] : PCL_REASON_NONE;
  wire [PCL_M_USER_W-1:0] head_user = {
    vd_head[PCL_VERDICT_CLASS_LSB+:PCL_CLASS_W],
    desc_head[PCL_DESC_PROT],
    desc_head[PCL_DESC_SA_LSB+:PCL_SA_W]
  };

  // FIFO read
  wire beat_drop = packet_q ? drop_q : head_drop;
  wire beat_ready = packet_q || head_ready;
  wire beat_last = fifo_out_data[FIFO_LAST];

  // A dropped beat waits while a drop event is held back, so at most one is held
  assign out_fifo_ready = beat_ready && (beat_drop ? !drop_pend_q : !skid_valid_q);

  wire beat_take = fifo_out_valid && out_fifo_ready;
  wire beat_first = beat_take && !packet_q;
  assign desc_pop = beat_first;
  assign vd_pop   = beat_first && head_lookup;

  // Ingress bytes
  reg [COUNT_W-1:0] beat_bytes;
  integer lane;

  always @(*) begin
    beat_bytes = {COUNT_W{1'b0}};
    for (lane = 0; lane < PCL_KEEP_W; lane = lane + 1) begin
      beat_bytes = beat_bytes + {{(COUNT_W - 1) {1'b0}}, fifo_out_data[FIFO_KEEP_LSB+lane]};
    end
  end

  wire [BYTES_W-1:0] bytes_base = packet_q ? bytes_q : {BYTES_W{1'b0}};
  wire [  SUM_W-1:0] bytes_sum = {1'b0, bytes_base} + {{(SUM_W - COUNT_W) {1'b0}}, beat_bytes};
  wire [BYTES_W-1:0] bytes_next = bytes_sum[BYTES_W] ? BYTES_MAX : bytes_sum[BYTES_W-1:0];

  // Packet state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q <= 1'b0;
      drop_q   <= 1'b0;
    end else if (beat_take) begin
      packet_q <= !beat_last;
      if (beat_first) begin
        drop_q <= head_drop;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_first) begin
      malformed_q <= !head_lookup;
      hit_q       <= head_hit;
      reason_q    <= head_reason;
      user_q      <= head_user;
    end
    if (beat_take) begin
      bytes_q <= bytes_next;
    end
  end

  wire [PCL_HIT_W-1:0] beat_hit = packet_q ? hit_q : head_hit;
  wire [PCL_REASON_W-1:0] beat_reason = packet_q ? reason_q : head_reason;
  wire beat_malformed = packet_q ? malformed_q : !head_lookup;
  wire [PCL_M_USER_W-1:0] beat_user = packet_q ? user_q : head_user;

  // Output stage and skid buffer
  wire stage_push = beat_take && !beat_drop;
  wire stage_load = !stage_valid_q || m_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= skid_valid_q || stage_push;
      skid_valid_q  <= 1'b0;
    end else if (stage_push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      if (skid_valid_q) begin
        stage_data_q <= skid_data_q;
      end else if (stage_push) begin
        stage_data_q <= {beat_user, fifo_out_data};
      end
    end else if (stage_push) begin
      skid_data_q <= {beat_user, fifo_out_data};
    end
  end

  assign m_axis_tvalid = stage_valid_q;
  assign m_axis_tdata  = stage_data_q[PCL_DATA_W-1:0];
  assign m_axis_tkeep  = stage_data_q[FIFO_KEEP_LSB+:PCL_KEEP_W];
  assign m_axis_tlast  = stage_data_q[FIFO_LAST];
  assign m_axis_tuser  = stage_data_q[STAGE_USER_LSB+:PCL_M_USER_W];

  // Packet events
  wire forward_end = stage_push && beat_last;
  wire forward_done = stage_valid_q && m_axis_tready && m_axis_tlast;
  wire drop_done = beat_take && beat_drop && beat_last;

  // Only one forwarded last beat can be in the output stage, because a
  // looked-up packet has at least three beats
  always @(posedge clk) begin
    if (forward_end) begin
      forward_hit_q   <= beat_hit;
      forward_bytes_q <= bytes_next;
    end
  end

  // A drop that meets a forwarded end is held for one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pend_q <= 1'b0;
    end else begin
      drop_pend_q <= forward_done && (drop_pend_q || drop_done);
    end
  end

  always @(posedge clk) begin
    if (forward_done && drop_done) begin
      drop_malformed_q <= beat_malformed;
      drop_hit_q       <= beat_hit;
      drop_reason_q    <= beat_reason;
      drop_bytes_q     <= bytes_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_evt_valid <= 1'b0;
    end else begin
      out_evt_valid <= forward_done || drop_pend_q || drop_done;
    end
  end

  always @(posedge clk) begin
    if (forward_done) begin
      out_evt_malformed <= 1'b0;
      out_evt_hit       <= forward_hit_q;
      out_evt_reason    <= PCL_REASON_NONE;
      out_evt_bytes     <= forward_bytes_q;
    end else if (drop_pend_q) begin
      out_evt_malformed <= drop_malformed_q;
      out_evt_hit       <= drop_hit_q;
      out_evt_reason    <= drop_reason_q;
      out_evt_bytes     <= drop_bytes_q;
    end else if (drop_done) begin
      out_evt_malformed <= beat_malformed;
      out_evt_hit       <= beat_hit;
      out_evt_reason    <= beat_reason;
      out_evt_bytes     <= bytes_next;
    end
  end

  assign out_busy = desc_valid || vd_valid || packet_q || stage_valid_q || skid_valid_q ||
      drop_pend_q || out_evt_valid;

endmodule
