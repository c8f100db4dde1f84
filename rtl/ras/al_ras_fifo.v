// Two-port RAM FIFO of al_ras with every macro pin driven from a flop
//
// Writes pass through one register stage, and each read is decided a cycle
// ahead so that its enable and address come from flops. The read word lands
// in a plain register beside the macro and then enters a four-entry queue,
// which holds every word in flight from the decision to the landing, so the
// FIFO can still deliver one word per cycle.
module al_ras_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 256,
    parameter PTR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [  PTR_W:0] ram_level,
    output wire             fifo_filling
);

  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = 3;
  localparam [QUEUE_W-1:0] QUEUE_FULL = QUEUE_DEPTH;

  reg  [    PTR_W:0] wr_ptr_q;
  reg  [    PTR_W:0] rd_ptr_q;
  reg                wen_q;
  reg  [  PTR_W-1:0] waddr_q;
  reg  [  WIDTH-1:0] wdata_q;
  reg                ren_q;
  reg  [  PTR_W-1:0] raddr_q;
  reg                read_q;
  reg                land_valid_q;
  reg  [  WIDTH-1:0] land_q;

  wire [  WIDTH-1:0] ram_rdata;
  wire [QUEUE_W-1:0] queue_level;
  wire [QUEUE_W-1:0] in_flight;
  wire [QUEUE_W-1:0] held;
  wire [QUEUE_W-1:0] committed;
  wire               push;
  wire               pop;
  wire               ram_has;
  wire               issue;

  // Never low when a word lands, as the ras_fifo proof shows (a_land)
  /* verilator lint_off UNUSEDSIGNAL */
  wire               queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write side
  assign ram_level = wr_ptr_q - rd_ptr_q;
  assign in_ready = (ram_level != DEPTH[PTR_W:0]);
  assign push = in_valid && in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(PTR_W + 1) {1'b0}};
      wen_q <= 1'b0;
    end else begin
      wen_q <= push;
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      waddr_q <= wr_ptr_q[PTR_W-1:0];
      wdata_q <= in_data;
    end
  end

  // Read decision. A word counts against the queue from the cycle it is
  // decided, and a pop in the same cycle frees its entry. A word written in
  // cycle t has its write pin in t + 1, and a read decided in t + 1 reaches
  // the macro in t + 2, so the pointer compare needs no delay.
  assign pop = out_valid && out_ready;
  assign ram_has = (wr_ptr_q != rd_ptr_q);
  assign in_flight = {{(QUEUE_W - 1) {1'b0}}, ren_q} + {{(QUEUE_W - 1) {1'b0}}, read_q} +
      {{(QUEUE_W - 1) {1'b0}}, land_valid_q};
  assign held = queue_level + in_flight;
  assign committed = held - {{(QUEUE_W - 1) {1'b0}}, pop};
  assign issue = ram_has && (committed < QUEUE_FULL);
  assign fifo_filling = (ram_has && (held < QUEUE_FULL)) || (in_flight != {QUEUE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {(PTR_W + 1) {1'b0}};
      ren_q <= 1'b0;
      read_q <= 1'b0;
      land_valid_q <= 1'b0;
    end else begin
      ren_q <= issue;
      read_q <= ren_q;
      land_valid_q <= read_q;
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      raddr_q <= rd_ptr_q[PTR_W-1:0];
    end
  end

  al_ram_2p #(
      .WORDS(DEPTH),
      .BITS (WIDTH)
  ) u_ram (
      .wclk     (clk),
      .ram_wen  (wen_q),
      .ram_waddr(waddr_q),
      .ram_wdata(wdata_q),
      .rclk     (clk),
      .ram_ren  (ren_q),
      .ram_raddr(raddr_q),
      .ram_rdata(ram_rdata)
  );

  // The macro output loads this register in every cycle, so placement can
  // keep it at the macro pins. It is used only in the cycle after a read's
  // data appears.
  always @(posedge clk) begin
    land_q <= ram_rdata;
  end

  al_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (land_valid_q),
      .in_ready (queue_in_ready),
      .in_data  (land_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (queue_level)
  );

endmodule
