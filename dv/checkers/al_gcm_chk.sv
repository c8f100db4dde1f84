// Bound checker for al_gcm
module al_gcm_chk #(
    parameter LANES = 8
) (
    clk,
    rst_n,
    pwr_gcm_out_en,
    pwr_gcm_in_en,
    gcm_out_busy,
    gcm_in_busy,
    gcm_lane_en,
    gcm_disp_en,
    enc_job_valid,
    enc_job_key,
    enc_job_aes256,
    enc_job_h,
    enc_job_salt,
    enc_job_iv,
    enc_job_spi,
    enc_job_seq,
    enc_job_esn,
    enc_job_text_len,
    gcm_ojob_ready,
    dec_job_valid,
    dec_job_key,
    dec_job_aes256,
    dec_job_h,
    dec_job_salt,
    dec_job_iv,
    dec_job_spi,
    dec_job_seq,
    dec_job_esn,
    dec_job_text_len,
    gcm_ijob_ready,
    enc_esp_tdata,
    enc_esp_tkeep,
    enc_esp_tlast,
    enc_esp_tvalid,
    enc_esp_tuser,
    gcm_oin_tready,
    dec_esp_tdata,
    dec_esp_tkeep,
    dec_esp_tlast,
    dec_esp_tvalid,
    dec_esp_tuser,
    gcm_iin_tready,
    gcm_oesp_tdata,
    gcm_oesp_tkeep,
    gcm_oesp_tlast,
    gcm_oesp_tvalid,
    gcm_oesp_tuser,
    frg_esp_tready,
    gcm_iesp_tdata,
    gcm_iesp_tkeep,
    gcm_iesp_tlast,
    gcm_iesp_tvalid,
    gcm_iesp_tuser,
    gcm_iesp_tag,
    dec_pt_tready,
    sad_h_valid,
    sad_h_key,
    sad_h_aes256,
    gcm_h_ready,
    gcm_h_done,
    gcm_lane_busy,
    gcm_lane_final,
    gcm_lane_done,
    gcm_lane_done_aes256,
    gcm_issue_valid,
    gcm_issue_lane,
    gcm_issue_key,
    gcm_issue_aes256,
    gcm_oksq_alloc,
    gcm_oksq_alloc_slot,
    gcm_oksq_wr_a_valid,
    gcm_oksq_wr_b_valid,
    gcm_oksq_head_valid,
    gcm_oksq_head_slot,
    gcm_oksq_retire,
    gcm_oksq_level,
    gcm_iksq_alloc,
    gcm_iksq_alloc_slot,
    gcm_iksq_wr_a_valid,
    gcm_iksq_wr_b_valid,
    gcm_iksq_head_valid,
    gcm_iksq_head_slot,
    gcm_iksq_retire,
    gcm_iksq_level,
    gcm_res128_tag,
    gcm_res256_tag,
    gcm_res128_data,
    gcm_res256_data,
    gcm_oksq_head_data,
    gcm_iksq_head_data
);

  // Shared constants, most of which belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_W = $clog2(AL_KSQ_DEPTH);
  localparam TAG_W = SLOT_W + 2;
  localparam SALT_W = 32;
  localparam IV_W = 64;
  localparam SPI_W = 32;

  input wire clk;
  input wire rst_n;
  input wire pwr_gcm_out_en;
  input wire pwr_gcm_in_en;
  input wire gcm_out_busy;
  input wire gcm_in_busy;
  input wire [LANES-1:0] gcm_lane_en;
  input wire gcm_disp_en;
  input wire enc_job_valid;
  input wire [AL_KEY_W-1:0] enc_job_key;
  input wire enc_job_aes256;
  input wire [AL_BLOCK_W-1:0] enc_job_h;
  input wire [SALT_W-1:0] enc_job_salt;
  input wire [IV_W-1:0] enc_job_iv;
  input wire [SPI_W-1:0] enc_job_spi;
  input wire [AL_SEQ_W-1:0] enc_job_seq;
  input wire enc_job_esn;
  input wire [AL_LEN_W-1:0] enc_job_text_len;
  input wire gcm_ojob_ready;
  input wire dec_job_valid;
  input wire [AL_KEY_W-1:0] dec_job_key;
  input wire dec_job_aes256;
  input wire [AL_BLOCK_W-1:0] dec_job_h;
  input wire [SALT_W-1:0] dec_job_salt;
  input wire [IV_W-1:0] dec_job_iv;
  input wire [SPI_W-1:0] dec_job_spi;
  input wire [AL_SEQ_W-1:0] dec_job_seq;
  input wire dec_job_esn;
  input wire [AL_LEN_W-1:0] dec_job_text_len;
  input wire gcm_ijob_ready;
  input wire [AL_DATA_W-1:0] enc_esp_tdata;
  input wire [AL_KEEP_W-1:0] enc_esp_tkeep;
  input wire enc_esp_tlast;
  input wire enc_esp_tvalid;
  input wire [AL_ESP_USER_W-1:0] enc_esp_tuser;
  input wire gcm_oin_tready;
  input wire [AL_DATA_W-1:0] dec_esp_tdata;
  input wire [AL_KEEP_W-1:0] dec_esp_tkeep;
  input wire dec_esp_tlast;
  input wire dec_esp_tvalid;
  input wire dec_esp_tuser;
  input wire gcm_iin_tready;
  input wire [AL_DATA_W-1:0] gcm_oesp_tdata;
  input wire [AL_KEEP_W-1:0] gcm_oesp_tkeep;
  input wire gcm_oesp_tlast;
  input wire gcm_oesp_tvalid;
  input wire [AL_ESP_USER_W-1:0] gcm_oesp_tuser;
  input wire frg_esp_tready;
  input wire [AL_DATA_W-1:0] gcm_iesp_tdata;
  input wire [AL_KEEP_W-1:0] gcm_iesp_tkeep;
  input wire gcm_iesp_tlast;
  input wire gcm_iesp_tvalid;
  input wire gcm_iesp_tuser;
  input wire [AL_BLOCK_W-1:0] gcm_iesp_tag;
  input wire dec_pt_tready;
  input wire sad_h_valid;
  input wire [AL_KEY_W-1:0] sad_h_key;
  input wire sad_h_aes256;
  input wire gcm_h_ready;
  input wire gcm_h_done;
  input wire [LANES-1:0] gcm_lane_busy;
  input wire [LANES-1:0] gcm_lane_final;
  input wire [LANES-1:0] gcm_lane_done;
  input wire [LANES-1:0] gcm_lane_done_aes256;
  input wire gcm_issue_valid;
  input wire [LANES-1:0] gcm_issue_lane;
  input wire [AL_KEY_W-1:0] gcm_issue_key;
  input wire gcm_issue_aes256;
  input wire gcm_oksq_alloc;
  input wire [SLOT_W-1:0] gcm_oksq_alloc_slot;
  input wire gcm_oksq_wr_a_valid;
  input wire gcm_oksq_wr_b_valid;
  input wire gcm_oksq_head_valid;
  input wire [SLOT_W-1:0] gcm_oksq_head_slot;
  input wire gcm_oksq_retire;
  input wire [SLOT_W:0] gcm_oksq_level;
  input wire gcm_iksq_alloc;
  input wire [SLOT_W-1:0] gcm_iksq_alloc_slot;
  input wire gcm_iksq_wr_a_valid;
  input wire gcm_iksq_wr_b_valid;
  input wire gcm_iksq_head_valid;
  input wire [SLOT_W-1:0] gcm_iksq_head_slot;
  input wire gcm_iksq_retire;
  input wire [SLOT_W:0] gcm_iksq_level;
  input wire [TAG_W-1:0] gcm_res128_tag;
  input wire [TAG_W-1:0] gcm_res256_tag;
  input wire [AL_BLOCK_W-1:0] gcm_res128_data;
  input wire [AL_BLOCK_W-1:0] gcm_res256_data;
  input wire [AL_BLOCK_W-1:0] gcm_oksq_head_data;
  input wire [AL_BLOCK_W-1:0] gcm_iksq_head_data;



  localparam SLOTS = AL_KSQ_DEPTH;
  localparam SHADOW = 8;
  localparam SHADOW_W = 3;
  localparam COUNT_W = 32;
  localparam logic [15:0] ESP_OVERHEAD = 16'(AL_ESP_HDR_BYTES + AL_ICV_BYTES);

  // Assertions run from the first clock edge after reset
  // Using a flop keeps rst_n a pure asynchronous reset for lint.
  logic active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // Handshakes hold their payload until accepted
  a_enc_job_hold :
  assert property (@(posedge clk) disable iff (!active) enc_job_valid && !gcm_ojob_ready |=>
      enc_job_valid && $stable(
      {
        enc_job_key,
        enc_job_aes256,
        enc_job_h,
        enc_job_salt,
        enc_job_iv,
        enc_job_spi,
        enc_job_seq,
        enc_job_esn,
        enc_job_text_len
      }
  ));

  a_dec_job_hold :
  assert property (@(posedge clk) disable iff (!active) dec_job_valid && !gcm_ijob_ready |=>
      dec_job_valid && $stable(
      {
        dec_job_key,
        dec_job_aes256,
        dec_job_h,
        dec_job_salt,
        dec_job_iv,
        dec_job_spi,
        dec_job_seq,
        dec_job_esn,
        dec_job_text_len
      }
  ));

  a_enc_esp_hold :
  assert property (@(posedge clk) disable iff (!active) enc_esp_tvalid && !gcm_oin_tready |=>
      enc_esp_tvalid && $stable(
      {enc_esp_tdata, enc_esp_tkeep, enc_esp_tlast, enc_esp_tuser}
  ));

  a_dec_esp_hold :
  assert property (@(posedge clk) disable iff (!active) dec_esp_tvalid && !gcm_iin_tready |=>
      dec_esp_tvalid && $stable(
      {dec_esp_tdata, dec_esp_tkeep, dec_esp_tlast, dec_esp_tuser}
  ));

  a_oesp_hold :
  assert property (@(posedge clk) disable iff (!active) gcm_oesp_tvalid && !frg_esp_tready |=>
      gcm_oesp_tvalid && $stable(
      {gcm_oesp_tdata, gcm_oesp_tkeep, gcm_oesp_tlast, gcm_oesp_tuser}
  ));

  a_iesp_hold :
  assert property (@(posedge clk) disable iff (!active) gcm_iesp_tvalid && !dec_pt_tready |=>
      gcm_iesp_tvalid && $stable(
      {gcm_iesp_tdata, gcm_iesp_tkeep, gcm_iesp_tlast, gcm_iesp_tuser}
  ));

  // The tag only means something on the last beat
  a_iesp_tag_hold :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iesp_tvalid && gcm_iesp_tlast && !dec_pt_tready |=> $stable(
      gcm_iesp_tag
  ));

  a_h_hold :
  assert property (@(posedge clk) disable iff (!active) sad_h_valid && !gcm_h_ready |=>
      sad_h_valid && $stable(
      {sad_h_key, sad_h_aes256}
  ));

  // Output framing
  a_oesp_keep :
  assert property (@(posedge clk) disable iff (!active) gcm_oesp_tvalid |->
      (gcm_oesp_tkeep == 8'hff) || (gcm_oesp_tlast && gcm_oesp_tkeep == 8'h0f));

  a_iesp_keep :
  assert property (@(posedge clk) disable iff (!active) gcm_iesp_tvalid |->
      (gcm_iesp_tkeep == 8'hff) || (gcm_iesp_tlast && gcm_iesp_tkeep == 8'h0f));

  // Lanes and result buses
  a_issue_one_lane :
  assert property (@(posedge clk) disable iff (!active) $onehot0(
      gcm_issue_lane
  ) && (gcm_issue_valid == (gcm_issue_lane != '0)));

  // The lane expands an AES-128 key from the lower half, so the dispatcher
  // must repeat the upper half there
  a_issue_key_128 :
  assert property (@(posedge clk) disable iff (!active) gcm_issue_valid && !gcm_issue_aes256 |->
      gcm_issue_key[AL_BLOCK_W-1:0] == gcm_issue_key[AL_KEY_W-1-:AL_BLOCK_W]);

  // A lane takes its next block while idle or during its last round
  a_issue_idle_lane :
  assert property (@(posedge clk) disable iff (!active)
      (gcm_issue_lane & gcm_lane_busy & ~gcm_lane_final) == '0);

  a_one_result_128 :
  assert property (@(posedge clk) disable iff (!active) $onehot0(
      gcm_lane_done & ~gcm_lane_done_aes256
  ));

  a_one_result_256 :
  assert property (@(posedge clk) disable iff (!active) $onehot0(
      gcm_lane_done & gcm_lane_done_aes256
  ));

  a_no_slot_clash :
  assert property (@(posedge clk) disable iff (!active)
      !((gcm_oksq_wr_a_valid && gcm_oksq_wr_b_valid) || (gcm_iksq_wr_a_valid && gcm_iksq_wr_b_valid))
      || (gcm_res128_tag != gcm_res256_tag));

  // Power gating
  // Nothing crosses into a direction or the dispatcher while its clock is
  // stopped, and a lane runs whenever it is loaded, busy or finishing.
  a_out_gated :
  assert property (@(posedge clk) disable iff (!active)
      !pwr_gcm_out_en |-> !(gcm_ojob_ready || gcm_oin_tready || gcm_oesp_tvalid));

  a_in_gated :
  assert property (@(posedge clk) disable iff (!active)
      !pwr_gcm_in_en |-> !(gcm_ijob_ready || gcm_iin_tready || gcm_iesp_tvalid));

  a_disp_gated :
  assert property (@(posedge clk) disable iff (!active)
      !gcm_disp_en |-> !(gcm_h_ready || gcm_h_done || gcm_issue_valid));

  a_oksq_clocked :
  assert property (@(posedge clk) disable iff (!active)
      gcm_oksq_alloc || gcm_oksq_wr_a_valid || gcm_oksq_wr_b_valid || gcm_oksq_retire |->
      pwr_gcm_out_en);

  a_iksq_clocked :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iksq_alloc || gcm_iksq_wr_a_valid || gcm_iksq_wr_b_valid || gcm_iksq_retire |->
      pwr_gcm_in_en);

  // Work never appears in a direction without a busy or wake the cycle before
  a_out_busy_clocked :
  assert property (@(posedge clk) disable iff (!active) gcm_out_busy |-> pwr_gcm_out_en);

  a_in_busy_clocked :
  assert property (@(posedge clk) disable iff (!active) gcm_in_busy |-> pwr_gcm_in_en);

  a_lane_load_en :
  assert property (@(posedge clk) disable iff (!active) (gcm_issue_lane & ~gcm_lane_en) == '0);

  a_lane_busy_en :
  assert property (@(posedge clk) disable iff (!active) (gcm_lane_busy & ~gcm_lane_en) == '0);

  a_lane_done_en :
  assert property (@(posedge clk) disable iff (!active) (gcm_lane_done & ~gcm_lane_en) == '0);

  // Keystream queues never overflow and retire only filled slots
  a_oksq_level :
  assert property (@(posedge clk) disable iff (!active) gcm_oksq_level <= SLOTS);

  a_iksq_level :
  assert property (@(posedge clk) disable iff (!active) gcm_iksq_level <= SLOTS);

  a_oksq_no_overflow :
  assert property (@(posedge clk) disable iff (!active) gcm_oksq_alloc |-> gcm_oksq_level != SLOTS);

  a_iksq_no_overflow :
  assert property (@(posedge clk) disable iff (!active) gcm_iksq_alloc |-> gcm_iksq_level != SLOTS);

  a_oksq_retire_filled :
  assert property (@(posedge clk) disable iff (!active) gcm_oksq_retire |-> gcm_oksq_head_valid);

  a_iksq_retire_filled :
  assert property (@(posedge clk) disable iff (!active) gcm_iksq_retire |-> gcm_iksq_head_valid);

  // Retirement order by slot tag
  // Each allocation gets a running number. A slot must be written while it
  // is allocated and empty, and retirements must come out in number order.
  logic [COUNT_W-1:0] out_issue_count;
  logic [COUNT_W-1:0] out_retire_count;
  logic [COUNT_W-1:0] out_number[SLOTS];
  logic [SLOTS-1:0] out_allocated;
  logic [SLOTS-1:0] out_written;
  logic [COUNT_W-1:0] in_issue_count;
  logic [COUNT_W-1:0] in_retire_count;
  logic [COUNT_W-1:0] in_number[SLOTS];
  logic [SLOTS-1:0] in_allocated;
  logic [SLOTS-1:0] in_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_issue_count <= '0;
      out_retire_count <= '0;
      out_allocated <= '0;
      out_written <= '0;
      in_issue_count <= '0;
      in_retire_count <= '0;
      in_allocated <= '0;
      in_written <= '0;
    end else begin
      if (gcm_oksq_alloc) begin
        assert (!out_allocated[gcm_oksq_alloc_slot])
        else $error("outbound slot %0d allocated twice", gcm_oksq_alloc_slot);
        out_number[gcm_oksq_alloc_slot] <= out_issue_count;
        out_issue_count <= out_issue_count + 1;
      end
      if (gcm_oksq_wr_a_valid) begin
        assert (out_allocated[gcm_res128_tag[SLOT_W-1:0]] && !out_written[gcm_res128_tag[SLOT_W-1:0]])
        else $error("outbound slot %0d written out of turn", gcm_res128_tag[SLOT_W-1:0]);
      end
      if (gcm_oksq_wr_b_valid) begin
        assert (out_allocated[gcm_res256_tag[SLOT_W-1:0]] && !out_written[gcm_res256_tag[SLOT_W-1:0]])
        else $error("outbound slot %0d written out of turn", gcm_res256_tag[SLOT_W-1:0]);
      end
      if (gcm_oksq_retire) begin
        assert (out_written[gcm_oksq_head_slot] &&
                out_number[gcm_oksq_head_slot] == out_retire_count)
        else $error("outbound slot %0d retired out of order", gcm_oksq_head_slot);
        out_retire_count <= out_retire_count + 1;
      end
      out_allocated <= (out_allocated | ({{(SLOTS-1){1'b0}}, gcm_oksq_alloc} << gcm_oksq_alloc_slot))
          & ~({{(SLOTS-1){1'b0}}, gcm_oksq_retire} << gcm_oksq_head_slot);
      out_written <= (out_written |
          ({{(SLOTS-1){1'b0}}, gcm_oksq_wr_a_valid} << gcm_res128_tag[SLOT_W-1:0]) |
          ({{(SLOTS-1){1'b0}}, gcm_oksq_wr_b_valid} << gcm_res256_tag[SLOT_W-1:0]))
          & ~({{(SLOTS-1){1'b0}}, gcm_oksq_retire} << gcm_oksq_head_slot);

      if (gcm_iksq_alloc) begin
        assert (!in_allocated[gcm_iksq_alloc_slot])
        else $error("inbound slot %0d allocated twice", gcm_iksq_alloc_slot);
        in_number[gcm_iksq_alloc_slot] <= in_issue_count;
        in_issue_count <= in_issue_count + 1;
      end
      if (gcm_iksq_wr_a_valid) begin
        assert (in_allocated[gcm_res128_tag[SLOT_W-1:0]] && !in_written[gcm_res128_tag[SLOT_W-1:0]])
        else $error("inbound slot %0d written out of turn", gcm_res128_tag[SLOT_W-1:0]);
      end
      if (gcm_iksq_wr_b_valid) begin
        assert (in_allocated[gcm_res256_tag[SLOT_W-1:0]] && !in_written[gcm_res256_tag[SLOT_W-1:0]])
        else $error("inbound slot %0d written out of turn", gcm_res256_tag[SLOT_W-1:0]);
      end
      if (gcm_iksq_retire) begin
        assert (in_written[gcm_iksq_head_slot] && in_number[gcm_iksq_head_slot] == in_retire_count)
        else $error("inbound slot %0d retired out of order", gcm_iksq_head_slot);
        in_retire_count <= in_retire_count + 1;
      end
      in_allocated <= (in_allocated | ({{(SLOTS-1){1'b0}}, gcm_iksq_alloc} << gcm_iksq_alloc_slot))
          & ~({{(SLOTS-1){1'b0}}, gcm_iksq_retire} << gcm_iksq_head_slot);
      in_written <= (in_written |
          ({{(SLOTS-1){1'b0}}, gcm_iksq_wr_a_valid} << gcm_res128_tag[SLOT_W-1:0]) |
          ({{(SLOTS-1){1'b0}}, gcm_iksq_wr_b_valid} << gcm_res256_tag[SLOT_W-1:0]))
          & ~({{(SLOTS-1){1'b0}}, gcm_iksq_retire} << gcm_iksq_head_slot);
    end
  end

  // Packet lengths against the jobs
  // A shadow of every accepted text length is kept per direction, and each
  // stream packet, in and out, must be 32 bytes longer than its job.
  logic [15:0] out_len[SHADOW];
  logic [SHADOW_W:0] out_job_wr;
  logic [SHADOW_W:0] out_in_rd;
  logic [SHADOW_W:0] out_out_rd;
  logic [15:0] out_in_bytes;
  logic [15:0] out_out_bytes;
  logic [15:0] in_len[SHADOW];
  logic [SHADOW_W:0] in_job_wr;
  logic [SHADOW_W:0] in_in_rd;
  logic [SHADOW_W:0] in_out_rd;
  logic [15:0] in_in_bytes;
  logic [15:0] in_out_bytes;

  function automatic [15:0] keep_bytes(input [7:0] keep);
    keep_bytes = 16'($countones(keep));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_job_wr <= '0;
      out_in_rd <= '0;
      out_out_rd <= '0;
      out_in_bytes <= '0;
      out_out_bytes <= '0;
      in_job_wr <= '0;
      in_in_rd <= '0;
      in_out_rd <= '0;
      in_in_bytes <= '0;
      in_out_bytes <= '0;
    end else begin
      if (enc_job_valid && gcm_ojob_ready) begin
        out_len[out_job_wr[SHADOW_W-1:0]] <= {2'b00, enc_job_text_len};
        out_job_wr <= out_job_wr + 1;
        assert (4'(out_job_wr - out_out_rd) < SHADOW)
        else $error("outbound jobs beyond the shadow depth");
      end
      if (enc_esp_tvalid && gcm_oin_tready) begin
        assert (out_in_rd != out_job_wr)
        else $error("outbound beat accepted before its job");
        if (enc_esp_tlast) begin
          assert (out_in_bytes + keep_bytes(
              enc_esp_tkeep
          ) == ESP_OVERHEAD + out_len[out_in_rd[SHADOW_W-1:0]])
          else $error("outbound input packet length does not match its job");
          out_in_bytes <= '0;
          out_in_rd <= out_in_rd + 1;
        end else begin
          out_in_bytes <= out_in_bytes + keep_bytes(enc_esp_tkeep);
        end
      end
      if (gcm_oesp_tvalid && frg_esp_tready) begin
        if (gcm_oesp_tlast) begin
          assert (out_out_bytes + keep_bytes(
              gcm_oesp_tkeep
          ) == ESP_OVERHEAD + out_len[out_out_rd[SHADOW_W-1:0]])
          else $error("outbound output packet length does not match its job");
          out_out_bytes <= '0;
          out_out_rd <= out_out_rd + 1;
        end else begin
          out_out_bytes <= out_out_bytes + keep_bytes(gcm_oesp_tkeep);
        end
      end

      if (dec_job_valid && gcm_ijob_ready) begin
        in_len[in_job_wr[SHADOW_W-1:0]] <= {2'b00, dec_job_text_len};
        in_job_wr <= in_job_wr + 1;
        assert (4'(in_job_wr - in_out_rd) < SHADOW)
        else $error("inbound jobs beyond the shadow depth");
      end
      if (dec_esp_tvalid && gcm_iin_tready) begin
        assert (in_in_rd != in_job_wr)
        else $error("inbound beat accepted before its job");
        if (dec_esp_tlast) begin
          assert (in_in_bytes + keep_bytes(
              dec_esp_tkeep
          ) == ESP_OVERHEAD + in_len[in_in_rd[SHADOW_W-1:0]])
          else $error("inbound input packet length does not match its job");
          in_in_bytes <= '0;
          in_in_rd <= in_in_rd + 1;
        end else begin
          in_in_bytes <= in_in_bytes + keep_bytes(dec_esp_tkeep);
        end
      end
      if (gcm_iesp_tvalid && dec_pt_tready) begin
        if (gcm_iesp_tlast) begin
          assert (in_out_bytes + keep_bytes(
              gcm_iesp_tkeep
          ) == ESP_OVERHEAD + in_len[in_out_rd[SHADOW_W-1:0]])
          else $error("inbound output packet length does not match its job");
          in_out_bytes <= '0;
          in_out_rd <= in_out_rd + 1;
        end else begin
          in_out_bytes <= in_out_bytes + keep_bytes(gcm_iesp_tkeep);
        end
      end
    end
  end

  // H requests, one outstanding
  logic h_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_pending <= 1'b0;
    end else begin
      if (gcm_h_done) begin
        assert (h_pending)
        else $error("H result without a request");
      end
      if (sad_h_valid && gcm_h_ready) begin
        assert (!h_pending || gcm_h_done)
        else $error("second H request while one is outstanding");
        h_pending <= 1'b1;
      end else if (gcm_h_done) begin
        h_pending <= 1'b0;
      end
    end
  end

  // Keystream retirement, the properties of the formal proof
  // Occupancy follows the allocation count, a nonempty queue shows its
  // oldest slot, the head is valid exactly when that slot is written, and a
  // retired block carries the value its lane wrote.
  logic [AL_BLOCK_W-1:0] out_value[SLOTS];
  logic [AL_BLOCK_W-1:0] in_value [SLOTS];

  always @(posedge clk) begin
    if (gcm_oksq_wr_a_valid) out_value[gcm_res128_tag[SLOT_W-1:0]] <= gcm_res128_data;
    if (gcm_oksq_wr_b_valid) out_value[gcm_res256_tag[SLOT_W-1:0]] <= gcm_res256_data;
    if (gcm_iksq_wr_a_valid) in_value[gcm_res128_tag[SLOT_W-1:0]] <= gcm_res128_data;
    if (gcm_iksq_wr_b_valid) in_value[gcm_res256_tag[SLOT_W-1:0]] <= gcm_res256_data;
  end

  wire out_head_oldest = out_allocated[gcm_oksq_head_slot] &&
      (out_number[gcm_oksq_head_slot] == out_retire_count);
  wire in_head_oldest = in_allocated[gcm_iksq_head_slot] &&
      (in_number[gcm_iksq_head_slot] == in_retire_count);

  a_oksq_occupancy :
  assert property (@(posedge clk) disable iff (!active)
      gcm_oksq_level == (SLOT_W + 1)'(out_issue_count - out_retire_count));

  a_iksq_occupancy :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iksq_level == (SLOT_W + 1)'(in_issue_count - in_retire_count));

  a_oksq_alloc_unused :
  assert property (@(posedge clk) disable iff (!active)
      gcm_oksq_alloc |-> !out_allocated[gcm_oksq_alloc_slot]);

  a_iksq_alloc_unused :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iksq_alloc |-> !in_allocated[gcm_iksq_alloc_slot]);

  a_oksq_head_order :
  assert property (@(posedge clk) disable iff (!active) gcm_oksq_level != '0 |-> out_head_oldest);

  a_iksq_head_order :
  assert property (@(posedge clk) disable iff (!active) gcm_iksq_level != '0 |-> in_head_oldest);

  a_oksq_head_filled :
  assert property (@(posedge clk) disable iff (!active)
      gcm_oksq_head_valid == ((gcm_oksq_level != '0) && out_written[gcm_oksq_head_slot]));

  a_iksq_head_filled :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iksq_head_valid == ((gcm_iksq_level != '0) && in_written[gcm_iksq_head_slot]));

  a_oksq_value :
  assert property (@(posedge clk) disable iff (!active)
      gcm_oksq_retire |-> gcm_oksq_head_data == out_value[gcm_oksq_head_slot]);

  a_iksq_value :
  assert property (@(posedge clk) disable iff (!active)
      gcm_iksq_retire |-> gcm_iksq_head_data == in_value[gcm_iksq_head_slot]);

endmodule

bind al_gcm al_gcm_chk #(.LANES(LANES)) u_al_gcm_chk (.*);
