// The walker drops one context at a time for poisoning, eviction or timeout.
// It pins the context, counts its stored fragments under the reason (their
// ingress bytes go to RAS_DROP_BYTES with the first count), returns every page
// of its page table to the free list and clears the entries. An evicted or
// timed-out context leaves the CAM at the start and is freed at the end, while
// a poisoned one stays in the CAM so that later fragments are dropped.
module al_ras_walk (
    clk,
    rst_n,
    ras_frg_wlk_valid,
    ras_frg_wlk_evict,
    ras_frg_wlk_index,
    ras_frg_wlk_count,
    ras_frg_wlk_ingress,
    ras_ctx_tmo_valid,
    ras_ctx_tmo_index,
    ras_wlk_idle,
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
    ras_wlk_ext_req,
    ras_wlk_ext_gnt,
    ras_ext_count,
    ras_ext_ingress,
    ras_pt_w_req,
    ras_pt_w_we,
    ras_pt_w_addr,
    ras_pt_w_wdata,
    ras_pt_w_gnt,
    ras_pt_rdata,
    ras_fl_push_w,
    ras_fl_push_w_page,
    ras_fl_push_w_ready,
    ras_wlk_note_valid,
    ras_wlk_note_id,
    ras_wlk_note_bytes
);

  // Most shared constants belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CTX = 64;
  localparam CTX_W = 6;
  localparam COUNT_W = 5;
  localparam PAGE_W = 9;
  localparam SLOT_W = 6;
  localparam PT_ADDR_W = CTX_W + SLOT_W;
  localparam PT_W = PAGE_W + 1;
  localparam [SLOT_W-1:0] LAST_SLOT = 6'd36;

  input wire clk;
  input wire rst_n;
  input wire ras_frg_wlk_valid;
  input wire ras_frg_wlk_evict;
  input wire [CTX_W-1:0] ras_frg_wlk_index;
  input wire [COUNT_W-1:0] ras_frg_wlk_count;
  input wire [AL_LEN_W-1:0] ras_frg_wlk_ingress;
  input wire ras_ctx_tmo_valid;
  input wire [CTX_W-1:0] ras_ctx_tmo_index;
  output wire ras_wlk_idle;
  output wire ras_wlk_op_valid;
  output wire ras_wlk_op;
  output wire [CTX_W-1:0] ras_wlk_op_index;
  input wire ras_wlk_op_gnt;
  input wire ras_wlk_op_ok;
  input wire ras_wlk_op_poisoned;
  output wire ras_wlk_pin_valid;
  output wire [CTX_W-1:0] ras_wlk_pin_index;
  output wire ras_wlk_pages_clear;
  input wire [NUM_CTX-1:0] ras_ctx_has_pages;
  output wire ras_wlk_ext_req;
  input wire ras_wlk_ext_gnt;
  input wire [COUNT_W-1:0] ras_ext_count;
  input wire [AL_LEN_W-1:0] ras_ext_ingress;
  output wire ras_pt_w_req;
  output wire ras_pt_w_we;
  output wire [PT_ADDR_W-1:0] ras_pt_w_addr;
  output wire [PT_W-1:0] ras_pt_w_wdata;
  input wire ras_pt_w_gnt;
  input wire [PT_W-1:0] ras_pt_rdata;
  output wire ras_fl_push_w;
  output wire [PAGE_W-1:0] ras_fl_push_w_page;
  input wire ras_fl_push_w_ready;
  output wire ras_wlk_note_valid;
  output wire [AL_STAT_ID_W-1:0] ras_wlk_note_id;
  output wire [AL_LEN_W-1:0] ras_wlk_note_bytes;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] W_IDLE = 4'd0;
  localparam [STATE_W-1:0] W_START = 4'd1;
  localparam [STATE_W-1:0] W_ROW = 4'd2;
  localparam [STATE_W-1:0] W_ROWD = 4'd3;
  localparam [STATE_W-1:0] W_NOTE = 4'd4;
  localparam [STATE_W-1:0] W_SLOT = 4'd5;
  localparam [STATE_W-1:0] W_SLOTD = 4'd6;
  localparam [STATE_W-1:0] W_PUSH = 4'd7;
  localparam [STATE_W-1:0] W_INV = 4'd8;
  localparam [STATE_W-1:0] W_END = 4'd9;
  localparam [STATE_W-1:0] W_DONE = 4'd10;
  localparam [STATE_W-1:0] W_SLOTW = 4'd11;
  localparam [STATE_W-1:0] W_ROWW = 4'd12;
  localparam [STATE_W-1:0] W_SLOTP = 4'd13;
  localparam [STATE_W-1:0] W_ROWL = 4'd14;

  localparam OP_START = 1'b0;
  localparam OP_END = 1'b1;
  localparam [COUNT_W-1:0] ONE_COUNT = 5'd1;

  reg  [     STATE_W-1:0] ras_state_q;
  reg  [       CTX_W-1:0] ras_index_q;
  reg  [AL_STAT_ID_W-1:0] ras_reason_q;
  reg                     ras_frees_q;
  reg                     ras_pages_q;
  reg  [     COUNT_W-1:0] ras_count_q;
  reg  [    AL_LEN_W-1:0] ras_bytes_q;
  reg  [      SLOT_W-1:0] ras_slot_q;
  reg  [      PAGE_W-1:0] ras_page_q;

  wire                    ras_take_frg;
  wire                    ras_take_tmo;
  wire                    ras_slot_last;

  assign ras_wlk_idle  = (ras_state_q == W_IDLE);
  assign ras_take_frg  = ras_wlk_idle && ras_frg_wlk_valid;
  assign ras_take_tmo  = ras_wlk_idle && !ras_frg_wlk_valid && ras_ctx_tmo_valid;
  assign ras_slot_last = (ras_slot_q == LAST_SLOT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_state_q  <= W_IDLE;
      ras_index_q  <= {CTX_W{1'b0}};
      ras_reason_q <= {AL_STAT_ID_W{1'b0}};
      ras_frees_q  <= 1'b0;
      ras_pages_q  <= 1'b0;
      ras_count_q  <= {COUNT_W{1'b0}};
      ras_bytes_q  <= {AL_LEN_W{1'b0}};
      ras_slot_q   <= {SLOT_W{1'b0}};
      ras_page_q   <= {PAGE_W{1'b0}};
    end else begin
      case (ras_state_q)
        W_IDLE: begin
          ras_slot_q <= {SLOT_W{1'b0}};
          if (ras_take_frg) begin
            ras_index_q  <= ras_frg_wlk_index;
            ras_count_q  <= ras_frg_wlk_count;
            ras_bytes_q  <= ras_frg_wlk_ingress;
            ras_frees_q  <= ras_frg_wlk_evict;
            ras_reason_q <= ras_frg_wlk_evict ? AL_ST_RAS_EVICTED : AL_ST_RAS_POISONED;
            ras_pages_q  <= ras_ctx_has_pages[ras_frg_wlk_index];
            ras_state_q  <= ras_frg_wlk_evict ? W_START : W_NOTE;
          end else if (ras_take_tmo) begin
            ras_index_q  <= ras_ctx_tmo_index;
            ras_frees_q  <= 1'b1;
            ras_reason_q <= AL_ST_RAS_TIMEOUT;
            ras_state_q  <= W_START;
          end
        end
        W_START: begin
          if (ras_wlk_op_gnt) begin
            if (!ras_wlk_op_ok) begin
              ras_state_q <= W_IDLE;
            end else begin
              ras_pages_q <= ras_ctx_has_pages[ras_index_q];
              ras_count_q <= {COUNT_W{1'b0}};
              // A poisoned context has already counted its fragments
              ras_state_q <= ras_wlk_op_poisoned ? W_SLOT : W_ROW;
            end
          end
        end
        W_ROW: begin
          if (ras_wlk_ext_gnt) begin
            ras_state_q <= W_ROWW;
          end
        end
        W_ROWW: begin
          ras_state_q <= W_ROWL;
        end
        W_ROWL: begin
          ras_state_q <= W_ROWD;
        end
        W_ROWD: begin
          ras_count_q <= ras_ext_count;
          ras_bytes_q <= ras_ext_ingress;
          ras_state_q <= W_NOTE;
        end
        W_NOTE: begin
          if (ras_count_q == {COUNT_W{1'b0}}) begin
            ras_state_q <= W_SLOT;
          end else begin
            ras_count_q <= ras_count_q - ONE_COUNT;
            ras_bytes_q <= {AL_LEN_W{1'b0}};
          end
        end
        W_SLOT: begin
          if (!ras_pages_q) begin
            ras_state_q <= W_END;
          end else if (ras_pt_w_gnt) begin
            ras_state_q <= W_SLOTW;
          end
        end
        W_SLOTW: begin
          ras_state_q <= W_SLOTP;
        end
        W_SLOTP: begin
          ras_state_q <= W_SLOTD;
        end
        W_SLOTD: begin
          ras_page_q <= ras_pt_rdata[PAGE_W-1:0];
          if (ras_pt_rdata[PAGE_W]) begin
            ras_state_q <= W_PUSH;
          end else if (ras_slot_last) begin
            ras_state_q <= W_END;
          end else begin
            ras_slot_q  <= ras_slot_q + 1'b1;
            ras_state_q <= W_SLOT;
          end
        end
        W_PUSH: begin
          if (ras_fl_push_w_ready) begin
            ras_state_q <= W_INV;
          end
        end
        W_INV: begin
          if (ras_pt_w_gnt) begin
            if (ras_slot_last) begin
              ras_state_q <= W_END;
            end else begin
              ras_slot_q  <= ras_slot_q + 1'b1;
              ras_state_q <= W_SLOT;
            end
          end
        end
        W_END: begin
          if (!ras_frees_q || ras_wlk_op_gnt) begin
            ras_state_q <= W_DONE;
          end
        end
        default: begin
          ras_state_q <= W_IDLE;
        end
      endcase
    end
  end

  // State port
  assign ras_wlk_op_valid = (ras_state_q == W_START) || ((ras_state_q == W_END) && ras_frees_q);
  assign ras_wlk_op = (ras_state_q == W_START) ? OP_START : OP_END;
  assign ras_wlk_op_index = ras_index_q;

  // Pinned from the job until the walk is done
  assign ras_wlk_pin_valid = !ras_wlk_idle;
  assign ras_wlk_pin_index = ras_index_q;
  assign ras_wlk_pages_clear = (ras_state_q == W_DONE);

  assign ras_wlk_ext_req = (ras_state_q == W_ROW);

  // Page table: read a slot, and clear it when it held a page
  assign ras_pt_w_req = ((ras_state_q == W_SLOT) && ras_pages_q) || (ras_state_q == W_INV);
  assign ras_pt_w_we = (ras_state_q == W_INV);
  assign ras_pt_w_addr = {ras_index_q, ras_slot_q};
  assign ras_pt_w_wdata = {PT_W{1'b0}};

  assign ras_fl_push_w = (ras_state_q == W_PUSH) && ras_fl_push_w_ready;
  assign ras_fl_push_w_page = ras_page_q;

  // Drop counts of the stored fragments
  assign ras_wlk_note_valid = (ras_state_q == W_NOTE) && (ras_count_q != {COUNT_W{1'b0}});
  assign ras_wlk_note_id = ras_reason_q;
  assign ras_wlk_note_bytes = ras_bytes_q;

endmodule
