// Transaction-level model of al_kex on OpenSSL BIGNUM arithmetic
#include "kex_model.h"

#include <openssl/bn.h>

#include <algorithm>
#include <cstdio>
#include <memory>
#include <stdexcept>

namespace kex {

namespace {

struct BnFree {
  void operator()(BIGNUM* b) const { BN_free(b); }
};
struct CtxFree {
  void operator()(BN_CTX* c) const { BN_CTX_free(c); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn bn() { return Bn(BN_new()); }

Bn bn_of(const Value& v) {
  unsigned char bytes[32];
  for (int i = 0; i < 32; i++) bytes[31 - i] = uint8_t(v[size_t(i / 4)] >> (8 * (i % 4)));
  return Bn(BN_bin2bn(bytes, 32, nullptr));
}

Bn bn_copy(const BIGNUM* a) { return Bn(BN_dup(a)); }

Value value_of(const BIGNUM* b) {
  unsigned char bytes[32];
  if (BN_num_bytes(b) > 32 || BN_bn2binpad(b, bytes, 32) != 32)
    throw std::runtime_error("number wider than 256 bits");
  Value v{};
  for (int i = 0; i < 32; i++) v[size_t(i / 4)] |= uint32_t(bytes[31 - i]) << (8 * (i % 4));
  return v;
}

Bn bn_hex(const char* text) {
  BIGNUM* b = nullptr;
  BN_hex2bn(&b, text);
  return Bn(b);
}

// Field arithmetic on one modulus
class Field {
 public:
  explicit Field(const BIGNUM* m) : m_(BN_dup(m)), ctx_(BN_CTX_new()) {}
  Bn add(const BIGNUM* a, const BIGNUM* b) const {
    Bn r = bn();
    BN_mod_add(r.get(), a, b, m_.get(), ctx_.get());
    return r;
  }
  Bn sub(const BIGNUM* a, const BIGNUM* b) const {
    Bn r = bn();
    BN_mod_sub(r.get(), a, b, m_.get(), ctx_.get());
    return r;
  }
  Bn mul(const BIGNUM* a, const BIGNUM* b) const {
    Bn r = bn();
    BN_mod_mul(r.get(), a, b, m_.get(), ctx_.get());
    return r;
  }
  Bn reduce(const BIGNUM* a) const {
    Bn r = bn();
    BN_nnmod(r.get(), a, m_.get(), ctx_.get());
    return r;
  }
  // Fermat inverse, zero maps to zero
  Bn inverse(const BIGNUM* a) const {
    Bn e = bn_copy(m_.get());
    BN_sub_word(e.get(), 2);
    Bn r = bn();
    BN_mod_exp(r.get(), a, e.get(), m_.get(), ctx_.get());
    return r;
  }
  const BIGNUM* modulus() const { return m_.get(); }

 private:
  Bn m_;
  std::unique_ptr<BN_CTX, CtxFree> ctx_;
};

struct Curve {
  Bn p = bn_hex("FFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF");
  Bn n = bn_hex("FFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551");
  Bn b = bn_hex("5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B");
  Bn gx = bn_hex("6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296");
  Bn gy = bn_hex("4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5");
  Bn p25519 = bn_hex("7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED");
  Field fp{p.get()};
  Field fn{n.get()};
  Field f25519{p25519.get()};
};

const Curve& curve() {
  static const Curve c;
  return c;
}

// Affine P-256 point, infinity flagged
struct Point {
  bool infinity = true;
  Bn x = bn();
  Bn y = bn();
};

Point point(const BIGNUM* x, const BIGNUM* y) {
  Point p;
  p.infinity = false;
  p.x = bn_copy(x);
  p.y = bn_copy(y);
  return p;
}

Point copy(const Point& a) {
  Point p;
  p.infinity = a.infinity;
  p.x = bn_copy(a.x.get());
  p.y = bn_copy(a.y.get());
  return p;
}

Point twice(const Point& a) {
  const Field& f = curve().fp;
  if (a.infinity || BN_is_zero(a.y.get())) return Point();
  Bn three = bn();
  BN_set_word(three.get(), 3);
  Bn xx = f.mul(a.x.get(), a.x.get());
  Bn slope_num = f.sub(f.mul(three.get(), xx.get()).get(), three.get());
  Bn slope = f.mul(slope_num.get(), f.inverse(f.add(a.y.get(), a.y.get()).get()).get());
  Bn x = f.sub(f.mul(slope.get(), slope.get()).get(), f.add(a.x.get(), a.x.get()).get());
  Bn y = f.sub(f.mul(slope.get(), f.sub(a.x.get(), x.get()).get()).get(), a.y.get());
  return point(x.get(), y.get());
}

Point plus(const Point& a, const Point& b) {
  const Field& f = curve().fp;
  if (a.infinity) return copy(b);
  if (b.infinity) return copy(a);
  if (BN_cmp(a.x.get(), b.x.get()) == 0)
    return BN_cmp(a.y.get(), b.y.get()) == 0 ? twice(a) : Point();
  Bn slope = f.mul(f.sub(b.y.get(), a.y.get()).get(),
                   f.inverse(f.sub(b.x.get(), a.x.get()).get()).get());
  Bn x = f.sub(f.sub(f.mul(slope.get(), slope.get()).get(), a.x.get()).get(), b.x.get());
  Bn y = f.sub(f.mul(slope.get(), f.sub(a.x.get(), x.get()).get()).get(), a.y.get());
  return point(x.get(), y.get());
}

Point times(const BIGNUM* k, const Point& a) {
  Point r;
  for (int i = BN_num_bits(k) - 1; i >= 0; i--) {
    r = twice(r);
    if (BN_is_bit_set(k, i)) r = plus(r, a);
  }
  return r;
}

Point base() { return point(curve().gx.get(), curve().gy.get()); }

bool in_scalar_range(const BIGNUM* k) { return !BN_is_zero(k) && BN_cmp(k, curve().n.get()) < 0; }

// Both coordinates below p and y^2 = x^3 - 3x + b
bool valid_point(const BIGNUM* x, const BIGNUM* y) {
  const Curve& c = curve();
  if (BN_cmp(x, c.p.get()) >= 0 || BN_cmp(y, c.p.get()) >= 0) return false;
  const Field& f = c.fp;
  Bn three = bn();
  BN_set_word(three.get(), 3);
  Bn rhs = f.mul(f.mul(x, x).get(), x);
  rhs = f.sub(rhs.get(), f.mul(three.get(), x).get());
  rhs = f.add(rhs.get(), c.b.get());
  return BN_cmp(f.mul(y, y).get(), rhs.get()) == 0;
}

// RFC 7748 section 5, with the clamping and masking done here
Value x25519(const Value& scalar, const Value& u_in) {
  const Field& f = curve().f25519;
  Value k = scalar;
  k[0] &= ~7u;
  k[7] &= 0x7fffffffu;
  k[7] |= 0x40000000u;
  Value u = u_in;
  u[7] &= 0x7fffffffu;
  Bn x1 = f.reduce(bn_of(u).get());
  Bn kk = bn_of(k);
  Bn a24 = bn();
  BN_set_word(a24.get(), 121665);

  Bn x2 = bn(), z2 = bn(), z3 = bn();
  BN_one(x2.get());
  BN_one(z3.get());
  Bn x3 = bn_copy(x1.get());
  int swap = 0;
  for (int t = 254; t >= 0; t--) {
    int bit = BN_is_bit_set(kk.get(), t);
    swap ^= bit;
    if (swap) {
      std::swap(x2, x3);
      std::swap(z2, z3);
    }
    swap = bit;
    Bn a = f.add(x2.get(), z2.get());
    Bn aa = f.mul(a.get(), a.get());
    Bn b = f.sub(x2.get(), z2.get());
    Bn bb = f.mul(b.get(), b.get());
    Bn e = f.sub(aa.get(), bb.get());
    Bn c = f.add(x3.get(), z3.get());
    Bn d = f.sub(x3.get(), z3.get());
    Bn da = f.mul(d.get(), a.get());
    Bn cb = f.mul(c.get(), b.get());
    Bn sum = f.add(da.get(), cb.get());
    Bn diff = f.sub(da.get(), cb.get());
    x3 = f.mul(sum.get(), sum.get());
    z3 = f.mul(x1.get(), f.mul(diff.get(), diff.get()).get());
    x2 = f.mul(aa.get(), bb.get());
    z2 = f.mul(e.get(), f.add(aa.get(), f.mul(a24.get(), e.get()).get()).get());
  }
  if (swap) {
    std::swap(x2, x3);
    std::swap(z2, z3);
  }
  return value_of(f.mul(x2.get(), f.inverse(z2.get()).get()).get());
}

Outcome keygen(const Slots& s) {
  Outcome o;
  Bn d = bn_of(s[kSlotKey]);
  if (!in_scalar_range(d.get())) {
    o.error = kErrKeyRange;
    o.early = true;
    return o;
  }
  Point q = times(d.get(), base());
  o.keep_res0 = o.keep_res1 = true;
  o.res0 = value_of(q.x.get());
  o.res1 = value_of(q.y.get());
  return o;
}

Outcome ecdh(const Slots& s) {
  Outcome o;
  Bn d = bn_of(s[kSlotKey]);
  Bn qx = bn_of(s[kSlotPx]);
  Bn qy = bn_of(s[kSlotPy]);
  if (!in_scalar_range(d.get()))
    o.error = kErrKeyRange;
  else if (!valid_point(qx.get(), qy.get()))
    o.error = kErrPointInvalid;
  if (o.error) {
    o.early = true;
    return o;
  }
  Point r = times(d.get(), point(qx.get(), qy.get()));
  o.keep_res0 = true;
  o.res0 = value_of(r.x.get());
  return o;
}

Outcome sign(const Slots& s) {
  const Curve& c = curve();
  Outcome o;
  Bn d = bn_of(s[kSlotKey]);
  Bn k = bn_of(s[kSlotNonce]);
  if (!in_scalar_range(d.get()))
    o.error = kErrKeyRange;
  else if (!in_scalar_range(k.get()))
    o.error = kErrNonceRange;
  if (o.error) {
    o.early = true;
    return o;
  }
  Bn e = c.fn.reduce(bn_of(s[kSlotHash]).get());
  Point kg = times(k.get(), base());
  Bn r = c.fn.reduce(kg.x.get());
  Bn sum = c.fn.add(e.get(), c.fn.mul(r.get(), d.get()).get());
  Bn sig = c.fn.mul(c.fn.inverse(k.get()).get(), sum.get());
  if (BN_is_zero(r.get()) || BN_is_zero(sig.get())) {
    o.error = kErrSigRetry;
    return o;
  }
  o.keep_res0 = o.keep_res1 = true;
  o.res0 = value_of(r.get());
  o.res1 = value_of(sig.get());
  return o;
}

Outcome verify(const Slots& s) {
  const Curve& c = curve();
  Outcome o;
  Bn qx = bn_of(s[kSlotPx]);
  Bn qy = bn_of(s[kSlotPy]);
  Bn r = bn_of(s[kSlotRes0]);
  Bn sig = bn_of(s[kSlotRes1]);
  if (!valid_point(qx.get(), qy.get()))
    o.error = kErrPointInvalid;
  else if (!in_scalar_range(r.get()) || !in_scalar_range(sig.get()))
    o.error = kErrSigRange;
  if (o.error) {
    o.early = true;
    return o;
  }
  Bn e = c.fn.reduce(bn_of(s[kSlotHash]).get());
  Bn w = c.fn.inverse(sig.get());
  Bn u1 = c.fn.mul(e.get(), w.get());
  Bn u2 = c.fn.mul(r.get(), w.get());
  Point sum = plus(times(u1.get(), base()), times(u2.get(), point(qx.get(), qy.get())));
  if (sum.infinity || BN_cmp(c.fn.reduce(sum.x.get()).get(), r.get()) != 0)
    o.error = kErrSigInvalid;
  return o;
}

int hex_digit(char ch) {
  if (ch >= '0' && ch <= '9') return ch - '0';
  if (ch >= 'a' && ch <= 'f') return ch - 'a' + 10;
  if (ch >= 'A' && ch <= 'F') return ch - 'A' + 10;
  throw std::runtime_error(std::string("bad hex digit ") + ch);
}

std::string strip(const std::string& text) {
  std::string out;
  for (char ch : text)
    if (ch != ' ' && ch != '_' && ch != ':') out += ch;
  if (out.size() > 2 && out[0] == '0' && (out[1] == 'x' || out[1] == 'X')) out = out.substr(2);
  return out;
}

}  // namespace

// Numbers

Value from_hex(const std::string& text) {
  std::string digits = strip(text);
  if (digits.size() > 64) {
    size_t extra = digits.size() - 64;
    for (size_t i = 0; i < extra; i++)
      if (digits[i] != '0') throw std::runtime_error("value wider than 256 bits: " + text);
    digits = digits.substr(extra);
  }
  Value v{};
  for (size_t i = 0; i < digits.size(); i++) {
    size_t bit = 4 * (digits.size() - 1 - i);
    v[bit / 32] |= uint32_t(hex_digit(digits[i])) << (bit % 32);
  }
  return v;
}

Value from_le_bytes(const std::string& text) {
  std::string digits = strip(text);
  if (digits.size() != 64) throw std::runtime_error("X25519 string is not 32 bytes: " + text);
  Value v{};
  for (int i = 0; i < 32; i++) {
    uint32_t byte = uint32_t(hex_digit(digits[size_t(2 * i)]) << 4 | hex_digit(digits[size_t(2 * i + 1)]));
    v[size_t(i / 4)] |= byte << (8 * (i % 4));
  }
  return v;
}

std::string to_hex(const Value& v) {
  char buf[80];
  char* at = buf;
  for (int w = kWords - 1; w >= 0; w--) at += snprintf(at, 9, "%08x", v[size_t(w)]);
  return buf;
}

std::string to_le_bytes(const Value& v) {
  std::string out;
  char buf[4];
  for (int i = 0; i < 32; i++) {
    snprintf(buf, sizeof buf, "%02x", (v[size_t(i / 4)] >> (8 * (i % 4))) & 0xff);
    out += buf;
  }
  return out;
}

bool is_zero(const Value& v) {
  return std::all_of(v.begin(), v.end(), [](uint32_t w) { return w == 0; });
}

int compare(const Value& a, const Value& b) {
  for (int w = kWords - 1; w >= 0; w--)
    if (a[size_t(w)] != b[size_t(w)]) return a[size_t(w)] < b[size_t(w)] ? -1 : 1;
  return 0;
}

struct CurveValues {
  Value p25519, p, n, b, gx, gy;
};

const CurveValues& curve_values() {
  static const CurveValues v = {value_of(curve().p25519.get()), value_of(curve().p.get()),
                                value_of(curve().n.get()),      value_of(curve().b.get()),
                                value_of(curve().gx.get()),     value_of(curve().gy.get())};
  return v;
}

const Value& p25519() { return curve_values().p25519; }
const Value& p256() { return curve_values().p; }
const Value& n256() { return curve_values().n; }
const Value& p256_b() { return curve_values().b; }
const Value& p256_gx() { return curve_values().gx; }
const Value& p256_gy() { return curve_values().gy; }

Value mod_n(const Value& a) { return value_of(curve().fn.reduce(bn_of(a).get()).get()); }

Value mul_mod_n(const Value& a, const Value& b) {
  return value_of(curve().fn.mul(bn_of(a).get(), bn_of(b).get()).get());
}

Value neg_mod_n(const Value& a) {
  Bn zero = bn();
  return value_of(curve().fn.sub(zero.get(), curve().fn.reduce(bn_of(a).get()).get()).get());
}

// Commands

bool is_known_command(uint8_t code) { return code >= kCmdX25519 && code <= kCmdClear; }

const char* command_name(uint8_t code) {
  static const char* const names[] = {"unknown",     "X25519",       "P256_KEYGEN", "P256_ECDH",
                                      "ECDSA_SIGN", "ECDSA_VERIFY", "CLEAR"};
  return is_known_command(code) ? names[code] : names[0];
}

const char* error_name(uint8_t code) {
  static const char* const names[] = {"NONE",        "KEY_RANGE", "NONCE_RANGE", "POINT_INVALID",
                                      "ZERO_RESULT", "SIG_RETRY", "SIG_RANGE",   "SIG_INVALID"};
  return code < 8 ? names[code] : "unknown";
}

Outcome compute(uint8_t code, const Slots& slots) {
  Outcome o;
  switch (code) {
    case kCmdX25519:
      o.res0 = x25519(slots[kSlotKey], slots[kSlotPx]);
      if (is_zero(o.res0))
        o.error = kErrZeroResult;
      else
        o.keep_res0 = true;
      return o;
    case kCmdKeygen:
      return keygen(slots);
    case kCmdEcdh:
      return ecdh(slots);
    case kCmdSign:
      return sign(slots);
    case kCmdVerify:
      return verify(slots);
    default:
      return o;
  }
}

// Registers and timing

Model::Model(const Timing& t) : timing(t) {}

void Model::reset() {
  in_reset_ = true;
  running_ = false;
  ctrl_ = 0;
  error_ = 0;
  done_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  cmd_count_ = 0;
  hyst_ = hyst_before_ = reg::kHystReset;
  hyst_written_ = 0;
  last_cycles_ = 0;
  any_activity_ = false;
  outcome_ = Outcome();
}

void Model::release(uint64_t released) {
  in_reset_ = false;
  released_ = released;
  init_length_ = timing.init;
  init_exact_ = init_length_ != 0;
  for (auto& slot : slots_) slot.fill(0);
  // The clock also runs in the first cycle after INIT falls
  if (init_length_) note_activity(released_, released_ + init_length_);
}

void Model::learn_init(uint64_t first_idle) {
  init_length_ = first_idle - released_;
  init_exact_ = false;
  note_activity(released_, first_idle - 1);
}

void Model::learn_length(uint64_t cycles) { length_ = cycles; }

uint64_t Model::expected_length(uint8_t code, bool early) const {
  return early ? timing.early[code] : timing.full[code];
}

void Model::note_activity(uint64_t first, uint64_t last) {
  (void)first;
  if (!any_activity_ || last > last_activity_) last_activity_ = last;
  any_activity_ = true;
}

void Model::advance(uint64_t t) {
  if (running_ && length_ && t > start_ + length_) finish();
}

void Model::finish() {
  running_ = false;
  for (auto& slot : slots_) slot.fill(0);
  if (!outcome_.error && outcome_.keep_res0) slots_[kSlotRes0] = outcome_.res0;
  if (!outcome_.error && outcome_.keep_res1) slots_[kSlotRes1] = outcome_.res1;
  error_ = outcome_.error;
  done_ = true;
  irq_status_ |= 1;
  cmd_count_++;
  last_cycles_ = length_;
  note_activity(start_ + 1, start_ + length_);
}

bool Model::init_at(uint64_t t) const {
  if (in_reset_ || t < released_) return false;
  return init_length_ == 0 || t < released_ + init_length_;
}

bool Model::busy_at(uint64_t t) const {
  return running_ && t > start_ && (length_ == 0 || t <= start_ + length_);
}

bool Model::clock_on(uint64_t t, bool* either) const {
  *either = false;
  if (init_at(t) || busy_at(t)) return true;
  if (!any_activity_ || t <= last_activity_) return any_activity_;
  uint64_t gap = t - last_activity_;
  if (!init_exact_ && last_activity_ < released_ + init_length_ && gap <= hyst_ + 2)
    *either = true;
  // A HYST write after the last activity may or may not change a running countdown
  if (hyst_written_ > last_activity_ && hyst_written_ < t && (gap <= hyst_) != (gap <= hyst_before_))
    *either = true;
  return gap <= hyst_;
}

uint32_t Model::status(uint64_t t) const {
  bool either;
  uint32_t v = 0;
  if (init_at(t)) v |= reg::kStatusInit;
  if (busy_at(t)) v |= reg::kStatusBusy;
  if (done_) v |= reg::kStatusDone;
  if (clock_on(t, &either)) v |= reg::kStatusClkOn;
  v |= uint32_t(error_) << reg::kStatusErrShift;
  return v;
}

uint32_t Model::cycles(uint64_t t) const {
  if (running_ && t > start_) return uint32_t(t - start_ - 1);
  return uint32_t(last_cycles_);
}

// A window read lands the RAM word in a register before prdata, so it waits
// in its RAM cycle and its data cycle
int Model::window_waits(uint64_t setup, bool is_write, bool* either) {
  bool stopped = !clock_on(setup, either);
  return (is_write ? 0 : 2) + (stopped ? 1 : 0);
}

// An access that needs an idle engine and is set up during INIT waits once
// for the verdict on INIT in its first access cycle
int Model::init_waits(uint64_t setup) const { return init_at(setup) ? 1 : 0; }

Response Model::read_decoded(uint64_t setup, uint16_t addr) {
  const uint64_t access = setup + 1;
  advance(access);
  Response r;
  const uint16_t word = addr & 0xffc;
  if (word >= reg::kWindow && word < reg::kWindowEnd) {
    r.waits = init_waits(setup);
    if (init_at(access) || busy_at(access)) {
      r.slverr = true;
      return r;
    }
    r.waits += window_waits(setup, false, &r.waits_either);
    // The clock runs up to the data cycle, the one before the completion
    note_activity(access, access + uint64_t(r.waits) - 1);
    int slot = (word - reg::kWindow) / 32;
    if (slot != kSlotKey && slot != kSlotNonce) r.data = slots_[size_t(slot)][size_t((word >> 2) & 7)];
    return r;
  }
  switch (word) {
    case reg::kId: r.data = reg::kIdValue; break;
    case reg::kCtrl: r.data = ctrl_; break;
    case reg::kStatus: {
      bool either;
      r.data = status(access);
      clock_on(access, &either);
      if (either) r.care = ~reg::kStatusClkOn;
      break;
    }
    case reg::kIrqStatus: r.data = irq_status_; break;
    case reg::kIrqEnable: r.data = irq_enable_; break;
    case reg::kCmdCount: r.data = cmd_count_; break;
    case reg::kCycles: r.data = cycles(access); break;
    case reg::kHyst: r.data = hyst_; break;
    default: r.slverr = true; break;
  }
  return r;
}

Response Model::write_decoded(uint64_t setup, uint16_t addr, uint32_t data) {
  const uint64_t access = setup + 1;
  advance(access);
  Response r;
  const uint16_t word = addr & 0xffc;
  if (word >= reg::kWindow && word < reg::kWindowEnd) {
    r.waits = init_waits(setup);
    if (init_at(access) || busy_at(access)) {
      r.slverr = true;
      return r;
    }
    r.waits += window_waits(setup, true, &r.waits_either);
    note_activity(access, access + uint64_t(r.waits));
    slots_[size_t((word - reg::kWindow) / 32)][size_t((word >> 2) & 7)] = data;
    return r;
  }
  switch (word) {
    case reg::kId:
    case reg::kStatus:
    case reg::kCmdCount:
    case reg::kCycles:
      break;
    case reg::kCtrl: {
      uint8_t code = uint8_t(data & 15);
      if (is_known_command(code)) r.waits = init_waits(setup);
      if (!is_known_command(code) || init_at(access) || busy_at(access)) {
        r.slverr = true;
        break;
      }
      ctrl_ = code;
      done_ = false;
      error_ = 0;
      running_ = true;
      code_ = code;
      start_ = access + uint64_t(r.waits);
      outcome_ = compute(code, slots_);
      length_ = expected_length(code, outcome_.early);
      break;
    }
    case reg::kIrqStatus: irq_status_ &= ~(data & 1); break;
    case reg::kIrqEnable: irq_enable_ = data & 1; break;
    case reg::kHyst:
      hyst_before_ = hyst_;
      hyst_written_ = access;
      hyst_ = data & 0xff;
      break;
    default: r.slverr = true; break;
  }
  return r;
}

// A setup phase in the internal reset is decoded in the first cycle after it
Response Model::read(uint64_t setup, uint16_t addr) {
  if (setup >= released_) return read_decoded(setup, addr);
  Response r = read_decoded(released_, addr);
  r.waits += 1;
  return r;
}

Response Model::write(uint64_t setup, uint16_t addr, uint32_t data) {
  if (setup >= released_) return write_decoded(setup, addr, data);
  Response r = write_decoded(released_, addr, data);
  r.waits += 1;
  return r;
}

}  // namespace kex
