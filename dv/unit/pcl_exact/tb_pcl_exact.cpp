// al_pcl_exact unit testbench, expected values from its own table reference
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_pcl_exact.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;

constexpr int kLat = 22;
constexpr int kKeyGap = 3;
constexpr int kRetLimit = 32;
constexpr int kIdleLimit = 2 * kLat;
constexpr int kFullRows = 512;
constexpr int kSmallRows = 4;
constexpr int kKeyBits = 105;
constexpr int kRuleMask = 1023;

enum Kind {
  kNone = 0,
  kKey,
  kXprobe,
  kXread,
  kXwrite,
  kXclear,
  kTread,
  kTwrite,
  kRread,
  kRwrite,
  kDefault,
  kAddrSel,
};

constexpr int kLocLevelLsb = 12;
constexpr int kLocWay = 15;
constexpr int kLocBank = 16;
constexpr int kEntryValid = 115;
constexpr int kEntryKeyLsb = 10;
constexpr unsigned kPoly0 = 0x011;
constexpr unsigned kPoly1 = 0x059;

const u128 kKeyMask = (u128(1) << kKeyBits) - 1;

// Row hash exactly as written in the interface document
unsigned pcl_hash(const uint64_t key[2], unsigned poly) {
  unsigned rem = 0;
  for (int i = 104; i >= 0; i--) {
    unsigned bit = (key[i / 64] >> (i % 64)) & 1;
    rem = (rem << 1) | bit;
    if (rem & 0x200) rem ^= 0x200 | poly;
  }
  return rem;
}

unsigned hash_row(u128 key, int bank) {
  uint64_t words[2] = {uint64_t(key), uint64_t(key >> 64)};
  return pcl_hash(words, bank ? kPoly1 : kPoly0);
}

std::string hex(u128 v) {
  char text[48];
  snprintf(text, sizeof text, "%011llx_%016llx", (unsigned long long)(v >> 64),
           (unsigned long long)v);
  return text;
}

template <typename W>
void put_wide(W& wide, u128 v, int words) {
  for (int i = 0; i < words; ++i) wide[i] = uint32_t(v >> (32 * i));
}

template <typename W>
u128 get_wide(const W& wide, int words) {
  u128 v = 0;
  for (int i = words - 1; i >= 0; --i) v = (v << 32) | wide[i];
  return v;
}

struct Entry {
  bool valid = false;
  u128 key = 0;
  int rule = 0;
  bool valid_known = false;
  bool fields_known = false;
};

u128 entry_word(bool valid, u128 key, int rule) {
  return (u128(valid) << kEntryValid) | ((key & kKeyMask) << kEntryKeyLsb) | u128(rule & kRuleMask);
}

uint32_t exact_loc(int bank, int row, int way) {
  return (uint32_t(bank) << kLocBank) | (uint32_t(way) << kLocWay) | uint32_t(row);
}

// Reference of one table: two banks of rows of two ways
class Table {
 public:
  explicit Table(int rows) : rows_(rows), cells_(size_t(4 * rows)) {}

  int rows() const { return rows_; }
  int row(u128 key, int bank) const { return int(hash_row(key, bank) & unsigned(rows_ - 1)); }
  Entry& at(int bank, int row, int way) { return cells_[size_t((bank * rows_ + row) * 2 + way)]; }
  Entry& slot(u128 key, int index) { return at(index >> 1, row(key, index >> 1), index & 1); }

  struct Lookup {
    bool known = true;
    bool hit = false;
    int rule = 0;
  };

  Lookup lookup(u128 key) {
    Lookup result;
    for (int i = 0; i < 4; ++i) {
      const Entry& e = slot(key, i);
      if (!e.valid_known || (e.valid && !e.fields_known)) {
        result.known = false;
        return result;
      }
      if (e.valid && e.key == key) {
        result.hit = true;
        result.rule = e.rule;
        return result;
      }
    }
    return result;
  }

  struct Probe {
    bool known = true;
    unsigned match = 0;
    unsigned free = 0;
    int row0 = 0;
    int row1 = 0;
  };

