// Outbound SA fetch with sequence and Identification reservation
//
// A fetch reads the eight record words of its SA one per cycle, starting in
// the accept cycle, and reads the mode word and the sequence number at the
// same time and the Identification counter a cycle later. The next three
// phases work out how many numbers the packet needs, which is its number of
// inner pieces when the SA pre-fragments and one otherwise. Phase 5 checks
// the reservation against the ESN limit, phase 6 writes the advanced sequence
// number and Identification back, and the response leaves in phase 9 once
// the last record word is in.
// Commands reach the RAMs through the maintenance port while fetches are held
// off.
module al_sad_out (
    clk,
    rst_n,
    enc_ofetch_valid,
    enc_ofetch_index,
    enc_ofetch_len,
    enc_ofetch_ihl5,
    enc_ofetch_df,
    sad_ofetch_ready,
    sad_orsp_valid,
    sad_orsp_status,
    sad_orsp_key,
    sad_orsp_h,
    sad_orsp_salt,
    sad_orsp_spi,
    sad_orsp_src,
    sad_orsp_dst,
    sad_orsp_mode,
    sad_orsp_seq,
    sad_orsp_ident,
    sad_orsp_count,
    sad_expired,
    out_hold,
    out_busy,
    out_valid_bits,
    mnt_row,
    mnt_word,
    mnt_we,
    mnt_rec_cs,
    mnt_mode_cs,
    mnt_seq_cs,
    mnt_ident_cs,
    mnt_clear,
    mnt_rec_wdata,
    mnt_mode_wdata,
    mnt_seq_wdata,
    out_mode_rdata
);

  // Shared constants, only a few are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 64;
  localparam WORD_SEL_W = 3;
  localparam WORDS_PER_SA = 8;
  localparam REC_AW = AL_SA_W + WORD_SEL_W;
  localparam REC_W = WORDS_PER_SA * WORD_W;
  localparam MODE_ROW_W = 48;
  localparam FIELD_W = 32;
  localparam MTU_MSB = AL_MODE_MTU_LSB + AL_LEN_W - 1;
  localparam PAD_W = 2;
  localparam ESP_OVERHEAD = AL_ESP_HDR_BYTES + AL_ESP_TRAILER_BYTES + AL_ICV_BYTES;
  localparam OUTER_OVERHEAD = AL_IPV4_HDR_BYTES + ESP_OVERHEAD;
  localparam OUTER_W = AL_LEN_W + 1;
  localparam MULTIPLES = AL_MAX_PIECES - 1;
  localparam MULTIPLE_W = AL_LEN_W + 4;
  localparam [AL_LEN_W-1:0] PIECE_MASK = ~(AL_FRAG_UNIT_BYTES[AL_LEN_W-1:0] - 1'b1);

  // Fetch phases
  localparam PHASE_W = 4;
  localparam PH_IDLE = 4'd0;
  localparam PH_CAPTURE = 4'd1;
  localparam PH_SIZE = 4'd2;
  localparam PH_COMPARE = 4'd3;
  localparam PH_TALLY = 4'd4;
  localparam PH_CHECK = 4'd5;
  localparam PH_RESERVE = 4'd6;
  localparam PH_LAST_READ = 4'd7;
  localparam PH_RESPOND = 4'd9;

  input wire clk;
  input wire rst_n;
  input wire enc_ofetch_valid;
  input wire [AL_SA_W-1:0] enc_ofetch_index;
  input wire [AL_LEN_W-1:0] enc_ofetch_len;
  input wire enc_ofetch_ihl5;
  input wire enc_ofetch_df;
  output wire sad_ofetch_ready;
  output wire sad_orsp_valid;
  output wire [AL_OFST_W-1:0] sad_orsp_status;
  output wire [AL_KEY_W-1:0] sad_orsp_key;
  output wire [AL_BLOCK_W-1:0] sad_orsp_h;
  output wire [FIELD_W-1:0] sad_orsp_salt;
  output wire [FIELD_W-1:0] sad_orsp_spi;
  output wire [FIELD_W-1:0] sad_orsp_src;
  output wire [FIELD_W-1:0] sad_orsp_dst;
  output wire [AL_MODE_W-1:0] sad_orsp_mode;
  output wire [AL_SEQ_W-1:0] sad_orsp_seq;
  output wire [AL_IDENT_W-1:0] sad_orsp_ident;
  output wire [AL_RESERVE_W-1:0] sad_orsp_count;
  output wire sad_expired;
  input wire out_hold;
  output wire out_busy;
  input wire [AL_NUM_SA-1:0] out_valid_bits;
  input wire [AL_SA_W-1:0] mnt_row;
  input wire [WORD_SEL_W-1:0] mnt_word;
  input wire mnt_we;
  input wire mnt_rec_cs;
  input wire mnt_mode_cs;
  input wire mnt_seq_cs;
  input wire mnt_ident_cs;
  input wire mnt_clear;
  input wire [WORD_W-1:0] mnt_rec_wdata;
  input wire [MODE_ROW_W-1:0] mnt_mode_wdata;
  input wire [AL_SEQ_W-1:0] mnt_seq_wdata;
  output wire [MODE_ROW_W-1:0] out_mode_rdata;

  reg [PHASE_W-1:0] phase_q;
  reg [AL_SA_W-1:0] index_q;
  reg [AL_RESERVE_W-1:0] count_q;
  reg [AL_RESERVE_W-1:0] count_less_q;
  reg splittable_q;
  reg [OUTER_W-1:0] outer_len_q;
  reg [AL_LEN_W-1:0] payload_q;
  reg split_q;
  reg [AL_LEN_W-1:0] piece_q;
  reg [MULTIPLES-1:0] more_q;
  reg [AL_SEQ_W-1:0] seq_q;
  reg [AL_IDENT_W-1:0] ident_q;
  reg [AL_MODE_W-1:0] mode_q;
  reg [REC_W-1:0] record_q;
  reg [AL_OFST_W-1:0] status_q;
  reg expired_pulse_q;
  reg [AL_NUM_SA-1:0] expired_q;
  reg [AL_NUM_SA-1:0] spent_q;

  wire accept;
  wire reading;
  wire reserving;
  wire [AL_SEQ_W:0] seq_last;
  wire [AL_SEQ_W:0] seq_next;
  wire [AL_IDENT_W-1:0] ident_next;
  wire over_limit;
  wire sa_valid;
  wire sa_flagged;
  reg [AL_OFST_W-1:0] status_now;
  wire reserve_ok;

  wire rec_cs;
  wire rec_we;
  wire [REC_AW-1:0] rec_addr;
  wire [WORD_W-1:0] rec_rdata;
  wire mode_cs;
  wire mode_we;
  wire [AL_SA_W-1:0] row_addr;
  wire [AL_SA_W-1:0] ident_addr;
  wire seq_cs;
  wire seq_we;
  wire [AL_SEQ_W-1:0] seq_wdata;
  wire [AL_SEQ_W-1:0] seq_rdata;
  wire ident_cs;
  wire ident_we;
  wire [AL_IDENT_W-1:0] ident_wdata;
  wire [AL_IDENT_W-1:0] ident_rdata;

  // Request handshake
  assign sad_ofetch_ready = (phase_q == PH_IDLE) && !out_hold;
  assign accept = enc_ofetch_valid && sad_ofetch_ready;
  assign reading = (phase_q != PH_IDLE) && (phase_q <= PH_LAST_READ);
  assign reserving = (phase_q == PH_RESERVE);
  assign out_busy = (phase_q != PH_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
    end else if (accept) begin
      phase_q <= PH_CAPTURE;
    end else if (phase_q == PH_RESPOND) begin
      phase_q <= PH_IDLE;
    end else if (phase_q != PH_IDLE) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Packet facts, with the encapsulated length of the whole packet
  wire [PAD_W-1:0] fetch_pad;

  assign fetch_pad = AL_ESP_TRAILER_BYTES[PAD_W-1:0] - enc_ofetch_len[PAD_W-1:0];

  always @(posedge clk) begin
    if (accept) begin
      index_q <= enc_ofetch_index;
      splittable_q <= enc_ofetch_ihl5 && !enc_ofetch_df;
      outer_len_q <= {1'b0, enc_ofetch_len} +
          {{(OUTER_W - PAD_W) {1'b0}}, fetch_pad} + OUTER_OVERHEAD[OUTER_W-1:0];
      payload_q <= enc_ofetch_len - AL_IPV4_HDR_BYTES[AL_LEN_W-1:0];
    end
  end

  // Number of pieces, 1 + the count of k in 1..9 with k * piece < payload.
  // The MTU range keeps a 9,198-byte packet within ten pieces, so nine
  // multiples replace the divide.
  wire [AL_LEN_W-1:0] mode_mtu;
  wire [MULTIPLES-1:0] more_now;
  reg [AL_RESERVE_W-1:0] more_count;
  integer bit_index;

  assign mode_mtu = mode_q[MTU_MSB:AL_MODE_MTU_LSB];

  always @(posedge clk) begin
    if (phase_q == PH_SIZE) begin
      split_q <= mode_q[AL_MODE_PREFRAG] && splittable_q && (outer_len_q > {1'b0, mode_mtu});
      piece_q <= (mode_mtu - AL_PREFRAG_OVERHEAD[AL_LEN_W-1:0]) & PIECE_MASK;
    end
    if (phase_q == PH_COMPARE) begin
      more_q <= more_now;
    end
  end

  // Each multiple is one shifted copy plus or minus one more (7 is 8 - 1),
  // so one adder sits in front of each comparator.
  wire [MULTIPLE_W-1:0] piece_wide;

  assign piece_wide = {{(MULTIPLE_W - AL_LEN_W) {1'b0}}, piece_q};

  genvar m;
  generate
    for (m = 1; m <= MULTIPLES; m = m + 1) begin : g_multiple
      localparam integer TOP_SHIFT = (m >= 7) ? 3 : (m >= 4) ? 2 : (m >= 2) ? 1 : 0;
      localparam integer REST = m - (1 << TOP_SHIFT);
      wire [MULTIPLE_W-1:0] multiple;

      if (REST < 0) begin : g_less
        assign multiple = (piece_wide << TOP_SHIFT) - piece_wide;
      end else if (REST == 0) begin : g_power
        assign multiple = piece_wide << TOP_SHIFT;
      end else begin : g_more
        assign multiple = (piece_wide << TOP_SHIFT) + (piece_wide << (REST - 1));
      end
      assign more_now[m-1] = (multiple < {{(MULTIPLE_W - AL_LEN_W) {1'b0}}, payload_q});
    end
  endgenerate

  always @(*) begin
    more_count = {AL_RESERVE_W{1'b0}};
    for (bit_index = 0; bit_index < MULTIPLES; bit_index = bit_index + 1) begin
      more_count = more_count + {{(AL_RESERVE_W - 1) {1'b0}}, more_q[bit_index]};
    end
  end

  always @(posedge clk) begin
    if (phase_q == PH_TALLY) begin
      count_less_q <= split_q ? more_count : {AL_RESERVE_W{1'b0}};
      count_q <= split_q ? more_count + 1'b1 : {{(AL_RESERVE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Record RAM
  assign rec_cs = mnt_rec_cs || accept || reading;
  assign rec_we = mnt_rec_cs && mnt_we;
  assign rec_addr = mnt_rec_cs ? {mnt_row, mnt_word} :
      (accept ? {enc_ofetch_index, {WORD_SEL_W{1'b0}}} : {index_q, phase_q[WORD_SEL_W-1:0]});

  al_ram_1p #(
      .WORDS(AL_NUM_SA * WORDS_PER_SA),
      .BITS (WORD_W)
  ) u_record (
      .clk      (clk),
      .ram_cs   (rec_cs),
      .ram_we   (rec_we),
      .ram_addr (rec_addr),
      .ram_wdata(mnt_rec_wdata),
      .ram_rdata(rec_rdata)
  );

  // Word k arrives in phase k + 1
  genvar g;
  generate
    for (g = 0; g < WORDS_PER_SA; g = g + 1) begin : g_word
      always @(posedge clk) begin
        if (phase_q == g + 1) begin
          record_q[(WORDS_PER_SA-1-g)*WORD_W+:WORD_W] <= rec_rdata;
        end
      end
    end
  endgenerate

  // Mode, sequence and Identification RAMs
  assign row_addr = (mnt_mode_cs || mnt_seq_cs) ? mnt_row : (accept ? enc_ofetch_index : index_q);
  assign mode_cs  = mnt_mode_cs || accept;
  assign mode_we  = mnt_mode_cs && mnt_we;

  al_ram_1p #(
      .WORDS(AL_NUM_SA),
      .BITS (MODE_ROW_W)
  ) u_mode (
      .clk      (clk),
      .ram_cs   (mode_cs),
      .ram_we   (mode_we),
      .ram_addr (row_addr),
      .ram_wdata(mnt_mode_wdata),
      .ram_rdata(out_mode_rdata)
  );

  assign seq_cs = mnt_seq_cs || accept || (reserving && reserve_ok);
  assign seq_we = mnt_seq_cs ? mnt_we : reserving;
  assign seq_wdata = mnt_seq_cs ? mnt_seq_wdata : seq_next[AL_SEQ_W-1:0];

  al_ram_1p #(
      .WORDS(AL_NUM_SA),
      .BITS (AL_SEQ_W)
  ) u_seq (
      .clk      (clk),
      .ram_cs   (seq_cs),
      .ram_we   (seq_we),
      .ram_addr (row_addr),
      .ram_wdata(seq_wdata),
      .ram_rdata(seq_rdata)
  );

  // Install and the initialization walk both start Identification at zero.
  // The counter is read from the registered index, because its flop array
  // sat behind the fetch handshake and failed the port budget.
  assign ident_addr = mnt_ident_cs ? mnt_row : index_q;
  assign ident_cs = mnt_ident_cs || (phase_q == PH_CAPTURE) || (reserving && reserve_ok);
  assign ident_we = mnt_ident_cs ? mnt_we : reserving;
  assign ident_wdata = mnt_ident_cs ? {AL_IDENT_W{1'b0}} : ident_next;

  al_ram_1p #(
      .WORDS(AL_NUM_SA),
      .BITS (AL_IDENT_W)
  ) u_ident (
      .clk      (clk),
      .ram_cs   (ident_cs),
      .ram_we   (ident_we),
      .ram_addr (ident_addr),
      .ram_wdata(ident_wdata),
      .ram_rdata(ident_rdata)
  );

  always @(posedge clk) begin
    if (phase_q == PH_CAPTURE) begin
      seq_q  <= seq_rdata;
      mode_q <= out_mode_rdata[AL_MODE_W-1:0];
    end
    if (phase_q == PH_SIZE) begin
      ident_q <= ident_rdata;
    end
  end

  // Reservation check
  assign seq_last = {1'b0, seq_q} + {{(AL_SEQ_W + 1 - AL_RESERVE_W) {1'b0}}, count_less_q};
  assign seq_next = {1'b0, seq_q} + {{(AL_SEQ_W + 1 - AL_RESERVE_W) {1'b0}}, count_q};
  assign ident_next = ident_q + {{(AL_IDENT_W - AL_RESERVE_W) {1'b0}}, count_q};
  assign over_limit = mode_q[AL_MODE_ESN] ? seq_last[AL_SEQ_W] :
      (seq_last[AL_SEQ_W:AL_SEQ_W/2] != {(AL_SEQ_W / 2 + 1) {1'b0}});
  assign sa_valid = out_valid_bits[index_q];
  assign sa_flagged = expired_q[index_q] || spent_q[index_q];

  always @(*) begin
    if (!sa_valid) begin
      status_now = AL_OFST_INVALID;
    end else if (sa_flagged || over_limit) begin
      status_now = AL_OFST_EXPIRED;
    end else begin
      status_now = AL_OFST_OK;
    end
  end

  // The verdict is registered a phase ahead of the writes, because the
  // limit compare followed by the write enables of the Identification flops
  // missed setup.
  assign reserve_ok = (status_q == AL_OFST_OK);

  always @(posedge clk) begin
    if (phase_q == PH_CHECK) begin
      status_q <= status_now;
    end
  end

  // Expiry flags, cleared by an install. An ESN SA that hands out 2^64 - 1
  // wraps its stored counter to zero, so spent_q is what stops it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_q <= {AL_NUM_SA{1'b0}};
      spent_q <= {AL_NUM_SA{1'b0}};
      expired_pulse_q <= 1'b0;
    end else begin
      expired_pulse_q <= reserving && (status_q == AL_OFST_EXPIRED);
      if (mnt_clear) begin
        expired_q[mnt_row] <= 1'b0;
        spent_q[mnt_row]   <= 1'b0;
      end
      if (reserving && (status_q == AL_OFST_EXPIRED)) begin
        expired_q[index_q] <= 1'b1;
      end
      if (reserving && reserve_ok && seq_next[AL_SEQ_W]) begin
        spent_q[index_q] <= 1'b1;
      end
    end
  end

  assign sad_expired = expired_pulse_q;

  // Response
  assign sad_orsp_valid = (phase_q == PH_RESPOND);
  assign sad_orsp_status = status_q;
  assign sad_orsp_key = record_q[REC_W-1-:AL_KEY_W];
  assign sad_orsp_h = record_q[REC_W-1-AL_KEY_W-:AL_BLOCK_W];
  assign sad_orsp_salt = record_q[4*FIELD_W-1-:FIELD_W];
  assign sad_orsp_spi = record_q[3*FIELD_W-1-:FIELD_W];
  assign sad_orsp_src = record_q[2*FIELD_W-1-:FIELD_W];
  assign sad_orsp_dst = record_q[FIELD_W-1-:FIELD_W];
  assign sad_orsp_mode = mode_q;
  assign sad_orsp_seq = seq_q;
  assign sad_orsp_ident = ident_q;
  assign sad_orsp_count = count_q;

endmodule
