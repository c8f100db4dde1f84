// al_ras unit testbench (reassembly off) with its own reference of the outer checks
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Val_ras.h"
#include "verilated.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr int kMaxDatagram = 9472;
constexpr int kMaxFrame = 16383;
constexpr int kSnapBytes = 64;

enum Stat {
  kRasMalformed = 22,
  kRasNotEsp = 23,
  kRasFragOff = 24,
};

struct OutPacket {
  Bytes data;
  bool short_flag = false;
  int ingress = 0;
};

struct Traffic {
  double black_valid = 1.0;
  double dec_ready = 1.0;
};

uint16_t checksum(const uint8_t* header, int length) {
  uint32_t sum = 0;
  for (int i = 0; i + 1 < length; i += 2) sum += (uint32_t(header[i]) << 8) | header[i + 1];
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return uint16_t(~sum);
}

void put16(Bytes& b, int at, int value) {
  b[at] = uint8_t(value >> 8);
  b[at + 1] = uint8_t(value);
}

// Reference outcome of one black packet
struct Outcome {
  bool pass = false;
  int drop = -1;
  OutPacket out;
  Bytes report;
};

Outcome reference(const Bytes& s) {
  Outcome o;
  int size = int(s.size());
  int version = s[0] >> 4;
  int ihl = s[0] & 15;
  bool malformed = version != 4 || ihl < 5 || size < ihl * 4;
  int total = 0;
  if (!malformed) {
    total = (s[2] << 8) | s[3];
    malformed = checksum(s.data(), ihl * 4) != 0 || total < ihl * 4 || total > kMaxDatagram;
  }
  if (malformed) {
    o.drop = kRasMalformed;
    return o;
  }
  if (s[9] != 50) {
    o.drop = kRasNotEsp;
    int snap = std::min({kSnapBytes, size, total});
    o.report.assign(24, 0);
    o.report[0] = kRasNotEsp;
    o.report[1] = 1;
    o.report[4] = uint8_t(total);
    o.report[5] = uint8_t(total >> 8);
    o.report[6] = uint8_t(snap);
    o.report.insert(o.report.end(), s.begin(), s.begin() + snap);
    return o;
  }
  bool fragment = (s[6] & 0x20) || (((s[6] & 0x1f) << 8) | s[7]) != 0;
  if (fragment) {
    o.drop = kRasFragOff;
    return o;
  }
  o.pass = true;
  o.out.data.assign(s.begin(), s.begin() + std::min(total, size));
  o.out.short_flag = size < total;
  o.out.ingress = size;
  return o;
}

// Packet builder
struct Shape {
  int total = 100;
  int ihl = 5;
  uint8_t proto = 50;
  int frag_word = 0;  // flags and offset
  int stream = -1;    // stream length, -1 for the total length
};

