// Top-level environment of al_pcl
#include "pcl_env.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>

#include "Vpcl.h"
#include "Vpcl__Dpi.h"
#include "verilated.h"
#ifdef PCL_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {
pcl::Env* probe_env = nullptr;
}

// Called by the bound probe at every rising edge of clk
void pcl_tb_clk_en(svBit enabled) {
  if (probe_env) probe_env->clock_probe(enabled);
}

namespace pcl {

namespace {

constexpr int kMaxErrorsShown = 30;
constexpr uint64_t kSyncEdges = 2;
constexpr uint64_t kDefaultLimit = 3000000;
constexpr uint64_t kNoProgress = 20000;

// Field names and widths of a +vectors file, matched by dv/gate/al_pcl_replay_tb.v
constexpr const char* kVectorHeader =
    "cycle rst_n s_axis_tvalid s_axis_tdata:64 s_axis_tkeep:8 s_axis_tlast s_axis_tuser:9 m_axis_tready "
    "psel penable pwrite paddr:12 pwdata:32 pstrb:4 | s_axis_tready m_axis_tvalid m_axis_tdata:64 "
    "m_axis_tkeep:8 m_axis_tlast m_axis_tuser:17 prdata:32 pready pslverr irq";

bool has_ports(uint8_t proto) { return proto == 6 || proto == 17 || proto == 132; }

std::string hex_head(const std::vector<uint8_t>& b, size_t n = 24) {
  std::string s;
  char buf[4];
  for (size_t i = 0; i < b.size() && i < n; i++) {
    snprintf(buf, sizeof buf, "%02x", b[i]);
    s += buf;
  }
  if (b.size() > n) s += "..";
  return s;
}

}  // namespace

Env::Env(const std::string& test_name, uint64_t seed_value, int argc, char** argv)
    : test(test_name), seed(seed_value), rng(seed_value * 0x9E3779B97F4A7C15ull ^ std::hash<std::string>()(test_name)) {
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_ = new Vpcl(ctx_, "top");
  probe_env = this;
#ifdef PCL_TRACE
  // Waveform of a build with PCL_TRACE=1, written where PCL_TB_VCD points
  if (const char* path = getenv("PCL_TB_VCD")) {
    ctx_->traceEverOn(true);
    vcd_ = new VerilatedVcdC;
    top_->trace(vcd_, 99);
    vcd_->open(path);
  }
#endif
  deadline_ = kDefaultLimit;
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], "+vectors=", 9)) continue;
    vectors_ = fopen(argv[i] + 9, "w");
    if (!vectors_) fatal("cannot write %s", argv[i] + 9);
    fprintf(vectors_, "%s\n", kVectorHeader);
  }

  // Power up from random state with rst_n high for a few cycles, so that the
  // fall of rst_n is an edge on the internal reset that every flop sees
  ctx_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
  }
  rst_n_ = false;
  top_->rst_n = 0;
  top_->eval();
  ctx_->timeInc(1);
  model.reset();
  host.reset();
}

Env::~Env() {
  probe_env = nullptr;
  if (vectors_) fclose(vectors_);
#ifdef PCL_TRACE
  if (vcd_) {
    vcd_->close();
    delete vcd_;
  }
#endif
  top_->final();
  delete top_;
  delete ctx_;
}

void Env::error(const char* fmt, ...) {
  errors++;
  if (errors > kMaxErrorsShown) return;
  va_list ap;
  va_start(ap, fmt);
  printf("ERROR @%llu: ", static_cast<unsigned long long>(cycle));
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  if (errors == kMaxErrorsShown) printf("further errors not shown\n");
}

void Env::note(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  printf("note @%llu: ", static_cast<unsigned long long>(cycle));
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
}

void Env::fatal(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  printf("FATAL @%llu: ", static_cast<unsigned long long>(cycle));
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  printf("FAIL %s (%d errors before)\n", test.c_str(), errors);
  fflush(stdout);
  if (vectors_) fclose(vectors_);
#ifdef PCL_TRACE
  if (vcd_) vcd_->close();
#endif
  top_->final();
  std::_Exit(2);
}

bool Env::s_ready() const { return top_->s_axis_tready; }
bool Env::m_valid() const { return top_->m_axis_tvalid; }

void Env::clock_probe(bool enabled) {
  if (clk_en_now && !enabled) clk_en_fell = cycle;
  if (!clk_en_now && enabled) clk_en_rises++;
  clk_en_now = enabled;
  if (enabled) stats.clk_en++;
}

