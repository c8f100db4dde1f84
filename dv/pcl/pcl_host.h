// Host procedures of al_pcl for prefixes and exact flows
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <utility>
#include <vector>

#include "pcl_model.h"

namespace pcl {

// One command as the host issues it: staging registers, then CMD
struct Command {
  uint8_t code = 0;
  Key key;
  uint32_t loc = 0;
  uint32_t data = 0;
  bool addr_sel = false;
};

class Host {
 public:
  Host() { reset(); }

  // Level 0 empty, every node free, no prefixes and no flows, as after CLEAR or reset
  void reset();

  // Prefixes
  static int level_of(int len) { return len <= 8 ? 0 : (len - 8 + 3) / 4; }
  bool add_prefix(uint32_t addr, int len, uint16_t rule, std::vector<Command>* out);
  bool delete_prefix(uint32_t addr, int len, std::vector<Command>* out);
  const std::map<std::pair<uint32_t, int>, uint16_t>& prefixes() const { return prefixes_; }
  size_t free_nodes(int level) const { return free_[size_t(level)].size(); }
  uint32_t trie_entry(int level, int index) const;  // shadow in DATA layout

  // Exact flows
  enum Plan { kPlanInserted, kPlanUpdated, kPlanWalk, kPlanFull };
  Plan insert_flow(const Key& key, uint16_t rule, std::vector<Command>* out);
  bool delete_flow(const Key& key, std::vector<Command>* out);
  bool move_flow(const Key& key, std::vector<Command>* out);
  void write_entry(int bank, int way, int row, const Key& key, uint16_t rule, bool valid, std::vector<Command>* out);
  const ExactEntry& exact(int slot) const { return exact_[size_t(slot)]; }
  int find_flow(const Key& key) const;
  int deepest_walk = 0;

 private:
  struct TrieEntry {
    bool child_valid = false;
    uint8_t child = 0;
    int owner = -1;  // length of the prefix whose rule it holds
    uint16_t rule = 0;
  };
  TrieEntry& entry(int level, int node, int index);
  uint32_t word(const TrieEntry& e) const;
  void twrite(int level, int node, int index, std::vector<Command>* out);
  void xwrite(int slot, const Key& key, uint16_t rule, bool valid, std::vector<Command>* out);
  bool walk(const Key& key, uint16_t rule, std::vector<Command>* out);

  std::array<TrieEntry, 256> level0_;
  std::vector<TrieEntry> nodes_;  // levels 1 to 6, node by node
  std::array<std::deque<int>, kLevels> free_;
  std::map<std::pair<uint32_t, int>, uint16_t> prefixes_;
  std::array<ExactEntry, kEntries> exact_;
};

}  // namespace pcl
