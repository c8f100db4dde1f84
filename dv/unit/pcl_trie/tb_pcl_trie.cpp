// al_pcl_trie unit testbench, expected values from its own entry-level trie and prefix list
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
#include <utility>
#include <vector>

#include "Val_pcl_trie.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;

constexpr int kLat = 22;
constexpr int kKeyGap = 3;
constexpr int kRetLimit = 32;
constexpr int kIdleLimit = 2 * kLat;
constexpr int kFullNodes = 256;
constexpr int kSmallNodes = 4;
constexpr int kLevels = 7;
constexpr int kLastLevel = 6;
constexpr int kLevel0Entries = 256;
constexpr int kKeyBits = 105;
constexpr int kKeySrcLsb = 73;
constexpr int kKeyDstLsb = 41;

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
constexpr uint32_t kChildValid = 1u << 19;
constexpr int kChildLsb = 11;
constexpr uint32_t kRuleValid = 1u << 10;
constexpr uint32_t kRuleMask = 1023;
constexpr uint32_t kEntryMask = (1u << 20) - 1;

const u128 kKeyMask = (u128(1) << kKeyBits) - 1;

template <typename W>
void put_wide(W& wide, u128 v, int words) {
  for (int i = 0; i < words; ++i) wide[i] = uint32_t(v >> (32 * i));
}

int nibble(uint32_t addr, int level) { return int((addr >> (24 - 4 * level)) & 15); }

uint32_t prefix_mask(int len) { return len == 0 ? 0 : ~0u << (32 - len); }

uint32_t entry(bool child_valid, int child, bool rule_valid, int rule) {
  return (child_valid ? kChildValid | (uint32_t(child) << kChildLsb) : 0) |
         (rule_valid ? kRuleValid | (uint32_t(rule) & kRuleMask) : 0);
}

struct Result {
  bool known = true;
  bool hit = false;
  int rule = 0;
  bool operator==(const Result& o) const { return hit == o.hit && (!hit || rule == o.rule); }
};

std::string text(const Result& r) {
  char t[32];
  if (r.hit) {
    snprintf(t, sizeof t, "rule %d", r.rule);
  } else {
    snprintf(t, sizeof t, "miss");
  }
  return t;
}

// Reference of the seven levels, entry by entry
class Trie {
 public:
  explicit Trie(int nodes) : nodes_(nodes) {
    for (int l = 0; l < kLevels; ++l) {
      words_[l].assign(size_t(size(l)), 0);
      known_[l].assign(size_t(size(l)), false);
    }
  }

  int nodes() const { return nodes_; }
  int size(int level) const { return level == 0 ? kLevel0Entries : nodes_ * 16; }
  uint32_t word(int level, int index) const { return words_[level][size_t(index)]; }
  bool known(int level, int index) const { return known_[level][size_t(index)]; }

  void write(int level, int index, uint32_t w) {
    words_[level][size_t(index)] = w & kEntryMask;
    known_[level][size_t(index)] = true;
  }

  void forget(int level, int index) { known_[level][size_t(index)] = false; }

  void forget_all() {
    for (int l = 0; l < kLevels; ++l) known_[l].assign(known_[l].size(), false);
  }

  bool node_ready(int level, int node) const {
    for (int i = 0; i < 16; ++i) {
      if (!known(level, node * 16 + i)) return false;
    }
    return true;
  }

  Result walk(uint32_t addr) const {
    Result r;
    int index = int(addr >> 24);
    for (int level = 0;; ++level) {
      if (!known(level, index)) {
        r.known = false;
        return r;
      }
      uint32_t e = word(level, index);
      if (e & kRuleValid) {
        r.hit = true;
        r.rule = int(e & kRuleMask);
      }
      if (level == kLastLevel || !(e & kChildValid)) return r;
      int child = int((e >> kChildLsb) & 255);
      if (child >= nodes_) {
        r.known = false;
        return r;
      }
      index = child * 16 + nibble(addr, level + 1);
    }
  }

