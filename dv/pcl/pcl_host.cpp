// Host side of al_pcl
#include "pcl_host.h"

#include <algorithm>

namespace pcl {

namespace {

constexpr int kMaxMoves = 6;

int nibble(uint32_t addr, int level) { return level == 0 ? int(addr >> 24) : int(addr >> (24 - 4 * level)) & 15; }

void decode_slot(int slot, int* bank, int* row, int* way) {
  *way = slot % kWays;
  *row = (slot / kWays) % kRows;
  *bank = slot / (kWays * kRows);
}

}  // namespace

void Host::reset() {
  level0_.fill(TrieEntry{});
  nodes_.assign(size_t((kLevels - 1) * kNodes * 16), TrieEntry{});
  for (int level = 0; level < kLevels; level++) {
    free_[size_t(level)].clear();
    if (level > 0)
      for (int n = 0; n < kNodes; n++) free_[size_t(level)].push_back(n);
  }
  prefixes_.clear();
  exact_.fill(ExactEntry{});
}

Host::TrieEntry& Host::entry(int level, int node, int index) {
  if (level == 0) return level0_[size_t(index)];
  return nodes_[size_t(((level - 1) * kNodes + node) * 16 + index)];
}

uint32_t Host::word(const TrieEntry& e) const { return trie_word(e.owner >= 0, e.rule, e.child_valid, e.child); }

uint32_t Host::trie_entry(int level, int index) const {
  return word(const_cast<Host*>(this)->entry(level, index / 16, level == 0 ? index : index % 16));
}

void Host::twrite(int level, int node, int index, std::vector<Command>* out) {
  Command c;
  c.code = kTWrite;
  c.loc = loc_trie(level, level == 0 ? index : node * 16 + index);
  c.data = word(entry(level, node, index));
  out->push_back(c);
}

// Prefixes

bool Host::add_prefix(uint32_t addr, int len, uint16_t rule, std::vector<Command>* out) {
  addr &= prefix_mask(len);
  const int level = level_of(len);

  // Path down to the prefix's level, new nodes written empty before they are linked
  int node = 0;
  for (int l = 0; l < level; l++) {
    TrieEntry& e = entry(l, node, nibble(addr, l));
    if (!e.child_valid) {
      auto& pool = free_[size_t(l + 1)];
      if (pool.empty()) return false;
      const int fresh = pool.front();
      pool.pop_front();
      for (int i = 0; i < 16; i++) {
        entry(l + 1, fresh, i) = TrieEntry{};
        twrite(l + 1, fresh, i, out);
      }
      e.child_valid = true;
      e.child = uint8_t(fresh);
      twrite(l, node, nibble(addr, l), out);
    }
    node = e.child;
  }

  // Entries the prefix covers
  const int span = 1 << ((level == 0 ? 8 : 8 + 4 * level) - len);
  const int base = nibble(addr, level) & ~(span - 1);
  for (int i = base; i < base + span; i++) {
    TrieEntry& e = entry(level, node, i);
    if (e.owner >= 0 && e.owner > len) continue;
    e.owner = len;
    e.rule = rule;
    twrite(level, node, i, out);
  }
  prefixes_[{addr, len}] = rule;
  return true;
}

bool Host::delete_prefix(uint32_t addr, int len, std::vector<Command>* out) {
  addr &= prefix_mask(len);
  if (!prefixes_.erase({addr, len})) return false;
  const int level = level_of(len);

  int path[kLevels] = {0};
  for (int l = 0; l < level; l++) {
    const TrieEntry& e = entry(l, path[l], nibble(addr, l));
    path[l + 1] = e.child;
  }
  const int node = path[level];

  // Entries fall back to the longest remaining prefix of the level
  const int entry_len = level == 0 ? 8 : 8 + 4 * level;
  const int span = 1 << (entry_len - len);
  const int base = nibble(addr, level) & ~(span - 1);
  for (int i = base; i < base + span; i++) {
    TrieEntry& e = entry(level, node, i);
    if (e.owner != len) continue;
    const int shift = level == 0 ? 24 : 24 - 4 * level;
    const uint32_t entry_addr = (addr & prefix_mask(entry_len - (level == 0 ? 8 : 4))) | uint32_t(i) << shift;
    int best_len = -1;
    uint16_t best_rule = 0;
    for (const auto& [p, r] : prefixes_) {
      if (level_of(p.second) != level || p.second > entry_len) continue;
      if (((entry_addr ^ p.first) & prefix_mask(p.second)) != 0) continue;
      if (p.second > best_len) {
        best_len = p.second;
        best_rule = r;
      }
    }
    e.owner = best_len;
    e.rule = best_len >= 0 ? best_rule : 0;
    twrite(level, node, i, out);
  }

  // Unlink empty nodes bottom up; a freed node goes to the front for immediate reuse
  for (int l = level; l >= 1; l--) {
    bool empty = true;
    for (int i = 0; i < 16 && empty; i++) {
      const TrieEntry& e = entry(l, path[l], i);
      empty = e.owner < 0 && !e.child_valid;
    }
    if (!empty) break;
    TrieEntry& parent = entry(l - 1, path[l - 1], nibble(addr, l - 1));
    parent.child_valid = false;
    parent.child = 0;
    twrite(l - 1, path[l - 1], nibble(addr, l - 1), out);
    free_[size_t(l)].push_front(path[l]);
  }
  return true;
}

// Exact flows

int Host::find_flow(const Key& key) const {
  const int rows[2] = {int(hash_row(key, 0)), int(hash_row(key, 1))};
  for (int bank = 0; bank < kBanks; bank++)
    for (int way = 0; way < kWays; way++) {
      const int slot = exact_slot(bank, rows[bank], way);
      if (exact_[size_t(slot)].valid && exact_[size_t(slot)].key == key) return slot;
    }
  return -1;
}

void Host::xwrite(int slot, const Key& key, uint16_t rule, bool valid, std::vector<Command>* out) {
  int bank, row, way;
  decode_slot(slot, &bank, &row, &way);
  Command c;
  c.code = kXWrite;
  c.key = key;
  c.loc = loc_exact(bank, way, row);
  c.data = (valid ? kExactValid : 0) | (rule & 0x3ffu);
  out->push_back(c);
  exact_[size_t(slot)] = ExactEntry{valid, true, key, rule};
}

void Host::write_entry(int bank, int way, int row, const Key& key, uint16_t rule, bool valid,
                       std::vector<Command>* out) {
  xwrite(exact_slot(bank, row, way), key, rule, valid, out);
}

Host::Plan Host::insert_flow(const Key& key, uint16_t rule, std::vector<Command>* out) {
  Command c;
  c.code = kXInsert;
  c.key = key;
  c.data = rule & 0x3ffu;
  out->push_back(c);

  const int rows[2] = {int(hash_row(key, 0)), int(hash_row(key, 1))};
  bool updated = false;
  int free_slot = -1;
  for (int bank = 0; bank < kBanks; bank++)
    for (int way = 0; way < kWays; way++) {
      const int slot = exact_slot(bank, rows[bank], way);
      ExactEntry& e = exact_[size_t(slot)];
      if (e.valid && e.key == key) {
        e.rule = rule;
        updated = true;
      }
      if (!e.valid && free_slot < 0) free_slot = slot;
    }
  if (updated) return kPlanUpdated;
  if (free_slot >= 0) {
    exact_[size_t(free_slot)] = ExactEntry{true, true, key, rule};
    return kPlanInserted;
  }
  return walk(key, rule, out) ? kPlanWalk : kPlanFull;
}

// Breadth-first search for a chain of keys that each move to a free way of their other row
bool Host::walk(const Key& key, uint16_t rule, std::vector<Command>* out) {
  struct Step {
    int slot;
    int parent;
    int depth;
  };
  std::vector<Step> steps;
  std::vector<bool> seen(kEntries, false);
  const int rows[2] = {int(hash_row(key, 0)), int(hash_row(key, 1))};
  for (int bank = 0; bank < kBanks; bank++)
    for (int way = 0; way < kWays; way++) {
      const int slot = exact_slot(bank, rows[bank], way);
      steps.push_back({slot, -1, 1});
      seen[size_t(slot)] = true;
    }

  int found = -1, free_slot = -1;
  for (size_t i = 0; i < steps.size() && found < 0; i++) {
    const Step s = steps[i];
    int bank, row, way;
    decode_slot(s.slot, &bank, &row, &way);
    const Key& moving = exact_[size_t(s.slot)].key;
    const int other = 1 - bank;
    const int other_row = int(hash_row(moving, other));
    for (int w = 0; w < kWays && found < 0; w++) {
      const int target = exact_slot(other, other_row, w);
      if (!exact_[size_t(target)].valid) {
        found = int(i);
        free_slot = target;
      } else if (s.depth < kMaxMoves && !seen[size_t(target)]) {
        seen[size_t(target)] = true;
        steps.push_back({target, int(i), s.depth + 1});
      }
    }
  }
  if (found < 0) return false;

  // Performed from the end: each key is copied to its new place before its old place is reused
  std::vector<int> chain;
  for (int i = found; i >= 0; i = steps[size_t(i)].parent) chain.push_back(steps[size_t(i)].slot);
  int target = free_slot;
  for (int slot : chain) {
    const ExactEntry moving = exact_[size_t(slot)];
    xwrite(target, moving.key, moving.rule, true, out);
    target = slot;
  }
  xwrite(target, key, rule, true, out);
  deepest_walk = std::max(deepest_walk, int(chain.size()));
  return true;
}

bool Host::delete_flow(const Key& key, std::vector<Command>* out) {
  Command c;
  c.code = kXDelete;
  c.key = key;
  out->push_back(c);
  bool any = false;
  const int rows[2] = {int(hash_row(key, 0)), int(hash_row(key, 1))};
  for (int bank = 0; bank < kBanks; bank++)
    for (int way = 0; way < kWays; way++) {
      ExactEntry& e = exact_[size_t(exact_slot(bank, rows[bank], way))];
      if (e.valid && e.key == key) {
        e.valid = false;
        any = true;
      }
    }
  return any;
}

bool Host::move_flow(const Key& key, std::vector<Command>* out) {
  const int slot = find_flow(key);
  if (slot < 0) return false;
  int bank, row, way;
  decode_slot(slot, &bank, &row, &way);
  const int other = 1 - bank;
  const int other_row = int(hash_row(key, other));
  for (int w = 0; w < kWays; w++) {
    const int target = exact_slot(other, other_row, w);
    if (exact_[size_t(target)].valid) continue;
    const uint16_t rule = exact_[size_t(slot)].rule;
    xwrite(target, key, rule, true, out);
    xwrite(slot, key, rule, false, out);
    return true;
  }
  return false;
}

}  // namespace pcl
