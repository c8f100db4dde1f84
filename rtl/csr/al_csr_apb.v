// APB4 register file, SA shadow registers, command interface and interrupt
//
// The address is decoded in the setup phase, and pready and pslverr are
// flops loaded for the access phase. prdata picks one of eight block
// registers by the registered address, each loaded in the setup phase with
// the addressed word of its block. Registers that events change (STATUS, IRQ_STATUS,
// SA_CMD_STATUS, PWR_EN) are selected in the setup phase and read live in the
// access phase instead. A statistics read takes one wait state, in which the counter
// picked by the registered index is copied into its own read register, so
// paddr never reaches the 48-to-1 counter mux. A low-word read
// latches the high word of the same counter for the next high-word read. An
// SA command waits until the SA store's clock runs and leaves as one pulse.
module al_csr_apb (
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
    csr_init_done,
    csr_ras_enable,
    csr_ras_timeout,
    csr_ras_prescale,
    sad_init_done,
    ras_init_done,
    sad_expired,
    pwr_en,
    gcm_lane_en,
    csr_pwr_force,
    csr_pwr_hyst,
    csr_lane_hyst,
    csr_lane_force,
    csr_cmd_pending,
    csr_cmd_valid,
    csr_cmd_op,
    csr_cmd_dir,
    csr_cmd_index,
    csr_cmd_key,
    csr_cmd_salt,
    csr_cmd_spi,
    csr_cmd_src,
    csr_cmd_dst,
    csr_cmd_mode,
    csr_cmd_seq,
    sad_cmd_done,
    sad_cmd_status,
    csr_stat_rd_index,
    csr_stat_rd_data,
    csr_exc_queued,
    csr_exc_lost
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, only a few are used here
  `include "al_defs.vh"
  `include "al_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = AL_APB_DATA_W;
  localparam COUNT_W = 64;
  localparam LOST_W = 3;
  localparam KEY_WORDS = AL_KEY_W / WORD_W;
  localparam KEY_SEL_W = 3;
  localparam KEY_HALF = AL_KEY_W / 2;
  localparam WORD_LSB = 2;
  localparam HYST_SEL_W = 3;
  localparam HYST_ALL_W = AL_PWR_DOMAINS * AL_HYST_W;

  // Address regions
  localparam KEY_REGION_LSB = 5;
  localparam [AL_APB_ADDR_W-1:KEY_REGION_LSB] KEY_REGION = AL_REG_SA_KEY0[AL_APB_ADDR_W-1:KEY_REGION_LSB];
  localparam STATS_REGION_LSB = 9;
  localparam [AL_APB_ADDR_W-1:STATS_REGION_LSB] STATS_REGION = AL_REG_STATS_BASE[AL_APB_ADDR_W-1:STATS_REGION_LSB];
  localparam STAT_HIGH_BIT = 2;
  localparam STAT_INDEX_LSB = 3;
  localparam [AL_APB_ADDR_W-1:0] REG_PWR_HYST_LAST = AL_REG_PWR_HYST_BASE + 4 * (AL_PWR_DOMAINS - 1);
  localparam [HYST_SEL_W-1:0] HYST_SEL_BASE = AL_REG_PWR_HYST_BASE[WORD_LSB+:HYST_SEL_W];

  // Read image below 0x100, in blocks of eight words
  localparam IMAGE_WORDS = 64;
  localparam [AL_APB_ADDR_W-1:0] IMAGE_END = IMAGE_WORDS * 4;
  localparam SLOT_W = 3;
  localparam BLOCK_WORDS = 8;
  localparam BLOCK_LSB = WORD_LSB + SLOT_W;
  localparam BLOCK_SEL_W = 3;
  localparam BLOCKS = IMAGE_WORDS / BLOCK_WORDS;

  // Registers read live in the access phase
  localparam LIVE_W = 4;
  localparam LIVE_STATUS = 0;
  localparam LIVE_IRQ = 1;
  localparam LIVE_CMD = 2;
  localparam LIVE_PWR = 3;

  // SA_MODE bits that hold a field
  localparam [AL_APB_DATA_W-1:0] MODE_FIELDS = ({{(AL_APB_DATA_W - AL_MODE_MTU_W) {1'b0}}, {AL_MODE_MTU_W{1'b1}}} << AL_MODE_MTU_LSB)
      | ({{(AL_APB_DATA_W - AL_MODE_TTL_W) {1'b0}}, {AL_MODE_TTL_W{1'b1}}} << AL_MODE_TTL_LSB)
      | ({{(AL_APB_DATA_W - AL_MODE_DF_W) {1'b0}}, {AL_MODE_DF_W{1'b1}}} << AL_MODE_DF_LSB)
      | ({{(AL_APB_DATA_W - 1) {1'b0}}, 1'b1} << AL_MODE_PREFRAG)
      | ({{(AL_APB_DATA_W - 1) {1'b0}}, 1'b1} << AL_MODE_ESN)
      | ({{(AL_APB_DATA_W - 1) {1'b0}}, 1'b1} << AL_MODE_AES256);

  function integer word_index;
    input [AL_APB_ADDR_W-1:0] address;
    begin
      word_index = {{(32 - AL_APB_ADDR_W) {1'b0}}, address} >> WORD_LSB;
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AL_APB_ADDR_W-1:0] paddr;
  input wire [AL_APB_DATA_W-1:0] pwdata;
  input wire [AL_APB_DATA_W/8-1:0] pstrb;
  output wire [AL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire csr_init_done;
  output wire csr_ras_enable;
  output wire [AL_TIMER_W-1:0] csr_ras_timeout;
  output wire [AL_TIMER_W-1:0] csr_ras_prescale;
  input wire sad_init_done;
  input wire ras_init_done;
  input wire sad_expired;
  input wire [AL_PWR_DOMAINS-1:0] pwr_en;
  input wire [AL_LANES-1:0] gcm_lane_en;
  output wire [AL_PWR_DOMAINS-1:0] csr_pwr_force;
  output wire [HYST_ALL_W-1:0] csr_pwr_hyst;
  output wire [AL_LANE_HYST_W-1:0] csr_lane_hyst;
  output wire csr_lane_force;
  output wire csr_cmd_pending;
  output wire csr_cmd_valid;
  output wire [AL_CMD_OP_W-1:0] csr_cmd_op;
  output wire csr_cmd_dir;
  output wire [AL_SA_W-1:0] csr_cmd_index;
  output wire [AL_KEY_W-1:0] csr_cmd_key;
  output wire [32-1:0] csr_cmd_salt;
  output wire [32-1:0] csr_cmd_spi;
  output wire [32-1:0] csr_cmd_src;
  output wire [32-1:0] csr_cmd_dst;
  output wire [AL_MODE_W-1:0] csr_cmd_mode;
  output wire [AL_SEQ_W-1:0] csr_cmd_seq;
  input wire sad_cmd_done;
  input wire [AL_CMDST_W-1:0] sad_cmd_status;
  output wire [AL_STAT_ID_W-1:0] csr_stat_rd_index;
  input wire [COUNT_W-1:0] csr_stat_rd_data;
  input wire csr_exc_queued;
  input wire [LOST_W-1:0] csr_exc_lost;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every write is a whole word, and bits 1:0 of the address are ignored
  wire [AL_APB_DATA_W/8-1:0] unused_strb = pstrb;
  wire [WORD_LSB-1:0] unused_byte_addr = paddr[WORD_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg apb_live_q;
  reg stat_wait_q;
  reg pready_q;
  reg pslverr_q;

  // An access that starts while the reset is still being released waits in
  // its access phase, and its address is decoded again each waiting cycle
  wire apb_setup = psel && !penable;
  wire apb_waiting = psel && penable && !apb_live_q;
  wire apb_capture = apb_setup || apb_waiting;
  wire apb_access = psel && penable && pready_q;
  wire apb_write = apb_access && pwrite;
  wire [AL_APB_ADDR_W-1:0] word_addr = {paddr[AL_APB_ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};

  // Control registers
  reg init_done_q;
  reg ras_enable_q;
  reg [AL_IRQ_W-1:0] irq_status_q;
  reg [AL_IRQ_W-1:0] irq_mask_q;
  reg [AL_TIMER_W-1:0] ras_timeout_q;
  reg [AL_TIMER_W-1:0] ras_prescale_q;

  // Power registers
  reg [AL_PWR_DOMAINS-1:0] pwr_force_q;
  reg lane_force_q;
  reg [AL_LANE_HYST_W-1:0] lane_hyst_q;
  reg [AL_HYST_W-1:0] pwr_hyst_q[0:AL_PWR_DOMAINS-1];

  // Shadow registers
  reg [WORD_W-1:0] key_q[0:KEY_WORDS-1];
  reg [WORD_W-1:0] salt_q;
  reg [WORD_W-1:0] spi_q;
  reg [WORD_W-1:0] tun_src_q;
  reg [WORD_W-1:0] tun_dst_q;
  reg [WORD_W-1:0] mode_q;
  reg [WORD_W-1:0] seq_lo_q;
  reg [WORD_W-1:0] seq_hi_q;

  // Command state
  reg cmd_busy_q;
  reg cmd_done_q;
  reg [AL_CMDST_W-1:0] cmd_code_q;
  reg cmd_pending_q;
  reg [AL_CMD_OP_W-1:0] cmd_op_q;
  reg cmd_dir_q;
  reg [AL_SA_W-1:0] cmd_index_q;

  // Read path
  reg plain_read_q;
  reg [BLOCK_SEL_W-1:0] block_q;
  wire [BLOCKS*WORD_W-1:0] block_read;
  reg [WORD_W-1:0] stat_rdata_q;
  reg [AL_STAT_ID_W-1:0] stat_index_q;
  reg stat_high_q;
  reg [WORD_W-1:0] stat_hold_q;
  reg [LIVE_W-1:0] rd_live_q;

  // Address decode
  wire in_key = (word_addr[AL_APB_ADDR_W-1:KEY_REGION_LSB] == KEY_REGION);
  wire [KEY_SEL_W-1:0] key_sel = word_addr[KEY_REGION_LSB-1:WORD_LSB];
  wire in_hyst = (word_addr >= AL_REG_PWR_HYST_BASE) && (word_addr <= REG_PWR_HYST_LAST);
  wire [HYST_SEL_W-1:0] hyst_sel = word_addr[WORD_LSB+:HYST_SEL_W] - HYST_SEL_BASE;
  wire in_stats = (word_addr[AL_APB_ADDR_W-1:STATS_REGION_LSB] == STATS_REGION);
  wire [AL_STAT_ID_W-1:0] stat_index = word_addr[STATS_REGION_LSB-1:STAT_INDEX_LSB];
  wire stat_high = word_addr[STAT_HIGH_BIT];
  wire stat_exists = (stat_index < AL_NUM_STATS[AL_STAT_ID_W-1:0]);
  wire stat_read = !pwrite && in_stats && stat_exists;
  wire in_shadow = in_key || (word_addr == AL_REG_SA_SALT) || (word_addr == AL_REG_SA_SPI)
      || (word_addr == AL_REG_SA_TUN_SRC) || (word_addr == AL_REG_SA_TUN_DST)
      || (word_addr == AL_REG_SA_MODE) || (word_addr == AL_REG_SA_SEQ_LO)
      || (word_addr == AL_REG_SA_SEQ_HI);
  wire is_cmd = (word_addr == AL_REG_SA_CMD);
  wire in_image = (word_addr < IMAGE_END);
  wire [SLOT_W-1:0] slot = word_addr[WORD_LSB+:SLOT_W];
  wire [LIVE_W-1:0] rd_live;
  assign rd_live[LIVE_STATUS] = !pwrite && (word_addr == AL_REG_STATUS);
  assign rd_live[LIVE_IRQ] = !pwrite && (word_addr == AL_REG_IRQ_STATUS);
  assign rd_live[LIVE_CMD] = !pwrite && (word_addr == AL_REG_SA_CMD_STATUS);
  assign rd_live[LIVE_PWR] = !pwrite && (word_addr == AL_REG_PWR_EN);

  assign csr_stat_rd_index = stat_index_q;

  // Read image of the plain registers, one word for every address below
  // IMAGE_END, zero where nothing is listed or the register is read live
  reg [IMAGE_WORDS*WORD_W-1:0] image;
  integer i;

  always @(*) begin
    image = {(IMAGE_WORDS * WORD_W) {1'b0}};
    image[word_index(AL_REG_ID)*WORD_W+:WORD_W] = AL_ID_VALUE;
    image[word_index(AL_REG_CTRL)*WORD_W+AL_CTRL_RAS_EN] = ras_enable_q;
    image[word_index(AL_REG_IRQ_MASK)*WORD_W+:AL_IRQ_W] = irq_mask_q;
    image[word_index(AL_REG_RAS_TIMEOUT)*WORD_W+:AL_TIMER_W] = ras_timeout_q;
    image[word_index(AL_REG_RAS_PRESCALE)*WORD_W+:AL_TIMER_W] = ras_prescale_q;
    for (i = 0; i < KEY_WORDS; i = i + 1) begin
      image[(word_index(AL_REG_SA_KEY0)+i)*WORD_W+:WORD_W] = key_q[i];
    end
    image[word_index(AL_REG_SA_SALT)*WORD_W+:WORD_W] = salt_q;
    image[word_index(AL_REG_SA_SPI)*WORD_W+:WORD_W] = spi_q;
    image[word_index(AL_REG_SA_TUN_SRC)*WORD_W+:WORD_W] = tun_src_q;
    image[word_index(AL_REG_SA_TUN_DST)*WORD_W+:WORD_W] = tun_dst_q;
    image[word_index(AL_REG_SA_MODE)*WORD_W+:WORD_W] = mode_q;
    image[word_index(AL_REG_SA_SEQ_LO)*WORD_W+:WORD_W] = seq_lo_q;
    image[word_index(AL_REG_SA_SEQ_HI)*WORD_W+:WORD_W] = seq_hi_q;
    image[word_index(AL_REG_PWR_FORCE)*WORD_W+:AL_PWR_DOMAINS] = pwr_force_q;
    image[word_index(AL_REG_PWR_FORCE)*WORD_W+AL_PWR_FORCE_LANES] = lane_force_q;
    image[word_index(AL_REG_PWR_LANE_HYST)*WORD_W+:AL_LANE_HYST_W] = lane_hyst_q;
    for (i = 0; i < AL_PWR_DOMAINS; i = i + 1) begin
      image[(word_index(AL_REG_PWR_HYST_BASE)+i)*WORD_W+:AL_HYST_W] = pwr_hyst_q[i];
    end
  end

  // Listed addresses, the rest answer with pslverr
  reg rd_listed;

  always @(*) begin
    rd_listed = 1'b1;
    if (in_stats) begin
      rd_listed = stat_exists;
    end else if (!in_key && !in_hyst) begin
      case (word_addr)
        AL_REG_ID, AL_REG_CTRL, AL_REG_STATUS, AL_REG_IRQ_STATUS, AL_REG_IRQ_MASK,
        AL_REG_RAS_TIMEOUT, AL_REG_RAS_PRESCALE, AL_REG_SA_SALT, AL_REG_SA_SPI,
        AL_REG_SA_TUN_SRC, AL_REG_SA_TUN_DST, AL_REG_SA_MODE, AL_REG_SA_SEQ_LO,
        AL_REG_SA_SEQ_HI, AL_REG_SA_CMD, AL_REG_SA_CMD_STATUS, AL_REG_PWR_FORCE,
        AL_REG_PWR_EN, AL_REG_PWR_LANE_HYST:
        rd_listed = 1'b1;
        default: rd_listed = 1'b0;
      endcase
    end
  end

  // Setup phase: register the decode, and from every block of eight words
  // the word at the address's slot. The block is picked in the access phase.
  // Placed alone, the shadow registers sit at the command ports all around
  // the die, and one mux over every register from paddr missed setup by
  // 4.5 ns. Each block mux is small and local, so paddr only has far to go
  // to their selects.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_read_q <= 1'b0;
      block_q <= {BLOCK_SEL_W{1'b0}};
      stat_index_q <= {AL_STAT_ID_W{1'b0}};
      stat_high_q <= 1'b0;
      rd_live_q <= {LIVE_W{1'b0}};
    end else if (apb_capture) begin
      plain_read_q <= !pwrite && in_image;
      rd_live_q <= rd_live;
      block_q <= word_addr[BLOCK_LSB+:BLOCK_SEL_W];
      stat_index_q <= stat_index;
      stat_high_q <= stat_high;
    end
  end

  genvar b;
  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_block
      wire [BLOCK_WORDS*WORD_W-1:0] block_words = image[b*BLOCK_WORDS*WORD_W+:BLOCK_WORDS*WORD_W];
      reg [WORD_W-1:0] word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= {WORD_W{1'b0}};
        end else if (apb_capture) begin
          word_q <= block_words[slot*WORD_W+:WORD_W];
        end
      end

      assign block_read[b*WORD_W+:WORD_W] = word_q;
    end
  endgenerate

  // Wait state of a statistics read: copy the counter into its own read
  // register. Any other access clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_rdata_q <= {WORD_W{1'b0}};
      stat_hold_q  <= {WORD_W{1'b0}};
    end else if (apb_capture) begin
      stat_rdata_q <= {WORD_W{1'b0}};
    end else if (stat_wait_q) begin
      stat_rdata_q <= stat_high_q ? stat_hold_q : csr_stat_rd_data[WORD_W-1:0];
      if (!stat_high_q) begin
        stat_hold_q <= csr_stat_rd_data[COUNT_W-1:WORD_W];
      end
    end
  end

  // The wait state is exactly the first live cycle of the access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_live_q  <= 1'b0;
      stat_wait_q <= 1'b0;
      pready_q    <= 1'b0;
    end else begin
      apb_live_q  <= 1'b1;
      stat_wait_q <= apb_capture && stat_read;
      pready_q    <= !(apb_capture && stat_read);
    end
  end

  // Error response, loaded for the cycle after the decode. Every access that
  // can fail completes in that cycle, because a statistics read of a listed
  // counter never fails. A guarded write is refused if CMD_BUSY is still set
  // in its access phase, so we take the busy flag as it will be after a
  // command that finishes in the setup phase.
  wire cmd_busy_next = cmd_busy_q && !sad_cmd_done;
  wire write_guarded = pwrite && (in_shadow || is_cmd);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
    end else begin
      pslverr_q <= apb_capture && (!rd_listed || (write_guarded && cmd_busy_next));
    end
  end

  // Lane enables come from al_gcm, so we show them one cycle late to keep
  // prdata off that port
  reg [AL_LANES-1:0] lane_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en_q <= {AL_LANES{1'b0}};
    end else begin
      lane_en_q <= gcm_lane_en;
    end
  end

  // Live registers in the access phase
  reg [WORD_W-1:0] live_value;

  always @(*) begin
    live_value = {WORD_W{1'b0}};
    if (rd_live_q[LIVE_STATUS]) begin
      live_value[AL_STATUS_INIT_DONE] = init_done_q;
      live_value[AL_STATUS_CMD_BUSY]  = cmd_busy_q;
    end
    if (rd_live_q[LIVE_IRQ]) begin
      live_value[AL_IRQ_W-1:0] = irq_status_q;
    end
    if (rd_live_q[LIVE_CMD]) begin
      live_value[AL_SA_CMDST_BUSY_BIT] = cmd_busy_q;
      live_value[AL_SA_CMDST_DONE_BIT] = cmd_done_q;
      live_value[AL_SA_CMDST_CODE_LSB+:AL_CMDST_W] = cmd_code_q;
    end
    if (rd_live_q[LIVE_PWR]) begin
      live_value[AL_PWR_DOMAINS-1:0] = pwr_en;
      live_value[AL_PWR_EN_LANES_LSB+:AL_LANES] = lane_en_q;
    end
  end

  assign prdata  = (plain_read_q ? block_read[block_q*WORD_W+:WORD_W] : stat_rdata_q) | live_value;
  assign pready  = pready_q;
  assign pslverr = pslverr_q;

  // Plain register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      ras_enable_q <= 1'b0;
      irq_mask_q <= {AL_IRQ_W{1'b0}};
      ras_timeout_q <= AL_RAS_TIMEOUT_RESET;
      ras_prescale_q <= AL_RAS_PRESCALE_RESET;
      pwr_force_q <= {AL_PWR_DOMAINS{1'b0}};
      lane_force_q <= 1'b0;
      lane_hyst_q <= AL_LANE_HYST_RESET;
    end else begin
      init_done_q <= sad_init_done && ras_init_done;
      if (apb_write) begin
        case (word_addr)
          AL_REG_CTRL: ras_enable_q <= pwdata[AL_CTRL_RAS_EN];
          AL_REG_IRQ_MASK: irq_mask_q <= pwdata[AL_IRQ_W-1:0];
          AL_REG_RAS_TIMEOUT: ras_timeout_q <= pwdata[AL_TIMER_W-1:0];
          AL_REG_RAS_PRESCALE: ras_prescale_q <= pwdata[AL_TIMER_W-1:0];
          AL_REG_PWR_FORCE: begin
            pwr_force_q  <= pwdata[AL_PWR_DOMAINS-1:0];
            lane_force_q <= pwdata[AL_PWR_FORCE_LANES];
          end
          AL_REG_PWR_LANE_HYST: lane_hyst_q <= pwdata[AL_LANE_HYST_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Domain hysteresis
  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (h = 0; h < AL_PWR_DOMAINS; h = h + 1) begin
        pwr_hyst_q[h] <= AL_HYST_RESET;
      end
    end else if (apb_write && in_hyst) begin
      pwr_hyst_q[hyst_sel] <= pwdata[AL_HYST_W-1:0];
    end
  end

  genvar d;
  generate
    for (d = 0; d < AL_PWR_DOMAINS; d = d + 1) begin : g_hyst_out
      assign csr_pwr_hyst[d*AL_HYST_W+:AL_HYST_W] = pwr_hyst_q[d];
    end
  endgenerate

  assign csr_pwr_force  = pwr_force_q;
  assign csr_lane_force = lane_force_q;
  assign csr_lane_hyst  = lane_hyst_q;

  // Shadow writes, refused while a command is busy
  wire shadow_write = apb_write && in_shadow && !cmd_busy_q;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < KEY_WORDS; k = k + 1) begin
        key_q[k] <= {WORD_W{1'b0}};
      end
      salt_q <= {WORD_W{1'b0}};
      spi_q <= {WORD_W{1'b0}};
      tun_src_q <= {WORD_W{1'b0}};
      tun_dst_q <= {WORD_W{1'b0}};
      mode_q <= {WORD_W{1'b0}};
      seq_lo_q <= {WORD_W{1'b0}};
      seq_hi_q <= {WORD_W{1'b0}};
    end else if (shadow_write) begin
      if (in_key) begin
        key_q[key_sel] <= pwdata;
      end
      case (word_addr)
        AL_REG_SA_SALT: salt_q <= pwdata;
        AL_REG_SA_SPI: spi_q <= pwdata;
        AL_REG_SA_TUN_SRC: tun_src_q <= pwdata;
        AL_REG_SA_TUN_DST: tun_dst_q <= pwdata;
        AL_REG_SA_MODE: mode_q <= pwdata & MODE_FIELDS;
        AL_REG_SA_SEQ_LO: seq_lo_q <= pwdata;
        AL_REG_SA_SEQ_HI: seq_hi_q <= pwdata;
        default: begin
        end
      endcase
    end
  end

  // Commands
  wire cmd_write = apb_write && is_cmd && !cmd_busy_q;
  wire [AL_CMD_OP_W-1:0] write_op = pwdata[AL_SA_CMD_OP_LSB+:AL_CMD_OP_W];
  wire cmd_at_once = cmd_write && (!init_done_q || (write_op == AL_CMD_NONE));
  wire cmd_start = cmd_write && !cmd_at_once;
  wire cmd_send = cmd_pending_q && pwr_en[AL_PWR_SAD];
  wire cmd_finish = cmd_busy_q && sad_cmd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q <= 1'b0;
      cmd_done_q <= 1'b0;
      cmd_code_q <= AL_CMDST_OK;
      cmd_pending_q <= 1'b0;
      cmd_op_q <= AL_CMD_NONE;
      cmd_dir_q <= AL_DIR_OUT;
      cmd_index_q <= {AL_SA_W{1'b0}};
    end else begin
      if (cmd_send) begin
        cmd_pending_q <= 1'b0;
      end
      if (cmd_start) begin
        cmd_busy_q <= 1'b1;
        cmd_done_q <= 1'b0;
        cmd_pending_q <= 1'b1;
        cmd_op_q <= write_op;
        cmd_dir_q <= pwdata[AL_SA_CMD_DIR_BIT];
        cmd_index_q <= pwdata[AL_SA_CMD_INDEX_LSB+:AL_SA_W];
      end else if (cmd_at_once) begin
        cmd_done_q <= 1'b1;
        cmd_code_q <= init_done_q ? AL_CMDST_BAD_ARG : AL_CMDST_BUSY;
      end else if (cmd_finish) begin
        cmd_busy_q <= 1'b0;
        cmd_done_q <= 1'b1;
        cmd_code_q <= sad_cmd_status;
      end
    end
  end

  // csr_cmd_valid is a pulse without a ready, so it waits for the SAD clock
  assign csr_cmd_pending = cmd_pending_q;
  assign csr_cmd_valid = cmd_send;
  assign csr_cmd_op = cmd_op_q;
  assign csr_cmd_dir = cmd_dir_q;
  assign csr_cmd_index = cmd_index_q;
  assign csr_cmd_salt = salt_q;
  assign csr_cmd_spi = spi_q;
  assign csr_cmd_src = tun_src_q;
  assign csr_cmd_dst = tun_dst_q;
  assign csr_cmd_mode = mode_q;
  assign csr_cmd_seq = {seq_hi_q, seq_lo_q};

  // An AES-128 key leaves the low half zero even if stale words remain in SA_KEY4-7
  assign csr_cmd_key[AL_KEY_W-1:KEY_HALF] = {key_q[0], key_q[1], key_q[2], key_q[3]};
  assign csr_cmd_key[KEY_HALF-1:0] = {key_q[4], key_q[5], key_q[6], key_q[7]}
      & {KEY_HALF{mode_q[AL_MODE_AES256]}};

  // Interrupt status, an event wins over a clearing write in the same cycle
  wire [AL_IRQ_W-1:0] irq_event;
  wire [AL_IRQ_W-1:0] irq_clear = (apb_write && (word_addr == AL_REG_IRQ_STATUS))
      ? pwdata[AL_IRQ_W-1:0] : {AL_IRQ_W{1'b0}};

  assign irq_event[AL_IRQ_CMD_DONE]   = cmd_finish || cmd_at_once;
  assign irq_event[AL_IRQ_EXC_QUEUED] = csr_exc_queued;
  assign irq_event[AL_IRQ_EXC_LOST]   = |csr_exc_lost;
  assign irq_event[AL_IRQ_SA_EXPIRED] = sad_expired;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {AL_IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  // irq stays low until initialization ends
  assign irq = init_done_q && |(irq_status_q & irq_mask_q);

  assign csr_init_done = init_done_q;
  assign csr_ras_enable = ras_enable_q;
  assign csr_ras_timeout = ras_timeout_q;
  assign csr_ras_prescale = ras_prescale_q;

endmodule