 private:
  int nodes_;
  std::vector<uint32_t> words_[kLevels];
  std::vector<bool> known_[kLevels];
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

uint32_t trie_loc(int level, int index) { return (uint32_t(level) << kLocLevelLsb) | uint32_t(index); }

Slot key_slot(uint32_t addr, std::mt19937_64& rng) {
  Slot s;
  s.kind = kKey;
  // The trie must use the address picked at issue, not the key's fields
  bool destination = rng() & 1;
  u128 key = ((u128(rng()) << 64) | rng()) & kKeyMask;
  u128 field = u128(0xffffffffu) << (destination ? kKeyDstLsb : kKeySrcLsb);
  key = (key & ~field) | (u128(addr) << (destination ? kKeyDstLsb : kKeySrcLsb));
  s.key = key;
  s.addr = addr;
  s.sa = int(rng() & 255);
  s.prot = rng() & 1;
  return s;
}

Slot twrite(int level, int index, uint32_t w) {
  Slot s;
  s.kind = kTwrite;
  s.loc = trie_loc(level, index);
  s.data = w;
  return s;
}

Slot tread(int level, int index) {
  Slot s;
  s.kind = kTread;
  s.loc = trie_loc(level, index);
  return s;
}

struct KeyCheck {
  uint64_t due;
  uint32_t addr;
  Result want;
  bool has_alternatives;
  Result before;
  Result after;
};

struct RetCheck {
  uint64_t issued;
  int level;
  int index;
  bool known;
  uint32_t word;
};

struct WriteRecord {
  uint64_t issued;
  int level;
  int index;
};

class Bench {
 public:
  Bench(Val_pcl_trie* top, uint64_t seed)
      : top_(top), rng_(seed), full_(kFullNodes), small_(kSmallNodes), trie_(&full_) {}

  std::mt19937_64& rng() { return rng_; }
  Trie& trie() { return *trie_; }
  bool small() const { return trie_ == &small_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  int skipped() const { return skipped_; }
  uint64_t checked() const { return checked_; }

  bool busy() {
    top_->clk = 0;
    top_->eval();
    return top_->tri_busy;
  }

  void begin(const char* name, bool small_trie) {
    name_ = name;
    errors_ = 0;
    trie_ = small_trie ? &small_ : &full_;
    top_->use_small = small_trie;
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_++ >= 10) return;
    char message[512];
    va_list args;
    va_start(args, format);
    vsnprintf(message, sizeof message, format, args);
    va_end(args);
    std::printf("ERROR %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, message);
  }

  bool key_ready() const { return cycle_ >= last_key_ + kKeyGap; }

  // The next key must also get one of these two outcomes
  void expect_either(const Result& before, const Result& after) {
    alternatives_ = true;
    before_ = before;
    after_ = after;
  }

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
  // reached their level, so their entries become unknown.
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (const WriteRecord& w : writes_) {
      if (w.issued + kLat + 2 >= cycle_) trie_->forget(w.level, w.index);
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
      if (top_->tri_ret_valid) fail("return during reset");
      ++cycle_;
    }
    top_->rst_n = 1;
    top_->eval();
    last_key_ = 0;
    last_slot_ = cycle_;
    busy_until_ = 0;
    reset_at_ = cycle_;
  }

  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;

 private:
  void check() {
    while (!keys_.empty() && keys_.front().due == cycle_) {
      const KeyCheck& k = keys_.front();
      Result got;
      got.hit = top_->tri_hit;
      got.rule = top_->tri_rule;
      if (!got.hit && got.rule != 0) {
        fail("address %08x: rule %d without a hit", k.addr, got.rule);
      }
      if (!k.want.known) {
        ++skipped_;
      } else {
        ++checked_;
        if (!(got == k.want)) {
          fail("address %08x: want %s, got %s", k.addr, text(k.want).c_str(), text(got).c_str());
        }
      }
      if (k.has_alternatives && !(got == k.before) && !(got == k.after)) {
        fail("address %08x: got %s, neither the old %s nor the new %s of its prefixes", k.addr,
             text(got).c_str(), text(k.before).c_str(), text(k.after).c_str());
      }
      keys_.pop_front();
    }

    if (top_->tri_ret_valid) {
      if (rets_.empty()) {
        fail("tri_ret_valid without a TREAD");
      } else {
        const RetCheck& r = rets_.front();
        uint64_t latency = cycle_ - r.issued;
        latency_min_ = std::min(latency_min_, latency);
        latency_max_ = std::max(latency_max_, latency);
        uint32_t got = top_->tri_ret_entry & kEntryMask;
        if (!r.known) {
          ++skipped_;
        } else {
          ++checked_;
          if (got != r.word) {
            fail("TREAD level %d index %d: want %05x, got %05x", r.level, r.index, r.word, got);
          }
        }
        rets_.pop_front();
      }
    } else if (!rets_.empty() && cycle_ > rets_.front().issued + kRetLimit) {
      fail("no return %d cycles after the TREAD issued in cycle %llu", kRetLimit,
           (unsigned long long)rets_.front().issued);
      rets_.pop_front();
    }

    bool busy = top_->tri_busy;
    if (!busy && (cycle_ <= busy_until_ || (!rets_.empty() && !top_->tri_ret_valid))) {
      fail("tri_busy low with a slot in the unit");
    }
    if (busy && cycle_ > last_slot_ + kIdleLimit && rets_.empty() && cycle_ > reset_at_ + 2) {
      if (!busy_stuck_reported_) fail("tri_busy high %d cycles after the last slot", kIdleLimit);
      busy_stuck_reported_ = true;
    }
  }

