// APB registers, counters, interrupt and datapath clock enable of al_pcl
//
// We decode every access in its setup phase and load pready, pslverr and
// prdata into flops there, so the access phase has no path from an input to
// an output and never waits. Writes land at the end of the access phase.
// The command engine lives in al_pcl_cmd, and everything that crosses into
// the gated datapath is qualified by csr_clk_en going in and csr_tick coming
// back.
module al_pcl_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    s_axis_tvalid,
    csr_clk_en,
    csr_run,
    csr_tok_valid,
    csr_tok_kind,
    csr_tok_loc,
    csr_tok_data,
    iss_tok_ready,
    iss_addr_sel,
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
    out_evt_valid,
    out_evt_malformed,
    out_evt_hit,
    out_evt_reason,
    out_evt_bytes,
    par_busy,
    fifo_busy,
    iss_busy,
    exa_busy,
    tri_busy,
    rul_busy,
    out_busy
);

  `include "al_pcl_defs.vh"

  localparam SLOTS = PCL_EXACT_BANKS * PCL_EXACT_WAYS;
  localparam DATA_W = PCL_APB_DATA_W;
  localparam COUNT_W = 64;
  localparam EVT_BYTES_W = 14;
  localparam WORD_LSB = 2;

  // Register block, sixteen words from 0x000
  localparam REG_INDEX_W = 4;
  localparam REG_REGION_LSB = WORD_LSB + REG_INDEX_W;
  localparam [REG_INDEX_W-1:0] IDX_ID = PCL_REG_ID[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_CMD = PCL_REG_CMD[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_STATUS = PCL_REG_STATUS[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_IRQ_STATUS = PCL_REG_IRQ_STATUS[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_IRQ_ENABLE = PCL_REG_IRQ_ENABLE[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_HYST = PCL_REG_HYST[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_DEFAULT_RULE = PCL_REG_DEFAULT_RULE[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_KEY0 = PCL_REG_KEY0[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_KEY1 = PCL_REG_KEY1[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_KEY2 = PCL_REG_KEY2[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_KEY3 = PCL_REG_KEY3[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_LOC = PCL_REG_LOC[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_DATA = PCL_REG_DATA[WORD_LSB+:REG_INDEX_W];

  // Counter block, low word at 0x100 + 8n and high word 4 above it
  localparam CNT_HIGH_BIT = 2;
  localparam CNT_INDEX_LSB = 3;
  localparam CNT_INDEX_W = 4;
  localparam CNT_REGION_LSB = CNT_INDEX_LSB + CNT_INDEX_W;
  localparam [PCL_APB_ADDR_W-1:CNT_REGION_LSB] CNT_REGION = PCL_REG_CNT_BASE[PCL_APB_ADDR_W-1:CNT_REGION_LSB];
  localparam [CNT_INDEX_W-1:0] LAST_COUNTER = PCL_COUNTERS - 1;

  // Register fields that are not in the shared constants
  localparam KEY3_W = PCL_PROTO_W + 1;
  localparam [DATA_W-1:0] DATA_MASK = 32'h87FF_FFFF;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PCL_APB_ADDR_W-1:0] paddr;
  input wire [DATA_W-1:0] pwdata;
  input wire [DATA_W/8-1:0] pstrb;
  output wire [DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire s_axis_tvalid;
  output wire csr_clk_en;
  output wire csr_run;
  output wire csr_tok_valid;
  output wire [PCL_KIND_W-1:0] csr_tok_kind;
  output wire [PCL_LOC_W-1:0] csr_tok_loc;
  output wire [PCL_TOK_DATA_W-1:0] csr_tok_data;
  input wire iss_tok_ready;
  input wire iss_addr_sel;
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
  input wire out_evt_valid;
  input wire out_evt_malformed;
  input wire [PCL_HIT_W-1:0] out_evt_hit;
  input wire [PCL_REASON_W-1:0] out_evt_reason;
  input wire [EVT_BYTES_W-1:0] out_evt_bytes;
  input wire par_busy;
  input wire fifo_busy;
  input wire iss_busy;
  input wire exa_busy;
  input wire tri_busy;
  input wire rul_busy;
  input wire out_busy;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every write is a whole word, and bits 1:0 of the address are ignored
  wire [DATA_W/8-1:0] unused_strb = pstrb;
  wire [WORD_LSB-1:0] unused_byte_addr = paddr[WORD_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Access flops
  reg pready_q;
  reg pslverr_q;
  reg [DATA_W-1:0] prdata_q;
  reg write_q;
  reg [REG_INDEX_W-1:0] write_index_q;

  // Registers
  reg [PCL_CMD_CODE_W-1:0] cmd_code_q;
  reg cmd_sel_q;
  reg done_q;
  reg [PCL_RESULT_W-1:0] result_q;
  reg irq_status_q;
  reg irq_enable_q;
  reg [PCL_HYST_W-1:0] hyst_q;
  reg [PCL_RULE_W-1:0] default_rule_q;
  reg [DATA_W-1:0] key0_q;
  reg [DATA_W-1:0] key1_q;
  reg [DATA_W-1:0] key2_q;
  reg [KEY3_W-1:0] key3_q;
  reg [PCL_TRIE_INDEX_W-1:0] loc_index_q;
  reg [PCL_TRIE_LEVEL_W-1:0] loc_level_q;
  reg loc_way_q;
  reg loc_bank_q;
  reg [DATA_W-1:0] data_q;
  reg [DATA_W-1:0] snapshot_q;

  // Clock enable
  reg clk_en_q;
  reg tick_q;
  reg [PCL_HYST_W-1:0] idle_q;

  // Command engine
  wire cmd_legal;
  wire cmd_init;
  wire cmd_busy;
  wire cmd_done;
  wire [PCL_RESULT_W-1:0] cmd_result;
  wire cmd_key_load;
  wire [PCL_KEY_W-1:0] cmd_key_value;
  wire cmd_data_load;
  wire [DATA_W-1:0] cmd_data_value;

  // Handshake
  // An access whose setup phase fell in the reset shows up as an access
  // phase without pready, and is decoded then, one cycle late.
  wire setup = psel && (!penable || !pready_q);
  wire access = psel && penable && pready_q;
  wire reg_write = access && write_q;

  // Setup-phase decode
  wire [REG_INDEX_W-1:0] reg_index = paddr[WORD_LSB+:REG_INDEX_W];
  wire [CNT_INDEX_W-1:0] cnt_index = paddr[CNT_INDEX_LSB+:CNT_INDEX_W];
  wire in_regs = (paddr[PCL_APB_ADDR_W-1:REG_REGION_LSB] == {(PCL_APB_ADDR_W - REG_REGION_LSB) {1'b0}});
  wire in_counters = (paddr[PCL_APB_ADDR_W-1:CNT_REGION_LSB] == CNT_REGION) && (cnt_index <= LAST_COUNTER);
  wire cnt_high = paddr[CNT_HIGH_BIT];
  wire cmd_ok = cmd_legal && !cmd_busy && !cmd_init;

  reg reg_known;
  reg write_ok;

  always @(*) begin
    reg_known = in_regs;
    write_ok  = 1'b0;
    case (reg_index)
      IDX_ID, IDX_STATUS, IDX_DEFAULT_RULE: write_ok = 1'b0;
      IDX_CMD: write_ok = cmd_ok;
      IDX_IRQ_STATUS, IDX_IRQ_ENABLE, IDX_HYST: write_ok = 1'b1;
      IDX_KEY0, IDX_KEY1, IDX_KEY2, IDX_KEY3, IDX_LOC, IDX_DATA: write_ok = !cmd_busy;
      default: reg_known = 1'b0;
    endcase
    write_ok = write_ok && in_regs;
  end

  wire refuse = pwrite ? !write_ok : !(reg_known || in_counters);

  // Read data
  reg [DATA_W-1:0] reg_value;
  reg [COUNT_W-1:0] count_value;
  wire [COUNT_W*PCL_COUNTERS-1:0] counts;

  always @(*) begin
    reg_value = {DATA_W{1'b0}};
    case (reg_index)
      IDX_ID: reg_value = PCL_ID_VALUE;
      IDX_CMD: begin
        reg_value[PCL_CMD_CODE_W-1:0] = cmd_code_q;
        reg_value[PCL_CMD_ADDR_SEL]   = cmd_sel_q;
      end
      IDX_STATUS: begin
        reg_value[PCL_STATUS_INIT] = cmd_init;
        reg_value[PCL_STATUS_BUSY] = cmd_busy;
        reg_value[PCL_STATUS_DONE] = done_q;
        reg_value[PCL_STATUS_CLK_ON] = clk_en_q;
        reg_value[PCL_STATUS_ADDR_SEL] = iss_addr_sel;
        reg_value[PCL_STATUS_RESULT_LSB+:PCL_RESULT_W] = result_q;
      end
      IDX_IRQ_STATUS: reg_value[PCL_IRQ_DONE] = irq_status_q;
      IDX_IRQ_ENABLE: reg_value[PCL_IRQ_DONE] = irq_enable_q;
      IDX_HYST: reg_value[PCL_HYST_W-1:0] = hyst_q;
      IDX_DEFAULT_RULE: reg_value = default_rule_q;
      IDX_KEY0: reg_value = key0_q;
      IDX_KEY1: reg_value = key1_q;
      IDX_KEY2: reg_value = key2_q;
      IDX_KEY3: reg_value[KEY3_W-1:0] = key3_q;
      IDX_LOC: begin
        reg_value[PCL_LOCREG_INDEX_LSB+:PCL_TRIE_INDEX_W] = loc_index_q;
        reg_value[PCL_LOCREG_LEVEL_LSB+:PCL_TRIE_LEVEL_W] = loc_level_q;
        reg_value[PCL_LOCREG_WAY] = loc_way_q;
        reg_value[PCL_LOCREG_BANK] = loc_bank_q;
      end
      IDX_DATA: reg_value = data_q;
      default: reg_value = {DATA_W{1'b0}};
    endcase
  end

  integer n;

  always @(*) begin
    count_value = {COUNT_W{1'b0}};
    for (n = 0; n < PCL_COUNTERS; n = n + 1) begin
      if (cnt_index == n[CNT_INDEX_W-1:0]) begin
        count_value = counts[n*COUNT_W+:COUNT_W];
      end
    end
  end

  wire [DATA_W-1:0] read_value = in_regs ? reg_value :
      cnt_high ? snapshot_q : count_value[DATA_W-1:0];

  // Access flops, loaded in the setup phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= {DATA_W{1'b0}};
      write_q <= 1'b0;
      write_index_q <= {REG_INDEX_W{1'b0}};
    end else begin
      pready_q  <= setup;
      pslverr_q <= setup && refuse;
      write_q   <= setup && pwrite && !refuse;
      if (setup) begin
        prdata_q <= (pwrite || refuse) ? {DATA_W{1'b0}} : read_value;
        write_index_q <= reg_index;
      end
    end
  end

  // The high word is kept from the same instant as the low word it goes with
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= {DATA_W{1'b0}};
    end else if (setup && !pwrite && in_counters && !cnt_high) begin
      snapshot_q <= count_value[COUNT_W-1:DATA_W];
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // Command start and result
  wire cmd_start = reg_write && (write_index_q == IDX_CMD);
  wire irq_clear = reg_write && (write_index_q == IDX_IRQ_STATUS) && pwdata[PCL_IRQ_DONE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_code_q <= {PCL_CMD_CODE_W{1'b0}};
      cmd_sel_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= PCL_RESULT_OK;
      default_rule_q <= {PCL_RULE_W{1'b0}};
    end else begin
      if (cmd_start) begin
        cmd_code_q <= pwdata[PCL_CMD_CODE_W-1:0];
        cmd_sel_q <= pwdata[PCL_CMD_ADDR_SEL];
        done_q <= 1'b0;
        result_q <= PCL_RESULT_OK;
      end else if (cmd_done) begin
        done_q   <= 1'b1;
        result_q <= cmd_result;
      end
      if (cmd_done && (cmd_code_q == PCL_CMD_CONFIG)) begin
        default_rule_q <= data_q & PCL_RULE_MASK;
      end
    end
  end

  // Interrupt, where a completion wins over a clearing write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= 1'b0;
      irq_enable_q <= 1'b0;
      hyst_q <= PCL_HYST_RESET;
    end else begin
      irq_status_q <= (irq_status_q && !irq_clear) || cmd_done;
      if (reg_write && (write_index_q == IDX_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata[PCL_IRQ_DONE];
      end
      if (reg_write && (write_index_q == IDX_HYST)) begin
        hyst_q <= pwdata[PCL_HYST_W-1:0];
      end
    end
  end

  assign irq = irq_status_q && irq_enable_q;

  // Staging registers, written by the host while idle and by read commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key0_q <= {DATA_W{1'b0}};
      key1_q <= {DATA_W{1'b0}};
      key2_q <= {DATA_W{1'b0}};
      key3_q <= {KEY3_W{1'b0}};
      loc_index_q <= {PCL_TRIE_INDEX_W{1'b0}};
      loc_level_q <= {PCL_TRIE_LEVEL_W{1'b0}};
      loc_way_q <= 1'b0;
      loc_bank_q <= 1'b0;
      data_q <= {DATA_W{1'b0}};
    end else begin
      if (cmd_key_load) begin
        key0_q <= cmd_key_value[PCL_KEY_SRC_LSB+:PCL_ADDR_W];
        key1_q <= cmd_key_value[PCL_KEY_DST_LSB+:PCL_ADDR_W];
        key2_q <= {
          cmd_key_value[PCL_KEY_SPORT_LSB+:PCL_PORT_W], cmd_key_value[PCL_KEY_DPORT_LSB+:PCL_PORT_W]
        };
        key3_q <= {cmd_key_value[PCL_KEY_FRAG], cmd_key_value[PCL_KEY_PROTO_LSB+:PCL_PROTO_W]};
      end else if (reg_write) begin
        case (write_index_q)
          IDX_KEY0: key0_q <= pwdata;
          IDX_KEY1: key1_q <= pwdata;
          IDX_KEY2: key2_q <= pwdata;
          IDX_KEY3: key3_q <= pwdata[KEY3_W-1:0];
          IDX_LOC: begin
            loc_index_q <= pwdata[PCL_LOCREG_INDEX_LSB+:PCL_TRIE_INDEX_W];
            loc_level_q <= pwdata[PCL_LOCREG_LEVEL_LSB+:PCL_TRIE_LEVEL_W];
            loc_way_q   <= pwdata[PCL_LOCREG_WAY];
            loc_bank_q  <= pwdata[PCL_LOCREG_BANK];
          end
          default: begin
          end
        endcase
      end

      if (cmd_data_load) begin
        data_q <= cmd_data_value & DATA_MASK;
      end else if (reg_write && (write_index_q == IDX_DATA)) begin
        data_q <= pwdata & DATA_MASK;
      end
    end
  end

  wire [PCL_KEY_W-1:0] stage_key = {
    key0_q, key1_q, key3_q[PCL_PROTO_W-1:0], key2_q, key3_q[PCL_PROTO_W]
  };
  wire [PCL_LOC_W-1:0] stage_loc = {loc_bank_q, loc_way_q, loc_level_q, loc_index_q};

  al_pcl_cmd u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_clk_en      (clk_en_q),
      .csr_tick        (tick_q),
      .csr_cmd_start   (cmd_start),
      .csr_cmd_code    (pwdata[PCL_CMD_CODE_W-1:0]),
      .csr_cmd_addr_sel(pwdata[PCL_CMD_ADDR_SEL]),
      .csr_key         (stage_key),
      .csr_loc         (stage_loc),
      .csr_data        (data_q),
      .csr_tok_valid   (csr_tok_valid),
      .csr_tok_kind    (csr_tok_kind),
      .csr_tok_loc     (csr_tok_loc),
      .csr_tok_data    (csr_tok_data),
      .iss_tok_ready   (iss_tok_ready),
      .exa_ret_valid   (exa_ret_valid),
      .exa_ret_match   (exa_ret_match),
      .exa_ret_free    (exa_ret_free),
      .exa_ret_row0    (exa_ret_row0),
      .exa_ret_row1    (exa_ret_row1),
      .exa_ret_entry   (exa_ret_entry),
      .tri_ret_valid   (tri_ret_valid),
      .tri_ret_entry   (tri_ret_entry),
      .rul_ret_valid   (rul_ret_valid),
      .rul_ret_word    (rul_ret_word),
      .cmd_legal       (cmd_legal),
      .cmd_init        (cmd_init),
      .cmd_busy        (cmd_busy),
      .cmd_done        (cmd_done),
      .cmd_result      (cmd_result),
      .cmd_key_load    (cmd_key_load),
      .cmd_key_value   (cmd_key_value),
      .cmd_data_load   (cmd_data_load),
      .cmd_data_value  (cmd_data_value)
  );

  // Packet events, registered once on arrival
  reg evt_valid_s1;
  reg evt_malformed_s1;
  reg [PCL_HIT_W-1:0] evt_hit_s1;
  reg [PCL_REASON_W-1:0] evt_reason_s1;
  reg [EVT_BYTES_W-1:0] evt_bytes_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_s1 <= 1'b0;
      evt_malformed_s1 <= 1'b0;
      evt_hit_s1 <= PCL_HIT_DEFAULT;
      evt_reason_s1 <= PCL_REASON_NONE;
      evt_bytes_s1 <= {EVT_BYTES_W{1'b0}};
    end else begin
      evt_valid_s1 <= out_evt_valid && tick_q;
      if (out_evt_valid && tick_q) begin
        evt_malformed_s1 <= out_evt_malformed;
        evt_hit_s1 <= out_evt_hit;
        evt_reason_s1 <= out_evt_reason;
        evt_bytes_s1 <= out_evt_bytes;
      end
    end
  end

  // Counter increments
  wire looked_up = evt_valid_s1 && !evt_malformed_s1;
  wire [PCL_COUNTERS-1:0] count_inc;

  assign count_inc[PCL_CNT_PERMIT_PKTS] = looked_up && (evt_reason_s1 == PCL_REASON_NONE);
  assign count_inc[PCL_CNT_PERMIT_BYTES] = looked_up && (evt_reason_s1 == PCL_REASON_NONE);
  assign count_inc[PCL_CNT_HIT_EXACT] = looked_up && (evt_hit_s1 == PCL_HIT_EXACT);
  assign count_inc[PCL_CNT_HIT_PREFIX] = looked_up && (evt_hit_s1 == PCL_HIT_PREFIX);
  assign count_inc[PCL_CNT_HIT_DEFAULT] = looked_up && (evt_hit_s1 == PCL_HIT_DEFAULT);
  assign count_inc[PCL_CNT_DROP_MALFORMED] = evt_valid_s1 && evt_malformed_s1;
  assign count_inc[PCL_CNT_DROP_DISCARD] = looked_up && (evt_reason_s1 == PCL_REASON_DISCARD);
  assign count_inc[PCL_CNT_DROP_DEFAULT] = looked_up && (evt_reason_s1 == PCL_REASON_DEFAULT);
  assign count_inc[PCL_CNT_DROP_SA] = looked_up && (evt_reason_s1 == PCL_REASON_SA);
  assign count_inc[PCL_CNT_DROP_PROTO] = looked_up && (evt_reason_s1 == PCL_REASON_PROTO);

  genvar c;
  generate
    for (c = 0; c < PCL_COUNTERS; c = c + 1) begin : g_count
      reg [COUNT_W-1:0] count_q;
      wire [COUNT_W-1:0] step = (c == PCL_CNT_PERMIT_BYTES) ?
          {{(COUNT_W - EVT_BYTES_W) {1'b0}}, evt_bytes_s1} : {{(COUNT_W - 1) {1'b0}}, 1'b1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {COUNT_W{1'b0}};
        end else if (count_inc[c]) begin
          count_q <= count_q + step;
        end
      end

      assign counts[c*COUNT_W+:COUNT_W] = count_q;
    end
  endgenerate

  // Datapath clock enable
  // Each term asks for an edge at the end of the next cycle. A CMD write
  // counts from its access phase, so its first token finds the clock running.
  wire activity = s_axis_tvalid || cmd_start || cmd_busy || cmd_init || par_busy || fifo_busy ||
      iss_busy || exa_busy || tri_busy || rul_busy || out_busy;

  // The idle count is compared with HYST as it is now, so a HYST write
  // applies to a hysteresis already running.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en_q <= 1'b0;
      tick_q   <= 1'b0;
      idle_q   <= {PCL_HYST_W{1'b0}};
    end else begin
      tick_q <= clk_en_q;
      if (activity) begin
        clk_en_q <= 1'b1;
        idle_q   <= {PCL_HYST_W{1'b0}};
      end else if (idle_q < hyst_q) begin
        clk_en_q <= 1'b1;
        idle_q   <= idle_q + 1'b1;
      end else begin
        clk_en_q <= 1'b0;
      end
    end
  end

  assign csr_clk_en = clk_en_q;
  assign csr_run = !cmd_init && clk_en_q;

endmodule
