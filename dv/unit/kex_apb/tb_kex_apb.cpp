// al_kex_apb unit testbench with C++ stand-ins for the sequencer and the operand RAM
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_kex_apb.h"
#include "al_kex_regs.h"
#include "verilated.h"

namespace {

constexpr int kRamWords = 128;
constexpr int kSlotWords = 4;
constexpr int kInitCycles = 40;
constexpr int kMaxPrints = 6;
constexpr int kWaitLimit = 8;
constexpr uint64_t kLow = 0xffffffffull;
constexpr uint32_t kLastCode = AL_KEX_CMD_CLEAR;
constexpr uint32_t kWinEnd = AL_KEX_WIN_SLOT(AL_KEX_WIN_SLOTS);

static_assert(AL_KEX_WIN_WORD(2, 3) == 0x14Cu && kWinEnd == 0x1E0u, "window layout");
static_assert(AL_KEX_REG_HYST == 0x01Cu && AL_KEX_STATUS_ERR_SHIFT == 8u, "register map");

bool secret_slot(uint32_t slot) { return slot == AL_KEX_SLOT_KEY || slot == AL_KEX_SLOT_NONCE; }

// RAM word and half of a window address
int ram_index(uint32_t addr) { return int(((addr - AL_KEX_WIN_BASE) >> 3) & 0x7f); }
int ram_half(uint32_t addr) { return int((addr >> 2) & 1); }

// Register and clock state the spec defines, as seen in the current cycle
struct Regs {
  bool busy = false;
  bool done = false;
  bool start = false;
  bool irq_status = false;
  bool irq_enable = false;
  uint32_t code = 0;
  uint32_t err = 0;
  uint32_t count = 0;
  uint32_t cycles = 0;
  uint32_t hyst = AL_KEX_HYST_RESET;
};

// The access in flight and what the spec expects of it
struct Access {
  bool active = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool decoded = false;
  bool resolved = false;
  bool listed = false;
  bool needs_idle = false;
  bool in_window = false;
  bool init_hold = false;
  int extra_waits = 0;
  bool refused = false;
  bool window = false;
  bool start_ok = false;
  int ram_cycle = 0;
  int expected_waits = 0;
  int phase = 0;
  int waits = 0;
  bool done = false;
  uint32_t rdata = 0;
  bool err = false;
  uint32_t expected_rdata = 0;
};

class Env {
 public:
  // rst_n starts high so that the first reset is a falling edge
  explicit Env(uint32_t seed) : rng(seed), top_(new Val_kex_apb) {
    top_->rst_n = 1;
    top_->eval();
  }

  ~Env() { top_->final(); }

  std::mt19937 rng;

  // Stand-in sequencer: length and error of the next command. A command
  // started in cycle s ends with seq_done in cycle s + plan_len + 1, so
  // CYCLES reads plan_len + 2.
  int plan_len = 10;
  uint32_t plan_err = 0;

  // Test bookkeeping
  std::string test_name;
  int failures = 0;

  void fail(const std::string& message) {
    if (failures < kMaxPrints) {
      std::printf("FAIL %s: %s (cycle %llu)\n", test_name.c_str(), message.c_str(),
                  static_cast<unsigned long long>(cycle_));
    }
    failures++;
  }

  void expect(bool ok, const std::string& message) {
    if (!ok) fail(message);
  }

  void expect_eq(uint32_t got, uint32_t want, const std::string& what) {
    if (got != want) {
      char m[160];
      std::snprintf(m, sizeof m, "%s = 0x%08x, expected 0x%08x", what.c_str(), got, want);
      fail(m);
    }
  }

  Val_kex_apb& top() { return *top_; }
  const Regs& regs() const { return regs_; }
  bool init_done() const { return init_done_; }
  int init_left() const { return init_left_; }
  bool clock_on() const { return top_->apb_eng_en; }
  uint64_t cycle() const { return cycle_; }
  uint64_t mem(int index) const { return mem_[size_t(index)]; }
  uint64_t expected_mem(int index) const { return exp_mem_[size_t(index)]; }

  // Asynchronous assertion, held for some cycles, released just after an
  // edge as the synchronizer does. Nothing completes while it is held.
  void reset(int hold = 3) {
    Val_kex_apb& t = *top_;
    t.rst_n = 0;
    t.eval();
    reset_engine();
    regs_ = Regs();
    cur_ = Access();
    if (t.psel) begin_access(t.pwrite, t.paddr, t.pwdata);
    for (int i = 0; i < hold; i++) tick();
    t.rst_n = 1;
    t.eval();
    first_live_ = true;
    last_act_ = -1;
    prev_init_ = false;
    hyst_prev_ = regs_.hyst;
  }

  void begin_test(const std::string& name) {
    test_name = name;
    failures = 0;
    plan_len = 10;
    plan_err = 0;
    idle_bus();
    reset();
    wait_init();
  }

  void idle_bus() {
    Val_kex_apb& t = *top_;
    t.psel = 0;
    t.penable = 0;
    t.pwrite = 0;
    t.paddr = 0;
    t.pwdata = 0;
    t.pstrb = 0xf;
  }