  Probe probe(u128 key) {
    Probe p;
    p.row0 = row(key, 0);
    p.row1 = row(key, 1);
    for (int i = 0; i < 4; ++i) {
      const Entry& e = slot(key, i);
      if (!e.valid_known || (e.valid && !e.fields_known)) p.known = false;
      if (e.valid && e.key == key) p.match |= 1u << i;
      if (!e.valid) p.free |= 1u << i;
    }
    return p;
  }

  void forget_all() {
    for (auto& e : cells_) e = Entry();
  }

 private:
  int rows_;
  std::vector<Entry> cells_;
};

struct Slot {
  int kind = kNone;
  u128 key = 0;
  uint32_t addr = 0;
  int sa = 0;
  bool prot = false;
  uint32_t loc = 0;
  u128 data = 0;
};

Slot key_slot(u128 key) {
  Slot s;
  s.kind = kKey;
  s.key = key & kKeyMask;
  s.addr = uint32_t(key >> 73);
  return s;
}

Slot probe_slot(u128 key) {
  Slot s;
  s.kind = kXprobe;
  s.key = key & kKeyMask;
  s.data = entry_word(false, key, 0);
  return s;
}

Slot read_slot(int bank, int row, int way) {
  Slot s;
  s.kind = kXread;
  s.loc = exact_loc(bank, row, way);
  return s;
}

Slot write_slot(int bank, int row, int way, bool valid, u128 key, int rule) {
  Slot s;
  s.kind = kXwrite;
  s.loc = exact_loc(bank, row, way);
  s.data = entry_word(valid, key, rule);
  return s;
}

Slot clear_slot(int row) {
  Slot s;
  s.kind = kXclear;
  s.loc = uint32_t(row);
  return s;
}

struct KeyCheck {
  uint64_t due;
  u128 key;
  Table::Lookup want;
};

struct RetCheck {
  uint64_t issued;
  int kind;
  u128 key;
  Table::Probe probe;
  Entry entry;
  int bank, row, way;
};

struct WriteRecord {
  uint64_t issued;
  int bank, row, way;
};

class Bench {
 public:
  Bench(Val_pcl_exact* top, uint64_t seed)
      : top_(top), rng_(seed), full_(kFullRows), small_(kSmallRows), table_(&full_) {}

  std::mt19937_64& rng() { return rng_; }
  Table& table() { return *table_; }
  bool small() const { return table_ == &small_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  int skipped() const { return skipped_; }
  uint64_t checked() const { return checked_; }
  bool busy() {
    top_->clk = 0;
    top_->eval();
    return top_->exa_busy;
  }

  void begin(const char* name, bool small_table) {
    name_ = name;
    errors_ = 0;
    table_ = small_table ? &small_ : &full_;
    top_->use_small = small_table;
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_++ >= 10) return;
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("ERROR %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, text);
  }

  bool key_ready() const { return cycle_ >= last_key_ + kKeyGap; }

  void step(const Slot& s) {
    if (s.kind == kKey && !key_ready()) {
      std::printf("FATAL testbench issued keys %llu cycles apart\n",
                  (unsigned long long)(cycle_ - last_key_));
      std::exit(2);
    }
    top_->iss_kind = uint8_t(s.kind);
    put_wide(top_->iss_key, s.key, 4);
    top_->iss_addr = s.addr;
    top_->iss_sa = uint8_t(s.sa);
    top_->iss_prot = s.prot;
    top_->iss_loc = s.loc;
    put_wide(top_->iss_data, s.data, 4);
    top_->clk = 0;
    top_->eval();
    // Busy may follow the issue register itself
    if (s.kind != kNone) last_slot_ = cycle_;
    check();
    issue(s);
    top_->clk = 1;
    top_->contextp()->time(cycle_ + 1);
    top_->eval();
    ++cycle_;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(Slot());
  }

  // Issue slots in order, holding keys back to their spacing
  void run(const std::vector<Slot>& slots) {
    for (const Slot& s : slots) {
      while (s.kind == kKey && !key_ready()) step(Slot());
      step(s);
    }
  }

  void drain() {
    int guard = 0;
    while ((!keys_.empty() || !rets_.empty()) && guard++ < 200) step(Slot());
    idle(4);
  }

  // Reset in mid-traffic. Writes still in the pipeline may or may not have
  // reached their memory, so their entries become unknown.
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (const WriteRecord& w : writes_) {
      if (w.issued + kLat + 2 >= cycle_) {
        Table& t = *table_;
        if (w.way < 0) {
          for (int i = 0; i < 4; ++i) t.at(i >> 1, w.row, i & 1).valid_known = false;
        } else {
          t.at(w.bank, w.row, w.way).valid_known = false;
        }
      }
    }
    writes_.clear();
    keys_.clear();
    rets_.clear();
    for (int i = 0; i < cycles; ++i) {
      top_->clk = 1;
      top_->contextp()->time(cycle_ + 1);
      top_->eval();
      top_->clk = 0;
      top_->eval();
      if (top_->exa_ret_valid) fail("return during reset");
      ++cycle_;
    }
    top_->rst_n = 1;
    top_->eval();
    last_key_ = 0;
    last_slot_ = cycle_;
    busy_until_ = 0;
    reset_at_ = cycle_;
  }