  void issue(const Slot& s) {
    Trie& t = *trie_;
    int level = int((s.loc >> kLocLevelLsb) & 7);
    int index = int(s.loc & 0xfff);
    switch (s.kind) {
      case kKey: {
        KeyCheck k{};
        k.due = cycle_ + kLat;
        k.addr = s.addr;
        k.want = t.walk(s.addr);
        k.has_alternatives = alternatives_;
        k.before = before_;
        k.after = after_;
        alternatives_ = false;
        keys_.push_back(k);
        last_key_ = cycle_;
        break;
      }
      case kTread:
        rets_.push_back({cycle_, level, index, t.known(level, index), t.word(level, index)});
        break;
      case kTwrite:
        t.write(level, index, uint32_t(s.data));
        writes_.push_back({cycle_, level, index});
        break;
      default:
        break;
    }
    while (!writes_.empty() && writes_.front().issued + 4 * kLat < cycle_) writes_.pop_front();
    if (s.kind == kKey || s.kind == kTread || s.kind == kTwrite) busy_until_ = cycle_ + 1;
    if (s.kind != kNone) last_slot_ = cycle_;
  }

  Val_pcl_trie* top_;
  std::mt19937_64 rng_;
  Trie full_;
  Trie small_;
  Trie* trie_;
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
  bool alternatives_ = false;
  Result before_;
  Result after_;
  std::deque<KeyCheck> keys_;
  std::deque<RetCheck> rets_;
  std::deque<WriteRecord> writes_;
};

int pick(std::mt19937_64& rng, int n) { return int(rng() % uint64_t(n)); }

bool chance(std::mt19937_64& rng, double p) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p;
}

// Slots the trie must ignore, with payloads that look like trie writes
Slot foreign_slot(Bench& b) {
  static const int kinds[] = {kXprobe, kXread, kXwrite, kXclear, kRread, kRwrite, kDefault, kAddrSel};
  auto& rng = b.rng();
  Slot s;
  s.kind = kinds[pick(rng, 8)];
  s.key = ((u128(rng()) << 64) | rng()) & kKeyMask;
  s.addr = uint32_t(rng());
  int level = pick(rng, kLevels);
  s.loc = trie_loc(level, pick(rng, b.trie().size(level))) | (uint32_t(rng() & 3) << 15);
  s.data = ((u128(rng()) << 64) | rng()) & ((u128(1) << 116) - 1);
  return s;
}

// Random entry whose child, if any, is a node that is written whole
uint32_t random_entry(Bench& b, int level, double child_chance) {
  auto& rng = b.rng();
  Trie& t = b.trie();
  bool rule_valid = chance(rng, 0.5);
  int rule = pick(rng, 1024);
  if (level < kLastLevel && chance(rng, child_chance)) {
    for (int tries = 0; tries < 8; ++tries) {
      int node = pick(rng, t.nodes());
      if (t.node_ready(level + 1, node)) return entry(true, node, rule_valid, rule);
    }
  }
  return entry(false, 0, rule_valid, rule);
}

// Write the first count nodes of every level with random entries, deepest
// level first, then level 0
void fill_tables(Bench& b, int count, double child_chance) {
  std::vector<Slot> slots;
  for (int level = kLastLevel; level >= 1; --level) {
    for (int node = 0; node < count; ++node) {
      for (int i = 0; i < 16; ++i) {
        uint32_t w = random_entry(b, level, child_chance);
        slots.push_back(twrite(level, node * 16 + i, w));
        b.run({slots.back()});
        slots.clear();
      }
    }
  }
  for (int i = 0; i < kLevel0Entries; ++i) b.run({twrite(0, i, random_entry(b, 0, child_chance))});
}

void clear_level0(Bench& b) {
  std::vector<Slot> slots;
  for (int i = 0; i < kLevel0Entries; ++i) slots.push_back(twrite(0, i, 0));
  b.run(slots);
}