  void wait_init() {
    for (int i = 0; i < 4 * kInitCycles && !init_done_; i++) tick();
    expect(init_done_, "initialization did not end");
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // Idle until the engine clock has stopped
  void wait_clock_off() {
    for (int i = 0; i < 600 && top_->apb_eng_en; i++) tick();
    expect(!top_->apb_eng_en, "engine clock never stopped");
  }

  void wait_command() {
    for (int i = 0; i < 100000 && regs_.busy; i++) tick();
    expect(!regs_.busy, "command never ended");
  }

  // One APB transfer: setup, then access phase until pready
  Access apb(bool write, uint32_t addr, uint32_t data) {
    Val_kex_apb& t = *top_;
    t.psel = 1;
    t.penable = 0;
    t.pwrite = write;
    t.paddr = addr & 0xfff;
    t.pwdata = data;
    t.pstrb = uint8_t(rng() & 0xf);
    begin_access(write, addr, data);
    tick();
    t.penable = 1;
    for (int i = 0; i <= kWaitLimit && !cur_.done; i++) tick();
    if (!cur_.done) fail("access never completed");
    Access done = cur_;
    cur_ = Access();
    idle_bus();
    if (done.waits != done.expected_waits) {
      char m[128];
      std::snprintf(m, sizeof m, "%s 0x%03x took %d wait states, expected %d", write ? "write" : "read", addr,
                    done.waits, done.expected_waits);
      fail(m);
    }
    if (done.err != done.refused) {
      char m[128];
      std::snprintf(m, sizeof m, "%s 0x%03x pslverr %d, expected %d", write ? "write" : "read", addr, done.err,
                    done.refused);
      fail(m);
    }
    if (!write && done.rdata != done.expected_rdata) {
      char m[128];
      std::snprintf(m, sizeof m, "read 0x%03x = 0x%08x, expected 0x%08x", addr, done.rdata, done.expected_rdata);
      fail(m);
    }
    return done;
  }

  uint32_t read(uint32_t addr) { return apb(false, addr, 0).rdata; }
  Access write(uint32_t addr, uint32_t data) { return apb(true, addr, data); }

  // Accesses whose outcome the test states itself, on top of the model
  Access read_expect(uint32_t addr, bool error, int waits) {
    Access a = apb(false, addr, 0);
    check_outcome(a, error, waits);
    return a;
  }

  Access write_expect(uint32_t addr, uint32_t data, bool error, int waits) {
    Access a = apb(true, addr, data);
    check_outcome(a, error, waits);
    return a;
  }

  void check_outcome(const Access& a, bool error, int waits) {
    char m[128];
    if (a.err != error) {
      std::snprintf(m, sizeof m, "0x%03x pslverr %d, the test expects %d", a.addr, a.err, error);
      fail(m);
    }
    if (a.waits != waits) {
      std::snprintf(m, sizeof m, "0x%03x took %d wait states, the test expects %d", a.addr, a.waits, waits);
      fail(m);
    }
  }

  // Start a command and return the cycle of apb_cmd_start
  uint64_t start(uint32_t code, int length, uint32_t error) {
    plan_len = length;
    plan_err = error;
    Access a = write(AL_KEX_REG_CTRL, code);
    expect(!a.err, "command start refused");
    uint64_t start_cycle = cycle_;
    top_->eval();
    expect(top_->apb_cmd_start, "apb_cmd_start not in the cycle after the CTRL write");
    return start_cycle;
  }

  void tick() {
    Val_kex_apb& t = *top_;
    t.seq_init_done = init_done_;
    t.seq_done = done_out_;
    t.seq_err = err_out_;
    t.ram_rdata_a = rdata_;
    t.eval();

    const bool in_reset = !t.rst_n;
    const bool en = t.apb_eng_en;
    Sample s;
    s.ren = t.apb_ram_ren_a;
    s.raddr = t.apb_ram_raddr_a;
    s.wen = t.apb_ram_wen;
    s.waddr = t.apb_ram_waddr;
    s.wdata = t.apb_ram_wdata;
    s.start = t.apb_cmd_start;
    s.code = t.apb_cmd_code;
    s.done = done_out_;
    s.err = err_out_;

    if (in_reset) {
      expect(!t.pready, "pready high while reset is held");
      expect(en, "apb_eng_en low in reset");
    } else {
      if (cur_.active && cur_.decoded && !cur_.resolved && t.psel && t.penable && !first_live_) resolve();
      const bool expect_en = clock_rule();
      if (en != expect_en) {
        char m[96];
        std::snprintf(m, sizeof m, "apb_eng_en %d, expected %d", en, expect_en);
        fail(m);
      }
      check_ram_requests(s, en);
      expect(s.start == regs_.start, "apb_cmd_start differs from the CTRL write");
      expect(!s.start || en, "apb_cmd_start with the engine clock stopped");
      expect(s.code == regs_.code, "apb_cmd_code differs from CTRL");
      expect(bool(t.irq) == (regs_.irq_status && regs_.irq_enable), "irq differs from IRQ_STATUS and IRQ_ENABLE");
      monitor_apb();
    }

    Verilated::defaultContextp()->timeInc(5);
    t.clk = 1;
    t.eval();
    if (en) engine_edge(s, in_reset);
    if (!in_reset) register_edge(s);
    first_live_ = in_reset;
    Verilated::defaultContextp()->timeInc(5);
    t.clk = 0;
    t.eval();
    cycle_++;
  }

 private:
  struct Sample {
    bool ren = false;
    uint32_t raddr = 0;
    uint32_t wen = 0;
    uint32_t waddr = 0;
    uint64_t wdata = 0;
    bool start = false;
    uint32_t code = 0;
    bool done = false;
    uint32_t err = 0;
  };

  std::unique_ptr<Val_kex_apb> top_;
  uint64_t cycle_ = 0;
  Regs regs_;
  Access cur_;
  bool first_live_ = false;

  // Clock rule bookkeeping
  int64_t last_act_ = -1;
  uint32_t hyst_last_ = 0;
  uint32_t hyst_prev_ = AL_KEX_HYST_RESET;
  bool prev_init_ = false;

  // Engine stand-ins
  std::array<uint64_t, kRamWords> mem_{};
  std::array<uint64_t, kRamWords> exp_mem_{};
  uint64_t rdata_ = 0;
  bool init_done_ = false;
  int init_left_ = kInitCycles;
  bool seq_busy_ = false;
  int seq_left_ = 0;
  uint32_t seq_code_ = 0;
  bool done_out_ = false;
  uint32_t err_out_ = 0;

  void reset_engine() {
    init_done_ = false;
    init_left_ = kInitCycles;
    seq_busy_ = false;
    seq_left_ = 0;
    done_out_ = false;
    err_out_ = 0;
  }

  // Expected apb_eng_en: on in every init cycle and the cycle after the
  // last, every busy cycle and the RAM and data cycles of a window access,
  // and for HYST more cycles, with HYST as it was the cycle before
  bool clock_rule() {
    const bool init_now = !init_done_;
    bool window_now = false;
    if (cur_.active && cur_.resolved && cur_.window && top_->penable && !first_live_) {
      window_now = cur_.phase == cur_.ram_cycle || (!cur_.write && cur_.phase == cur_.ram_cycle + 1);
    }
    const bool active = init_now || prev_init_ || regs_.busy || window_now;
    prev_init_ = init_now;
    bool on;
    if (active) {
      last_act_ = int64_t(cycle_);
      hyst_last_ = hyst_prev_;
      on = true;
    } else {
      on = last_act_ >= 0 && int64_t(cycle_) - last_act_ <= int64_t(hyst_last_);
    }
    hyst_prev_ = regs_.hyst;
    return on;
  }

  void check_ram_requests(const Sample& s, bool en) {
    const bool any = s.ren || s.wen != 0;
    expect(!any || en, "RAM driven with the engine clock stopped");
    expect(!any || (init_done_ && !regs_.busy), "RAM driven while busy or initializing");
    expect(s.ren || s.raddr == 0, "read address not zero without a read");
    expect(s.wen != 0 || (s.waddr == 0 && s.wdata == 0), "write address or data not zero without a write");
    expect(s.wen != 3, "both halves written by one window write");
    expect(!(s.ren && s.wen), "window read and write in one cycle");
    expect(!s.ren || !secret_slot(s.raddr / kSlotWords), "secret slot read onto port A");
    if (s.wen != 0) {
      const uint64_t half = (s.wen & 2) ? (s.wdata >> 32) : (s.wdata & kLow);
      const uint64_t other = (s.wen & 2) ? (s.wdata & kLow) : (s.wdata >> 32);
      expect(half == other, "window write data not on both halves");
    }
  }

  void begin_access(bool write, uint32_t addr, uint32_t data) {
    cur_ = Access();
    cur_.active = true;
    cur_.write = write;
    cur_.addr = addr & 0xfff;
    cur_.data = data;
  }

  // What the spec says of the access: the address and the clock from its
  // setup phase, INIT and BUSY from the first cycle of its access phase. A
  // CTRL start or window access set up during INIT waits once for that verdict.
  void decode(bool clock_was_on) {
    const uint32_t word = cur_.addr & ~3u;
    const bool in_regs = word < 0x020;
    const bool ctrl = cur_.write && word == AL_KEX_REG_CTRL;
    const uint32_t code = cur_.data & AL_KEX_CTRL_CMD_MASK;
    const bool code_known = code >= 1 && code <= kLastCode;
    cur_.decoded = true;
    cur_.resolved = false;
    cur_.in_window = word >= AL_KEX_WIN_BASE && word < kWinEnd;
    cur_.listed = (in_regs && !(ctrl && !code_known)) || cur_.in_window;
    cur_.needs_idle = cur_.in_window || ctrl;
    cur_.init_hold = cur_.listed && cur_.needs_idle && !init_done_;
    cur_.ram_cycle = (clock_was_on ? 0 : 1) + (cur_.init_hold ? 1 : 0);
    cur_.phase = 0;
    cur_.waits = 0;
    cur_.extra_waits = 0;
  }

  void resolve() {
    const bool idle = init_done_ && !regs_.busy;
    cur_.resolved = true;
    cur_.refused = !cur_.listed || (cur_.needs_idle && !idle);
    cur_.window = cur_.in_window && !cur_.refused;
    cur_.start_ok = cur_.needs_idle && !cur_.in_window && !cur_.refused;
    cur_.expected_waits =
        cur_.extra_waits + (cur_.window ? cur_.ram_cycle + (cur_.write ? 0 : 2) : (cur_.init_hold ? 1 : 0));
  }

  uint32_t register_value(uint32_t word) const {
    switch (word) {
      case AL_KEX_REG_ID:
        return AL_KEX_ID_VALUE;
      case AL_KEX_REG_CTRL:
        return regs_.code;
      case AL_KEX_REG_STATUS:
        return (init_done_ ? 0 : AL_KEX_STATUS_INIT) | (regs_.busy ? AL_KEX_STATUS_BUSY : 0) |
               (regs_.done ? AL_KEX_STATUS_DONE : 0) | (top_->apb_eng_en ? AL_KEX_STATUS_CLK_ON : 0) |
               (regs_.err << AL_KEX_STATUS_ERR_SHIFT);
      case AL_KEX_REG_IRQ_STATUS:
        return regs_.irq_status ? AL_KEX_IRQ_DONE : 0;
      case AL_KEX_REG_IRQ_ENABLE:
        return regs_.irq_enable ? AL_KEX_IRQ_DONE : 0;
      case AL_KEX_REG_CMD_COUNT:
        return regs_.count;
      case AL_KEX_REG_CYCLES:
        return regs_.cycles;
      case AL_KEX_REG_HYST:
        return regs_.hyst;
      default:
        return 0;
    }
  }

  // Setup, wait and completion cycles of the access in flight
  void monitor_apb() {
    Val_kex_apb& t = *top_;
    if (!cur_.active || !t.psel) return;
    if (!t.penable || first_live_) {
      if (t.penable) {
        expect(!t.pready, "access completed in the first cycle after reset");
        decode(t.apb_eng_en);
        cur_.extra_waits = 1;
        cur_.waits++;
        cur_.phase = -1;
      } else {
        decode(t.apb_eng_en);
      }
      return;
    }
    if (!cur_.resolved) return;
    if (!t.pready) {
      expect(!t.pslverr, "pslverr in a wait state");
      cur_.waits++;
      return;
    }
    cur_.done = true;
    cur_.rdata = t.prdata;
    cur_.err = t.pslverr;
    const uint32_t word = cur_.addr & ~3u;
    if (!cur_.write && !cur_.refused) {
      if (cur_.window) {
        const uint32_t slot = (word - AL_KEX_WIN_BASE) / AL_KEX_WIN_SLOT_BYTES;
        const uint64_t value = exp_mem_[size_t(ram_index(word))];
        cur_.expected_rdata = secret_slot(slot) ? 0 : uint32_t(ram_half(word) ? value >> 32 : value & kLow);
      } else {
        cur_.expected_rdata = register_value(word);
      }
    }
  }

  // Register model at the rising edge that ends the current cycle
  void register_edge(const Sample& s) {
    Val_kex_apb& t = *top_;
    const bool completing = cur_.active && cur_.done && t.psel && t.penable && t.pready && cur_.phase >= 0;
    const bool busy_before = regs_.busy;
    const bool end = regs_.busy && s.done;
    const bool accept = completing && cur_.start_ok;
    const uint32_t word = cur_.addr & ~3u;
    const bool reg_write = completing && cur_.write && !cur_.refused;

    regs_.start = accept;
    if (accept) {
      regs_.busy = true;
      regs_.done = false;
      regs_.code = cur_.data & AL_KEX_CTRL_CMD_MASK;
      regs_.err = 0;
      regs_.cycles = 0;
    } else {
      if (end) {
        regs_.busy = false;
        regs_.done = true;
        regs_.err = s.err;
      }
      if (busy_before) regs_.cycles++;
    }
    if (end) regs_.count++;
    const bool clear = reg_write && word == AL_KEX_REG_IRQ_STATUS && (cur_.data & AL_KEX_IRQ_DONE);
    regs_.irq_status = (regs_.irq_status && !clear) || end;
    if (reg_write && word == AL_KEX_REG_IRQ_ENABLE) regs_.irq_enable = cur_.data & AL_KEX_IRQ_DONE;
    if (reg_write && word == AL_KEX_REG_HYST) regs_.hyst = cur_.data & AL_KEX_HYST_MASK;
    if (reg_write && cur_.window) {
      uint64_t& value = exp_mem_[size_t(ram_index(word))];
      value = ram_half(word) ? ((value & kLow) | (uint64_t(cur_.data) << 32))
                             : ((value & ~kLow) | cur_.data);
    }
    if (cur_.active && t.psel && t.penable) cur_.phase++;
  }

  // Engine clock edge: the RAM and the stand-in sequencer
  void engine_edge(const Sample& s, bool in_reset) {
    if (s.wen & 1) mem_[s.waddr & 0x7f] = (mem_[s.waddr & 0x7f] & ~kLow) | (s.wdata & kLow);
    if (s.wen & 2) mem_[s.waddr & 0x7f] = (mem_[s.waddr & 0x7f] & kLow) | (s.wdata & ~kLow);
    if (s.ren) rdata_ = mem_[s.raddr & 0x7f];
    if (in_reset) return;

    done_out_ = false;
    if (!init_done_) {
      expect(!s.start, "apb_cmd_start during initialization");
      if (--init_left_ == 0) {
        init_done_ = true;
        mem_.fill(0);
        exp_mem_.fill(0);
      }
    } else if (s.start) {
      expect(!seq_busy_, "apb_cmd_start while a command runs");
      seq_busy_ = true;
      seq_left_ = plan_len;
      seq_code_ = s.code;
      if (seq_left_ == 0) finish();
    } else if (seq_busy_) {
      // The ladder reads scalar words on port A, so the last read data can
      // hold a secret when the host next reads the window
      if (seq_left_ == 1) rdata_ = mem_[size_t(AL_KEX_SLOT_KEY * kSlotWords)] ^ 0x5a5a5a5a5a5a5a5aull;
      if (--seq_left_ == 0) finish();
    }
  }

  void finish() {
    seq_busy_ = false;
    done_out_ = true;
    err_out_ = plan_err;
    const bool results = plan_err == AL_KEX_ERR_NONE && seq_code_ >= AL_KEX_CMD_X25519 &&
                         seq_code_ <= AL_KEX_CMD_ECDSA_SIGN;
    for (int i = 0; i < kRamWords; i++) {
      const uint32_t slot = uint32_t(i / kSlotWords);
      uint64_t value = 0;
      if (results && (slot == AL_KEX_SLOT_RES0 || slot == AL_KEX_SLOT_RES1)) {
        value = (uint64_t(seq_code_) << 56) | (uint64_t(slot) << 48) | (uint64_t(i) << 32) |
                (0x9e3779b9u * uint32_t(regs_.count + 1));
      }
      mem_[size_t(i)] = value;
      exp_mem_[size_t(i)] = value;
    }
  }
};

// Tests

uint32_t random_window_addr(Env& env, bool readable_only) {
  uint32_t slot;
  do {
    slot = env.rng() % AL_KEX_WIN_SLOTS;
  } while (readable_only && secret_slot(slot));
  return AL_KEX_WIN_WORD(slot, env.rng() % AL_KEX_WIN_WORDS);
}

void test_reset_values(Env& env) {
  env.reset();
  env.expect_eq(env.read(AL_KEX_REG_ID), AL_KEX_ID_VALUE, "ID");
  env.expect_eq(env.read(AL_KEX_REG_STATUS), AL_KEX_STATUS_INIT | AL_KEX_STATUS_CLK_ON, "STATUS in init");
  env.expect_eq(env.read(AL_KEX_REG_CTRL), 0, "CTRL");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), 0, "IRQ_STATUS");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_ENABLE), 0, "IRQ_ENABLE");
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 0, "CMD_COUNT");
  env.expect_eq(env.read(AL_KEX_REG_CYCLES), 0, "CYCLES");
  env.expect_eq(env.read(AL_KEX_REG_HYST), AL_KEX_HYST_RESET, "HYST");
  env.expect(!env.top().irq, "irq after reset");
  env.wait_init();
  env.expect_eq(env.read(AL_KEX_REG_STATUS), AL_KEX_STATUS_CLK_ON, "STATUS after init");
  env.wait_clock_off();
  env.expect_eq(env.read(AL_KEX_REG_STATUS), 0, "STATUS with the clock stopped");
}

