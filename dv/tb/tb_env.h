// Top-level environment of al_top: MAC models, APB driver, scoreboards
#pragma once

#include <array>
#include <cstdarg>
#include <cstdio>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "al_model.h"
#include "tb_util.h"

class Val_top;
class VerilatedContext;

namespace tb {

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kIrqStatus = 0x00C;
constexpr uint16_t kIrqMask = 0x010;
constexpr uint16_t kRasTimeout = 0x014;
constexpr uint16_t kRasPrescale = 0x018;
constexpr uint16_t kSaKey0 = 0x040;
constexpr uint16_t kSaSalt = 0x060;
constexpr uint16_t kSaSpi = 0x064;
constexpr uint16_t kSaTunSrc = 0x068;
constexpr uint16_t kSaTunDst = 0x06C;
constexpr uint16_t kSaMode = 0x070;
constexpr uint16_t kSaSeqLo = 0x074;
constexpr uint16_t kSaSeqHi = 0x078;
constexpr uint16_t kSaCmd = 0x07C;
constexpr uint16_t kSaCmdStatus = 0x080;
constexpr uint16_t kPwrForce = 0x0A0;
constexpr uint16_t kPwrEn = 0x0A4;
constexpr uint16_t kPwrLaneHyst = 0x0A8;
constexpr uint16_t kPwrHyst0 = 0x0B0;
constexpr uint16_t kStats = 0x400;
constexpr uint16_t kStatsLast = 0x57C;
constexpr uint32_t kIdValue = 0x414C0100;
constexpr int kPwrDomains = 8;
constexpr int kLanes = 8;
}  // namespace reg

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t next() { return gen(); }
  // inclusive range
  int range(int lo, int hi) { return lo + int(gen() % uint64_t(int64_t(hi) - lo + 1)); }
  bool chance(double p) {
    if (p >= 1.0) return true;
    if (p <= 0.0) return false;
    return double(gen() >> 11) * (1.0 / 9007199254740992.0) < p;
  }
};

// Per-cycle valid or ready behaviour of one MAC port
struct Flow {
  double p = 1.0;           // probability of valid or ready in a free cycle
  double stall_prob = 0.0;  // probability of starting a stall in a cycle
  int stall_min = 0;
  int stall_max = 0;
};

class Gate {
 public:
  Flow flow;
  int stall_left = 0;
  bool hold_off = false;  // held low by the test
  bool step(Rng& rng);
};

struct SrcPacket {
  Bytes data;
  uint8_t user = 0;
  uint64_t release = 0;  // first cycle in which the packet may start
  std::function<void(uint64_t)> on_first;
  std::function<void(uint64_t)> on_last;
};

// Drives one slave stream port of the block
class Source {
 public:
  std::string name;
  Gate gate;
  std::deque<SrcPacket> queue;
  size_t offset = 0;
  bool valid = false;
  uint64_t stalled_cycles = 0;  // tvalid high and tready low
  uint64_t packets_done = 0;

  void prepare(Rng& rng, uint64_t cycle);
  void beat(uint64_t* data, uint8_t* keep, bool* last, uint8_t* user) const;
  void fire(uint64_t cycle);
  bool idle() const { return queue.empty(); }
  void flush();
};

struct Frame {
  Bytes data;
  bool abort = false;  // user bit with tlast
  uint8_t user = 0;    // user of the first beat
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
};

// Takes one master stream port of the block
class Sink {
 public:
  std::string name;
  Gate gate;
  bool ready = false;
  Bytes current;
  uint8_t first_user = 0;
  uint64_t first_cycle = 0;
  bool in_frame = false;
  uint64_t frames = 0;
  std::function<void(const Frame&)> on_frame;
  std::function<void(const std::string&)> on_error;

  void prepare(Rng& rng) { ready = gate.step(rng); }
  void take(uint64_t data, uint8_t keep, bool last, uint8_t user, uint64_t cycle);
  void flush() {
    current.clear();
    in_frame = false;
  }
};

struct OutEntry {
  bool is_cmd = false;
  Bytes stream;
  uint8_t sa = 0;
  uint64_t id = 0;
  int64_t accept = -1;
  al::CmdOp op = al::kCmdInstall;
  uint8_t index = 0;
  al::SaConfig cfg;
  uint8_t rtl_status = 0;
  uint64_t t_done = 0;
};

struct InEntry {
  bool is_cmd = false;
  bool is_ras_ctrl = false;  // CTRL.RAS_EN write, in black order
  bool ras_on = false;
  Bytes stream;
  uint64_t id = 0;
  int64_t accept = -1;
  al::CmdOp op = al::kCmdInstall;
  uint8_t index = 0;
  al::SaConfig cfg;
  uint8_t rtl_status = 0;
};

struct ExpFrame {
  al::BlackFrame f;
  uint64_t pkt = 0;
  bool last_of_packet = false;
  uint8_t sa = 0;
  bool prefrag = false;
  std::shared_ptr<al::SaConfig> cfg;
  std::shared_ptr<Bytes> stream;
};

struct ExpRed {
  al::RedPacket p;
  bool may_drop = false;
  size_t ingress = 0;
  uint64_t seq = 0;
  bool reassembled = false;  // completed by an outer fragment
  int overtaken = 0;         // whole packets that left red out ahead of this datagram
};

// SA mirror as applied to the model, for the independent checks
struct Mirror {
  bool valid = false;
  al::SaConfig cfg;
  uint32_t epoch = 0;
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  std::string test;
  uint64_t seed;
  Rng rng;
  al::Model model;
  uint64_t cycle = 0;
  uint64_t budget = 3000000;
  uint64_t watchdog = 60000;
  int errors = 0;
  bool loopback = false;  // black out frames go back into black in
  bool hold_idle = false;  // idle inputs keep their last value instead of random data

