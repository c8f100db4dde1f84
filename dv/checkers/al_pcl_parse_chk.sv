// Bound assertions for al_pcl_parse

// disable iff samples the reset on the clock, which the design resets asynchronously
/* verilator lint_off SYNCASYNCNET */
module al_pcl_parse_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic [ 7:0] s_axis_tkeep,
    input logic        s_axis_tlast,
    input logic        par_s_ready,
    input logic        csr_run,
    input logic        par_fifo_valid,
    input logic [72:0] par_fifo_data,
    input logic        fifo_in_ready,
    input logic        par_key_valid,
    input logic        par_desc_valid,
    input logic [10:0] par_desc_data,
    input logic        out_desc_room,
    input logic        par_busy,
    input logic [ 2:0] beat
);

  localparam int DescLookup = 10;
  localparam int DescMalformed = 9;

  // Ready and FIFO write
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_s_ready == (fifo_in_ready && csr_run && ((beat != 3'd0) || out_desc_room)));
  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_fifo_valid == (s_axis_tvalid && par_s_ready));
  a_fifo_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_fifo_valid |-> par_fifo_data == {s_axis_tlast, s_axis_tkeep, s_axis_tdata});

  // Key pulses and descriptors
  // Past values in flops that the reset clears, because the gated clock does
  // not run in reset and Verilator would keep a stale antecedent of |=>
  logic key_q1;
  logic key_q2;
  logic last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q1 <= 1'b0;
      key_q2 <= 1'b0;
      last_q <= 1'b0;
    end else begin
      key_q1 <= par_key_valid;
      key_q2 <= key_q1;
      last_q <= s_axis_tvalid && par_s_ready && s_axis_tlast;
    end
  end

  a_key_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) key_q1 || key_q2 |-> !par_key_valid);
  a_key_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_key_valid == (par_desc_valid && par_desc_data[DescLookup]));
  a_desc_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      par_desc_valid |-> par_desc_data[DescLookup] != par_desc_data[DescMalformed]);
  a_busy_desc :
  assert property (@(posedge clk) disable iff (!rst_n) par_desc_valid |-> par_busy);

  // Exactly one descriptor per packet, out by the cycle after its last beat
  int started;
  int described;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 0;
      described <= 0;
    end else begin
      started   <= started + int'(s_axis_tvalid && par_s_ready && (beat == 3'd0));
      described <= described + int'(par_desc_valid);
    end
  end

  a_desc_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) described <= started);
  a_desc_by_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_q |-> described + int'(par_desc_valid) == started);
  a_idle_described :
  assert property (@(posedge clk) disable iff (!rst_n) !par_busy |-> described == started);

endmodule

bind al_pcl_parse al_pcl_parse_chk u_pcl_parse_chk (
    .*,
    .beat(par_beat_q)
);