Bytes build(std::mt19937& rng, const Shape& sh) {
  int hdr = sh.ihl * 4;
  int stream = sh.stream < 0 ? sh.total : sh.stream;
  int body = std::max({stream, hdr, 20});
  Bytes b(body);
  for (auto& x : b) x = uint8_t(rng());
  b[0] = uint8_t(0x40 | (sh.ihl & 15));
  put16(b, 2, sh.total);
  put16(b, 6, sh.frag_word);
  b[9] = sh.proto;
  int csum_len = std::max(hdr, 20);
  put16(b, 10, 0);
  put16(b, 10, checksum(b.data(), csum_len));
  b.resize(stream);
  return b;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->fatalOnError(false);
    // Registers start from random values, so nothing may rely on them before reset
    ctx_->randReset(2);
    ctx_->randSeed(int(seed));
    dut_ = std::make_unique<Val_ras>(ctx_.get());
  }

  ~Bench() { dut_->final(); }

  std::mt19937& rng() { return rng_; }

  // Reset, then hold csr_init_done low for a while and check the port stays closed
  void reset(int cycles = 4, int init_cycles = 6) {
    dut_->rst_n = 0;
    dut_->csr_init_done = 0;
    dut_->s_black_tvalid = 0;
    dut_->dec_pkt_tready = 0;
    dut_->csr_ras_enable = 0;
    dut_->csr_ras_timeout = 1000;
    dut_->csr_ras_prescale = 8000;
    for (int i = 0; i < cycles; i++) {
      tick();
      if (dut_->s_black_tready || dut_->ras_pkt_tvalid || dut_->ras_exc_valid) closed_ = false;
    }
    dut_->rst_n = 1;
    for (int i = 0; i < init_cycles; i++) {
      tick();
      if (dut_->s_black_tready) closed_ = false;
    }
    if (!dut_->ras_init_done) init_seen_ = false;
    dut_->csr_init_done = 1;
    clear();
  }

  void clear() {
    beats_.clear();
    expected_.clear();
    reports_.clear();
    black_on_ = false;
    current_.clear();
    report_.clear();
    stats_.clear();
    exp_stats_.clear();
  }

  void add(const Bytes& s) {
    for (size_t i = 0; i < s.size(); i += 8) {
      Beat b;
      int n = std::min<int>(8, int(s.size() - i));
      for (int j = 0; j < n; j++) b.data |= uint64_t(s[i + j]) << (8 * j);
      b.keep = uint8_t((1u << n) - 1);
      b.last = i + 8 >= s.size();
      beats_.push_back(b);
    }
    Outcome o = reference(s);
    exp_stats_[-1]++;
    exp_stats_[-2] += s.size();
    if (o.pass) {
      expected_.push_back(o.out);
    } else {
      exp_stats_[o.drop]++;
      exp_stats_[-3] += s.size();
    }
    if (!o.report.empty()) reports_.push_back(o.report);
  }

  bool run(const Traffic& t, long max_cycles, long* cycles_used = nullptr) {
    long cycle = 0, idle = 0;
    while (!beats_.empty() || !expected_.empty() || !reports_.empty()) {
      if (++cycle > max_cycles || idle > 50000) {
        std::printf("  watchdog: %zu beats in, %zu packets and %zu reports expected\n",
                    beats_.size(), expected_.size(), reports_.size());
        return false;
      }
      drive(t);
      idle = step() ? 0 : idle + 1;
      if (errors_) return false;
      if (ctx_->gotError()) {
        std::printf("  assertion failed\n");
        return false;
      }
    }
    for (int i = 0; i < 8; i++) {
      dut_->s_black_tvalid = 0;
      step();
    }
    if (cycles_used) *cycles_used = cycle;
    if (stats_ != exp_stats_) {
      for (auto& [k, v] : exp_stats_)
        std::printf("  stat %d: %lu, expected %lu\n", k, stats_[k], v);
      return false;
    }
    return ok();
  }

  void run_cycles(const Traffic& t, long cycles) {
    for (long i = 0; i < cycles; i++) {
      drive(t);
      step();
    }
  }

  void set_ras_enable(bool on) { dut_->csr_ras_enable = on; }
  bool closed_in_reset() const { return closed_ && init_seen_; }
  long accepted_beats() const { return accepted_; }
  long black_stalls() const { return stalls_; }
  bool ok() const { return errors_ == 0 && !ctx_->gotError(); }

 private:
  struct Beat {
    uint64_t data = 0;
    uint8_t keep = 0;
    bool last = false;
  };

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void drive(const Traffic& t) {
    if (!black_on_ && !beats_.empty() && uniform() < t.black_valid) {
      black_on_ = true;
      const Beat& b = beats_.front();
      dut_->s_black_tdata = b.data;
      dut_->s_black_tkeep = b.keep;
      dut_->s_black_tlast = b.last;
    }
    dut_->s_black_tvalid = black_on_;
    dut_->dec_pkt_tready = uniform() < t.dec_ready;
  }

  bool step() {
    dut_->clk = 0;
    dut_->eval();
    bool in_fire = dut_->s_black_tvalid && dut_->s_black_tready;
    if (dut_->s_black_tvalid && !dut_->s_black_tready) stalls_++;
    bool out_fire = dut_->ras_pkt_tvalid && dut_->dec_pkt_tready;
    uint64_t data = dut_->ras_pkt_tdata;
    int keep = dut_->ras_pkt_tkeep;
    bool last = dut_->ras_pkt_tlast;
    int user = dut_->ras_pkt_tuser;
    bool exc = dut_->ras_exc_valid;
    uint64_t exc_data = dut_->ras_exc_data;
    int exc_keep = dut_->ras_exc_keep;
    bool exc_last = dut_->ras_exc_last;
    dut_->clk = 1;
    dut_->eval();
    if (dut_->ras_stat_rx_valid) {
      stats_[-1]++;
      stats_[-2] += dut_->ras_stat_rx_bytes;
    }
    if (dut_->ras_stat_drop_valid) {
      stats_[dut_->ras_stat_drop_id]++;
      stats_[-3] += dut_->ras_stat_drop_bytes;
    }
    if (dut_->ras_stat_note_valid) fail("note channel pulsed");
    if (in_fire) {
      beats_.pop_front();
      black_on_ = false;
      accepted_++;
    }
    if (out_fire) collect(data, keep, last, user);
    if (exc) collect_report(exc_data, exc_keep, exc_last);
    return in_fire || out_fire || exc;
  }

  void collect(uint64_t data, int keep, bool last, int user) {
    for (int j = 0; j < 8; j++)
      if (keep & (1 << j)) current_.push_back(uint8_t(data >> (8 * j)));
    if (!last) {
      if (keep != 0xff || user != 0) fail("partial beat or tuser before tlast");
      return;
    }
    if (expected_.empty()) {
      fail("unexpected packet");
    } else {
      const OutPacket& e = expected_.front();
      bool short_flag = user & 1;
      int ingress = user >> 1;
      if (e.data != current_ || e.short_flag != short_flag || e.ingress != ingress) {
        std::printf("  packet %zu bytes short %d ingress %d, expected %zu bytes short %d ingress %d\n",
                    current_.size(), short_flag, ingress, e.data.size(), e.short_flag, e.ingress);
        fail("packet mismatch");
      }
      expected_.pop_front();
    }
    current_.clear();
  }

  void collect_report(uint64_t data, int keep, bool last) {
    for (int j = 0; j < 8; j++)
      if (keep & (1 << j)) report_.push_back(uint8_t(data >> (8 * j)));
    if (!last) return;
    if (reports_.empty()) {
      fail("unexpected exception report");
    } else {
      if (reports_.front() != report_) {
        std::printf("  report of %zu bytes, expected %zu\n", report_.size(), reports_.front().size());
        fail("report mismatch");
      }
      reports_.pop_front();
    }
    report_.clear();
  }

  void fail(const char* what) {
    if (errors_ < 5) std::printf("  error: %s\n", what);
    errors_++;
  }

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Val_ras> dut_;
  std::deque<Beat> beats_;
  std::deque<OutPacket> expected_;
  std::deque<Bytes> reports_;
  bool black_on_ = false;
  Bytes current_;
  Bytes report_;
  // Counters by id, with -1 rx packets, -2 rx bytes, -3 dropped bytes
  std::map<int, unsigned long> stats_;
  std::map<int, unsigned long> exp_stats_;
  int errors_ = 0;
  long accepted_ = 0;
  long stalls_ = 0;
  bool closed_ = true;
  bool init_seen_ = true;
};