// Accesses around the release of the internal reset
void test_reset_release(Env& env) {
  Val_kex_apb& t = env.top();

  // Setup phase in the first cycle after reset
  env.idle_bus();
  env.reset(4);
  env.read_expect(AL_KEX_REG_ID, false, 0);

  // Setup phase while reset is held, access phase through the release
  env.idle_bus();
  t.psel = 1;
  t.paddr = AL_KEX_REG_HYST;
  t.pwrite = 1;
  t.pwdata = 3;
  t.eval();
  env.reset(2);
  t.penable = 1;
  int waits = 0;
  for (; waits < kWaitLimit; waits++) {
    t.eval();
    if (t.pready) break;
    env.tick();
  }
  env.expect(waits == 1, "access phase over the reset release did not wait exactly one cycle");
  env.expect(!t.pslverr, "pslverr on a register write after reset");
  env.tick();
  env.idle_bus();
  env.expect_eq(env.read(AL_KEX_REG_HYST), 3, "HYST written in the first cycle after reset");

  // Window and start in the first cycle after reset are refused, after the
  // wait for the INIT verdict
  env.reset(3);
  env.write_expect(AL_KEX_WIN_WORD(AL_KEX_SLOT_PX, 0), 0x1234, true, 1);
  env.reset(3);
  env.read_expect(AL_KEX_WIN_WORD(AL_KEX_SLOT_PX, 0), true, 1);
  env.reset(3);
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_CLEAR, true, 1);
  env.expect_eq(env.read(AL_KEX_REG_CTRL), 0, "CTRL after a refused start");

  // A long hold with psel up
  t.psel = 1;
  t.paddr = AL_KEX_REG_ID;
  t.pwrite = 0;
  env.reset(20);
  env.idle_bus();
  env.wait_init();
  env.read_expect(AL_KEX_REG_ID, false, 0);
}

