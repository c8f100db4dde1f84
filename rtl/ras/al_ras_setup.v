// The fragment setup prepares the next fragment while the writer streams the
// current one. It looks the key up in the context CAM (opening a context on a
// miss, evicting the oldest when none is free), loads the context's extent row,
// checks the fragment against it, reads the page-table slots the fragment
// covers and reserves and allocates the missing pages. The result waits as one
// record until the writer takes it. When the writer holds the same context we
// check against the row the writer will write, so that back-to-back fragments
// of one datagram see each other's extents.
module al_ras_setup (
    clk,
    rst_n,
    ras_fv_valid,
    ras_fv_pop,
    ras_fv_offset,
    ras_fv_mf,
    ras_fv_ihl,
    ras_fv_total,
    ras_fv_tos,
    ras_fv_ttl,
    ras_frg_lock,
    ras_ctx_hit,
    ras_ctx_hit_index,
    ras_ctx_hit_poisoned,
    ras_ctx_free_any,
    ras_ctx_free_index,
    ras_ctx_victim_any,
    ras_ctx_victim_index,
    ras_ctx_page_victim_any,
    ras_ctx_page_victim_index,
    ras_ctx_done_any,
    ras_set_op_valid,
    ras_set_op,
    ras_set_op_index,
    ras_set_pin_valid,
    ras_set_pin_index,
    ras_frg_page_set,
    ras_frg_wlk_valid,
    ras_frg_wlk_evict,
    ras_frg_wlk_index,
    ras_frg_wlk_count,
    ras_frg_wlk_ingress,
    ras_wlk_idle,
    ras_wlk_ext_req,
    ras_wlk_ext_index,
    ras_wlk_ext_gnt,
    ras_ext_count,
    ras_ext_ingress,
    ras_pt_m_req,
    ras_pt_m_we,
    ras_pt_m_addr,
    ras_pt_m_wdata,
    ras_pt_rdata,
    ras_fl_valid,
    ras_fl_page,
    ras_fl_pop,
    ras_fl_count,
    ras_wrt_active,
    ras_wrt_ctx,
    ras_wrt_complete,
    ras_wrt_end,
    ras_wrt_row,
    ras_rec_valid,
    ras_rec_take,
    ras_rec_drop,
    ras_rec_drop_id,
    ras_rec_ctx,
    ras_rec_fwd,
    ras_rec_row,
    ras_rec_len,
    ras_rec_end,
    ras_rec_rows,
    ras_rec_offset,
    ras_rec_mf,
    ras_rec_ihl,
    ras_rec_tos,
    ras_rec_ttl,
    ras_map_slot,
    ras_map_page,
    ras_set_busy
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTX_W = 6;
  localparam OFFSET_W = 13;
  localparam IHL_W = 4;
  localparam POS_W = OFFSET_W + 4;
  localparam COUNT_W = 5;
  localparam PAGE_W = 9;
  localparam SLOT_W = 6;
  localparam NUM_SLOTS = 37;
  localparam PT_ADDR_W = CTX_W + SLOT_W;
  localparam PT_W = PAGE_W + 1;
  localparam DROW_W = 11;
  localparam FL_COUNT_W = PAGE_W + 1;
  localparam NUM_CTX = 64;

  // Extent row layout
  localparam EXTENTS = 16;
  localparam START_W = 11;
  localparam EXT_W = START_W + AL_LEN_W;
  localparam LIST_W = EXTENTS * EXT_W;
  localparam EXT_ROW_W = 512;
  localparam COUNT_LSB = LIST_W;
  localparam BYTES_LSB = COUNT_LSB + COUNT_W;
  localparam END_LSB = BYTES_LSB + AL_LEN_W;
  localparam END_KNOWN_BIT = END_LSB + AL_LEN_W;
  localparam INGRESS_LSB = END_KNOWN_BIT + 1;
  // After the ingress length, TOS, TTL and the short flag
  localparam TOO_LONG_BIT = INGRESS_LSB + AL_LEN_W + 8 + 8 + 1;

  input wire clk;
  input wire rst_n;
  input wire ras_fv_valid;
  output wire ras_fv_pop;
  input wire [OFFSET_W-1:0] ras_fv_offset;
  input wire ras_fv_mf;
  input wire [IHL_W-1:0] ras_fv_ihl;
  input wire [AL_LEN_W-1:0] ras_fv_total;
  input wire [7:0] ras_fv_tos;
  input wire [7:0] ras_fv_ttl;
  output wire ras_frg_lock;
  input wire ras_ctx_hit;
  input wire [CTX_W-1:0] ras_ctx_hit_index;
  input wire ras_ctx_hit_poisoned;
  input wire ras_ctx_free_any;
  input wire [CTX_W-1:0] ras_ctx_free_index;
  input wire ras_ctx_victim_any;
  input wire [CTX_W-1:0] ras_ctx_victim_index;
  input wire ras_ctx_page_victim_any;
  input wire [CTX_W-1:0] ras_ctx_page_victim_index;
  input wire ras_ctx_done_any;
  output wire ras_set_op_valid;
  output wire [1:0] ras_set_op;
  output wire [CTX_W-1:0] ras_set_op_index;
  output wire ras_set_pin_valid;
  output wire [CTX_W-1:0] ras_set_pin_index;
  output wire ras_frg_page_set;
  output wire ras_frg_wlk_valid;
  output wire ras_frg_wlk_evict;
  output wire [CTX_W-1:0] ras_frg_wlk_index;
  output wire [COUNT_W-1:0] ras_frg_wlk_count;
  output wire [AL_LEN_W-1:0] ras_frg_wlk_ingress;
  input wire ras_wlk_idle;
  input wire ras_wlk_ext_req;
  input wire [CTX_W-1:0] ras_wlk_ext_index;
  output wire ras_wlk_ext_gnt;
  output wire [COUNT_W-1:0] ras_ext_count;
  output wire [AL_LEN_W-1:0] ras_ext_ingress;
  output wire ras_pt_m_req;
  output wire ras_pt_m_we;
  output wire [PT_ADDR_W-1:0] ras_pt_m_addr;
  output wire [PT_W-1:0] ras_pt_m_wdata;
  input wire [PT_W-1:0] ras_pt_rdata;
  input wire ras_fl_valid;
  input wire [PAGE_W-1:0] ras_fl_page;
  output wire ras_fl_pop;
  input wire [FL_COUNT_W-1:0] ras_fl_count;
  input wire ras_wrt_active;
  input wire [CTX_W-1:0] ras_wrt_ctx;
  input wire ras_wrt_complete;
  input wire ras_wrt_end;
  input wire [EXT_ROW_W-1:0] ras_wrt_row;
  output wire ras_rec_valid;
  input wire ras_rec_take;
  output wire ras_rec_drop;
  output wire [AL_STAT_ID_W-1:0] ras_rec_drop_id;
  output wire [CTX_W-1:0] ras_rec_ctx;
  output wire ras_rec_fwd;
  output wire [EXT_ROW_W-1:0] ras_rec_row;
  output wire [AL_LEN_W-1:0] ras_rec_len;
  output wire [AL_LEN_W-1:0] ras_rec_end;
  output wire [DROW_W-1:0] ras_rec_rows;
  output wire [OFFSET_W-1:0] ras_rec_offset;
  output wire ras_rec_mf;
  output wire [IHL_W-1:0] ras_rec_ihl;
  output wire [7:0] ras_rec_tos;
  output wire [7:0] ras_rec_ttl;
  input wire [SLOT_W-1:0] ras_map_slot;
  output wire [PAGE_W-1:0] ras_map_page;
  output wire ras_set_busy;

  // Port operations
  localparam [1:0] FRG_OPEN = 2'd0;
  localparam [1:0] FRG_POISON = 2'd1;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_MATCH = 4'd1;
  localparam [STATE_W-1:0] S_LOAD = 4'd2;
  localparam [STATE_W-1:0] S_CHECK = 4'd3;
  localparam [STATE_W-1:0] S_DECIDE = 4'd4;
  localparam [STATE_W-1:0] S_PTRD = 4'd5;
  localparam [STATE_W-1:0] S_RESERVE = 4'd6;
  localparam [STATE_W-1:0] S_ALLOC = 4'd7;
  localparam [STATE_W-1:0] S_DONE = 4'd8;
  localparam [STATE_W-1:0] S_WAIT = 4'd9;
  localparam [STATE_W-1:0] S_HOLD = 4'd10;
  localparam [STATE_W-1:0] S_FETCH = 4'd11;
  localparam [STATE_W-1:0] S_LAND = 4'd12;

  localparam [SLOT_W-1:0] NO_NEED = 6'd0;
  localparam [AL_LEN_W-1:0] ZERO_LEN = {AL_LEN_W{1'b0}};

  reg  [     STATE_W-1:0] ras_state_q;
  reg  [       CTX_W-1:0] ras_ctx_q;
  reg                     ras_pin_q;
  reg                     ras_new_q;
  reg                     ras_fwd_q;
  reg                     ras_drop_q;
  reg  [AL_STAT_ID_W-1:0] ras_drop_id_q;
  reg                     ras_wrt_end_q;

  // Fragment geometry, latched while the setup is idle
  reg  [    AL_LEN_W-1:0] ras_len_q;
  reg  [       POS_W-1:0] ras_end_q;
  reg  [      SLOT_W-1:0] ras_first_slot_q;
  reg  [      SLOT_W-1:0] ras_last_slot_q;
  reg  [      DROW_W-1:0] ras_rows_q;
  reg  [    OFFSET_W-1:0] ras_offset_q;
  reg                     ras_mf_q;
  reg  [       IHL_W-1:0] ras_ihl_q;
  reg  [             7:0] ras_tos_q;
  reg  [             7:0] ras_ttl_q;

  wire [    AL_LEN_W-1:0] ras_len;
  wire [       POS_W-1:0] ras_end;
  // Only the slot bits of the last byte are needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       POS_W-1:0] ras_end_m1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ras_len = ras_fv_total - {{(AL_LEN_W - IHL_W - 2) {1'b0}}, ras_fv_ihl, 2'b00};
  assign ras_end = {1'b0, ras_fv_offset, 3'b000} + {{(POS_W - AL_LEN_W) {1'b0}}, ras_len};
  assign ras_end_m1 = ras_end - 1'b1;

  // The writer's extent write and its completion change what the CAM reports
  // one cycle later, so a lookup waits out that cycle too
  wire ras_wrt_settling;
  wire ras_wrt_quiet;

  assign ras_wrt_settling = ras_wrt_end || ras_wrt_end_q;

  // Eviction and running out of room wait until the writer is done, so the
  // writer's datagram can be the oldest victim or a finished one, as it would
  // be if fragments were taken one at a time
  assign ras_wrt_quiet = !ras_wrt_active && !ras_wrt_settling;

  // Extent memory: the writer's write-back first, then the lookup read and the
  // empty row of a fresh context, then the walker's row reads
  reg  [EXT_ROW_W-1:0] ras_row_q;
  reg  [EXT_ROW_W-1:0] ras_ext_land_q;
  wire [EXT_ROW_W-1:0] ras_ext_rdata;
  wire                 ras_ext_rd;
  wire                 ras_ext_fresh;
  wire                 ras_no_room;
  wire                 ras_match_go;
  wire                 ras_same_ctx;

  assign ras_match_go = (ras_state_q == S_MATCH) && !ras_wrt_settling;
  assign ras_same_ctx = ras_wrt_active && (ras_wrt_ctx == ras_ctx_hit_index);
  assign ras_ext_rd = ras_match_go && ras_ctx_hit && !ras_ctx_hit_poisoned &&
      !(ras_same_ctx && ras_wrt_complete);
  // A fresh context that gets no room still writes its empty row, because the walker reads it
  assign ras_ext_fresh = ras_no_room && ras_new_q;
  assign ras_wlk_ext_gnt = ras_wlk_ext_req && !ras_wrt_end && !ras_ext_rd && !ras_ext_fresh;

  al_ras_ram #(
      .WORDS(NUM_CTX),
      .BITS (EXT_ROW_W)
  ) u_extents (
      .clk(clk),
      .rst_n(rst_n),
      .ram_cs(ras_wrt_end || ras_ext_rd || ras_ext_fresh || ras_wlk_ext_gnt),
      .ram_we(ras_wrt_end || ras_ext_fresh),
      .ram_addr (ras_wrt_end ? ras_wrt_ctx : ras_ext_rd ? ras_ctx_hit_index :
                 ras_ext_fresh ? ras_ctx_q : ras_wlk_ext_index),
      .ram_wdata(ras_wrt_end ? ras_wrt_row : {EXT_ROW_W{1'b0}}),
      .ram_rdata(ras_ext_rdata)
  );

  // The row lands in a register with nothing in front, so that placement
  // can keep it at the macro pins, and its users take it a cycle later. A read
  // is used three cycles after it, in S_LOAD here and W_ROWD in the walker.
  always @(posedge clk) begin
    ras_ext_land_q <= ras_ext_rdata;
  end

  assign ras_ext_count   = ras_ext_land_q[COUNT_LSB+:COUNT_W];
  assign ras_ext_ingress = ras_ext_land_q[INGRESS_LSB+:AL_LEN_W];

  // Row under check: empty for a fresh context, the writer's coming row when
  // the writer holds the same context, and the stored row otherwise
  always @(posedge clk) begin
    if (ras_state_q == S_LOAD) begin
      ras_row_q <= ras_new_q ? {EXT_ROW_W{1'b0}} : ras_fwd_q ? ras_wrt_row : ras_ext_land_q;
    end
  end

  // Extent checks, registered at the end of S_CHECK
  wire ras_duplicate;
  wire ras_overlap;
  wire ras_end_bad;
  wire ras_too_large;
  wire ras_too_many;
  wire ras_poison;
  wire [AL_STAT_ID_W-1:0] ras_poison_id;

  al_ras_extent u_extent (
      .clk              (clk),
      .rst_n            (rst_n),
      .ras_ext_list     (ras_row_q[LIST_W-1:0]),
      .ras_ext_count    (ras_row_q[COUNT_LSB+:COUNT_W]),
      .ras_ext_end      (ras_row_q[END_LSB+:AL_LEN_W]),
      .ras_ext_end_known(ras_row_q[END_KNOWN_BIT]),
      .ras_ext_new_start(ras_offset_q),
      .ras_ext_new_end  (ras_end_q),
      .ras_ext_new_mf   (ras_mf_q),
      .ras_ext_duplicate(ras_duplicate),
      .ras_ext_overlap  (ras_overlap),
      .ras_ext_end_bad  (ras_end_bad),
      .ras_ext_too_large(ras_too_large),
      .ras_ext_too_many (ras_too_many)
  );

  // The writer marks a datagram whose ingress length would not fit
  wire ras_too_long;

  assign ras_too_long = ras_row_q[TOO_LONG_BIT];
  assign ras_poison = ras_too_large || ras_too_long || ras_end_bad || ras_overlap || ras_too_many;
  assign ras_poison_id = (ras_too_large || ras_too_long) ? AL_ST_RAS_TOO_LARGE :
      ras_end_bad ? AL_ST_RAS_END : ras_overlap ? AL_ST_RAS_OVERLAP : AL_ST_RAS_TOO_MANY;

  // Page-table pass and allocation into one of two page maps. The writer reads
  // the other map, and the two swap when the writer takes the record.
  reg  [   SLOT_W-1:0] ras_slot_q;
  reg                  ras_issued_q;
  reg                  ras_pt_pend_q;
  reg                  ras_pt_wait_q;
  reg                  ras_pt_data_q;
  reg  [   SLOT_W-1:0] ras_pt_slot_q;
  reg  [   SLOT_W-1:0] ras_pt_wait_slot_q;
  reg  [   SLOT_W-1:0] ras_pt_data_slot_q;
  reg  [   SLOT_W-1:0] ras_need_q;
  reg  [NUM_SLOTS-1:0] ras_new_slot_q;
  reg                  ras_bank_q;
  reg  [   PAGE_W-1:0] ras_map0_q         [0:NUM_SLOTS-1];
  reg  [   PAGE_W-1:0] ras_map1_q         [0:NUM_SLOTS-1];
  wire                 ras_ptrd_issue;
  wire                 ras_alloc_here;
  wire                 ras_alloc_fire;
  wire                 ras_alloc_step;
  wire                 ras_enough;
  wire                 ras_map_set;
  wire [   SLOT_W-1:0] ras_map_set_slot;
  wire [   PAGE_W-1:0] ras_map_set_page;

  assign ras_ptrd_issue = (ras_state_q == S_PTRD) && !ras_issued_q;
  assign ras_alloc_here = ras_new_slot_q[ras_slot_q];
  assign ras_alloc_fire = (ras_state_q == S_ALLOC) && ras_alloc_here && ras_fl_valid;
  assign ras_alloc_step = (ras_state_q == S_ALLOC) && (!ras_alloc_here || ras_fl_valid);
  assign ras_enough = ({{(FL_COUNT_W - SLOT_W) {1'b0}}, ras_need_q} <= ras_fl_count);

  assign ras_pt_m_req = ras_ptrd_issue || ras_alloc_fire;
  assign ras_pt_m_we = ras_alloc_fire;
  assign ras_pt_m_addr = {ras_ctx_q, ras_slot_q};
  assign ras_pt_m_wdata = {1'b1, ras_fl_page};
  assign ras_fl_pop = ras_alloc_fire;
  assign ras_frg_page_set = ras_alloc_fire;

  assign ras_map_set = ras_alloc_fire || (ras_pt_data_q && ras_pt_rdata[PAGE_W]);
  assign ras_map_set_slot = ras_alloc_fire ? ras_slot_q : ras_pt_data_slot_q;
  assign ras_map_set_page = ras_alloc_fire ? ras_fl_page : ras_pt_rdata[PAGE_W-1:0];

  always @(posedge clk) begin
    if (ras_map_set && !ras_bank_q) begin
      ras_map0_q[ras_map_set_slot] <= ras_map_set_page;
    end
    if (ras_map_set && ras_bank_q) begin
      ras_map1_q[ras_map_set_slot] <= ras_map_set_page;
    end
  end

  assign ras_map_page = ras_bank_q ? ras_map0_q[ras_map_slot] : ras_map1_q[ras_map_slot];

  // Control
  wire ras_evict_now;
  wire ras_poison_now;
  wire ras_reserve_go;
  wire ras_decide_go;

  assign ras_frg_lock = ((ras_state_q == S_IDLE) && ras_fv_valid) || (ras_state_q == S_MATCH);
  // Finished datagrams still count as contexts and pages until they leave, so we wait for them first
  assign ras_reserve_go = (ras_state_q == S_RESERVE) && !ras_enough && ras_wrt_quiet &&
      !ras_ctx_done_any && ras_wlk_idle;
  assign ras_evict_now = (ras_match_go && !ras_ctx_hit && !ras_ctx_free_any && !ras_ctx_done_any &&
      ras_ctx_victim_any && ras_wlk_idle && ras_wrt_quiet) ||
      (ras_reserve_go && ras_ctx_page_victim_any);
  assign ras_no_room = ras_reserve_go && !ras_ctx_page_victim_any;
  // A poison of the context in the writer's hands waits until its row is written
  assign ras_decide_go = (ras_state_q == S_DECIDE) && !ras_wrt_settling;
  assign ras_poison_now = ras_decide_go && !ras_duplicate && ras_poison && !ras_fwd_q &&
      ras_wlk_idle;

  assign ras_set_op_valid = (ras_match_go && !ras_ctx_hit && ras_ctx_free_any) || ras_poison_now;
  assign ras_set_op = ras_poison_now ? FRG_POISON : FRG_OPEN;
  assign ras_set_op_index = (ras_state_q == S_MATCH) ? ras_ctx_free_index : ras_ctx_q;
  assign ras_set_pin_valid = ras_pin_q;
  assign ras_set_pin_index = ras_ctx_q;

  assign ras_frg_wlk_valid = ras_evict_now || ras_poison_now;
  assign ras_frg_wlk_evict = ras_evict_now;
  assign ras_frg_wlk_index = (ras_state_q == S_MATCH) ? ras_ctx_victim_index :
      (ras_state_q == S_RESERVE) ? ras_ctx_page_victim_index : ras_ctx_q;
  assign ras_frg_wlk_count = ras_row_q[COUNT_LSB+:COUNT_W];
  assign ras_frg_wlk_ingress = ras_row_q[INGRESS_LSB+:AL_LEN_W];

  // Record for the writer
  assign ras_rec_valid = (ras_state_q == S_DONE);
  assign ras_fv_pop = ras_rec_valid && ras_rec_take;
  assign ras_rec_drop = ras_drop_q;
  assign ras_rec_drop_id = ras_drop_id_q;
  assign ras_rec_ctx = ras_ctx_q;
  assign ras_rec_fwd = ras_fwd_q;
  assign ras_rec_row = ras_row_q;
  assign ras_rec_len = ras_len_q;
  assign ras_rec_end = ras_end_q[AL_LEN_W-1:0];
  assign ras_rec_rows = ras_rows_q;
  assign ras_rec_offset = ras_offset_q;
  assign ras_rec_mf = ras_mf_q;
  assign ras_rec_ihl = ras_ihl_q;
  assign ras_rec_tos = ras_tos_q;
  assign ras_rec_ttl = ras_ttl_q;

  assign ras_set_busy = (ras_state_q != S_IDLE) || ras_pt_pend_q || ras_pt_wait_q || ras_pt_data_q ||
      ras_wrt_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_state_q        <= S_IDLE;
      ras_ctx_q          <= {CTX_W{1'b0}};
      ras_pin_q          <= 1'b0;
      ras_new_q          <= 1'b0;
      ras_fwd_q          <= 1'b0;
      ras_drop_q         <= 1'b0;
      ras_drop_id_q      <= {AL_STAT_ID_W{1'b0}};
      ras_wrt_end_q      <= 1'b0;
      ras_len_q          <= {AL_LEN_W{1'b0}};
      ras_end_q          <= {POS_W{1'b0}};
      ras_first_slot_q   <= {SLOT_W{1'b0}};
      ras_last_slot_q    <= {SLOT_W{1'b0}};
      ras_rows_q         <= {DROW_W{1'b0}};
      ras_offset_q       <= {OFFSET_W{1'b0}};
      ras_mf_q           <= 1'b0;
      ras_ihl_q          <= {IHL_W{1'b0}};
      ras_tos_q          <= 8'd0;
      ras_ttl_q          <= 8'd0;
      ras_slot_q         <= {SLOT_W{1'b0}};
      ras_issued_q       <= 1'b0;
      ras_pt_pend_q      <= 1'b0;
      ras_pt_wait_q      <= 1'b0;
      ras_pt_data_q      <= 1'b0;
      ras_pt_slot_q      <= {SLOT_W{1'b0}};
      ras_pt_wait_slot_q <= {SLOT_W{1'b0}};
      ras_pt_data_slot_q <= {SLOT_W{1'b0}};
      ras_need_q         <= {SLOT_W{1'b0}};
      ras_new_slot_q     <= {NUM_SLOTS{1'b0}};
      ras_bank_q         <= 1'b0;
    end else begin
      ras_wrt_end_q <= ras_wrt_end;
      ras_pt_pend_q <= ras_ptrd_issue;
      ras_pt_wait_q <= ras_pt_pend_q;
      ras_pt_data_q <= ras_pt_wait_q;
      ras_pt_slot_q <= ras_slot_q;
      ras_pt_wait_slot_q <= ras_pt_slot_q;
      ras_pt_data_slot_q <= ras_pt_wait_slot_q;
      if (ras_pt_data_q && !ras_pt_rdata[PAGE_W]) begin
        ras_need_q <= ras_need_q + 1'b1;
        ras_new_slot_q[ras_pt_data_slot_q] <= 1'b1;
      end

      case (ras_state_q)
        S_IDLE: begin
          ras_len_q        <= ras_len;
          ras_end_q        <= ras_end;
          ras_first_slot_q <= ras_fv_offset[DROW_W-1:5];
          ras_last_slot_q  <= ras_end_m1[DROW_W+2:8];
          ras_rows_q       <= ras_len[AL_LEN_W-1:3] + {{(DROW_W - 1) {1'b0}}, |ras_len[2:0]};
          ras_new_q        <= 1'b0;
          ras_fwd_q        <= 1'b0;
          ras_drop_q       <= 1'b0;
          ras_offset_q     <= ras_fv_offset;
          ras_mf_q         <= ras_fv_mf;
          ras_ihl_q        <= ras_fv_ihl;
          ras_tos_q        <= ras_fv_tos;
          ras_ttl_q        <= ras_fv_ttl;
          if (ras_fv_valid) begin
            ras_state_q <= S_MATCH;
          end
        end
        S_MATCH: begin
          if (ras_wrt_settling) begin
            ras_state_q <= S_MATCH;
          end else if (ras_ctx_hit && ras_ctx_hit_poisoned) begin
            ras_drop_q    <= 1'b1;
            ras_drop_id_q <= AL_ST_RAS_POISONED;
            ras_state_q   <= S_DONE;
          end else if (ras_ctx_hit && ras_same_ctx && ras_wrt_complete) begin
            // The writer completes this datagram, so the fragment starts a new one after it
            ras_state_q <= S_HOLD;
          end else if (ras_ctx_hit) begin
            ras_ctx_q   <= ras_ctx_hit_index;
            ras_pin_q   <= 1'b1;
            ras_fwd_q   <= ras_same_ctx;
            ras_state_q <= S_FETCH;
          end else if (ras_ctx_free_any) begin
            ras_ctx_q   <= ras_ctx_free_index;
            ras_pin_q   <= 1'b1;
            ras_new_q   <= 1'b1;
            ras_state_q <= S_FETCH;
          end else begin
            // Wait for an eviction or for a finished datagram to leave, then look up again
            ras_state_q <= S_WAIT;
          end
        end
        S_FETCH: begin
          ras_state_q <= S_LAND;
        end
        S_LAND: begin
          ras_state_q <= S_LOAD;
        end
        S_LOAD: begin
          ras_state_q <= S_CHECK;
        end
        S_CHECK: begin
          ras_state_q <= S_DECIDE;
        end
        S_DECIDE: begin
          ras_slot_q     <= ras_first_slot_q;
          ras_issued_q   <= 1'b0;
          ras_need_q     <= NO_NEED;
          ras_new_slot_q <= {NUM_SLOTS{1'b0}};
          if (ras_duplicate) begin
            ras_pin_q     <= 1'b0;
            ras_drop_q    <= 1'b1;
            ras_drop_id_q <= AL_ST_RAS_DUPLICATE;
            ras_state_q   <= S_DONE;
          end else if (ras_poison && ras_fwd_q) begin
            ras_pin_q   <= 1'b0;
            ras_state_q <= S_HOLD;
          end else if (ras_poison) begin
            if (ras_poison_now) begin
              ras_pin_q     <= 1'b0;
              ras_drop_q    <= 1'b1;
              ras_drop_id_q <= ras_poison_id;
              ras_state_q   <= S_DONE;
            end
          end else if (ras_len_q == ZERO_LEN) begin
            ras_state_q <= S_DONE;
          end else begin
            ras_state_q <= S_PTRD;
          end
        end
        S_PTRD: begin
          if (!ras_issued_q) begin
            if (ras_slot_q == ras_last_slot_q) begin
              ras_issued_q <= 1'b1;
            end else begin
              ras_slot_q <= ras_slot_q + 1'b1;
            end
          end else if (!ras_pt_pend_q && !ras_pt_wait_q && !ras_pt_data_q) begin
            ras_slot_q  <= ras_first_slot_q;
            ras_state_q <= S_RESERVE;
          end
        end
        S_RESERVE: begin
          if (ras_enough) begin
            ras_state_q <= S_ALLOC;
          end else if (ras_no_room) begin
            ras_pin_q     <= 1'b0;
            ras_drop_q    <= 1'b1;
            ras_drop_id_q <= AL_ST_RAS_NO_ROOM;
            ras_state_q   <= S_DONE;
          end
        end
        S_ALLOC: begin
          if (ras_alloc_step) begin
            if (ras_slot_q == ras_last_slot_q) begin
              ras_state_q <= S_DONE;
            end else begin
              ras_slot_q <= ras_slot_q + 1'b1;
            end
          end
        end
        S_DONE: begin
          // The writer pins the context from the same edge on
          if (ras_rec_take) begin
            ras_pin_q   <= 1'b0;
            ras_bank_q  <= !ras_bank_q;
            ras_state_q <= S_IDLE;
          end
        end
        S_HOLD: begin
          if (!ras_wrt_active) begin
            ras_state_q <= S_IDLE;
          end
        end
        default: begin
          if (ras_wlk_idle && !ras_wrt_active) begin
            ras_state_q <= S_IDLE;
          end
        end
      endcase
    end
  end

endmodule
