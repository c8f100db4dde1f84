// Top-level environment of al_top: MAC models, APB driver, scoreboards
#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Val_top.h"
#include "Val_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxErrorsShown = 25;

// pready rises at the third rising edge after rst_n rises, so it is first
// high three cycles after the one in which rst_n rose
constexpr uint64_t kReadyAfterReset = 3;

// Field names and widths of a +vectors file, matched by dv/gate/al_top_replay_tb.v
const char* const kVectorHeader =
    "cycle rst_n s_red_tdata:64 s_red_tkeep:8 s_red_tlast s_red_tvalid s_red_tuser:8 "
    "m_red_tready s_black_tdata:64 s_black_tkeep:8 s_black_tlast s_black_tvalid "
    "m_black_tready m_exc_tready psel penable pwrite paddr:12 pwdata:32 pstrb:4 | "
    "s_red_tready m_red_tdata:64 m_red_tkeep:8 m_red_tlast m_red_tvalid m_red_tuser:8 "
    "s_black_tready m_black_tdata:64 m_black_tkeep:8 m_black_tlast m_black_tvalid "
    "m_black_tuser m_exc_tdata:64 m_exc_tkeep:8 m_exc_tlast m_exc_tvalid prdata:32 pready "
    "pslverr irq";

const char* kStatNames[al::kNumStats] = {
    "OUT_RX_PKTS",   "OUT_RX_BYTES",    "OUT_TX_PKTS",     "OUT_TX_BYTES",  "OUT_TX_FRAMES",
    "OUT_DROP_BYTES", "OUT_MALFORMED",  "OUT_OVERSIZE",    "OUT_SA_INVALID", "OUT_SA_EXPIRED",
    "OUT_DF",        "OUT_LENGTH",      "OUT_OPTIONS_POST", "RSVD13",        "RSVD14",
    "RSVD15",        "IN_RX_PKTS",      "IN_RX_BYTES",     "IN_TX_PKTS",    "IN_TX_BYTES",
    "RAS_DROP_BYTES", "DEC_DROP_BYTES", "RAS_MALFORMED",   "RAS_NOT_ESP",   "RAS_FRAG_OFF",
    "RAS_DUPLICATE", "RAS_OVERLAP",     "RAS_TOO_MANY",    "RAS_TOO_LARGE", "RAS_END",
    "RAS_EVICTED",   "RAS_TIMEOUT",     "RAS_NO_ROOM",     "RAS_POISONED",  "DEC_SHORT",
    "DEC_LENGTH",    "DEC_NO_SA",       "DEC_REPLAY",      "DEC_ICV",       "DEC_PAD",
    "DEC_NEXT_HEADER", "DEC_DUMMY",     "DEC_INNER",       "DEC_STALE",     "DEC_REPLAY_COMMIT",
    "EXC_REPORTS",   "EXC_LOST",        "RAS_REASSEMBLED"};

uint64_t black_iv(const Bytes& b) {
  if (b.empty()) return 0;
  size_t at = size_t(b[0] & 15) * 4 + 8;
  if (b.size() < at + 8) return 0;
  return get64(b, at);
}

size_t first_diff(const Bytes& a, const Bytes& b) {
  size_t n = std::min(a.size(), b.size());
  for (size_t i = 0; i < n; i++)
    if (a[i] != b[i]) return i;
  return n;
}

std::string key_identity(const al::SaConfig& c) {
  std::string s(reinterpret_cast<const char*>(c.key.data()), c.key.size());
  s.append(reinterpret_cast<const char*>(&c.salt), sizeof c.salt);
  return s;
}

}  // namespace

bool Gate::step(Rng& rng) {
  if (hold_off) return false;
  if (stall_left > 0) {
    stall_left--;
    return false;
  }
  if (flow.stall_prob > 0 && rng.chance(flow.stall_prob)) {
    stall_left = rng.range(flow.stall_min, std::max(flow.stall_min, flow.stall_max));
    return false;
  }
  return rng.chance(flow.p);
}

void Source::prepare(Rng& rng, uint64_t cycle) {
  if (valid || queue.empty()) return;
  if (offset == 0 && cycle < queue.front().release) return;
  if (gate.step(rng)) valid = true;
}

void Source::beat(uint64_t* data, uint8_t* keep, bool* last, uint8_t* user) const {
  const SrcPacket& p = queue.front();
  size_t n = std::min<size_t>(8, p.data.size() - offset);
  uint64_t d = 0;
  for (size_t i = 0; i < n; i++) d |= uint64_t(p.data[offset + i]) << (8 * i);
  *data = d;
  *keep = uint8_t((1u << n) - 1);
  *last = offset + n >= p.data.size();
  *user = p.user;
}

void Source::fire(uint64_t cycle) {
  SrcPacket& p = queue.front();
  if (offset == 0 && p.on_first) p.on_first(cycle);
  offset += 8;
  valid = false;
  if (offset >= p.data.size()) {
    if (p.on_last) p.on_last(cycle);
    queue.pop_front();
    offset = 0;
    packets_done++;
  }
}

void Source::flush() {
  queue.clear();
  offset = 0;
  valid = false;
}

void Sink::take(uint64_t data, uint8_t keep, bool last, uint8_t user, uint64_t cycle) {
  if (keep == 0 || (keep & uint8_t(keep + 1)) != 0 || (!last && keep != 0xff)) {
    char buf[96];
    snprintf(buf, sizeof buf, "%s: tkeep 0x%02x with tlast %d", name.c_str(), keep, last);
    if (on_error) on_error(buf);
  }
  if (!in_frame) {
    first_user = user;
    first_cycle = cycle;
    in_frame = true;
  }
  for (int i = 0; i < 8 && (keep >> i & 1); i++) current.push_back(uint8_t(data >> (8 * i)));
  if (!last) return;
  Frame f;
  f.data.swap(current);
  f.abort = user & 1;
  f.user = first_user;
  f.start_cycle = first_cycle;
  f.end_cycle = cycle;
  in_frame = false;
  frames++;
  if (on_frame) on_frame(f);
}