 private:
  void check() {
    while (!keys_.empty() && keys_.front().due == cycle_) {
      const KeyCheck& k = keys_.front();
      if (!k.want.known) {
        ++skipped_;
      } else {
        ++checked_;
        bool hit = top_->exa_hit;
        int rule = top_->exa_rule;
        if (hit != k.want.hit || rule != (hit ? k.want.rule : 0)) {
          fail("key %s: want hit %d rule %d, got hit %d rule %d", hex(k.key).c_str(), k.want.hit,
               k.want.rule, hit, rule);
        }
      }
      keys_.pop_front();
    }

    if (top_->exa_ret_valid) {
      if (rets_.empty()) {
        fail("exa_ret_valid without a read or probe");
      } else {
        check_return(rets_.front());
        rets_.pop_front();
      }
    } else if (!rets_.empty() && cycle_ > rets_.front().issued + kRetLimit) {
      fail("no return %d cycles after the %s issued in cycle %llu", kRetLimit,
           rets_.front().kind == kXprobe ? "XPROBE" : "XREAD",
           (unsigned long long)rets_.front().issued);
      rets_.pop_front();
    }

    bool busy = top_->exa_busy;
    if (!busy && (cycle_ <= busy_until_ || (!rets_.empty() && !top_->exa_ret_valid))) {
      fail("exa_busy low with a slot in the unit");
    }
    if (busy && cycle_ > last_slot_ + kIdleLimit && rets_.empty() && cycle_ > reset_at_ + 2) {
      if (!busy_stuck_reported_) fail("exa_busy high %d cycles after the last slot", kIdleLimit);
      busy_stuck_reported_ = true;
    }
  }

