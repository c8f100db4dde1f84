// Bound assertions for al_pcl_out

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
module al_pcl_out_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        par_desc_valid,
    input logic        desc_in_ready,
    input logic [ 6:0] desc_level,
    input logic        desc_pop,
    input logic        out_desc_room,
    input logic        rul_vd_valid,
    input logic        vd_in_ready,
    input logic [ 5:0] vd_level,
    input logic        vd_valid,
    input logic        vd_pop,
    input logic        head_lookup,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tlast,
    input logic [16:0] m_axis_tuser,
    input logic        stage_valid_q,
    input logic        skid_valid_q,
    input logic        forward_end,
    input logic        forward_done,
    input logic        drop_done,
    input logic        drop_pend_q,
    input logic        out_evt_valid,
    input logic        out_evt_malformed,
    input logic [ 2:0] out_evt_reason,
    input logic        out_busy
);

  `include "al_pcl_defs.vh"

  localparam int DescRoomLevel = PCL_DESC_DEPTH - 2;

  // Queue depths
  a_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) par_desc_valid |-> desc_in_ready)
  else $error("descriptor pushed into a full queue");
  a_desc_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(desc_level) <= PCL_DESC_DEPTH);
  a_verdict_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rul_vd_valid |-> vd_in_ready && int'(vd_level) < PCL_VERDICT_DEPTH)
  else $error("verdict %0d pushed into a queue of %0d", vd_level + 1, PCL_VERDICT_DEPTH);
  a_verdict_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(vd_level) <= PCL_VERDICT_DEPTH);
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_room == (int'(desc_level) <= DescRoomLevel));

  // Verdicts only for looked-up packets
  a_verdict_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      vd_pop |-> desc_pop && head_lookup && vd_valid);
  a_verdict_wait :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop && head_lookup |-> vd_pop);

  // m_axis holds a beat until it is taken. Past values sit in flops that the
  // reset clears, because the gated clock does not run in reset.
  logic        stall_q;
  logic        forward_done_q;
  logic [63:0] tdata_q;
  logic [ 7:0] tkeep_q;
  logic        tlast_q;
  logic [16:0] tuser_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q        <= 1'b0;
      forward_done_q <= 1'b0;
    end else begin
      stall_q        <= m_axis_tvalid && !m_axis_tready;
      forward_done_q <= forward_done;
    end
  end

  always_ff @(posedge clk) begin
    tdata_q <= m_axis_tdata;
    tkeep_q <= m_axis_tkeep;
    tlast_q <= m_axis_tlast;
    tuser_q <= m_axis_tuser;
  end

  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall_q |-> m_axis_tvalid && m_axis_tdata == tdata_q && m_axis_tkeep == tkeep_q &&
      m_axis_tlast == tlast_q && m_axis_tuser == tuser_q);
  a_skid_behind_stage :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> stage_valid_q);

  // At most one forwarded end in the output stage and one held drop
  logic forward_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_pend_q <= 1'b0;
    end else if (forward_end) begin
      forward_pend_q <= 1'b1;
    end else if (forward_done) begin
      forward_pend_q <= 1'b0;
    end
  end

  a_forward_single :
  assert property (@(posedge clk) disable iff (!rst_n) forward_end |-> !forward_pend_q)
  else $error("a forwarded last beat entered the output stage behind another");
  a_forward_known :
  assert property (@(posedge clk) disable iff (!rst_n) forward_done |-> forward_pend_q);
  a_drop_single :
  assert property (@(posedge clk) disable iff (!rst_n) drop_done |-> !drop_pend_q);

  // One event per packet, forwarded ones first
  a_forward_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_done_q |-> out_evt_valid && !out_evt_malformed && out_evt_reason == PCL_REASON_NONE);

  int ended;
  int reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= 0;
      reported <= 0;
    end else begin
      ended <= ended + int'(forward_done) + int'(drop_done);
      reported <= reported + int'(out_evt_valid);
    end
  end

  a_event_lag :
  assert property (@(posedge clk) disable iff (!rst_n) reported <= ended && ended - reported <= 2);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_busy |-> !m_axis_tvalid && reported == ended && desc_level == '0 && vd_level == '0);

endmodule

bind al_pcl_out al_pcl_out_chk u_pcl_out_chk (.*);