Env::Env(const std::string& test_name, uint64_t seed_value, int argc, char** argv)
    : test(test_name), seed(seed_value), rng(seed_value * 0x9E3779B97F4A7C15ull ^
                                             std::hash<std::string>()(test_name)) {
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  apb_trace_ = getenv("AL_TB_APB_TRACE") != nullptr;
  verbose_ = getenv("AL_TB_VERBOSE") != nullptr;
  top_ = new Val_top(ctx_, "top");
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], "+vectors=", 9)) continue;
    vectors_ = fopen(argv[i] + 9, "w");
    if (!vectors_) {
      printf("FAIL %s: cannot write %s\n", test.c_str(), argv[i] + 9);
      std::_Exit(2);
    }
    fprintf(vectors_, "%s\n", kVectorHeader);
  }
  red_in.name = "red in";
  black_in.name = "black in";
  red_out.name = "red out";
  black_out.name = "black out";
  exc_out.name = "exception";
  auto sink_error = [this](const std::string& s) { error("%s", s.c_str()); };
  red_out.on_error = sink_error;
  black_out.on_error = sink_error;
  exc_out.on_error = sink_error;
  black_out.on_frame = [this](const Frame& f) { on_black_frame(f); };
  red_out.on_frame = [this](const Frame& f) { on_red_frame(f); };
  exc_out.on_frame = [this](const Frame& f) { exc_seen.push_back(f.data); };
  // Power up with rst_n high for a few edges and checks off, so that the
  // reset synchronizer output is high and its fall is an edge every flop
  // sees. Two-state random initial values give no falling edge otherwise.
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
  top_->rst_n = 0;
  top_->eval();
  ctx_->timeInc(1);
  ctx_->assertOn(true);
}

Env::~Env() {
  if (vectors_) fclose(vectors_);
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
  printf("state: red in %zu queued, black in %zu queued, outbound log %zu, inbound log %zu\n",
         red_in.queue.size(), black_in.queue.size(), out_log_.size(), in_log_.size());
  printf("FAIL %s (%d errors before)\n", test.c_str(), errors);
  fflush(stdout);
  if (vectors_) fclose(vectors_);
  top_->final();
  std::_Exit(2);
}

// Simulation

void Env::drive() {
  top_->rst_n = rst_n_;
  uint64_t data;
  uint8_t keep, user;
  bool last;

  red_in.prepare(rng, cycle);
  if (red_in.valid) {
    red_in.beat(&data, &keep, &last, &user);
  } else if (hold_idle) {
    data = top_->s_red_tdata;
    keep = top_->s_red_tkeep;
    last = top_->s_red_tlast;
    user = top_->s_red_tuser;
  } else {
    data = rng.next();
    keep = uint8_t(rng.next());
    last = rng.next() & 1;
    user = uint8_t(rng.next());
  }
  top_->s_red_tvalid = red_in.valid;
  top_->s_red_tdata = data;
  top_->s_red_tkeep = keep;
  top_->s_red_tlast = last;
  top_->s_red_tuser = user;

  black_in.prepare(rng, cycle);
  if (black_in.valid) {
    black_in.beat(&data, &keep, &last, &user);
  } else if (hold_idle) {
    data = top_->s_black_tdata;
    keep = top_->s_black_tkeep;
    last = top_->s_black_tlast;
  } else {
    data = rng.next();
    keep = uint8_t(rng.next());
    last = rng.next() & 1;
  }
  top_->s_black_tvalid = black_in.valid;
  top_->s_black_tdata = data;
  top_->s_black_tkeep = keep;
  top_->s_black_tlast = last;

  red_out.prepare(rng);
  black_out.prepare(rng);
  exc_out.prepare(rng);
  top_->m_red_tready = red_out.ready;
  top_->m_black_tready = black_out.ready;
  top_->m_exc_tready = exc_out.ready;

  top_->psel = psel_;
  top_->penable = penable_;
  top_->pwrite = pwrite_;
  if (psel_) {
    top_->paddr = paddr_;
    top_->pwdata = pwdata_;
  } else if (!hold_idle) {
    top_->paddr = uint16_t(rng.next() & 0xfff);
    top_->pwdata = uint32_t(rng.next());
  }
  top_->pstrb = apb_strobe;
}

void Env::sample() {
  if (top_->s_red_tvalid && top_->s_red_tready) {
    red_in.fire(cycle);
    last_progress = cycle;
  } else if (top_->s_red_tvalid && rst_n_) {
    red_in.stalled_cycles++;
  }
  if (top_->s_black_tvalid && top_->s_black_tready) {
    black_in.fire(cycle);
    last_progress = cycle;
  } else if (top_->s_black_tvalid && rst_n_) {
    black_in.stalled_cycles++;
  }
  if (psel_ && penable_ && top_->pready) {
    apb_done_ = true;
    apb_rdata_ = top_->prdata;
    apb_err_ = top_->pslverr;
  }
  if (!rst_n_) return;
  if (top_->m_red_tvalid && top_->m_red_tready) {
    last_progress = cycle;
    red_out.take(top_->m_red_tdata, top_->m_red_tkeep, top_->m_red_tlast, top_->m_red_tuser,
                 cycle);
  }
  if (top_->m_black_tvalid && top_->m_black_tready) {
    last_progress = cycle;
    black_out.take(top_->m_black_tdata, top_->m_black_tkeep, top_->m_black_tlast,
                   top_->m_black_tuser, cycle);
  }
  if (top_->m_exc_tvalid && top_->m_exc_tready) {
    last_progress = cycle;
    exc_out.take(top_->m_exc_tdata, top_->m_exc_tkeep, top_->m_exc_tlast, 0, cycle);
  }
}