  Source red_in;
  Source black_in;
  Sink red_out;
  Sink black_out;
  Sink exc_out;

  // simulation
  void tick();
  void run(uint64_t cycles);
  void run_until(uint64_t when);
  void reset_assert();
  void reset_release();
  void reset(int low_cycles = 8);
  void wait_init();
  bool in_reset() const { return !rst_n_; }
  bool irq() const;
  // Cycles since reset with n AES lanes busy, n from 0 to 8, from the top checker
  std::array<uint64_t, 9> lane_histogram();
  // Cycles since reset with n lanes enabled, and with each clock domain
  // enabled. Both return false while the checker does not export them yet.
  bool lane_enable_histogram(std::array<uint64_t, 9>* bins);
  bool domain_enable_cycles(std::array<uint64_t, 8>* cycles);

  // APB
  uint32_t read(uint16_t addr, bool* slverr = nullptr);
  void write(uint16_t addr, uint32_t data, bool* slverr = nullptr);
  void apb_start(bool write, uint16_t addr, uint32_t data);  // setup phase only
  uint64_t read_counter(int n);
  uint8_t command(al::CmdOp op, bool inbound, uint8_t index, const al::SaConfig& cfg);
  void write_shadows(const al::SaConfig& cfg);
  // SA_CMD with the shadows as they are; the write's access phase is the next cycle
  uint8_t issue_command(al::CmdOp op, bool inbound, uint8_t index, const al::SaConfig& cfg);
  // CTRL.RAS_EN, applied to the model between the black packets sent so far
  // and the ones sent after the call
  void set_ras_enable(bool on);
  void set_ras_timer(uint16_t timeout_ticks, uint16_t prescale_cycles);

  // traffic
  void send_red(const Bytes& stream, uint8_t sa, uint64_t release = 0);
  void send_black(const Bytes& stream, uint64_t release = 0);
  bool sources_idle() const { return red_in.idle() && black_in.idle(); }
  void wait_sources(uint64_t limit = 2000000);
  void drain(uint64_t quiet = 3000);
  // Runs every black packet sent so far through the model
  void settle_inbound();

  // checks
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void fatal(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void flex(std::vector<int> group) { flex_groups_.push_back(std::move(group)); }
  std::map<int, uint64_t> final_counters;  // filled by finish()
  int finish();

  // observed totals since the last reset
  uint64_t frames_sent = 0;
  uint64_t red_delivered = 0;
  uint64_t red_crossed = 0;  // left ahead of an earlier packet of the other kind
  int overtake_limit = 128;  // whole packets that may leave ahead of a ready datagram
  int overtaken_most = 0;
  std::vector<Bytes> exc_seen;
  std::vector<Bytes> exc_expected;
  uint64_t last_progress = 0;
  uint64_t apb_accesses = 0;
  uint64_t apb_wait_errors = 0;  // the first one is reported at once, the count by finish()
  uint8_t apb_strobe = 0xf;      // pstrb of every access, which the block ignores

 private:
  VerilatedContext* ctx_;
  Val_top* top_;
  bool rst_n_ = false;

  // APB pins
  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint16_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
  uint64_t released_at_ = 0;  // cycle in which rst_n last rose
  uint64_t last_idle_ = 0;    // last cycle with no input queued
  bool apb_trace_ = false;
  bool verbose_ = false;
  FILE* vectors_ = nullptr;  // +vectors=<file>, pins of every cycle for the replay testbench

  // scoreboards
  uint64_t next_id_ = 1;
  std::deque<std::shared_ptr<OutEntry>> out_log_;
  std::deque<ExpFrame> out_exp_;
  std::vector<Frame> out_cur_frames_;  // actual frames of the packet being matched
  std::deque<std::shared_ptr<InEntry>> in_log_;
  std::deque<ExpRed> in_exp_;
  std::array<Mirror, 256> out_sa_;
  std::array<Mirror, 256> in_sa_;
  std::array<bool, 256> in_issued_valid_{};
  std::map<int, int64_t> adjust_;
  std::vector<std::vector<int>> flex_groups_;
  std::set<std::pair<std::string, uint64_t>> seq_sent_;
  std::set<std::tuple<int, uint32_t, uint64_t>> seq_accepted_;
  std::map<uint32_t, int> in_install_count_;
  std::map<std::tuple<uint32_t, uint32_t, uint16_t>, uint64_t> frag_iv_;

  void drive();
  void sample();
  void record();
  uint32_t apb_access(bool is_write, uint16_t addr, uint32_t data, bool* slverr);
  void collect_exceptions();
  void apply_out_cmd(const OutEntry& c);
  void apply_in_cmd(const InEntry& c);
  bool out_cmd_taken(const OutEntry& c, uint8_t sa, const Frame* next);
  bool out_cmd_choice(const OutEntry& c, const OutEntry& e, const Frame* next);
  void out_resolve(const Frame* next);
  void on_black_frame(const Frame& f);
  void check_outer(const Frame& f);
  void check_packet_crypto(const ExpFrame& last);
  void on_red_frame(const Frame& f);
  void in_resolve_front();
  bool in_take_crossed(const Frame& f);
  void in_undelivered(const ExpRed& x);
  void finish_scoreboards();
  void flush_tb_state();
};

// Power figures of the top checker, looked up at link time so that the
// testbench builds before the checker exports them. The DPI scope must be set.
bool hook_lane_en_cycles(int lanes, uint64_t* value);
bool hook_domain_en_cycles(int domain, uint64_t* value);

using TestFn = void (*)(Env&);
const std::map<std::string, TestFn>& test_table();

}  // namespace tb
