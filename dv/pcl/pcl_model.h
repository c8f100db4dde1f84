// Transaction-level model of al_pcl
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace pcl {

// Sizes
constexpr int kBanks = 2;
constexpr int kRows = 512;
constexpr int kWays = 2;
constexpr int kEntries = kBanks * kRows * kWays;
constexpr int kLevels = 7;
constexpr int kNodes = 256;
constexpr int kRules = 1024;
constexpr int kCounters = 10;
constexpr uint64_t kMaxPacketBytes = 16383;  // PERMIT_BYTES adds at most this per packet

// Command codes
constexpr uint8_t kXInsert = 1;
constexpr uint8_t kXDelete = 2;
constexpr uint8_t kXRead = 3;
constexpr uint8_t kXWrite = 4;
constexpr uint8_t kTRead = 5;
constexpr uint8_t kTWrite = 6;
constexpr uint8_t kRRead = 7;
constexpr uint8_t kRWrite = 8;
constexpr uint8_t kClear = 9;
constexpr uint8_t kConfig = 10;

enum Result { kResNone, kResOk, kResInserted, kResUpdated, kResFull, kResDeleted, kResNotFound };
const char* result_name(Result r);
const char* command_name(uint8_t code);
// Cycles from the CMD write's access phase within which a command completes
int command_bound(uint8_t code);

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCmd = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kIrqStatus = 0x00C;
constexpr uint16_t kIrqEnable = 0x010;
constexpr uint16_t kHyst = 0x014;
constexpr uint16_t kDefaultRule = 0x018;
constexpr uint16_t kKey0 = 0x020;
constexpr uint16_t kKey1 = 0x024;
constexpr uint16_t kKey2 = 0x028;
constexpr uint16_t kKey3 = 0x02C;
constexpr uint16_t kLoc = 0x030;
constexpr uint16_t kData = 0x034;
constexpr uint16_t kCounters = 0x100;
constexpr uint16_t kCountersEnd = 0x150;  // ten 64-bit counters

constexpr uint32_t kIdValue = 0x50430100;
constexpr uint32_t kHystReset = 32;

constexpr uint32_t kStatusInit = 1u << 0;
constexpr uint32_t kStatusBusy = 1u << 1;
constexpr uint32_t kStatusDone = 1u << 2;
constexpr uint32_t kStatusClkOn = 1u << 3;
constexpr uint32_t kStatusAddrSel = 1u << 4;
constexpr int kStatusResultShift = 8;
constexpr uint32_t kStatusResult = 0xfu << kStatusResultShift;

constexpr uint32_t kCmdMask = 0x10f;
constexpr uint32_t kKey3Mask = 0x1ff;
constexpr uint32_t kLocMask = 0x01170fff;
constexpr uint32_t kRuleMask = 0x07ffffff;
// Bits 30:27 of DATA belong to no layout, so what they read back is left open
constexpr uint32_t kDataOpen = 0x78000000;
}  // namespace reg

// Counter numbers
enum Counter {
  kPermitPkts,
  kPermitBytes,
  kHitExact,
  kHitPrefix,
  kHitDefault,
  kDropMalformed,
  kDropDiscard,
  kDropDefault,
  kDropSa,
  kDropProto
};
const char* counter_name(int n);

// Rule word fields
constexpr uint32_t kRulePermit = 1u << 24;
constexpr uint32_t kRuleSaCheck = 1u << 25;
constexpr uint32_t kRuleProtoCheck = 1u << 26;
inline uint32_t rule_word(bool permit, uint8_t cls, bool sa_check = false, uint8_t sa = 0,
                          bool proto_check = false, uint8_t proto = 0) {
  return uint32_t(cls) | uint32_t(sa) << 8 | uint32_t(proto) << 16 | (permit ? kRulePermit : 0) |
         (sa_check ? kRuleSaCheck : 0) | (proto_check ? kRuleProtoCheck : 0);
}

// Trie entry fields in DATA
constexpr uint32_t kTrieRuleValid = 1u << 15;
constexpr uint32_t kTrieChildValid = 1u << 31;
constexpr uint32_t kTrieMask = 0x80ff83ff;
inline uint32_t trie_word(bool rule_valid, uint16_t rule, bool child_valid, uint8_t child) {
  return (rule & 0x3ffu) | (rule_valid ? kTrieRuleValid : 0) | uint32_t(child) << 16 |
         (child_valid ? kTrieChildValid : 0);
}

// Exact entry fields in DATA
constexpr uint32_t kExactValid = 1u << 31;