void Env::tick() {
  drive();
  top_->eval();
  sample();
  if (vectors_) record();
  top_->clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  ctx_->timeInc(1);
  cycle++;
  if (ctx_->gotFinish() || ctx_->gotError()) fatal("simulation stopped by an assertion or $stop");
  if (cycle > budget)
    fatal("cycle budget of %llu exceeded", static_cast<unsigned long long>(budget));
  // Idle time before an input was queued does not count, because a gated
  // engine may take a few cycles to take the first beat
  if (sources_idle()) {
    last_idle_ = cycle;
  } else if (rst_n_ && cycle - std::max(last_progress, last_idle_) > watchdog) {
    fatal("watchdog, no stream transfer for %llu cycles with input pending",
          static_cast<unsigned long long>(watchdog));
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

// One line a cycle: the cycle in decimal, then every input as driven and every
// output before the rising edge, in hex, in the order of kVectorHeader
void Env::record() {
  const Val_top& t = *top_;
  fprintf(vectors_, "%llu %x %llx %x %x %x %x %x %llx %x %x %x %x %x %x %x %x %x %x %x",
          static_cast<unsigned long long>(cycle), t.rst_n,
          static_cast<unsigned long long>(t.s_red_tdata), t.s_red_tkeep, t.s_red_tlast,
          t.s_red_tvalid, t.s_red_tuser, t.m_red_tready,
          static_cast<unsigned long long>(t.s_black_tdata), t.s_black_tkeep, t.s_black_tlast,
          t.s_black_tvalid, t.m_black_tready, t.m_exc_tready, t.psel, t.penable, t.pwrite,
          t.paddr, t.pwdata, t.pstrb);
  fprintf(vectors_, " %x %llx %x %x %x %x %x %llx %x %x %x %x %llx %x %x %x %x %x %x %x\n",
          t.s_red_tready, static_cast<unsigned long long>(t.m_red_tdata), t.m_red_tkeep,
          t.m_red_tlast, t.m_red_tvalid, t.m_red_tuser, t.s_black_tready,
          static_cast<unsigned long long>(t.m_black_tdata), t.m_black_tkeep, t.m_black_tlast,
          t.m_black_tvalid, t.m_black_tuser, static_cast<unsigned long long>(t.m_exc_tdata),
          t.m_exc_tkeep, t.m_exc_tlast, t.m_exc_tvalid, t.prdata, t.pready, t.pslverr, t.irq);
}

bool Env::irq() const { return top_->irq; }

std::array<uint64_t, 9> Env::lane_histogram() {
  svScope scope = svGetScopeFromName("top.al_top.u_al_top_chk");
  if (!scope) fatal("no DPI scope for the al_top checker");
  svSetScope(scope);
  std::array<uint64_t, 9> bins{};
  for (int n = 0; n < 9; n++) bins[size_t(n)] = uint64_t(al_top_chk_lane_cycles(n));
  return bins;
}

bool Env::lane_enable_histogram(std::array<uint64_t, 9>* bins) {
  lane_histogram();
  for (int n = 0; n < 9; n++)
    if (!hook_lane_en_cycles(n, &(*bins)[size_t(n)])) return false;
  return true;
}

bool Env::domain_enable_cycles(std::array<uint64_t, 8>* cycles) {
  lane_histogram();
  for (int d = 0; d < 8; d++)
    if (!hook_domain_en_cycles(d, &(*cycles)[size_t(d)])) return false;
  return true;
}

void Env::flush_tb_state() {
  model.reset();
  model.exceptions.clear();
  out_log_.clear();
  out_exp_.clear();
  out_cur_frames_.clear();
  in_log_.clear();
  in_exp_.clear();
  adjust_.clear();
  for (auto& m : out_sa_) m.valid = false;
  for (auto& m : in_sa_) m.valid = false;
  in_issued_valid_.fill(false);
  frag_iv_.clear();
  red_in.flush();
  black_in.flush();
  red_out.flush();
  black_out.flush();
  exc_out.flush();
  frames_sent = 0;
  red_delivered = 0;
  red_crossed = 0;
  overtaken_most = 0;
  exc_seen.clear();
  exc_expected.clear();
}

void Env::reset_assert() {
  rst_n_ = false;
  psel_ = false;
  penable_ = false;
  flush_tb_state();
}

void Env::reset_release() {
  rst_n_ = true;
  released_at_ = cycle;
  last_progress = cycle;
}

void Env::reset(int low_cycles) {
  reset_assert();
  run(uint64_t(low_cycles));
  reset_release();
  // stay off the bus while the reset synchronizer releases
  run(4);
  wait_init();
}

void Env::wait_init() {
  for (int i = 0; i < 4000; i++) {
    if (read(reg::kStatus) & 1) return;
    run(4);
  }
  fatal("STATUS.INIT_DONE never set after reset");
}

// APB

void Env::apb_start(bool is_write, uint16_t addr, uint32_t data) {
  psel_ = true;
  penable_ = false;
  pwrite_ = is_write;
  paddr_ = addr;
  pwdata_ = data;
  apb_done_ = false;
  tick();
  penable_ = true;
}

// Every access is held to its wait states: one for a statistics read and
// none for anything else. Cycles before pready may first rise after reset
// are not counted.
uint32_t Env::apb_access(bool is_write, uint16_t addr, uint32_t data, bool* slverr) {
  apb_start(is_write, addr, data);
  const uint64_t first = cycle;
  while (!apb_done_) {
    if (cycle - first > 64)
      fatal("APB %s of 0x%03x never completed", is_write ? "write" : "read", addr);
    tick();
  }
  psel_ = false;
  penable_ = false;
  apb_accesses++;

  const uint64_t last = cycle - 1;
  const uint64_t in_reset_until = released_at_ + kReadyAfterReset;
  const uint64_t excused = first < in_reset_until ? std::min(last, in_reset_until) - first : 0;
  const uint64_t waits = last - first - excused;
  const uint16_t word = addr & 0xffc;
  const bool stats = !is_write && word >= reg::kStats && word <= reg::kStatsLast;
  if (waits != (stats ? 1u : 0u) && apb_wait_errors++ == 0)
    error("APB %s of 0x%03x took %llu wait states%s, expected %d", is_write ? "write" : "read",
          addr, static_cast<unsigned long long>(waits),
          excused ? " after the internal reset ended" : "", stats ? 1 : 0);
  if (apb_trace_)
    note("APB %s 0x%03x = 0x%08x%s, access phase from cycle %llu, %llu wait states, %llu of them "
         "in the internal reset after rst_n rose at cycle %llu",
         is_write ? "write" : "read", addr, is_write ? data : apb_rdata_,
         apb_err_ ? " pslverr" : "", static_cast<unsigned long long>(first),
         static_cast<unsigned long long>(last - first), static_cast<unsigned long long>(excused),
         static_cast<unsigned long long>(released_at_));
  if (slverr) *slverr = apb_err_;
  return apb_rdata_;
}

uint32_t Env::read(uint16_t addr, bool* slverr) { return apb_access(false, addr, 0, slverr); }

void Env::write(uint16_t addr, uint32_t data, bool* slverr) {
  apb_access(true, addr, data, slverr);
}

uint64_t Env::read_counter(int n) {
  uint64_t low = read(uint16_t(reg::kStats + 8 * n));
  uint64_t high = read(uint16_t(reg::kStats + 8 * n + 4));
  return high << 32 | low;
}

void Env::set_ras_enable(bool on) {
  write(reg::kCtrl, on ? 1 : 0);
  auto e = std::make_shared<InEntry>();
  e->is_ras_ctrl = true;
  e->ras_on = on;
  in_log_.push_back(e);
}

void Env::set_ras_timer(uint16_t timeout_ticks, uint16_t prescale_cycles) {
  write(reg::kRasTimeout, timeout_ticks);
  write(reg::kRasPrescale, prescale_cycles);
}

uint8_t Env::command(al::CmdOp op, bool inbound, uint8_t index, const al::SaConfig& cfg) {
  write_shadows(cfg);
  return issue_command(op, inbound, index, cfg);
}

void Env::run_until(uint64_t when) {
  while (cycle < when) tick();
}

void Env::write_shadows(const al::SaConfig& cfg) {
  bool err = false;
  for (int n = 0; n < 8; n++) {
    uint32_t word = uint32_t(cfg.key[4 * n]) << 24 | uint32_t(cfg.key[4 * n + 1]) << 16 |
                    uint32_t(cfg.key[4 * n + 2]) << 8 | cfg.key[4 * n + 3];
    write(uint16_t(reg::kSaKey0 + 4 * n), word, &err);
    if (err) error("pslverr on a shadow key write while no command was busy");
  }
  write(reg::kSaSalt, cfg.salt);
  write(reg::kSaSpi, cfg.spi);
  write(reg::kSaTunSrc, cfg.tun_src);
  write(reg::kSaTunDst, cfg.tun_dst);
  write(reg::kSaMode, cfg.mode);
  write(reg::kSaSeqLo, uint32_t(cfg.seq));
  write(reg::kSaSeqHi, uint32_t(cfg.seq >> 32), &err);
  if (err) error("pslverr on a shadow write while no command was busy");
}

uint8_t Env::issue_command(al::CmdOp op, bool inbound, uint8_t index, const al::SaConfig& cfg) {
  bool err = false;
  write(reg::kSaCmd, uint32_t(op) | (inbound ? 1u << 8 : 0u) | uint32_t(index) << 16, &err);
  if (err) error("pslverr on the SA_CMD write");
  uint32_t st = 0;
  for (int i = 0;; i++) {
    st = read(reg::kSaCmdStatus);
    if (!(st & 1) && (st & 2)) break;
    if (i > 20000) fatal("SA command never completed (SA_CMD_STATUS 0x%08x)", st);
    run(2);
  }
  uint8_t code = uint8_t(st >> 4 & 7);
  uint64_t t_done = cycle;
  write(reg::kIrqStatus, 1);

  if (!inbound) {
    auto e = std::make_shared<OutEntry>();
    e->is_cmd = true;
    e->op = op;
    e->index = index;
    e->cfg = cfg;
    e->rtl_status = code;
    e->t_done = t_done;
    out_log_.push_back(e);
    return code;
  }

  // Inbound packets of this SA that are still expected may now be dropped
  // instead, as stale, or under the new key if their lookup comes after
  if (code == al::kStOk && in_issued_valid_[index] && op != al::kCmdMode) {
    while (!in_log_.empty()) in_resolve_front();
    bool marked = false;
    for (auto& x : in_exp_) {
      if (x.p.sa == index) {
        x.may_drop = true;
        marked = true;
      }
    }
    if (marked)
      flex({al::kDecStale, al::kDecIcv, al::kDecReplay, al::kDecReplayCommit, al::kDecNoSa});
  }
  if (code == al::kStOk && op == al::kCmdInstall) {
    in_issued_valid_[index] = true;
  }
  if (code == al::kStOk && op == al::kCmdDelete) in_issued_valid_[index] = false;
  auto e = std::make_shared<InEntry>();
  e->is_cmd = true;
  e->op = op;
  e->index = index;
  e->cfg = cfg;
  e->rtl_status = code;
  in_log_.push_back(e);
  return code;
}

// Traffic

void Env::send_red(const Bytes& stream, uint8_t sa, uint64_t release) {
  auto e = std::make_shared<OutEntry>();
  e->stream = stream;
  e->sa = sa;
  e->id = next_id_++;
  out_log_.push_back(e);
  SrcPacket p;
  p.data = stream;
  p.user = sa;
  p.release = release;
  p.on_first = [e](uint64_t c) { e->accept = int64_t(c); };
  red_in.queue.push_back(std::move(p));
}

void Env::send_black(const Bytes& stream, uint64_t release) {
  auto e = std::make_shared<InEntry>();
  e->stream = stream;
  e->id = next_id_++;
  in_log_.push_back(e);
  SrcPacket p;
  p.data = stream;
  p.release = release;
  p.on_first = [e](uint64_t c) { e->accept = int64_t(c); };
  black_in.queue.push_back(std::move(p));
}

void Env::wait_sources(uint64_t limit) {
  uint64_t start = cycle;
  while (!sources_idle()) {
    tick();
    if (cycle - start > limit) fatal("input streams not consumed");
  }
}

void Env::drain(uint64_t quiet) {
  for (Sink* s : {&red_out, &black_out, &exc_out}) {
    s->gate.flow = Flow();
    s->gate.hold_off = false;
    s->gate.stall_left = 0;
  }
  last_progress = cycle;
  while (!(sources_idle() && cycle - last_progress >= quiet)) tick();
}

void Env::settle_inbound() {
  while (!in_log_.empty()) in_resolve_front();
}

void Env::collect_exceptions() {
  while (!model.exceptions.empty()) {
    exc_expected.push_back(model.exceptions.front());
    model.exceptions.pop_front();
  }
}

// Outbound scoreboard

void Env::apply_out_cmd(const OutEntry& c) {
  uint8_t st = model.command(c.op, false, c.index, c.cfg);
  collect_exceptions();
  if (st != c.rtl_status)
    error("outbound command %d on SA %d: block status %d, model status %d", c.op, c.index,
          c.rtl_status, st);
  if (st != al::kStOk) return;
  Mirror& m = out_sa_[c.index];
  if (c.op == al::kCmdInstall) {
    m.valid = true;
    m.cfg = c.cfg;
    m.epoch++;
  } else if (c.op == al::kCmdMode) {
    m.cfg.mode = (m.cfg.mode & 3u) | (c.cfg.mode & ~3u);
  } else {
    m.valid = false;
  }
}

// Decides from the next frame whether a command that was written while the
// packet was in flight had been taken before the packet's SA fetch
bool Env::out_cmd_taken(const OutEntry& c, uint8_t sa, const Frame* next) {
  if (!next) return true;
  const Bytes& d = next->data;
  Ipv4 h = parse_ipv4(d);
  if (!h.ok || h.offset != 0 || d.size() < 28) return false;
  uint32_t spi = get32(d, 20);
  uint32_t seq = get32(d, 24);
  const Mirror& m = out_sa_[sa];
  switch (c.op) {
    case al::kCmdInstall:
      return spi == c.cfg.spi && seq == uint32_t(c.cfg.seq) &&
             !(m.valid && spi == m.cfg.spi && seq == uint32_t(model.next_seq(sa)));
    case al::kCmdMode:
      if (!m.valid || spi != m.cfg.spi) return false;
      return h.ttl == int(c.cfg.mode >> 8 & 0xff);
    default:
      return !(m.valid && spi == m.cfg.spi && seq == uint32_t(model.next_seq(sa)));
  }
}

// Runs the packet both ways on copies of the model and keeps the outcome
// whose first frame is the one that left
bool Env::out_cmd_choice(const OutEntry& c, const OutEntry& e, const Frame* next) {
  if (verbose_)
    note("packet %llu in flight across command %d on SA %d", static_cast<unsigned long long>(e.id),
         c.op, c.index);
  al::Model before = model;
  al::Model after = model;
  after.command(c.op, false, c.index, c.cfg);
  al::OutboundResult r_before = before.red_in(e.stream, e.sa);
  al::OutboundResult r_after = after.red_in(e.stream, e.sa);
  auto fits = [&](const al::OutboundResult& r) {
    return !r.frames.empty() && r.frames[0].data.size() == next->data.size() &&
           (next->abort || r.frames[0].data == next->data);
  };
  bool fits_before = fits(r_before);
  bool fits_after = fits(r_after);
  if (fits_after != fits_before) return fits_after;
  if (!fits_before && r_before.frames.empty() != r_after.frames.empty())
    return r_after.frames.empty();
  return out_cmd_taken(c, e.sa, next);
}

void Env::out_resolve(const Frame* next) {
  while (out_exp_.empty() && !out_log_.empty()) {
    auto e = out_log_.front();
    out_log_.pop_front();
    if (e->is_cmd) {
      apply_out_cmd(*e);
      continue;
    }
    for (auto it = out_log_.begin(); it != out_log_.end(); ++it) {
      OutEntry& c = **it;
      if (!c.is_cmd || c.index != e->sa) continue;
      bool taken = e->accept < 0 || uint64_t(e->accept) > c.t_done || !next ||
                   out_cmd_choice(c, *e, next);
      if (taken) {
        apply_out_cmd(c);
        out_log_.erase(it);
      }
      break;
    }
    al::OutboundResult r = model.red_in(e->stream, e->sa);
    collect_exceptions();
    if (verbose_)
      note("outbound packet %llu SA %d, %zu bytes: %zu frames, drop %d",
           static_cast<unsigned long long>(e->id), e->sa, e->stream.size(), r.frames.size(),
           r.drop_stat);
    auto cfg = std::make_shared<al::SaConfig>(out_sa_[e->sa].cfg);
    auto stream = std::make_shared<Bytes>(e->stream);
    for (size_t i = 0; i < r.frames.size(); i++) {
      ExpFrame x;
      x.f = r.frames[i];
      x.pkt = e->id;
      x.last_of_packet = i + 1 == r.frames.size();
      x.sa = e->sa;
      x.prefrag = out_sa_[e->sa].cfg.mode & 4;
      x.cfg = cfg;
      x.stream = stream;
      out_exp_.push_back(std::move(x));
    }
  }
}

void Env::check_outer(const Frame& f) {
  Ipv4 h = parse_ipv4(f.data);
  if (!h.ok || h.ihl != 5 || !h.checksum_ok || size_t(h.total) != f.data.size() || h.proto != 50)
    error("black frame with a bad outer header: %s", hex(f.data, 0, 20).c_str());
  if ((h.mf || h.offset) && h.df) error("black fragment with DF set");
  if (h.mf && ((h.total - 20) & 7)) error("black fragment with MF and a length not in 8-byte units");
}

void Env::check_packet_crypto(const ExpFrame& last) {
  std::map<uint16_t, std::vector<Bytes>> groups;
  for (const Frame& f : out_cur_frames_) {
    if (f.abort) return;
    groups[parse_ipv4(f.data).ident].push_back(f.data);
  }
  Ipv4 inner_hdr = parse_ipv4(*last.stream);
  Bytes inner_all;
  for (auto& [ident, frags] : groups) {
    Bytes whole;
    std::string why;
    if (frags.size() == 1 && !parse_ipv4(frags[0]).mf && parse_ipv4(frags[0]).offset == 0) {
      whole = frags[0];
    } else if (!reassemble(frags, &whole, &why)) {
      error("packet %llu: %s", static_cast<unsigned long long>(last.pkt), why.c_str());
      continue;
    }
    Bytes region;
    if (!esp_open(*last.cfg, whole, &region, &why)) {
      error("packet %llu: %s", static_cast<unsigned long long>(last.pkt), why.c_str());
      continue;
    }
    if (region.size() < 2 || region.back() != 4 || region[region.size() - 2] > region.size() - 2) {
      error("packet %llu: bad ESP trailer under libcrypto", static_cast<unsigned long long>(last.pkt));
      continue;
    }
    region.resize(region.size() - 2 - region[region.size() - 2]);
    inner_all = region;
    if (last.prefrag && groups.size() > 1) {
      Ipv4 ih = parse_ipv4(region);
      if (!ih.ok || !ih.checksum_ok || size_t(ih.total) != region.size())
        error("packet %llu: pre-fragment with a bad inner header",
              static_cast<unsigned long long>(last.pkt));
    }
  }
  if (groups.size() == 1 && inner_hdr.ok && size_t(inner_hdr.total) <= last.stream->size()) {
    Bytes want(last.stream->begin(), last.stream->begin() + inner_hdr.total);
    if (inner_all != want)
      error("packet %llu: decrypted inner packet differs from the red packet at byte %zu",
            static_cast<unsigned long long>(last.pkt), first_diff(inner_all, want));
  }
}

void Env::on_black_frame(const Frame& f) {
  if (!f.abort) frames_sent++;
  if (!f.abort) check_outer(f);
  out_resolve(&f);
  if (out_exp_.empty()) {
    error("unexpected black frame of %zu bytes: %s", f.data.size(), hex(f.data, 0, 40).c_str());
    return;
  }
  ExpFrame x = out_exp_.front();
  out_exp_.pop_front();
  bool normal = !x.f.must_abort && !x.f.may_abort;
  if (x.f.must_abort && !f.abort)
    error("packet %llu: frame holding filler left without the abort mark",
          static_cast<unsigned long long>(x.pkt));
  if (normal && f.abort)
    error("packet %llu: frame aborted, expected a good one",
          static_cast<unsigned long long>(x.pkt));
  if (f.data.size() != x.f.data.size()) {
    error("packet %llu SA %d: frame of %zu bytes, expected %zu (seen %s, expected %s)",
          static_cast<unsigned long long>(x.pkt), x.sa, f.data.size(), x.f.data.size(),
          hex(f.data, 0, 40).c_str(), hex(x.f.data, 0, 40).c_str());
  } else if (!f.abort && f.data != x.f.data) {
    size_t at = first_diff(f.data, x.f.data);
    error("packet %llu SA %d: frame of %zu bytes differs at byte %zu (seen %s, expected %s)",
          static_cast<unsigned long long>(x.pkt), x.sa, f.data.size(), at,
          hex(f.data, at & ~size_t(7), 24).c_str(), hex(x.f.data, at & ~size_t(7), 24).c_str());
  }
  out_cur_frames_.push_back(f);
  if (x.last_of_packet) {
    if (f.data == x.f.data) check_packet_crypto(x);
    out_cur_frames_.clear();
  }

  Ipv4 h = parse_ipv4(f.data);
  if (!f.abort && h.ok && h.offset == 0 && f.data.size() >= 36) {
    auto key = std::make_pair(key_identity(*x.cfg), get64(f.data, 28));
    if (!seq_sent_.insert(key).second)
      error("sequence number %llu sent twice under one key (SPI 0x%08x)",
            static_cast<unsigned long long>(key.second), get32(f.data, 20));
  }
  if (loopback && !f.abort) send_black(f.data);
}

// Inbound scoreboard

void Env::apply_in_cmd(const InEntry& c) {
  uint8_t st = model.command(c.op, true, c.index, c.cfg);
  collect_exceptions();
  if (st != c.rtl_status)
    error("inbound command %d on SA %d: block status %d, model status %d", c.op, c.index,
          c.rtl_status, st);
  if (st != al::kStOk) return;
  Mirror& m = in_sa_[c.index];
  if (c.op == al::kCmdInstall) {
    m.valid = true;
    m.cfg = c.cfg;
    m.epoch++;
  } else if (c.op == al::kCmdDelete) {
    m.valid = false;
  }
}

void Env::in_resolve_front() {
  auto e = in_log_.front();
  in_log_.pop_front();
  if (e->is_cmd) {
    apply_in_cmd(*e);
    return;
  }
  if (e->is_ras_ctrl) {
    model.set_ras_enable(e->ras_on);
    return;
  }
  al::InboundResult r = model.black_in(e->stream);
  collect_exceptions();

  // The IV of a reassembled datagram is in its offset 0 fragment
  Ipv4 h = parse_ipv4(e->stream);
  bool fragment = h.ok && (h.mf || h.offset);
  auto datagram = std::make_tuple(fragment ? get32(e->stream, 12) : 0u,
                                  fragment ? get32(e->stream, 16) : 0u, h.ident);
  if (fragment && h.offset == 0) frag_iv_[datagram] = black_iv(e->stream);
  if (verbose_)
    note("inbound packet %llu, %zu bytes, IV %llx: %zu delivered, drop %d (or %d)",
         static_cast<unsigned long long>(e->id), e->stream.size(),
         static_cast<unsigned long long>(black_iv(e->stream)), r.delivered.size(), r.drop_stat,
         r.alt_drop_stat);
  for (const al::RedPacket& p : r.delivered) {
    ExpRed x;
    x.p = p;
    x.ingress = e->stream.size();
    x.seq = black_iv(e->stream);
    if (fragment) {
      x.reassembled = true;
      x.seq = frag_iv_[datagram];
      frag_iv_.erase(datagram);
    }
    in_exp_.push_back(std::move(x));
  }
}

// Whole packets and reassembled datagrams keep their own order but may pass
// each other, so a frame may match the first expected packet of the other kind
bool Env::in_take_crossed(const Frame& f) {
  constexpr size_t kLookahead = 512;
  const bool front_kind = in_exp_.front().reassembled;
  for (size_t i = 1; i < kLookahead; i++) {
    while (in_exp_.size() <= i && !in_log_.empty() && !in_log_.front()->is_cmd)
      in_resolve_front();
    if (in_exp_.size() <= i) return false;
    const ExpRed& x = in_exp_[i];
    if (x.reassembled == front_kind) continue;
    if (x.p.data != f.data || x.p.sa != f.user) return false;
    auto key = std::make_tuple(int(f.user), in_sa_[f.user].epoch, x.seq);
    if (!seq_accepted_.insert(key).second)
      error("sequence number %llu accepted twice on inbound SA %d",
            static_cast<unsigned long long>(x.seq), f.user);

    // Every datagram ahead of a whole packet that leaves early is overtaken
    if (!x.reassembled) {
      for (size_t j = 0; j < i; j++) {
        ExpRed& d = in_exp_[j];
        d.overtaken++;
        overtaken_most = std::max(overtaken_most, d.overtaken);
        if (d.overtaken == overtake_limit + 1)
          error("ready datagram of %zu bytes SA %d (sequence %llu) overtaken by more than %d "
                "whole packets",
                d.p.data.size(), d.p.sa, static_cast<unsigned long long>(d.seq), overtake_limit);
      }
    }
    in_exp_.erase(in_exp_.begin() + long(i));
    red_crossed++;
    return true;
  }
  return false;
}

void Env::in_undelivered(const ExpRed& x) {
  adjust_[al::kInTxPkts] -= 1;
  adjust_[al::kInTxBytes] -= int64_t(x.ingress);
  adjust_[al::kDecDropBytes] += int64_t(x.ingress);
  adjust_[al::kDecStale] += 1;
}

void Env::on_red_frame(const Frame& f) {
  red_delivered++;
  for (;;) {
    if (in_exp_.empty()) {
      if (in_log_.empty()) {
        error("unexpected red packet of %zu bytes, SA %d: %s", f.data.size(), f.user,
              hex(f.data, 0, 40).c_str());
        return;
      }
      in_resolve_front();
      continue;
    }
    ExpRed x = in_exp_.front();
    if (x.p.data == f.data && x.p.sa == f.user) {
      in_exp_.pop_front();
      auto key = std::make_tuple(int(f.user), in_sa_[f.user].epoch, x.seq);
      if (!seq_accepted_.insert(key).second)
        error("sequence number %llu accepted twice on inbound SA %d",
              static_cast<unsigned long long>(x.seq), f.user);
      return;
    }
    if (x.may_drop) {
      in_undelivered(x);
      in_exp_.pop_front();
      continue;
    }
    if (in_take_crossed(f)) return;
    in_exp_.pop_front();
    error("red packet of %zu bytes SA %d differs from the expected one of %zu bytes SA %d at byte "
          "%zu (seen %s, expected %s)",
          f.data.size(), f.user, x.p.data.size(), x.p.sa, first_diff(f.data, x.p.data),
          hex(f.data, 0, 32).c_str(), hex(x.p.data, 0, 32).c_str());
    return;
  }
}

void Env::finish_scoreboards() {
  while (!out_log_.empty() || !out_exp_.empty()) {
    out_resolve(nullptr);
    if (!out_exp_.empty()) {
      error("%zu expected black frames never left, first of packet %llu SA %d (%zu bytes)",
            out_exp_.size(), static_cast<unsigned long long>(out_exp_.front().pkt),
            out_exp_.front().sa, out_exp_.front().f.data.size());
      out_exp_.clear();
    }
  }
  while (!in_log_.empty()) in_resolve_front();
  size_t missing = 0;
  for (const ExpRed& x : in_exp_) {
    if (x.may_drop) {
      in_undelivered(x);
    } else {
      if (missing == 0)
        error("expected red packet of %zu bytes SA %d never left", x.p.data.size(), x.p.sa);
      missing++;
    }
  }
  if (missing > 1) error("%zu expected red packets never left in all", missing);
  in_exp_.clear();
}

int Env::finish() {
  drain();
  finish_scoreboards();

  std::vector<uint64_t> rtl(al::kNumStats), want(al::kNumStats), want_max(al::kNumStats);
  for (int n = 0; n < al::kNumStats; n++) {
    rtl[n] = read_counter(n);
    want[n] = uint64_t(int64_t(model.counter(n)) + adjust_[n]);
    want_max[n] = uint64_t(int64_t(model.counter_max(n)) + adjust_[n]);
    final_counters[n] = rtl[n];
  }

  // Counters compared by their sum where timing decides between them
  std::vector<std::vector<int>> groups = flex_groups_;
  groups.push_back({al::kDecReplay, al::kDecReplayCommit});
  groups.push_back({al::kExcReports, al::kExcLost});
  for (bool merged = true; merged;) {
    merged = false;
    for (size_t a = 0; a < groups.size() && !merged; a++)
      for (size_t b = a + 1; b < groups.size() && !merged; b++)
        for (int n : groups[b])
          if (std::find(groups[a].begin(), groups[a].end(), n) != groups[a].end()) {
            for (int m : groups[b])
              if (std::find(groups[a].begin(), groups[a].end(), m) == groups[a].end())
                groups[a].push_back(m);
            groups.erase(groups.begin() + long(b));
            merged = true;
            break;
          }
  }
  std::vector<bool> grouped(al::kNumStats, false);
  for (auto& g : groups) {
    uint64_t sum_rtl = 0, sum_want = 0;
    std::string names;
    for (int n : g) {
      grouped[n] = true;
      sum_rtl += rtl[n];
      sum_want += want[n];
      names += std::string(names.empty() ? "" : "+") + kStatNames[n];
    }
    if (sum_rtl != sum_want)
      error("counters %s sum to %llu, expected %llu", names.c_str(),
            static_cast<unsigned long long>(sum_rtl), static_cast<unsigned long long>(sum_want));
  }
  for (int n = 0; n < al::kNumStats; n++)
    if (!grouped[n] && (rtl[n] < want[n] || rtl[n] > want_max[n]))
      error("counter %s is %llu, expected %llu%s", kStatNames[n],
            static_cast<unsigned long long>(rtl[n]), static_cast<unsigned long long>(want[n]),
            want_max[n] != want[n] ? " or up to the may-abort frames" : "");

  // Conservation
  auto sum = [&](int lo, int hi) {
    uint64_t s = 0;
    for (int n = lo; n <= hi; n++) s += rtl[n];
    return s;
  };
  if (rtl[al::kOutRxBytes] != rtl[al::kOutTxBytes] + rtl[al::kOutDropBytes])
    error("OUT_RX_BYTES %llu is not OUT_TX_BYTES + OUT_DROP_BYTES",
          static_cast<unsigned long long>(rtl[al::kOutRxBytes]));
  if (rtl[al::kOutRxPkts] != rtl[al::kOutTxPkts] + sum(al::kOutMalformed, al::kOutLength))
    error("OUT_RX_PKTS %llu is not OUT_TX_PKTS plus the outbound drops",
          static_cast<unsigned long long>(rtl[al::kOutRxPkts]));
  if (rtl[al::kInRxBytes] !=
      rtl[al::kInTxBytes] + rtl[al::kRasDropBytes] + rtl[al::kDecDropBytes])
    error("IN_RX_BYTES %llu is not IN_TX_BYTES + RAS_DROP_BYTES + DEC_DROP_BYTES",
          static_cast<unsigned long long>(rtl[al::kInRxBytes]));
  if (rtl[al::kRasReassembled] == 0 &&
      rtl[al::kInRxPkts] !=
          rtl[al::kInTxPkts] + sum(al::kRasMalformed, al::kRasPoisoned) +
              sum(al::kDecShort, al::kDecReplayCommit))
    error("IN_RX_PKTS %llu is not IN_TX_PKTS plus the inbound drops",
          static_cast<unsigned long long>(rtl[al::kInRxPkts]));
  if (rtl[al::kOutTxFrames] != frames_sent)
    error("OUT_TX_FRAMES %llu, but %llu good frames left black out",
          static_cast<unsigned long long>(rtl[al::kOutTxFrames]),
          static_cast<unsigned long long>(frames_sent));
  if (rtl[al::kInTxPkts] != red_delivered)
    error("IN_TX_PKTS %llu, but %llu packets left red out",
          static_cast<unsigned long long>(rtl[al::kInTxPkts]),
          static_cast<unsigned long long>(red_delivered));

  // Exception reports, in any order between sources
  std::vector<Bytes> pending = exc_expected;
  for (const Bytes& r : exc_seen) {
    auto it = std::find(pending.begin(), pending.end(), r);
    if (it == pending.end()) {
      auto near = std::find_if(pending.begin(), pending.end(), [&](const Bytes& p) {
        return p.size() >= 8 && r.size() >= 8 && p[0] == r[0];
      });
      error("unexpected exception report %s%s%s", hex(r, 0, 48).c_str(),
            near == pending.end() ? "" : ", nearest expected ",
            near == pending.end() ? "" : hex(*near, 0, 48).c_str());
    } else {
      pending.erase(it);
    }
  }
  if (exc_seen.size() != rtl[al::kExcReports])
    error("%zu exception reports left the port, EXC_REPORTS is %llu", exc_seen.size(),
          static_cast<unsigned long long>(rtl[al::kExcReports]));
  if (pending.size() != rtl[al::kExcLost])
    error("%zu expected exception reports missing, EXC_LOST is %llu", pending.size(),
          static_cast<unsigned long long>(rtl[al::kExcLost]));

  if (apb_wait_errors > 1)
    error("%llu of %llu APB accesses had the wrong number of wait states",
          static_cast<unsigned long long>(apb_wait_errors),
          static_cast<unsigned long long>(apb_accesses));

  printf("counters:");
  for (int n = 0; n < al::kNumStats; n++)
    if (rtl[n]) printf(" %s=%llu", kStatNames[n], static_cast<unsigned long long>(rtl[n]));
  printf("\n%llu cycles, red in stalled %llu cycles\n", static_cast<unsigned long long>(cycle),
         static_cast<unsigned long long>(red_in.stalled_cycles));
  return errors;
}

}  // namespace tb