void Env::start_stats() { stats = Stats{}; }

uint64_t Env::plusarg(const char* name, uint64_t fallback) const {
  const std::string prefix = std::string(name) + "=";
  const char* match = ctx_->commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return strtoull(match + 1 + prefix.size(), nullptr, 0);
}

// Simulation

void Env::drive() {
  top_->rst_n = rst_n_;

  // APB, noise on the bus while idle
  top_->psel = psel_;
  top_->penable = penable_;
  if (psel_) {
    top_->pwrite = pwrite_;
    top_->paddr = paddr_;
    top_->pwdata = pwdata_;
  } else if (!hold_idle_inputs) {
    const uint64_t noise = rng.next();
    top_->pwrite = noise & 1;
    top_->paddr = uint16_t(noise >> 8) & 0xfff;
    top_->pwdata = uint32_t(noise >> 32);
    top_->pstrb = uint8_t(noise >> 24) & 0xf;
  }

  // s_axis, a beat held until taken
  if (line_bits > 0) credit_ = std::min(credit_ + line_bits, 256.0);
  if (!presenting_) {
    if (!current_) {
      if (queue_.empty() && refill) refill();
      if (!queue_.empty() && cycle >= queue_.front().not_before) {
        staged_ = std::move(queue_.front());
        queue_.pop_front();
        current_ = &staged_;
        beat_ = 0;
      }
    }
    if (current_) {
      bool go = !rng.chance(valid_gap);
      const size_t left = current_->bytes.size() - beat_ * 8;
      if (line_bits > 0 && credit_ < double(std::min<size_t>(left, 8) * 8)) go = false;
      presenting_ = go;

      // The beat is fixed here and held until taken; bytes past tkeep and the
      // tuser of later beats are noise
      if (presenting_) {
        TxPacket& p = *current_;
        const size_t at = beat_ * 8;
        const size_t n = std::min<size_t>(p.bytes.size() - at, 8);
        const uint64_t noise = rng.next();
        uint64_t data = rng.next();
        for (size_t i = 0; i < n; i++) {
          data &= ~(0xffull << (8 * i));
          data |= uint64_t(p.bytes[at + i]) << (8 * i);
        }
        beat_data_ = data;
        beat_keep_ = uint8_t((1u << n) - 1);
        beat_last_ = at + n == p.bytes.size();
        beat_user_ = beat_ == 0 ? uint16_t((p.prot ? 0x100 : 0) | p.sa) : uint16_t(noise >> 7) & 0x1ff;
        if (beat_ == 0 && !p.offered) p.offered = cycle;
      }
    }
  }
  const uint64_t noise = rng.next();
  if (presenting_) {
    top_->s_axis_tvalid = 1;
    top_->s_axis_tdata = beat_data_;
    top_->s_axis_tkeep = beat_keep_;
    top_->s_axis_tlast = beat_last_;
    top_->s_axis_tuser = beat_user_;
  } else if (hold_idle_inputs) {
    top_->s_axis_tvalid = 0;
  } else {
    top_->s_axis_tvalid = 0;
    top_->s_axis_tdata = rng.next();
    top_->s_axis_tkeep = uint8_t(noise);
    top_->s_axis_tlast = (noise >> 8) & 1;
    top_->s_axis_tuser = uint16_t(noise >> 16) & 0x1ff;
  }

  top_->m_axis_tready = cycle >= stall_until && (ready_chance >= 1.0 || rng.chance(ready_chance));
}

