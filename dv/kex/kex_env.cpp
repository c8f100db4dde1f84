// Top-level environment of al_kex: APB driver, irq monitor, command helpers
#include "kex_env.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vkex.h"
#include "kex_openssl.h"
#include "kex_timing.h"
#include "verilated.h"

namespace kex {

namespace {

constexpr int kMaxErrorsShown = 30;
constexpr uint64_t kLearnLimit = 3000000;  // cycles a command may take while its count is learned

// The internal reset ends at the second rising edge after rst_n rises
constexpr uint64_t kSyncEdges = 2;

bool in_range(const Value& v) { return !is_zero(v) && compare(v, n256()) < 0; }

const Value* input(const Inputs& inputs, int slot) {
  const Value* found = nullptr;
  for (const auto& [s, v] : inputs)
    if (s == slot) found = &v;
  return found;
}

}  // namespace

Value Rng::scalar() {
  for (;;) {
    Value v = value();
    if (in_range(v)) return v;
  }
}

Env::Env(const std::string& test_name, uint64_t seed_value, int argc, char** argv)
    : test(test_name),
      seed(seed_value),
      rng(seed_value * 0x9E3779B97F4A7C15ull ^ std::hash<std::string>()(test_name)),
      model(spec_timing()) {
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  trace_ = getenv("KEX_TB_APB_TRACE") != nullptr;
  top_ = new Vkex(ctx_, "top");

  // Power up with rst_n high and checks off, so that the fall of rst_n is
  // an edge that every flop sees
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
  ctx_->assertOn(true);
  model.reset();
}

Env::~Env() {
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
  top_->final();
  std::_Exit(2);
}

bool Env::pready() const { return top_->pready; }
bool Env::irq_pin() const { return top_->irq; }

// Simulation

void Env::drive() {
  top_->rst_n = rst_n_;
  top_->psel = psel_;
  top_->penable = penable_;
  if (psel_) {
    top_->pwrite = pwrite_;
    top_->paddr = paddr_;
    top_->pwdata = pwdata_;
  } else {
    uint64_t noise = rng.next();
    top_->pwrite = noise & 1;
    top_->paddr = uint16_t(noise >> 8) & 0xfff;
    top_->pwdata = uint32_t(noise >> 32);
    top_->pstrb = uint8_t(noise >> 24) & 0xf;
  }
}

void Env::sample() {
  if (psel_ && penable_ && top_->pready && !apb_done_) {
    apb_done_ = true;
    apb_rdata_ = top_->prdata;
    apb_err_ = top_->pslverr;
  }
}

void Env::monitor() {
  if (!rst_n_ || cycle < released_) {
    if (top_->pready) error("pready high while the internal reset is held (rst_n %d)", rst_n_);
    if (top_->irq) error("irq high while the internal reset is held");
    irq_prev_ = top_->irq;
    return;
  }
  if (model.running() && !model.length_known()) {
    irq_log_.push_back(top_->irq);
    if (top_->irq && !irq_prev_) last_irq_rise = cycle;
    irq_prev_ = top_->irq;
    return;
  }
  model.advance(cycle);
  bool expected = model.irq();
  if (top_->irq != expected && irq_errors_++ < 5)
    error("irq is %d, expected %d (IRQ_STATUS.DONE and IRQ_ENABLE.DONE of the model)", top_->irq,
          expected);
  if (top_->irq && !irq_prev_) last_irq_rise = cycle;
  irq_prev_ = top_->irq;
}

void Env::tick() {
  drive();
  top_->eval();
  sample();
  monitor();
  top_->clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  ctx_->timeInc(1);
  cycle++;
  if (ctx_->gotFinish() || ctx_->gotError()) fatal("simulation stopped by an assertion or $stop");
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
    if (cycle < released_ + kSyncEdges || !rst_n_) limit = cycle + 64;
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
  Access a = raw(is_write, addr, data);
  if (is_write) last_write_ = a.complete;
  Response r = is_write ? model.write(a.setup, addr, data) : model.read(a.setup, addr);
  const char* kind = is_write ? "write" : "read";
  if (trace_)
    note("APB %s 0x%03x = 0x%08x%s, %d wait states", kind, addr, is_write ? data : a.data,
         a.slverr ? " pslverr" : "", a.waits);
  if (a.slverr != r.slverr)
    error("APB %s of 0x%03x (setup in cycle %llu): pslverr %d, expected %d", kind, addr,
          static_cast<unsigned long long>(a.setup), a.slverr, r.slverr);
  const int base = is_write ? 0 : 2;
  const bool either = r.waits_either && (a.waits == base || a.waits == base + 1);
  if (a.waits != r.waits && !either)
    error("APB %s of 0x%03x (setup in cycle %llu): %d wait states, expected %d", kind, addr,
          static_cast<unsigned long long>(a.setup), a.waits, r.waits);
  if (!is_write && ((a.data ^ r.data) & r.care))
    error("APB read of 0x%03x (setup in cycle %llu): 0x%08x, expected 0x%08x", addr,
          static_cast<unsigned long long>(a.setup), a.data, r.data);
  return a;
}

uint32_t Env::read(uint16_t addr) { return checked(false, addr, 0).data; }

void Env::write(uint16_t addr, uint32_t data) { checked(true, addr, data); }

// Reset

void Env::reset_assert() {
  rst_n_ = false;
  model.reset();
  irq_log_.clear();
  top_->rst_n = 0;
  top_->eval();
}

void Env::reset_release() {
  rst_n_ = true;
  released_ = cycle + kSyncEdges;
  model.release(released_);
}

void Env::wait_init() {
  while (cycle < released_) tick();
  if (model.init_known()) {
    while (model.init_at(cycle)) tick();
    return;
  }
  for (;;) {
    Access a = raw(false, reg::kStatus, 0);
    if (!(a.data & reg::kStatusInit)) {
      model.learn_init(a.complete);
      note("initialization ended by cycle %llu after the internal reset (no Timing figure)",
           static_cast<unsigned long long>(a.complete - released_));
      return;
    }
    if (cycle > released_ + 100000) fatal("STATUS.INIT still 1 after 100000 cycles");
  }
}

// Slots and commands

void Env::load(int slot, const Value& v) {
  int order[kWords];
  for (int w = 0; w < kWords; w++) order[w] = w;
  std::shuffle(order, order + kWords, rng.gen);
  for (int w : order) {
    write(reg::window(slot, w), v[size_t(w)]);
    idle();
  }
}

Value Env::fetch(int slot) {
  Value v;
  for (int w = 0; w < kWords; w++) {
    v[size_t(w)] = read(reg::window(slot, w));
    idle();
  }
  return v;
}

void Env::start(uint8_t code) {
  write(reg::kCtrl, uint32_t(code) | (uint32_t(rng.next()) & ~0xfu));
}

void Env::learn(uint8_t code, bool early) {
  const uint64_t start = model.start_cycle();
  const bool before = model.irq();
  Access a;
  do {
    run(uint64_t(rng.range(16, 64)));
    a = raw(false, reg::kStatus, 0);
    if (cycle - start > kLearnLimit) fatal("%s still busy after %llu cycles", command_name(code),
                                           static_cast<unsigned long long>(kLearnLimit));
  } while (a.data & reg::kStatusBusy);
  uint64_t length = raw(false, reg::kCycles, 0).data;
  model.learn_length(length);
  (early ? model.timing.early : model.timing.full)[code] = length;
  learned[{code, early}] = length;
  note("%s%s took %llu cycles, learned because the Timing table gives no figure",
       command_name(code), early ? " (input check)" : "", static_cast<unsigned long long>(length));
  for (size_t i = 0; i < irq_log_.size(); i++) {
    uint64_t t = start + 1 + i;
    if (t <= last_write_ + 1) continue;
    bool expected = t > start + length ? model.irq_enabled() || before : before;
    if (bool(irq_log_[i]) != expected) {
      error("irq is %d in cycle %llu, %llu cycles after the start of %s, expected %d", irq_log_[i],
            static_cast<unsigned long long>(t), static_cast<unsigned long long>(t - start),
            command_name(code), expected);
      break;
    }
  }
  irq_log_.clear();
  model.advance(cycle);
}

void Env::wait_done(bool poll_registers) {
  if (!model.running()) return;
  const uint8_t code = model.last_code();
  const bool early = model.last_early();
  if (!model.length_known()) {
    learn(code, early);
  } else {
    const uint64_t end = model.end_cycle();
    uint64_t next_poll = cycle + uint64_t(rng.range(500, 40000));
    while (cycle <= end) {
      if (poll_registers && cycle >= next_poll && cycle + 8 < end) {
        read(rng.chance(0.5) ? reg::kStatus : reg::kCycles);
        next_poll = cycle + uint64_t(rng.range(500, 40000));
      } else {
        tick();
      }
    }
  }
  measured[{code, early}] = model.end_cycle() - model.start_cycle();
  idle();
}

void Env::check_slots() {
  for (int slot = 0; slot < kNumSlots; slot++) fetch(slot);
}

Outcome Env::command(uint8_t code, const Inputs& inputs) {
  Inputs order = inputs;
  std::shuffle(order.begin(), order.end(), rng.gen);
  for (const auto& [slot, value] : order) load(slot, value);
  start(code);
  wait_done();
  read(reg::kStatus);
  idle();
  read(reg::kCycles);
  idle();
  read(reg::kCmdCount);
  check_slots();
  Outcome o = model.last_outcome();
  check_independent(code, inputs, o);
  return o;
}

// Checks the model's outcome with OpenSSL's own routines
void Env::check_independent(uint8_t code, const Inputs& inputs, const Outcome& o) {
  Value zero{};
  auto get = [&](int slot) { return input(inputs, slot) ? *input(inputs, slot) : zero; };
  const Value d = get(kSlotKey), k = get(kSlotNonce), qx = get(kSlotPx), qy = get(kSlotPy);
  const Value e = get(kSlotHash), r = get(kSlotRes0), s = get(kSlotRes1);
  Value x, y;
  switch (code) {
    case kCmdX25519: {
      bool derived = ossl_x25519(d, qx, &x);
      if (derived != (o.error == kErrNone) || (derived && x != o.res0))
        error("OpenSSL X25519 disagrees with the model: %s, model %s (%s)",
              derived ? to_le_bytes(x).c_str() : "refused", to_le_bytes(o.res0).c_str(),
              error_name(o.error));
      break;
    }
    case kCmdKeygen:
      if (!in_range(d)) {
        if (o.error != kErrKeyRange) error("keygen of d out of range gives %s", error_name(o.error));
      } else if (!ossl_public_key(d, &x, &y) || x != o.res0 || y != o.res1 || o.error) {
        error("EC_POINT_mul disagrees with the model on keygen of d %s", to_hex(d).c_str());
      }
      break;
    case kCmdEcdh: {
      uint8_t expected = !in_range(d) ? kErrKeyRange : !ossl_point_valid(qx, qy) ? kErrPointInvalid : kErrNone;
      if (expected != o.error)
        error("ECDH error %s, OpenSSL checks give %s", error_name(o.error), error_name(expected));
      else if (!expected && (!ossl_ecdh(d, qx, qy, &x) || x != o.res0))
        error("EC_POINT_mul disagrees with the model on ECDH");
      break;
    }
    case kCmdSign: {
      uint8_t expected = !in_range(d) ? kErrKeyRange : !in_range(k) ? kErrNonceRange : kErrNone;
      if (expected) {
        if (o.error != expected) error("sign error %s, expected %s", error_name(o.error), error_name(expected));
        break;
      }
      Value kx;
      if (!ossl_public_key(k, &kx, &y)) error("EC_POINT_mul of the nonce failed");
      Value rr = mod_n(kx);
      Value ss = mul_mod_n(rr, d);  // s is zero when r·d = -e
      if (is_zero(rr) || ss == neg_mod_n(e)) {
        if (o.error != kErrSigRetry) error("sign with r or s zero gives %s", error_name(o.error));
        break;
      }
      if (o.error || o.res0 != rr)
        error("sign: r %s (%s), x of k·G mod n is %s", to_hex(o.res0).c_str(), error_name(o.error),
              to_hex(rr).c_str());
      if (!ossl_public_key(d, &x, &y) || ossl_verify(x, y, e, o.res0, o.res1) != 1)
        error("ECDSA_do_verify refuses the signature r %s s %s", to_hex(o.res0).c_str(),
              to_hex(o.res1).c_str());
      break;
    }
    case kCmdVerify: {
      uint8_t expected;
      if (!ossl_point_valid(qx, qy))
        expected = kErrPointInvalid;
      else if (!in_range(r) || !in_range(s))
        expected = kErrSigRange;
      else
        expected = ossl_verify(qx, qy, e, r, s) == 1 ? kErrNone : kErrSigInvalid;
      if (expected != o.error)
        error("verify gives %s, OpenSSL gives %s", error_name(o.error), error_name(expected));
      break;
    }
    default:
      break;
  }
}

}  // namespace kex
