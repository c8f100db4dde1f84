// Red ingress of al_enc: the 2 KB FIFO, the inner header parse and the packet records
//
// Red beats are written into the FIFO as they arrive and a registered copy is
// parsed, so every packet gets a descriptor once its header is complete and an
// end record (ingress length, last beat, short) at its tlast. Both go into RAM
// queues of 64 records, one per packet slot, and a packet holds its slot from
// its first beat until the reader releases it. Everything on wclk stays on the
// free-running clock, and only the read sides run on the gated rclk.
module al_enc_ingress (
    wclk,
    rclk,
    rst_n,
    s_red_tdata,
    s_red_tkeep,
    s_red_tlast,
    s_red_tvalid,
    s_red_tuser,
    s_red_tready,
    csr_init_done,
    enc_stat_rx_valid,
    enc_stat_rx_bytes,
    enc_in_data_valid,
    enc_in_data,
    enc_read_data_ready,
    enc_in_fifo_full,
    enc_in_desc_valid,
    enc_in_desc_sa,
    enc_in_desc_len,
    enc_in_desc_tos,
    enc_in_desc_df,
    enc_in_desc_options,
    enc_in_desc_malformed,
    enc_in_desc_oversize,
    enc_in_desc_frag,
    enc_in_desc_sum,
    enc_setup_desc_pop,
    enc_in_end_valid,
    enc_in_end_len,
    enc_in_end_last,
    enc_in_end_short,
    enc_in_end_any,
    enc_read_release,
    enc_in_open_beats,
    enc_in_slots_used,
    enc_in_held
);

  // Most shared constants are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_W = 6;
  localparam SLOTS = 64;
  localparam FIFO_DEPTH = 256;
  localparam FIFO_PTR_W = 8;
  localparam BEAT_W = AL_LEN_W - 2;
  localparam SUM_W = 21;
  localparam WORD_W = 16;
  localparam WORDS_PER_BEAT = 4;
  localparam HDR_BEATS_MAX = 8;
  localparam IHL_W = 4;
  localparam IP_VERSION = 4'd4;
  localparam IHL_MIN = 4'd5;
  localparam CSUM_GOOD = 16'hFFFF;
  localparam VERSION_LSB = 4;
  localparam TOS_LSB = 8;
  localparam TOTAL_HI_LSB = 16;
  localparam TOTAL_LO_LSB = 24;
  localparam DF_BIT = 54;
  localparam FRAG_HI_LSB = 48;
  localparam FRAG_LO_LSB = 56;
  localparam FRAG_W = 16;

  // Header words that pieces copy unchanged, by beat and word, for IHL 5:
  // all but total length, flags and offset, and the checksum.
  localparam HDR_SUM_W = 19;
  localparam FIXED_BEATS = 3;
  localparam [FIXED_BEATS*WORDS_PER_BEAT-1:0] FIXED_WORDS = 12'h3D5;

  // Record layouts
  localparam FLAGS_W = 4;
  localparam DESC_W = AL_SA_W + AL_LEN_W + 8 + FLAGS_W + FRAG_W + HDR_SUM_W;
  localparam END_W = AL_LEN_W + BEAT_W + 1;

  input wire wclk;
  input wire rclk;
  input wire rst_n;
  input wire [AL_DATA_W-1:0] s_red_tdata;
  input wire [AL_KEEP_W-1:0] s_red_tkeep;
  input wire s_red_tlast;
  input wire s_red_tvalid;
  input wire [AL_SA_W-1:0] s_red_tuser;
  output wire s_red_tready;
  input wire csr_init_done;
  output wire enc_stat_rx_valid;
  output wire [AL_LEN_W-1:0] enc_stat_rx_bytes;
  output wire enc_in_data_valid;
  output wire [AL_DATA_W-1:0] enc_in_data;
  input wire enc_read_data_ready;
  output wire enc_in_fifo_full;
  output wire enc_in_desc_valid;
  output wire [AL_SA_W-1:0] enc_in_desc_sa;
  output wire [AL_LEN_W-1:0] enc_in_desc_len;
  output wire [7:0] enc_in_desc_tos;
  output wire enc_in_desc_df;
  output wire enc_in_desc_options;
  output wire enc_in_desc_malformed;
  output wire enc_in_desc_oversize;
  output wire [FRAG_W-1:0] enc_in_desc_frag;
  output wire [HDR_SUM_W-1:0] enc_in_desc_sum;
  input wire enc_setup_desc_pop;
  output wire enc_in_end_valid;
  output wire [AL_LEN_W-1:0] enc_in_end_len;
  output wire [BEAT_W-1:0] enc_in_end_last;
  output wire enc_in_end_short;
  output wire enc_in_end_any;
  input wire enc_read_release;
  output wire [BEAT_W-1:0] enc_in_open_beats;
  output wire [SLOT_W:0] enc_in_slots_used;
  output wire enc_in_held;

  function [3:0] keep_bytes;
    input [AL_KEEP_W-1:0] keep;
    integer i;
    begin
      keep_bytes = 4'd0;
      for (i = 0; i < AL_KEEP_W; i = i + 1) begin
        keep_bytes = keep_bytes + {3'd0, keep[i]};
      end
    end
  endfunction

  // Port acceptance
  reg enc_in_busy_q;
  reg [BEAT_W-1:0] enc_in_count_q;
  reg [SLOT_W:0] enc_in_start_ptr_q;
  reg [SLOT_W:0] enc_in_release_ptr_q;
  reg enc_in_init_q;
  wire enc_in_fifo_ready;
  wire enc_in_slot_free;
  wire enc_in_open;
  wire enc_in_accept;

  assign enc_in_slots_used = enc_in_start_ptr_q - enc_in_release_ptr_q;
  assign enc_in_slot_free = enc_in_busy_q || (enc_in_slots_used != SLOTS[SLOT_W:0]);
  assign enc_in_open = enc_in_slot_free && enc_in_init_q;
  assign s_red_tready = enc_in_fifo_ready && enc_in_open;
  assign enc_in_accept = s_red_tvalid && s_red_tready;
  assign enc_in_fifo_full = !enc_in_fifo_ready;

  // Beats of the packet in progress, none of them its tlast
  assign enc_in_open_beats = enc_in_count_q;

  // A registered copy keeps tready low while this unit is in reset, whatever
  // the initialization flag of the other units says.
  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_init_q <= 1'b0;
    end else begin
      enc_in_init_q <= csr_init_done;
    end
  end

  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_busy_q <= 1'b0;
      enc_in_count_q <= {BEAT_W{1'b0}};
      enc_in_start_ptr_q <= {(SLOT_W + 1) {1'b0}};
    end else if (enc_in_accept) begin
      enc_in_busy_q  <= !s_red_tlast;
      enc_in_count_q <= s_red_tlast ? {BEAT_W{1'b0}} : enc_in_count_q + 1'b1;
      if (!enc_in_busy_q) begin
        enc_in_start_ptr_q <= enc_in_start_ptr_q + 1'b1;
      end
    end
  end

  // Ingress FIFO
  wire [FIFO_PTR_W:0] enc_in_fifo_level;

  al_fifo_ram #(
      .WIDTH(AL_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wclk     (wclk),
      .rclk     (rclk),
      .rst_n    (rst_n),
      .in_valid (s_red_tvalid && enc_in_open),
      .in_ready (enc_in_fifo_ready),
      .in_data  (s_red_tdata),
      .out_valid(enc_in_data_valid),
      .out_ready(enc_read_data_ready),
      .out_data (enc_in_data),
      .ram_level(enc_in_fifo_level)
  );

  // Parse copy of each accepted beat
  reg enc_in_s1_valid_q;
  reg enc_in_s1_first_q;
  reg enc_in_s1_last_q;
  reg [BEAT_W-1:0] enc_in_s1_beat_q;
  reg [AL_DATA_W-1:0] enc_in_s1_data_q;
  reg [AL_KEEP_W-1:0] enc_in_s1_keep_q;
  reg [AL_SA_W-1:0] enc_in_s1_user_q;

  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_s1_valid_q <= 1'b0;
      enc_in_s1_first_q <= 1'b0;
      enc_in_s1_last_q  <= 1'b0;
      enc_in_s1_beat_q  <= {BEAT_W{1'b0}};
    end else begin
      enc_in_s1_valid_q <= enc_in_accept;
      if (enc_in_accept) begin
        enc_in_s1_first_q <= !enc_in_busy_q;
        enc_in_s1_last_q  <= s_red_tlast;
        enc_in_s1_beat_q  <= enc_in_count_q;
      end
    end
  end

  always @(posedge wclk) begin
    if (enc_in_accept) begin
      enc_in_s1_data_q <= s_red_tdata;
      enc_in_s1_keep_q <= s_red_tkeep;
      enc_in_s1_user_q <= s_red_tuser;
    end
  end

  // Header fields of the first beat
  reg [IHL_W-1:0] enc_in_version_q;
  reg [IHL_W-1:0] enc_in_ihl_q;
  reg [7:0] enc_in_tos_q;
  reg [WORD_W-1:0] enc_in_total_q;
  reg enc_in_df_q;
  reg [FRAG_W-1:0] enc_in_frag_q;
  reg [HDR_SUM_W-1:0] enc_in_fixed_q;
  reg [AL_SA_W-1:0] enc_in_sa_q;
  reg [AL_LEN_W-1:0] enc_in_bytes_q;
  reg [SUM_W-1:0] enc_in_sum_q;
  reg enc_in_hdr_done_q;
  wire [IHL_W-1:0] enc_in_s1_ihl;
  wire [WORD_W-1:0] enc_in_s1_total;
  wire [AL_LEN_W-1:0] enc_in_s1_bytes;
  wire [SUM_W-1:0] enc_in_s1_sum;
  wire [2:0] enc_in_hdr_end_beat;
  wire enc_in_s1_hdr_end;
  wire enc_in_s1_trunc;

  assign enc_in_s1_ihl = enc_in_s1_first_q ? enc_in_s1_data_q[IHL_W-1:0] : enc_in_ihl_q;
  assign enc_in_s1_total = enc_in_s1_first_q ?
      {enc_in_s1_data_q[TOTAL_HI_LSB+:8], enc_in_s1_data_q[TOTAL_LO_LSB+:8]} : enc_in_total_q;
  assign enc_in_s1_bytes = (enc_in_s1_first_q ? {AL_LEN_W{1'b0}} : enc_in_bytes_q) +
      {{(AL_LEN_W - 4) {1'b0}}, keep_bytes(
      enc_in_s1_keep_q
  )};

  // Header checksum, words inside IHL * 4 bytes only
  reg [SUM_W-1:0] enc_in_beat_sum;
  integer word;

  always @(*) begin
    enc_in_beat_sum = {SUM_W{1'b0}};
    for (word = 0; word < WORDS_PER_BEAT; word = word + 1) begin
      if ((enc_in_s1_beat_q < HDR_BEATS_MAX[BEAT_W-1:0]) &&
          ({enc_in_s1_beat_q[2:0], word[1:0]} < {enc_in_s1_ihl, 1'b0})) begin
        enc_in_beat_sum = enc_in_beat_sum + {{(SUM_W - WORD_W) {1'b0}},
            enc_in_s1_data_q[WORD_W*word+:8], enc_in_s1_data_q[WORD_W*word+8+:8]};
      end
    end
  end

  assign enc_in_s1_sum = (enc_in_s1_first_q ? {SUM_W{1'b0}} : enc_in_sum_q) + enc_in_beat_sum;

  // Sum of the unchanging header words, from which each piece gets its checksum
  reg [HDR_SUM_W-1:0] enc_in_beat_fixed;
  wire [HDR_SUM_W-1:0] enc_in_s1_fixed;
  integer fixed_word;

  always @(*) begin
    enc_in_beat_fixed = {HDR_SUM_W{1'b0}};
    for (fixed_word = 0; fixed_word < WORDS_PER_BEAT; fixed_word = fixed_word + 1) begin
      if ((enc_in_s1_beat_q < FIXED_BEATS[BEAT_W-1:0]) &&
          FIXED_WORDS[{enc_in_s1_beat_q[1:0], fixed_word[1:0]}]) begin
        enc_in_beat_fixed = enc_in_beat_fixed + {{(HDR_SUM_W - WORD_W) {1'b0}},
            enc_in_s1_data_q[WORD_W*fixed_word+:8], enc_in_s1_data_q[WORD_W*fixed_word+8+:8]};
      end
    end
  end

  assign enc_in_s1_fixed = (enc_in_s1_first_q ? {HDR_SUM_W{1'b0}} : enc_in_fixed_q) +
      enc_in_beat_fixed;

  // Header end beat, or tlast if earlier
  assign enc_in_hdr_end_beat = enc_in_s1_ihl[3:1] - {2'd0, !enc_in_s1_ihl[0]};
  assign enc_in_s1_hdr_end = enc_in_s1_valid_q && !enc_in_hdr_done_q &&
      ((enc_in_s1_ihl < IHL_MIN) || enc_in_s1_last_q ||
       (enc_in_s1_beat_q == {{(BEAT_W - 3) {1'b0}}, enc_in_hdr_end_beat}));
  assign enc_in_s1_trunc = enc_in_s1_last_q &&
      (enc_in_s1_bytes < {{(AL_LEN_W - IHL_W - 2) {1'b0}}, enc_in_s1_ihl, 2'b00});

  // The checksum sum is reset because its first load keeps the old value
  // under a mask, which a netlist started from unknown state cannot clear
  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_sum_q <= {SUM_W{1'b0}};
    end else if (enc_in_s1_valid_q) begin
      enc_in_sum_q <= enc_in_s1_sum;
    end
  end

  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_hdr_done_q <= 1'b0;
    end else if (enc_in_s1_valid_q) begin
      if (enc_in_s1_last_q) begin
        enc_in_hdr_done_q <= 1'b0;
      end else if (enc_in_s1_hdr_end) begin
        enc_in_hdr_done_q <= 1'b1;
      end
    end
  end

  always @(posedge wclk) begin
    if (enc_in_s1_valid_q) begin
      enc_in_bytes_q <= enc_in_s1_bytes;
      enc_in_fixed_q <= enc_in_s1_fixed;
      if (enc_in_s1_first_q) begin
        enc_in_version_q <= enc_in_s1_data_q[VERSION_LSB+:IHL_W];
        enc_in_ihl_q <= enc_in_s1_data_q[IHL_W-1:0];
        enc_in_tos_q <= enc_in_s1_data_q[TOS_LSB+:8];
        enc_in_total_q <= enc_in_s1_total;
        enc_in_df_q <= enc_in_s1_data_q[DF_BIT];
        enc_in_frag_q <= {enc_in_s1_data_q[FRAG_HI_LSB+:8], enc_in_s1_data_q[FRAG_LO_LSB+:8]};
        enc_in_sa_q <= enc_in_s1_user_q;
      end
    end
  end

  // Header checks, one cycle after the header end
  reg enc_in_s2_valid_q;
  reg enc_in_s2_trunc_q;
  wire [WORD_W:0] enc_in_fold1;
  wire [WORD_W-1:0] enc_in_fold2;
  wire enc_in_s2_malformed;
  wire enc_in_s2_oversize;

  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_s2_valid_q <= 1'b0;
      enc_in_s2_trunc_q <= 1'b0;
    end else begin
      enc_in_s2_valid_q <= enc_in_s1_hdr_end;
      enc_in_s2_trunc_q <= enc_in_s1_trunc;
    end
  end

  assign enc_in_fold1 = {1'b0, enc_in_sum_q[WORD_W-1:0]} +
      {{(2 * WORD_W + 1 - SUM_W) {1'b0}}, enc_in_sum_q[SUM_W-1:WORD_W]};
  assign enc_in_fold2 = enc_in_fold1[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, enc_in_fold1[WORD_W]};
  assign enc_in_s2_malformed = (enc_in_version_q != IP_VERSION) || (enc_in_ihl_q < IHL_MIN) ||
      enc_in_s2_trunc_q || (enc_in_fold2 != CSUM_GOOD) ||
      (enc_in_total_q < {{(WORD_W - IHL_W - 2) {1'b0}}, enc_in_ihl_q, 2'b00});
  assign enc_in_s2_oversize = (enc_in_total_q > AL_MAX_INNER[WORD_W-1:0]);

  // Descriptor records
  wire [DESC_W-1:0] enc_in_desc_push;
  wire [DESC_W-1:0] enc_in_desc;
  wire [FLAGS_W-1:0] enc_in_desc_flags;
  wire enc_in_desc_any;

  assign enc_in_desc_push = {
    enc_in_sa_q,
    enc_in_total_q[AL_LEN_W-1:0],
    enc_in_tos_q,
    enc_in_df_q,
    (enc_in_ihl_q != IHL_MIN),
    enc_in_s2_malformed,
    enc_in_s2_oversize,
    enc_in_frag_q,
    enc_in_fixed_q
  };

  al_enc_ring #(
      .WIDTH(DESC_W),
      .DEPTH(SLOTS)
  ) u_desc (
      .wclk          (wclk),
      .rclk          (rclk),
      .rst_n         (rst_n),
      .ring_push     (enc_in_s2_valid_q),
      .ring_push_data(enc_in_desc_push),
      .ring_any      (enc_in_desc_any),
      .ring_valid    (enc_in_desc_valid),
      .ring_data     (enc_in_desc),
      .ring_pop      (enc_setup_desc_pop)
  );

  assign {enc_in_desc_sa, enc_in_desc_len, enc_in_desc_tos, enc_in_desc_flags, enc_in_desc_frag,
          enc_in_desc_sum} = enc_in_desc;
  assign enc_in_desc_df = enc_in_desc_flags[3];
  assign enc_in_desc_options = enc_in_desc_flags[2];
  assign enc_in_desc_malformed = enc_in_desc_flags[1];
  assign enc_in_desc_oversize = enc_in_desc_flags[0];

  // End records, written at tlast. They are under the flop limit, but one
  // 64x32 macro takes about a third of the area of 1,728 flops and a read mux.
  wire enc_in_s1_end;
  wire [END_W-1:0] enc_in_end_push;
  wire [END_W-1:0] enc_in_end;

  assign enc_in_s1_end = enc_in_s1_valid_q && enc_in_s1_last_q;
  assign enc_in_end_push = {
    enc_in_s1_bytes, enc_in_s1_beat_q, ({2'b00, enc_in_s1_bytes} < enc_in_s1_total)
  };

  al_enc_ring #(
      .WIDTH      (END_W),
      .DEPTH      (SLOTS),
      .FORCE_MACRO(1)
  ) u_end (
      .wclk          (wclk),
      .rclk          (rclk),
      .rst_n         (rst_n),
      .ring_push     (enc_in_s1_end),
      .ring_push_data(enc_in_end_push),
      .ring_any      (enc_in_end_any),
      .ring_valid    (enc_in_end_valid),
      .ring_data     (enc_in_end),
      .ring_pop      (enc_read_release)
  );

  assign {enc_in_end_len, enc_in_end_last, enc_in_end_short} = enc_in_end;

  // Slot release, on the reader's clock
  always @(posedge rclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_release_ptr_q <= {(SLOT_W + 1) {1'b0}};
    end else if (enc_read_release) begin
      enc_in_release_ptr_q <= enc_in_release_ptr_q + 1'b1;
    end
  end

  // Received packets
  reg enc_in_rx_valid_q;
  reg [AL_LEN_W-1:0] enc_in_rx_bytes_q;

  always @(posedge wclk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_rx_valid_q <= 1'b0;
      enc_in_rx_bytes_q <= {AL_LEN_W{1'b0}};
    end else begin
      enc_in_rx_valid_q <= enc_in_s1_end;
      if (enc_in_s1_end) begin
        enc_in_rx_bytes_q <= enc_in_s1_bytes;
      end
    end
  end

  assign enc_stat_rx_valid = enc_in_rx_valid_q;
  assign enc_stat_rx_bytes = enc_in_rx_bytes_q;

  // Anything held here. A beat offered in this cycle is added in al_enc.
  assign enc_in_held = enc_in_busy_q || enc_in_s1_valid_q || enc_in_s2_valid_q ||
      enc_in_rx_valid_q || (enc_in_fifo_level != {(FIFO_PTR_W + 1) {1'b0}}) || enc_in_data_valid ||
      enc_in_desc_any || enc_in_end_any;

endmodule
