// Top-level environment of al_pcl
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "pcl_host.h"
#include "pcl_model.h"

class Vpcl;
class VerilatedContext;
class VerilatedVcdC;

namespace pcl {

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t next() { return gen(); }
  int range(int lo, int hi) { return lo + int(gen() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return double(gen() >> 11) * (1.0 / 9007199254740992.0) < p; }
};

struct Access {
  uint32_t data = 0;
  bool slverr = false;
  int waits = 0;
  uint64_t setup = 0;
  uint64_t complete = 0;
};

// A packet at s_axis
struct TxPacket {
  uint64_t serial = 0;
  std::vector<uint8_t> bytes;
  uint8_t sa = 0;
  bool prot = false;
  Parse parse;
  uint64_t not_before = 0;  // earliest cycle of its first beat
  uint64_t offered = 0;     // first cycle its first beat was valid
  uint64_t first = 0;       // first beat accepted
  uint64_t key_beat = 0;    // beat with the last byte the key needs
  uint64_t last = 0;
  bool complete = false;
};

// A packet whose fate is known, waiting for its verdict check
struct Record {
  TxPacket packet;
  bool forwarded = false;
  uint8_t cls = 0;
  uint64_t out_first = 0;
};

// Figures of one stretch of traffic
struct Stats {
  uint64_t in_beats = 0, out_beats = 0;
  uint64_t first_in = 0, last_in = 0, first_out = 0, last_out = 0;
  uint64_t in_stalls = 0;   // tvalid high, tready low, after the first beat
  uint64_t clk_en = 0;      // cycles with the datapath clock enabled
  uint64_t cycles = 0;
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  std::string test;
  uint64_t seed;
  Rng rng;
  Model model;
  Host host;
  int errors = 0;
  uint64_t cycle = 0;
  int idle_max = 2;

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void fatal(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void limit(uint64_t cycles) { deadline_ = cycle + cycles; }
  uint64_t plusarg(const char* name, uint64_t fallback) const;

  void tick();
  void run(uint64_t cycles);
  void idle();
  template <typename F>
  void wait_until(F done, uint64_t max_cycles, const char* what) {
    const uint64_t end = cycle + max_cycles;
    while (!done()) {
      if (cycle > end) fatal("%s did not happen within %llu cycles", what, static_cast<unsigned long long>(max_cycles));
      tick();
    }
  }

  // APB
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data);
  Access checked(bool is_write, uint16_t addr, uint32_t data);
  Access raw(bool is_write, uint16_t addr, uint32_t data);
  void begin(bool is_write, uint16_t addr, uint32_t data);
  Access finish();

  // Reset
  void reset_assert();
  void reset_release();
  uint64_t released_at() const { return released_; }
  void wait_init();
  void bring_up();
  bool in_reset() const { return !rst_n_ || cycle < released_; }

  // Commands
  Result execute(const Command& c, bool wait = true);
  void wait_done();
  void run_group(const std::vector<Command>& cmds, const std::function<void()>& update = nullptr);
  bool add_prefix(uint32_t addr, int len, uint16_t rule);
  bool delete_prefix(uint32_t addr, int len);
  Host::Plan insert_flow(const Key& key, uint16_t rule);
  bool delete_flow(const Key& key);
  bool move_flow(const Key& key);
  void set_rule(int index, uint32_t word);
  void set_default(uint32_t word);
  void clear(bool addr_sel);
  Command twrite(int level, int index, uint32_t data);
  Command simple(uint8_t code, uint32_t loc = 0, uint32_t data = 0);
  std::map<uint32_t, Result> result_codes;  // STATUS.RESULT as seen, by value

  // Packets
  std::vector<uint8_t> build(const Key& key, int length, int ihl = 5);
  TxPacket packet(const Key& key, int length, uint8_t sa = 0, bool prot = false, int ihl = 5);
  TxPacket raw_packet(std::vector<uint8_t> bytes, uint8_t sa = 0, bool prot = false);
  Key normal(Key key) const;
  Key random_key(uint32_t src_mask = ~0u, uint32_t src_base = 0);
  void send(TxPacket p);
  size_t queued() const { return queue_.size() + (current_ ? 1 : 0); }
  std::function<bool()> refill;  // called when the queue runs dry
  double valid_gap = 0;          // chance of an idle s_axis cycle
  double line_bits = 0;          // bits per cycle at s_axis, 0 for no pacing
  double ready_chance = 1.0;     // m_axis_tready per cycle
  bool hold_idle_inputs = false; // idle inputs keep their last value instead of noise
  uint64_t stall_until = 0;      // m_axis_tready low before this cycle
  bool s_ready() const;
  bool m_valid() const;

  // Scoreboard
  void drain(uint64_t quiet = 400);
  void check_counters();
  void process_pending();
  uint64_t sent() const { return sent_; }
  uint64_t forwarded() const { return forwarded_; }
  uint64_t dropped() const { return dropped_; }
  std::map<uint64_t, Record> kept;  // records of serials a test asked for
  std::vector<uint64_t> keep_serials;
  uint64_t next_serial = 1;
  uint64_t in_flight() const { return inflight_.size(); }

  // Measurements
  Stats stats;
  void start_stats();
  bool clk_en_now = false;
  uint64_t clk_en_fell = 0;  // last cycle the enable went low
  uint64_t clk_en_rises = 0;
  void clock_probe(bool enabled);

 private:
  void drive();
  void sample();
  void on_output();
  void resolve(bool forwarded, uint8_t cls, uint64_t out_first);
  bool check(Record& r);
  void discard_in_flight();
  void dump();
  void record();

  Vpcl* top_ = nullptr;
  VerilatedContext* ctx_ = nullptr;
  VerilatedVcdC* vcd_ = nullptr;
  uint64_t deadline_ = 0;
  uint64_t last_progress_ = 0;
  FILE* vectors_ = nullptr;  // +vectors=<file>, pins of every cycle for dv/gate/al_pcl_replay_tb.v

  // APB
  bool rst_n_ = false;
  uint64_t released_ = ~0ull;
  bool psel_ = false, penable_ = false, pwrite_ = false;
  uint16_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  uint64_t setup_ = 0;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
  int irq_errors_ = 0;

  // s_axis
  std::deque<TxPacket> queue_;
  TxPacket staged_;
  TxPacket* current_ = nullptr;
  size_t beat_ = 0;
  bool presenting_ = false;
  uint64_t beat_data_ = 0;
  uint8_t beat_keep_ = 0;
  bool beat_last_ = false;
  uint16_t beat_user_ = 0;
  double credit_ = 0;
  uint64_t first_accept_after_release_ = ~0ull;
  bool s_valid_prev_ = false;

  // m_axis
  std::vector<uint8_t> rx_bytes_;
  uint32_t rx_user_ = 0;
  uint64_t rx_first_ = 0;
  bool m_hold_ = false;
  uint64_t m_data_prev_ = 0;
  uint32_t m_keep_prev_ = 0, m_user_prev_ = 0;
  bool m_last_prev_ = false;
  int protocol_errors_ = 0;

  // Scoreboard
  std::deque<TxPacket> inflight_;
  std::deque<Record> pending_;
  int lower_bound_ = 0;
  uint64_t sent_ = 0, forwarded_ = 0, dropped_ = 0, looked_up_ = 0, looked_up_dropped_ = 0;
};

using TestTable = std::map<std::string, std::function<void(Env&)>>;
const TestTable& test_table();

}  // namespace pcl