void test_registers(Env& env) {
  env.write_expect(AL_KEX_REG_IRQ_ENABLE, 0xffffffffu, false, 0);
  env.expect_eq(env.read(AL_KEX_REG_IRQ_ENABLE), 1, "IRQ_ENABLE");
  env.write(AL_KEX_REG_IRQ_ENABLE, 0xfffffffeu);
  env.expect_eq(env.read(AL_KEX_REG_IRQ_ENABLE), 0, "IRQ_ENABLE");
  env.write_expect(AL_KEX_REG_HYST, 0x12345678u, false, 0);
  env.expect_eq(env.read(AL_KEX_REG_HYST), 0x78, "HYST");
  env.write(AL_KEX_REG_HYST, AL_KEX_HYST_RESET);

  // Read-only registers ignore writes without error
  const uint32_t read_only[] = {AL_KEX_REG_ID, AL_KEX_REG_STATUS, AL_KEX_REG_CMD_COUNT, AL_KEX_REG_CYCLES};
  for (uint32_t addr : read_only) {
    const uint32_t before = env.read(addr);
    env.write_expect(addr, ~before, false, 0);
    if (addr != AL_KEX_REG_STATUS) env.expect_eq(env.read(addr), before, "read-only register after a write");
  }
  env.write_expect(AL_KEX_REG_IRQ_STATUS, 0xffffffffu, false, 0);
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), 0, "IRQ_STATUS");

  // Byte address bits and strobes are ignored
  env.write(AL_KEX_REG_HYST + 3, 0x21);
  env.expect_eq(env.read(AL_KEX_REG_HYST + 1), 0x21, "HYST through an unaligned address");
}

