// Self-test of the al_pcl model and host procedures, without the design
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "pcl_host.h"
#include "pcl_model.h"

using namespace pcl;

namespace {

int failures = 0;

void expect(bool condition, const std::string& what) {
  if (condition) return;
  failures++;
  if (failures <= 30) std::printf("  FAIL %s\n", what.c_str());
}

// Remainder by long division of the whole key, a second way to the row
unsigned long_division(const Key& key, unsigned poly) {
  unsigned __int128 v = key.bits();
  const unsigned __int128 g = (unsigned __int128)(0x200 | poly);
  for (int i = 104; i >= 9; i--)
    if ((v >> i) & 1) v ^= g << (i - 9);
  return unsigned(v);
}

Key random_key(std::mt19937_64& rng) {
  Key k;
  k.src = uint32_t(rng());
  k.dst = uint32_t(rng());
  k.proto = uint8_t(rng());
  k.sport = uint16_t(rng());
  k.dport = uint16_t(rng());
  k.frag = rng() & 1;
  return k;
}

std::vector<uint8_t> header(int ihl, uint8_t proto, int offset, size_t length) {
  std::vector<uint8_t> b(length, 0x5a);
  if (length > 0) b[0] = uint8_t(0x40 | ihl);
  if (length > 7) {
    b[6] = uint8_t(offset >> 8);
    b[7] = uint8_t(offset);
  }
  if (length > 9) b[9] = proto;
  for (size_t i = 12; i < 20 && i < length; i++) b[i] = uint8_t(i);
  return b;
}

// Drives the model's registers the way the testbench does, one cycle per access
struct Driver {
  Model& model;
  uint64_t cycle = 10;
  explicit Driver(Model& m) : model(m) {}

