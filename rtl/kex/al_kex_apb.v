// APB registers, command start and operand window of al_kex
//
// Every access is decoded in its setup phase, and pready, pslverr and the
// selects of prdata are flops, so no APB output follows an APB input in the
// same cycle. A window access drives the operand RAM from registered address
// and data in a cycle where apb_eng_en is 1, after one wake cycle if the
// clock was stopped, and a window read lands the RAM word in a register
// before it reaches prdata. apb_eng_en follows init, busy and window
// activity and stays on for HYST more cycles.
module al_kex_apb (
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
    apb_eng_en,
    apb_cmd_start,
    apb_cmd_code,
    seq_init_done,
    seq_done,
    seq_err,
    apb_ram_ren_a,
    apb_ram_raddr_a,
    apb_ram_wen,
    apb_ram_waddr,
    apb_ram_wdata,
    ram_rdata_a
);

  `include "al_kex_defs.vh"

  localparam COUNT_W = 32;
  localparam WORD_LSB = 2;
  localparam HALVES = KEX_WORD_W / KEX_HALF_W;

  // Register region, eight words from 0x000
  localparam REG_INDEX_W = 3;
  localparam REG_REGION_LSB = WORD_LSB + REG_INDEX_W;
  localparam [REG_INDEX_W-1:0] IDX_ID = KEX_REG_ID[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_CTRL = KEX_REG_CTRL[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_STATUS = KEX_REG_STATUS[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_IRQ_STATUS = KEX_REG_IRQ_STATUS[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_IRQ_ENABLE = KEX_REG_IRQ_ENABLE[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_CMD_COUNT = KEX_REG_CMD_COUNT[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_CYCLES = KEX_REG_CYCLES[WORD_LSB+:REG_INDEX_W];
  localparam [REG_INDEX_W-1:0] IDX_HYST = KEX_REG_HYST[WORD_LSB+:REG_INDEX_W];

  // Operand window: host slot in bits 7:5, 32-bit word in bits 4:2
  localparam WIN_REGION_LSB = 8;
  localparam HOST_SLOT_W = 3;
  localparam HOST_SLOT_LSB = 5;
  localparam HALF_BIT = 2;
  localparam RAM_WORD_LSB = 3;
  localparam [KEX_APB_ADDR_W-1:WIN_REGION_LSB] WIN_REGION = KEX_WIN_BASE[KEX_APB_ADDR_W-1:WIN_REGION_LSB];
  localparam [HOST_SLOT_W-1:0] LAST_HOST_SLOT = KEX_WIN_SLOTS - 1;
  localparam [HOST_SLOT_W-1:0] SLOT_KEY = KEX_SLOT_KEY[HOST_SLOT_W-1:0];
  localparam [HOST_SLOT_W-1:0] SLOT_NONCE = KEX_SLOT_NONCE[HOST_SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [KEX_APB_ADDR_W-1:0] paddr;
  input wire [KEX_APB_DATA_W-1:0] pwdata;
  input wire [KEX_APB_DATA_W/8-1:0] pstrb;
  output wire [KEX_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire apb_eng_en;
  output wire apb_cmd_start;
  output wire [KEX_CMD_W-1:0] apb_cmd_code;
  input wire seq_init_done;
  input wire seq_done;
  input wire [KEX_ERR_W-1:0] seq_err;
  output wire apb_ram_ren_a;
  output wire [KEX_RAM_ADDR_W-1:0] apb_ram_raddr_a;
  output wire [HALVES-1:0] apb_ram_wen;
  output wire [KEX_RAM_ADDR_W-1:0] apb_ram_waddr;
  output wire [KEX_WORD_W-1:0] apb_ram_wdata;
  input wire [KEX_WORD_W-1:0] ram_rdata_a;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every write is a whole word, and bits 1:0 of the address are ignored
  wire [KEX_APB_DATA_W/8-1:0] unused_strb = pstrb;
  wire [WORD_LSB-1:0] unused_byte_addr = paddr[WORD_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Access state
  reg live_q;
  reg pready_q;
  reg pslverr_q;
  reg reg_read_q;
  reg reg_write_q;
  reg start_ok_q;
  reg start_go_q;
  reg init_hold_q;
  reg [REG_INDEX_W-1:0] reg_index_q;

  // Window state
  reg win_access_q;
  reg win_write_q;
  reg win_secret_q;
  reg win_half_q;
  reg [KEX_RAM_ADDR_W-1:0] win_addr_q;
  reg [KEX_HALF_W-1:0] win_wdata_q;
  reg wake_q;
  reg ram_cycle_q;
  reg data_cycle_q;
  reg show_q;
  reg [KEX_WORD_W-1:0] win_land_q;

  // Registers
  reg busy_q;
  reg done_q;
  reg start_q;
  reg irq_status_q;
  reg irq_enable_q;
  reg [KEX_CMD_W-1:0] cmd_code_q;
  reg [KEX_ERR_W-1:0] err_code_q;
  reg [COUNT_W-1:0] cmd_count_q;
  reg [COUNT_W-1:0] cycles_q;
  reg [KEX_HYST_W-1:0] hyst_q;

  // Engine clock enable
  reg eng_en_q;
  reg [KEX_HYST_W-1:0] hold_q;

  // Handshake
  // An access whose setup phase fell in the reset is decoded again in the
  // first cycle after it, which is a wait state.
  wire capture = psel && (!penable || !live_q);
  wire apb_access = psel && penable && pready_q;
  wire engine_idle = seq_init_done && !busy_q;

  // Setup-phase decode
  wire [REG_INDEX_W-1:0] reg_index = paddr[WORD_LSB+:REG_INDEX_W];
  wire [HOST_SLOT_W-1:0] host_slot = paddr[HOST_SLOT_LSB+:HOST_SLOT_W];
  wire in_regs = (paddr[KEX_APB_ADDR_W-1:REG_REGION_LSB] == {(KEX_APB_ADDR_W - REG_REGION_LSB) {1'b0}});
  wire in_window = (paddr[KEX_APB_ADDR_W-1:WIN_REGION_LSB] == WIN_REGION) && (host_slot <= LAST_HOST_SLOT);
  wire [KEX_CMD_W-1:0] write_code = pwdata[KEX_CMD_W-1:0];
  wire code_known = (write_code >= KEX_CMD_X25519) && (write_code <= KEX_CMD_CLEAR);
  wire ctrl_write = pwrite && in_regs && (reg_index == IDX_CTRL);
  wire start_ok = ctrl_write && code_known;
  wire refuse = !(in_regs || in_window) || (ctrl_write && !code_known);
  wire needs_idle = start_ok || in_window;

  // Verdict on INIT and BUSY, taken for the first cycle of the access phase.
  // BUSY of that cycle is known in the setup phase, because only this port
  // starts a command. INIT is not, so an access that needs an idle engine
  // and is set up during INIT is judged in its first access cycle and waits
  // once.
  wire busy_in_access = busy_q && !seq_done;
  wire init_hold = capture && needs_idle && !seq_init_done;
  wire decide = (capture && !init_hold) || init_hold_q;
  wire decide_window = init_hold_q ? win_access_q : in_window;
  wire decide_start = init_hold_q ? start_ok_q : start_ok;
  wire decide_write = init_hold_q ? win_write_q : pwrite;
  wire decide_refused = init_hold_q ? !engine_idle : (refuse || (needs_idle && busy_in_access));
  wire go_window = decide && decide_window && !decide_refused;
  wire go_start = decide && decide_start && !decide_refused;

  // Wait states: the verdict cycle, the wake cycle, the RAM cycle of a read
  // and its data cycle
  wire read_ram_cycle = ram_cycle_q && !win_write_q;
  wire wait_next = init_hold || (go_window && (!eng_en_q || !decide_write))
      || (wake_q && !win_write_q) || read_ram_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      init_hold_q <= 1'b0;
      start_go_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      pready_q <= !wait_next;
      pslverr_q <= decide && decide_refused;
      init_hold_q <= init_hold;
      start_go_q <= go_start;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_read_q   <= 1'b0;
      reg_write_q  <= 1'b0;
      start_ok_q   <= 1'b0;
      win_access_q <= 1'b0;
      reg_index_q  <= {REG_INDEX_W{1'b0}};
    end else if (capture) begin
      reg_read_q   <= !pwrite && in_regs;
      reg_write_q  <= pwrite && in_regs;
      start_ok_q   <= start_ok;
      win_access_q <= in_window;
      reg_index_q  <= reg_index;
    end
  end

  // Window address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_write_q  <= 1'b0;
      win_secret_q <= 1'b0;
      win_half_q   <= 1'b0;
      win_addr_q   <= {KEX_RAM_ADDR_W{1'b0}};
      win_wdata_q  <= {KEX_HALF_W{1'b0}};
    end else if (capture && in_window) begin
      win_write_q <= pwrite;
      win_secret_q <= (host_slot == SLOT_KEY) || (host_slot == SLOT_NONCE);
      win_half_q <= paddr[HALF_BIT];
      win_addr_q <= {
        {(KEX_SLOT_W - HOST_SLOT_W) {1'b0}}, host_slot, paddr[RAM_WORD_LSB+:KEX_WORD_IDX_W]
      };
      win_wdata_q <= pwdata;
    end
  end

  // Window sequence: optional wake cycle, RAM cycle, then for a read the
  // data cycle and the completion. A stopped clock means an idle engine,
  // since init and busy keep it on, so a woken access is always taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= 1'b0;
      ram_cycle_q <= 1'b0;
      data_cycle_q <= 1'b0;
      show_q <= 1'b0;
    end else begin
      wake_q <= go_window && !eng_en_q;
      ram_cycle_q <= (go_window && eng_en_q) || wake_q;
      data_cycle_q <= read_ram_cycle;
      show_q <= data_cycle_q;
    end
  end

  // RAM requests, all zero between accesses because the top ORs every user
  wire ram_read = ram_cycle_q && !win_write_q && !win_secret_q;
  wire ram_write = ram_cycle_q && win_write_q;

  assign apb_ram_ren_a = ram_read;
  assign apb_ram_raddr_a = win_addr_q & {KEX_RAM_ADDR_W{ram_read}};
  assign apb_ram_wen = {ram_write && win_half_q, ram_write && !win_half_q};
  assign apb_ram_waddr = win_addr_q & {KEX_RAM_ADDR_W{ram_write}};
  assign apb_ram_wdata = {HALVES{win_wdata_q & {KEX_HALF_W{ram_write}}}};

  // Port A lands here in every cycle, with nothing in front, so the register
  // can sit beside the macro. Only the data cycle of a window read is used.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_land_q <= {KEX_WORD_W{1'b0}};
    end else begin
      win_land_q <= ram_rdata_a;
    end
  end

  // Commands
  wire reg_write = apb_access && reg_write_q;
  wire cmd_accept = apb_access && start_go_q;
  wire cmd_end = busy_q && seq_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      start_q <= 1'b0;
      cmd_code_q <= {KEX_CMD_W{1'b0}};
      err_code_q <= KEX_ERR_NONE;
    end else begin
      start_q <= cmd_accept;
      if (cmd_accept) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        cmd_code_q <= write_code;
        err_code_q <= KEX_ERR_NONE;
      end else if (cmd_end) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        err_code_q <= seq_err;
      end
    end
  end

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_count_q <= {COUNT_W{1'b0}};
      cycles_q <= {COUNT_W{1'b0}};
    end else begin
      if (cmd_end) begin
        cmd_count_q <= cmd_count_q + 1'b1;
      end
      if (cmd_accept) begin
        cycles_q <= {COUNT_W{1'b0}};
      end else if (busy_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // Interrupt and HYST, a command end wins over a clearing write
  wire irq_clear = reg_write && (reg_index_q == IDX_IRQ_STATUS) && pwdata[KEX_IRQ_DONE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= 1'b0;
      irq_enable_q <= 1'b0;
      hyst_q <= KEX_HYST_RESET;
    end else begin
      irq_status_q <= (irq_status_q && !irq_clear) || cmd_end;
      if (reg_write && (reg_index_q == IDX_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata[KEX_IRQ_DONE];
      end
      if (reg_write && (reg_index_q == IDX_HYST)) begin
        hyst_q <= pwdata[KEX_HYST_W-1:0];
      end
    end
  end

  assign irq = irq_status_q && irq_enable_q;

  // Engine clock enable
  // The engine needs its clock in every init cycle, every busy cycle and the
  // RAM and data cycles of a window access. Each term says whether the next
  // cycle needs it. Init is seen one cycle late, so the clock also runs in
  // the first cycle with INIT clear.
  wire busy_next = cmd_accept || (busy_q && !seq_done);
  wire need_next = !seq_init_done || busy_next || (go_window && eng_en_q) || wake_q || read_ram_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_en_q <= 1'b1;
      hold_q   <= {KEX_HYST_W{1'b0}};
    end else if (need_next) begin
      eng_en_q <= 1'b1;
      hold_q   <= hyst_q;
    end else if (hold_q != {KEX_HYST_W{1'b0}}) begin
      eng_en_q <= 1'b1;
      hold_q   <= hold_q - 1'b1;
    end else begin
      eng_en_q <= 1'b0;
    end
  end

  assign apb_eng_en = eng_en_q;
  assign apb_cmd_start = start_q;
  assign apb_cmd_code = cmd_code_q;

  // Read data
  reg [KEX_APB_DATA_W-1:0] reg_value;

  always @(*) begin
    reg_value = {KEX_APB_DATA_W{1'b0}};
    case (reg_index_q)
      IDX_ID: reg_value = KEX_ID_VALUE;
      IDX_CTRL: reg_value[KEX_CMD_W-1:0] = cmd_code_q;
      IDX_STATUS: begin
        reg_value[KEX_STATUS_INIT] = !seq_init_done;
        reg_value[KEX_STATUS_BUSY] = busy_q;
        reg_value[KEX_STATUS_DONE] = done_q;
        reg_value[KEX_STATUS_CLK_ON] = eng_en_q;
        reg_value[KEX_STATUS_ERR_LSB+:KEX_ERR_W] = err_code_q;
      end
      IDX_IRQ_STATUS: reg_value[KEX_IRQ_DONE] = irq_status_q;
      IDX_IRQ_ENABLE: reg_value[KEX_IRQ_DONE] = irq_enable_q;
      IDX_CMD_COUNT: reg_value = cmd_count_q;
      IDX_CYCLES: reg_value = cycles_q;
      IDX_HYST: reg_value[KEX_HYST_W-1:0] = hyst_q;
      default: reg_value = {KEX_APB_DATA_W{1'b0}};
    endcase
  end

  // Secret slots never reach prdata, whatever port A last read
  wire show_window = show_q && !win_secret_q;
  wire [KEX_HALF_W-1:0] window_half = win_half_q ? win_land_q[KEX_HALF_W+:KEX_HALF_W] : win_land_q[0+:KEX_HALF_W];

  assign prdata = ({KEX_APB_DATA_W{reg_read_q}} & reg_value) | ({KEX_APB_DATA_W{show_window}} & window_half);
  assign pready = pready_q;
  assign pslverr = pslverr_q;

endmodule