void test_unlisted(Env& env) {
  std::vector<uint32_t> addrs;
  for (uint32_t a = 0x020; a < AL_KEX_WIN_BASE; a += 4) addrs.push_back(a);
  for (uint32_t a = kWinEnd; a < 0x200; a += 4) addrs.push_back(a);
  for (int i = 0; i < 64; i++) addrs.push_back(0x200 + 4 * (env.rng() % ((0x1000 - 0x200) / 4)));
  addrs.push_back(0xffc);
  for (uint32_t a : addrs) {
    Access r = env.read_expect(a, true, 0);
    env.expect_eq(r.rdata, 0, "unlisted read");
    env.write_expect(a, 0xffffffffu, true, 0);
  }
  env.expect_eq(env.read(AL_KEX_REG_HYST), AL_KEX_HYST_RESET, "HYST after unlisted writes");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_ENABLE), 0, "IRQ_ENABLE after unlisted writes");
  env.expect_eq(env.read(AL_KEX_REG_CTRL), 0, "CTRL after unlisted writes");
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 0, "CMD_COUNT after unlisted writes");
}

void test_commands(Env& env) {
  uint32_t count = 0;
  for (int round = 0; round < 3; round++) {
    for (uint32_t code = AL_KEX_CMD_X25519; code <= kLastCode; code++) {
      const int length = int(env.rng() % 60);
      const uint32_t error = env.rng() % 8;
      const uint32_t upper = round == 1 ? (env.rng() & ~AL_KEX_CTRL_CMD_MASK) : 0;
      env.start(code | upper, length, error);
      const uint32_t status = env.read(AL_KEX_REG_STATUS);
      env.expect(length < 2 || (status & AL_KEX_STATUS_BUSY), "BUSY clear while the command runs");
      env.expect((status & AL_KEX_STATUS_CLK_ON) || !(status & AL_KEX_STATUS_BUSY), "clock off while busy");
      env.wait_command();
      count++;
      env.run(int(env.rng() % 12));
      env.expect_eq(env.read(AL_KEX_REG_CYCLES), uint32_t(length + 2), "CYCLES");
      env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), count, "CMD_COUNT");
      env.expect_eq(env.read(AL_KEX_REG_CTRL), code, "CTRL");
      const uint32_t done = env.read(AL_KEX_REG_STATUS);
      env.expect_eq(done & ~AL_KEX_STATUS_CLK_ON, AL_KEX_STATUS_DONE | (error << AL_KEX_STATUS_ERR_SHIFT),
                    "STATUS after a command");
      env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), AL_KEX_IRQ_DONE, "IRQ_STATUS after a command");
      env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
    }
  }

  // DONE and ERR clear at the next start, CYCLES counts from zero again
  env.start(AL_KEX_CMD_CLEAR, 30, AL_KEX_ERR_NONE);
  env.expect_eq(env.read(AL_KEX_REG_STATUS) & ~AL_KEX_STATUS_CLK_ON, AL_KEX_STATUS_BUSY, "STATUS at a start");
  env.expect(env.read(AL_KEX_REG_CYCLES) < 10, "CYCLES not cleared at the start");
  env.wait_command();
}

void test_refused_starts(Env& env) {
  const uint32_t unknown[] = {0, 7, 8, 9, 10, 11, 12, 13, 14, 15, 0xfffffff0u, 0x10u};
  for (uint32_t code : unknown) {
    env.write_expect(AL_KEX_REG_CTRL, code, true, 0);
    env.run(3);
  }
  env.expect_eq(env.read(AL_KEX_REG_CTRL), 0, "CTRL after unknown codes");
  env.expect_eq(env.read(AL_KEX_REG_STATUS) & ~AL_KEX_STATUS_CLK_ON, 0, "STATUS after unknown codes");

  // While busy, known and unknown codes alike
  env.start(AL_KEX_CMD_P256_ECDH, 80, AL_KEX_ERR_POINT_INVALID);
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_X25519, true, 0);
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_CLEAR, true, 0);
  env.write_expect(AL_KEX_REG_CTRL, 0, true, 0);
  env.expect_eq(env.read(AL_KEX_REG_CTRL), AL_KEX_CMD_P256_ECDH, "CTRL while busy");
  env.wait_command();
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 1, "CMD_COUNT after refused starts");
  env.expect_eq(env.read(AL_KEX_REG_CYCLES), 82, "CYCLES after refused starts");

  // BUSY is judged in the access phase. With the access phase in the last
  // BUSY cycle the start is refused, one cycle later it is taken.
  const int length = 6;
  env.start(AL_KEX_CMD_CLEAR, length, AL_KEX_ERR_NONE);
  env.run(length);
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_X25519, true, 0);
  env.wait_command();
  env.start(AL_KEX_CMD_CLEAR, length, AL_KEX_ERR_NONE);
  env.run(length + 1);
  env.expect(env.regs().busy, "setup phase not in the last BUSY cycle");
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_X25519, false, 0);
  env.expect(env.regs().busy, "start in the cycle after BUSY not taken");
  env.wait_command();

  // While initializing
  env.reset();
  for (uint32_t code = AL_KEX_CMD_X25519; code <= kLastCode; code++) {
    env.write_expect(AL_KEX_REG_CTRL, code, true, 1);
  }
  env.write_expect(AL_KEX_REG_CTRL, 0, true, 0);
  env.expect(!env.init_done(), "initialization too short for the test");
  env.wait_init();
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 0, "CMD_COUNT after starts in init");
}