  void check_return(const RetCheck& r) {
    uint64_t latency = cycle_ - r.issued;
    latency_min_ = std::min(latency_min_, latency);
    latency_max_ = std::max(latency_max_, latency);
    if (r.kind == kXprobe) {
      unsigned mask = unsigned(table_->rows() - 1);
      unsigned row0 = top_->exa_ret_row0 & mask;
      unsigned row1 = top_->exa_ret_row1 & mask;
      if (!small() && (top_->exa_ret_row0 != unsigned(r.probe.row0) ||
                       top_->exa_ret_row1 != unsigned(r.probe.row1))) {
        fail("XPROBE %s: want rows %03x %03x, got %03x %03x", hex(r.key).c_str(), r.probe.row0,
             r.probe.row1, top_->exa_ret_row0, top_->exa_ret_row1);
      } else if (row0 != unsigned(r.probe.row0) || row1 != unsigned(r.probe.row1)) {
        fail("XPROBE %s: want rows %x %x, got %x %x", hex(r.key).c_str(), r.probe.row0,
             r.probe.row1, row0, row1);
      }
      if (!r.probe.known) {
        ++skipped_;
        return;
      }
      ++checked_;
      if (top_->exa_ret_match != r.probe.match || top_->exa_ret_free != r.probe.free) {
        fail("XPROBE %s: want match %x free %x, got match %x free %x", hex(r.key).c_str(),
             r.probe.match, r.probe.free, top_->exa_ret_match, top_->exa_ret_free);
      }
      return;
    }
    u128 got = get_wide(top_->exa_ret_entry, 4) & ((u128(1) << 116) - 1);
    const Entry& e = r.entry;
    if (!e.valid_known) {
      ++skipped_;
      return;
    }
    ++checked_;
    bool valid = (got >> kEntryValid) & 1;
    if (!e.fields_known) {
      // A cleared entry keeps only its valid bit defined
      if (valid != e.valid) {
        fail("XREAD bank %d row %d way %d: want valid %d, got %d", r.bank, r.row, r.way, e.valid,
             valid);
      }
      return;
    }
    u128 want = entry_word(e.valid, e.key, e.rule);
    if (got != want) {
      fail("XREAD bank %d row %d way %d: want %s/%d valid %d, got %s/%d valid %d", r.bank, r.row,
           r.way, hex(e.key).c_str(), e.rule, e.valid, hex((got >> kEntryKeyLsb) & kKeyMask).c_str(),
           int(got & kRuleMask), valid);
    }
  }

  void issue(const Slot& s) {
    Table& t = *table_;
    int bank = (s.loc >> kLocBank) & 1;
    int way = (s.loc >> kLocWay) & 1;
    int row = int(s.loc & 0xfff);
    switch (s.kind) {
      case kKey:
        keys_.push_back({cycle_ + kLat, s.key, t.lookup(s.key)});
        last_key_ = cycle_;
        break;
      case kXprobe: {
        RetCheck r{};
        r.issued = cycle_;
        r.kind = kXprobe;
        r.key = s.key;
        r.probe = t.probe(s.key);
        rets_.push_back(r);
        break;
      }
      case kXread: {
        RetCheck r{};
        r.issued = cycle_;
        r.kind = kXread;
        r.entry = t.at(bank, row, way);
        r.bank = bank;
        r.row = row;
        r.way = way;
        rets_.push_back(r);
        break;
      }
      case kXwrite: {
        Entry& e = t.at(bank, row, way);
        e.valid = (s.data >> kEntryValid) & 1;
        e.key = (s.data >> kEntryKeyLsb) & kKeyMask;
        e.rule = int(s.data & kRuleMask);
        e.valid_known = e.fields_known = true;
        writes_.push_back({cycle_, bank, row, way});
        break;
      }
      case kXclear:
        for (int i = 0; i < 4; ++i) {
          Entry& e = t.at(i >> 1, row, i & 1);
          e.valid = false;
          e.valid_known = true;
          e.fields_known = false;
        }
        writes_.push_back({cycle_, 0, row, -1});
        break;
      default:
        break;
    }
    while (!writes_.empty() && writes_.front().issued + 4 * kLat < cycle_) writes_.pop_front();
    if (s.kind == kKey || (s.kind >= kXprobe && s.kind <= kXclear)) {
      busy_until_ = cycle_ + 1;
    }
    if (s.kind != kNone) last_slot_ = cycle_;
  }

 public:
  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;

 private:
  Val_pcl_exact* top_;
  std::mt19937_64 rng_;
  Table full_;
  Table small_;
  Table* table_;
  std::string name_;
  int errors_ = 0;
  int skipped_ = 0;
  uint64_t checked_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_key_ = 0;
  uint64_t last_slot_ = 0;
  uint64_t busy_until_ = 0;
  uint64_t reset_at_ = 0;
  bool busy_stuck_reported_ = false;
  std::deque<KeyCheck> keys_;
  std::deque<RetCheck> rets_;
  std::deque<WriteRecord> writes_;
};

u128 random_key(std::mt19937_64& rng) { return ((u128(rng()) << 64) | rng()) & kKeyMask; }

u128 flip(u128 key, int bit) { return key ^ (u128(1) << bit); }

