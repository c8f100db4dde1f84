// The parser watches every accepted beat on its way into the packet FIFO and
// picks the key fields out of the IPv4 header as they pass. Each packet gets
// exactly one decision, on the beat that completes its key or on the first
// beat that shows it malformed, and its descriptor (with the key of a good
// packet) leaves from flops in the next cycle. Every decision has the same
// one-cycle latency, so descriptors keep the arrival order of their packets.
module al_pcl_parse (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    par_s_ready,
    csr_run,
    par_fifo_valid,
    par_fifo_data,
    fifo_in_ready,
    par_key_valid,
    par_key,
    par_key_sa,
    par_key_prot,
    par_desc_valid,
    par_desc_data,
    out_desc_room,
    par_busy
);

  `include "al_pcl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire [PCL_DATA_W-1:0] s_axis_tdata;
  input wire [PCL_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [PCL_S_USER_W-1:0] s_axis_tuser;
  output wire par_s_ready;
  input wire csr_run;
  output wire par_fifo_valid;
  output wire [PCL_FIFO_W-1:0] par_fifo_data;
  input wire fifo_in_ready;
  output wire par_key_valid;
  output wire [PCL_KEY_W-1:0] par_key;
  output wire [PCL_SA_W-1:0] par_key_sa;
  output wire par_key_prot;
  output wire par_desc_valid;
  output wire [PCL_DESC_W-1:0] par_desc_data;
  input wire out_desc_room;
  output wire par_busy;

  // Beat numbers within a packet
  localparam BEAT_W = 3;
  localparam [BEAT_W-1:0] BEAT_FIRST = 3'd0;
  localparam [BEAT_W-1:0] BEAT_ONE = 3'd1;
  localparam [BEAT_W-1:0] BEAT_SAT = 3'd7;
  localparam [BEAT_W-1:0] SRC_BEAT = 3'd1;
  localparam [BEAT_W-1:0] DST_BEAT = 3'd2;

  // Field positions within their beat
  localparam IHL_W = 4;
  localparam VERSION_W = 4;
  localparam LANE_W = 3;
  localparam HALF_W = 32;
  localparam VERSION_LSB = 4;
  localparam IHL_LSB = 0;
  localparam OFFSET_HI_LSB = 48;
  localparam OFFSET_HI_W = 5;
  localparam OFFSET_LO_LSB = 56;
  localparam OFFSET_LO_W = 8;
  localparam PROTO_LSB = 8;
  localparam SRC_LSB = 32;
  localparam DST_LSB = 0;
  localparam [1:0] LANE_LOW_BITS = 2'b11;

  // Big-endian numbers from stream bytes

  // Handshake and FIFO write
  reg  [BEAT_W-1:0] par_beat_q;
  wire              par_first;
  wire              par_fire;

  assign par_first = (par_beat_q == BEAT_FIRST);
  assign par_s_ready = fifo_in_ready && csr_run && (!par_first || out_desc_room);
  assign par_fire = s_axis_tvalid && par_s_ready;
  assign par_fifo_valid = par_fire;
  assign par_fifo_data = {s_axis_tlast, s_axis_tkeep, s_axis_tdata};

  // Key fields, loaded as their beats pass
  reg                    par_decided_q;
  reg  [      IHL_W-1:0] par_ihl_q;
  reg                    par_frag_q;
  reg  [PCL_PROTO_W-1:0] par_proto_q;
  reg  [ PCL_ADDR_W-1:0] par_src_q;
  reg  [ PCL_ADDR_W-1:0] par_dst_q;
  reg  [ PCL_PORT_W-1:0] par_sport_q;
  reg  [ PCL_PORT_W-1:0] par_dport_q;
  reg  [   PCL_SA_W-1:0] par_sa_q;
  reg                    par_prot_q;

  // First-beat checks
  wire [  VERSION_W-1:0] par_version;
  wire [      IHL_W-1:0] par_ihl;
  wire                   par_bad_header;
  wire                   par_offset_nonzero;

  assign par_version = s_axis_tdata[VERSION_LSB+:VERSION_W];
  assign par_ihl = s_axis_tdata[IHL_LSB+:IHL_W];
  assign par_bad_header = (par_version != PCL_IP_VERSION) || (par_ihl < PCL_IHL_MIN);
  assign par_offset_nonzero = (s_axis_tdata[OFFSET_HI_LSB+:OFFSET_HI_W] != {OFFSET_HI_W{1'b0}}) ||
      (s_axis_tdata[OFFSET_LO_LSB+:OFFSET_LO_W] != {OFFSET_LO_W{1'b0}});

  // Last byte the key needs
  wire              par_ports;
  wire [BEAT_W-1:0] par_need_beat;
  wire [LANE_W-1:0] par_need_lane;
  wire              par_open;
  wire              par_at_need;
  wire              par_need_kept;

  // The protocol is read from its flop from beat 2 on. On beat 1 it is stale,
  // which is harmless because any IHL that passed the check needs beat 2 or later.
  assign par_ports = ((par_proto_q == PCL_PROTO_TCP) || (par_proto_q == PCL_PROTO_UDP) ||
                      (par_proto_q == PCL_PROTO_SCTP)) && !par_frag_q;
  assign par_need_beat = par_ports ? par_ihl_q[IHL_W-1:1] : DST_BEAT;
  assign par_need_lane = {par_ports && par_ihl_q[0], LANE_LOW_BITS};
  assign par_open = !par_first && !par_decided_q;
  assign par_at_need = (par_beat_q == par_need_beat);
  assign par_need_kept = s_axis_tkeep[par_need_lane];

  // Decision
  wire par_good;
  wire par_malformed;
  wire par_decide;

  assign par_good = par_fire && par_open && par_at_need && (!s_axis_tlast || par_need_kept);
  assign par_malformed = par_fire && (par_first ? (par_bad_header || s_axis_tlast) :
      (par_open && s_axis_tlast && !(par_at_need && par_need_kept)));
  assign par_decide = par_good || par_malformed;

  // Ports sit in one half of the needed beat, the upper half for odd IHL
  wire [HALF_W-1:0] par_port_half;

  assign par_port_half = par_ihl_q[0] ? s_axis_tdata[HALF_W+:HALF_W] : s_axis_tdata[0+:HALF_W];

  // Network byte order
  wire [PCL_ADDR_W-1:0] par_src_bytes;
  wire [PCL_ADDR_W-1:0] par_dst_bytes;
  wire [PCL_PORT_W-1:0] par_sport_bytes;
  wire [PCL_PORT_W-1:0] par_dport_bytes;
  wire [PCL_ADDR_W-1:0] par_src_wire;
  wire [PCL_ADDR_W-1:0] par_dst_wire;
  wire [PCL_PORT_W-1:0] par_sport_wire;
  wire [PCL_PORT_W-1:0] par_dport_wire;

  assign par_src_bytes = s_axis_tdata[SRC_LSB+:PCL_ADDR_W];
  assign par_dst_bytes = s_axis_tdata[DST_LSB+:PCL_ADDR_W];
  assign par_sport_bytes = par_port_half[0+:PCL_PORT_W];
  assign par_dport_bytes = par_port_half[PCL_PORT_W+:PCL_PORT_W];
  assign par_src_wire = {
    par_src_bytes[7:0], par_src_bytes[15:8], par_src_bytes[23:16], par_src_bytes[31:24]
  };
  assign par_dst_wire = {
    par_dst_bytes[7:0], par_dst_bytes[15:8], par_dst_bytes[23:16], par_dst_bytes[31:24]
  };
  assign par_sport_wire = {par_sport_bytes[7:0], par_sport_bytes[15:8]};
  assign par_dport_wire = {par_dport_bytes[7:0], par_dport_bytes[15:8]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_beat_q    <= BEAT_FIRST;
      par_decided_q <= 1'b0;
      par_ihl_q     <= {IHL_W{1'b0}};
      par_frag_q    <= 1'b0;
      par_proto_q   <= {PCL_PROTO_W{1'b0}};
      par_src_q     <= {PCL_ADDR_W{1'b0}};
      par_dst_q     <= {PCL_ADDR_W{1'b0}};
      par_sport_q   <= {PCL_PORT_W{1'b0}};
      par_dport_q   <= {PCL_PORT_W{1'b0}};
      par_sa_q      <= {PCL_SA_W{1'b0}};
      par_prot_q    <= 1'b0;
    end else if (par_fire) begin
      if (s_axis_tlast) begin
        par_beat_q    <= BEAT_FIRST;
        par_decided_q <= 1'b0;
      end else begin
        if (par_beat_q != BEAT_SAT) begin
          par_beat_q <= par_beat_q + BEAT_ONE;
        end
        if (par_decide) begin
          par_decided_q <= 1'b1;
        end
      end

      if (par_first) begin
        par_ihl_q  <= par_ihl;
        par_frag_q <= par_offset_nonzero;
        par_sa_q   <= s_axis_tuser[PCL_USER_SA_LSB+:PCL_SA_W];
        par_prot_q <= s_axis_tuser[PCL_USER_PROT];
      end

      if (par_beat_q == SRC_BEAT) begin
        par_proto_q <= s_axis_tdata[PROTO_LSB+:PCL_PROTO_W];
        par_src_q   <= par_src_wire;
      end

      if (par_beat_q == DST_BEAT) begin
        par_dst_q <= par_dst_wire;
      end

      if (par_good) begin
        par_sport_q <= par_ports ? par_sport_wire : {PCL_PORT_W{1'b0}};
        par_dport_q <= par_ports ? par_dport_wire : {PCL_PORT_W{1'b0}};
      end
    end
  end

  // Descriptor and key pulse
  reg par_desc_valid_q;
  reg par_key_valid_q;
  reg par_malformed_q;
  reg par_busy_q;

  // Busy also covers the cycle in which the last descriptor leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_desc_valid_q <= 1'b0;
      par_key_valid_q  <= 1'b0;
      par_malformed_q  <= 1'b0;
      par_busy_q       <= 1'b0;
    end else begin
      par_desc_valid_q <= par_decide;
      par_key_valid_q  <= par_good;
      par_malformed_q  <= par_malformed;
      par_busy_q       <= (par_fire ? !s_axis_tlast : !par_first) || par_decide;
    end
  end

  // The key fields of the next packet start to change only in the cycle after the pulse
  assign par_key_valid = par_key_valid_q;
  assign par_key = {par_src_q, par_dst_q, par_proto_q, par_sport_q, par_dport_q, par_frag_q};
  assign par_key_sa = par_sa_q;
  assign par_key_prot = par_prot_q;
  assign par_desc_valid = par_desc_valid_q;
  assign par_desc_data = {par_key_valid_q, par_malformed_q, par_prot_q, par_sa_q};
  assign par_busy = par_busy_q;

endmodule