void test_window_refused(Env& env) {
  const uint32_t px = AL_KEX_WIN_WORD(AL_KEX_SLOT_PX, 1);
  env.write(px, 0xcafef00d);

  // While busy
  env.start(AL_KEX_CMD_P256_KEYGEN, 120, AL_KEX_ERR_KEY_RANGE);
  for (int i = 0; i < 10; i++) {
    const uint32_t addr = random_window_addr(env, false);
    env.write_expect(addr, env.rng(), true, 0);
    Access refused = env.read_expect(addr, true, 0);
    env.expect_eq(refused.rdata, 0, "refused window read");
  }
  env.wait_command();

  // Setup phase in the last BUSY cycle, access phase idle
  const int length = 30;
  env.start(AL_KEX_CMD_P256_KEYGEN, length, AL_KEX_ERR_NONE);
  env.run(length + 1);
  env.write_expect(px, 0x600dcafe, false, 0);
  env.start(AL_KEX_CMD_CLEAR, length, AL_KEX_ERR_NONE);
  env.run(length);
  env.read_expect(px, true, 0);
  env.run(1);
  Access r = env.read_expect(px, false, 2);
  env.expect_eq(r.rdata, 0, "PX after CLEAR");

  // The same at the end of initialization
  env.reset();
  while (env.init_left() > 2) env.tick();
  env.write_expect(px, 0x11, true, 1);
  env.write_expect(px, 0x22, false, 0);
  env.expect_eq(env.read(px), 0x22, "PX written in the cycle INIT falls");

  // Setup phase in the last INIT cycle, taken in the first idle one
  env.reset();
  while (env.init_left() > 1) env.tick();
  env.write_expect(px, 0x33, false, 1);
  env.expect_eq(env.read(px), 0x33, "PX written from the last INIT cycle");
  env.reset();
  while (env.init_left() > 1) env.tick();
  env.read_expect(px, false, 3);
  env.reset();
  while (env.init_left() > 1) env.tick();
  env.plan_len = 4;
  env.plan_err = AL_KEX_ERR_NONE;
  env.write_expect(AL_KEX_REG_CTRL, AL_KEX_CMD_CLEAR, false, 1);
  env.wait_command();

  // While initializing
  env.reset();
  for (int i = 0; i < 6; i++) {
    const uint32_t addr = random_window_addr(env, false);
    env.write_expect(addr, env.rng(), true, 1);
    env.read_expect(addr, true, 1);
  }
  env.wait_init();
  for (int i = 0; i < kRamWords; i++) env.expect(env.mem(i) == 0, "RAM written by a refused access");
}

void test_irq(Env& env) {
  env.write(AL_KEX_REG_IRQ_ENABLE, AL_KEX_IRQ_DONE);
  env.start(AL_KEX_CMD_X25519, 20, AL_KEX_ERR_NONE);
  env.expect(!env.top().irq, "irq while busy");
  env.wait_command();
  env.top().eval();
  env.expect(env.top().irq, "irq low after a command");
  env.write(AL_KEX_REG_IRQ_ENABLE, 0);
  env.top().eval();
  env.expect(!env.top().irq, "irq high with IRQ_ENABLE clear");
  env.write(AL_KEX_REG_IRQ_ENABLE, AL_KEX_IRQ_DONE);
  env.write(AL_KEX_REG_IRQ_STATUS, 0);
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), AL_KEX_IRQ_DONE, "IRQ_STATUS after writing 0");
  env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
  env.top().eval();
  env.expect(!env.top().irq, "irq after W1C");

  // A clearing write in the cycle BUSY falls loses to the new event
  const int length = 25;
  env.start(AL_KEX_CMD_CLEAR, length, AL_KEX_ERR_NONE);
  env.run(length);
  env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
  env.expect(!env.regs().busy, "command length differs from the plan");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), AL_KEX_IRQ_DONE, "IRQ_STATUS after a clear in the done cycle");

  // One cycle later the clear wins
  env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
  env.start(AL_KEX_CMD_CLEAR, length, AL_KEX_ERR_NONE);
  env.run(length + 1);
  env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), 0, "IRQ_STATUS after a clear past the done cycle");

  // Every error code raises it
  for (uint32_t error = 0; error < 8; error++) {
    env.start(AL_KEX_CMD_ECDSA_VERIFY, 3, error);
    env.wait_command();
    env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), AL_KEX_IRQ_DONE, "IRQ_STATUS with an error code");
    env.write(AL_KEX_REG_IRQ_STATUS, AL_KEX_IRQ_DONE);
  }
}

void test_window_data(Env& env) {
  for (int i = 0; i < 400; i++) {
    const uint32_t addr = random_window_addr(env, false);
    if (env.rng() % 2) {
      env.write(addr, env.rng());
    } else {
      env.read(addr);
    }
    env.run(int(env.rng() % 4));
  }
  for (uint32_t slot = 0; slot < AL_KEX_WIN_SLOTS; slot++) {
    for (uint32_t word = 0; word < AL_KEX_WIN_WORDS; word++) {
      const uint32_t addr = AL_KEX_WIN_WORD(slot, word);
      const uint32_t value = env.rng();
      env.write(addr, value);
      const uint32_t got = env.read(addr);
      env.expect_eq(got, secret_slot(slot) ? 0 : value, "window word");
    }
  }
  for (int i = 0; i < kRamWords; i++) env.expect(env.mem(i) == env.expected_mem(i), "RAM differs from the writes");
}

