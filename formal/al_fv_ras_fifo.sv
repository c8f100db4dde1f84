// The al_ras FIFO at four entries against a reference queue
// The assertions read the asynchronous reset as a plain condition
/* verilator lint_off SYNCASYNCNET */
module al_fv_ras_fifo (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [2:0] in_data,
    input logic out_ready
);

  localparam int WIDTH = 3;
  localparam int DEPTH = 4;
  localparam int PTR_W = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int SPACE = DEPTH + QUEUE_DEPTH;
  localparam int COUNT_W = 4;
  localparam logic [COUNT_W-1:0] FULL = 4'd4;
  localparam logic [COUNT_W-1:0] LIMIT = 4'd8;

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [PTR_W:0] ram_level;
  logic fifo_filling;

  al_ras_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .ram_level(ram_level),
      .fifo_filling(fifo_filling)
  );

  // Reset once, in the first cycle
  // The proof starts from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Reference queue, oldest first
  logic [WIDTH-1:0] queue_q[SPACE];
  logic [COUNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;
  wire [COUNT_W-1:0] keep = count_q - COUNT_W'(pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= keep + COUNT_W'(push);
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < SPACE; i++) begin
      if (pop && i + 1 < SPACE) begin
        queue_q[i] <= queue_q[i+1];
      end
      if (push && int'(keep) == i) begin
        queue_q[i] <= in_data;
      end
    end
  end

  // Outputs one cycle back
  logic quiet_q;
  logic valid_q;
  logic [WIDTH-1:0] data_q;

  always @(posedge clk) begin
    quiet_q <= rst_n && !fifo_filling && !push && !pop;
    valid_q <= out_valid;
    data_q  <= out_data;
  end

  // Order, loss and readiness
  always @(posedge clk) begin
    if (rst_n) begin
      a_head : assert (!out_valid || (count_q != '0 && out_data == queue_q[0]));
      a_ready : assert (count_q >= FULL || in_ready);
      a_level : assert (COUNT_W'(ram_level) <= count_q);
      a_space : assert (count_q <= LIMIT);
    end
  end

  // Macro and landing hazards
  always @(posedge clk) begin
    if (rst_n) begin
      a_collision : assert (!(dut.wen_q && dut.ren_q && dut.waddr_q == dut.raddr_q));
      a_land : assert (!dut.land_valid_q || dut.queue_in_ready);
    end
  end

  // Not filling means settled
  always @(posedge clk) begin
    if (rst_n) begin
      a_settled : assert (fifo_filling || out_valid || count_q == '0);
      a_quiet : assert (!quiet_q || (!fifo_filling && out_valid == valid_q && out_data == data_q));
    end
  end

  // Helper invariants for the induction
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] flight;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] written;
  logic [COUNT_W-1:0] reading;
  logic [COUNT_W-1:0] issued;
  logic [WIDTH-1:0] ram_rows[DEPTH];
  logic [WIDTH-1:0] queue_rows[QUEUE_DEPTH];

  assign queued = COUNT_W'(dut.queue_level);
  assign flight = COUNT_W'(dut.ren_q) + COUNT_W'(dut.read_q) + COUNT_W'(dut.land_valid_q);
  assign held = queued + flight;
  assign written = COUNT_W'(ram_level) - COUNT_W'(dut.wen_q);
  assign reading = queued + COUNT_W'(dut.land_valid_q);
  assign issued = reading + COUNT_W'(dut.read_q);

  for (genvar row = 0; row < DEPTH; row++) begin : g_ram_rows
    assign ram_rows[row] = dut.u_ram.u_peek.rows[row*WIDTH+:WIDTH];
  end

  for (genvar row = 0; row < QUEUE_DEPTH; row++) begin : g_queue_rows
    assign queue_rows[row] = dut.u_queue.u_peek.rows[row*WIDTH+:WIDTH];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      h_total : assert (count_q == held + COUNT_W'(ram_level));
      h_queued : assert (queued <= COUNT_W'(QUEUE_DEPTH));
      h_held : assert (held <= COUNT_W'(QUEUE_DEPTH));
      h_ram_level : assert (COUNT_W'(ram_level) <= COUNT_W'(DEPTH));
      h_land : assert (!dut.land_valid_q || dut.land_q == queue_q[queued]);
      h_read : assert (!dut.read_q || dut.ram_rdata == queue_q[reading]);
      h_ren :
      assert (!dut.ren_q || (COUNT_W'(ram_level) < COUNT_W'(DEPTH) &&
                      dut.raddr_q == PTR_W'(dut.rd_ptr_q - 1'b1) &&
                      ram_rows[dut.raddr_q] == queue_q[issued]));
      h_wen :
      assert (!dut.wen_q || (ram_level != '0 && dut.waddr_q == PTR_W'(dut.wr_ptr_q - 1'b1) &&
                      dut.wdata_q == queue_q[held+written]));
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        assert (i >= int'(queued) || queue_rows[PTR_W'(dut.u_queue.rd_ptr_q+i)] == queue_q[i]);
      end
      for (int i = 0; i < DEPTH; i++) begin
        assert (i >= int'(written) || ram_rows[PTR_W'(dut.rd_ptr_q+i)] == queue_q[int'(held)+i]);
      end
    end
  end

endmodule

bind al_ram_2p al_fv_peek #(
    .WIDTH(BITS),
    .ROWS (WORDS)
) u_peek (.rows({mem_q[3], mem_q[2], mem_q[1], mem_q[0]}));

bind al_fifo al_fv_peek #(
    .WIDTH(WIDTH),
    .ROWS (DEPTH)
) u_peek (.rows({mem_q[3], mem_q[2], mem_q[1], mem_q[0]}));