  // An access the spec leaves open is taken as refused
  bool write(uint16_t addr, uint32_t data) {
    model.finish_if_done(cycle);
    Response r = model.expect_write(cycle, addr, data);
    const bool refused = r.slverr || r.slverr_either;
    model.commit_write(cycle, addr, data, refused);
    cycle += 2;
    return !refused;
  }
  uint32_t read(uint16_t addr) {
    model.finish_if_done(cycle);
    Response r = model.expect_read(cycle, addr);
    model.observe_read(cycle, addr, r.data);
    cycle += 2;
    return r.data;
  }
  Result run(const Command& c) {
    auto regs = c.key.regs();
    switch (c.code) {
      case kXInsert:
      case kXDelete:
      case kXWrite:
        for (int i = 0; i < 4; i++) write(uint16_t(reg::kKey0 + 4 * i), regs[size_t(i)]);
        break;
      default: break;
    }
    write(reg::kLoc, c.loc);
    write(reg::kData, c.data);
    expect(write(reg::kCmd, c.code | (c.addr_sel ? 0x100u : 0u)), std::string("command refused: ") + command_name(c.code));
    // Complete it: a STATUS read that finds BUSY low
    model.finish_if_done(cycle + 1000);
    cycle += 1000;
    return model.result();
  }
};

void test_hash() {
  std::mt19937_64 rng(1);
  for (int i = 0; i < 5000; i++) {
    Key k = random_key(rng);
    expect(hash_row(k, 0) == long_division(k, 0x011), "hash of bank 0 by long division");
    expect(hash_row(k, 1) == long_division(k, 0x059), "hash of bank 1 by long division");
    expect(Key::from_regs(k.regs()) == k, "key through KEY0 to KEY3");
  }
  Key one;
  one.frag = true;
  expect(hash_row(one, 0) == 1 && hash_row(one, 1) == 1, "x^0 leaves 1");
  Key nine;
  nine.dport = 1 << 8;  // bit 9, x^9 = x^4 + 1 under g0
  expect(hash_row(nine, 0) == 0x011, "x^9 mod g0");
  expect(hash_row(nine, 1) == 0x059, "x^9 mod g1");
}

void test_parse() {
  auto b = header(5, 6, 0, 24);
  b[20] = 0x12, b[21] = 0x34, b[22] = 0x56, b[23] = 0x78;
  Parse p = parse(b);
  expect(!p.malformed && p.key.sport == 0x1234 && p.key.dport == 0x5678 && p.need == 24, "TCP ports at byte 20");
  expect(parse(header(5, 6, 0, 23)).malformed, "TCP ending at byte 22 is malformed");
  expect(!parse(header(5, 1, 0, 20)).malformed, "ICMP of 20 bytes");
  expect(parse(header(5, 1, 0, 19)).malformed, "19 bytes");
  expect(!parse(header(15, 1, 0, 20)).malformed, "IHL 15 without ports needs 20 bytes");
  expect(parse(header(15, 17, 0, 63)).malformed, "IHL 15 UDP of 63 bytes");
  b = header(15, 17, 0, 64);
  b[60] = 1, b[61] = 2, b[62] = 3, b[63] = 4;
  p = parse(b);
  expect(!p.malformed && p.key.sport == 0x0102 && p.key.dport == 0x0304, "IHL 15 UDP ports at byte 60");
  p = parse(header(5, 132, 1, 20));
  expect(!p.malformed && p.key.frag && p.key.sport == 0, "non-initial SCTP fragment");
  p = parse(header(5, 17, 0x2000, 24));
  expect(!p.malformed && !p.key.frag, "MF alone is a first fragment");
  expect(parse(header(4, 1, 0, 40)).malformed, "IHL 4");
  auto v6 = header(5, 1, 0, 40);
  v6[0] = 0x65;
  expect(parse(v6).malformed, "version 6");
  expect(parse(std::vector<uint8_t>{0x45}).malformed, "one byte");
}

// Walk of the raw trie as the design does it, for checking the host only
struct RawTrie {
  std::vector<uint32_t> level0 = std::vector<uint32_t>(256, 0);
  std::vector<uint32_t> nodes = std::vector<uint32_t>(6 * 256 * 16, 0);
  void apply(const Command& c) {
    const int level = loc_level(c.loc);
    const int index = int(loc_index(c.loc));
    (level == 0 ? level0[size_t(index)] : nodes[size_t((level - 1) * 4096 + index)]) = c.data;
  }
  int lookup(uint32_t addr) const {
    int rule = -1;
    uint32_t e = level0[addr >> 24];
    for (int level = 1;; level++) {
      if (e & kTrieRuleValid) rule = int(e & 0x3ff);
      if (!(e & kTrieChildValid) || level > 6) break;
      const int node = int(e >> 16) & 255;
      e = nodes[size_t((level - 1) * 4096 + node * 16 + int((addr >> (24 - 4 * level)) & 15))];
    }
    return rule;
  }
};

int plain(const PrefixList& list, uint32_t addr) {
  const Prefix* p = list.match(addr);
  return p ? p->rule : -1;
}

void test_prefixes() {
  std::mt19937_64 rng(2);
  Host host;
  RawTrie trie;
  PrefixList list;
  std::vector<Prefix> live;
  std::vector<uint32_t> probes;
  int writes = 0, shown = 0;
  for (int step = 0; step < 1500; step++) {
    const bool add = live.empty() || (live.size() < 256 && rng() % 3 != 0);
    std::vector<Command> cmds;
    PrefixList after = list;
    Prefix p;
    if (add) {
      // Clustered addresses so that prefixes share nodes and shadow each other
      const uint32_t base = uint32_t(rng() % 4) << 28 | uint32_t(rng() % 3) << 20;
      p.addr = base ^ (uint32_t(rng()) & (rng() % 2 ? 0x000fffffu : 0xffffffffu));
      p.len = int(rng() % 33);
      p.addr &= prefix_mask(p.len);
      p.rule = uint16_t(rng() % 1024);
      expect(host.add_prefix(p.addr, p.len, p.rule, &cmds), "any 256 prefixes fit");
      after.add(p.addr, p.len, p.rule);
      bool found = false;
      for (auto& q : live)
        if (q.addr == p.addr && q.len == p.len) q.rule = p.rule, found = true;
      if (!found) live.push_back(p);
    } else {
      const size_t i = size_t(rng() % live.size());
      p = live[i];
      live.erase(live.begin() + long(i));
      expect(host.delete_prefix(p.addr, p.len, &cmds), "delete of a present prefix");
      after.remove(p.addr, p.len);
    }
    // Addresses inside and around the prefix
    probes.clear();
    for (int i = 0; i < 24; i++) probes.push_back(p.addr ^ (uint32_t(rng()) & ~prefix_mask(p.len)));
    for (int i = 0; i < 8; i++) probes.push_back(uint32_t(rng()));
    for (int i = 0; i < 8; i++) probes.push_back(p.addr ^ (1u << (rng() % 32)));
    for (const auto& c : cmds) {
      trie.apply(c);
      writes++;
      for (uint32_t a : probes) {
        const int seen = trie.lookup(a);
        expect(seen == plain(list, a) || seen == plain(after, a), "every write gives the old or the new answer");
      }
    }
    list = after;
    for (uint32_t a : probes) {
      if (trie.lookup(a) != plain(list, a) && shown++ < 3)
        std::printf("  step %d %s %08x/%d rule %u: address %08x walk %d plain %d, %zu writes\n", step,
                    add ? "add" : "delete", p.addr, p.len, p.rule, a, trie.lookup(a), plain(list, a), cmds.size());
      expect(trie.lookup(a) == plain(list, a), "walk equals longest match after the change");
    }
  }
  for (int i = 0; i < 20000; i++) {
    const uint32_t a = uint32_t(rng());
    expect(trie.lookup(a) == plain(list, a), "walk equals longest match at random addresses");
  }
  std::printf("  prefixes: %zu live, %d TWRITEs, free nodes at level 6: %zu\n", live.size(), writes,
              host.free_nodes(6));
}

void test_256_prefixes() {
  // Distinct /32s in distinct level-0 entries take one node of every level each
  Host host;
  std::vector<Command> cmds;
  for (int i = 0; i < 256; i++)
    expect(host.add_prefix(uint32_t(i) << 24 | 0x00abcdefu, 32, uint16_t(i), &cmds), "256 host routes fit");
  expect(host.free_nodes(6) == 0, "every level-6 node taken");
}

void test_flows() {
  std::mt19937_64 rng(3);
  Model model;
  Driver drv(model);
  model.release(drv.cycle);
  drv.cycle += 2000;
  Host host;
  std::vector<std::pair<Key, uint16_t>> flows;
  int walks = 0, full = 0;
  for (int i = 0; i < 1024; i++) {
    Key k = random_key(rng);
    const uint16_t rule = uint16_t(rng() % 1024);
    std::vector<Command> cmds;
    Host::Plan plan = host.insert_flow(k, rule, &cmds);
    if (plan == Host::kPlanFull) {
      full++;
      continue;
    }
    model.open_group();
    for (size_t c = 0; c < cmds.size(); c++) {
      Result r = drv.run(cmds[c]);
      if (c == 0) {
        const Result want = plan == Host::kPlanInserted ? kResInserted : plan == Host::kPlanUpdated ? kResUpdated : kResFull;
        expect(r == want, "XINSERT result of the model agrees with the host shadow");
      } else {
        for (const auto& [key, r2] : flows) {
          const int slot = model.exact().find(key);
          expect(slot >= 0 && model.exact().at(slot).rule == r2, "every key stays during a move");
        }
      }
    }
    model.close_group();
    if (plan == Host::kPlanWalk) walks++;
    flows.push_back({k, rule});
  }
  expect(full == 0, "1,024 random flows fit with the walk");
  for (const auto& [key, rule] : flows) {
    const int slot = model.exact().find(key);
    expect(slot >= 0 && model.exact().at(slot).rule == rule, "every flow found");
  }
  for (int s = 0; s < kEntries; s++)
    expect(model.exact().at(s).valid == host.exact(s).valid &&
               (!host.exact(s).valid || model.exact().at(s).key == host.exact(s).key),
           "host shadow equals the model's table");
  std::printf("  flows: %zu inserted, %d walks, deepest %d moves, %d full\n", flows.size(), walks, host.deepest_walk,
              full);

  // Delete half and look again
  for (size_t i = 0; i < flows.size(); i += 2) {
    std::vector<Command> cmds;
    expect(host.delete_flow(flows[i].first, &cmds), "host delete");
    expect(drv.run(cmds[0]) == kResDeleted, "XDELETE of a present key");
    expect(model.exact().find(flows[i].first) < 0, "deleted key gone");
  }
  std::vector<Command> cmds;
  host.delete_flow(flows[0].first, &cmds);
  expect(drv.run(cmds[0]) == kResNotFound, "XDELETE of an absent key");
}

void test_registers() {
  Model model;
  Driver drv(model);
  model.release(drv.cycle);
  expect(drv.read(reg::kId) == reg::kIdValue, "ID");
  expect(drv.read(reg::kHyst) == 32, "HYST reset value");
  expect(!drv.write(reg::kCmd, kConfig), "CMD while INIT");
  drv.cycle += 1300;
  expect(!drv.write(reg::kCmd, 0), "code 0");
  expect(!drv.write(reg::kCmd, 11), "code 11");
  drv.write(reg::kLoc, loc_exact(0, 0, 512));
  expect(!drv.write(reg::kCmd, kXRead), "row 512");
  drv.write(reg::kLoc, loc_trie(0, 256));
  expect(!drv.write(reg::kCmd, kTRead), "level-0 index 256");
  drv.write(reg::kLoc, loc_trie(7, 0));
  expect(!drv.write(reg::kCmd, kTWrite), "level 7");
  drv.write(reg::kLoc, loc_trie(6, 4095));
  drv.write(reg::kData, kTrieChildValid);
  expect(!drv.write(reg::kCmd, kTWrite), "child at level 6");
  expect(drv.write(reg::kCmd, kTRead), "TREAD at level 6 with the child flag in DATA");
  expect(!drv.write(reg::kKey0, 1), "staging write in the first BUSY cycle");
  model.finish_if_done(drv.cycle + 100);
  drv.cycle += 100;
  drv.write(reg::kLoc, 1024);
  expect(!drv.write(reg::kCmd, kRWrite), "rule 1024");
  drv.write(reg::kLoc, 1023);
  drv.write(reg::kData, rule_word(true, 9));
  expect(drv.write(reg::kCmd, kRWrite), "rule 1023");
  expect(!drv.write(reg::kDefaultRule, 1), "DEFAULT_RULE is read-only");
  Response r = model.expect_read(drv.cycle, 0x01c);
  expect(r.slverr && r.data == 0, "0x01c unmapped");
  r = model.expect_read(drv.cycle, reg::kCountersEnd);
  expect(r.slverr, "past the counters");
}

void test_rules() {
  Key k;
  k.proto = 17;
  expect(apply_rule(rule_word(true, 5), kFromExact, k, 3, false).permit, "plain permit");
  expect(apply_rule(0, kFromPrefix, k, 0, false).reason == kDiscard, "prefix discard");
  expect(apply_rule(0, kFromDefault, k, 0, false).reason == kDefaultDiscard, "default discard");
  expect(apply_rule(rule_word(true, 5, true, 3), kFromExact, k, 3, false).reason == kSaMismatch, "unprotected fails SA");
  expect(apply_rule(rule_word(true, 5, true, 3), kFromExact, k, 4, true).reason == kSaMismatch, "other SA");
  expect(apply_rule(rule_word(true, 5, true, 3, true, 6), kFromExact, k, 3, true).reason == kProtoMismatch, "protocol");
  expect(apply_rule(rule_word(false, 5, true, 3, true, 6), kFromExact, k, 0, false).reason == kDiscard,
         "discard before the checks");
  Verdict v = apply_rule(rule_word(true, 77, true, 3, true, 17), kFromExact, k, 3, true);
  expect(v.permit && v.cls == 77, "all checks pass");
}

void test_window() {
  Model model;
  Driver drv(model);
  model.release(drv.cycle);
  drv.cycle += 1300;
  drv.write(reg::kData, rule_word(true, 1));
  const uint64_t before = drv.cycle;
  drv.write(reg::kCmd, kConfig);  // access phase in before + 1
  const uint64_t access = before + 1;
  int lo, hi;
  expect(model.window(access - 10, access - 1, &lo, &hi) && lo == 0 && hi == 0, "key before the access sees nothing");
  expect(model.window(access - 10, access, &lo, &hi) && lo == 0 && hi == 1, "key at the access may see it");
  expect(model.window(access + 10, access + 11, &lo, &hi) && lo == 1 && hi == 1, "first beat after the bound sees it");
  drv.cycle += 20;
  model.open_group();
  drv.write(reg::kCmd, kConfig);
  expect(!model.window(drv.cycle, drv.cycle, &lo, &hi), "open group defers the check");
  model.close_group();
  expect(model.window(drv.cycle, drv.cycle, &lo, &hi) && hi == 2, "closed group");
}

}  // namespace

int main() {
  struct {
    const char* name;
    void (*run)();
  } parts[] = {{"hash", test_hash},       {"parse", test_parse},     {"rules", test_rules},
               {"registers", test_registers}, {"window", test_window}, {"prefixes", test_prefixes},
               {"256 prefixes", test_256_prefixes}, {"flows", test_flows}};
  for (const auto& part : parts) {
    const int before = failures;
    part.run();
    std::printf("%-14s %s\n", part.name, failures == before ? "ok" : "FAILED");
  }
  std::printf("%s\n", failures ? "model self-test FAILED" : "model self-test passed");
  return failures ? 1 : 0;
}