int rand_range(std::mt19937& rng, int lo, int hi) { return lo + int(rng() % uint32_t(hi - lo + 1)); }

// One random black packet of any kind
Bytes random_packet(std::mt19937& rng) {
  Shape sh;
  int kind = int(rng() % 20);
  sh.ihl = (rng() % 4 == 0) ? rand_range(rng, 6, 15) : 5;
  int hdr = sh.ihl * 4;
  int r = int(rng() % 10);
  sh.total = r < 4 ? rand_range(rng, hdr, 200) : r < 8 ? rand_range(rng, hdr, 1600)
                                                       : rand_range(rng, hdr, kMaxDatagram);
  if (kind < 3) {
    sh.stream = std::min(kMaxFrame, sh.total + rand_range(rng, 1, (rng() % 8) ? 64 : 4000));
  } else if (kind < 5) {
    sh.stream = rand_range(rng, hdr, sh.total);
  } else if (kind == 5) {
    sh.proto = uint8_t(rand_range(rng, 0, 255));
    if (sh.proto == 50) sh.proto = 17;
    int cut = int(rng() % 3);
    if (cut == 0) sh.stream = rand_range(rng, hdr, std::min(sh.total, 100));
    if (cut == 1) sh.stream = std::min(kMaxFrame, sh.total + rand_range(rng, 1, 64));
  } else if (kind == 6) {
    sh.frag_word = (rng() % 2) ? 0x2000 | rand_range(rng, 0, 100) : rand_range(rng, 1, 1100);
  } else if (kind == 7) {
    Bytes b = build(rng, sh);
    switch (rng() % 5) {
      case 0: b[0] = uint8_t((rand_range(rng, 0, 15) << 4) | (b[0] & 15)); break;
      case 1: b[10] ^= uint8_t(1 + rng() % 255); break;
      case 2: b.resize(rand_range(rng, 1, hdr - 1)); break;
      case 3: {
        Shape bad = sh;
        bad.total = rand_range(rng, 0, hdr - 1);
        bad.stream = hdr + rand_range(rng, 0, 40);
        return build(rng, bad);
      }
      default: {
        Shape bad = sh;
        bad.total = rand_range(rng, kMaxDatagram + 1, 65535);
        bad.stream = rand_range(rng, hdr, 400);
        return build(rng, bad);
      }
    }
    return b;
  } else if (kind == 8) {
    Bytes b = build(rng, sh);
    b[0] = uint8_t(0x40 | rand_range(rng, 0, 4));
    return b;
  }
  return build(rng, sh);
}