// Finding K1: window accesses after the engine clock has stopped
void test_window_gated(Env& env) {
  const uint32_t key = AL_KEX_WIN_WORD(AL_KEX_SLOT_KEY, 0);
  const uint32_t px = AL_KEX_WIN_WORD(AL_KEX_SLOT_PX, 0);
  const int gaps[] = {0, 1, 2, 3, 9, 40, 300, 2000};

  env.write(AL_KEX_REG_HYST, 0);
  env.wait_clock_off();
  for (int i = 0; i < 8; i++) {
    env.run(gaps[i]);
    env.write_expect(key + 4 * uint32_t(i), 0x11110000u + uint32_t(i), false, 1);
    env.run(gaps[7 - i]);
    env.write_expect(px + 4 * uint32_t(i), 0x22220000u + uint32_t(i), false, 1);
  }
  env.wait_clock_off();
  env.run(500);
  for (int i = 0; i < 8; i++) {
    env.run(gaps[i]);
    Access r = env.read_expect(px + 4 * uint32_t(i), false, 3);
    env.expect_eq(r.rdata, 0x22220000u + uint32_t(i), "PX read with the clock stopped");
    r = env.read_expect(key + 4 * uint32_t(i), false, 3);
    env.expect_eq(r.rdata, 0, "KEY read with the clock stopped");
  }
  for (int i = 0; i < kSlotWords; i++) {
    const uint64_t want = (uint64_t(0x11110000u + 2 * i + 1) << 32) | (0x11110000u + 2 * i);
    env.expect(env.mem(AL_KEX_SLOT_KEY * kSlotWords + i) == want, "KEY word lost with the clock stopped");
  }

  // A command then a long gap, results read back cold
  env.start(AL_KEX_CMD_P256_KEYGEN, 50, AL_KEX_ERR_NONE);
  env.wait_command();
  env.wait_clock_off();
  env.run(1000);
  for (uint32_t word = 0; word < AL_KEX_WIN_WORDS; word++) {
    const uint32_t addr = AL_KEX_WIN_WORD(AL_KEX_SLOT_RES0, word);
    Access r = env.read_expect(addr, false, 3);
    env.expect(r.rdata != 0, "RES0 word read as zero");
  }

  // With hysteresis a burst wakes the clock once
  env.write(AL_KEX_REG_HYST, 8);
  env.wait_clock_off();
  env.write_expect(px, 1, false, 1);
  for (int i = 1; i < 8; i++) env.write_expect(px + 4 * uint32_t(i), uint32_t(i), false, 0);
  env.run(7);
  env.read_expect(px, false, 2);
  env.run(8);
  env.read_expect(px, false, 3);
  env.read_expect(px + 4, false, 2);
  env.run(6);
  env.write_expect(px + 8, 5, false, 0);

  // Refused accesses do not wake the clock, and wait only for the INIT verdict
  env.wait_clock_off();
  env.start(AL_KEX_CMD_CLEAR, 200, AL_KEX_ERR_NONE);
  env.read_expect(px, true, 0);
  env.wait_command();
  env.write(AL_KEX_REG_HYST, 0);
  env.reset();
  env.read_expect(px, true, 1);
  env.wait_init();
  env.wait_clock_off();
  env.read_expect(AL_KEX_REG_ID, false, 0);
  env.run(2);
  env.top().eval();
  env.expect(!env.clock_on(), "a register read woke the engine clock");
}

// Cycles the clock stays on after the last activity
int count_hold(Env& env) {
  int on = 0;
  for (int i = 0; i < 400; i++) {
    env.top().eval();
    if (!env.clock_on()) break;
    on++;
    env.tick();
  }
  return on;
}

void test_hysteresis(Env& env) {
  const uint32_t px = AL_KEX_WIN_WORD(AL_KEX_SLOT_PX, 2);
  const uint32_t holds[] = {0, 1, 2, 8, 37, 255};
  for (uint32_t hold : holds) {
    char what[64];
    env.write(AL_KEX_REG_HYST, hold);
    env.wait_clock_off();
    env.write(px, hold);
    std::snprintf(what, sizeof what, "clock cycles after a window write, HYST %u", hold);
    env.expect_eq(uint32_t(count_hold(env)), hold, what);

    // The completion cycle of a read is the first of its HYST cycles
    env.read(px);
    std::snprintf(what, sizeof what, "clock cycles after a window read, HYST %u", hold);
    env.expect_eq(uint32_t(count_hold(env)), hold == 0 ? 0 : hold - 1, what);

    env.start(AL_KEX_CMD_CLEAR, 12, AL_KEX_ERR_NONE);
    while (env.regs().busy) env.tick();
    std::snprintf(what, sizeof what, "clock cycles after a command, HYST %u", hold);
    env.expect_eq(uint32_t(count_hold(env)), hold, what);
  }

  // After initialization the cycle INIT falls counts as activity
  env.reset();
  env.write(AL_KEX_REG_HYST, 4);
  env.wait_init();
  env.expect_eq(uint32_t(count_hold(env)), 4 + 1, "clock cycles after initialization");
}

// A start with the clock stopped takes as long as one with it running
void test_cycles(Env& env) {
  for (uint32_t hyst : {0u, 3u, 8u}) {
    env.write(AL_KEX_REG_HYST, hyst);
    for (int length : {0, 1, 2, 7, 100, 3000}) {
      env.wait_clock_off();
      env.run(int(env.rng() % 50));
      env.start(AL_KEX_CMD_X25519, length, AL_KEX_ERR_NONE);
      env.wait_command();
      env.expect_eq(env.read(AL_KEX_REG_CYCLES), uint32_t(length + 2), "CYCLES from a stopped clock");
      env.start(AL_KEX_CMD_X25519, length, AL_KEX_ERR_NONE);
      env.wait_command();
      env.expect_eq(env.read(AL_KEX_REG_CYCLES), uint32_t(length + 2), "CYCLES from a running clock");
    }
  }
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 36, "CMD_COUNT");

  // CYCLES counts while the command runs
  env.start(AL_KEX_CMD_CLEAR, 400, AL_KEX_ERR_NONE);
  uint32_t last = 0;
  for (int i = 0; i < 10; i++) {
    const uint32_t now = env.read(AL_KEX_REG_CYCLES);
    env.expect(now > last, "CYCLES not counting while busy");
    last = now;
  }
  env.wait_command();
}