// An address that follows the written paths most of the time
uint32_t walk_address(Bench& b, const std::vector<int>& hot) {
  auto& rng = b.rng();
  Trie& t = b.trie();
  uint32_t addr = uint32_t(rng());
  int top = hot.empty() || chance(rng, 0.2) ? pick(rng, 256) : hot[size_t(pick(rng, int(hot.size())))];
  addr = (addr & 0x00ffffffu) | (uint32_t(top) << 24);
  int index = top;
  for (int level = 0; level < kLastLevel; ++level) {
    if (!t.known(level, index)) break;
    uint32_t e = t.word(level, index);
    if (!(e & kChildValid)) break;
    int node = int((e >> kChildLsb) & 255);
    if (node >= t.nodes()) break;
    int nib = pick(rng, 16);
    if (chance(rng, 0.7)) {
      for (int tries = 0; tries < 6; ++tries) {
        int candidate = pick(rng, 16);
        int at = node * 16 + candidate;
        if (t.known(level + 1, at) && (t.word(level + 1, at) & (kChildValid | kRuleValid))) {
          nib = candidate;
          break;
        }
      }
    }
    int shift = 24 - 4 * (level + 1);
    addr = (addr & ~(15u << shift)) | (uint32_t(nib) << shift);
    index = node * 16 + nib;
  }
  return addr;
}

// Tests

