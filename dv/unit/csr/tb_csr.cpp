// al_pwr_csr unit testbench: APB registers, commands, interrupt, statistics, exception queue, power control
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_csr.h"
#include "al_regs.h"
#include "verilated.h"

namespace {

// Register map, as in the interface specification
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCtrl = 0x004;
constexpr uint32_t kRegStatus = 0x008;
constexpr uint32_t kRegIrqStatus = 0x00C;
constexpr uint32_t kRegIrqMask = 0x010;
constexpr uint32_t kRegRasTimeout = 0x014;
constexpr uint32_t kRegRasPrescale = 0x018;
constexpr uint32_t kRegKey0 = 0x040;
constexpr uint32_t kRegSalt = 0x060;
constexpr uint32_t kRegSpi = 0x064;
constexpr uint32_t kRegTunSrc = 0x068;
constexpr uint32_t kRegTunDst = 0x06C;
constexpr uint32_t kRegMode = 0x070;
constexpr uint32_t kModeFields = 0x3fffff1f;
constexpr uint32_t kRegSeqLo = 0x074;
constexpr uint32_t kRegSeqHi = 0x078;
constexpr uint32_t kRegCmd = 0x07C;
constexpr uint32_t kRegCmdStatus = 0x080;
constexpr uint32_t kRegPwrForce = 0x0A0;
constexpr uint32_t kRegPwrEn = 0x0A4;
constexpr uint32_t kRegPwrLaneHyst = 0x0A8;
constexpr uint32_t kRegPwrHyst0 = 0x0B0;
constexpr uint32_t kRegStats = 0x400;
constexpr uint32_t kRegStatsLast = 0x57C;
constexpr uint32_t kIdValue = 0x414C0100;

constexpr uint32_t kIrqCmdDone = 1u << 0;
constexpr uint32_t kIrqExcQueued = 1u << 1;
constexpr uint32_t kIrqExcLost = 1u << 2;
constexpr uint32_t kIrqSaExpired = 1u << 3;

constexpr int kNumStats = 48;
constexpr int kExcReports = 45;
constexpr int kExcLost = 46;
constexpr int kMaxLen = 16383;
constexpr int kDomains = 8;
constexpr int kPwrSad = 3;
constexpr int kPwrStats = 7;
constexpr int kHystReset = 32;
constexpr int kLaneHystReset = 2;

enum CmdStatus : uint32_t { kOk = 0, kBusy = 1, kDupSpi = 2, kTableFull = 3, kNotValid = 4, kBadArg = 5 };

// The software header must agree with the map above
static_assert(AL_REG_IRQ_MASK == kRegIrqMask && AL_REG_SA_KEY(0) == kRegKey0 && AL_REG_SA_CMD == kRegCmd &&
                  AL_REG_SA_CMD_STATUS == kRegCmdStatus && AL_REG_STAT_LO(0) == kRegStats &&
                  AL_REG_SA_SEQ_HI == kRegSeqHi && AL_REG_RAS_PRESCALE == kRegRasPrescale &&
                  AL_REG_PWR_FORCE == kRegPwrForce && AL_REG_PWR_EN == kRegPwrEn &&
                  AL_REG_PWR_LANE_HYST == kRegPwrLaneHyst && AL_REG_PWR_HYST(7) == kRegPwrHyst0 + 28,
              "register offsets");
static_assert(AL_PWR_SAD == unsigned(kPwrSad) && AL_PWR_STATS == unsigned(kPwrStats) &&
                  AL_PWR_DOMAINS == unsigned(kDomains) && AL_PWR_HYST_RESET == unsigned(kHystReset) &&
                  AL_PWR_LANE_HYST_RESET == unsigned(kLaneHystReset) && AL_PWR_FORCE_LANES == 0x100u,
              "power fields");
static_assert(AL_ID_VALUE == kIdValue && AL_IRQ_SA_EXPIRED == kIrqSaExpired && AL_IRQ_EXC_LOST == kIrqExcLost &&
                  AL_ST_EXC_REPORTS == unsigned(kExcReports) && AL_ST_EXC_LOST == unsigned(kExcLost) &&
                  AL_NUM_STATS == unsigned(kNumStats) && AL_CMDST_BAD_ARG == kBadArg &&
                  AL_SA_CMD(1, 1, 5) == 0x00050101u,
              "register fields");

bool counter_exists(int n) { return n < kNumStats && !(n >= 13 && n <= 15); }

struct Report {
  int source = 0;
  std::vector<uint64_t> beats;
  int snap = 0;
  int gap = 0;
};

Report make_report(std::mt19937& rng, int source, uint32_t tag, int snap) {
  Report r;
  r.source = source;
  r.snap = snap;
  uint64_t head = uint64_t(rng() % 48) | (uint64_t(source != 0) << 8) | (uint64_t(rng() & 0xff) << 16) |
                  (uint64_t(rng() & 0xffff) << 32) | (uint64_t(snap) << 48);
  r.beats.push_back(head);
  r.beats.push_back(uint64_t(tag) | (uint64_t(source) << 32));
  r.beats.push_back((uint64_t(rng()) << 32) | rng());
  for (int b = 0; b < (snap + 7) / 8; b++) r.beats.push_back((uint64_t(rng()) << 32) | rng());
  return r;
}

uint8_t last_keep(int snap) { return (snap % 8 == 0) ? 0xff : uint8_t((1u << (snap % 8)) - 1); }

// Cycle model of the exception staging, the arbiter and the FIFO level, for exact loss counts
class ExcModel {
 public:
  static constexpr int kSources = 3;
  static constexpr int kMaxBeats = 11;
  static constexpr int kDepth = 512;

  uint64_t lost_start = 0;
  uint64_t lost_room = 0;
  std::vector<uint32_t> queued;

  void reset() { *this = ExcModel(); }

  void step(const bool valid[kSources], const bool last[kSources], const uint64_t data[kSources], bool out_ready) {
    int level = int(wr_ptr_ - rd_ptr_);
    bool start_lost[kSources], accept[kSources], store[kSources], done[kSources], head[kSources];
    int head_len[kSources], wr[kSources], rd[kSources];
    for (int s = 0; s < kSources; s++) {
      Source& x = src_[s];
      wr[s] = x.wr;
      rd[s] = x.rd;
      bool start = valid[s] && !x.fill && !x.skip;
      start_lost[s] = start && x.slot[x.wr].full;
      accept[s] = start && !start_lost[s];
      store[s] = accept[s] || (valid[s] && x.fill && x.count < kMaxBeats);
      done[s] = valid[s] && last[s] && (x.fill || accept[s]);
      head[s] = x.slot[x.rd].full || (valid[s] && last[s] && x.fill && x.wr == x.rd);
      head_len[s] = x.slot[x.rd].len;
    }

    // Arbiter and mover
    bool mov_last = active_ && mov_beat_ == mov_len_ - 1;
    bool mov_free = !active_ || mov_last;
    int pick = -1;
    for (int i = 1; i <= kSources && pick < 0; i++) {
      int s = (rr_last_ + i) % kSources;
      if (head[s]) pick = s;
    }
    bool take = pick >= 0 && mov_free;
    bool fits = take && level + head_len[pick] + (active_ ? 1 : 0) <= kDepth;
    bool grant = take && fits;
    bool drop = take && !fits;
    if (mov_last) queued.push_back(src_[mov_src_].slot[mov_slot_].tag);
    for (int s = 0; s < kSources; s++) lost_start += start_lost[s];
    lost_room += drop;

    // FIFO read side, as in al_fifo_ram
    bool push = active_;
    bool pop = buf_count_ > 0 && out_ready;
    int committed = buf_count_ + (rd_pending_ ? 1 : 0) - (pop ? 1 : 0);
    bool issue = wr_ptr_ != rd_ptr_ && committed < 2;

    // Staging updates
    for (int s = 0; s < kSources; s++) {
      Source& x = src_[s];
      if (valid[s]) {
        if (start_lost[s] || x.skip) {
          x.skip = !last[s];
        } else {
          x.fill = !last[s];
          int beat = accept[s] ? 0 : x.count;
          if (accept[s]) {
            int snap = std::min(int((data[s] >> 48) & 0xff), 64);
            x.slot[wr[s]].len = 3 + (snap + 7) / 8;
            x.count = 1;
          } else if (store[s]) {
            x.count++;
          }
          if (store[s] && beat == 1) x.slot[wr[s]].tag = uint32_t(data[s] & 0xffffffff);
        }
      }
      if (done[s]) {
        x.slot[wr[s]].full = true;
        x.wr ^= 1;
      }
    }
    if (mov_last) src_[mov_src_].slot[mov_slot_].full = false;
    if (take) {
      src_[pick].rd ^= 1;
      rr_last_ = pick;
    }
    if (drop) src_[pick].slot[rd[pick]].full = false;
    if (grant) {
      active_ = true;
      mov_src_ = pick;
      mov_slot_ = rd[pick];
      mov_beat_ = 0;
      mov_len_ = head_len[pick];
    } else if (mov_last) {
      active_ = false;
    } else if (active_) {
      mov_beat_++;
    }

    // FIFO pointers
    if (push) wr_ptr_++;
    if (issue) rd_ptr_++;
    buf_count_ += (rd_pending_ ? 1 : 0) - (pop ? 1 : 0);
    rd_pending_ = issue;
  }

