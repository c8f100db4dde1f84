// Command engine of al_pcl_csr, one command at a time
//
// Each command becomes a short run of tokens for the issue stage. Reads and
// the exact INSERT and DELETE wait for the return of their first token, and
// INSERT and DELETE then write the entries the probe picked. CLEAR, and the
// init pass that runs the same sequence after every reset, walk level 0,
// the ADDR_SEL token and then every exact row from a counter.
module al_pcl_cmd (
    clk,
    rst_n,
    csr_clk_en,
    csr_tick,
    csr_cmd_start,
    csr_cmd_code,
    csr_cmd_addr_sel,
    csr_key,
    csr_loc,
    csr_data,
    csr_tok_valid,
    csr_tok_kind,
    csr_tok_loc,
    csr_tok_data,
    iss_tok_ready,
    exa_ret_valid,
    exa_ret_match,
    exa_ret_free,
    exa_ret_row0,
    exa_ret_row1,
    exa_ret_entry,
    tri_ret_valid,
    tri_ret_entry,
    rul_ret_valid,
    rul_ret_word,
    cmd_legal,
    cmd_init,
    cmd_busy,
    cmd_done,
    cmd_result,
    cmd_key_load,
    cmd_key_value,
    cmd_data_load,
    cmd_data_value
);

  `include "al_pcl_defs.vh"

  localparam SLOTS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam COUNT_W = PCL_EXACT_ROW_W;
  localparam [COUNT_W-1:0] LAST_L0_ENTRY = PCL_TRIE_L0_ENTRIES - 1;
  localparam integer ROWS_LAST = PCL_EXACT_ROWS - 1;
  localparam [COUNT_W-1:0] LAST_ROW = ROWS_LAST[COUNT_W-1:0];
  localparam [PCL_TRIE_INDEX_W-1:0] MAX_ROW = PCL_EXACT_ROWS - 1;
  localparam [PCL_TRIE_INDEX_W-1:0] MAX_L0_ENTRY = PCL_TRIE_L0_ENTRIES - 1;
  localparam [PCL_TRIE_INDEX_W-1:0] MAX_RULE = PCL_RULES - 1;
  localparam [PCL_TRIE_LEVEL_W-1:0] LAST_LEVEL = PCL_TRIE_LEVELS - 1;
  localparam TRIE_CHILD_W = PCL_TENT_CHILD_VALID - PCL_TENT_CHILD_LSB;

  // DATA register layouts
  localparam DATA_W = PCL_APB_DATA_W;
  localparam DATA_XVALID = 31;
  localparam DATA_RULE_VALID = 15;
  localparam DATA_CHILD_LSB = 16;
  localparam DATA_CHILD_VALID = 31;

  // Engine phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_TRIE = 3'd1;
  localparam [PHASE_W-1:0] PHASE_SELECT = 3'd2;
  localparam [PHASE_W-1:0] PHASE_EXACT = 3'd3;
  localparam [PHASE_W-1:0] PHASE_SEND = 3'd4;
  localparam [PHASE_W-1:0] PHASE_WAIT = 3'd5;
  localparam [PHASE_W-1:0] PHASE_UPDATE = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire csr_clk_en;
  input wire csr_tick;
  input wire csr_cmd_start;
  input wire [PCL_CMD_CODE_W-1:0] csr_cmd_code;
  input wire csr_cmd_addr_sel;
  input wire [PCL_KEY_W-1:0] csr_key;
  input wire [PCL_LOC_W-1:0] csr_loc;
  input wire [DATA_W-1:0] csr_data;
  output wire csr_tok_valid;
  output reg [PCL_KIND_W-1:0] csr_tok_kind;
  output reg [PCL_LOC_W-1:0] csr_tok_loc;
  output reg [PCL_TOK_DATA_W-1:0] csr_tok_data;
  input wire iss_tok_ready;
  input wire exa_ret_valid;
  input wire [SLOTS-1:0] exa_ret_match;
  input wire [SLOTS-1:0] exa_ret_free;
  input wire [PCL_EXACT_ROW_W-1:0] exa_ret_row0;
  input wire [PCL_EXACT_ROW_W-1:0] exa_ret_row1;
  input wire [PCL_EXACT_ENTRY_W-1:0] exa_ret_entry;
  input wire tri_ret_valid;
  input wire [PCL_TRIE_ENTRY_W-1:0] tri_ret_entry;
  input wire rul_ret_valid;
  input wire [PCL_RULE_W-1:0] rul_ret_word;
  output reg cmd_legal;
  output wire cmd_init;
  output wire cmd_busy;
  output reg cmd_done;
  output reg [PCL_RESULT_W-1:0] cmd_result;
  output wire cmd_key_load;
  output wire [PCL_KEY_W-1:0] cmd_key_value;
  output wire cmd_data_load;
  output reg [DATA_W-1:0] cmd_data_value;

  reg [PHASE_W-1:0] phase_q;
  reg [COUNT_W-1:0] count_q;
  reg [PCL_CMD_CODE_W-1:0] code_q;
  reg clear_sel_q;
  reg init_q;
  reg busy_q;
  reg [SLOTS-1:0] mask_q;
  reg [PCL_EXACT_ROW_W-1:0] row0_q;
  reg [PCL_EXACT_ROW_W-1:0] row1_q;
  reg [PCL_RESULT_W-1:0] result_q;

  // Staging fields
  wire [PCL_TRIE_INDEX_W-1:0] loc_index = csr_loc[PCL_LOC_INDEX_LSB+:PCL_TRIE_INDEX_W];
  wire [PCL_TRIE_LEVEL_W-1:0] loc_level = csr_loc[PCL_LOC_LEVEL_LSB+:PCL_TRIE_LEVEL_W];
  wire [PCL_RULE_IDX_W-1:0] data_rule = csr_data[PCL_RULE_IDX_W-1:0];
  wire [PCL_RULE_W-1:0] data_word = csr_data & PCL_RULE_MASK;
  wire [PCL_TRIE_ENTRY_W-1:0] data_trie = {
    csr_data[DATA_CHILD_VALID],
    csr_data[DATA_CHILD_LSB+:TRIE_CHILD_W],
    csr_data[DATA_RULE_VALID],
    data_rule
  };
  wire is_insert = (code_q == PCL_CMD_XINSERT);

  // Range checks of a CMD write in its setup phase
  wire row_ok = (loc_index <= MAX_ROW);
  wire level_ok = (loc_level <= LAST_LEVEL) && ((loc_level != 0) || (loc_index <= MAX_L0_ENTRY));
  wire child_ok = !((loc_level == LAST_LEVEL) && csr_data[DATA_CHILD_VALID]);
  wire rule_ok = (loc_index <= MAX_RULE);

  always @(*) begin
    case (csr_cmd_code)
      PCL_CMD_XINSERT, PCL_CMD_XDELETE, PCL_CMD_CLEAR, PCL_CMD_CONFIG: cmd_legal = 1'b1;
      PCL_CMD_XREAD, PCL_CMD_XWRITE: cmd_legal = row_ok;
      PCL_CMD_TREAD: cmd_legal = level_ok;
      PCL_CMD_TWRITE: cmd_legal = level_ok && child_ok;
      PCL_CMD_RREAD, PCL_CMD_RWRITE: cmd_legal = rule_ok;
      default: cmd_legal = 1'b0;
    endcase
  end

  // Entry picked for the next probe write, bank in bit 1 and way in bit 0
  reg [1:0] slot;

  always @(*) begin
    casez (mask_q)
      4'b???1: slot = 2'd0;
      4'b??10: slot = 2'd1;
      4'b?100: slot = 2'd2;
      default: slot = 2'd3;
    endcase
  end

  wire [PCL_EXACT_ROW_W-1:0] slot_row = slot[1] ? row1_q : row0_q;
  wire [SLOTS-1:0] mask_rest = mask_q & (mask_q - 1'b1);

  // Token of the current phase
  reg tok_pending;

  always @(*) begin
    tok_pending  = 1'b1;
    csr_tok_kind = PCL_KIND_NONE;
    csr_tok_loc  = {PCL_LOC_W{1'b0}};
    csr_tok_data = {PCL_TOK_DATA_W{1'b0}};
    case (phase_q)
      PHASE_TRIE: begin
        csr_tok_kind = PCL_KIND_TWRITE;
        csr_tok_loc[PCL_LOC_INDEX_LSB+:COUNT_W] = count_q;
      end
      PHASE_SELECT: begin
        csr_tok_kind = PCL_KIND_ADDR_SEL;
        csr_tok_data[0] = clear_sel_q;
      end
      PHASE_EXACT: begin
        csr_tok_kind = PCL_KIND_XCLEAR;
        csr_tok_loc[PCL_LOC_INDEX_LSB+:COUNT_W] = count_q;
      end
      PHASE_SEND: begin
        csr_tok_loc = csr_loc;
        case (code_q)
          PCL_CMD_XINSERT, PCL_CMD_XDELETE: begin
            csr_tok_kind = PCL_KIND_XPROBE;
            csr_tok_data[PCL_XENT_KEY_LSB+:PCL_KEY_W] = csr_key;
          end
          PCL_CMD_XREAD: csr_tok_kind = PCL_KIND_XREAD;
          PCL_CMD_XWRITE: begin
            csr_tok_kind = PCL_KIND_XWRITE;
            csr_tok_data[PCL_XENT_VALID] = csr_data[DATA_XVALID];
            csr_tok_data[PCL_XENT_KEY_LSB+:PCL_KEY_W] = csr_key;
            csr_tok_data[PCL_XENT_RULE_LSB+:PCL_RULE_IDX_W] = data_rule;
          end
          PCL_CMD_TREAD: csr_tok_kind = PCL_KIND_TREAD;
          PCL_CMD_TWRITE: begin
            csr_tok_kind = PCL_KIND_TWRITE;
            csr_tok_data[PCL_TRIE_ENTRY_W-1:0] = data_trie;
          end
          PCL_CMD_RREAD: csr_tok_kind = PCL_KIND_RREAD;
          PCL_CMD_RWRITE: begin
            csr_tok_kind = PCL_KIND_RWRITE;
            csr_tok_data[PCL_RULE_W-1:0] = data_word;
          end
          default: begin
            csr_tok_kind = PCL_KIND_DEFAULT;
            csr_tok_data[PCL_RULE_W-1:0] = data_word;
          end
        endcase
      end
      PHASE_UPDATE: begin
        csr_tok_kind = PCL_KIND_XWRITE;
        csr_tok_loc[PCL_LOC_BANK] = slot[1];
        csr_tok_loc[PCL_LOC_WAY] = slot[0];
        csr_tok_loc[PCL_LOC_INDEX_LSB+:PCL_EXACT_ROW_W] = slot_row;
        csr_tok_data[PCL_XENT_VALID] = is_insert;
        csr_tok_data[PCL_XENT_KEY_LSB+:PCL_KEY_W] = csr_key;
        csr_tok_data[PCL_XENT_RULE_LSB+:PCL_RULE_IDX_W] = is_insert ? data_rule :
            {PCL_RULE_IDX_W{1'b0}};
      end
      default: tok_pending = 1'b0;
    endcase
  end

  // A token counts only in a cycle in which the datapath clock runs
  assign csr_tok_valid = tok_pending && csr_clk_en;
  wire taken = csr_tok_valid && iss_tok_ready;

  // Returns, fresh only after a datapath edge
  wire waiting = (phase_q == PHASE_WAIT);
  wire exa_back = waiting && csr_tick && exa_ret_valid;
  wire tri_back = waiting && csr_tick && tri_ret_valid;
  wire rul_back = waiting && csr_tick && rul_ret_valid;

  // Probe outcome
  wire [SLOTS-1:0] free_first = exa_ret_free & (~exa_ret_free + 1'b1);
  wire any_match = |exa_ret_match;
  reg [SLOTS-1:0] probe_mask;
  reg [PCL_RESULT_W-1:0] probe_result;

  always @(*) begin
    if (code_q == PCL_CMD_XDELETE) begin
      probe_mask   = exa_ret_match;
      probe_result = any_match ? PCL_RESULT_DELETED : PCL_RESULT_NOT_FOUND;
    end else if (any_match) begin
      probe_mask   = exa_ret_match;
      probe_result = PCL_RESULT_UPDATED;
    end else begin
      probe_mask   = free_first;
      probe_result = (|exa_ret_free) ? PCL_RESULT_INSERTED : PCL_RESULT_FULL;
    end
  end

  // Read results into the staging registers
  assign cmd_key_value = exa_ret_entry[PCL_XENT_KEY_LSB+:PCL_KEY_W];
  assign cmd_key_load = exa_back && (code_q == PCL_CMD_XREAD);
  assign cmd_data_load = (exa_back && (code_q == PCL_CMD_XREAD)) ||
      (tri_back && (code_q == PCL_CMD_TREAD)) || (rul_back && (code_q == PCL_CMD_RREAD));

  always @(*) begin
    cmd_data_value = {DATA_W{1'b0}};
    case (code_q)
      PCL_CMD_XREAD: begin
        cmd_data_value[DATA_XVALID] = exa_ret_entry[PCL_XENT_VALID];
        cmd_data_value[PCL_RULE_IDX_W-1:0] = exa_ret_entry[PCL_XENT_RULE_LSB+:PCL_RULE_IDX_W];
      end
      PCL_CMD_TREAD: begin
        cmd_data_value[DATA_CHILD_VALID] = tri_ret_entry[PCL_TENT_CHILD_VALID];
        cmd_data_value[DATA_CHILD_LSB+:TRIE_CHILD_W] = tri_ret_entry[PCL_TENT_CHILD_LSB+:TRIE_CHILD_W];
        cmd_data_value[DATA_RULE_VALID] = tri_ret_entry[PCL_TENT_RULE_VALID];
        cmd_data_value[PCL_RULE_IDX_W-1:0] = tri_ret_entry[PCL_TENT_RULE_LSB+:PCL_RULE_IDX_W];
      end
      default: cmd_data_value = rul_ret_word & PCL_RULE_MASK;
    endcase
  end

  // Completion
  wire last_clear = taken && (phase_q == PHASE_EXACT) && (count_q == LAST_ROW);
  wire probe_back = exa_back && ((code_q == PCL_CMD_XINSERT) || (code_q == PCL_CMD_XDELETE));

  always @(*) begin
    cmd_done   = 1'b0;
    cmd_result = PCL_RESULT_OK;
    case (phase_q)
      PHASE_EXACT: cmd_done = last_clear && !init_q;
      PHASE_SEND: begin
        case (code_q)
          PCL_CMD_XWRITE, PCL_CMD_TWRITE, PCL_CMD_RWRITE, PCL_CMD_CONFIG: cmd_done = taken;
          default: cmd_done = 1'b0;
        endcase
      end
      PHASE_WAIT: begin
        cmd_done = cmd_data_load || (probe_back && (probe_mask == {SLOTS{1'b0}}));
        if (probe_back) begin
          cmd_result = probe_result;
        end
      end
      PHASE_UPDATE: begin
        cmd_done   = taken && (mask_rest == {SLOTS{1'b0}});
        cmd_result = result_q;
      end
      default: cmd_done = 1'b0;
    endcase
  end

  // Phase sequence
  // The reset state is the first token of the init pass, so the pass needs
  // no start of its own.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_TRIE;
      count_q <= {COUNT_W{1'b0}};
      code_q <= PCL_CMD_CLEAR;
      clear_sel_q <= 1'b0;
      init_q <= 1'b1;
      busy_q <= 1'b0;
    end else begin
      if (csr_cmd_start) begin
        busy_q <= 1'b1;
        code_q <= csr_cmd_code;
        clear_sel_q <= csr_cmd_addr_sel;
        count_q <= {COUNT_W{1'b0}};
        phase_q <= (csr_cmd_code == PCL_CMD_CLEAR) ? PHASE_TRIE : PHASE_SEND;
      end else if (cmd_done) begin
        busy_q  <= 1'b0;
        phase_q <= PHASE_IDLE;
      end else begin
        case (phase_q)
          PHASE_TRIE: begin
            if (taken) begin
              count_q <= (count_q == LAST_L0_ENTRY) ? {COUNT_W{1'b0}} : count_q + 1'b1;
              phase_q <= (count_q == LAST_L0_ENTRY) ? PHASE_SELECT : PHASE_TRIE;
            end
          end
          PHASE_SELECT: begin
            if (taken) begin
              phase_q <= PHASE_EXACT;
            end
          end
          PHASE_EXACT: begin
            if (last_clear) begin
              init_q  <= 1'b0;
              phase_q <= PHASE_IDLE;
            end else if (taken) begin
              count_q <= count_q + 1'b1;
            end
          end
          PHASE_SEND: begin
            if (taken) begin
              phase_q <= PHASE_WAIT;
            end
          end
          PHASE_WAIT: begin
            if (probe_back) begin
              phase_q <= PHASE_UPDATE;
            end
          end
          default: phase_q <= phase_q;
        endcase
      end
    end
  end

  // Probe state, loaded with the return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q   <= {SLOTS{1'b0}};
      row0_q   <= {PCL_EXACT_ROW_W{1'b0}};
      row1_q   <= {PCL_EXACT_ROW_W{1'b0}};
      result_q <= PCL_RESULT_OK;
    end else if (probe_back) begin
      mask_q   <= probe_mask;
      row0_q   <= exa_ret_row0;
      row1_q   <= exa_ret_row1;
      result_q <= probe_result;
    end else if (taken && (phase_q == PHASE_UPDATE)) begin
      mask_q <= mask_rest;
    end
  end

  assign cmd_init = init_q;
  assign cmd_busy = busy_q;

endmodule