void Env::sample() {
  const bool resetting = in_reset();

  // APB
  if (psel_ && penable_ && top_->pready && !apb_done_) {
    apb_done_ = true;
    apb_rdata_ = top_->prdata;
    apb_err_ = top_->pslverr;
  }

  // Nothing is accepted or sent while the logic behind a port is in reset
  if (resetting) {
    if (top_->s_axis_tready && protocol_errors_++ < 5) error("s_axis_tready high in reset");
    if (top_->m_axis_tvalid && protocol_errors_++ < 5) error("m_axis_tvalid high in reset");
    if (top_->pready && protocol_errors_++ < 5) error("pready high in reset");
    if (top_->irq && protocol_errors_++ < 5) error("irq high in reset");
  } else {
    bool known = false;
    const bool expected = model.irq(cycle, &known);
    if (known && bool(top_->irq) != expected && irq_errors_++ < 5)
      error("irq is %d, the model expects %d (IRQ_STATUS.DONE %s, IRQ_ENABLE %s)", top_->irq, expected,
            expected ? "set" : "clear or masked", expected ? "set" : "either");
  }

  // s_axis
  if (presenting_ && top_->s_axis_tready) {
    TxPacket* p = current_;
    if (beat_ == 0) {
      p->first = cycle;
      inflight_.push_back(std::move(*p));
      p = current_ = &inflight_.back();
    }
    const size_t beats = (p->bytes.size() + 7) / 8;
    const size_t key_beat = p->parse.malformed ? beats - 1 : size_t(p->parse.need - 1) / 8;
    if (beat_ == key_beat) p->key_beat = cycle;
    const size_t n = std::min<size_t>(p->bytes.size() - beat_ * 8, 8);
    if (line_bits > 0) credit_ -= double(n * 8);
    beat_++;
    presenting_ = false;
    if (beat_ == beats) {
      p->last = cycle;
      p->complete = true;
      current_ = nullptr;
    }
    if (!stats.in_beats) stats.first_in = cycle;
    stats.in_beats++;
    stats.last_in = cycle;
    if (first_accept_after_release_ == ~0ull) first_accept_after_release_ = cycle;
    last_progress_ = cycle;
  } else if (presenting_ && stats.in_beats) {
    stats.in_stalls++;
  }

  // m_axis
  if (top_->m_axis_tvalid) {
    if (m_hold_ && (top_->m_axis_tdata != m_data_prev_ || top_->m_axis_tkeep != m_keep_prev_ ||
                    top_->m_axis_tuser != m_user_prev_ || bool(top_->m_axis_tlast) != m_last_prev_) &&
        protocol_errors_++ < 5)
      error("m_axis changed its beat while tready was low");
    if (top_->m_axis_tready) {
      const uint32_t keep = top_->m_axis_tkeep;
      const bool last = top_->m_axis_tlast;
      if ((keep == 0 || (keep & (keep + 1)) != 0 || (!last && keep != 0xff)) && protocol_errors_++ < 5)
        error("m_axis_tkeep 0x%02x on a %s beat", keep, last ? "last" : "middle");
      if (rx_bytes_.empty()) {
        rx_first_ = cycle;
        rx_user_ = top_->m_axis_tuser;
      } else if (top_->m_axis_tuser != rx_user_ && protocol_errors_++ < 5) {
        error("m_axis_tuser changed inside a packet, 0x%05x then 0x%05x", rx_user_, top_->m_axis_tuser);
      }
      for (int i = 0; i < 8; i++)
        if (keep & (1u << i)) rx_bytes_.push_back(uint8_t(top_->m_axis_tdata >> (8 * i)));
      if (!stats.out_beats) stats.first_out = cycle;
      stats.out_beats++;
      stats.last_out = cycle;
      last_progress_ = cycle;
      m_hold_ = false;
      if (last) on_output();
    } else {
      m_hold_ = true;
      m_data_prev_ = top_->m_axis_tdata;
      m_keep_prev_ = top_->m_axis_tkeep;
      m_user_prev_ = top_->m_axis_tuser;
      m_last_prev_ = top_->m_axis_tlast;
    }
  } else {
    if (m_hold_ && !resetting && protocol_errors_++ < 5) error("m_axis_tvalid fell before tready");
    m_hold_ = false;
  }
}

void Env::tick() {
  drive();
  top_->eval();
  sample();
  if (vectors_) record();
  top_->clk = 1;
  top_->eval();
  dump();
  ctx_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  dump();
  ctx_->timeInc(1);
  cycle++;
  stats.cycles++;

  // Bound checkers run from the end of the internal reset
  if (cycle == released_) ctx_->assertOn(true);
  model.finish_if_done(cycle);
  if (ctx_->gotFinish() || ctx_->gotError()) fatal("simulation stopped by an assertion or $stop");
  if (cycle > deadline_) fatal("watchdog: the test ran past its cycle limit");
  const bool waiting = !inflight_.empty() || presenting_;
  if (!waiting || stall_until > cycle || in_reset()) last_progress_ = cycle;
  if (cycle - last_progress_ > kNoProgress)
    fatal("watchdog: no beat in or out for %llu cycles with %zu packets in flight",
          static_cast<unsigned long long>(kNoProgress), inflight_.size());
}

void Env::dump() {
#ifdef PCL_TRACE
  if (vcd_) vcd_->dump(ctx_->time());
#endif
}