 private:
  struct Slot {
    bool full = false;
    int len = 0;
    uint32_t tag = 0;
  };
  struct Source {
    bool fill = false;
    bool skip = false;
    int count = 0;
    int wr = 0;
    int rd = 0;
    Slot slot[2];
  };
  Source src_[kSources];
  bool active_ = false;
  int mov_src_ = 0;
  int mov_slot_ = 0;
  int mov_beat_ = 0;
  int mov_len_ = 0;
  int rr_last_ = kSources - 1;
  uint32_t wr_ptr_ = 0;
  uint32_t rd_ptr_ = 0;
  bool rd_pending_ = false;
  int buf_count_ = 0;
};

// The controller's rule per domain: the enable is registered from force,
// busy, wake and a hold counter that is loaded with PWR_HYST on busy or wake
// and counts down otherwise. Every enable is 1 in reset.
struct PowerModel {
  std::array<int, kDomains> hold{};
  std::array<int, kDomains> hyst{};
  uint32_t force = 0;
  uint32_t en = 0xff;
  int lane_hyst = kLaneHystReset;
  bool lane_force = false;
  bool cmd_pending = false;
  bool stat_held = false;

  void reset() {
    hold.fill(0);
    hyst.fill(kHystReset);
    force = 0;
    en = 0xff;
    lane_hyst = kLaneHystReset;
    lane_force = false;
    cmd_pending = false;
    stat_held = false;
  }

  uint32_t next(uint32_t busy, uint32_t wake) {
    uint32_t out = 0;
    for (int d = 0; d < kDomains; d++) {
      bool active = ((busy | wake) >> d) & 1;
      if (((force >> d) & 1) || active || hold[size_t(d)] != 0) out |= 1u << d;
      if (active) hold[size_t(d)] = hyst[size_t(d)];
      else if (hold[size_t(d)] != 0) hold[size_t(d)]--;
    }
    return out;
  }
};

class Env {
 public:
  explicit Env(uint32_t seed) : rng_(seed), top_(new Val_csr) {
    clear_inputs();
  }
  ~Env() { top_->final(); }

  Val_csr& top() { return *top_; }
  std::mt19937& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void begin_test() { errors_ = 0; }

