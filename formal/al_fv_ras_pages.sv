// Page allocator at its full 512 pages, with a counting free list
//
// The reassembly logic around it is replaced by users that take pages from
// the free list and return only pages they hold, the walker waiting for its
// ready. We follow one watched page through the list and the users.
// The assertions read the asynchronous reset as a plain condition
/* verilator lint_off SYNCASYNCNET */
module al_fv_ras_pages (
    input logic clk,
    input logic rst_n,
    input logic pt_m_req,
    input logic pt_m_we,
    input logic [11:0] pt_m_addr,
    input logic [9:0] pt_m_wdata,
    input logic pt_r_req,
    input logic pt_r_we,
    input logic [11:0] pt_r_addr,
    input logic [9:0] pt_r_wdata,
    input logic pt_w_req,
    input logic pt_w_we,
    input logic [11:0] pt_w_addr,
    input logic [9:0] pt_w_wdata,
    input logic fl_pop,
    input logic fl_push_r,
    input logic [8:0] fl_push_r_page,
    input logic fl_push_w,
    input logic [8:0] fl_push_w_page,
    input logic [8:0] watch_page
);

  localparam int PAGE_W = 9;
  localparam int COUNT_W = PAGE_W + 1;
  localparam int ENTRY_W = PAGE_W + 2;
  localparam logic [ENTRY_W-1:0] ALL_PAGES = 11'd512;
  localparam logic [12:0] INIT_LAST = 13'd4096;

  logic init_done;
  logic fl_valid;
  logic [PAGE_W-1:0] fl_page;
  logic fl_push_w_ready;
  logic [COUNT_W-1:0] fl_count;

  // The page table side is not checked here
  /* verilator lint_off PINCONNECTEMPTY */
  al_ras_pages dut (
      .clk(clk),
      .rst_n(rst_n),
      .ras_init_done(init_done),
      .ras_pt_m_req(pt_m_req),
      .ras_pt_m_we(pt_m_we),
      .ras_pt_m_addr(pt_m_addr),
      .ras_pt_m_wdata(pt_m_wdata),
      .ras_pt_r_req(pt_r_req),
      .ras_pt_r_we(pt_r_we),
      .ras_pt_r_addr(pt_r_addr),
      .ras_pt_r_wdata(pt_r_wdata),
      .ras_pt_r_gnt(),
      .ras_pt_w_req(pt_w_req),
      .ras_pt_w_we(pt_w_we),
      .ras_pt_w_addr(pt_w_addr),
      .ras_pt_w_wdata(pt_w_wdata),
      .ras_pt_w_gnt(),
      .ras_pt_rdata(),
      .ras_fl_valid(fl_valid),
      .ras_fl_page(fl_page),
      .ras_fl_pop(fl_pop),
      .ras_fl_push_r(fl_push_r),
      .ras_fl_push_r_page(fl_push_r_page),
      .ras_fl_push_w(fl_push_w),
      .ras_fl_push_w_page(fl_push_w_page),
      .ras_fl_push_w_ready(fl_push_w_ready),
      .ras_fl_count(fl_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  // Watched page, fixed for the whole run
  logic [PAGE_W-1:0] watch_q;

  always @(posedge clk) begin
    watch_q <= watch_page;
  end

  // Free list seen through the counting stand-in
  wire [ENTRY_W-1:0] entries = dut.u_free.entries_q;
  wire list_push = dut.u_free.in_valid;
  wire [PAGE_W-1:0] list_push_page = dut.u_free.in_data;
  wire list_ready = dut.u_free.in_ready;
  wire pop = fl_pop && fl_valid;
  wire [1:0] user_pushes = 2'(fl_push_r) + 2'(fl_push_w);

  // Users and the watched page
  logic [COUNT_W-1:0] held_q;
  logic watch_held_q;
  logic watch_listed_q;
  logic [ENTRY_W-1:0] watch_ahead_q;

  wire watch_at_head = watch_listed_q && (watch_ahead_q == '0);
  wire [COUNT_W-1:0] others_held = held_q - COUNT_W'(watch_held_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      watch_held_q <= 1'b0;
      watch_listed_q <= 1'b0;
      watch_ahead_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(pop) - COUNT_W'(user_pushes);
      if (pop && watch_at_head) begin
        watch_listed_q <= 1'b0;
        watch_held_q   <= 1'b1;
      end else if (pop && watch_listed_q) begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
      if (list_push && list_push_page == watch_page) begin
        watch_listed_q <= 1'b1;
        watch_held_q   <= 1'b0;
        watch_ahead_q  <= entries - ENTRY_W'(pop);
      end
    end
  end

  // Environment
  // The free list stand-in is bound by the FIFO proof: the head is the oldest
  // entry and a list below its depth is ready.
  always @(*) begin
    if (started) begin
      assume (watch_page == watch_q);
    end
    assume (!fl_valid || entries != '0);
    assume (!fl_valid || ((fl_page == watch_page) == watch_at_head));
    assume (entries >= ALL_PAGES || list_ready);
    assume (init_done || !(fl_pop || fl_push_r || fl_push_w));
    assume (!fl_push_w || fl_push_w_ready);
    assume (!fl_push_r || (fl_push_r_page == watch_page ? watch_held_q : others_held != '0));
    assume (!fl_push_w || (fl_push_w_page == watch_page ? watch_held_q : others_held != '0));
    assume (!(fl_push_r && fl_push_w) || (fl_push_r_page != fl_push_w_page &&
        others_held >= COUNT_W'(2) - COUNT_W'(fl_push_r_page == watch_page || fl_push_w_page == watch_page)));
  end

  // Allocator properties
  always @(posedge clk) begin
    if (rst_n) begin
      a_exclusive : assert (!(pop && fl_page == watch_page) || !watch_held_q);
      a_total : assert (!init_done || ENTRY_W'(fl_count) + ENTRY_W'(held_q) == ALL_PAGES);
      a_count : assert (ENTRY_W'(fl_count) == entries);
      a_no_overflow : assert (!list_push || entries < ALL_PAGES);
      a_push_r : assert (!fl_push_r || (list_push && list_push_page == fl_push_r_page));
      a_push_w : assert (!fl_push_w || (list_push && list_push_page == fl_push_w_page));
    end
  end

  // Helper invariants for the induction
  wire [12:0] init_step = dut.ras_init_q;

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_place : assert (!(watch_held_q && watch_listed_q));
      a_placed : assert (!init_done || watch_held_q || watch_listed_q);
      a_ahead : assert (!watch_listed_q || watch_ahead_q < entries);
      a_held_watch : assert (!watch_held_q || held_q != '0);
      a_entries : assert (entries <= ALL_PAGES);
      a_init_range : assert (init_step <= INIT_LAST);
      a_init_list :
      assert (init_done || (held_q == '0 && !watch_held_q &&
          entries == ((init_step < 13'(ALL_PAGES)) ? ENTRY_W'(init_step) : ALL_PAGES) &&
          watch_listed_q == (init_step > 13'(watch_page)) && (!watch_listed_q ||
          watch_ahead_q == ENTRY_W'(watch_page))));
    end
  end

endmodule