bool test_directed(uint32_t seed) {
  Bench b(seed);
  b.reset();
  std::mt19937& rng = b.rng();
  b.add(build(rng, Shape{20, 5, 50, 0, -1}));
  b.add(build(rng, Shape{64, 5, 50, 0, -1}));
  b.add(build(rng, Shape{64, 5, 50, 0, 70}));
  b.add(build(rng, Shape{64, 5, 50, 0, 46}));
  b.add(build(rng, Shape{61, 5, 50, 0, 62}));
  b.add(build(rng, Shape{100, 15, 50, 0, -1}));
  b.add(build(rng, Shape{60, 15, 50, 0, 59}));
  b.add(build(rng, Shape{100, 5, 6, 0, -1}));
  b.add(build(rng, Shape{100, 5, 17, 0, 40}));
  b.add(build(rng, Shape{200, 15, 1, 0, -1}));
  b.add(build(rng, Shape{36, 5, 17, 0, 120}));
  b.add(build(rng, Shape{60, 15, 6, 0, 61}));
  b.add(build(rng, Shape{1500, 5, 50, 0x2000, -1}));
  b.add(build(rng, Shape{1500, 5, 50, 185, -1}));
  b.add(build(rng, Shape{19, 5, 50, 0, -1}));
  b.add(build(rng, Shape{9473, 5, 50, 0, 100}));
  b.add(build(rng, Shape{kMaxDatagram, 5, 50, 0, -1}));
  b.add(build(rng, Shape{9254, 5, 50, 0, kMaxFrame}));
  Bytes one(3, 0x45);
  b.add(one);
  if (!b.run(Traffic{}, 100000)) return false;
  // Fragments are dropped whether or not reassembly is enabled
  b.set_ras_enable(true);
  b.add(build(rng, Shape{1500, 5, 50, 0x2000, -1}));
  b.add(build(rng, Shape{300, 5, 50, 185, -1}));
  b.add(build(rng, Shape{300, 5, 50, 0, -1}));
  return b.run(Traffic{0.7, 0.7}, 100000);
}

bool test_random(uint32_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 1500; i++) {
    if (i % 300 == 0) b.set_ras_enable(b.rng()() % 2);
    b.add(random_packet(b.rng()));
  }
  return b.run(Traffic{0.8, 0.7}, 6000000);
}

// Unfragmented jumbo packets larger than the whole-packet FIFO, with a slow reader
bool test_jumbo(uint32_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 6; i++) {
    b.add(build(b.rng(), Shape{20 + 9198 + 56, 5, 50, 0, -1}));
    b.add(build(b.rng(), Shape{20 + 9198 + 56, 5, 50, 0, 5000 + int(b.rng()() % 4000)}));
    b.add(build(b.rng(), Shape{kMaxDatagram, 5, 50, 0, kMaxFrame}));
  }
  return b.run(Traffic{1.0, 0.3}, 2000000);
}

bool test_backpressure(uint32_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 400; i++) b.add(random_packet(b.rng()));
  return b.run(Traffic{0.3, 0.15}, 6000000);
}

// Back-to-back 64-byte packets with everything ready
bool test_throughput(uint32_t seed) {
  Bench b(seed);
  b.reset();
  const int packets = 500;
  for (int i = 0; i < packets; i++) b.add(build(b.rng(), Shape{64, 5, 50, 0, -1}));
  long cycles = 0;
  if (!b.run(Traffic{}, 100000, &cycles)) return false;
  double per_packet = double(cycles) / packets;
  // 2.5 Gb/s of 64-byte packets is one packet every 16.4 cycles at 80 MHz
  std::printf("  %.2f cycles per 64-byte packet (budget 16.4), %ld stall cycles\n", per_packet,
              b.black_stalls());
  return per_packet < 8.2 && b.black_stalls() < 16;
}

// Port closed in reset and initialization, reset in mid-traffic, access right after
bool test_reset(uint32_t seed) {
  Bench b(seed);
  b.reset();
  for (int i = 0; i < 60; i++) b.add(random_packet(b.rng()));
  b.run_cycles(Traffic{0.9, 0.5}, 2000);
  b.reset(2, 1);
  if (!b.closed_in_reset()) {
    std::printf("  port open during reset or initialization\n");
    return false;
  }
  for (int i = 0; i < 200; i++) b.add(random_packet(b.rng()));
  return b.run(Traffic{1.0, 0.8}, 3000000);
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 7;
  struct Test {
    const char* name;
    std::function<bool(uint32_t)> body;
  };
  const Test tests[] = {
      {"directed_checks", test_directed}, {"random_mix", test_random},
      {"jumbo_cut_through", test_jumbo},  {"backpressure", test_backpressure},
      {"throughput_64", test_throughput}, {"reset_and_init", test_reset},
  };
  int passed = 0, failed = 0;
  for (const auto& t : tests) {
    bool ok = t.body(seed);
    std::printf("%s: %s\n", t.name, ok ? "pass" : "FAIL");
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