bool test_init(Bench& b) {
  clear_level0(b);
  std::vector<Slot> slots;
  for (int i = 0; i < 300; ++i) slots.push_back(key_slot(uint32_t(b.rng()()), b.rng()));
  for (int i = 0; i < kLevel0Entries; i += 3) slots.push_back(tread(0, i));
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

// Rules alone in level 0, a key for every top byte
bool test_level0(Bench& b) {
  auto& rng = b.rng();
  std::vector<Slot> slots;
  for (int i = 0; i < kLevel0Entries; ++i) {
    slots.push_back(twrite(0, i, entry(false, 0, chance(rng, 0.6), pick(rng, 1024))));
  }
  for (int i = 0; i < kLevel0Entries; ++i) {
    slots.push_back(key_slot((uint32_t(i) << 24) | uint32_t(rng() & 0xffffff), rng));
    slots.push_back(tread(0, i));
  }
  b.run(slots);
  b.drain();
  return b.errors() == 0;
}

struct Chain {
  uint32_t addr;
  int node[kLevels];
  int index[kLevels];
};

// One path down to level 6 through fresh nodes, each written empty first
Chain build_chain(Bench& b) {
  auto& rng = b.rng();
  Chain c;
  c.addr = uint32_t(rng());
  c.node[0] = 0;
  c.index[0] = int(c.addr >> 24);
  for (int level = 1; level < kLevels; ++level) {
    c.node[level] = pick(rng, b.trie().nodes());
    c.index[level] = c.node[level] * 16 + nibble(c.addr, level);
  }
  std::vector<Slot> slots;
  for (int level = kLastLevel; level >= 1; --level) {
    for (int i = 0; i < 16; ++i) slots.push_back(twrite(level, c.node[level] * 16 + i, 0));
  }
  for (int level = kLastLevel - 1; level >= 0; --level) {
    slots.push_back(twrite(level, c.index[level], entry(true, c.node[level + 1], false, 0)));
  }
  b.run(slots);
  return c;
}

uint32_t with_nibble(uint32_t addr, int level, int nib) {
  int shift = 24 - 4 * level;
  return (addr & ~(15u << shift)) | (uint32_t(nib) << shift);
}

// Every pattern of rules along one path, with keys leaving it at every level
bool test_deepest(Bench& b) {
  auto& rng = b.rng();
  for (int round = 0; round < 2; ++round) {
    Chain c = build_chain(b);
    for (int pattern = 0; pattern < 128; ++pattern) {
      std::vector<Slot> slots;
      for (int level = 0; level < kLevels; ++level) {
        bool rule_valid = (pattern >> level) & 1;
        int rule = (pattern * 8 + level + round * 512) & 1023;
        bool child = level < kLastLevel;
        slots.push_back(twrite(level, c.index[level],
                               entry(child, child ? c.node[level + 1] : 0, rule_valid, rule)));
        if (level >= 1) {
          // The neighbour holds a rule where the path does not
          int side = c.node[level] * 16 + (nibble(c.addr, level) ^ 1);
          slots.push_back(twrite(level, side, entry(false, 0, !rule_valid, 1000 + level)));
        }
      }
      slots.push_back(key_slot(c.addr, rng));
      for (int level = 1; level < kLevels; ++level) {
        int nib = nibble(c.addr, level);
        slots.push_back(key_slot(with_nibble(c.addr, level, nib ^ 1), rng));
        slots.push_back(key_slot(with_nibble(c.addr, level, nib ^ 2), rng));
      }
      slots.push_back(tread(pick(rng, kLevels), 0));
      b.run(slots);
    }
  }
  b.drain();
  return b.errors() == 0;
}

// Reads of every level next to writes of the same entry
bool test_tread(Bench& b) {
  auto& rng = b.rng();
  Trie& t = b.trie();
  std::vector<Slot> slots;
  for (int i = 0; i < 800; ++i) {
    int level = pick(rng, kLevels);
    int index = pick(rng, t.size(level));
    if (level > 0 && b.small() == false) index = pick(rng, 8 * 16);
    // Unlinked entries only, so that any content is allowed
    uint32_t w = entry(level < kLastLevel && chance(rng, 0.5), pick(rng, t.nodes()), rng() & 1,
                       pick(rng, 1024));
    if (level == 0) w &= ~kChildValid;
    if (chance(rng, 0.5)) slots.push_back(tread(level, index));
    slots.push_back(twrite(level, index, w));
    for (int g = pick(rng, 3); g > 0; --g) slots.push_back(Slot());
    slots.push_back(tread(level, index));
  }
  clear_level0(b);
  b.run(slots);
  clear_level0(b);
  b.drain();
  return b.errors() == 0;
}

// A key just before and just after a write on its path, at every level
bool test_order(Bench& b) {
  auto& rng = b.rng();
  for (int level = 0; level < kLevels; ++level) {
    for (int change = 0; change < 3; ++change) {
      for (int before = 1; before <= 3; ++before) {
        for (int after = 1; after <= 3; ++after) {
          if (before + after < kKeyGap) continue;
          Chain c = build_chain(b);
          std::vector<Slot> setup;
          for (int l = 0; l < kLevels; ++l) {
            bool child = l < kLastLevel;
            setup.push_back(twrite(l, c.index[l], entry(child, child ? c.node[l + 1] : 0,
                                                        l % 2 == 0, 10 * l + change)));
          }
          b.run(setup);
          b.idle(2);

          bool child = level < kLastLevel;
          uint32_t w;
          if (change == 0) {
            // Rule flipped and renumbered
            w = entry(child, child ? c.node[level + 1] : 0, level % 2 != 0, 500 + level);
          } else if (change == 1 && child) {
            // Path cut below this level
            w = entry(false, 0, true, 600 + level);
          } else {
            w = entry(child, child ? c.node[level + 1] : 0, true, 700 + level);
          }
          std::vector<Slot> slots;
          slots.push_back(key_slot(c.addr, rng));
          for (int g = 1; g < before; ++g) slots.push_back(tread(level, c.index[level]));
          slots.push_back(twrite(level, c.index[level], w));
          if (after == 1) {
            slots.push_back(key_slot(c.addr, rng));
            slots.push_back(tread(level, c.index[level]));
          } else {
            slots.push_back(tread(level, c.index[level]));
            for (int g = 2; g < after; ++g) slots.push_back(Slot());
            slots.push_back(key_slot(c.addr, rng));
          }
          b.run(slots);
          b.idle(1);
        }
      }
    }
  }
  b.drain();
  return b.errors() == 0;
}

// The documented host procedure for prefixes, with its own shadow and free lists
class PrefixHost {
 public:
  explicit PrefixHost(int nodes) : nodes_(nodes) {
    for (int l = 0; l < kLevels; ++l) {
      cells_[l].assign(size_t(l == 0 ? kLevel0Entries : nodes * 16), Cell());
      if (l > 0) {
        for (int n = nodes - 1; n >= 0; --n) free_[l].push_back(n);
      }
    }
  }

  static int level_of(int len) { return len <= 8 ? 0 : (len - 8 + 3) / 4; }

  using Prefixes = std::map<std::pair<int, uint32_t>, int>;
  const Prefixes& prefixes() const { return prefixes_; }

  static Result lpm(const Prefixes& list, uint32_t addr) {
    Result r;
    int best = -1;
    for (const auto& p : list) {
      int len = p.first.first;
      if (len > best && (addr & prefix_mask(len)) == p.first.second) {
        best = len;
        r.hit = true;
        r.rule = p.second;
      }
    }
    return r;
  }

  bool add(uint32_t value, int len, int rule, std::vector<Slot>& out) {
    value &= prefix_mask(len);
    int level = level_of(len);
    if (!room(value, level)) return false;
    int node = 0;
    for (int l = 0; l < level; ++l) {
      int index = path_index(value, l, node);
      Cell& c = cells_[l][size_t(index)];
      if (c.child < 0) {
        int fresh = free_[l + 1].back();
        free_[l + 1].pop_back();
        for (int i = 0; i < 16; ++i) {
          cells_[l + 1][size_t(fresh * 16 + i)] = Cell();
          emit(l + 1, fresh * 16 + i, out);
        }
        c.child = fresh;
        emit(l, index, out);
      }
      node = c.child;
    }
    prefixes_[{len, value}] = rule;
    for (int index : covered(value, len, node)) {
      Cell& c = cells_[level][size_t(index)];
      if (c.holder_len < 0 || c.holder_len <= len) {
        c.holder_len = len;
        c.holder_value = value;
        c.rule = rule;
        emit(level, index, out);
      }
    }
    return true;
  }

  void remove(uint32_t value, int len, std::vector<Slot>& out) {
    value &= prefix_mask(len);
    int level = level_of(len);
    prefixes_.erase({len, value});
    int path[kLevels];
    int node = 0;
    for (int l = 0; l < level; ++l) {
      path[l] = path_index(value, l, node);
      node = cells_[l][size_t(path[l])].child;
    }
    for (int index : covered(value, len, node)) {
      Cell& c = cells_[level][size_t(index)];
      if (c.holder_len != len || c.holder_value != value) continue;
      uint32_t rep = level == 0 ? uint32_t(index) << 24
                                : (value & prefix_mask(4 + 4 * level)) |
                                      (uint32_t(index & 15) << (24 - 4 * level));
      c.holder_len = -1;
      for (const auto& p : prefixes_) {
        int other = p.first.first;
        if (level_of(other) != level || other <= c.holder_len) continue;
        if ((rep & prefix_mask(other)) != p.first.second) continue;
        c.holder_len = other;
        c.holder_value = p.first.second;
        c.rule = p.second;
      }
      emit(level, index, out);
    }
    for (int l = level; l >= 1; --l) {
      int n = cells_[l - 1][size_t(path[l - 1])].child;
      bool empty = true;
      for (int i = 0; i < 16; ++i) {
        const Cell& c = cells_[l][size_t(n * 16 + i)];
        if (c.child >= 0 || c.holder_len >= 0) empty = false;
      }
      if (!empty) break;
      cells_[l - 1][size_t(path[l - 1])].child = -1;
      emit(l - 1, path[l - 1], out);
      free_[l].push_back(n);
    }
  }

 private:
  struct Cell {
    int child = -1;
    int holder_len = -1;
    uint32_t holder_value = 0;
    int rule = 0;
  };

  int path_index(uint32_t value, int level, int node) const {
    return level == 0 ? int(value >> 24) : node * 16 + nibble(value, level);
  }

  bool room(uint32_t value, int level) const {
    int node = 0;
    for (int l = 0; l < level; ++l) {
      const Cell& c = cells_[l][size_t(path_index(value, l, node))];
      if (c.child < 0) {
        for (int k = l + 1; k <= level; ++k) {
          if (int(free_[k].size()) < 1) return false;
        }
        return true;
      }
      node = c.child;
    }
    return true;
  }

  std::vector<int> covered(uint32_t value, int len, int node) const {
    std::vector<int> out;
    int level = level_of(len);
    if (level == 0) {
      int count = 1 << (8 - len);
      int base = int(value >> 24) & ~(count - 1);
      for (int i = 0; i < count; ++i) out.push_back(base + i);
    } else {
      int count = 1 << (8 + 4 * level - len);
      int base = nibble(value, level) & ~(count - 1);
      for (int i = 0; i < count; ++i) out.push_back(node * 16 + base + i);
    }
    return out;
  }

  void emit(int level, int index, std::vector<Slot>& out) const {
    const Cell& c = cells_[level][size_t(index)];
    out.push_back(twrite(level, index, entry(c.child >= 0, c.child, c.holder_len >= 0, c.rule)));
  }

  int nodes_;
  std::vector<Cell> cells_[kLevels];
  std::vector<int> free_[kLevels];
  Prefixes prefixes_;
};

// Prefix adds and deletes under keys at line rate; every key gets the old or
// the new answer of its own address
bool test_prefixes(Bench& b, int operations) {
  auto& rng = b.rng();
  clear_level0(b);
  b.drain();
  PrefixHost host(b.trie().nodes());
  std::vector<uint32_t> bases;
  for (int i = 0; i < 6; ++i) bases.push_back(uint32_t(rng()));
  int adds = 0;
  int deletes = 0;
  int full = 0;
  for (int op = 0; op < operations; ++op) {
    PrefixHost::Prefixes before = host.prefixes();
    std::vector<Slot> tokens;
    uint32_t value;
    int len;
    bool remove = !before.empty() && chance(rng, 0.35);
    if (remove) {
      auto it = before.begin();
      std::advance(it, pick(rng, int(before.size())));
      len = it->first.first;
      value = it->first.second;
      host.remove(value, len, tokens);
      ++deletes;
    } else {
      value = bases[size_t(pick(rng, int(bases.size())))] ^ (uint32_t(rng()) >> pick(rng, 32));
      len = 1 + pick(rng, 32);
      if (host.add(value, len, pick(rng, 1024), tokens)) {
        ++adds;
      } else {
        ++full;
      }
    }
    const PrefixHost::Prefixes& after = host.prefixes();
    auto address = [&]() {
      double p = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
      uint32_t noise = uint32_t(rng());
      if (p < 0.5) return (value & prefix_mask(len)) | (noise & ~prefix_mask(len));
      if (p < 0.8 && !after.empty()) {
        auto it = after.begin();
        std::advance(it, pick(rng, int(after.size())));
        return it->first.second | (noise & ~prefix_mask(it->first.first));
      }
      return noise;
    };
    size_t next = 0;
    int keys_after = 4;
    while (next < tokens.size() || keys_after > 0) {
      if (b.key_ready()) {
        uint32_t addr = address();
        if (next < tokens.size()) {
          b.expect_either(PrefixHost::lpm(before, addr), PrefixHost::lpm(after, addr));
        } else {
          Result r = PrefixHost::lpm(after, addr);
          b.expect_either(r, r);
          --keys_after;
        }
        b.step(key_slot(addr, rng));
      } else if (next < tokens.size()) {
        b.step(tokens[next++]);
      } else {
        b.step(Slot());
      }
    }
  }
  b.drain();
  std::printf("prefix operations: %d adds, %d deletes, %d refused for want of nodes, %zu left\n",
              adds, deletes, full, host.prefixes().size());
  return b.errors() == 0;
}

// Tokens of the other units, next to keys on written paths
bool test_foreign(Bench& b) {
  auto& rng = b.rng();
  fill_tables(b, b.small() ? b.trie().nodes() : 6, 0.7);
  std::vector<int> hot;
  for (int i = 0; i < 6; ++i) hot.push_back(pick(rng, 256));
  for (int i = 0; i < 4000; ++i) {
    if (b.key_ready() && chance(rng, 0.4)) {
      b.step(key_slot(walk_address(b, hot), rng));
    } else {
      b.step(foreign_slot(b));
    }
  }
  b.drain();
  return b.errors() == 0;
}

// Profile of tri_busy behind one slot of each kind. A key is in the unit
// until its result leaves in cycle PCL_LAT_LOOKUP.
bool test_busy(Bench& b) {
  static const int kinds[] = {kKey, kTread, kTwrite};
  static const char* const names[] = {"KEY", "TREAD", "TWRITE"};
  auto& rng = b.rng();
  clear_level0(b);
  for (int i = 0; i < 3; ++i) {
    b.idle(kIdleLimit + 4);
    Slot s;
    if (kinds[i] == kKey) s = key_slot(uint32_t(rng()), rng);
    if (kinds[i] == kTread) s = tread(0, 5);
    if (kinds[i] == kTwrite) s = twrite(0, 5, 0);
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
      b.fail("tri_busy after a lone KEY, cycles 1 to %d: %s", kLat + 8, profile.c_str());
    }
    std::printf("busy after %-6s %s\n", names[i], profile.c_str());
  }
  b.drain();
  return b.errors() == 0;
}

