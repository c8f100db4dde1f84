// Page table and free page list. After reset an initialization walk clears
// every page-table entry and pushes the 512 pages onto the free list, and
// ras_init_done rises when it is done. The page table has one port shared by
// the fragment mapper, the release reader and the walker in that order of
// priority, and the mapper is never refused. Read data follows a read by three
// cycles. The release reader's page pushes go ahead of the walker's.
module al_ras_pages (
    clk,
    rst_n,
    ras_init_done,
    ras_pt_m_req,
    ras_pt_m_we,
    ras_pt_m_addr,
    ras_pt_m_wdata,
    ras_pt_r_req,
    ras_pt_r_we,
    ras_pt_r_addr,
    ras_pt_r_wdata,
    ras_pt_r_gnt,
    ras_pt_w_req,
    ras_pt_w_we,
    ras_pt_w_addr,
    ras_pt_w_wdata,
    ras_pt_w_gnt,
    ras_pt_rdata,
    ras_fl_valid,
    ras_fl_page,
    ras_fl_pop,
    ras_fl_push_r,
    ras_fl_push_r_page,
    ras_fl_push_w,
    ras_fl_push_w_page,
    ras_fl_push_w_ready,
    ras_fl_count,
    ras_pg_busy
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAGE_W = 9;
  localparam NUM_PAGES = 512;
  localparam PT_WORDS = 4096;
  localparam PT_ADDR_W = 12;
  localparam PT_W = PAGE_W + 1;
  localparam COUNT_W = PAGE_W + 1;

  input wire clk;
  input wire rst_n;
  output wire ras_init_done;
  input wire ras_pt_m_req;
  input wire ras_pt_m_we;
  input wire [PT_ADDR_W-1:0] ras_pt_m_addr;
  input wire [PT_W-1:0] ras_pt_m_wdata;
  input wire ras_pt_r_req;
  input wire ras_pt_r_we;
  input wire [PT_ADDR_W-1:0] ras_pt_r_addr;
  input wire [PT_W-1:0] ras_pt_r_wdata;
  output wire ras_pt_r_gnt;
  input wire ras_pt_w_req;
  input wire ras_pt_w_we;
  input wire [PT_ADDR_W-1:0] ras_pt_w_addr;
  input wire [PT_W-1:0] ras_pt_w_wdata;
  output wire ras_pt_w_gnt;
  output wire [PT_W-1:0] ras_pt_rdata;
  output wire ras_fl_valid;
  output wire [PAGE_W-1:0] ras_fl_page;
  input wire ras_fl_pop;
  input wire ras_fl_push_r;
  input wire [PAGE_W-1:0] ras_fl_push_r_page;
  input wire ras_fl_push_w;
  input wire [PAGE_W-1:0] ras_fl_push_w_page;
  output wire ras_fl_push_w_ready;
  output wire [COUNT_W-1:0] ras_fl_count;
  output wire ras_pg_busy;

  localparam [PT_ADDR_W:0] INIT_END = PT_WORDS;
  localparam [PT_ADDR_W:0] INIT_PAGES = NUM_PAGES;

  // Initialization walk
  reg  [PT_ADDR_W:0] ras_init_q;
  wire               ras_init_busy;
  wire               ras_init_push;

  assign ras_init_busy = (ras_init_q != INIT_END);
  assign ras_init_push = ras_init_busy && (ras_init_q < INIT_PAGES);
  assign ras_init_done = !ras_init_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_init_q <= {(PT_ADDR_W + 1) {1'b0}};
    end else if (ras_init_busy) begin
      ras_init_q <= ras_init_q + 1'b1;
    end
  end

  // Page table port
  wire                 ras_pt_cs;
  wire                 ras_pt_we;
  wire [PT_ADDR_W-1:0] ras_pt_addr;
  wire [     PT_W-1:0] ras_pt_wdata;

  assign ras_pt_r_gnt = ras_pt_r_req && !ras_pt_m_req && !ras_init_busy;
  assign ras_pt_w_gnt = ras_pt_w_req && !ras_pt_m_req && !ras_pt_r_req && !ras_init_busy;
  assign ras_pt_cs = ras_init_busy || ras_pt_m_req || ras_pt_r_req || ras_pt_w_req;
  assign ras_pt_we = ras_init_busy ? 1'b1 : ras_pt_m_req ? ras_pt_m_we :
      ras_pt_r_req ? ras_pt_r_we : ras_pt_w_we;
  assign ras_pt_addr = ras_init_busy ? ras_init_q[PT_ADDR_W-1:0] : ras_pt_m_req ? ras_pt_m_addr :
      ras_pt_r_req ? ras_pt_r_addr : ras_pt_w_addr;
  assign ras_pt_wdata = ras_init_busy ? {PT_W{1'b0}} : ras_pt_m_req ? ras_pt_m_wdata :
      ras_pt_r_req ? ras_pt_r_wdata : ras_pt_w_wdata;

  wire [PT_W-1:0] ras_pt_ram_rdata;
  reg  [PT_W-1:0] ras_pt_land_q;

  al_ras_ram #(
      .WORDS(PT_WORDS),
      .BITS (PT_W)
  ) u_pt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_cs   (ras_pt_cs),
      .ram_we   (ras_pt_we),
      .ram_addr (ras_pt_addr),
      .ram_wdata(ras_pt_wdata),
      .ram_rdata(ras_pt_ram_rdata)
  );

  // The macro takes about 9 ns from clock to data at the slow corner, so its
  // output loads a register in every cycle with nothing in front of it. The
  // macro holds its output until the next read, so the register holds each
  // read's data from the third cycle after the read until the next read's
  // data arrives, and needs no enable.
  always @(posedge clk) begin
    ras_pt_land_q <= ras_pt_ram_rdata;
  end

  assign ras_pt_rdata = ras_pt_land_q;

  // Free page list
  wire               ras_fl_push;
  wire [ PAGE_W-1:0] ras_fl_push_page;
  wire               ras_fl_pop_fire;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire               ras_fl_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only its refill activity is used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   PAGE_W:0] ras_fl_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ras_fl_refill;
  reg  [COUNT_W-1:0] ras_fl_count_q;

  assign ras_fl_push_w_ready = !ras_fl_push_r;
  assign ras_fl_push = ras_init_push || ras_fl_push_r || ras_fl_push_w;
  assign ras_fl_push_page = ras_init_push ? ras_init_q[PAGE_W-1:0] :
      ras_fl_push_r ? ras_fl_push_r_page : ras_fl_push_w_page;
  assign ras_fl_pop_fire = ras_fl_pop && ras_fl_valid;

  al_ras_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ras_fl_push),
      .in_ready    (ras_fl_in_ready),
      .in_data     (ras_fl_push_page),
      .out_valid   (ras_fl_valid),
      .out_ready   (ras_fl_pop),
      .out_data    (ras_fl_page),
      .ram_level   (ras_fl_level),
      .fifo_filling(ras_fl_refill)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_fl_count_q <= {COUNT_W{1'b0}};
    end else begin
      ras_fl_count_q <= ras_fl_count_q + {{(COUNT_W - 1) {1'b0}}, ras_fl_push} -
          {{(COUNT_W - 1) {1'b0}}, ras_fl_pop_fire};
    end
  end

  assign ras_fl_count = ras_fl_count_q;

  // The free list refills its queue from the RAM by itself after a push, so
  // it stays busy until the queue is full or the RAM is empty
  assign ras_pg_busy  = ras_init_busy || ras_fl_refill;

endmodule