// LOC fields
inline uint32_t loc_exact(int bank, int way, int row) {
  return uint32_t(row & 0xfff) | uint32_t(way & 1) << 20 | uint32_t(bank & 1) << 24;
}
inline uint32_t loc_trie(int level, int index) { return uint32_t(index & 0xfff) | uint32_t(level & 7) << 16; }
inline uint32_t loc_index(uint32_t loc) { return loc & 0xfff; }
inline int loc_level(uint32_t loc) { return int(loc >> 16) & 7; }
inline int loc_way(uint32_t loc) { return int(loc >> 20) & 1; }
inline int loc_bank(uint32_t loc) { return int(loc >> 24) & 1; }

// The 105-bit key
struct Key {
  uint32_t src = 0;
  uint32_t dst = 0;
  uint8_t proto = 0;
  uint16_t sport = 0;
  uint16_t dport = 0;
  bool frag = false;

  unsigned __int128 bits() const;
  std::array<uint32_t, 4> regs() const;  // KEY0 to KEY3
  static Key from_regs(const std::array<uint32_t, 4>& r);
  bool operator<(const Key& o) const { return bits() < o.bits(); }
  bool operator==(const Key& o) const { return bits() == o.bits(); }
  bool operator!=(const Key& o) const { return !(*this == o); }
  std::string str() const;
};

unsigned hash_row(const Key& key, int bank);

// Parse of one packet
struct Parse {
  bool malformed = true;
  Key key;
  int need = 0;  // bytes the key needs
};
Parse parse(const std::vector<uint8_t>& bytes);

// Outcome of one looked-up packet
enum Hit { kHitNone, kFromExact, kFromPrefix, kFromDefault };
enum Reason { kForward, kDiscard, kDefaultDiscard, kSaMismatch, kProtoMismatch, kMalformed };
struct Verdict {
  bool permit = false;
  uint8_t cls = 0;
  Hit hit = kHitNone;
  Reason reason = kMalformed;
  uint16_t rule = 0;
  bool rule_known = true;
  std::string str() const;
  bool operator==(const Verdict& o) const { return permit == o.permit && cls == o.cls && hit == o.hit && reason == o.reason; }
};
Verdict apply_rule(uint32_t word, Hit hit, const Key& key, uint8_t sa, bool prot);

// Exact table: entry array by bank, row and way, and the flows by whole key
struct ExactEntry {
  bool valid = false;
  bool known = false;  // key and rule as last written
  Key key;
  uint16_t rule = 0;
};
inline int exact_slot(int bank, int row, int way) { return (bank * kRows + row) * kWays + way; }

class ExactTable {
 public:
  const ExactEntry& at(int slot) const { return entries_[size_t(slot)]; }
  void set(int slot, const ExactEntry& e);
  void clear();  // every entry invalid, fields unknown
  // First slot in lookup order that holds the key at one of its own rows, or -1
  int find(const Key& key) const;
  size_t flows() const { return flows_.size(); }

 private:
  std::array<ExactEntry, kEntries> entries_{};
  std::map<Key, std::vector<int>> flows_;  // valid slots by key
};

// Prefixes as a plain list
struct Prefix {
  uint32_t addr = 0;
  int len = 0;
  uint16_t rule = 0;
};
uint32_t prefix_mask(int len);

class PrefixList {
 public:
  void add(uint32_t addr, int len, uint16_t rule);
  bool remove(uint32_t addr, int len);
  void clear() { list_.clear(); }
  // Longest prefix that holds the address, or nullptr
  const Prefix* match(uint32_t addr) const;
  const std::vector<Prefix>& list() const { return list_; }

 private:
  std::vector<Prefix> list_;
};

struct RuleTable {
  std::array<uint32_t, kRules> word{};
  std::array<bool, kRules> known{};
};

// The policy a key is classified against
struct Policy {
  std::shared_ptr<const ExactTable> exact;
  std::shared_ptr<const PrefixList> prefixes;
  std::shared_ptr<const RuleTable> rules;
  uint32_t default_rule = 0;
  bool addr_sel = false;
  Verdict classify(const Key& key, uint8_t sa, bool prot) const;
};

// Register model answer; care marks the bits the model can predict
struct Response {
  uint32_t data = 0;
  uint32_t care = 0xffffffffu;
  bool slverr = false;
  bool slverr_either = false;
};

// Commands seen at the CMD register and the groups a host operation makes
struct CommandRecord {
  uint8_t code = 0;
  uint64_t access = 0;
  uint64_t done_by = 0;  // BUSY is 0 from this cycle on
  int group = 0;
};
struct Group {
  int first = 0;
  int last = -1;
  bool closed = false;
  bool atomic = true;
};

class Model {
 public:
  Model();

  // Reset
  void reset();                   // rst_n falls
  void release(uint64_t cycle);   // first cycle after the internal reset
  uint64_t released() const { return released_; }
  bool init_known_done(uint64_t cycle) const;
  uint64_t init_one_until() const { return init_one_until_; }