struct Mix {
  double key = 0.33;
  double token = 0.5;
  double write = 0.5;
  double read = 0.3;
};

void random_traffic(Bench& b, const std::vector<int>& hot, int cycles, const Mix& mix) {
  auto& rng = b.rng();
  Trie& t = b.trie();
  int span = b.small() ? t.nodes() : 12;
  for (int c = 0; c < cycles; ++c) {
    Slot s;
    if (b.key_ready() && chance(rng, mix.key)) {
      s = key_slot(walk_address(b, hot), rng);
    } else if (chance(rng, mix.token)) {
      double p = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
      int level = pick(rng, kLevels);
      int index = level == 0 ? (chance(rng, 0.7) ? hot[size_t(pick(rng, int(hot.size())))]
                                                 : pick(rng, 256))
                             : pick(rng, span) * 16 + pick(rng, 16);
      if (p < mix.write) {
        s = twrite(level, index, random_entry(b, level, 0.6));
      } else if (p < mix.write + mix.read) {
        s = tread(level, index);
      } else {
        s = foreign_slot(b);
      }
    }
    b.step(s);
  }
}

bool test_random(Bench& b, int cycles) {
  auto& rng = b.rng();
  fill_tables(b, b.small() ? b.trie().nodes() : 12, 0.8);
  std::vector<int> hot;
  for (int i = 0; i < (b.small() ? 3 : 8); ++i) hot.push_back(pick(rng, 256));
  Mix line_rate;
  line_rate.key = 1.0;
  line_rate.token = 0.9;
  Mix sparse;
  sparse.key = 0.1;
  sparse.token = 0.3;
  Mix writes;
  writes.key = 0.5;
  writes.token = 1.0;
  writes.write = 0.8;
  writes.read = 0.15;
  random_traffic(b, hot, cycles / 3, line_rate);
  random_traffic(b, hot, cycles / 3, sparse);
  random_traffic(b, hot, cycles / 3, writes);
  b.drain();
  return b.errors() == 0;
}

