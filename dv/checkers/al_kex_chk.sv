// Bound assertions for al_kex

// The assertions sample the asynchronous reset in disable iff
/* verilator lint_off SYNCASYNCNET */
module al_kex_chk (
    input logic        clk,
    input logic        kex_rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_eng_en,
    input logic        apb_cmd_start,
    input logic [ 3:0] apb_cmd_code,
    input logic        seq_init_done,
    input logic        seq_done,
    input logic        status_busy,
    input logic        seq_pc_ok,
    input logic        ram_ren_a,
    input logic        ram_ren_b,
    input logic [ 1:0] ram_wen,
    input logic        apb_ram_ren_a,
    input logic [ 6:0] apb_ram_raddr_a,
    input logic [ 1:0] apb_ram_wen,
    input logic [ 6:0] apb_ram_waddr,
    input logic [63:0] apb_ram_wdata,
    input logic        seq_ram_ren_a,
    input logic [ 6:0] seq_ram_raddr_a,
    input logic [ 1:0] seq_ram_wen,
    input logic [ 6:0] seq_ram_waddr,
    input logic [63:0] seq_ram_wdata,
    input logic        mont_ram_ren_a,
    input logic [ 6:0] mont_ram_raddr_a,
    input logic        mont_ram_ren_b,
    input logic [ 6:0] mont_ram_raddr_b,
    input logic [ 1:0] mont_ram_wen,
    input logic [ 6:0] mont_ram_waddr,
    input logic [63:0] mont_ram_wdata,
    input logic        arith_ram_ren_a,
    input logic [ 6:0] arith_ram_raddr_a,
    input logic        arith_ram_ren_b,
    input logic [ 6:0] arith_ram_raddr_b,
    input logic [ 1:0] arith_ram_wen,
    input logic [ 6:0] arith_ram_waddr,
    input logic [63:0] arith_ram_wdata
);

  `include "al_kex_defs.vh"

  // The longest command the plan allows, P-256 at 10 ms
  localparam int MaxCommandCycles = 800_000;

  // APB master, as the testbench drives it
  property p_penable_needs_psel;
    @(posedge clk) disable iff (!kex_rst_n) penable |-> psel;
  endproperty
  a_penable_needs_psel :
  assert property (p_penable_needs_psel)
  else $error("penable without psel");

  property p_setup_held;
    @(posedge clk) disable iff (!kex_rst_n) (psel && !penable) |=> (psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ));
  endproperty
  a_setup_held :
  assert property (p_setup_held)
  else $error("APB setup not followed by a stable access phase");

  // Nothing completes while the internal reset is held
  property p_reset_not_ready;
    @(posedge clk) !kex_rst_n |-> !pready;
  endproperty
  a_reset_not_ready :
  assert property (p_reset_not_ready)
  else $error("pready high while the internal reset is held");

  property p_error_with_ready;
    @(posedge clk) disable iff (!kex_rst_n) pslverr |-> (psel && penable && pready);
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready)
  else $error("pslverr outside the last cycle of an access");

  // Command tracking: BUSY runs from the start pulse to seq_done
  logic running_q;
  logic busy_now;

  assign busy_now = apb_cmd_start || running_q;

  always_ff @(posedge clk or negedge kex_rst_n) begin
    if (!kex_rst_n) begin
      running_q <= 1'b0;
    end else if (apb_cmd_start) begin
      running_q <= 1'b1;
    end else if (seq_done) begin
      running_q <= 1'b0;
    end
  end

  // Expected outcome of each access. The address and the clock state come
  // from the setup phase, INIT and BUSY from the first cycle of the access
  // phase. A start or window access set up during INIT waits once for that
  // verdict. An access phase already running in the first cycle after reset
  // is taken there and waits once more.
  logic live_q;
  logic decoded_q;
  logic listed_q;
  logic needs_idle_q;
  logic window_q;
  logic write_q;
  logic stopped_q;
  logic init_setup_q;
  logic judged_q;
  logic refused_q;
  logic [1:0] waits_q;
  logic capture;
  logic [11:0] word_addr;
  logic in_regs;
  logic in_window;
  logic engine_idle;
  logic ctrl_write;
  logic code_known;
  logic refused_now;
  logic refused;
  logic init_hold;
  logic [1:0] waits_due;
  logic in_access;
  logic completes;
  logic ctrl_accept;

  assign capture = psel && (!penable || !live_q);
  assign word_addr = {paddr[11:2], 2'b00};
  assign in_regs = word_addr < 12'h020;
  assign in_window = word_addr >= KEX_WIN_BASE && word_addr < KEX_WIN_BASE + 12'(32 * KEX_WIN_SLOTS);
  assign engine_idle = seq_init_done && !busy_now;
  assign ctrl_write = pwrite && word_addr == KEX_REG_CTRL;
  assign code_known = pwdata[3:0] >= KEX_CMD_X25519 && pwdata[3:0] <= KEX_CMD_CLEAR;
  assign refused_now = !listed_q || (needs_idle_q && !engine_idle);
  assign refused = judged_q ? refused_q : refused_now;
  assign init_hold = listed_q && needs_idle_q && init_setup_q;
  assign waits_due = 2'(init_hold) + ((window_q && !refused) ? 2'(!write_q) * 2'd2 + 2'(stopped_q) : 2'd0);
  assign in_access = psel && penable && live_q && decoded_q;
  assign completes = in_access && pready;
  assign ctrl_accept = needs_idle_q && !window_q && !refused;

  always_ff @(posedge clk or negedge kex_rst_n) begin
    if (!kex_rst_n) begin
      live_q <= 1'b0;
      decoded_q <= 1'b0;
      listed_q <= 1'b0;
      needs_idle_q <= 1'b0;
      window_q <= 1'b0;
      write_q <= 1'b0;
      stopped_q <= 1'b0;
      init_setup_q <= 1'b0;
      judged_q <= 1'b0;
      refused_q <= 1'b0;
      waits_q <= 2'd0;
    end else begin
      live_q <= 1'b1;
      if (capture) begin
        decoded_q <= 1'b1;
        listed_q <= in_window || (in_regs && !(ctrl_write && !code_known));
        needs_idle_q <= in_window || ctrl_write;
        window_q <= in_window;
        write_q <= pwrite;
        stopped_q <= !apb_eng_en;
        init_setup_q <= !seq_init_done;
        judged_q <= 1'b0;
        waits_q <= 2'd0;
      end else if (completes) begin
        decoded_q <= 1'b0;
      end else if (in_access) begin
        waits_q <= waits_q + 2'd1;
      end
      if (in_access && !judged_q) begin
        judged_q  <= 1'b1;
        refused_q <= refused_now;
      end
    end
  end

  property p_wait_states;
    @(posedge clk) disable iff (!kex_rst_n) in_access |-> (pready == (waits_q == waits_due));
  endproperty
  a_wait_states :
  assert property (p_wait_states)
  else $error("access took the wrong number of wait states");

  property p_first_cycle_waits;
    @(posedge clk) disable iff (!kex_rst_n) !live_q |-> !pready;
  endproperty
  a_first_cycle_waits :
  assert property (p_first_cycle_waits)
  else $error("access completed in the first cycle after reset");

  property p_error_response;
    @(posedge clk) disable iff (!kex_rst_n) completes |-> (pslverr == refused);
  endproperty
  a_error_response :
  assert property (p_error_response)
  else $error("pslverr differs from the access's refusal rules");

  // Start, busy and done
  property p_start_follows_write;
    @(posedge clk) disable iff (!kex_rst_n) apb_cmd_start == $past(
        completes && ctrl_accept && kex_rst_n
    );
  endproperty
  a_start_follows_write :
  assert property (p_start_follows_write)
  else $error("apb_cmd_start not in exactly the cycle after an accepted CTRL write");

  property p_start_when_idle;
    @(posedge clk) disable iff (!kex_rst_n) apb_cmd_start |-> (!running_q && seq_init_done);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("apb_cmd_start while busy or initializing");

  property p_start_clocked;
    @(posedge clk) disable iff (!kex_rst_n) apb_cmd_start |-> apb_eng_en;
  endproperty
  a_start_clocked :
  assert property (p_start_clocked)
  else $error("apb_cmd_start with the engine clock stopped");

  property p_done_after_start;
    @(posedge clk) disable iff (!kex_rst_n) seq_done |-> running_q;
  endproperty
  a_done_after_start :
  assert property (p_done_after_start)
  else $error("seq_done without a command in flight");

  property p_done_while_busy;
    @(posedge clk) disable iff (!kex_rst_n) seq_done |-> (status_busy && apb_eng_en);
  endproperty
  a_done_while_busy :
  assert property (p_done_while_busy)
  else $error("seq_done outside BUSY or with the engine clock stopped");

  property p_busy;
    @(posedge clk) disable iff (!kex_rst_n) status_busy == busy_now;
  endproperty
  a_busy :
  assert property (p_busy)
  else $error("STATUS.BUSY differs from start to seq_done");

  property p_busy_clocked;
    @(posedge clk) disable iff (!kex_rst_n) (busy_now || !seq_init_done) |-> apb_eng_en;
  endproperty
  a_busy_clocked :
  assert property (p_busy_clocked)
  else $error("engine clock stopped while busy or initializing");

  property p_code_held;
    @(posedge clk) disable iff (!kex_rst_n) running_q |-> $stable(
        apb_cmd_code
    );
  endproperty
  a_code_held :
  assert property (p_code_held)
  else $error("apb_cmd_code changed while the command runs");

  property p_init_stays;
    @(posedge clk) disable iff (!kex_rst_n) $past(
        seq_init_done
    ) |-> seq_init_done;
  endproperty
  a_init_stays :
  assert property (p_init_stays)
  else $error("seq_init_done fell outside reset");

  // Every start ends with one seq_done within the plan's budget
  logic [19:0] run_cycles_q;

  always_ff @(posedge clk or negedge kex_rst_n) begin
    if (!kex_rst_n) begin
      run_cycles_q <= '0;
    end else if (apb_cmd_start) begin
      run_cycles_q <= '0;
    end else if (running_q) begin
      run_cycles_q <= run_cycles_q + 20'd1;
    end
  end

  property p_command_ends;
    @(posedge clk) disable iff (!kex_rst_n) running_q |-> (run_cycles_q < 20'(MaxCommandCycles));
  endproperty
  a_command_ends :
  assert property (p_command_ends)
  else $error("command still running after %0d cycles", MaxCommandCycles);

  // Sequencer program counter
  property p_pc_range;
    @(posedge clk) disable iff (!kex_rst_n) seq_pc_ok;
  endproperty
  a_pc_range :
  assert property (p_pc_range)
  else $error("sequencer program counter out of range");

  // Operand RAM: selected only with the engine clock running
  property p_ram_clocked;
    @(posedge clk) disable iff (!kex_rst_n) (ram_ren_a || ram_ren_b || ram_wen != 2'b00) |-> apb_eng_en;
  endproperty
  a_ram_clocked :
  assert property (p_ram_clocked)
  else $error("RAM chip select with the engine clock stopped");

  // One user per RAM port, every other user quiet
  property p_one_reader_a;
    @(posedge clk) disable iff (!kex_rst_n) $onehot0(
        {apb_ram_ren_a, seq_ram_ren_a, mont_ram_ren_a, arith_ram_ren_a}
    );
  endproperty
  a_one_reader_a :
  assert property (p_one_reader_a)
  else $error("two users read RAM port A in one cycle");

  property p_one_reader_b;
    @(posedge clk) disable iff (!kex_rst_n) $onehot0(
        {mont_ram_ren_b, arith_ram_ren_b}
    );
  endproperty
  a_one_reader_b :
  assert property (p_one_reader_b)
  else $error("two users read RAM port B in one cycle");

  property p_one_writer;
    @(posedge clk) disable iff (!kex_rst_n) $onehot0(
        {apb_ram_wen != 2'b00, seq_ram_wen != 2'b00, mont_ram_wen != 2'b00, arith_ram_wen != 2'b00}
    );
  endproperty
  a_one_writer :
  assert property (p_one_writer)
  else $error("two users write the RAM in one cycle");

  property p_quiet_reads;
    @(posedge clk) disable iff (!kex_rst_n)
    (apb_ram_ren_a || apb_ram_raddr_a == '0) && (seq_ram_ren_a || seq_ram_raddr_a == '0) &&
        (mont_ram_ren_a || mont_ram_raddr_a == '0) && (mont_ram_ren_b || mont_ram_raddr_b == '0) &&
        (arith_ram_ren_a || arith_ram_raddr_a == '0) && (arith_ram_ren_b || arith_ram_raddr_b == '0);
  endproperty
  a_quiet_reads :
  assert property (p_quiet_reads)
  else $error("read address driven without a read, which corrupts the ORed port");

  property p_quiet_writes;
    @(posedge clk) disable iff (!kex_rst_n)
    (apb_ram_wen != 2'b00 || (apb_ram_waddr == '0 && apb_ram_wdata == '0)) &&
        (seq_ram_wen != 2'b00 || (seq_ram_waddr == '0 && seq_ram_wdata == '0)) &&
        (mont_ram_wen != 2'b00 || (mont_ram_waddr == '0 && mont_ram_wdata == '0)) &&
        (arith_ram_wen != 2'b00 || (arith_ram_waddr == '0 && arith_ram_wdata == '0));
  endproperty
  a_quiet_writes :
  assert property (p_quiet_writes)
  else $error("write address or data driven without a write, which corrupts the ORed port");

  // The window reaches the RAM only while the engine is idle
  property p_window_idle;
    @(posedge clk) disable iff (!kex_rst_n) (apb_ram_ren_a || apb_ram_wen != 2'b00) |-> engine_idle;
  endproperty
  a_window_idle :
  assert property (p_window_idle)
  else $error("window access to the RAM while busy or initializing");

endmodule

bind al_kex al_kex_chk u_kex_chk (
    .clk              (clk),
    .kex_rst_n        (kex_rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .apb_eng_en       (apb_eng_en),
    .apb_cmd_start    (apb_cmd_start),
    .apb_cmd_code     (apb_cmd_code),
    .seq_init_done    (seq_init_done),
    .seq_done         (seq_done),
    .status_busy      (u_apb.busy_q),
    .seq_pc_ok        (u_seq.seq_pc_q < u_seq.PROG_WORDS),
    .ram_ren_a        (ram_ren_a),
    .ram_ren_b        (ram_ren_b),
    .ram_wen          (ram_wen),
    .apb_ram_ren_a    (apb_ram_ren_a),
    .apb_ram_raddr_a  (apb_ram_raddr_a),
    .apb_ram_wen      (apb_ram_wen),
    .apb_ram_waddr    (apb_ram_waddr),
    .apb_ram_wdata    (apb_ram_wdata),
    .seq_ram_ren_a    (seq_ram_ren_a),
    .seq_ram_raddr_a  (seq_ram_raddr_a),
    .seq_ram_wen      (seq_ram_wen),
    .seq_ram_waddr    (seq_ram_waddr),
    .seq_ram_wdata    (seq_ram_wdata),
    .mont_ram_ren_a   (mont_ram_ren_a),
    .mont_ram_raddr_a (mont_ram_raddr_a),
    .mont_ram_ren_b   (mont_ram_ren_b),
    .mont_ram_raddr_b (mont_ram_raddr_b),
    .mont_ram_wen     (mont_ram_wen),
    .mont_ram_waddr   (mont_ram_waddr),
    .mont_ram_wdata   (mont_ram_wdata),
    .arith_ram_ren_a  (arith_ram_ren_a),
    .arith_ram_raddr_a(arith_ram_raddr_a),
    .arith_ram_ren_b  (arith_ram_ren_b),
    .arith_ram_raddr_b(arith_ram_raddr_b),
    .arith_ram_wen    (arith_ram_wen),
    .arith_ram_waddr  (arith_ram_waddr),
    .arith_ram_wdata  (arith_ram_wdata)
);
