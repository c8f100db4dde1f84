// The context table keeps the 64 reassembly contexts in flops (key, state,
// opening tick, two age flags and a page flag) with an age matrix that orders
// them by opening.
// Every state change goes through one port where the fragment path wins over
// the release reader and the walker, so a context changes at most once a cycle.
// The walker may only take an open or poisoned context that neither the setup
// nor the writer pins, and never while a lookup is still using the registered
// match vector. Only ESP fragments come this way, so the key is stored and
// compared without its protocol byte.
module al_ras_ctx (
    clk,
    rst_n,
    csr_ras_timeout,
    csr_ras_prescale,
    ras_frg_key,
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
    ras_frg_op_valid,
    ras_frg_op,
    ras_frg_op_index,
    ras_frg_pin_valid,
    ras_frg_pin_index,
    ras_wrt_pin_valid,
    ras_wrt_pin_index,
    ras_frg_page_set,
    ras_rel_op_valid,
    ras_rel_op,
    ras_rel_op_index,
    ras_rel_op_gnt,
    ras_rel_key_index,
    ras_rel_key,
    ras_wlk_op_valid,
    ras_wlk_op,
    ras_wlk_op_index,
    ras_wlk_op_gnt,
    ras_wlk_op_ok,
    ras_wlk_op_poisoned,
    ras_wlk_pin_valid,
    ras_wlk_pin_index,
    ras_wlk_pages_clear,
    ras_ctx_has_pages,
    ras_ctx_tmo_valid,
    ras_ctx_tmo_index,
    ras_ctx_busy
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CTX = 64;
  localparam CTX_W = 6;
  localparam KEY_W = 2 * 32 + 8 + AL_IDENT_W;
  localparam STATE_W = 3;
  localparam TAG_W = KEY_W - 8;

  input wire clk;
  input wire rst_n;
  input wire [AL_TIMER_W-1:0] csr_ras_timeout;
  input wire [AL_TIMER_W-1:0] csr_ras_prescale;
  // The protocol byte is always ESP here, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KEY_W-1:0] ras_frg_key;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ras_frg_lock;
  output wire ras_ctx_hit;
  output wire [CTX_W-1:0] ras_ctx_hit_index;
  output wire ras_ctx_hit_poisoned;
  output reg ras_ctx_free_any;
  output reg [CTX_W-1:0] ras_ctx_free_index;
  output reg ras_ctx_victim_any;
  output reg [CTX_W-1:0] ras_ctx_victim_index;
  output reg ras_ctx_page_victim_any;
  output reg [CTX_W-1:0] ras_ctx_page_victim_index;
  output reg ras_ctx_done_any;
  input wire ras_frg_op_valid;
  input wire [1:0] ras_frg_op;
  input wire [CTX_W-1:0] ras_frg_op_index;
  input wire ras_frg_pin_valid;
  input wire [CTX_W-1:0] ras_frg_pin_index;
  input wire ras_wrt_pin_valid;
  input wire [CTX_W-1:0] ras_wrt_pin_index;
  input wire ras_frg_page_set;
  input wire ras_rel_op_valid;
  input wire ras_rel_op;
  input wire [CTX_W-1:0] ras_rel_op_index;
  output wire ras_rel_op_gnt;
  input wire [CTX_W-1:0] ras_rel_key_index;
  output wire [KEY_W-1:0] ras_rel_key;
  input wire ras_wlk_op_valid;
  input wire ras_wlk_op;
  input wire [CTX_W-1:0] ras_wlk_op_index;
  output wire ras_wlk_op_gnt;
  output wire ras_wlk_op_ok;
  output wire ras_wlk_op_poisoned;
  input wire ras_wlk_pin_valid;
  input wire [CTX_W-1:0] ras_wlk_pin_index;
  input wire ras_wlk_pages_clear;
  output wire [NUM_CTX-1:0] ras_ctx_has_pages;
  output reg ras_ctx_tmo_valid;
  output reg [CTX_W-1:0] ras_ctx_tmo_index;
  output wire ras_ctx_busy;

  // Context states
  localparam [STATE_W-1:0] CTX_FREE = 3'd0;
  localparam [STATE_W-1:0] CTX_OPEN = 3'd1;
  localparam [STATE_W-1:0] CTX_POISONED = 3'd2;
  localparam [STATE_W-1:0] CTX_READY = 3'd3;
  localparam [STATE_W-1:0] CTX_RELEASING = 3'd4;

  // Port operations
  localparam [1:0] FRG_OPEN = 2'd0;
  localparam [1:0] FRG_POISON = 2'd1;
  localparam [1:0] FRG_COMPLETE = 2'd2;
  localparam REL_START = 1'b0;
  localparam WLK_START = 1'b0;

  function [CTX_W-1:0] encode;
    input [NUM_CTX-1:0] onehot;
    integer i;
    begin
      encode = {CTX_W{1'b0}};
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if (onehot[i]) begin
          encode = encode | i[CTX_W-1:0];
        end
      end
    end
  endfunction

  reg  [   NUM_CTX*STATE_W-1:0] ras_state_q;
  wire [     NUM_CTX*TAG_W-1:0] ras_key_all;
  wire [NUM_CTX*AL_TIMER_W-1:0] ras_born_all;
  reg  [           NUM_CTX-1:0] ras_has_pages_q;
  reg  [        AL_TIMER_W-1:0] ras_now_q;
  reg  [           NUM_CTX-1:0] ras_age_half_q;
  reg  [           NUM_CTX-1:0] ras_age_full_q;

  // Decoded state vectors
  wire [           NUM_CTX-1:0] ras_is_free;
  wire [           NUM_CTX-1:0] ras_is_open;
  wire [           NUM_CTX-1:0] ras_is_poisoned;
  wire [           NUM_CTX-1:0] ras_is_done;
  wire [           NUM_CTX-1:0] ras_pinned;
  wire [           NUM_CTX-1:0] ras_match;
  wire [             TAG_W-1:0] ras_frg_tag;
  wire                          ras_open_now;

  assign ras_frg_tag  = {ras_frg_key[KEY_W-1:AL_IDENT_W+8], ras_frg_key[AL_IDENT_W-1:0]};
  assign ras_open_now = ras_frg_op_valid && (ras_frg_op == FRG_OPEN);

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_ctx
      assign ras_is_free[g] = (ras_state_q[g*STATE_W+:STATE_W] == CTX_FREE);
      assign ras_is_open[g] = (ras_state_q[g*STATE_W+:STATE_W] == CTX_OPEN);
      assign ras_is_poisoned[g] = (ras_state_q[g*STATE_W+:STATE_W] == CTX_POISONED);
      assign ras_is_done[g] = (ras_state_q[g*STATE_W+:STATE_W] == CTX_READY) ||
          (ras_state_q[g*STATE_W+:STATE_W] == CTX_RELEASING);
      assign ras_pinned[g] = (ras_frg_pin_valid && (ras_frg_pin_index == g)) ||
          (ras_wrt_pin_valid && (ras_wrt_pin_index == g)) ||
          (ras_wlk_pin_valid && (ras_wlk_pin_index == g));
      assign ras_match[g] = (ras_is_open[g] || ras_is_poisoned[g]) &&
          (ras_key_all[g*TAG_W+:TAG_W] == ras_frg_tag);
    end
  endgenerate

  // Key and opening tick, written only when the context opens. Each context
  // has its own clock gate instead of an enable mux on every one of its 96 flops.
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_key
      wire                  key_clk;
      reg  [     TAG_W-1:0] key_q;
      reg  [AL_TIMER_W-1:0] born_q;

      al_clk_gate u_key_gate (
          .clk_in (clk),
          .clk_en (ras_open_now && (ras_frg_op_index == g)),
          .test_en(1'b0),
          .clk_out(key_clk)
      );

      always @(posedge key_clk) begin
        key_q  <= ras_frg_tag;
        born_q <= ras_now_q;
      end

      assign ras_key_all[g*TAG_W+:TAG_W] = key_q;
      assign ras_born_all[g*AL_TIMER_W+:AL_TIMER_W] = born_q;
    end
  endgenerate

  // Age matrix, upper triangle: bit (i, j) with i < j is set when i opened before j
  wire [NUM_CTX*NUM_CTX-1:0] ras_older;

  genvar gi, gj;
  generate
    for (gi = 0; gi < NUM_CTX; gi = gi + 1) begin : g_row
      for (gj = 0; gj < NUM_CTX; gj = gj + 1) begin : g_col
        if (gi < gj) begin : g_flop
          reg older_q;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              older_q <= 1'b0;
            end else if (ras_open_now && (ras_frg_op_index == gj)) begin
              older_q <= 1'b1;
            end else if (ras_open_now && (ras_frg_op_index == gi)) begin
              older_q <= 1'b0;
            end
          end
          // Bit [i * N + j] tells that j is older than i
          assign ras_older[gj*NUM_CTX+gi] = older_q;
          assign ras_older[gi*NUM_CTX+gj] = !older_q;
        end else if (gi == gj) begin : g_diag
          assign ras_older[gi*NUM_CTX+gj] = 1'b0;
        end
      end
    end
  endgenerate

  // Oldest of a candidate set
  wire [NUM_CTX-1:0] ras_victim_cand;
  wire [NUM_CTX-1:0] ras_page_cand;
  wire [NUM_CTX-1:0] ras_victim_oldest;
  wire [NUM_CTX-1:0] ras_page_oldest;
  wire [NUM_CTX-1:0] ras_free_first;

  assign ras_victim_cand = (ras_is_open | ras_is_poisoned) & ~ras_pinned;
  assign ras_page_cand   = ras_is_open & ras_has_pages_q & ~ras_pinned;
  assign ras_free_first  = ras_is_free & ~(ras_is_free - 1'b1);

  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_oldest
      assign ras_victim_oldest[g] = ras_victim_cand[g] &&
          !(|(ras_victim_cand & ras_older[g*NUM_CTX+:NUM_CTX]));
      assign ras_page_oldest[g] = ras_page_cand[g] &&
          !(|(ras_page_cand & ras_older[g*NUM_CTX+:NUM_CTX]));
    end
  endgenerate

  // Registered lookup results
  reg  [NUM_CTX-1:0] ras_match_q;
  wire [  CTX_W-1:0] ras_free_index;
  wire [  CTX_W-1:0] ras_victim_index;
  wire [  CTX_W-1:0] ras_page_victim_index;

  assign ras_free_index = encode(ras_free_first);
  assign ras_victim_index = encode(ras_victim_oldest);
  assign ras_page_victim_index = encode(ras_page_oldest);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_match_q               <= {NUM_CTX{1'b0}};
      ras_ctx_free_any          <= 1'b0;
      ras_ctx_free_index        <= {CTX_W{1'b0}};
      ras_ctx_victim_any        <= 1'b0;
      ras_ctx_victim_index      <= {CTX_W{1'b0}};
      ras_ctx_page_victim_any   <= 1'b0;
      ras_ctx_page_victim_index <= {CTX_W{1'b0}};
      ras_ctx_done_any          <= 1'b0;
    end else begin
      ras_match_q               <= ras_match;
      ras_ctx_free_any          <= |ras_is_free;
      ras_ctx_free_index        <= ras_free_index;
      ras_ctx_victim_any        <= |ras_victim_cand;
      ras_ctx_victim_index      <= ras_victim_index;
      ras_ctx_page_victim_any   <= |ras_page_cand;
      ras_ctx_page_victim_index <= ras_page_victim_index;
      ras_ctx_done_any          <= |ras_is_done;
    end
  end

  assign ras_ctx_hit = |ras_match_q;
  assign ras_ctx_hit_index = encode(ras_match_q);
  assign ras_ctx_hit_poisoned = |(ras_match_q & ras_is_poisoned);

  // State port
  wire [STATE_W-1:0] ras_wlk_state;
  wire               ras_wlk_startable;

  assign ras_rel_op_gnt = ras_rel_op_valid && !ras_frg_op_valid;
  assign ras_wlk_op_gnt = ras_wlk_op_valid && !ras_frg_op_valid && !ras_rel_op_valid;
  assign ras_wlk_state = ras_state_q[ras_wlk_op_index*STATE_W+:STATE_W];
  assign ras_wlk_startable = ((ras_wlk_state == CTX_OPEN) || (ras_wlk_state == CTX_POISONED)) &&
      !(ras_frg_pin_valid && (ras_frg_pin_index == ras_wlk_op_index)) &&
      !(ras_wrt_pin_valid && (ras_wrt_pin_index == ras_wlk_op_index)) && !ras_frg_lock;
  assign ras_wlk_op_ok = (ras_wlk_op != WLK_START) || ras_wlk_startable;
  assign ras_wlk_op_poisoned = (ras_wlk_state == CTX_POISONED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_state_q <= {(NUM_CTX * STATE_W) {1'b0}};
    end else if (ras_frg_op_valid) begin
      case (ras_frg_op)
        FRG_OPEN: ras_state_q[ras_frg_op_index*STATE_W+:STATE_W] <= CTX_OPEN;
        FRG_POISON: ras_state_q[ras_frg_op_index*STATE_W+:STATE_W] <= CTX_POISONED;
        FRG_COMPLETE: ras_state_q[ras_frg_op_index*STATE_W+:STATE_W] <= CTX_READY;
        default: begin
        end
      endcase
    end else if (ras_rel_op_valid) begin
      ras_state_q[ras_rel_op_index*STATE_W+:STATE_W] <=
          (ras_rel_op == REL_START) ? CTX_RELEASING : CTX_FREE;
    end else if (ras_wlk_op_valid && ras_wlk_op_ok) begin
      ras_state_q[ras_wlk_op_index*STATE_W+:STATE_W] <=
          (ras_wlk_op == WLK_START) ? CTX_RELEASING : CTX_FREE;
    end
  end

  wire [TAG_W-1:0] ras_rel_tag;

  assign ras_rel_tag = ras_key_all[ras_rel_key_index*TAG_W+:TAG_W];
  assign ras_rel_key = {ras_rel_tag[TAG_W-1:AL_IDENT_W], AL_PROTO_ESP, ras_rel_tag[AL_IDENT_W-1:0]};

  // Pages held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_has_pages_q <= {NUM_CTX{1'b0}};
    end else begin
      if (ras_open_now) begin
        ras_has_pages_q[ras_frg_op_index] <= 1'b0;
      end
      if (ras_frg_page_set) begin
        ras_has_pages_q[ras_frg_pin_index] <= 1'b1;
      end
      if (ras_wlk_pages_clear) begin
        ras_has_pages_q[ras_wlk_pin_index] <= 1'b0;
      end
    end
  end

  assign ras_ctx_has_pages = ras_has_pages_q;

  // Timeout ticks
  reg  [AL_TIMER_W-1:0] ras_prescale_q;
  wire                  ras_tick;

  assign ras_tick = ({1'b0, ras_prescale_q} + 1'b1) >= {1'b0, csr_ras_prescale};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_prescale_q <= {AL_TIMER_W{1'b0}};
      ras_now_q      <= {AL_TIMER_W{1'b0}};
    end else if (ras_tick) begin
      ras_prescale_q <= {AL_TIMER_W{1'b0}};
      ras_now_q      <= ras_now_q + 1'b1;
    end else begin
      ras_prescale_q <= ras_prescale_q + 1'b1;
    end
  end

  // Timeout scanner, one context a cycle in two stages
  reg  [     CTX_W-1:0] ras_scan_q;
  reg  [     CTX_W-1:0] ras_scan_s1;
  reg                   ras_scan_live_s1;
  reg  [AL_TIMER_W-1:0] ras_scan_age_s1;
  reg                   ras_scan_half_s1;
  reg                   ras_scan_full_s1;
  wire [   STATE_W-1:0] ras_scan_state;
  wire                  ras_scan_full;
  wire                  ras_scan_expired;

  assign ras_scan_state = ras_state_q[ras_scan_q*STATE_W+:STATE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_scan_q        <= {CTX_W{1'b0}};
      ras_scan_s1       <= {CTX_W{1'b0}};
      ras_scan_live_s1  <= 1'b0;
      ras_scan_age_s1   <= {AL_TIMER_W{1'b0}};
      ras_scan_half_s1  <= 1'b0;
      ras_scan_full_s1  <= 1'b0;
      ras_ctx_tmo_valid <= 1'b0;
      ras_ctx_tmo_index <= {CTX_W{1'b0}};
    end else begin
      ras_scan_q        <= ras_scan_q + 1'b1;
      ras_scan_s1       <= ras_scan_q;
      ras_scan_live_s1  <= (ras_scan_state == CTX_OPEN) || (ras_scan_state == CTX_POISONED);
      ras_scan_age_s1   <= ras_now_q - ras_born_all[ras_scan_q*AL_TIMER_W+:AL_TIMER_W];
      ras_scan_half_s1  <= ras_age_half_q[ras_scan_q];
      ras_scan_full_s1  <= ras_age_full_q[ras_scan_q];
      ras_ctx_tmo_valid <= ras_scan_live_s1 && ras_scan_expired;
      ras_ctx_tmo_index <= ras_scan_s1;
    end
  end

  // Ages past the 16-bit difference. Every context is scanned at least once in
  // 64 ticks, so the scan sees the difference in its upper half before it
  // wraps. The half flag notes that, and the full flag then holds an age of
  // 65,536 ticks or more, which is past every RAS_TIMEOUT.
  assign ras_scan_full = ras_scan_full_s1 || (ras_scan_half_s1 && !ras_scan_age_s1[AL_TIMER_W-1]);
  assign ras_scan_expired = ras_scan_full || (ras_scan_age_s1 > csr_ras_timeout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_age_half_q <= {NUM_CTX{1'b0}};
      ras_age_full_q <= {NUM_CTX{1'b0}};
    end else begin
      if (ras_scan_live_s1) begin
        ras_age_half_q[ras_scan_s1] <= ras_scan_half_s1 || ras_scan_age_s1[AL_TIMER_W-1];
        ras_age_full_q[ras_scan_s1] <= ras_scan_full;
      end
      if (ras_open_now) begin
        ras_age_half_q[ras_frg_op_index] <= 1'b0;
        ras_age_full_q[ras_frg_op_index] <= 1'b0;
      end
    end
  end

  // Any context that is not free keeps the clock, because the scanner and the prescaler time it
  assign ras_ctx_busy = !(&ras_is_free) || ras_scan_live_s1 || ras_ctx_tmo_valid;

endmodule