// Reset with keys, reads and writes in flight, and a key in the first cycle after it
bool test_reset(Bench& b) {
  auto& rng = b.rng();
  Trie& t = b.trie();
  fill_tables(b, b.small() ? t.nodes() : 12, 0.8);
  std::vector<int> hot;
  for (int i = 0; i < 4; ++i) hot.push_back(pick(rng, 256));
  for (int round = 0; round < 6; ++round) {
    Mix mix;
    mix.key = 0.6;
    mix.token = 0.9;
    random_traffic(b, hot, 200 + pick(rng, 100), mix);
    b.reset(1 + pick(rng, 3));

    // Entries whose write was cut by the reset are written empty again
    uint32_t first = walk_address(b, hot);
    std::vector<Slot> repair;
    int span = b.small() ? t.nodes() : 12;
    for (int level = 0; level < kLevels; ++level) {
      int size = level == 0 ? kLevel0Entries : span * 16;
      for (int i = 0; i < size; ++i) {
        if (!t.known(level, i)) repair.push_back(twrite(level, i, 0));
      }
    }
    b.run({key_slot(first, rng)});
    b.run(repair);
    random_traffic(b, hot, 100, mix);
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
  auto top = std::make_unique<Val_pcl_trie>(context.get());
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
      {"level0", false, test_level0},
      {"deepest", false, test_deepest},
      {"tread", false, test_tread},
      {"order", false, test_order},
      {"foreign", false, test_foreign},
      {"busy", false, test_busy},
      {"prefixes", false, [](Bench& b) { return test_prefixes(b, 1500); }},
      {"random_full", false, [](Bench& b) { return test_random(b, 240000); }},
      {"reset_full", false, test_reset},
      {"init_small", true, test_init},
      {"deepest_small", true, test_deepest},
      {"order_small", true, test_order},
      {"prefixes_small", true, [](Bench& b) { return test_prefixes(b, 800); }},
      {"random_small", true, [](Bench& b) { return test_random(b, 240000); }},
      {"reset_small", true, test_reset},
  };

  int passed = 0;
  int failed = 0;
  bool small = true;
  for (const Test& t : tests) {
    bench.begin(t.name, t.small);
    // The levels keep their contents through a reset; a change of instance
    // starts from unknown contents and an empty level 0, as after init
    bench.reset(3);
    if (t.small != small) {
      small = t.small;
      bench.trie().forget_all();
      clear_level0(bench);
    }
    uint64_t start = bench.cycle();
    bool ok = t.run(bench) && bench.errors() == 0;
    std::printf("%s %-16s %llu cycles\n", ok ? "PASS" : "FAIL", t.name,
                (unsigned long long)(bench.cycle() - start));
    (ok ? passed : failed)++;
  }
  std::printf("lookups and returns checked %llu, not decidable %d, TREAD latency %llu to %llu\n",
              (unsigned long long)bench.checked(), bench.skipped(),
              (unsigned long long)bench.latency_min_, (unsigned long long)bench.latency_max_);
  std::printf("%d passed, %d failed\n", passed, failed);
  top->final();
  return failed == 0 ? 0 : 1;
}