int pick(std::mt19937_64& rng, int n) { return int(rng() % uint64_t(n)); }

bool chance(std::mt19937_64& rng, double p) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p;
}

// Slots the exact unit must ignore, with random payloads
Slot foreign_slot(std::mt19937_64& rng) {
  static const int kinds[] = {kTread, kTwrite, kRread, kRwrite, kDefault, kAddrSel};
  Slot s;
  s.kind = kinds[pick(rng, 6)];
  s.key = random_key(rng);
  s.addr = uint32_t(rng());
  s.loc = uint32_t(rng()) & 0x1ffff;
  s.data = ((u128(rng()) << 64) | rng()) & ((u128(1) << 116) - 1);
  return s;
}

// Clear every row, as the init pass does
void clear_table(Bench& b) {
  std::vector<Slot> slots;
  for (int r = 0; r < b.table().rows(); ++r) slots.push_back(clear_slot(r));
  b.run(slots);
}

// Keys that share rows, so that entries of different keys meet in one row
std::vector<u128> colliding_keys(Bench& b, int groups, int per_group) {
  auto& rng = b.rng();
  std::vector<u128> keys;
  for (int bank = 0; bank < 2; ++bank) {
    for (int g = 0; g < groups; ++g) {
      int row = b.table().row(random_key(rng), bank);
      int found = 0;
      while (found < per_group) {
        u128 k = random_key(rng);
        if (b.table().row(k, bank) != row) continue;
        keys.push_back(k);
        ++found;
      }
    }
  }
  return keys;
}

// Tests

