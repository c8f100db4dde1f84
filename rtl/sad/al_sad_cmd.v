// SA commands, H requests and the memory initialization walk
//
// After reset we walk all 256 rows once and clear the mode words, sequence
// and Identification counters, replay state and SPI table, answering any
// command with BUSY meanwhile. An install first gets H from al_gcm while
// traffic still runs. Every command then holds off new requests of its
// direction, waits for the ones in flight to finish, reads what it needs,
// decides, and writes through the maintenance ports, so a fetch, lookup or
// commit sees the SA wholly before or after it. A refused command has
// written nothing when it reports.
module al_sad_cmd (
    clk,
    rst_n,
    cmd_valid,
    cmd_op,
    cmd_dir,
    cmd_index,
    cmd_key,
    cmd_salt,
    cmd_spi,
    cmd_src,
    cmd_dst,
    cmd_mode,
    cmd_seq,
    sad_cmd_done,
    sad_cmd_status,
    sad_init_done,
    sad_h_valid,
    sad_h_key,
    sad_h_aes256,
    gcm_h_ready,
    gcm_h_done,
    gcm_h_value,
    out_hold,
    in_hold,
    cmd_busy,
    out_busy,
    in_busy,
    out_valid_bits,
    in_valid_bits,
    mnt_row,
    mnt_word,
    mnt_we,
    mnt_orec_cs,
    mnt_omode_cs,
    mnt_seq_cs,
    mnt_ident_cs,
    mnt_oclear,
    mnt_irec_cs,
    mnt_imode_cs,
    mnt_top_cs,
    mnt_window_cs,
    mnt_rec_wdata,
    mnt_mode_wdata,
    mnt_seq_wdata,
    mnt_window_wdata,
    mnt_spi_cs,
    mnt_spi_op,
    mnt_spi_addr,
    mnt_spi_way,
    out_mode_rdata,
    in_mode_rdata,
    in_rec_spi,
    spi_sum_count,
    spi_sum_dup,
    spi_sum_self,
    spi_sum_self_way
);

  // Shared constants, only a few are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "al_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIELD_W = 32;
  localparam WORD_W = 64;
  localparam WORD_SEL_W = 3;
  localparam SPI_WORD = 3'd6;
  localparam MODE_ROW_W = 48;
  localparam MODE_GEN_LSB = AL_MODE_W;
  localparam MODE_USED_W = AL_MODE_W + AL_GEN_W;
  localparam HALF_KEY_W = AL_KEY_W / 2;
  localparam BUCKET_AW = 8;
  localparam WAY_SEL_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] WAYS = 3'd4;
  localparam [AL_MODE_DF_W-1:0] DF_REFUSED = 2'd3;
  localparam [AL_MODE_W-1:0] MODE_UPDATE_MASK = (32'd1 << AL_MODE_PREFRAG) |
      (32'd3 << AL_MODE_DF_LSB) | (32'hFF << AL_MODE_TTL_LSB) | (32'h3FFF << AL_MODE_MTU_LSB);

  // SPI table operations, as in al_sad_spi
  localparam SPI_OP_W = 2;
  localparam SPI_OP_READ = 2'd0;
  localparam SPI_OP_ZERO = 2'd1;
  localparam SPI_OP_CLEAR = 2'd2;
  localparam SPI_OP_INSERT = 2'd3;

  // Command states
  localparam STATE_W = 3;
  localparam S_INIT = 3'd0;
  localparam S_IDLE = 3'd1;
  localparam S_HREQ = 3'd2;
  localparam S_HWAIT = 3'd3;
  localparam S_DRAIN = 3'd4;
  localparam S_READ = 3'd5;
  localparam S_DECIDE = 3'd6;
  localparam S_WRITE = 3'd7;

  // Read steps
  localparam STEP_W = 3;
  localparam RD_FIRST = 3'd0;
  localparam RD_SECOND = 3'd1;
  localparam RD_OLD_SPI = 3'd2;
  localparam RD_OLD_FIRST = 3'd3;
  localparam RD_OLD_SECOND = 3'd4;
  localparam RD_LAST_TABLE = 3'd5;
  localparam RD_LAST_PLAIN = 3'd1;

  // Write steps
  localparam WR_STATE = 3'd0;
  localparam WR_CLEAR = 3'd1;
  localparam WR_TARGET = 3'd2;
  localparam WR_INSERT = 3'd3;
  localparam WR_LAST_INSTALL = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire cmd_valid;
  input wire [AL_CMD_OP_W-1:0] cmd_op;
  input wire cmd_dir;
  input wire [AL_SA_W-1:0] cmd_index;
  input wire [AL_KEY_W-1:0] cmd_key;
  input wire [FIELD_W-1:0] cmd_salt;
  input wire [FIELD_W-1:0] cmd_spi;
  input wire [FIELD_W-1:0] cmd_src;
  input wire [FIELD_W-1:0] cmd_dst;
  input wire [AL_MODE_W-1:0] cmd_mode;
  input wire [AL_SEQ_W-1:0] cmd_seq;
  output wire sad_cmd_done;
  output wire [AL_CMDST_W-1:0] sad_cmd_status;
  output wire sad_init_done;
  output wire sad_h_valid;
  output wire [AL_KEY_W-1:0] sad_h_key;
  output wire sad_h_aes256;
  input wire gcm_h_ready;
  input wire gcm_h_done;
  input wire [AL_BLOCK_W-1:0] gcm_h_value;
  output wire out_hold;
  output wire in_hold;
  output wire cmd_busy;
  input wire out_busy;
  input wire in_busy;
  output wire [AL_NUM_SA-1:0] out_valid_bits;
  output wire [AL_NUM_SA-1:0] in_valid_bits;
  output wire [AL_SA_W-1:0] mnt_row;
  output wire [WORD_SEL_W-1:0] mnt_word;
  output wire mnt_we;
  output wire mnt_orec_cs;
  output wire mnt_omode_cs;
  output wire mnt_seq_cs;
  output wire mnt_ident_cs;
  output wire mnt_oclear;
  output wire mnt_irec_cs;
  output wire mnt_imode_cs;
  output wire mnt_top_cs;
  output wire mnt_window_cs;
  output reg [WORD_W-1:0] mnt_rec_wdata;
  output wire [MODE_ROW_W-1:0] mnt_mode_wdata;
  output wire [AL_SEQ_W-1:0] mnt_seq_wdata;
  output wire [AL_REPLAY_WIN-1:0] mnt_window_wdata;
  output reg mnt_spi_cs;
  output reg [SPI_OP_W-1:0] mnt_spi_op;
  output reg [BUCKET_AW-1:0] mnt_spi_addr;
  output wire [WAY_SEL_W-1:0] mnt_spi_way;
  input wire [MODE_USED_W-1:0] out_mode_rdata;
  input wire [MODE_USED_W-1:0] in_mode_rdata;
  input wire [FIELD_W-1:0] in_rec_spi;
  input wire [COUNT_W-1:0] spi_sum_count;
  input wire spi_sum_dup;
  input wire spi_sum_self;
  input wire [WAY_SEL_W-1:0] spi_sum_self_way;

  reg [STATE_W-1:0] state_q;
  reg init_last_q;
  reg [STEP_W-1:0] step_q;
  reg [AL_SA_W-1:0] walk_q;
  reg done_q;
  reg [AL_CMDST_W-1:0] status_q;
  reg [AL_BLOCK_W-1:0] h_q;
  reg [AL_MODE_W-1:0] old_mode_q;
  reg [AL_GEN_W-1:0] old_gen_q;
  reg [FIELD_W-1:0] old_spi_q;
  reg dup_q;
  reg [COUNT_W-1:0] count_first_q;
  reg [COUNT_W-1:0] count_second_q;
  reg loc_found_q;
  reg [BUCKET_AW-1:0] loc_addr_q;
  reg [WAY_SEL_W-1:0] loc_way_q;
  reg target_second_q;
  reg [AL_NUM_SA-1:0] out_valid_q;
  reg [AL_NUM_SA-1:0] in_valid_q;

  wire inbound;
  wire op_install;
  wire op_mode;
  wire op_delete;
  wire [AL_MODE_MTU_W-1:0] mtu;
  wire [AL_MODE_DF_W-1:0] df_policy;
  wire arg_bad;
  wire sa_valid;
  wire use_table;
  wire [AL_KEY_W-1:0] key_used;
  wire [BUCKET_AW-1:0] new_first;
  wire [BUCKET_AW-1:0] new_second;
  wire [BUCKET_AW-1:0] old_first;
  wire [BUCKET_AW-1:0] old_second;
  wire [MODE_USED_W-1:0] mode_rdata;
  wire [STEP_W-1:0] read_last;
  wire [STEP_W-1:0] write_last;
  wire quiesce;
  wire reading;
  wire writing;
  wire write_done;
  wire [COUNT_W-1:0] count_first_free;
  wire [COUNT_W-1:0] count_second_free;
  wire table_full;
  reg [AL_CMDST_W-1:0] decision;
  wire [AL_MODE_W-1:0] mode_written;
  wire [AL_GEN_W-1:0] gen_written;

  // Command decode
  assign inbound = (cmd_dir == AL_DIR_IN);
  assign op_install = (cmd_op == AL_CMD_INSTALL);
  assign op_mode = (cmd_op == AL_CMD_MODE);
  assign op_delete = (cmd_op == AL_CMD_DELETE);
  assign mtu = cmd_mode[AL_MODE_MTU_LSB+:AL_MODE_MTU_W];
  assign df_policy = cmd_mode[AL_MODE_DF_LSB+:AL_MODE_DF_W];
  assign arg_bad = (cmd_op == AL_CMD_NONE) || ((op_install || op_mode) &&
      ((mtu < AL_MTU_MIN[AL_MODE_MTU_W-1:0]) || (mtu > AL_MTU_MAX[AL_MODE_MTU_W-1:0]) ||
       (df_policy == DF_REFUSED)));
  assign sa_valid = inbound ? in_valid_q[cmd_index] : out_valid_q[cmd_index];
  assign use_table = inbound && (op_install || op_delete);
  assign key_used = cmd_mode[AL_MODE_AES256] ? cmd_key :
      {cmd_key[AL_KEY_W-1-:HALF_KEY_W], {HALF_KEY_W{1'b0}}};
  assign mode_rdata = inbound ? in_mode_rdata : out_mode_rdata;
  assign read_last = use_table ? RD_LAST_TABLE : RD_LAST_PLAIN;
  assign write_last = op_install ? WR_LAST_INSTALL : ((use_table && op_delete) ? WR_CLEAR : WR_STATE);

  al_sad_hash u_hash_new (
      .hash_spi   (cmd_spi),
      .hash_first (new_first),
      .hash_second(new_second)
  );

  al_sad_hash u_hash_old (
      .hash_spi   (old_spi_q),
      .hash_first (old_first),
      .hash_second(old_second)
  );

  assign quiesce = (state_q == S_DRAIN) || (state_q == S_READ) || (state_q == S_DECIDE) ||
      (state_q == S_WRITE);
  assign reading = (state_q == S_READ);
  assign writing = (state_q == S_WRITE);
  assign write_done = writing && (step_q == write_last);
  assign out_hold = (state_q == S_INIT) || (quiesce && !inbound);
  assign in_hold = (state_q == S_INIT) || (quiesce && inbound);

  // The install's own old entry frees a way if it sits in a new bucket
  assign count_first_free = count_first_q -
      {{(COUNT_W - 1) {1'b0}}, (loc_found_q && (loc_addr_q == new_first))};
  assign count_second_free = count_second_q -
      {{(COUNT_W - 1) {1'b0}}, (loc_found_q && (loc_addr_q == new_second))};
  assign table_full = (count_first_free == WAYS) && (count_second_free == WAYS);

  always @(*) begin
    if (use_table && op_install && dup_q) begin
      decision = AL_CMDST_DUP_SPI;
    end else if (use_table && op_install && table_full) begin
      decision = AL_CMDST_TABLE_FULL;
    end else begin
      decision = AL_CMDST_OK;
    end
  end

  // The command pulse is registered at the al_sad boundary, so a command
  // seen in the first idle cycle was sent during the walk and is still BUSY.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_last_q <= 1'b1;
    end else begin
      init_last_q <= (state_q == S_INIT);
    end
  end

  // Command sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_INIT;
      step_q <= {STEP_W{1'b0}};
      walk_q <= {AL_SA_W{1'b0}};
      done_q <= 1'b0;
      status_q <= AL_CMDST_OK;
      target_second_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        S_INIT: begin
          walk_q <= walk_q + 1'b1;
          if (walk_q == {AL_SA_W{1'b1}}) begin
            state_q <= S_IDLE;
          end
          if (cmd_valid) begin
            done_q   <= 1'b1;
            status_q <= AL_CMDST_BUSY;
          end
        end
        S_IDLE: begin
          if (cmd_valid) begin
            if (init_last_q) begin
              done_q   <= 1'b1;
              status_q <= AL_CMDST_BUSY;
            end else if (arg_bad) begin
              done_q   <= 1'b1;
              status_q <= AL_CMDST_BAD_ARG;
            end else if (!op_install && !sa_valid) begin
              done_q   <= 1'b1;
              status_q <= AL_CMDST_NOT_VALID;
            end else if (op_install) begin
              state_q <= S_HREQ;
            end else begin
              state_q <= S_DRAIN;
            end
          end
        end
        S_HREQ: begin
          if (gcm_h_ready) begin
            state_q <= S_HWAIT;
          end
        end
        S_HWAIT: begin
          if (gcm_h_done) begin
            state_q <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!(inbound ? in_busy : out_busy)) begin
            state_q <= S_READ;
            step_q  <= {STEP_W{1'b0}};
          end
        end
        S_READ: begin
          step_q <= step_q + 1'b1;
          if (step_q == read_last) begin
            state_q <= S_DECIDE;
          end
        end
        S_DECIDE: begin
          step_q <= {STEP_W{1'b0}};
          target_second_q <= (count_second_free < count_first_free);
          if (decision == AL_CMDST_OK) begin
            state_q <= S_WRITE;
          end else begin
            state_q  <= S_IDLE;
            done_q   <= 1'b1;
            status_q <= decision;
          end
        end
        default: begin
          step_q <= step_q + 1'b1;
          if (write_done) begin
            state_q  <= S_IDLE;
            done_q   <= 1'b1;
            status_q <= AL_CMDST_OK;
          end
        end
      endcase
    end
  end

  assign cmd_busy = (state_q != S_IDLE) || done_q;
  assign sad_cmd_done = done_q;
  assign sad_cmd_status = status_q;
  assign sad_init_done = (state_q != S_INIT);

  // H request
  assign sad_h_valid = (state_q == S_HREQ);
  assign sad_h_key = key_used;
  assign sad_h_aes256 = cmd_mode[AL_MODE_AES256];

  always @(posedge clk) begin
    if ((state_q == S_HWAIT) && gcm_h_done) begin
      h_q <= gcm_h_value;
    end
  end

  // Captures of the read steps
  always @(posedge clk) begin
    if (reading && (step_q == RD_SECOND)) begin
      old_mode_q <= mode_rdata[AL_MODE_W-1:0];
      old_gen_q <= mode_rdata[MODE_GEN_LSB+:AL_GEN_W];
      dup_q <= spi_sum_dup;
      count_first_q <= spi_sum_count;
    end
    if (reading && (step_q == RD_OLD_SPI)) begin
      old_spi_q <= in_rec_spi;
      dup_q <= dup_q || spi_sum_dup;
      count_second_q <= spi_sum_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_found_q <= 1'b0;
    end else if (reading && (step_q == RD_FIRST)) begin
      loc_found_q <= 1'b0;
    end else if (reading && ((step_q == RD_OLD_SECOND) || (step_q == RD_LAST_TABLE)) &&
                 sa_valid && spi_sum_self) begin
      loc_found_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (reading && (step_q == RD_OLD_SECOND)) begin
      loc_addr_q <= old_first;
      loc_way_q  <= spi_sum_self_way;
    end
    if (reading && (step_q == RD_LAST_TABLE) && spi_sum_self) begin
      loc_addr_q <= old_second;
      loc_way_q  <= spi_sum_self_way;
    end
  end

  // Valid bits, which a reset clears for every SA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= {AL_NUM_SA{1'b0}};
      in_valid_q  <= {AL_NUM_SA{1'b0}};
    end else if (write_done && !op_mode) begin
      if (inbound) begin
        in_valid_q[cmd_index] <= op_install;
      end else begin
        out_valid_q[cmd_index] <= op_install;
      end
    end
  end

  assign out_valid_bits = out_valid_q;
  assign in_valid_bits = in_valid_q;

  // Row RAM maintenance
  assign mnt_row = (state_q == S_INIT) ? walk_q : cmd_index;
  assign mnt_word = reading ? SPI_WORD : step_q;
  assign mnt_we = !reading;

  assign mnt_orec_cs = writing && op_install && !inbound;
  assign mnt_irec_cs = (writing && op_install && inbound) ||
      (reading && use_table && (step_q == RD_FIRST));
  assign mnt_omode_cs = (state_q == S_INIT) ||
      (!inbound && ((reading && (step_q == RD_FIRST)) || (writing && (step_q == WR_STATE) && !op_delete)));
  assign mnt_imode_cs = (state_q == S_INIT) ||
      (inbound && ((reading && (step_q == RD_FIRST)) || (writing && (step_q == WR_STATE) && !op_delete)));
  assign mnt_seq_cs = (state_q == S_INIT) || (writing && (step_q == WR_STATE) && op_install && !inbound);
  assign mnt_ident_cs = mnt_seq_cs;
  assign mnt_top_cs = (state_q == S_INIT) || (writing && (step_q == WR_STATE) && op_install && inbound);
  assign mnt_window_cs = mnt_top_cs;
  assign mnt_oclear = write_done && op_install && !inbound;

  always @(*) begin
    case (step_q)
      3'd0: mnt_rec_wdata = key_used[AL_KEY_W-1-:WORD_W];
      3'd1: mnt_rec_wdata = key_used[AL_KEY_W-1-WORD_W-:WORD_W];
      3'd2: mnt_rec_wdata = key_used[AL_KEY_W-1-2*WORD_W-:WORD_W];
      3'd3: mnt_rec_wdata = key_used[WORD_W-1:0];
      3'd4: mnt_rec_wdata = h_q[AL_BLOCK_W-1-:WORD_W];
      3'd5: mnt_rec_wdata = h_q[WORD_W-1:0];
      3'd6: mnt_rec_wdata = {cmd_salt, cmd_spi};
      default: mnt_rec_wdata = {cmd_src, cmd_dst};
    endcase
  end

  // An install bumps the generation, a mode update keeps it
  assign mode_written = op_install ? cmd_mode :
      ((old_mode_q & ~MODE_UPDATE_MASK) | (cmd_mode & MODE_UPDATE_MASK));
  assign gen_written = op_install ? old_gen_q + 1'b1 : old_gen_q;
  assign mnt_mode_wdata = (state_q == S_INIT) ? {MODE_ROW_W{1'b0}} :
      {{(MODE_ROW_W - MODE_USED_W) {1'b0}}, gen_written, mode_written};
  assign mnt_seq_wdata = (state_q == S_INIT) ? {AL_SEQ_W{1'b0}} : cmd_seq;
  assign mnt_window_wdata = (state_q == S_INIT) ? {AL_REPLAY_WIN{1'b0}} :
      ({{(AL_REPLAY_WIN - 1) {1'b0}}, 1'b1} << cmd_seq[AL_SA_W-1:0]);

  // SPI table maintenance
  always @(*) begin
    mnt_spi_cs   = 1'b0;
    mnt_spi_op   = SPI_OP_READ;
    mnt_spi_addr = cmd_index;
    if (state_q == S_INIT) begin
      mnt_spi_cs   = 1'b1;
      mnt_spi_op   = SPI_OP_ZERO;
      mnt_spi_addr = walk_q;
    end else if (reading && use_table) begin
      case (step_q)
        RD_FIRST: begin
          mnt_spi_cs   = op_install;
          mnt_spi_addr = new_first;
        end
        RD_SECOND: begin
          mnt_spi_cs   = op_install;
          mnt_spi_addr = new_second;
        end
        RD_OLD_FIRST: begin
          mnt_spi_cs   = sa_valid;
          mnt_spi_addr = old_first;
        end
        RD_OLD_SECOND: begin
          mnt_spi_cs   = sa_valid;
          mnt_spi_addr = old_second;
        end
        default: mnt_spi_cs = 1'b0;
      endcase
    end else if (writing && use_table) begin
      case (step_q)
        WR_STATE: begin
          mnt_spi_cs   = loc_found_q;
          mnt_spi_addr = loc_addr_q;
        end
        WR_CLEAR: begin
          mnt_spi_cs   = loc_found_q;
          mnt_spi_op   = SPI_OP_CLEAR;
          mnt_spi_addr = loc_addr_q;
        end
        WR_TARGET: begin
          mnt_spi_cs   = op_install;
          mnt_spi_addr = target_second_q ? new_second : new_first;
        end
        WR_INSERT: begin
          mnt_spi_cs   = op_install;
          mnt_spi_op   = SPI_OP_INSERT;
          mnt_spi_addr = target_second_q ? new_second : new_first;
        end
        default: mnt_spi_cs = 1'b0;
      endcase
    end
  end

  assign mnt_spi_way = loc_way_q;

endmodule
