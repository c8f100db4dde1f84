// Inbound SA lookup
//
// A lookup hashes the SPI into the SPI table and has the hit two cycles
// later. On a hit it reads key, H and salt from the record RAM, one word a
// cycle, and asks the replay block for the mode bits, the inferred sequence
// number and the window pre-check. The response leaves when both are in,
// normally in phase 12, and a miss answers in phase 3.
module al_sad_in (
    clk,
    rst_n,
    dec_lkp_valid,
    dec_lkp_spi,
    dec_lkp_seq,
    sad_lkp_ready,
    sad_lrsp_valid,
    sad_lrsp_hit,
    sad_lrsp_index,
    sad_lrsp_gen,
    sad_lrsp_key,
    sad_lrsp_aes256,
    sad_lrsp_h,
    sad_lrsp_salt,
    sad_lrsp_esn,
    sad_lrsp_seq,
    sad_lrsp_replay_ok,
    in_hold,
    in_lookup_busy,
    spi_lkp_start,
    spi_lkp_spi,
    spi_res_valid,
    spi_res_hit,
    spi_res_index,
    chk_valid,
    chk_index,
    chk_seq_low,
    chk_grant,
    chk_done,
    chk_gen,
    chk_aes256,
    chk_esn,
    chk_seq,
    chk_ok,
    mnt_row,
    mnt_word,
    mnt_we,
    mnt_rec_cs,
    mnt_rec_wdata,
    in_rec_landed
);

  // Shared constants, only a few are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 64;
  localparam WORD_SEL_W = 3;
  localparam WORDS_PER_SA = 8;
  localparam REC_AW = AL_SA_W + WORD_SEL_W;
  localparam FIELD_W = 32;
  localparam SALT_WORD = 6;
  localparam HELD_W = SALT_WORD * WORD_W + FIELD_W;

  // Lookup phases
  localparam PHASE_W = 4;
  localparam PH_IDLE = 4'd0;
  localparam PH_SPI_FIRST = 4'd1;
  localparam PH_FIRST_READ = 4'd3;
  localparam PH_LAST_READ = 4'd9;
  localparam PH_RESPOND = 4'd12;

  input wire clk;
  input wire rst_n;
  input wire dec_lkp_valid;
  input wire [FIELD_W-1:0] dec_lkp_spi;
  input wire [FIELD_W-1:0] dec_lkp_seq;
  output wire sad_lkp_ready;
  output wire sad_lrsp_valid;
  output wire sad_lrsp_hit;
  output wire [AL_SA_W-1:0] sad_lrsp_index;
  output wire [AL_GEN_W-1:0] sad_lrsp_gen;
  output wire [AL_KEY_W-1:0] sad_lrsp_key;
  output wire sad_lrsp_aes256;
  output wire [AL_BLOCK_W-1:0] sad_lrsp_h;
  output wire [FIELD_W-1:0] sad_lrsp_salt;
  output wire sad_lrsp_esn;
  output wire [AL_SEQ_W-1:0] sad_lrsp_seq;
  output wire sad_lrsp_replay_ok;
  input wire in_hold;
  output wire in_lookup_busy;
  output wire spi_lkp_start;
  output wire [FIELD_W-1:0] spi_lkp_spi;
  input wire spi_res_valid;
  input wire spi_res_hit;
  input wire [AL_SA_W-1:0] spi_res_index;
  output wire chk_valid;
  output wire [AL_SA_W-1:0] chk_index;
  output wire [FIELD_W-1:0] chk_seq_low;
  input wire chk_grant;
  input wire chk_done;
  input wire [AL_GEN_W-1:0] chk_gen;
  input wire chk_aes256;
  input wire chk_esn;
  input wire [AL_SEQ_W-1:0] chk_seq;
  input wire chk_ok;
  input wire [AL_SA_W-1:0] mnt_row;
  input wire [WORD_SEL_W-1:0] mnt_word;
  input wire mnt_we;
  input wire mnt_rec_cs;
  input wire [WORD_W-1:0] mnt_rec_wdata;
  output wire [WORD_W-1:0] in_rec_landed;

  reg [PHASE_W-1:0] phase_q;
  reg [FIELD_W-1:0] seq_low_q;
  reg hit_q;
  reg [AL_SA_W-1:0] index_q;
  reg chk_pend_q;
  reg chk_got_q;
  reg [HELD_W-1:0] record_q;
  reg [WORD_W-1:0] rec_landed_q;

  wire accept;
  wire miss_respond;
  wire hit_respond;
  wire reading;
  wire [WORD_SEL_W-1:0] read_word;
  wire rec_cs;
  wire rec_we;
  wire [REC_AW-1:0] rec_addr;
  wire [WORD_W-1:0] rec_rdata;

  // Request handshake
  assign sad_lkp_ready = (phase_q == PH_IDLE) && !in_hold;
  assign accept = dec_lkp_valid && sad_lkp_ready;
  assign spi_lkp_start = accept;
  assign spi_lkp_spi = dec_lkp_spi;
  assign in_lookup_busy = (phase_q != PH_IDLE);

  assign miss_respond = (phase_q == PH_FIRST_READ) && !hit_q;
  assign hit_respond = (phase_q == PH_RESPOND) && chk_got_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
    end else if (accept) begin
      phase_q <= PH_SPI_FIRST;
    end else if (miss_respond || hit_respond) begin
      phase_q <= PH_IDLE;
    end else if ((phase_q != PH_IDLE) && (phase_q != PH_RESPOND)) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      seq_low_q <= dec_lkp_seq;
    end
    if (spi_res_valid) begin
      index_q <= spi_res_index;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else if (spi_res_valid) begin
      hit_q <= spi_res_hit;
    end
  end

  // Replay pre-check request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pend_q <= 1'b0;
      chk_got_q  <= 1'b0;
    end else begin
      if (spi_res_valid && spi_res_hit) begin
        chk_pend_q <= 1'b1;
      end else if (chk_grant) begin
        chk_pend_q <= 1'b0;
      end
      if (chk_done) begin
        chk_got_q <= 1'b1;
      end else if (hit_respond) begin
        chk_got_q <= 1'b0;
      end
    end
  end

  assign chk_valid = chk_pend_q;
  assign chk_index = index_q;
  assign chk_seq_low = seq_low_q;

  // Record RAM, words 0-6 (key, H, salt)
  assign reading = hit_q && (phase_q >= PH_FIRST_READ) && (phase_q <= PH_LAST_READ);
  assign read_word = phase_q[WORD_SEL_W-1:0] - PH_FIRST_READ[WORD_SEL_W-1:0];
  assign rec_cs = mnt_rec_cs || reading;
  assign rec_we = mnt_rec_cs && mnt_we;
  assign rec_addr = mnt_rec_cs ? {mnt_row, mnt_word} : {index_q, read_word};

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

  // The macro output lands in a register with no enable in front. The
  // macro delivers late in the cycle and sits far from the record flops, so
  // an enable mux on that path missed setup. It costs one lookup cycle.
  always @(posedge clk) begin
    rec_landed_q <= rec_rdata;
  end

  assign in_rec_landed = rec_landed_q;

  // Word k is landed in phase k + 5, and only the salt half of word 6 is kept
  genvar g;
  generate
    for (g = 0; g < SALT_WORD; g = g + 1) begin : g_word
      always @(posedge clk) begin
        if (phase_q == g + PH_FIRST_READ + 2) begin
          record_q[(SALT_WORD-1-g)*WORD_W+FIELD_W+:WORD_W] <= rec_landed_q;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (phase_q == SALT_WORD + PH_FIRST_READ + 2) begin
      record_q[FIELD_W-1:0] <= rec_landed_q[WORD_W-1-:FIELD_W];
    end
  end

  // Response
  assign sad_lrsp_valid = miss_respond || hit_respond;
  assign sad_lrsp_hit = hit_q;
  assign sad_lrsp_index = index_q;
  assign sad_lrsp_gen = chk_gen;
  assign sad_lrsp_key = record_q[HELD_W-1-:AL_KEY_W];
  assign sad_lrsp_aes256 = chk_aes256;
  assign sad_lrsp_h = record_q[HELD_W-1-AL_KEY_W-:AL_BLOCK_W];
  assign sad_lrsp_salt = record_q[FIELD_W-1:0];
  assign sad_lrsp_esn = chk_esn;
  assign sad_lrsp_seq = chk_seq;
  assign sad_lrsp_replay_ok = chk_ok;

endmodule