void test_reset_mid_command(Env& env) {
  env.write(AL_KEX_REG_IRQ_ENABLE, AL_KEX_IRQ_DONE);
  env.write(AL_KEX_REG_HYST, 17);
  env.write(AL_KEX_WIN_WORD(AL_KEX_SLOT_HASH, 0), 0xabcdef01u);
  env.start(AL_KEX_CMD_ECDSA_SIGN, 500, AL_KEX_ERR_NONE);
  env.run(100);
  env.reset(5);
  env.expect_eq(env.read(AL_KEX_REG_STATUS), AL_KEX_STATUS_INIT | AL_KEX_STATUS_CLK_ON, "STATUS after reset");
  env.expect_eq(env.read(AL_KEX_REG_CTRL), 0, "CTRL after reset");
  env.expect_eq(env.read(AL_KEX_REG_CYCLES), 0, "CYCLES after reset");
  env.expect_eq(env.read(AL_KEX_REG_HYST), AL_KEX_HYST_RESET, "HYST after reset");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_ENABLE), 0, "IRQ_ENABLE after reset");
  env.read_expect(AL_KEX_WIN_WORD(AL_KEX_SLOT_HASH, 0), true, 1);
  env.wait_init();
  env.run(600);
  env.expect_eq(env.read(AL_KEX_REG_CMD_COUNT), 0, "CMD_COUNT after an abandoned command");
  env.expect_eq(env.read(AL_KEX_REG_IRQ_STATUS), 0, "IRQ_STATUS after an abandoned command");
  env.expect_eq(env.read(AL_KEX_WIN_WORD(AL_KEX_SLOT_HASH, 0)), 0, "HASH after reset");
  env.start(AL_KEX_CMD_X25519, 9, AL_KEX_ERR_NONE);
  env.wait_command();
  env.expect_eq(env.read(AL_KEX_REG_CYCLES), 11, "CYCLES after an abandoned command");
}

void test_secret_slots(Env& env) {
  for (uint32_t slot : {uint32_t(AL_KEX_SLOT_KEY), uint32_t(AL_KEX_SLOT_NONCE)}) {
    for (uint32_t word = 0; word < AL_KEX_WIN_WORDS; word++) {
      env.write(AL_KEX_WIN_WORD(slot, word), 0xdead0000u | (slot << 8) | word);
    }
  }
  for (uint32_t slot : {uint32_t(AL_KEX_SLOT_KEY), uint32_t(AL_KEX_SLOT_NONCE)}) {
    for (uint32_t word = 0; word < AL_KEX_WIN_WORDS; word++) {
      env.expect_eq(env.read(AL_KEX_WIN_WORD(slot, word)), 0, "secret word");
      const uint64_t value = env.mem(int(slot) * kSlotWords + int(word / 2));
      const uint32_t half = uint32_t(word % 2 ? value >> 32 : value & kLow);
      env.expect_eq(half, 0xdead0000u | (slot << 8) | word, "secret word in the RAM");
    }
  }

  // The stand-in leaves a key word on port A at the end of the command
  env.start(AL_KEX_CMD_ECDSA_SIGN, 40, AL_KEX_ERR_NONE);
  env.wait_command();
  for (uint32_t word = 0; word < AL_KEX_WIN_WORDS; word++) {
    env.expect_eq(env.read(AL_KEX_WIN_WORD(AL_KEX_SLOT_KEY, word)), 0, "KEY after a command");
    env.expect_eq(env.read(AL_KEX_WIN_WORD(AL_KEX_SLOT_NONCE, word)), 0, "NONCE after a command");
  }
}

// Random traffic against the model
void test_random(Env& env) {
  const uint32_t hysts[] = {0, 1, 3, 8, 20};
  for (int i = 0; i < 3000; i++) {
    const uint32_t pick = env.rng() % 100;
    if (pick < 40) {
      const uint32_t addr = random_window_addr(env, false);
      if (env.rng() % 2) {
        env.write(addr, env.rng());
      } else {
        env.read(addr);
      }
    } else if (pick < 50) {
      env.plan_len = int(env.rng() % 80);
      env.plan_err = env.rng() % 8;
      env.write(AL_KEX_REG_CTRL, env.rng() % 9);
    } else if (pick < 75) {
      env.read(4 * (env.rng() % 8));
    } else if (pick < 80) {
      env.write(AL_KEX_REG_HYST, hysts[env.rng() % 5]);
    } else if (pick < 85) {
      env.write(AL_KEX_REG_IRQ_ENABLE, env.rng());
    } else if (pick < 90) {
      env.write(AL_KEX_REG_IRQ_STATUS, env.rng());
    } else if (pick < 93) {
      const uint32_t addr = 0x020 + 4 * (env.rng() % 1016);
      if (addr < AL_KEX_WIN_BASE || addr >= kWinEnd) env.apb(env.rng() % 2, addr, env.rng());
    } else {
      env.run(int(env.rng() % 40));
    }
    if (env.rng() % 4 == 0) env.run(int(env.rng() % 12));
  }
  env.wait_command();
  for (int i = 0; i < kRamWords; i++) env.expect(env.mem(i) == env.expected_mem(i), "RAM differs from the model");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 7;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = uint32_t(std::strtoul(argv[i] + 6, nullptr, 10));
  }

  struct Test {
    const char* name;
    void (*run)(Env&);
  };
  const Test tests[] = {
      {"reset_values", test_reset_values},
      {"reset_release", test_reset_release},
      {"registers", test_registers},
      {"unlisted", test_unlisted},
      {"commands", test_commands},
      {"refused_starts", test_refused_starts},
      {"window_refused", test_window_refused},
      {"irq", test_irq},
      {"window_data", test_window_data},
      {"window_gated", test_window_gated},
      {"hysteresis", test_hysteresis},
      {"cycles", test_cycles},
      {"reset_mid_command", test_reset_mid_command},
      {"secret_slots", test_secret_slots},
      {"random", test_random},
  };

  int passed = 0;
  int failed = 0;
  Env env(seed);
  for (const Test& test : tests) {
    env.begin_test(test.name);
    test.run(env);
    if (env.failures > kMaxPrints) {
      std::printf("FAIL %s: %d more failing checks\n", test.name, env.failures - kMaxPrints);
    }
    (env.failures == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