bool test_init(Bench& b) {
  clear_table(b);
  std::vector<Slot> slots;
  auto& rng = b.rng();
  for (int i = 0; i < 200; ++i) {
    u128 k = random_key(rng);
    slots.push_back(key_slot(k));
    slots.push_back(probe_slot(k));
  }
  for (int r = 0; r < b.table().rows(); r += b.small() ? 1 : 7) {
    for (int m = 0; m < 4; ++m) slots.push_back(read_slot(m >> 1, r, m & 1));
  }
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

// Hash rows of single-bit keys, edge keys and random keys
bool test_hash(Bench& b) {
  uint64_t nine[2] = {1ull << 9, 0};
  uint64_t one[2] = {1, 0};
  if (pcl_hash(nine, kPoly0) != kPoly0 || pcl_hash(nine, kPoly1) != kPoly1 ||
      pcl_hash(one, kPoly0) != 1) {
    b.fail("reference hash disagrees with x^9 mod g");
  }
  std::vector<Slot> slots;
  slots.push_back(probe_slot(0));
  slots.push_back(probe_slot(kKeyMask));
  for (int bit = 0; bit < kKeyBits; ++bit) slots.push_back(probe_slot(u128(1) << bit));
  for (int i = 0; i < 300; ++i) slots.push_back(probe_slot(random_key(b.rng())));
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

// Every subset of the four entries holding one key, each with its own rule
bool test_priority(Bench& b) {
  auto& rng = b.rng();
  for (int round = 0; round < 4; ++round) {
    u128 key = random_key(rng);
    u128 other = random_key(rng);
    Table& t = b.table();
    for (int subset = 0; subset < 16; ++subset) {
      std::vector<Slot> slots;
      for (int m = 0; m < 4; ++m) {
        int bank = m >> 1;
        int row = t.row(key, bank);
        bool mine = (subset >> m) & 1;
        slots.push_back(write_slot(bank, row, m & 1, mine || chance(rng, 0.5), mine ? key : other,
                                   (subset * 4 + m + round * 64) & kRuleMask));
      }
      slots.push_back(key_slot(key));
      slots.push_back(probe_slot(key));
      slots.push_back(key_slot(other));
      b.run(slots);
    }
  }
  b.drain();
  return b.errors() == 0;
}

// Keys one bit away from a stored key, placed in the stored key's rows
bool test_compare(Bench& b) {
  auto& rng = b.rng();
  Table& t = b.table();
  for (int round = 0; round < 2; ++round) {
    u128 key = random_key(rng);
    for (int bit = 0; bit < kKeyBits; ++bit) {
      u128 near = flip(key, bit);
      std::vector<Slot> slots;
      int m = pick(rng, 4);
      for (int i = 0; i < 4; ++i) {
        int bank = i >> 1;
        slots.push_back(write_slot(bank, t.row(key, bank), i & 1, i == m, near, bit));
      }
      slots.push_back(key_slot(key));
      slots.push_back(key_slot(near));
      slots.push_back(probe_slot(key));
      // The key itself, but invalid
      slots.push_back(write_slot(m >> 1, t.row(key, m >> 1), m & 1, false, key, 77));
      slots.push_back(key_slot(key));
      slots.push_back(write_slot(m >> 1, t.row(key, m >> 1), m & 1, true, key, 78));
      slots.push_back(key_slot(key));
      b.run(slots);
    }
  }
  b.drain();
  return b.errors() == 0;
}

// Entry writes and reads of every field, next to each other
bool test_read_write(Bench& b) {
  auto& rng = b.rng();
  Table& t = b.table();
  std::vector<Slot> slots;
  for (int i = 0; i < 600; ++i) {
    int bank = pick(rng, 2);
    int row = pick(rng, t.rows());
    int way = pick(rng, 2);
    int gap = pick(rng, 4);
    if (chance(rng, 0.5)) slots.push_back(read_slot(bank, row, way));
    slots.push_back(write_slot(bank, row, way, chance(rng, 0.7), random_key(rng),
                               pick(rng, 1024)));
    for (int g = 0; g < gap; ++g) slots.push_back(Slot());
    slots.push_back(read_slot(bank, row, way));
  }
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

// A key just before and just after a write, clear or probe of its own entries
bool test_order(Bench& b) {
  auto& rng = b.rng();
  Table& t = b.table();
  for (int m = 0; m < 4; ++m) {
    for (int before = 1; before <= 3; ++before) {
      for (int after = 1; after <= 3; ++after) {
        if (before + after < kKeyGap) continue;
        for (int change = 0; change < 4; ++change) {
          u128 key = random_key(rng);
          int bank = m >> 1;
          int way = m & 1;
          int row = t.row(key, bank);
          std::vector<Slot> setup;
          for (int i = 0; i < 4; ++i) {
            setup.push_back(write_slot(i >> 1, t.row(key, i >> 1), i & 1, false, key, 0));
          }
          if (change >= 2) setup.push_back(write_slot(bank, row, way, true, key, 100 + m));
          b.run(setup);
          b.idle(3);

          Slot write;
          if (change == 0) write = write_slot(bank, row, way, true, key, 200 + m);
          if (change == 1) write = write_slot(bank, row, way, true, flip(key, 3), 300 + m);
          if (change == 2) write = write_slot(bank, row, way, true, key, 400 + m);
          if (change == 3) write = clear_slot(row);

          std::vector<Slot> slots;
          slots.push_back(key_slot(key));
          for (int g = 1; g < before; ++g) slots.push_back(probe_slot(key));
          slots.push_back(write);
          slots.push_back(probe_slot(key));
          slots.push_back(read_slot(bank, row, way));
          for (int g = 3; g < after; ++g) slots.push_back(Slot());
          b.run(slots);
          if (after < 3) {
            // Key right behind the write, the probe and read pushed after it
            b.run({key_slot(key), probe_slot(key)});
          } else {
            b.run({key_slot(key)});
          }
        }
      }
    }
  }
  b.drain();
  return b.errors() == 0;
}

// Slots of the other units carry payloads that look like entries
bool test_foreign(Bench& b) {
  auto& rng = b.rng();
  Table& t = b.table();
  std::vector<u128> keys;
  for (int i = 0; i < 16; ++i) {
    u128 k = random_key(rng);
    keys.push_back(k);
    int m = pick(rng, 4);
    b.run({write_slot(m >> 1, t.row(k, m >> 1), m & 1, true, k, i)});
  }
  std::vector<Slot> slots;
  for (int i = 0; i < 3000; ++i) {
    if (chance(rng, 0.3)) {
      slots.push_back(key_slot(keys[size_t(pick(rng, 16))]));
    } else {
      Slot f = foreign_slot(rng);
      u128 k = keys[size_t(pick(rng, 16))];
      int m = pick(rng, 4);
      f.loc = exact_loc(m >> 1, t.row(k, m >> 1), m & 1);
      f.key = k;
      f.data = entry_word(true, flip(k, 0), 999);
      slots.push_back(f);
    }
  }
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

struct Mix {
  double key = 0.33;
  double token = 0.5;
  double clear = 0.01;
};

void random_traffic(Bench& b, const std::vector<u128>& pool, int cycles, const Mix& mix) {
  auto& rng = b.rng();
  Table& t = b.table();
  auto pool_key = [&]() { return pool[size_t(pick(rng, int(pool.size())))]; };
  auto some_key = [&]() {
    double p = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    if (p < 0.7) return pool_key();
    if (p < 0.85) return flip(pool_key(), pick(rng, kKeyBits));
    return random_key(rng);
  };
  for (int c = 0; c < cycles; ++c) {
    Slot s;
    if (b.key_ready() && chance(rng, mix.key)) {
      s = key_slot(some_key());
    } else if (chance(rng, mix.token)) {
      double p = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
      if (p < mix.clear) {
        s = clear_slot(pick(rng, t.rows()));
      } else if (p < 0.45) {
        u128 k = chance(rng, 0.9) ? pool_key() : flip(pool_key(), pick(rng, kKeyBits));
        int bank = pick(rng, 2);
        int row = chance(rng, 0.9) ? t.row(chance(rng, 0.9) ? k : pool_key(), bank)
                                   : pick(rng, t.rows());
        s = write_slot(bank, row, pick(rng, 2), chance(rng, 0.85), k, pick(rng, 1024));
      } else if (p < 0.65) {
        u128 k = pool_key();
        int bank = pick(rng, 2);
        s = read_slot(bank, t.row(k, bank), pick(rng, 2));
      } else if (p < 0.9) {
        s = probe_slot(some_key());
      } else {
        s = foreign_slot(rng);
      }
    }
    b.step(s);
  }
}

// Profile of exa_busy behind one slot of each kind. A key is in the unit
// until its result leaves in cycle PCL_LAT_LOOKUP.
bool test_busy(Bench& b) {
  static const int kinds[] = {kKey, kXprobe, kXread, kXwrite, kXclear};
  static const char* const names[] = {"KEY", "XPROBE", "XREAD", "XWRITE", "XCLEAR"};
  auto& rng = b.rng();
  for (int i = 0; i < 5; ++i) {
    b.idle(kIdleLimit + 4);
    Slot s;
    if (kinds[i] == kKey) s = key_slot(random_key(rng));
    if (kinds[i] == kXprobe) s = probe_slot(random_key(rng));
    if (kinds[i] == kXread) s = read_slot(0, 1, 1);
    if (kinds[i] == kXwrite) s = write_slot(0, 1, 1, false, 0, 0);
    if (kinds[i] == kXclear) s = clear_slot(1);
    b.step(s);
    std::string profile;
    int last_high = 0;
    for (int c = 1; c <= kLat + 8; ++c) {
      bool busy = b.busy();
      profile += busy ? '1' : '0';
      if (busy) last_high = c;
      b.step(Slot());
    }
    if (kinds[i] == kKey && last_high < kLat - 1) {
      b.fail("exa_busy after a lone KEY, cycles 1 to %d: %s", kLat + 8, profile.c_str());
    }
    std::printf("busy after %-6s %s\n", names[i], profile.c_str());
  }
  b.drain();
  return b.errors() == 0;
}

bool test_random(Bench& b, int cycles) {
  std::vector<u128> pool = colliding_keys(b, b.small() ? 2 : 6, b.small() ? 6 : 4);
  for (int i = 0; i < 16; ++i) pool.push_back(random_key(b.rng()));
  Mix line_rate;
  line_rate.key = 1.0;
  line_rate.token = 0.9;
  Mix sparse;
  sparse.key = 0.1;
  sparse.token = 0.3;
  Mix busy;
  busy.key = 0.5;
  busy.token = 1.0;
  busy.clear = 0.02;
  random_traffic(b, pool, cycles / 3, line_rate);
  random_traffic(b, pool, cycles / 3, sparse);
  random_traffic(b, pool, cycles / 3, busy);
  b.drain();
  return b.errors() == 0;
}

// Reset with keys, probes and reads in flight, and a key in the first cycle after it
bool test_reset(Bench& b) {
  auto& rng = b.rng();
  Table& t = b.table();
  std::vector<u128> pool;
  for (int i = 0; i < 24; ++i) pool.push_back(random_key(rng));
  for (int round = 0; round < 6; ++round) {
    Mix mix;
    mix.key = 0.6;
    mix.token = 0.9;
    random_traffic(b, pool, 200 + pick(rng, 100), mix);
    b.reset(1 + pick(rng, 3));

    // Repair entries whose write was cut by the reset
    std::vector<Slot> repair;
    for (int r = 0; r < t.rows(); ++r) {
      for (int m = 0; m < 4; ++m) {
        if (!t.at(m >> 1, r, m & 1).valid_known) repair.push_back(clear_slot(r));
      }
    }
    u128 first = pool[size_t(pick(rng, int(pool.size())))];
    if (repair.empty()) {
      b.run({key_slot(first), probe_slot(first)});
    } else {
      b.run({probe_slot(first)});
      b.run(repair);
      b.run({key_slot(first)});
    }
    random_traffic(b, pool, 100, mix);
  }
  b.drain();
  return b.errors() == 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 7;
  std::vector<char*> args;
  for (int i = 0; i < argc; ++i) {
    if (i > 0 && argv[i][0] != '+') {
      seed = std::strtoull(argv[i], nullptr, 0);
    } else {
      args.push_back(argv[i]);
    }
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(int(args.size()), args.data());
  auto top = std::make_unique<Val_pcl_exact>(context.get());
  Bench bench(top.get(), seed);

  top->rst_n = 1;
  top->clk = 0;
  top->use_small = 0;
  top->eval();

  struct Test {
    const char* name;
    bool small;
    std::function<bool(Bench&)> run;
  };
  const std::vector<Test> tests = {
      {"init", false, test_init},
      {"hash", false, test_hash},
      {"priority", false, test_priority},
      {"compare", false, test_compare},
      {"read_write", false, test_read_write},
      {"order", false, test_order},
      {"foreign", false, test_foreign},
      {"busy", false, test_busy},
      {"random_full", false, [](Bench& b) { return test_random(b, 200000); }},
      {"reset_full", false, test_reset},
      {"init_small", true, test_init},
      {"hash_small", true, test_hash},
      {"priority_small", true, test_priority},
      {"order_small", true, test_order},
      {"random_small", true, [](Bench& b) { return test_random(b, 200000); }},
      {"reset_small", true, test_reset},
  };

  int passed = 0;
  int failed = 0;
  bool small = true;
  for (const Test& t : tests) {
    bench.begin(t.name, t.small);
    // The tables keep their contents through a reset, so only a change of
    // instance needs the clear that the init pass would do
    bench.reset(3);
    if (t.small != small) {
      small = t.small;
      bench.table().forget_all();
      clear_table(bench);
    }
    uint64_t start = bench.cycle();
    bool ok = t.run(bench) && bench.errors() == 0;
    std::printf("%s %-16s %llu cycles\n", ok ? "PASS" : "FAIL", t.name,
                (unsigned long long)(bench.cycle() - start));
    (ok ? passed : failed)++;
  }
  std::printf("lookups and returns checked %llu, not decidable %d, return latency %llu to %llu\n",
              (unsigned long long)bench.checked(), bench.skipped(),
              (unsigned long long)bench.latency_min_, (unsigned long long)bench.latency_max_);
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
  return failed == 0 ? 0 : 1;
}