  void fail(const std::string& what) {
    if (errors_ < 20) std::printf("  ERROR at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void expect(bool ok, const std::string& what) {
    if (!ok) fail(what);
  }

  void clear_inputs() {
    Val_csr& t = *top_;
    t.clk = 0;
    t.psel = 0;
    t.penable = 0;
    t.pwrite = 0;
    t.paddr = 0;
    t.pwdata = 0;
    t.pstrb = 0xf;
    t.m_exc_tready = 1;
    t.sad_init_done = 0;
    t.ras_init_done = 0;
    t.sad_expired = 0;
    t.sad_cmd_done = 0;
    clear_power();
    t.sad_cmd_status = 0;
    clear_stats();
    clear_exc();
  }

  void clear_stats() {
    Val_csr& t = *top_;
    t.enc_stat_rx_valid = 0;
    t.enc_stat_drop_valid = 0;
    t.enc_stat_note_valid = 0;
    t.frg_stat_tx_valid = 0;
    t.frg_stat_frame_valid = 0;
    t.ras_stat_rx_valid = 0;
    t.ras_stat_drop_valid = 0;
    t.ras_stat_note_valid = 0;
    t.dec_stat_tx_valid = 0;
    t.dec_stat_drop_valid = 0;
  }

  void clear_power() {
    Val_csr& t = *top_;
    t.enc_busy = 0;
    t.gcm_out_busy = 0;
    t.frg_busy = 0;
    t.sad_busy = 0;
    t.gcm_in_busy = 0;
    t.ras_busy = 0;
    t.dec_busy = 0;
    t.gcm_lane_en = 0;
    clear_wakes();
  }

  void clear_wakes() {
    Val_csr& t = *top_;
    t.s_red_tvalid = 0;
    t.s_black_tvalid = 0;
    t.enc_ofetch_valid = 0;
    t.enc_job_valid = 0;
    t.enc_esp_tvalid = 0;
    t.enc_hdr_valid = 0;
    t.gcm_oesp_tvalid = 0;
    t.dec_lkp_valid = 0;
    t.dec_cmt_valid = 0;
    t.dec_job_valid = 0;
    t.dec_esp_tvalid = 0;
    t.ras_pkt_tvalid = 0;
  }

  void clear_exc() {
    Val_csr& t = *top_;
    t.enc_exc_valid = 0;
    t.enc_exc_last = 0;
    t.enc_exc_keep = 0;
    t.enc_exc_data = 0;
    t.ras_exc_valid = 0;
    t.ras_exc_last = 0;
    t.ras_exc_keep = 0;
    t.ras_exc_data = 0;
    t.dec_exc_valid = 0;
    t.dec_exc_last = 0;
    t.dec_exc_keep = 0;
    t.dec_exc_data = 0;
  }

  void reset(bool init_done = true) {
    Val_csr& t = *top_;
    t.clk = 0;
    t.rst_n = 1;
    t.eval();
    t.rst_n = 0;
    t.eval();
    for (int i = 0; i < 4; i++) tick();
    t.rst_n = 1;
    t.eval();
    ref_.fill(0);
    sad_pending_ = -1;
    prev_cmd_valid_ = false;
    commands_seen = 0;
    exc_sent = 0;
    stats_on = false;
    stats_rate = 0.5;
    stats_max_bytes = false;
    exc_valid_rate = 1.0;
    exc_ready_rate = 1.0;
    sad_delay_min = 2;
    sad_delay_max = 12;
    sad_status = kOk;
    power_on = true;
    power_rate = 0.02;
    pwr_.reset();
    gated_.fill(0);
    clear_inputs();
    for (auto& q : exc_queue_) q.clear();
    for (auto& p : exc_pos_) p = 0;
    for (auto& g : exc_gap_) g = 0;
    out_beats_.clear();
    received_.clear();
    model.reset();
    if (init_done) set_init(true);
  }

  void set_init(bool done) {
    init_done_ = done;
    top_->sad_init_done = done;
    top_->ras_init_done = done;
  }

  // One clock: drive background agents, sample, then the rising edge
  void tick() {
    Val_csr& t = *top_;
    if (t.rst_n) {
      drive_stats();
      drive_exc();
      drive_sad();
      drive_power();
      step_model();
    }
    t.eval();
    uint32_t en_next = 0xff;
    bool cmd_sent = false;
    if (t.rst_n) {
      monitor();
      cmd_sent = t.csr_cmd_valid;
      expect(t.csr_lane_hyst == pwr_.lane_hyst && bool(t.csr_lane_force) == pwr_.lane_force,
             "csr_lane_hyst or csr_lane_force");
      en_next = pwr_.next(busy_vector(), wake_vector());
      pwr_.stat_held = stat_events();
    }
    for (int d = 0; d < kDomains; d++)
      if (!((t.pwr_en >> d) & 1)) gated_[size_t(d)]++;
    pre_edge_pwr_en_ = t.pwr_en;
    lane_en_shown_ = pre_edge_lane_en_;
    pre_edge_lane_en_ = t.rst_n ? t.gcm_lane_en : 0;
    pre_edge_prdata_ = t.prdata;
    pre_edge_pslverr_ = t.pslverr;
    Verilated::defaultContextp()->timeInc(5);
    t.clk = 1;
    t.eval();
    if (cmd_sent) pwr_.cmd_pending = false;
    pwr_.en = en_next;
    check_enables();
    Verilated::defaultContextp()->timeInc(5);
    t.clk = 0;
    t.eval();
    cycle_++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  // APB transfer, returns prdata and pslverr
  uint32_t apb(bool write, uint32_t addr, uint32_t data, bool* error) {
    Val_csr& t = *top_;
    t.psel = 1;
    t.penable = 0;
    t.pwrite = write;
    t.paddr = addr;
    t.pwdata = data;
    tick();
    t.penable = 1;
    t.eval();
    int waits = 0;
    for (; !t.pready && waits < 4; waits++) {
      expect(!t.pslverr, "pslverr in a wait state");
      tick();
      t.eval();
    }
    uint32_t word = addr & ~3u;
    int expected = (!write && word >= kRegStats && word <= kRegStatsLast) ? 1 : 0;
    if (waits != expected) {
      char m[96];
      std::snprintf(m, sizeof m, "%s 0x%03x took %d wait states, expected %d", write ? "write" : "read", addr,
                    waits, expected);
      fail(m);
    }
    // prdata and pslverr as the edge that ends the access phase sees them,
    // with this cycle's inputs driven
    tick();
    uint32_t rdata = pre_edge_prdata_;
    bool err = pre_edge_pslverr_;
    access_pwr_en = pre_edge_pwr_en_;
    access_lane_en = lane_en_shown_;
    t.psel = 0;
    t.penable = 0;
    t.pwrite = 0;
    if (write && !err) note_write(word, data);
    if (error) *error = err;
    return rdata;
  }

  // The model's copy of the power registers and the pending command, taken
  // at the edge that ended the write
  void note_write(uint32_t word, uint32_t data) {
    if (word == kRegPwrForce) {
      pwr_.force = data & 0xff;
      pwr_.lane_force = (data >> 8) & 1;
    } else if (word == kRegPwrLaneHyst) {
      pwr_.lane_hyst = int(data & 0xff);
    } else if (word >= kRegPwrHyst0 && word < kRegPwrHyst0 + 4 * kDomains) {
      pwr_.hyst[(word - kRegPwrHyst0) / 4] = int(data & 0xffff);
    } else if (word == kRegCmd && init_done_ && (data & 3) != 0) {
      pwr_.cmd_pending = true;
    }
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    bool err = false;
    uint32_t v = apb(false, addr, 0, &err);
    if (err != expect_error) {
      char m[96];
      std::snprintf(m, sizeof m, "read 0x%03x pslverr %d, expected %d", addr, err, expect_error);
      fail(m);
    }
    return v;
  }

  void write(uint32_t addr, uint32_t data, bool expect_error = false) {
    bool err = false;
    apb(true, addr, data, &err);
    if (err != expect_error) {
      char m[96];
      std::snprintf(m, sizeof m, "write 0x%03x pslverr %d, expected %d", addr, err, expect_error);
      fail(m);
    }
  }

  uint64_t read_counter(int n) {
    uint32_t lo = read(kRegStats + 8 * n);
    uint32_t hi = read(kRegStats + 8 * n + 4);
    return (uint64_t(hi) << 32) | lo;
  }

  void check_reg(uint32_t addr, uint32_t expected, const char* name) {
    uint32_t v = read(addr);
    if (v != expected) {
      char m[128];
      std::snprintf(m, sizeof m, "%s = 0x%08x, expected 0x%08x", name, v, expected);
      fail(m);
    }
  }

  // Statistics agent and its reference counts
  bool stats_on = false;
  double stats_rate = 0.5;
  bool stats_max_bytes = false;
  std::array<uint64_t, kNumStats> ref_{};

  // SA command responder
  int sad_delay_min = 2;
  int sad_delay_max = 12;
  uint32_t sad_status = kOk;
  int commands_seen = 0;
  int sad_left() const { return sad_pending_; }
  std::vector<uint32_t> last_cmd_key;
  uint32_t last_cmd_op = 0, last_cmd_dir = 0, last_cmd_index = 0, last_cmd_spi = 0, last_cmd_mode = 0;
  uint64_t last_cmd_seq = 0;

  // Power agent: unit busy flags and wake sources toggled at random
  bool power_on = true;
  double power_rate = 0.02;
  uint32_t check_mask = 0xff;
  uint32_t access_pwr_en = 0;
  uint32_t access_lane_en = 0;
  PowerModel pwr_;
  std::array<uint64_t, kDomains> gated_{};

  // Exception agents
  double exc_valid_rate = 1.0;
  double exc_ready_rate = 1.0;
  std::array<std::deque<Report>, 3> exc_queue_;
  std::array<size_t, 3> exc_pos_{};
  std::array<int, 3> exc_gap_{};
  std::vector<Report> received_;
  int exc_sent = 0;
  ExcModel model;

  void queue_report(const Report& r) { exc_queue_[r.source].push_back(r); }

  bool exc_idle() const {
    for (auto& q : exc_queue_)
      if (!q.empty()) return false;
    return true;
  }

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int len() { return stats_max_bytes ? kMaxLen : int(rng_() % (kMaxLen + 1)); }

  void drive_stats() {
    Val_csr& t = *top_;
    clear_stats();
    if (!stats_on) return;
    if (chance(stats_rate)) {
      t.enc_stat_rx_valid = 1;
      t.enc_stat_rx_bytes = len();
      ref_[0]++;
      ref_[1] += t.enc_stat_rx_bytes;
    }
    if (chance(stats_rate)) {
      t.enc_stat_drop_valid = 1;
      t.enc_stat_drop_id = 6 + rng_() % 6;
      t.enc_stat_drop_bytes = len();
      ref_[t.enc_stat_drop_id]++;
      ref_[5] += t.enc_stat_drop_bytes;
    }
    if (chance(stats_rate)) {
      t.enc_stat_note_valid = 1;
      t.enc_stat_note_id = 6 + rng_() % 7;
      ref_[t.enc_stat_note_id]++;
    }
    if (chance(stats_rate)) {
      t.frg_stat_tx_valid = 1;
      t.frg_stat_tx_bytes = len();
      ref_[2]++;
      ref_[3] += t.frg_stat_tx_bytes;
    }
    if (chance(stats_rate)) {
      t.frg_stat_frame_valid = 1;
      ref_[4]++;
    }
    if (chance(stats_rate)) {
      t.ras_stat_rx_valid = 1;
      t.ras_stat_rx_bytes = len();
      ref_[16]++;
      ref_[17] += t.ras_stat_rx_bytes;
    }
    if (chance(stats_rate)) {
      t.ras_stat_drop_valid = 1;
      t.ras_stat_drop_id = 22 + rng_() % 12;
      t.ras_stat_drop_bytes = len();
      ref_[t.ras_stat_drop_id]++;
      ref_[20] += t.ras_stat_drop_bytes;
    }
    if (chance(stats_rate)) {
      t.ras_stat_note_valid = 1;
      t.ras_stat_note_id = (rng_() & 1) ? 47 : 22 + rng_() % 12;
      ref_[t.ras_stat_note_id]++;
    }
    if (chance(stats_rate)) {
      t.dec_stat_tx_valid = 1;
      t.dec_stat_tx_bytes = len();
      ref_[18]++;
      ref_[19] += t.dec_stat_tx_bytes;
    }
    if (chance(stats_rate)) {
      t.dec_stat_drop_valid = 1;
      t.dec_stat_drop_id = 34 + rng_() % 11;
      t.dec_stat_drop_bytes = len();
      ref_[t.dec_stat_drop_id]++;
      ref_[21] += t.dec_stat_drop_bytes;
    }
  }

  void drive_power() {
    Val_csr& t = *top_;
    clear_wakes();
    if (!power_on) return;
    CData* busy[7] = {&t.enc_busy, &t.gcm_out_busy, &t.frg_busy, &t.sad_busy,
                      &t.gcm_in_busy, &t.ras_busy, &t.dec_busy};
    for (CData* b : busy)
      if (chance(power_rate)) *b = !*b;
    CData* wakes[12] = {&t.s_red_tvalid,   &t.s_black_tvalid, &t.enc_ofetch_valid, &t.enc_job_valid,
                        &t.enc_esp_tvalid, &t.enc_hdr_valid,  &t.gcm_oesp_tvalid,  &t.dec_lkp_valid,
                        &t.dec_cmt_valid,  &t.dec_job_valid,  &t.dec_esp_tvalid,   &t.ras_pkt_tvalid};
    for (CData* w : wakes) *w = chance(power_rate / 4);
    if (chance(power_rate)) t.gcm_lane_en = uint8_t(rng_());
  }

  bool stat_events() const {
    const Val_csr& t = *top_;
    return t.enc_stat_rx_valid || t.enc_stat_drop_valid || t.enc_stat_note_valid || t.frg_stat_tx_valid ||
           t.frg_stat_frame_valid || t.ras_stat_rx_valid || t.ras_stat_drop_valid || t.ras_stat_note_valid ||
           t.dec_stat_tx_valid || t.dec_stat_drop_valid;
  }

  uint32_t busy_vector() const {
    const Val_csr& t = *top_;
    return uint32_t(t.enc_busy) | uint32_t(t.gcm_out_busy) << 1 | uint32_t(t.frg_busy) << 2 |
           uint32_t(t.sad_busy) << 3 | uint32_t(t.gcm_in_busy) << 4 | uint32_t(t.ras_busy) << 5 |
           uint32_t(t.dec_busy) << 6 | uint32_t(pwr_.stat_held) << 7;
  }

  // Wake sources of each domain, as tabled in the power control section
  uint32_t wake_vector() const {
    const Val_csr& t = *top_;
    bool red = t.s_red_tvalid, black = t.s_black_tvalid;
    uint32_t w = 0;
    w |= uint32_t(red);
    w |= uint32_t(red || t.enc_job_valid || t.enc_esp_tvalid) << 1;
    w |= uint32_t(red || t.enc_hdr_valid || t.gcm_oesp_tvalid) << 2;
    w |= uint32_t(red || black || t.enc_ofetch_valid || t.dec_lkp_valid || t.dec_cmt_valid || pwr_.cmd_pending)
         << 3;
    w |= uint32_t(black || t.dec_job_valid || t.dec_esp_tvalid) << 4;
    w |= uint32_t(black) << 5;
    w |= uint32_t(black || t.ras_pkt_tvalid) << 6;
    w |= uint32_t(stat_events()) << 7;
    return w;
  }

  // Enables after the edge against the model. Exception reports also count
  // in the statistics, so the statistics bit is left out once any was sent.
  void check_enables() {
    Val_csr& t = *top_;
    if (!t.rst_n) {
      expect(t.pwr_en == 0xff, "clock enable low in reset");
      return;
    }
    uint32_t mask = check_mask & (exc_sent ? 0x7fu : 0xffu);
    if ((t.pwr_en & mask) != (pwr_.en & mask)) {
      char m[96];
      std::snprintf(m, sizeof m, "pwr_en 0x%02x, expected 0x%02x", t.pwr_en & mask, pwr_.en & mask);
      fail(m);
    }
  }

  void drive_exc() {
    Val_csr& t = *top_;
    clear_exc();
    t.m_exc_tready = chance(exc_ready_rate);
    CData* valid[3] = {&t.enc_exc_valid, &t.ras_exc_valid, &t.dec_exc_valid};
    CData* last[3] = {&t.enc_exc_last, &t.ras_exc_last, &t.dec_exc_last};
    CData* keep[3] = {&t.enc_exc_keep, &t.ras_exc_keep, &t.dec_exc_keep};
    QData* data[3] = {&t.enc_exc_data, &t.ras_exc_data, &t.dec_exc_data};
    for (int s = 0; s < 3; s++) {
      if (exc_queue_[s].empty()) continue;
      if (exc_gap_[s] > 0) {
        exc_gap_[s]--;
        continue;
      }
      if (!chance(exc_valid_rate)) continue;
      const Report& r = exc_queue_[s].front();
      size_t b = exc_pos_[s];
      bool is_last = (b + 1 == r.beats.size());
      *valid[s] = 1;
      *data[s] = r.beats[b];
      *last[s] = is_last;
      *keep[s] = is_last ? last_keep(r.snap) : 0xff;
      if (b == 0) exc_sent++;
      if (is_last) {
        exc_queue_[s].pop_front();
        exc_pos_[s] = 0;
        if (!exc_queue_[s].empty()) exc_gap_[s] = std::max(exc_gap_[s], exc_queue_[s].front().gap);
      } else {
        exc_pos_[s]++;
      }
    }
  }

  void step_model() {
    Val_csr& t = *top_;
    bool valid[3] = {t.enc_exc_valid != 0, t.ras_exc_valid != 0, t.dec_exc_valid != 0};
    bool last[3] = {t.enc_exc_last != 0, t.ras_exc_last != 0, t.dec_exc_last != 0};
    uint64_t data[3] = {t.enc_exc_data, t.ras_exc_data, t.dec_exc_data};
    model.step(valid, last, data, t.m_exc_tready != 0);
  }

  void drive_sad() {
    Val_csr& t = *top_;
    t.sad_cmd_done = 0;
    if (sad_pending_ > 0) {
      sad_pending_--;
    } else if (sad_pending_ == 0) {
      t.sad_cmd_done = 1;
      t.sad_cmd_status = sad_status;
      sad_pending_ = -1;
    }
  }

  void monitor() {
    Val_csr& t = *top_;

    // Commands
    if (t.csr_cmd_valid) {
      expect(sad_pending_ < 0 && !t.sad_cmd_done, "command while one is outstanding");
      commands_seen++;
      last_cmd_op = t.csr_cmd_op;
      last_cmd_dir = t.csr_cmd_dir;
      last_cmd_index = t.csr_cmd_index;
      last_cmd_spi = t.csr_cmd_spi;
      last_cmd_mode = t.csr_cmd_mode;
      last_cmd_seq = t.csr_cmd_seq;
      last_cmd_key.assign(8, 0);
      for (int i = 0; i < 8; i++) last_cmd_key[i] = t.csr_cmd_key[i];
      sad_pending_ = sad_delay_min + int(rng_() % (sad_delay_max - sad_delay_min + 1));
    }
    expect(!(prev_cmd_valid_ && t.csr_cmd_valid), "csr_cmd_valid longer than one cycle");
    expect(!t.csr_cmd_valid || ((t.pwr_en >> kPwrSad) & 1), "csr_cmd_valid while the SA store is gated");
    prev_cmd_valid_ = t.csr_cmd_valid;

    // Exception output
    if (t.m_exc_tvalid && t.m_exc_tready) {
      out_beats_.push_back({t.m_exc_tdata, t.m_exc_tkeep, t.m_exc_tlast != 0});
      if (t.m_exc_tlast) check_report();
    }
  }

  struct Beat {
    uint64_t data;
    uint8_t keep;
    bool last;
  };

  void check_report() {
    int snap = int((out_beats_[0].data >> 48) & 0xff);
    size_t beats = 3 + (snap + 7) / 8;
    expect(out_beats_.size() == beats, "exception report length");
    for (size_t i = 0; i + 1 < out_beats_.size(); i++) {
      expect(out_beats_[i].keep == 0xff, "tkeep before the last beat");
      expect(!out_beats_[i].last, "tlast before the last beat");
    }
    expect(out_beats_.back().keep == last_keep(snap), "tkeep on the last beat");
    Report r;
    r.source = int((out_beats_[1].data >> 32) & 0x3);
    r.snap = snap;
    for (auto& b : out_beats_) r.beats.push_back(b.data);
    received_.push_back(r);
    out_beats_.clear();
  }

  std::mt19937 rng_;
  std::unique_ptr<Val_csr> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int sad_pending_ = -1;
  bool prev_cmd_valid_ = false;
  std::vector<Beat> out_beats_;
  bool init_done_ = false;
  uint32_t pre_edge_pwr_en_ = 0;
  uint32_t pre_edge_lane_en_ = 0;
  // PWR_EN shows the lane enables of the cycle before the access
  uint32_t lane_en_shown_ = 0;
  uint32_t pre_edge_prdata_ = 0;
  bool pre_edge_pslverr_ = false;
};

// Compare reports received against the ones sent, by tag, ignoring bytes past tkeep
bool same_report(const Report& a, const Report& b) {
  if (a.beats.size() != b.beats.size()) return false;
  for (size_t i = 0; i < a.beats.size(); i++) {
    uint64_t mask = ~0ull;
    if (i + 1 == a.beats.size() && i >= 3 && a.snap % 8 != 0) mask = (1ull << (8 * (a.snap % 8))) - 1;
    if ((a.beats[i] & mask) != (b.beats[i] & mask)) return false;
  }
  return true;
}

// Tests

bool test_reset_values(Env& env) {
  env.reset(false);
  Val_csr& t = env.top();

  // Initialization not finished
  env.check_reg(kRegId, kIdValue, "ID");
  env.check_reg(kRegCtrl, 0, "CTRL");
  env.check_reg(kRegStatus, 0, "STATUS");
  env.check_reg(kRegIrqStatus, 0, "IRQ_STATUS");
  env.check_reg(kRegIrqMask, 0, "IRQ_MASK");
  env.check_reg(kRegRasTimeout, 1000, "RAS_TIMEOUT");
  env.check_reg(kRegRasPrescale, 8000, "RAS_PRESCALE");
  for (uint32_t a = kRegKey0; a <= kRegSeqHi; a += 4) env.check_reg(a, 0, "shadow register");
  env.check_reg(kRegCmdStatus, 0, "SA_CMD_STATUS");
  env.expect(t.csr_init_done == 0, "csr_init_done before the units finish");
  env.expect(t.irq == 0 && t.m_exc_tvalid == 0 && t.csr_cmd_valid == 0, "outputs active in reset");
  env.expect(t.csr_ras_timeout == 1000 && t.csr_ras_prescale == 8000 && t.csr_ras_enable == 0,
             "reassembly outputs after reset");

  // One unit alone is not enough
  t.sad_init_done = 1;
  env.run(3);
  env.check_reg(kRegStatus, 0, "STATUS with ras still initializing");
  t.ras_init_done = 1;
  env.run(2);
  env.check_reg(kRegStatus, 1, "STATUS after initialization");
  env.expect(t.csr_init_done == 1, "csr_init_done after initialization");
  for (int n = 0; n < kNumStats; n++)
    if (counter_exists(n)) env.expect(env.read_counter(n) == 0, "counter not zero after reset");
  return env.errors() == 0;
}

bool test_registers(Env& env) {
  env.reset();
  Val_csr& t = env.top();
  std::mt19937& rng = env.rng();

  // Read and write registers
  env.write(kRegCtrl, 0xffffffff);
  env.check_reg(kRegCtrl, 1, "CTRL");
  env.expect(t.csr_ras_enable == 1, "csr_ras_enable");
  env.write(kRegRasTimeout, 0x12345678);
  env.check_reg(kRegRasTimeout, 0x5678, "RAS_TIMEOUT");
  env.expect(t.csr_ras_timeout == 0x5678, "csr_ras_timeout");
  env.write(kRegRasPrescale, 0xabcd0001);
  env.check_reg(kRegRasPrescale, 0x0001, "RAS_PRESCALE");
  env.expect(t.csr_ras_prescale == 0x0001, "csr_ras_prescale");
  env.write(kRegIrqMask, 0xff);
  env.check_reg(kRegIrqMask, 0xf, "IRQ_MASK");
  env.write(kRegIrqMask, 0);
  std::vector<uint32_t> shadow;
  for (uint32_t a = kRegKey0; a <= kRegSeqHi; a += 4) {
    uint32_t v = rng();
    shadow.push_back(v);
    env.write(a, v);
  }
  for (uint32_t a = kRegKey0, i = 0; a <= kRegSeqHi; a += 4, i++)
    env.check_reg(a, a == kRegMode ? shadow[i] & kModeFields : shadow[i], "shadow register");

  // Read-only registers ignore writes without error
  env.write(kRegId, 0);
  env.write(kRegStatus, 0xffffffff);
  env.write(kRegCmdStatus, 0xffffffff);
  env.write(kRegStats + 8 * 3, 0xffffffff);
  env.check_reg(kRegId, kIdValue, "ID after a write");
  env.check_reg(kRegStatus, 1, "STATUS after a write");
  env.check_reg(kRegCmdStatus, 0, "SA_CMD_STATUS after a write");
  env.expect(env.read_counter(3) == 0, "counter after a write");
  env.check_reg(kRegCmd, 0, "SA_CMD reads zero");

  // Unlisted addresses and reserved counters
  const uint32_t unlisted[] = {0x01C, 0x020, 0x03C, 0x084, 0x100, 0x3FC, 0x580, 0x5FC, 0x600, 0xFFC};
  for (uint32_t a : unlisted) {
    env.expect(env.read(a, true) == 0, "unlisted address reads zero");
    env.write(a, 0xffffffff, true);
  }
  for (int n = 13; n <= 15; n++) {
    env.expect(env.read(kRegStats + 8 * n, false) == 0, "reserved counter low word");
    env.expect(env.read(kRegStats + 8 * n + 4, false) == 0, "reserved counter high word");
  }
  for (int n = 48; n < 64; n++) env.expect(env.read(kRegStats + 8 * n, true) == 0, "counter past 47");

  // Bits 1:0 of the address are ignored
  env.check_reg(kRegId + 2, kIdValue, "ID at an unaligned address");
  return env.errors() == 0;
}

bool test_commands(Env& env) {
  env.reset(false);
  Val_csr& t = env.top();
  std::mt19937& rng = env.rng();

  // During initialization a command completes at once with BUSY
  env.write(kRegIrqMask, kIrqCmdDone);
  env.write(kRegCmd, 1);
  env.run(3);
  env.expect(env.commands_seen == 0, "command sent during initialization");
  env.check_reg(kRegCmdStatus, 0x2 | (kBusy << 4), "SA_CMD_STATUS after a command during initialization");
  env.check_reg(kRegIrqStatus, kIrqCmdDone, "CMD_DONE after a command during initialization");
  env.expect(t.irq == 0, "irq during initialization");
  env.set_init(true);
  env.run(2);
  env.expect(t.irq == 1, "irq after initialization with CMD_DONE pending");
  env.write(kRegIrqStatus, kIrqCmdDone);
  env.expect(t.irq == 0, "irq after clearing CMD_DONE");

  // Operation 0 completes at once with BAD_ARG
  env.write(kRegCmd, 0x00010100);
  env.run(3);
  env.expect(env.commands_seen == 0, "operation 0 sent");
  env.check_reg(kRegCmdStatus, 0x2 | (kBadArg << 4), "SA_CMD_STATUS after operation 0");
  env.write(kRegIrqStatus, kIrqCmdDone);

  for (int round = 0; round < 40; round++) {
    uint32_t key[8], salt = rng(), spi = rng(), src = rng(), dst = rng(), seq_lo = rng(), seq_hi = rng();
    bool aes256 = rng() & 1;
    uint32_t mode = (rng() & ~1u) | (aes256 ? 1 : 0);
    for (int i = 0; i < 8; i++) {
      key[i] = rng();
      env.write(kRegKey0 + 4 * i, key[i]);
    }
    env.write(kRegSalt, salt);
    env.write(kRegSpi, spi);
    env.write(kRegTunSrc, src);
    env.write(kRegTunDst, dst);
    env.write(kRegMode, mode);
    env.write(kRegSeqLo, seq_lo);
    env.write(kRegSeqHi, seq_hi);
    uint32_t op = 1 + rng() % 3, dir = rng() & 1, index = rng() & 0xff;
    uint32_t status = rng() % 6;
    env.sad_status = status;
    env.sad_delay_min = (round % 4 == 0) ? 3 : 24;
    env.sad_delay_max = env.sad_delay_min + int(rng() % 30);
    int before = env.commands_seen;
    env.write(kRegCmd, op | (dir << 8) | (index << 16));
    uint32_t st = env.read(kRegCmdStatus);
    env.expect((st & 3) == 1, "SA_CMD_STATUS right after the command write");
    if (env.sad_delay_min > 20) {
      env.check_reg(kRegStatus, 0x3, "STATUS while busy");

      // Writes while busy are refused
      env.write(kRegSpi, ~spi, true);
      env.write(kRegKey0 + 4 * (rng() % 8), 0, true);
      env.write(kRegCmd, 1, true);
      env.check_reg(kRegSpi, spi, "SPI after a refused write");
      env.check_reg(kRegIrqStatus, 0, "IRQ_STATUS while busy");
    }
    for (int i = 0; i < 200 && (env.read(kRegCmdStatus) & 1); i++) {
    }
    env.expect(env.commands_seen == before + 1, "command not sent once");
    env.expect(env.last_cmd_op == op && env.last_cmd_dir == dir && env.last_cmd_index == index,
               "command operation, direction or index");
    env.expect(env.last_cmd_spi == spi && env.last_cmd_mode == (mode & kModeFields), "command SPI or mode");
    env.expect(env.last_cmd_seq == ((uint64_t(seq_hi) << 32) | seq_lo), "command sequence number");
    for (int i = 0; i < 8; i++) {
      uint32_t expected = (i >= 4 && !aes256) ? 0 : key[i];
      env.expect(env.last_cmd_key[7 - i] == expected, "command key word");
    }
    env.check_reg(kRegCmdStatus, 0x2 | (status << 4), "SA_CMD_STATUS after completion");
    env.check_reg(kRegStatus, 0x1, "STATUS after completion");
    env.check_reg(kRegIrqStatus, kIrqCmdDone, "CMD_DONE after completion");
    env.expect(t.irq == 1, "irq after completion");
    env.write(kRegIrqStatus, kIrqCmdDone);
    env.expect(t.irq == 0, "irq after clear");
  }

  // A shadow write right after completion is accepted again
  env.write(kRegSpi, 0x5a5a5a5a);
  env.check_reg(kRegSpi, 0x5a5a5a5a, "SPI after completion");
  return env.errors() == 0;
}

// CMD_BUSY is judged in the access phase of a guarded write: a command that
// ends in the setup phase lets the write through, one that ends in the access
// phase does not
bool test_cmd_busy_edge(Env& env) {
  env.reset();
  env.sad_delay_min = 30;
  env.sad_delay_max = 30;
  for (int taken = 0; taken < 2; taken++) {
    const uint32_t spi = 0x1000u + uint32_t(taken);
    const uint32_t late = 0xa000u + uint32_t(taken);
    env.write(kRegSpi, spi);
    env.write(kRegCmd, 1u | (uint32_t(taken) << 16));
    for (int i = 0; i < 100 && env.sad_left() < 0; i++) env.tick();
    env.expect(env.sad_left() > 2, "command not sent");
    while (env.sad_left() > 1 - taken) env.tick();
    env.write(kRegSpi, late, taken == 0);
    env.check_reg(kRegSpi, taken ? late : spi, "SPI after a write as the command ends");
    env.check_reg(kRegStatus, 0x1, "STATUS after the command");
    env.write(kRegIrqStatus, kIrqCmdDone);
  }
  return env.errors() == 0;
}

bool test_irq(Env& env) {
  env.reset();
  Val_csr& t = env.top();

  // SA_EXPIRED, masked and unmasked
  t.sad_expired = 1;
  env.run(1);
  t.sad_expired = 0;
  env.run(1);
  env.check_reg(kRegIrqStatus, kIrqSaExpired, "SA_EXPIRED");
  env.expect(t.irq == 0, "irq with the source masked");
  env.write(kRegIrqMask, kIrqSaExpired);
  env.expect(t.irq == 1, "irq with the source unmasked");
  env.write(kRegIrqStatus, kIrqCmdDone | kIrqExcLost);
  env.check_reg(kRegIrqStatus, kIrqSaExpired, "W1C of other bits");
  env.write(kRegIrqStatus, kIrqSaExpired);
  env.check_reg(kRegIrqStatus, 0, "W1C");
  env.expect(t.irq == 0, "irq after W1C");

  // An event in the cycle of the clearing write leaves the bit set
  for (int offset = 0; offset < 3; offset++) {
    t.psel = 1;
    t.penable = 0;
    t.pwrite = 1;
    t.paddr = kRegIrqStatus;
    t.pwdata = kIrqSaExpired;
    t.sad_expired = (offset == 0);
    env.tick();
    t.penable = 1;
    t.sad_expired = (offset == 1);
    env.tick();
    t.psel = 0;
    t.penable = 0;
    t.sad_expired = (offset == 2);
    env.tick();
    t.sad_expired = 0;
    env.run(1);
    uint32_t expected = (offset == 0) ? 0 : kIrqSaExpired;
    env.check_reg(kRegIrqStatus, expected, "SA_EXPIRED against a clearing write");
    env.write(kRegIrqStatus, 0xf);
  }
  env.write(kRegIrqMask, 0);
  return env.errors() == 0;
}

bool test_stats_random(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();

  // Reads in traffic never go backwards and never run ahead of the reference
  std::array<uint64_t, kNumStats> seen{};
  env.stats_on = true;
  for (int phase = 0; phase < 4; phase++) {
    env.stats_rate = 0.2 + 0.25 * phase;
    for (int i = 0; i < 400; i++) {
      int n = int(rng() % kNumStats);
      if (!counter_exists(n)) continue;
      uint64_t v = env.read_counter(n);
      env.expect(v >= seen[n], "counter went backwards");
      env.expect(v <= env.ref_[n], "counter ahead of the reference");
      seen[n] = v;
    }
  }

  // Exact values once idle
  env.stats_on = false;
  env.run(8);
  for (int n = 0; n < kNumStats; n++) {
    if (!counter_exists(n)) continue;
    uint64_t v = env.read_counter(n);
    if (v != env.ref_[n]) {
      char m[96];
      std::snprintf(m, sizeof m, "counter %d = %llu, expected %llu", n, (unsigned long long)v,
                    (unsigned long long)env.ref_[n]);
      env.fail(m);
    }
  }
  return env.errors() == 0;
}

bool test_stats_latch(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();

  // Drive OUT_RX_BYTES past 2^32 with largest frames
  env.stats_on = true;
  env.stats_rate = 1.0;
  env.stats_max_bytes = true;
  while (env.ref_[1] < (1ull << 32) - 40 * uint64_t(kMaxLen)) env.run(1000);
  env.stats_on = false;
  env.run(8);

  // Low word read, then the counter crosses 2^32, then the high word
  uint64_t before = env.ref_[1];
  uint32_t lo = env.read(kRegStats + 8 * 1);
  env.stats_on = true;
  while (env.ref_[1] < (1ull << 32) + 10 * uint64_t(kMaxLen)) env.run(1);
  env.stats_on = false;
  env.run(8);
  uint32_t hi = env.read(kRegStats + 8 * 1 + 4);
  env.expect(((uint64_t(hi) << 32) | lo) == before, "high word not latched with the low word");

  // A high read of another counter also returns the latched word
  uint32_t again = env.read(kRegStats + 8 * 17 + 4);
  env.expect(again == hi, "second high-word read");
  env.expect(env.read_counter(1) == env.ref_[1], "counter after crossing 2^32");

  // Low and high reads in traffic give values the counter really had
  env.stats_on = true;
  env.stats_rate = 0.7;
  for (int i = 0; i < 200; i++) {
    int n = (rng() & 1) ? 1 : 17;
    uint64_t floor = env.ref_[n];
    uint64_t v = env.read_counter(n);
    uint64_t ceiling = env.ref_[n];
    env.expect(v + 4 * uint64_t(kMaxLen) >= floor && v <= ceiling, "64-bit read in traffic");
  }
  env.stats_on = false;
  env.stats_max_bytes = false;
  env.run(8);
  env.expect(env.read_counter(1) == env.ref_[1], "OUT_RX_BYTES at the end");
  env.expect(env.read_counter(17) == env.ref_[17], "IN_RX_BYTES at the end");
  return env.errors() == 0;
}

// Wait until the sources have sent everything and the output has drained
void drain_exc(Env& env) {
  for (int i = 0; i < 200000 && !env.exc_idle(); i++) env.tick();
  env.exc_ready_rate = 1.0;
  env.run(700);
}

bool match_reports(Env& env, const std::vector<Report>& sent, std::vector<bool>* got) {
  got->assign(sent.size(), false);
  std::array<int, 3> last_index{-1, -1, -1};
  for (const Report& r : env.received_) {
    uint32_t tag = uint32_t(r.beats[1] & 0xffffffff);
    if (tag >= sent.size() || (*got)[tag] || !same_report(sent[tag], r)) {
      env.fail("exception report not sent, duplicated or changed");
      continue;
    }
    (*got)[tag] = true;
    int s = sent[tag].source;
    env.expect(int(tag) > last_index[s], "reports of one source out of order");
    last_index[s] = int(tag);
  }
  return env.errors() == 0;
}

bool test_exc_random(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  env.write(kRegIrqMask, kIrqExcQueued | kIrqExcLost);

  // Random reports with gaps and backpressure
  std::vector<Report> sent;
  for (int i = 0; i < 600; i++) {
    int source = int(rng() % 3);
    Report r = make_report(rng, source, uint32_t(i), int(rng() % 65));
    sent.push_back(r);
  }
  env.exc_valid_rate = 0.7;
  env.exc_ready_rate = 0.5;
  env.stats_on = true;
  env.stats_rate = 0.3;

  // Space reports of one source so that most are queued
  size_t next = 0;
  while (next < sent.size()) {
    for (int k = 0; k < 3 && next < sent.size(); k++, next++) {
      const Report& r = sent[next];
      env.queue_report(r);
      env.exc_gap_[r.source] = int(rng() % 40);
    }
    for (int i = 0; i < 60 && !env.exc_idle(); i++) env.tick();
  }
  drain_exc(env);
  env.stats_on = false;
  env.run(8);

  std::vector<bool> got;
  match_reports(env, sent, &got);
  uint64_t queued = env.received_.size();
  uint64_t lost = sent.size() - queued;
  env.expect(env.exc_sent == int(sent.size()), "reports not all sent");
  env.expect(env.read_counter(kExcReports) == queued, "EXC_REPORTS");
  env.expect(env.read_counter(kExcLost) == lost, "EXC_LOST");
  uint32_t irq_status = env.read(kRegIrqStatus);
  env.expect((irq_status & kIrqExcQueued) != 0, "EXC_QUEUED not raised");
  env.expect(((irq_status & kIrqExcLost) != 0) == (lost != 0), "EXC_LOST raised wrongly");
  std::printf("  %llu reports queued, %llu lost\n", (unsigned long long)queued, (unsigned long long)lost);
  env.expect(queued > sent.size() / 2, "too few reports queued");
  return env.errors() == 0;
}

bool test_exc_loss(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  std::vector<Report> sent;
  env.exc_valid_rate = 1.0;

  // With the host not reading, 46 reports of 11 beats fit in 512 words
  env.exc_ready_rate = 0.0;
  for (int i = 0; i < 60; i++) {
    Report r = make_report(rng, i % 3, uint32_t(sent.size()), 64);
    sent.push_back(r);
    env.queue_report(r);
    env.run(30);
  }
  env.run(50);
  env.expect(env.received_.empty(), "output while tready is low");
  env.expect(env.read_counter(kExcReports) == 46, "EXC_REPORTS with the FIFO full");
  env.expect(env.read_counter(kExcLost) == 14, "EXC_LOST with the FIFO full");
  env.check_reg(kRegIrqStatus, kIrqExcQueued | kIrqExcLost, "IRQ_STATUS with the FIFO full");
  drain_exc(env);
  std::vector<bool> got;
  match_reports(env, sent, &got);
  for (size_t i = 0; i < sent.size(); i++) env.expect(got[i] == (i < 46), "the first 46 reports are kept");

  // A report that starts while both slots of its source are still held is lost
  env.write(kRegIrqStatus, 0xf);
  size_t first = sent.size();
  Report a = make_report(rng, 1, uint32_t(sent.size()), 20);
  sent.push_back(a);
  Report b = make_report(rng, 1, uint32_t(sent.size()), 0);
  sent.push_back(b);
  Report c = make_report(rng, 1, uint32_t(sent.size()), 0);
  sent.push_back(c);
  env.queue_report(a);
  env.queue_report(b);
  env.queue_report(c);
  env.run(60);

  // Three sources finishing together are all queued
  for (int s = 0; s < 3; s++) {
    Report r = make_report(rng, s, uint32_t(sent.size()), 64);
    sent.push_back(r);
    env.queue_report(r);
  }
  drain_exc(env);
  match_reports(env, sent, &got);
  env.expect(got[first] && got[first + 1] && !got[first + 2], "back-to-back reports of one source");
  env.expect(got[first + 3] && got[first + 4] && got[first + 5], "reports of three sources together");
  env.expect(env.read_counter(kExcReports) == 46 + 5, "EXC_REPORTS at the end");
  env.expect(env.read_counter(kExcLost) == 14 + 1, "EXC_LOST at the end");
  return env.errors() == 0;
}

// Counters and received reports against the staging model
void check_against_model(Env& env, const std::vector<Report>& sent) {
  std::vector<bool> got;
  match_reports(env, sent, &got);
  const ExcModel& m = env.model;
  env.expect(env.exc_sent == int(sent.size()), "reports not all sent");
  env.expect(env.read_counter(kExcReports) == m.queued.size(), "EXC_REPORTS against the model");
  env.expect(env.read_counter(kExcLost) == m.lost_start + m.lost_room, "EXC_LOST against the model");
  env.expect(m.queued.size() + m.lost_start + m.lost_room == sent.size(), "model count");
  bool same = env.received_.size() == m.queued.size();
  for (size_t i = 0; same && i < m.queued.size(); i++)
    same = uint32_t(env.received_[i].beats[1] & 0xffffffff) == m.queued[i];
  env.expect(same, "queued reports differ from the model");
}

bool test_exc_back_to_back(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  std::vector<Report> sent;

  // Two or three reports of one source, one cycle or none apart, are all queued
  const int snaps[] = {64, 20, 0, 7};
  for (int s = 0; s < 3; s++) {
    for (int snap : snaps) {
      for (int gap = 0; gap < 2; gap++) {
        for (int n = 2; n <= 3; n++) {
          for (int i = 0; i < n; i++) {
            Report r = make_report(rng, s, uint32_t(sent.size()), snap);
            r.gap = gap;
            sent.push_back(r);
            env.queue_report(r);
          }
          drain_exc(env);
        }
      }
    }
  }

  // Reports of the 400 and 80-byte packets on an expired SA, tready always high
  for (int gap : {1, 10}) {
    for (int i = 0; i < 2; i++) {
      Report r = make_report(rng, 0, uint32_t(sent.size()), 64);
      r.gap = gap;
      sent.push_back(r);
      env.queue_report(r);
    }
    drain_exc(env);
  }

  check_against_model(env, sent);
  env.expect(env.read_counter(kExcReports) == sent.size(), "EXC_REPORTS for close reports");
  env.expect(env.read_counter(kExcLost) == 0, "EXC_LOST for close reports");
  return env.errors() == 0;
}

bool test_exc_burst(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  std::vector<Report> sent;

  // Two reports from every source at once, all queued while the FIFO has room
  for (int round = 0; round < 40; round++) {
    env.exc_ready_rate = (round % 4 == 3) ? 0.0 : 1.0 - 0.25 * (round % 4);
    for (int s = 0; s < 3; s++) {
      for (int i = 0; i < 2; i++) {
        Report r = make_report(rng, s, uint32_t(sent.size()), (round & 1) ? 64 : int(rng() % 65));
        r.gap = int(rng() % 2);
        sent.push_back(r);
        env.queue_report(r);
      }
    }
    drain_exc(env);
  }
  check_against_model(env, sent);
  env.expect(env.read_counter(kExcLost) == 0, "EXC_LOST for bursts of three sources");
  env.expect(env.read_counter(kExcReports) == sent.size(), "EXC_REPORTS for bursts of three sources");
  return env.errors() == 0;
}

bool test_exc_flood(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  std::vector<Report> sent;
  env.write(kRegIrqMask, kIrqExcQueued | kIrqExcLost);

  // Floods that overrun the slots, and with the host stalled also the FIFO
  const double ready_rates[] = {1.0, 0.5, 0.1, 0.0};
  for (int round = 0; round < 40; round++) {
    env.exc_ready_rate = ready_rates[round % 4];
    env.exc_valid_rate = (round % 3 == 0) ? 0.8 : 1.0;
    bool stalled = env.exc_ready_rate == 0.0;
    for (int s = 0; s < 3; s++) {
      int count = stalled ? 40 + int(rng() % 30) : 4 + int(rng() % 30);
      for (int i = 0; i < count; i++) {
        int snap = (rng() & 1) ? int(rng() % 17) : int(rng() % 65);
        Report r = make_report(rng, s, uint32_t(sent.size()), snap);
        r.gap = stalled ? int(rng() % 16) : (rng() % 4 == 0) ? int(rng() % 4) : 0;
        sent.push_back(r);
        env.queue_report(r);
      }
    }
    drain_exc(env);
  }
  env.exc_valid_rate = 1.0;

  check_against_model(env, sent);
  const ExcModel& m = env.model;
  uint32_t irq_status = env.read(kRegIrqStatus);
  env.expect((irq_status & kIrqExcLost) != 0, "EXC_LOST not raised");
  std::printf("  %zu reports queued, %llu lost in staging, %llu lost for room\n", m.queued.size(),
              (unsigned long long)m.lost_start, (unsigned long long)m.lost_room);
  env.expect(m.lost_start > 0 && m.lost_room > 0, "flood did not overrun both the slots and the FIFO");
  return env.errors() == 0;
}

bool test_reset_in_traffic(Env& env) {
  env.reset();
  Val_csr& t = env.top();
  std::mt19937& rng = env.rng();

  // Traffic of every kind, then reset in the middle of a command and of reports
  env.write(kRegIrqMask, 0xf);
  env.write(kRegCtrl, 1);
  env.write(kRegSpi, 0x1234);
  env.stats_on = true;
  env.stats_rate = 0.5;
  env.exc_ready_rate = 0.3;
  for (int i = 0; i < 30; i++) env.queue_report(make_report(rng, i % 3, uint32_t(i), int(rng() % 65)));
  env.sad_delay_min = 50;
  env.sad_delay_max = 60;
  env.write(kRegCmd, 1);
  env.run(int(rng() % 100) + 20);
  env.stats_on = false;
  env.reset(false);

  // Everything is back to its reset state, and the first access works
  env.check_reg(kRegStatus, 0, "STATUS right after reset");
  env.check_reg(kRegCtrl, 0, "CTRL after reset");
  env.check_reg(kRegSpi, 0, "SPI after reset");
  env.check_reg(kRegIrqStatus, 0, "IRQ_STATUS after reset");
  env.check_reg(kRegCmdStatus, 0, "SA_CMD_STATUS after reset");
  env.expect(t.m_exc_tvalid == 0 && t.irq == 0 && t.csr_cmd_valid == 0, "outputs after reset");
  env.set_init(true);
  env.run(3);
  for (int n = 0; n < kNumStats; n++)
    if (counter_exists(n)) env.expect(env.read_counter(n) == 0, "counter after reset");
  env.run(100);
  env.expect(env.received_.empty() && t.m_exc_tvalid == 0, "exception output after reset");

  // A command right after initialization runs normally
  env.sad_delay_min = 2;
  env.sad_delay_max = 5;
  env.sad_status = kOk;
  int before = env.commands_seen;
  env.write(kRegCmd, 2);
  env.run(10);
  env.expect(env.commands_seen == before + 1, "command after reset");
  env.check_reg(kRegCmdStatus, 0x2, "SA_CMD_STATUS after a command");
  return env.errors() == 0;
}

// Power registers: reset values, field widths, PWR_EN and the lane outputs
bool test_power_registers(Env& env) {
  env.reset();
  Val_csr& t = env.top();
  std::mt19937& rng = env.rng();

  env.check_reg(kRegPwrForce, 0, "PWR_FORCE after reset");
  env.check_reg(kRegPwrLaneHyst, kLaneHystReset, "PWR_LANE_HYST after reset");
  for (int d = 0; d < kDomains; d++) env.check_reg(kRegPwrHyst0 + 4 * d, kHystReset, "PWR_HYST after reset");
  env.expect(t.csr_lane_hyst == kLaneHystReset && t.csr_lane_force == 0, "lane outputs after reset");

  // Field widths
  env.write(kRegPwrForce, 0xffffffff);
  env.check_reg(kRegPwrForce, 0x1ff, "PWR_FORCE written with ones");
  env.expect(t.csr_lane_force == 1, "csr_lane_force");
  env.run(2);
  env.expect(t.pwr_en == 0xff, "enables with every domain forced");
  env.write(kRegPwrLaneHyst, 0x12345);
  env.check_reg(kRegPwrLaneHyst, 0x45, "PWR_LANE_HYST width");
  env.expect(t.csr_lane_hyst == 0x45, "csr_lane_hyst");
  std::array<uint32_t, kDomains> hyst{};
  for (int d = 0; d < kDomains; d++) {
    hyst[size_t(d)] = rng();
    env.write(kRegPwrHyst0 + 4 * d, hyst[size_t(d)]);
  }
  for (int d = 0; d < kDomains; d++)
    env.check_reg(kRegPwrHyst0 + 4 * d, hyst[size_t(d)] & 0xffff, "PWR_HYST width");
  env.write(kRegPwrForce, 0);
  env.write(kRegPwrLaneHyst, kLaneHystReset);
  for (int d = 0; d < kDomains; d++) env.write(kRegPwrHyst0 + 4 * d, int(rng() % 4));

  // PWR_EN shows the domain enables of the access cycle and the lane
  // enables of the cycle before
  env.power_rate = 0.2;
  for (int i = 0; i < 300; i++) {
    uint32_t v = env.read(kRegPwrEn);
    uint32_t expected = env.access_pwr_en | (env.access_lane_en << 8);
    if (v != expected) {
      char m[96];
      std::snprintf(m, sizeof m, "PWR_EN = 0x%04x, expected 0x%04x", v, expected);
      env.fail(m);
    }
  }

  // PWR_EN is read-only, and the words around the power registers are unlisted
  env.write(kRegPwrEn, 0xffffffff);
  env.write(0x0AC, 0xffffffff, true);
  env.write(0x0D0, 0xffffffff, true);
  env.expect(env.read(0x09C, true) == 0 && env.read(0x0AC, true) == 0 && env.read(0x0D0, true) == 0,
             "unlisted words near the power registers");
  return env.errors() == 0;
}

// Random busy, wake, force and hysteresis values (0 included), every enable
// checked against the model in every cycle, and exact counters at the end
bool test_power_random(Env& env) {
  env.reset();
  std::mt19937& rng = env.rng();
  const int kHystChoices[] = {0, 0, 1, 2, 3, 5, 17, 32};
  const double kRates[] = {0.002, 0.01, 0.05, 0.3};

  for (int round = 0; round < 48; round++) {
    for (int d = 0; d < kDomains; d++)
      if (rng() % 3 == 0) env.write(kRegPwrHyst0 + 4 * d, kHystChoices[rng() % 8] | (rng() & 0xffff0000u));
    env.write(kRegPwrForce, (rng() % 4 == 0) ? (rng() & 0x1ff) : 0);
    env.power_rate = kRates[round % 4];
    env.stats_on = (round % 3) != 0;
    env.stats_rate = (round % 2) ? 0.02 : 0.2;
    env.run(300 + int(rng() % 500));
    if (round % 6 == 5) {
      int n = int(rng() % kNumStats);
      if (counter_exists(n)) env.expect(env.read_counter(n) <= env.ref_[size_t(n)], "counter ahead");
    }
  }
  env.stats_on = false;
  env.run(8);
  for (int n = 0; n < kNumStats; n++)
    if (counter_exists(n)) env.expect(env.read_counter(n) == env.ref_[size_t(n)], "counter after gating");

  std::printf("  cycles gated per domain:");
  for (int d = 0; d < kDomains; d++) {
    std::printf(" %llu", (unsigned long long)env.gated_[size_t(d)]);
    env.expect(env.gated_[size_t(d)] > 0, "a domain was never gated");
  }
  std::printf("\n");
  return env.errors() == 0;
}

// Statistics in short bursts with gaps around the hysteresis, reads in
// between, and exact counts at the end for hysteresis 0, 1, 2 and 32
bool test_stats_gated(Env& env) {
  std::mt19937& rng = env.rng();
  for (int hyst : {0, 1, 2, 32}) {
    env.reset();
    env.power_on = false;
    env.write(kRegPwrHyst0 + 4 * kPwrStats, uint32_t(hyst));
    std::array<uint64_t, kNumStats> seen{};
    int reports = 0;
    for (int burst = 0; burst < 200; burst++) {
      if (burst % 10 == 0) {
        env.queue_report(make_report(rng, int(rng() % 3), uint32_t(reports), int(rng() % 65)));
        reports++;
      }
      env.stats_on = true;
      env.stats_rate = (burst % 3 == 0) ? 1.0 : 0.1;
      env.run(1 + int(rng() % 12));
      env.stats_on = false;
      int gap = int(rng() % (hyst + 6));
      if (rng() % 4 == 0) {
        int n = int(rng() % kNumStats);
        if (!counter_exists(n) || n == kExcReports || n == kExcLost) continue;
        uint64_t v = env.read_counter(n);
        env.expect(v >= seen[size_t(n)] && v <= env.ref_[size_t(n)], "counter read between bursts");
        seen[size_t(n)] = v;
      } else {
        env.run(gap);
      }
    }
    drain_exc(env);
    env.expect(env.read_counter(kExcReports) == uint64_t(reports) && env.read_counter(kExcLost) == 0,
               "exception counters after gating");
    for (int n = 0; n < kNumStats; n++) {
      if (!counter_exists(n) || n == kExcReports || n == kExcLost) continue;
      uint64_t v = env.read_counter(n);
      if (v != env.ref_[size_t(n)]) {
        char m[96];
        std::snprintf(m, sizeof m, "hysteresis %d: counter %d = %llu, expected %llu", hyst, n,
                      (unsigned long long)v, (unsigned long long)env.ref_[size_t(n)]);
        env.fail(m);
      }
    }
    std::printf("  hysteresis %d: statistics clock stopped in %llu cycles\n", hyst,
                (unsigned long long)env.gated_[kPwrStats]);
    env.expect(env.gated_[kPwrStats] > 0, "statistics clock never stopped");
  }
  return env.errors() == 0;
}

// An SA command to a stopped, a busy and a forced SA store leaves within two
// cycles of its write and only while the SAD enable is high
bool test_cmd_gated(Env& env) {
  env.reset();
  Val_csr& t = env.top();
  std::mt19937& rng = env.rng();
  env.power_on = false;
  env.write(kRegPwrHyst0 + 4 * kPwrSad, 0);
  env.run(40);
  env.expect(((t.pwr_en >> kPwrSad) & 1) == 0, "SA store still running when idle");

  for (int round = 0; round < 30; round++) {
    int mode = round % 3;
    if (mode == 1) t.sad_busy = 1;
    if (mode == 2) env.write(kRegPwrForce, 1u << kPwrSad);
    env.sad_delay_min = 2;
    env.sad_delay_max = 8;
    int before = env.commands_seen;
    env.write(kRegCmd, 1 | (uint32_t(round) << 16));
    env.run(2);
    env.expect(env.commands_seen == before + 1, "command not sent within two cycles of its write");
    for (int i = 0; i < 100 && (env.read(kRegCmdStatus) & 1); i++) {
    }
    env.expect(env.last_cmd_index == uint32_t(round), "command index");
    t.sad_busy = 0;
    if (mode == 2) env.write(kRegPwrForce, 0);
    env.run(int(rng() % 4));
  }
  return env.errors() == 0;
}

// An access whose setup phase is in reset waits out the first cycle after
// reset, and a statistics read then takes its own wait state as well
bool test_apb_reset_release(Env& env) {
  struct Case {
    uint32_t addr;
    int waits;
    uint32_t value;
    bool error;
  };
  const Case cases[] = {
      {kRegId, 1, kIdValue, false},         {kRegStats, 2, 0, false},
      {kRegStats + 4, 2, 0, false},         {kRegPwrForce, 1, 0, false},
      {kRegStats + 8 * 50, 1, 0, true},     {0x100, 1, 0, true},
      {kRegPwrHyst0 + 8, 1, uint32_t(kHystReset), false},
  };
  for (const Case& c : cases) {
    env.reset();
    Val_csr& t = env.top();
    t.rst_n = 0;
    t.eval();
    t.psel = 1;
    t.penable = 0;
    t.pwrite = 0;
    t.paddr = c.addr;
    env.tick();
    env.tick();
    env.pwr_.reset();
    t.rst_n = 1;
    t.penable = 1;
    t.eval();
    int waits = 0;
    for (; !t.pready && waits < 5; waits++) {
      env.tick();
      t.eval();
    }
    char m[96];
    std::snprintf(m, sizeof m, "read 0x%03x at reset release: %d wait states, expected %d", c.addr, waits,
                  c.waits);
    env.expect(waits == c.waits, m);
    env.expect(t.prdata == c.value && bool(t.pslverr) == c.error, "read data at reset release");
    env.tick();
    t.psel = 0;
    t.penable = 0;
    env.run(2);
  }
  return env.errors() == 0;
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
    bool (*run)(Env&);
  };
  const Test tests[] = {
      {"reset_values", test_reset_values},   {"registers", test_registers},
      {"commands", test_commands},           {"cmd_busy_edge", test_cmd_busy_edge},
      {"irq", test_irq},
      {"stats_random", test_stats_random},   {"stats_latch", test_stats_latch},
      {"exc_random", test_exc_random},       {"exc_loss", test_exc_loss},
      {"reset_in_traffic", test_reset_in_traffic}, {"exc_back_to_back", test_exc_back_to_back},
      {"exc_burst", test_exc_burst},         {"exc_flood", test_exc_flood},
      {"power_registers", test_power_registers}, {"power_random", test_power_random},
      {"stats_gated", test_stats_gated},     {"cmd_gated", test_cmd_gated},
      {"apb_reset_release", test_apb_reset_release},
  };

  int passed = 0, failed = 0;
  Env env(seed);
  for (const Test& test : tests) {
    env.begin_test();
    bool ok = test.run(env);
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", test.name);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
