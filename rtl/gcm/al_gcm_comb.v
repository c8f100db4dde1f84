// The combiner of one direction takes a job with its first keystream block,
// E(K, J0), hashes the AAD during the two header beats, XORs and hashes the
// encrypted region half a keystream block per beat, and hashes the length
// block while the ICV beats come in. Each GHASH step is registered before
// the multiply, so the tag is ready two cycles after the length step. Beats
// wait in a small output FIFO for the tag, which replaces the ICV outbound
// and rides on the last beat inbound.
module al_gcm_comb #(
    parameter OUTBOUND = 1,
    parameter USER_W   = 1
) (
    clk,
    rst_n,
    comb_job_valid,
    comb_job_h,
    comb_job_spi,
    comb_job_seq,
    comb_job_esn,
    comb_job_text_len,
    comb_job_retire,
    comb_ks_valid,
    comb_ks_data,
    comb_ks_retire,
    comb_in_tdata,
    comb_in_tvalid,
    comb_in_tuser,
    comb_in_tready,
    comb_out_tdata,
    comb_out_tkeep,
    comb_out_tlast,
    comb_out_tvalid,
    comb_out_tuser,
    comb_out_tready,
    comb_out_tag,
    comb_busy
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTE_W = 8;
  localparam HALF_W = AL_BLOCK_W / 2;
  localparam HALF_BYTES = HALF_W / BYTE_W;
  localparam WORD_W = 32;
  localparam SPI_W = 32;
  localparam BEAT_LOG2 = 3;
  localparam REGION_W = AL_LEN_W - BEAT_LOG2 + 1;
  localparam FIFO_DEPTH = 4;
  localparam CODE_W = 3;
  localparam ENTRY_W = AL_DATA_W + AL_KEEP_W + 1 + USER_W + CODE_W;

  // Packet steps
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_TAKE = 3'd0;
  localparam [STATE_W-1:0] ST_HDR0 = 3'd1;
  localparam [STATE_W-1:0] ST_HDR1 = 3'd2;
  localparam [STATE_W-1:0] ST_REGION = 3'd3;
  localparam [STATE_W-1:0] ST_TAIL0 = 3'd4;
  localparam [STATE_W-1:0] ST_TAIL1 = 3'd5;
  localparam [STATE_W-1:0] ST_TAIL2 = 3'd6;

  // Where the tag goes in a beat, named by the tag bytes it carries
  localparam [CODE_W-1:0] CODE_NONE = 3'd0;
  localparam [CODE_W-1:0] CODE_TAG_0_7 = 3'd1;
  localparam [CODE_W-1:0] CODE_TAG_8_15 = 3'd2;
  localparam [CODE_W-1:0] CODE_TAG_0_3 = 3'd3;
  localparam [CODE_W-1:0] CODE_TAG_4_11 = 3'd4;
  localparam [CODE_W-1:0] CODE_TAG_12_15 = 3'd5;

  localparam [AL_KEEP_W-1:0] KEEP_FULL = {AL_KEEP_W{1'b1}};
  localparam [AL_KEEP_W-1:0] KEEP_HALF = {{(AL_KEEP_W / 2) {1'b0}}, {(AL_KEEP_W / 2) {1'b1}}};
  localparam [HALF_W-1:0] AAD_BITS_ESN = 64'd96;
  localparam [HALF_W-1:0] AAD_BITS = 64'd64;

  input wire clk;
  input wire rst_n;
  input wire comb_job_valid;
  input wire [AL_BLOCK_W-1:0] comb_job_h;
  input wire [SPI_W-1:0] comb_job_spi;
  input wire [AL_SEQ_W-1:0] comb_job_seq;
  input wire comb_job_esn;
  input wire [AL_LEN_W-1:0] comb_job_text_len;
  output wire comb_job_retire;
  input wire comb_ks_valid;
  input wire [AL_BLOCK_W-1:0] comb_ks_data;
  output wire comb_ks_retire;
  input wire [AL_DATA_W-1:0] comb_in_tdata;
  input wire comb_in_tvalid;
  input wire [USER_W-1:0] comb_in_tuser;
  output wire comb_in_tready;
  output reg [AL_DATA_W-1:0] comb_out_tdata;
  output wire [AL_KEEP_W-1:0] comb_out_tkeep;
  output wire comb_out_tlast;
  output wire comb_out_tvalid;
  output wire [USER_W-1:0] comb_out_tuser;
  input wire comb_out_tready;
  output wire [AL_BLOCK_W-1:0] comb_out_tag;
  output wire comb_busy;

  // Swap byte order between stream beats and GCM blocks
  function [HALF_W-1:0] swap_half;
    input [HALF_W-1:0] value;
    integer i;
    begin
      for (i = 0; i < HALF_BYTES; i = i + 1) begin
        swap_half[i*BYTE_W+:BYTE_W] = value[HALF_W-(i+1)*BYTE_W+:BYTE_W];
      end
    end
  endfunction

  // H times x^64, one fold of the upper half
  function [AL_BLOCK_W-1:0] mul_x64;
    input [AL_BLOCK_W-1:0] element;
    reg [AL_BLOCK_W-1:0] fold;
    begin
      fold = {element[HALF_W-1:0], {HALF_W{1'b0}}};
      mul_x64 = {{HALF_W{1'b0}}, element[AL_BLOCK_W-1:HALF_W]} ^ fold ^ (fold >> 1) ^ (fold >> 2) ^
          (fold >> 7);
    end
  endfunction

  reg [STATE_W-1:0] state_q;
  reg [AL_BLOCK_W-1:0] h_q;
  reg [AL_BLOCK_W-1:0] h64_q;
  reg [AL_BLOCK_W-1:0] ej0_q;
  reg [AL_BLOCK_W-1:0] tag_q;
  reg tag_valid_q;
  reg [REGION_W-1:0] region_left_q;
  reg region_odd_q;
  reg short_end_q;
  reg half_q;

  wire [REGION_W-1:0] region_beats;
  wire beat_state;
  wire beat_fire;
  wire take_fire;
  wire tail2_fire;
  wire region_fire;
  wire region_last;
  wire shared_beat;
  wire len_h_fire;
  wire tag_write;
  wire tag_busy;

  wire [AL_BLOCK_W-1:0] aad_block;
  wire [HALF_W-1:0] len_a;
  wire [HALF_W-1:0] len_c;
  wire [HALF_W-1:0] ks_beat;
  wire [AL_DATA_W-1:0] region_mask;
  wire [AL_DATA_W-1:0] beat_data;
  wire [AL_DATA_W-1:0] cipher;

  reg op_second;
  reg op_clear;
  reg [HALF_W-1:0] op_data;
  wire op_valid;
  reg step_valid_q;
  reg step_second_q;
  reg step_clear_q;
  reg step_len_q;
  reg [HALF_W-1:0] step_data_q;
  reg [AL_BLOCK_W-1:0] step_element_q;
  wire [AL_BLOCK_W-1:0] y_next;

  reg [CODE_W-1:0] push_code;
  wire [AL_KEEP_W-1:0] push_keep;
  wire push_last;
  wire fifo_in_ready;
  wire fifo_out_valid;
  wire fifo_pop;
  wire [ENTRY_W-1:0] fifo_out;
  wire [AL_DATA_W-1:0] pop_data;
  wire [CODE_W-1:0] pop_code;
  wire pop_last;
  wire need_tag;
  wire [AL_BLOCK_W-1:0] tag_stream;

  // Step control
  // Framing comes from the job length and never from the incoming tlast.
  assign region_beats = {1'b0, comb_job_text_len[AL_LEN_W-1:BEAT_LOG2]} +
                        {{(REGION_W - 1) {1'b0}}, |comb_job_text_len[BEAT_LOG2-1:0]};
  assign region_last = (region_left_q == {{(REGION_W - 1) {1'b0}}, 1'b1});
  assign shared_beat = region_last & short_end_q;

  assign beat_state = (state_q == ST_HDR0) | (state_q == ST_HDR1) | (state_q == ST_REGION) |
                      (state_q == ST_TAIL0) | (state_q == ST_TAIL1);
  assign comb_in_tready = beat_state & fifo_in_ready & ((state_q != ST_REGION) | comb_ks_valid) &
                          ((state_q != ST_TAIL1) | region_odd_q | ~tag_busy);
  assign beat_fire = comb_in_tvalid & comb_in_tready;
  assign take_fire = (state_q == ST_TAKE) & comb_job_valid & comb_ks_valid;
  assign tail2_fire = (state_q == ST_TAIL2) & ~tag_busy;
  assign region_fire = beat_fire & (state_q == ST_REGION);
  assign len_h_fire = (beat_fire & (state_q == ST_TAIL1) & ~region_odd_q) | tail2_fire;

  assign comb_ks_retire = take_fire | (region_fire & (half_q | region_last));
  assign comb_job_retire = len_h_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_TAKE;
      region_left_q <= {REGION_W{1'b0}};
      region_odd_q <= 1'b0;
      short_end_q <= 1'b0;
      half_q <= 1'b0;
    end else begin
      case (state_q)
        ST_TAKE: begin
          if (take_fire) begin
            state_q <= ST_HDR0;
            region_left_q <= region_beats;
            region_odd_q <= region_beats[0];
            short_end_q <= comb_job_text_len[BEAT_LOG2-1];
            half_q <= 1'b0;
          end
        end
        ST_HDR0: begin
          if (beat_fire) begin
            state_q <= ST_HDR1;
          end
        end
        ST_HDR1: begin
          if (beat_fire) begin
            state_q <= ST_REGION;
          end
        end
        ST_REGION: begin
          if (beat_fire) begin
            region_left_q <= region_left_q - 1'b1;
            half_q <= ~half_q;
            if (region_last) begin
              state_q <= ST_TAIL0;
            end
          end
        end
        ST_TAIL0: begin
          if (beat_fire) begin
            state_q <= ST_TAIL1;
          end
        end
        ST_TAIL1: begin
          if (beat_fire) begin
            state_q <= region_odd_q ? ST_TAIL2 : ST_TAKE;
          end
        end
        ST_TAIL2: begin
          if (tail2_fire) begin
            state_q <= ST_TAKE;
          end
        end
        default: begin
          state_q <= ST_TAKE;
        end
      endcase
    end
  end

  // Per-packet values
  always @(posedge clk) begin
    if (take_fire) begin
      h_q   <= comb_job_h;
      h64_q <= mul_x64(comb_job_h);
      ej0_q <= comb_ks_data;
    end
  end

  // Keystream and region bytes
  // A region beat uses one half of the head block, and the last region beat
  // keeps only its first four bytes when the text ends halfway into a beat.
  assign ks_beat = swap_half(half_q ? comb_ks_data[HALF_W-1:0] : comb_ks_data[AL_BLOCK_W-1:HALF_W]);
  assign region_mask = shared_beat ? {{(AL_DATA_W / 2) {1'b0}}, {(AL_DATA_W / 2) {1'b1}}} :
      {AL_DATA_W{1'b1}};
  assign beat_data = (state_q == ST_REGION) ? (comb_in_tdata ^ (ks_beat & region_mask)) :
      comb_in_tdata;
  assign cipher = (OUTBOUND != 0) ? beat_data : comb_in_tdata;

  // GHASH steps
  // AAD is SPI and the sequence number as in RFC 4106, padded to one block.
  assign aad_block = comb_job_esn ? {comb_job_spi, comb_job_seq, {WORD_W{1'b0}}} :
      {comb_job_spi, comb_job_seq[WORD_W-1:0], {HALF_W{1'b0}}};
  assign len_a = comb_job_esn ? AAD_BITS_ESN : AAD_BITS;
  assign len_c = {{(HALF_W - AL_LEN_W - BEAT_LOG2) {1'b0}}, comb_job_text_len, {BEAT_LOG2{1'b0}}};
  assign op_valid = beat_fire | tail2_fire;

  always @(*) begin
    op_second = 1'b0;
    op_clear  = 1'b0;
    op_data   = {HALF_W{1'b0}};
    case (state_q)
      ST_HDR0: begin
        op_clear = 1'b1;
        op_data  = aad_block[AL_BLOCK_W-1:HALF_W];
      end
      ST_HDR1: begin
        op_second = 1'b1;
        op_clear  = 1'b1;
        op_data   = aad_block[HALF_W-1:0];
      end
      ST_REGION: begin
        op_second = half_q;
        op_data   = swap_half(cipher & region_mask);
      end
      ST_TAIL0: begin
        // Odd region beats leave a zero half to hash first
        op_second = region_odd_q;
        op_data   = region_odd_q ? {HALF_W{1'b0}} : len_a;
      end
      ST_TAIL1: begin
        op_second = ~region_odd_q;
        op_data   = region_odd_q ? len_a : len_c;
      end
      ST_TAIL2: begin
        op_second = 1'b1;
        op_data   = len_c;
      end
      default: begin
        op_second = 1'b0;
      end
    endcase
  end

  // GHASH step register
  // The step is registered ahead of the multiply, which takes the keystream
  // select, the XOR and the input port off the GHASH path, and so is its
  // multiplicand, H or H.x^64. Steps keep their order, so Y and Z only move
  // one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q  <= 1'b0;
      step_second_q <= 1'b0;
      step_clear_q  <= 1'b0;
      step_len_q    <= 1'b0;
    end else begin
      step_valid_q <= op_valid;
      if (op_valid) begin
        step_second_q <= op_second;
        step_clear_q  <= op_clear;
        step_len_q    <= len_h_fire;
      end
    end
  end

  always @(posedge clk) begin
    if (op_valid) begin
      step_data_q <= op_data;
      step_element_q <= op_second ? h64_q : h_q;
    end
  end

  assign comb_busy = step_valid_q;

  al_gcm_ghash u_ghash (
      .clk(clk),
      .ghash_op_valid(step_valid_q),
      .ghash_op_second(step_second_q),
      .ghash_op_clear(step_clear_q),
      .ghash_op_data(step_data_q),
      .ghash_element(step_element_q),
      .ghash_y_next(y_next)
  );

  // Tag register, one packet at a time
  // The next packet's length step waits until the last beat of this one has
  // left, so the tag never changes under beats that still need it. The next
  // take may load E(K, J0) in the cycle of the registered length step, which
  // still reads the old value.
  assign tag_write = step_valid_q & step_len_q;
  assign tag_busy  = tag_valid_q | tag_write;

  always @(posedge clk) begin
    if (tag_write) begin
      tag_q <= y_next ^ ej0_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else if (tag_write) begin
      tag_valid_q <= 1'b1;
    end else if (fifo_pop & pop_last) begin
      tag_valid_q <= 1'b0;
    end
  end

  // Output FIFO entry
  always @(*) begin
    push_code = CODE_NONE;
    case (state_q)
      ST_REGION: push_code = shared_beat ? CODE_TAG_0_3 : CODE_NONE;
      ST_TAIL0:  push_code = short_end_q ? CODE_TAG_4_11 : CODE_TAG_0_7;
      ST_TAIL1:  push_code = short_end_q ? CODE_TAG_12_15 : CODE_TAG_8_15;
      default:   push_code = CODE_NONE;
    endcase
  end

  assign push_last = (state_q == ST_TAIL1);
  assign push_keep = (push_last & short_end_q) ? KEEP_HALF : KEEP_FULL;

  al_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_fire),
      .in_ready(fifo_in_ready),
      .in_data({push_code, comb_in_tuser, push_last, push_keep, beat_data}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed, in_ready covers it
      .level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pop_data = fifo_out[AL_DATA_W-1:0];
  assign comb_out_tkeep = fifo_out[AL_DATA_W+:AL_KEEP_W];
  assign pop_last = fifo_out[AL_DATA_W+AL_KEEP_W];
  assign comb_out_tuser = fifo_out[AL_DATA_W+AL_KEEP_W+1+:USER_W];
  assign pop_code = fifo_out[ENTRY_W-1-:CODE_W];

  // Tag merge
  assign need_tag = (OUTBOUND != 0) ? (pop_code != CODE_NONE) : pop_last;
  assign comb_out_tvalid = fifo_out_valid & (~need_tag | tag_valid_q);
  assign comb_out_tlast = pop_last;
  assign fifo_pop = comb_out_tvalid & comb_out_tready;
  assign tag_stream = {swap_half(tag_q[HALF_W-1:0]), swap_half(tag_q[AL_BLOCK_W-1:HALF_W])};
  assign comb_out_tag = tag_stream;

  always @(*) begin
    comb_out_tdata = pop_data;
    if (OUTBOUND != 0) begin
      case (pop_code)
        CODE_TAG_0_7: comb_out_tdata = tag_stream[0+:AL_DATA_W];
        CODE_TAG_8_15: comb_out_tdata = tag_stream[AL_DATA_W+:AL_DATA_W];
        CODE_TAG_0_3: comb_out_tdata = {tag_stream[0+:WORD_W], pop_data[0+:WORD_W]};
        CODE_TAG_4_11: comb_out_tdata = tag_stream[WORD_W+:AL_DATA_W];
        CODE_TAG_12_15: comb_out_tdata = {{WORD_W{1'b0}}, tag_stream[3*WORD_W+:WORD_W]};
        default: comb_out_tdata = pop_data;
      endcase
    end
  end

endmodule