// Inputs as driven and outputs just before the rising edge
void Env::record() {
  fprintf(vectors_, "%llu %x %x %llx %x %x %x %x %x %x %x %x %x %x", static_cast<unsigned long long>(cycle),
          top_->rst_n, top_->s_axis_tvalid, static_cast<unsigned long long>(top_->s_axis_tdata), top_->s_axis_tkeep,
          top_->s_axis_tlast, top_->s_axis_tuser, top_->m_axis_tready, top_->psel, top_->penable, top_->pwrite,
          top_->paddr, top_->pwdata, top_->pstrb);
  fprintf(vectors_, " %x %x %llx %x %x %x %x %x %x %x\n", top_->s_axis_tready, top_->m_axis_tvalid,
          static_cast<unsigned long long>(top_->m_axis_tdata), top_->m_axis_tkeep, top_->m_axis_tlast,
          top_->m_axis_tuser, top_->prdata, top_->pready, top_->pslverr, top_->irq);
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Env::idle() { run(uint64_t(rng.range(0, idle_max))); }

// APB

void Env::begin(bool is_write, uint16_t addr, uint32_t data) {
  psel_ = true;
  penable_ = false;
  pwrite_ = is_write;
  paddr_ = addr;
  pwdata_ = data;
  top_->pstrb = uint8_t(rng.next() & 0xf);
  setup_ = cycle;
  apb_done_ = false;
  tick();
  penable_ = true;
}

Access Env::finish() {
  uint64_t limit = cycle + 64;
  while (!apb_done_) {
    if (in_reset()) limit = cycle + 64;
    if (cycle > limit) fatal("APB access of 0x%03x never completed", paddr_);
    tick();
  }
  psel_ = false;
  penable_ = false;
  Access a;
  a.data = apb_rdata_;
  a.slverr = apb_err_;
  a.setup = setup_;
  a.complete = cycle - 1;
  a.waits = int(a.complete - setup_ - 1);
  return a;
}

Access Env::raw(bool is_write, uint16_t addr, uint32_t data) {
  begin(is_write, addr, data);
  return finish();
}

Access Env::checked(bool is_write, uint16_t addr, uint32_t data) {
  const bool setup_in_reset = in_reset();
  Response r;
  if (!setup_in_reset) r = is_write ? model.expect_write(cycle, addr, data) : model.expect_read(cycle, addr);
  Access a = raw(is_write, addr, data);
  uint64_t setup = a.setup;
  if (setup_in_reset) {
    // Completes one cycle after the internal reset ends, as an access set up then
    setup = released_;
    if (a.complete != released_ && a.complete != released_ + 1)
      error("APB access set up in reset completed in cycle %llu, the internal reset ended before cycle %llu",
            static_cast<unsigned long long>(a.complete), static_cast<unsigned long long>(released_));
    model.finish_if_done(setup);
    r = is_write ? model.expect_write(setup, addr, data) : model.expect_read(setup, addr);
  } else if (a.waits != 0) {
    error("APB %s of 0x%03x had %d wait states", is_write ? "write" : "read", addr, a.waits);
  }
  const char* kind = is_write ? "write" : "read";
  if (!r.slverr_either && a.slverr != r.slverr)
    error("APB %s of 0x%03x (setup in cycle %llu): pslverr %d, expected %d", kind, addr,
          static_cast<unsigned long long>(a.setup), a.slverr, r.slverr);
  if (!is_write && ((a.data ^ r.data) & r.care))
    error("APB read of 0x%03x (setup in cycle %llu): 0x%08x, expected 0x%08x under mask 0x%08x", addr,
          static_cast<unsigned long long>(a.setup), a.data, r.data, r.care);
  if (!is_write && a.slverr && a.data != 0) error("APB read of 0x%03x with pslverr returned 0x%08x", addr, a.data);
  if (is_write) model.commit_write(setup, addr, data, a.slverr);
  else model.observe_read(setup, addr, a.data);
  return a;
}

uint32_t Env::read(uint16_t addr) { return checked(false, addr, 0).data; }

void Env::write(uint16_t addr, uint32_t data) { checked(true, addr, data); }

// Reset

void Env::discard_in_flight() {
  rx_bytes_.clear();
  m_hold_ = false;
  inflight_.clear();
  if (current_ == &staged_ && beat_ == 0) queue_.push_front(std::move(staged_));
  current_ = nullptr;
  presenting_ = false;
  beat_ = 0;
}

void Env::reset_assert() {
  // What left before the reset is checked against the old tables; the rest is lost
  model.close_group();
  process_pending();
  if (!pending_.empty()) error("%zu verdict checks could not run before the reset", pending_.size());
  pending_.clear();
  discard_in_flight();
  rst_n_ = false;
  ctx_->assertOn(false);
  top_->rst_n = 0;
  top_->eval();
  released_ = ~0ull;
  model.reset();
  host.reset();
  lower_bound_ = 0;
  looked_up_ = looked_up_dropped_ = 0;
  first_accept_after_release_ = ~0ull;
}

void Env::reset_release() {
  rst_n_ = true;
  released_ = cycle + kSyncEdges;
  model.release(released_);
}

void Env::wait_init() {
  while (cycle < released_) tick();
  for (;;) {
    Access a = checked(false, reg::kStatus, 0);
    if (!(a.data & reg::kStatusInit)) break;
    if (cycle > released_ + 1300) fatal("STATUS.INIT still 1 after 1300 cycles");
    idle();
  }
  if (first_accept_after_release_ <= model.init_one_until())
    error("s_axis accepted a beat in cycle %llu while STATUS.INIT was 1",
          static_cast<unsigned long long>(first_accept_after_release_));
}

void Env::bring_up() {
  run(3);
  reset_release();
  wait_init();
  if (rng.chance(0.5)) write(reg::kIrqEnable, 1);
  idle();
}

// Commands

Command Env::simple(uint8_t code, uint32_t loc, uint32_t data) {
  Command c;
  c.code = code;
  c.loc = loc;
  c.data = data;
  return c;
}

Command Env::twrite(int level, int index, uint32_t data) { return simple(kTWrite, loc_trie(level, index), data); }

Result Env::execute(const Command& c, bool wait) {
  const auto keys = c.key.regs();
  std::vector<std::pair<uint16_t, uint32_t>> staging;
  const bool uses_key = c.code == kXInsert || c.code == kXDelete || c.code == kXWrite;
  const bool uses_loc = c.code == kXRead || c.code == kXWrite || (c.code >= kTRead && c.code <= kRWrite);
  const bool uses_data = c.code == kXInsert || c.code == kXWrite || c.code == kTWrite || c.code == kRWrite ||
                         c.code == kConfig;
  if (uses_key)
    for (int i = 0; i < 4; i++) {
      uint32_t v = keys[size_t(i)];
      if (i == 3) v |= uint32_t(rng.next()) & ~reg::kKey3Mask;
      staging.push_back({uint16_t(reg::kKey0 + 4 * i), v});
    }
  if (uses_loc) {
    // Fields a command does not use are ignored
    uint32_t loc = c.loc | (uint32_t(rng.next()) & ~reg::kLocMask);
    if (c.code >= kTRead) loc |= uint32_t(rng.next()) & 0x01100000u;
    if (c.code >= kRRead) loc = (loc & ~0x70000u) | (uint32_t(rng.next()) & 0x70000u);
    if (c.code == kXRead || c.code == kXWrite) loc |= uint32_t(rng.next()) & 0x70000u;
    staging.push_back({reg::kLoc, loc});
  }
  if (uses_data) {
    uint32_t data = c.data;
    if (c.code == kXInsert) data |= uint32_t(rng.next()) & 0x7ffffc00u;
    staging.push_back({reg::kData, data});
  }
  std::shuffle(staging.begin(), staging.end(), rng.gen);
  for (const auto& [addr, value] : staging) {
    write(addr, value);
    idle();
  }
  uint32_t cmd = c.code | (uint32_t(rng.next()) & 0xfffffef0u);
  if (c.code == kClear) cmd |= c.addr_sel ? 0x100 : 0;
  else cmd |= uint32_t(rng.next()) & 0x100;
  Response r = model.expect_write(cycle, reg::kCmd, cmd);
  if (r.slverr) fatal("test error: %s would be refused", command_name(c.code));
  Access a = checked(true, reg::kCmd, cmd);
  if (a.slverr) {
    error("%s refused with pslverr", command_name(c.code));
    return kResNone;
  }
  if (wait) wait_done();
  return model.result();
}

void Env::wait_done() {
  const uint8_t code = model.code();
  const Result want = model.result();
  Access a;
  for (;;) {
    a = checked(false, reg::kStatus, 0);
    if (!(a.data & reg::kStatusBusy)) break;
    if (cycle > model.done_by() + 8) fatal("%s still busy past its bound", command_name(code));
    idle();
  }
  if (model.running()) fatal("test error: the model still runs %s", command_name(code));

  // The result codes are not in the interface document, so only their consistency is checked
  const uint32_t value = (a.data >> reg::kStatusResultShift) & 0xf;
  auto it = result_codes.find(value);
  if (it != result_codes.end() && it->second != want) {
    error("%s: STATUS.RESULT %u, which earlier meant %s, for %s", command_name(code), value, result_name(it->second),
          result_name(want));
  } else if (it == result_codes.end()) {
    for (const auto& [v, res] : result_codes)
      if (res == want) error("%s: STATUS.RESULT %u for %s, earlier %u", command_name(code), value, result_name(want), v);
    result_codes[value] = want;
  }

  // Read commands land in the staging registers
  if (code == kXRead)
    for (int i = 0; i < 4; i++) read(uint16_t(reg::kKey0 + 4 * i));
  if (code == kXRead || code == kTRead || code == kRRead) read(reg::kData);
  idle();
}

void Env::run_group(const std::vector<Command>& cmds, const std::function<void()>& update) {
  model.open_group();
  for (const auto& c : cmds) execute(c);
  if (update) update();
  model.close_group();
  process_pending();
}

bool Env::add_prefix(uint32_t addr, int len, uint16_t rule) {
  std::vector<Command> cmds;
  if (!host.add_prefix(addr, len, rule, &cmds)) {
    error("no free node for %08x/%d", addr, len);
    return false;
  }
  run_group(cmds, [&] { model.add_prefix(addr, len, rule); });
  return true;
}

bool Env::delete_prefix(uint32_t addr, int len) {
  std::vector<Command> cmds;
  if (!host.delete_prefix(addr, len, &cmds)) return false;
  run_group(cmds, [&] { model.remove_prefix(addr, len); });
  return true;
}

Host::Plan Env::insert_flow(const Key& key, uint16_t rule) {
  std::vector<Command> cmds;
  const Host::Plan plan = host.insert_flow(key, rule, &cmds);
  model.open_group();
  for (size_t i = 0; i < cmds.size(); i++) {
    const Result r = execute(cmds[i]);
    if (i == 0) {
      const Result want = plan == Host::kPlanInserted ? kResInserted : plan == Host::kPlanUpdated ? kResUpdated : kResFull;
      if (r != want) error("test error: XINSERT gives %s in the model, %s in the host shadow", result_name(r), result_name(want));
    }
  }
  model.close_group();
  process_pending();
  return plan;
}

bool Env::delete_flow(const Key& key) {
  std::vector<Command> cmds;
  const bool present = host.delete_flow(key, &cmds);
  run_group(cmds);
  if ((model.result() == kResDeleted) != present) error("test error: XDELETE result differs from the host shadow");
  return present;
}

bool Env::move_flow(const Key& key) {
  std::vector<Command> cmds;
  if (!host.move_flow(key, &cmds)) return false;
  run_group(cmds);
  return true;
}

void Env::set_rule(int index, uint32_t word) {
  run_group({simple(kRWrite, uint32_t(index), word & reg::kRuleMask)});
}

void Env::set_default(uint32_t word) { run_group({simple(kConfig, 0, word & reg::kRuleMask)}); }

void Env::clear(bool addr_sel) {
  Command c = simple(kClear);
  c.addr_sel = addr_sel;
  run_group({c}, [&] { host.reset(); });
}

// Packets

Key Env::normal(Key key) const {
  if (key.frag || !has_ports(key.proto)) key.sport = key.dport = 0;
  return key;
}

Key Env::random_key(uint32_t src_mask, uint32_t src_base) {
  static const uint8_t protos[] = {6, 17, 132, 6, 17, 1, 47, 50};
  Key k;
  k.src = (uint32_t(rng.next()) & src_mask) | src_base;
  k.dst = uint32_t(rng.next());
  k.proto = protos[rng.range(0, 7)];
  k.sport = uint16_t(rng.next());
  k.dport = uint16_t(rng.next());
  k.frag = rng.chance(0.1);
  return normal(k);
}

std::vector<uint8_t> Env::build(const Key& key, int length, int ihl) {
  const bool ports = !key.frag && has_ports(key.proto);
  const int least = ports ? 4 * ihl + 4 : 20;
  if (length < least) fatal("test error: a %d-byte packet cannot carry its key", length);
  std::vector<uint8_t> b(static_cast<size_t>(length));
  for (auto& x : b) x = uint8_t(rng.next());
  const uint64_t serial = next_serial;
  b[0] = uint8_t(0x40 | ihl);
  b[2] = uint8_t(length >> 8);
  b[3] = uint8_t(length);
  b[4] = uint8_t(serial >> 8);
  b[5] = uint8_t(serial);
  int flags_offset = 0;
  if (key.frag) flags_offset = rng.range(1, 8191) | (rng.chance(0.5) ? 0x2000 : 0);
  else flags_offset = (rng.chance(0.3) ? 0x2000 : 0) | (rng.chance(0.3) ? 0x4000 : 0);
  b[6] = uint8_t(flags_offset >> 8);
  b[7] = uint8_t(flags_offset);
  b[9] = key.proto;
  b[10] = uint8_t(serial >> 24);
  b[11] = uint8_t(serial >> 16);
  for (int i = 0; i < 4; i++) {
    b[size_t(12 + i)] = uint8_t(key.src >> (24 - 8 * i));
    b[size_t(16 + i)] = uint8_t(key.dst >> (24 - 8 * i));
  }
  if (ports) {
    const size_t at = size_t(4 * ihl);
    b[at] = uint8_t(key.sport >> 8);
    b[at + 1] = uint8_t(key.sport);
    b[at + 2] = uint8_t(key.dport >> 8);
    b[at + 3] = uint8_t(key.dport);
  }
  return b;
}

TxPacket Env::packet(const Key& key, int length, uint8_t sa, bool prot, int ihl) {
  TxPacket p;
  p.bytes = build(key, length, ihl);
  p.serial = next_serial++;
  p.sa = sa;
  p.prot = prot;
  p.parse = parse(p.bytes);
  if (p.parse.malformed || p.parse.key != normal(key)) fatal("test error: packet %llu does not parse to its key", static_cast<unsigned long long>(p.serial));
  return p;
}

TxPacket Env::raw_packet(std::vector<uint8_t> bytes, uint8_t sa, bool prot) {
  TxPacket p;
  p.bytes = std::move(bytes);
  p.serial = next_serial++;
  p.sa = sa;
  p.prot = prot;
  p.parse = parse(p.bytes);
  return p;
}

void Env::send(TxPacket p) {
  queue_.push_back(std::move(p));
  sent_++;
}

// Scoreboard

void Env::on_output() {
  const uint8_t sa = uint8_t(rx_user_);
  const bool prot = (rx_user_ >> 8) & 1;
  const uint8_t cls = uint8_t(rx_user_ >> 9);
  while (!inflight_.empty()) {
    TxPacket& p = inflight_.front();
    if (p.bytes == rx_bytes_) {
      if (p.sa != sa || p.prot != prot)
        error("packet %llu left with SA %u protected %d, it arrived with SA %u protected %d",
              static_cast<unsigned long long>(p.serial), sa, prot, p.sa, p.prot);
      resolve(true, cls, rx_first_);
      rx_bytes_.clear();
      return;
    }
    if (!p.complete) break;
    resolve(false, 0, 0);
  }
  error("a %zu-byte packet %s left m_axis that matches no packet in flight in order", rx_bytes_.size(),
        hex_head(rx_bytes_).c_str());
  rx_bytes_.clear();
}

void Env::resolve(bool was_forwarded, uint8_t cls, uint64_t out_first) {
  Record r;
  r.packet = std::move(inflight_.front());
  inflight_.pop_front();
  r.forwarded = was_forwarded;
  r.cls = cls;
  r.out_first = out_first;
  (was_forwarded ? forwarded_ : dropped_)++;
  pending_.push_back(std::move(r));
  process_pending();
}

bool Env::check(Record& r) {
  const TxPacket& p = r.packet;
  if (p.parse.malformed) {
    if (r.forwarded)
      error("malformed packet %llu (%zu bytes, %s) left on m_axis", static_cast<unsigned long long>(p.serial),
            p.bytes.size(), hex_head(p.bytes).c_str());
    model.count_malformed();
    return true;
  }
  int low, high;
  if (!model.window(p.first, p.key_beat, &low, &high)) return false;
  int from = std::max(low, lower_bound_);
  if (from > high) {
    error("packet %llu may only see versions %d to %d, but an earlier packet saw %d", static_cast<unsigned long long>(p.serial),
          low, high, lower_bound_);
    from = low;
  }
  std::vector<Verdict> matching, all;
  int earliest = INT_MAX;
  for (int v = from; v <= high; v++) {
    if (!model.has_version(v)) fatal("test error: version %d was pruned", v);
    const Verdict verdict = model.version(v).classify(p.parse.key, p.sa, p.prot);
    if (!verdict.rule_known) error("test error: packet %llu reaches rule %u, never written", static_cast<unsigned long long>(p.serial), verdict.rule);
    all.push_back(verdict);
    const bool fits = r.forwarded ? verdict.permit && verdict.cls == r.cls : !verdict.permit;
    if (!fits) continue;
    matching.push_back(verdict);
    earliest = std::min(earliest, model.version_atomic(v) ? v : v - 1);
  }
  looked_up_++;
  if (!r.forwarded) looked_up_dropped_++;
  if (matching.empty()) {
    std::string allowed;
    std::set<std::string> seen;
    for (const auto& v : all)
      if (seen.insert(v.str()).second) allowed += (allowed.empty() ? "" : " or ") + v.str();
    char got[64];
    if (r.forwarded) snprintf(got, sizeof got, "forwarded with class %u", r.cls);
    else snprintf(got, sizeof got, "dropped");
    error("packet %llu (%s, SA %u%s, %zu bytes, first beat %llu, key %llu) was %s; versions %d to %d allow: %s",
          static_cast<unsigned long long>(p.serial), p.parse.key.str().c_str(), p.sa, p.prot ? " protected" : "",
          p.bytes.size(), static_cast<unsigned long long>(p.first), static_cast<unsigned long long>(p.key_beat), got,
          from, high, allowed.c_str());
    model.count(all, r.forwarded, p.bytes.size());
    return true;
  }
  lower_bound_ = std::max(lower_bound_, earliest);
  model.count(matching, r.forwarded, p.bytes.size());
  return true;
}

void Env::process_pending() {
  while (!pending_.empty()) {
    Record& r = pending_.front();
    if (!check(r)) break;
    if (std::find(keep_serials.begin(), keep_serials.end(), r.packet.serial) != keep_serials.end())
      kept[r.packet.serial] = r;
    pending_.pop_front();
  }

  // Versions no packet can see any more
  uint64_t oldest = cycle;
  if (!pending_.empty()) oldest = pending_.front().packet.first;
  else if (!inflight_.empty()) oldest = inflight_.front().first;
  const int floor = std::min(model.lowest(oldest), lower_bound_) - 2;
  if (floor > 0) model.prune(floor);
}

void Env::drain(uint64_t quiet) {
  refill = nullptr;
  stall_until = 0;
  wait_until([&] { return queue_.empty() && !current_; }, 4000000, "sending the queued packets");
  uint64_t last_seen = cycle;
  uint64_t beats = stats.out_beats;
  while (cycle - last_seen < quiet) {
    tick();
    if (stats.out_beats != beats || (model.running())) {
      beats = stats.out_beats;
      last_seen = cycle;
    }
  }
  if (!rx_bytes_.empty()) error("m_axis stopped inside a packet");
  while (!inflight_.empty()) resolve(false, 0, 0);
  process_pending();
  if (!pending_.empty()) error("%zu verdict checks left after the drain", pending_.size());
}

void Env::check_counters() {
  run(8);
  uint64_t value[kCounters];
  for (int n = 0; n < kCounters; n++) {
    Access low = raw(false, uint16_t(reg::kCounters + 8 * n), 0);
    idle();
    Access high = raw(false, uint16_t(reg::kCounters + 8 * n + 4), 0);
    idle();
    if (low.slverr || high.slverr || low.waits || high.waits) error("counter %s read with pslverr or wait states", counter_name(n));
    value[n] = uint64_t(high.data) << 32 | low.data;
    if (value[n] < model.count_low[size_t(n)] || value[n] > model.count_high[size_t(n)])
      error("%s is %llu, the model allows %llu to %llu", counter_name(n), static_cast<unsigned long long>(value[n]),
            static_cast<unsigned long long>(model.count_low[size_t(n)]),
            static_cast<unsigned long long>(model.count_high[size_t(n)]));
  }
  const uint64_t hits = value[kHitExact] + value[kHitPrefix] + value[kHitDefault];
  const uint64_t drops = value[kDropDiscard] + value[kDropDefault] + value[kDropSa] + value[kDropProto];
  if (hits != looked_up_) error("hit counters add up to %llu, %llu packets were looked up", static_cast<unsigned long long>(hits), static_cast<unsigned long long>(looked_up_));
  if (drops != looked_up_dropped_)
    error("drop counters add up to %llu, %llu looked-up packets were dropped", static_cast<unsigned long long>(drops),
          static_cast<unsigned long long>(looked_up_dropped_));
  printf("counters:");
  for (int n = 0; n < kCounters; n++) printf(" %s %llu", counter_name(n), static_cast<unsigned long long>(value[n]));
  printf("\n");
}

}  // namespace pcl
