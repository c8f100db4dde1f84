// The job queue of one direction is read through two pointers. The dispatcher
// walks the counter blocks of the entry at its pointer, and the combiner reads
// H, SPI, sequence and length at its own. An entry is freed when the combiner
// finishes its packet, which is always after its last block was issued.
module al_gcm_jobq #(
    parameter DEPTH = 4,
    parameter CTR_W = 11
) (
    clk,
    rst_n,
    jobq_active,
    jobq_in_valid,
    jobq_in_key,
    jobq_in_aes256,
    jobq_in_h,
    jobq_in_salt,
    jobq_in_iv,
    jobq_in_spi,
    jobq_in_seq,
    jobq_in_esn,
    jobq_in_text_len,
    jobq_in_ready,
    jobq_disp_valid,
    jobq_disp_key,
    jobq_disp_aes256,
    jobq_disp_salt,
    jobq_disp_iv,
    jobq_disp_last_ctr,
    jobq_disp_advance,
    jobq_comb_valid,
    jobq_comb_h,
    jobq_comb_spi,
    jobq_comb_seq,
    jobq_comb_esn,
    jobq_comb_text_len,
    jobq_comb_retire
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = $clog2(DEPTH);
  localparam SALT_W = 32;
  localparam IV_W = 64;
  localparam SPI_W = 32;
  localparam BLOCK_LOG2 = 4;

  input wire clk;
  input wire rst_n;
  input wire jobq_active;
  input wire jobq_in_valid;
  input wire [AL_KEY_W-1:0] jobq_in_key;
  input wire jobq_in_aes256;
  input wire [AL_BLOCK_W-1:0] jobq_in_h;
  input wire [SALT_W-1:0] jobq_in_salt;
  input wire [IV_W-1:0] jobq_in_iv;
  input wire [SPI_W-1:0] jobq_in_spi;
  input wire [AL_SEQ_W-1:0] jobq_in_seq;
  input wire jobq_in_esn;
  input wire [AL_LEN_W-1:0] jobq_in_text_len;
  output wire jobq_in_ready;
  output wire jobq_disp_valid;
  output wire [AL_KEY_W-1:0] jobq_disp_key;
  output wire jobq_disp_aes256;
  output wire [SALT_W-1:0] jobq_disp_salt;
  output wire [IV_W-1:0] jobq_disp_iv;
  output wire [CTR_W-1:0] jobq_disp_last_ctr;
  input wire jobq_disp_advance;
  output wire jobq_comb_valid;
  output wire [AL_BLOCK_W-1:0] jobq_comb_h;
  output wire [SPI_W-1:0] jobq_comb_spi;
  output wire [AL_SEQ_W-1:0] jobq_comb_seq;
  output wire jobq_comb_esn;
  output wire [AL_LEN_W-1:0] jobq_comb_text_len;
  input wire jobq_comb_retire;

  reg [AL_KEY_W-1:0] key_q[0:DEPTH-1];
  reg aes256_q[0:DEPTH-1];
  reg [AL_BLOCK_W-1:0] h_q[0:DEPTH-1];
  reg [SALT_W-1:0] salt_q[0:DEPTH-1];
  reg [IV_W-1:0] iv_q[0:DEPTH-1];
  reg [SPI_W-1:0] spi_q[0:DEPTH-1];
  reg [AL_SEQ_W-1:0] seq_q[0:DEPTH-1];
  reg esn_q[0:DEPTH-1];
  reg [AL_LEN_W-1:0] text_len_q[0:DEPTH-1];
  reg [CTR_W-1:0] last_ctr_q[0:DEPTH-1];

  reg [PTR_W:0] write_ptr_q;
  reg [PTR_W:0] disp_ptr_q;
  reg [PTR_W:0] comb_ptr_q;

  wire [PTR_W:0] level;
  wire push;
  wire [CTR_W-1:0] last_ctr;

  assign level = write_ptr_q - comb_ptr_q;
  assign jobq_in_ready = jobq_active & (level != DEPTH[PTR_W:0]);
  assign push = jobq_in_valid & jobq_in_ready;

  // Counter of the last block: J0 is counter 1, then one per 16 text bytes
  assign last_ctr = jobq_in_text_len[AL_LEN_W-1:BLOCK_LOG2] +
                    {{(CTR_W - 1) {1'b0}}, |jobq_in_text_len[BLOCK_LOG2-1:0]} + 1'b1;

  always @(posedge clk) begin
    if (push) begin
      key_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_key;
      aes256_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_aes256;
      h_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_h;
      salt_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_salt;
      iv_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_iv;
      spi_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_spi;
      seq_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_seq;
      esn_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_esn;
      text_len_q[write_ptr_q[PTR_W-1:0]] <= jobq_in_text_len;
      last_ctr_q[write_ptr_q[PTR_W-1:0]] <= last_ctr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {(PTR_W + 1) {1'b0}};
      disp_ptr_q  <= {(PTR_W + 1) {1'b0}};
      comb_ptr_q  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (jobq_disp_advance) begin
        disp_ptr_q <= disp_ptr_q + 1'b1;
      end
      if (jobq_comb_retire) begin
        comb_ptr_q <= comb_ptr_q + 1'b1;
      end
    end
  end

  // Dispatcher view
  assign jobq_disp_valid = (disp_ptr_q != write_ptr_q);
  assign jobq_disp_key = key_q[disp_ptr_q[PTR_W-1:0]];
  assign jobq_disp_aes256 = aes256_q[disp_ptr_q[PTR_W-1:0]];
  assign jobq_disp_salt = salt_q[disp_ptr_q[PTR_W-1:0]];
  assign jobq_disp_iv = iv_q[disp_ptr_q[PTR_W-1:0]];
  assign jobq_disp_last_ctr = last_ctr_q[disp_ptr_q[PTR_W-1:0]];

  // Combiner view
  assign jobq_comb_valid = (comb_ptr_q != write_ptr_q);
  assign jobq_comb_h = h_q[comb_ptr_q[PTR_W-1:0]];
  assign jobq_comb_spi = spi_q[comb_ptr_q[PTR_W-1:0]];
  assign jobq_comb_seq = seq_q[comb_ptr_q[PTR_W-1:0]];
  assign jobq_comb_esn = esn_q[comb_ptr_q[PTR_W-1:0]];
  assign jobq_comb_text_len = text_len_q[comb_ptr_q[PTR_W-1:0]];

endmodule