  // APB: expect before the access, commit after it with what the design answered
  Response expect_read(uint64_t setup, uint16_t addr) const;
  void observe_read(uint64_t setup, uint16_t addr, uint32_t data);
  Response expect_write(uint64_t setup, uint16_t addr, uint32_t data) const;
  void commit_write(uint64_t setup, uint16_t addr, uint32_t data, bool slverr);

  // State of the running command
  bool running() const { return running_; }
  bool uncertain(uint64_t setup) const { return running_ && setup < done_by_ && setup > access_ + 1; }
  bool completed_by(uint64_t cycle) const { return !running_ || cycle >= done_by_; }
  uint64_t done_by() const { return done_by_; }
  uint64_t access() const { return access_; }
  uint8_t code() const { return code_; }
  Result result() const { return result_; }
  void finish_if_done(uint64_t cycle);

  // irq as the model knows it; false in known when it cannot say
  bool irq(uint64_t cycle, bool* known) const;

  // Groups and versions
  void open_group();
  void close_group();
  bool group_open() const { return open_ >= 0; }
  const std::vector<CommandRecord>& commands() const { return commands_; }
  const std::vector<Group>& groups() const { return groups_; }
  int versions() const { return int(groups_.size()) + 1; }
  bool has_version(int v) const { return snapshots_.count(v) != 0; }
  const Policy& version(int v) const { return snapshots_.at(v); }
  bool version_atomic(int v) const { return v == 0 || groups_[size_t(v - 1)].atomic; }
  // Versions a packet may see: [lowest, highest]; false while a group it may see is open
  bool window(uint64_t first_beat, uint64_t key_beat, int* low, int* high) const;
  int lowest(uint64_t first_beat) const;  // versions every packet from this cycle on has passed
  void prune(int below);
  uint64_t epoch() const { return epoch_; }

  // Plain prefix list, changed by the host at the end of its group
  void add_prefix(uint32_t addr, int len, uint16_t rule);
  void remove_prefix(uint32_t addr, int len);
  const PrefixList& prefixes() const { return *prefixes_; }

  // Current state
  Policy policy() const;
  const ExactTable& exact() const { return *exact_; }
  const RuleTable& rules() const { return *rules_; }
  uint32_t trie(int level, int index, uint32_t* care) const;
  uint32_t default_rule() const { return default_rule_; }
  bool addr_sel() const { return addr_sel_; }
  uint32_t hyst() const { return hyst_; }

  // Counters: bounds on what the design may hold
  std::array<uint64_t, kCounters> count_low{};
  std::array<uint64_t, kCounters> count_high{};
  void count(const std::vector<Verdict>& possible, bool forwarded, uint64_t bytes);
  void count_malformed();

 private:
  void start(uint64_t setup, uint32_t cmd);
  bool refused(uint32_t cmd) const;
  void apply_exact(int slot, const ExactEntry& e);
  void clear_tables();

  template <typename T>
  T& own(std::shared_ptr<const T>& p) {
    if (p.use_count() > 1) p = std::make_shared<T>(*p);
    return const_cast<T&>(*p);
  }

  // Tables
  std::shared_ptr<const ExactTable> exact_;
  std::shared_ptr<const PrefixList> prefixes_;
  std::shared_ptr<const RuleTable> rules_;
  std::vector<uint32_t> trie_data_;
  std::vector<uint32_t> trie_care_;
  uint32_t default_rule_ = 0;
  bool addr_sel_ = false;

  // Registers
  uint32_t cmd_ = 0;
  std::array<uint32_t, 4> key_{};
  uint32_t loc_ = 0;
  uint32_t data_ = 0;
  uint32_t key_care_[4] = {~0u, ~0u, ~0u, ~0u};
  uint32_t data_care_ = ~0u;
  uint32_t irq_enable_ = 0;
  uint32_t hyst_ = reg::kHystReset;
  int irq_done_ = 0;  // 0, 1, or -1 while unknown
  bool w1c_pending_ = false;
  bool done_ = false;
  bool any_done_ = false;

  // Running command
  bool running_ = false;
  uint8_t code_ = 0;
  uint64_t access_ = 0;
  uint64_t done_by_ = 0;
  Result result_ = kResNone;
  bool writes_key_ = false;
  bool writes_data_ = false;
  uint64_t irq_change_ = 0;

  // Initialization
  uint64_t released_ = 0;
  uint64_t init_one_until_ = 0;  // INIT seen 1 up to here
  uint64_t init_zero_from_ = ~0ull;

  // Order
  std::vector<CommandRecord> commands_;
  std::vector<Group> groups_;
  std::map<int, Policy> snapshots_;
  int open_ = -1;
  uint64_t epoch_ = 0;
};

}  // namespace pcl
