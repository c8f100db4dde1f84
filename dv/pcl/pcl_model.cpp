// Transaction-level model of al_pcl
#include "pcl_model.h"

#include <algorithm>
#include <cstdio>

namespace pcl {

namespace {

constexpr int kInitBound = 1200;
constexpr uint32_t kTrieFlags = kTrieRuleValid | kTrieChildValid;
constexpr uint32_t kExactData = 0x3ffu | kExactValid;

int trie_flat(int level, int index) { return level == 0 ? index : 256 + (level - 1) * kNodes * 16 + index; }

bool is_write_command(uint8_t code) {
  return code == kXWrite || code == kTWrite || code == kRWrite || code == kConfig || code == kXInsert;
}

}  // namespace

const char* result_name(Result r) {
  switch (r) {
    case kResOk: return "OK";
    case kResInserted: return "INSERTED";
    case kResUpdated: return "UPDATED";
    case kResFull: return "FULL";
    case kResDeleted: return "DELETED";
    case kResNotFound: return "NOT_FOUND";
    default: return "none";
  }
}

const char* command_name(uint8_t code) {
  static const char* names[] = {"code 0", "XINSERT", "XDELETE", "XREAD", "XWRITE", "TREAD",
                                "TWRITE", "RREAD",   "RWRITE",  "CLEAR", "CONFIG"};
  return code <= kConfig ? names[code] : "unknown code";
}

int command_bound(uint8_t code) {
  switch (code) {
    case kXWrite:
    case kTWrite:
    case kRWrite:
    case kConfig: return 8;
    case kXRead:
    case kTRead:
    case kRRead: return 40;
    case kXInsert:
    case kXDelete: return 48;
    case kClear: return 1200;
    default: return 0;
  }
}

const char* counter_name(int n) {
  static const char* names[kCounters] = {"PERMIT_PKTS",    "PERMIT_BYTES", "HIT_EXACT",    "HIT_PREFIX",
                                         "HIT_DEFAULT",    "DROP_MALFORMED", "DROP_DISCARD", "DROP_DEFAULT",
                                         "DROP_SA",        "DROP_PROTO"};
  return n >= 0 && n < kCounters ? names[n] : "?";
}

// Key

unsigned __int128 Key::bits() const {
  unsigned __int128 v = src;
  v = (v << 32) | dst;
  v = (v << 8) | proto;
  v = (v << 16) | sport;
  v = (v << 16) | dport;
  v = (v << 1) | (frag ? 1 : 0);
  return v;
}

std::array<uint32_t, 4> Key::regs() const {
  return {src, dst, uint32_t(sport) << 16 | dport, uint32_t(proto) | (frag ? 0x100u : 0u)};
}

Key Key::from_regs(const std::array<uint32_t, 4>& r) {
  Key k;
  k.src = r[0];
  k.dst = r[1];
  k.sport = uint16_t(r[2] >> 16);
  k.dport = uint16_t(r[2]);
  k.proto = uint8_t(r[3]);
  k.frag = (r[3] >> 8) & 1;
  return k;
}

std::string Key::str() const {
  char buf[96];
  snprintf(buf, sizeof buf, "%u.%u.%u.%u > %u.%u.%u.%u proto %u ports %u %u%s", src >> 24, (src >> 16) & 255,
           (src >> 8) & 255, src & 255, dst >> 24, (dst >> 16) & 255, (dst >> 8) & 255, dst & 255, proto, sport,
           dport, frag ? " frag" : "");
  return buf;
}

unsigned hash_row(const Key& key, int bank) {
  const unsigned poly = bank ? 0x059 : 0x011;
  const unsigned __int128 v = key.bits();
  unsigned rem = 0;
  for (int i = 104; i >= 0; i--) {
    rem = (rem << 1) | unsigned((v >> i) & 1);
    if (rem & 0x200) rem ^= 0x200 | poly;
  }
  return rem;
}

// Parse

Parse parse(const std::vector<uint8_t>& b) {
  Parse p;
  if (b.empty()) return p;
  const int version = b[0] >> 4;
  const int ihl = b[0] & 15;
  if (version != 4 || ihl < 5 || b.size() < 20) return p;
  const int offset = (b[6] & 0x1f) << 8 | b[7];
  const uint8_t proto = b[9];
  const bool ports = offset == 0 && (proto == 6 || proto == 17 || proto == 132);
  p.need = ports ? 4 * ihl + 4 : 20;
  if (int(b.size()) < p.need) return p;
  auto word = [&](int at) { return uint32_t(b[size_t(at)]) << 24 | uint32_t(b[size_t(at + 1)]) << 16 | uint32_t(b[size_t(at + 2)]) << 8 | b[size_t(at + 3)]; };
  p.key.src = word(12);
  p.key.dst = word(16);
  p.key.proto = proto;
  p.key.frag = offset != 0;
  if (ports) {
    p.key.sport = uint16_t(b[size_t(4 * ihl)] << 8 | b[size_t(4 * ihl + 1)]);
    p.key.dport = uint16_t(b[size_t(4 * ihl + 2)] << 8 | b[size_t(4 * ihl + 3)]);
  }
  p.malformed = false;
  return p;
}

// Rules

std::string Verdict::str() const {
  static const char* hits[] = {"none", "exact", "prefix", "default"};
  static const char* reasons[] = {"forward", "discard", "default discard", "SA check", "protocol check", "malformed"};
  char buf[96];
  if (permit)
    snprintf(buf, sizeof buf, "forward class %u (%s rule %u)", cls, hits[hit], rule);
  else
    snprintf(buf, sizeof buf, "drop by %s (%s rule %u)", reasons[reason], hits[hit], rule);
  return buf;
}

Verdict apply_rule(uint32_t word, Hit hit, const Key& key, uint8_t sa, bool prot) {
  Verdict v;
  v.hit = hit;
  if (!(word & kRulePermit)) {
    v.reason = hit == kFromDefault ? kDefaultDiscard : kDiscard;
  } else if ((word & kRuleSaCheck) && (!prot || sa != uint8_t(word >> 8))) {
    v.reason = kSaMismatch;
  } else if ((word & kRuleProtoCheck) && key.proto != uint8_t(word >> 16)) {
    v.reason = kProtoMismatch;
  } else {
    v.permit = true;
    v.reason = kForward;
    v.cls = uint8_t(word);
  }
  return v;
}

// Exact table

void ExactTable::set(int slot, const ExactEntry& e) {
  ExactEntry& old = entries_[size_t(slot)];
  if (old.valid && old.known) {
    auto it = flows_.find(old.key);
    if (it != flows_.end()) {
      auto& v = it->second;
      v.erase(std::remove(v.begin(), v.end(), slot), v.end());
      if (v.empty()) flows_.erase(it);
    }
  }
  old = e;
  if (e.valid && e.known) flows_[e.key].push_back(slot);
}

void ExactTable::clear() {
  for (auto& e : entries_) e = ExactEntry{};
  flows_.clear();
}

int ExactTable::find(const Key& key) const {
  auto it = flows_.find(key);
  if (it == flows_.end()) return -1;
  const int row0 = int(hash_row(key, 0));
  const int row1 = int(hash_row(key, 1));
  int best = -1;
  for (int slot : it->second) {
    const int bank = slot / (kRows * kWays);
    const int row = (slot / kWays) % kRows;
    if ((bank == 0 && row == row0) || (bank == 1 && row == row1))
      if (best < 0 || slot < best) best = slot;
  }
  return best;
}

// Prefixes

uint32_t prefix_mask(int len) { return len <= 0 ? 0 : len >= 32 ? ~0u : ~0u << (32 - len); }

void PrefixList::add(uint32_t addr, int len, uint16_t rule) {
  addr &= prefix_mask(len);
  for (auto& p : list_)
    if (p.addr == addr && p.len == len) {
      p.rule = rule;
      return;
    }
  list_.push_back({addr, len, rule});
}

bool PrefixList::remove(uint32_t addr, int len) {
  addr &= prefix_mask(len);
  for (size_t i = 0; i < list_.size(); i++)
    if (list_[i].addr == addr && list_[i].len == len) {
      list_.erase(list_.begin() + long(i));
      return true;
    }
  return false;
}

const Prefix* PrefixList::match(uint32_t addr) const {
  const Prefix* best = nullptr;
  for (const auto& p : list_)
    if (((addr ^ p.addr) & prefix_mask(p.len)) == 0 && (!best || p.len > best->len)) best = &p;
  return best;
}

// Policy

Verdict Policy::classify(const Key& key, uint8_t sa, bool prot) const {
  uint32_t word = default_rule;
  Hit hit = kFromDefault;
  int index = -1;
  const int slot = exact->find(key);
  if (slot >= 0) {
    index = exact->at(slot).rule;
    hit = kFromExact;
  } else if (const Prefix* p = prefixes->match(addr_sel ? key.dst : key.src)) {
    index = p->rule;
    hit = kFromPrefix;
  }
  bool known = true;
  if (index >= 0) {
    word = rules->word[size_t(index)];
    known = rules->known[size_t(index)];
  }
  Verdict v = apply_rule(word, hit, key, sa, prot);
  v.rule = uint16_t(index < 0 ? 0 : index);
  v.rule_known = known;
  return v;
}

// Model

Model::Model()
    : exact_(std::make_shared<ExactTable>()),
      prefixes_(std::make_shared<PrefixList>()),
      rules_(std::make_shared<RuleTable>()),
      trie_data_(size_t(trie_flat(kLevels, 0)), 0),
      trie_care_(size_t(trie_flat(kLevels, 0)), 0) {
  reset();
}

Policy Model::policy() const { return Policy{exact_, prefixes_, rules_, default_rule_, addr_sel_}; }

void Model::clear_tables() {
  own(exact_).clear();
  own(prefixes_).clear();
  for (int i = 0; i < 256; i++) {
    trie_data_[size_t(i)] &= ~kTrieFlags;
    trie_care_[size_t(i)] = kTrieFlags;
  }
}

void Model::reset() {
  // A write in flight may or may not have reached its memory
  if (running_) {
    const int index = int(loc_index(loc_));
    if (code_ == kTWrite && loc_level(loc_) <= 6 && index < (loc_level(loc_) ? kNodes * 16 : 256))
      trie_care_[size_t(trie_flat(loc_level(loc_), index))] = 0;
    if (code_ == kRWrite && index < kRules) own(rules_).known[size_t(index)] = false;
  }
  clear_tables();
  default_rule_ = 0;
  addr_sel_ = false;
  cmd_ = 0;
  key_ = {};
  loc_ = 0;
  data_ = 0;
  for (auto& c : key_care_) c = ~0u;
  data_care_ = ~0u;
  irq_enable_ = 0;
  hyst_ = reg::kHystReset;
  irq_done_ = 0;
  w1c_pending_ = false;
  done_ = false;
  any_done_ = false;
  running_ = false;
  result_ = kResNone;
  irq_change_ = 0;
  released_ = ~0ull;
  init_one_until_ = 0;
  init_zero_from_ = ~0ull;
  count_low.fill(0);
  count_high.fill(0);
  commands_.clear();
  groups_.clear();
  snapshots_.clear();
  snapshots_[0] = policy();
  open_ = -1;
  epoch_++;
}

void Model::release(uint64_t cycle) {
  released_ = cycle;
  init_one_until_ = cycle;
  init_zero_from_ = ~0ull;
}

bool Model::init_known_done(uint64_t cycle) const {
  return cycle >= init_zero_from_ || cycle > released_ + kInitBound;
}

uint32_t Model::trie(int level, int index, uint32_t* care) const {
  const size_t at = size_t(trie_flat(level, index));
  if (care) *care = trie_care_[at];
  return trie_data_[at];
}

void Model::finish_if_done(uint64_t cycle) {
  if (!running_ || cycle < done_by_) return;
  running_ = false;
  done_ = true;
  any_done_ = true;
  irq_done_ = w1c_pending_ ? -1 : 1;
  w1c_pending_ = false;
  irq_change_ = done_by_;
}

bool Model::irq(uint64_t cycle, bool* known) const {
  *known = !running_ && irq_done_ >= 0 && cycle > irq_change_ + 1 && cycle >= released_;
  return irq_done_ == 1 && (irq_enable_ & 1);
}

// APB

Response Model::expect_read(uint64_t setup, uint16_t addr) const {
  Response r;
  addr &= 0xffc;
  const bool live = running_ && setup < done_by_;
  switch (addr) {
    case reg::kId: r.data = reg::kIdValue; break;
    case reg::kCmd: r.data = cmd_; break;
    case reg::kStatus: {
      uint32_t care = ~(reg::kStatusClkOn | reg::kStatusResult);
      const bool init_one = setup <= init_one_until_;
      const bool init_zero = init_known_done(setup);
      if (init_one) r.data |= reg::kStatusInit;
      else if (!init_zero) care &= ~reg::kStatusInit;
      if (live) {
        if (setup == access_ + 1) r.data |= reg::kStatusBusy;
        else care &= ~reg::kStatusBusy;
        care &= ~reg::kStatusDone;
        if (code_ == kClear) care &= ~reg::kStatusAddrSel;
      } else if (running_ || done_) {
        r.data |= reg::kStatusDone;
      }
      if (addr_sel_) r.data |= reg::kStatusAddrSel;
      r.care = care;
      break;
    }
    case reg::kIrqStatus:
      r.data = irq_done_ == 1 ? 1 : 0;
      r.care = live || irq_done_ < 0 ? ~1u : ~0u;
      break;
    case reg::kIrqEnable: r.data = irq_enable_; break;
    case reg::kHyst: r.data = hyst_; break;
    case reg::kDefaultRule:
      r.data = default_rule_;
      r.care = live && code_ == kConfig ? 0 : ~0u;
      break;
    case reg::kKey0:
    case reg::kKey1:
    case reg::kKey2:
    case reg::kKey3: {
      const int i = (addr - reg::kKey0) / 4;
      r.data = key_[size_t(i)];
      r.care = live && writes_key_ ? 0 : key_care_[i];
      break;
    }
    case reg::kLoc: r.data = loc_; break;
    case reg::kData:
      r.data = data_;
      r.care = live && writes_data_ ? 0 : data_care_ & ~reg::kDataOpen;
      break;
    default:
      if (addr >= reg::kCounters && addr < reg::kCountersEnd) {
        r.care = 0;
      } else {
        r.slverr = true;
      }
  }
  r.data &= r.care;
  return r;
}

void Model::observe_read(uint64_t setup, uint16_t addr, uint32_t data) {
  if ((addr & 0xffc) != reg::kStatus) return;
  if (data & reg::kStatusInit) init_one_until_ = std::max(init_one_until_, setup);
  else if (setup >= released_) init_zero_from_ = std::min(init_zero_from_, setup);
  if (running_ && !(data & reg::kStatusBusy) && setup > access_ && setup < done_by_) {
    done_by_ = setup;
    commands_.back().done_by = setup;
  }
  finish_if_done(setup);
}

bool Model::refused(uint32_t cmd) const {
  const uint8_t code = cmd & 0xf;
  const uint32_t index = loc_index(loc_);
  const int level = loc_level(loc_);
  switch (code) {
    case kXInsert:
    case kXDelete:
    case kClear:
    case kConfig: return false;
    case kXRead:
    case kXWrite: return index >= kRows;
    case kTRead:
    case kTWrite:
      if (level > 6 || (level == 0 && index > 255)) return true;
      return code == kTWrite && level == 6 && (data_ & kTrieChildValid);
    case kRRead:
    case kRWrite: return index >= kRules;
    default: return true;
  }
}

Response Model::expect_write(uint64_t setup, uint16_t addr, uint32_t data) const {
  Response r;
  r.care = 0;
  addr &= 0xffc;
  const bool busy_one = running_ && setup == access_ + 1;
  const bool busy_maybe = uncertain(setup);
  switch (addr) {
    case reg::kCmd: {
      const bool init_one = setup <= init_one_until_;
      const bool init_maybe = !init_one && !init_known_done(setup);
      if (refused(data) || init_one || busy_one) r.slverr = true;
      else if (init_maybe || busy_maybe) r.slverr_either = true;
      break;
    }
    case reg::kKey0:
    case reg::kKey1:
    case reg::kKey2:
    case reg::kKey3:
    case reg::kLoc:
    case reg::kData:
      if (busy_one) r.slverr = true;
      else if (busy_maybe) r.slverr_either = true;
      break;
    case reg::kIrqStatus:
    case reg::kIrqEnable:
    case reg::kHyst: break;
    default: r.slverr = true;
  }
  return r;
}

void Model::commit_write(uint64_t setup, uint16_t addr, uint32_t data, bool slverr) {
  addr &= 0xffc;
  const bool staging = addr == reg::kCmd || (addr >= reg::kKey0 && addr <= reg::kData);
  if (staging && uncertain(setup) && !slverr) {
    // Accepted, so BUSY had fallen by the setup phase
    done_by_ = setup;
    commands_.back().done_by = setup;
  }
  finish_if_done(setup);
  if (addr == reg::kCmd && !refused(data) && setup > init_one_until_ && !init_known_done(setup)) {
    if (slverr) init_one_until_ = setup;
    else init_zero_from_ = std::min(init_zero_from_, setup);
  }
  if (slverr) return;
  switch (addr) {
    case reg::kCmd: start(setup, data); break;
    case reg::kKey0:
    case reg::kKey1:
    case reg::kKey2:
    case reg::kKey3: {
      const int i = (addr - reg::kKey0) / 4;
      key_[size_t(i)] = i == 3 ? data & reg::kKey3Mask : data;
      key_care_[i] = ~0u;
      break;
    }
    case reg::kLoc: loc_ = data & reg::kLocMask; break;
    case reg::kData:
      data_ = data;
      data_care_ = ~0u;
      break;
    case reg::kIrqStatus:
      if (data & 1) {
        if (running_) w1c_pending_ = true;
        else irq_done_ = 0;
      }
      irq_change_ = setup + 1;
      break;
    case reg::kIrqEnable:
      irq_enable_ = data & 1;
      irq_change_ = setup + 1;
      break;
    case reg::kHyst: hyst_ = data & 0xff; break;
    default: break;
  }
}

void Model::apply_exact(int slot, const ExactEntry& e) { own(exact_).set(slot, e); }

void Model::start(uint64_t setup, uint32_t cmd) {
  cmd_ = cmd & reg::kCmdMask;
  code_ = uint8_t(cmd & 0xf);
  access_ = setup + 1;
  done_by_ = access_ + uint64_t(command_bound(code_)) + 1;
  running_ = true;
  done_ = false;
  w1c_pending_ = false;
  writes_key_ = code_ == kXRead;
  writes_data_ = code_ == kXRead || code_ == kTRead || code_ == kRRead;
  result_ = kResOk;

  const bool own_group = open_ < 0;
  if (own_group) open_group();
  Group& group = groups_[size_t(open_)];
  commands_.push_back({code_, access_, done_by_, open_});
  if (group.last < 0) group.first = int(commands_.size()) - 1;
  group.last = int(commands_.size()) - 1;
  group.atomic = group.atomic && group.first == group.last && (is_write_command(code_) || code_ == kXRead ||
                                                              code_ == kTRead || code_ == kRRead);

  const Key key = Key::from_regs(key_);
  const int index = int(loc_index(loc_));
  const int level = loc_level(loc_);
  switch (code_) {
    case kXInsert:
    case kXDelete: {
      const int slots[4] = {exact_slot(0, int(hash_row(key, 0)), 0), exact_slot(0, int(hash_row(key, 0)), 1),
                            exact_slot(1, int(hash_row(key, 1)), 0), exact_slot(1, int(hash_row(key, 1)), 1)};
      std::vector<int> holding;
      int free_slot = -1;
      for (int s : slots) {
        const ExactEntry& e = exact_->at(s);
        if (e.valid && e.known && e.key == key) holding.push_back(s);
        if (!e.valid && free_slot < 0) free_slot = s;
      }
      if (code_ == kXInsert) {
        const uint16_t rule = uint16_t(data_ & 0x3ff);
        if (!holding.empty()) {
          for (int s : holding) {
            ExactEntry e = exact_->at(s);
            e.rule = rule;
            apply_exact(s, e);
          }
          result_ = kResUpdated;
        } else if (free_slot >= 0) {
          apply_exact(free_slot, ExactEntry{true, true, key, rule});
          result_ = kResInserted;
        } else {
          result_ = kResFull;
        }
      } else {
        for (int s : holding) apply_exact(s, ExactEntry{});
        result_ = holding.empty() ? kResNotFound : kResDeleted;
      }
      break;
    }
    case kXRead: {
      const ExactEntry& e = exact_->at(exact_slot(loc_bank(loc_), index, loc_way(loc_)));
      key_ = e.key.regs();
      for (int i = 0; i < 4; i++) key_care_[i] = e.known ? (i == 3 ? reg::kKey3Mask : ~0u) : 0;
      data_ = (e.valid ? kExactValid : 0) | e.rule;
      data_care_ = e.known ? kExactData : kExactValid;
      break;
    }
    case kXWrite:
      apply_exact(exact_slot(loc_bank(loc_), index, loc_way(loc_)),
                  ExactEntry{(data_ & kExactValid) != 0, true, key, uint16_t(data_ & 0x3ff)});
      break;
    case kTRead: {
      const size_t at = size_t(trie_flat(level, index));
      data_ = trie_data_[at];
      data_care_ = trie_care_[at];
      break;
    }
    case kTWrite: {
      const size_t at = size_t(trie_flat(level, index));
      trie_data_[at] = data_ & kTrieMask;
      trie_care_[at] = kTrieMask;
      break;
    }
    case kRRead:
      data_ = rules_->word[size_t(index)];
      data_care_ = rules_->known[size_t(index)] ? ~0u : 0;
      break;
    case kRWrite: {
      RuleTable& rules = own(rules_);
      rules.word[size_t(index)] = data_ & reg::kRuleMask;
      rules.known[size_t(index)] = true;
      break;
    }
    case kClear:
      clear_tables();
      addr_sel_ = (cmd >> 8) & 1;
      group.atomic = false;
      break;
    case kConfig: default_rule_ = data_ & reg::kRuleMask; break;
    default: break;
  }
  if (code_ == kXDelete) group.atomic = false;
  if (own_group) close_group();
}

// Groups and versions

void Model::open_group() {
  if (open_ >= 0) return;
  groups_.push_back(Group{});
  open_ = int(groups_.size()) - 1;
}

void Model::close_group() {
  if (open_ < 0) return;
  Group& g = groups_[size_t(open_)];
  g.closed = true;
  if (g.last < 0 || g.last != g.first) g.atomic = false;
  snapshots_[open_ + 1] = policy();
  open_ = -1;
}

bool Model::window(uint64_t first_beat, uint64_t key_beat, int* low, int* high) const {
  int seen = 0;
  while (seen < int(commands_.size()) && commands_[size_t(seen)].access <= key_beat) seen++;
  int top = 0;
  if (seen > 0) {
    const int g = commands_[size_t(seen - 1)].group;
    if (!groups_[size_t(g)].closed) return false;
    top = g + 1;
  }
  *low = std::min(lowest(first_beat), top);
  *high = top;
  return true;
}

int Model::lowest(uint64_t first_beat) const {
  int low = 0;
  while (low < int(groups_.size())) {
    const Group& g = groups_[size_t(low)];
    if (!g.closed) break;
    if (g.last >= 0 && commands_[size_t(g.last)].done_by >= first_beat) break;
    low++;
  }
  return low;
}

void Model::prune(int below) {
  for (auto it = snapshots_.begin(); it != snapshots_.end() && it->first < below;) it = snapshots_.erase(it);
}

void Model::add_prefix(uint32_t addr, int len, uint16_t rule) { own(prefixes_).add(addr, len, rule); }

void Model::remove_prefix(uint32_t addr, int len) { own(prefixes_).remove(addr, len); }

// Counters

void Model::count(const std::vector<Verdict>& possible, bool forwarded, uint64_t bytes) {
  if (forwarded) {
    count_low[kPermitPkts]++;
    count_high[kPermitPkts]++;
    count_low[kPermitBytes] += std::min(bytes, kMaxPacketBytes);
    count_high[kPermitBytes] += std::min(bytes, kMaxPacketBytes);
  }
  auto counters_of = [](const Verdict& v) {
    uint32_t set = 0;
    set |= 1u << (v.hit == kFromExact ? kHitExact : v.hit == kFromPrefix ? kHitPrefix : kHitDefault);
    switch (v.reason) {
      case kDiscard: set |= 1u << kDropDiscard; break;
      case kDefaultDiscard: set |= 1u << kDropDefault; break;
      case kSaMismatch: set |= 1u << kDropSa; break;
      case kProtoMismatch: set |= 1u << kDropProto; break;
      default: break;
    }
    return set;
  };
  uint32_t all = ~0u, any = 0;
  for (const auto& v : possible) {
    all &= counters_of(v);
    any |= counters_of(v);
  }
  if (possible.empty()) all = 0;
  for (int c = kHitExact; c < kCounters; c++) {
    if (all & (1u << c)) count_low[size_t(c)]++;
    if (any & (1u << c)) count_high[size_t(c)]++;
  }
}

void Model::count_malformed() {
  count_low[kDropMalformed]++;
  count_high[kDropMalformed]++;
}

}  // namespace pcl
