// Top-level tests of al_pcl
#include <algorithm>
#include <cstdio>
#include <set>

#include "pcl_env.h"

namespace pcl {

namespace {

constexpr int kRuleCount = 64;

// Rules 0 to 63 with every outcome: plain permits, discards, SA and protocol checks
uint32_t rule_for(int i) {
  switch (i % 8) {
    case 5: return rule_word(false, uint8_t(i));
    case 6: return rule_word(true, uint8_t(100 + i), true, uint8_t(i % 4));
    case 7: return rule_word(true, uint8_t(100 + i), false, 0, true, 17);
    default: return rule_word(true, uint8_t(i + 1));
  }
}

void write_rules(Env& env) {
  for (int i = 0; i < kRuleCount; i++) env.set_rule(i, rule_for(i));
}

uint16_t any_rule(Env& env) { return uint16_t(env.rng.range(0, kRuleCount - 1)); }

// A well-formed packet of the key, mostly without options
TxPacket packet_of(Env& env, const Key& key, int min_len, int max_len, double options = 0.1) {
  const int ihl = env.rng.chance(options) ? env.rng.range(6, 15) : 5;
  const bool ports = !key.frag && (key.proto == 6 || key.proto == 17 || key.proto == 132);
  const int need = ports ? 4 * ihl + 4 : 20;
  const int len = std::max(need, env.rng.range(min_len, max_len));
  return env.packet(key, len, uint8_t(env.rng.range(0, 3)), env.rng.chance(0.8), ihl);
}

// Every way a packet can be malformed
TxPacket malformed_packet(Env& env) {
  std::vector<uint8_t> b;
  const int kind = env.rng.range(0, 4);
  auto random_bytes = [&](int n) {
    b.resize(size_t(n));
    for (auto& x : b) x = uint8_t(env.rng.next());
  };
  switch (kind) {
    case 0:  // runt
      random_bytes(env.rng.range(1, 19));
      b[0] = 0x45;
      break;
    case 1: {  // version
      random_bytes(env.rng.range(1, 80));
      int version = env.rng.range(0, 15);
      if (version == 4) version = 6;
      b[0] = uint8_t(version << 4 | env.rng.range(0, 15));
      break;
    }
    case 2:  // IHL below 5
      random_bytes(env.rng.range(1, 80));
      b[0] = uint8_t(0x40 | env.rng.range(0, 4));
      break;
    default: {  // ends inside the ports
      const int ihl = env.rng.range(5, 15);
      random_bytes(env.rng.range(20, 4 * ihl + 3));
      b[0] = uint8_t(0x40 | ihl);
      b[6] = uint8_t(env.rng.next()) & 0xe0;
      b[7] = 0;
      static const uint8_t protos[] = {6, 17, 132};
      b[9] = protos[env.rng.range(0, 2)];
      break;
    }
  }
  TxPacket p = env.raw_packet(b, uint8_t(env.rng.range(0, 3)), env.rng.chance(0.5));
  if (!p.parse.malformed) env.fatal("test error: a malformed packet parses");
  return p;
}

Key random_flow(Env& env) {
  Key k = env.random_key();
  k.frag = false;
  return env.normal(k);
}

// Traffic that refills itself until drained
void keep_sending(Env& env, std::function<TxPacket()> make) {
  env.refill = [&env, make] {
    env.send(make());
    return true;
  };
}

void line_rate(Env& env) {
  env.valid_gap = 0;
  env.ready_chance = 1.0;
}

void random_flow_control(Env& env) {
  env.valid_gap = 0.3;
  env.ready_chance = 0.7;
}

// Keys whose row in the given bank is the given row
Key key_on_row(Env& env, int bank, unsigned row, int other_bank_row = -1) {
  for (;;) {
    Key k = random_flow(env);
    if (hash_row(k, bank) != row) continue;
    if (other_bank_row >= 0 && hash_row(k, 1 - bank) != unsigned(other_bank_row)) continue;
    return k;
  }
}

// Smoke

void test_smoke(Env& env) {
  env.bring_up();
  write_rules(env);
  std::vector<Key> flows;
  for (int i = 0; i < 8; i++) {
    flows.push_back(random_flow(env));
    env.insert_flow(flows.back(), uint16_t(i));
  }
  env.add_prefix(0x0a000000u, 8, 1);
  env.add_prefix(0x0a010000u, 16, 5);
  env.add_prefix(0x0a010200u, 23, 6);
  random_flow_control(env);
  for (int i = 0; i < 200; i++) {
    const Key k = i % 2 ? flows[size_t(env.rng.range(0, 7))] : env.random_key(0x0003ffffu, 0x0a000000u);
    env.send(packet_of(env, k, 20, 200));
  }
  env.drain();
  env.check_counters();
}

// Options and every malformed case

void test_malformed(Env& env) {
  env.bring_up();
  write_rules(env);
  env.set_default(rule_word(true, 200));

  // Flows whose ports sit behind options
  std::vector<Key> flows;
  for (int i = 0; i < 12; i++) {
    flows.push_back(random_flow(env));
    env.insert_flow(flows.back(), uint16_t(i % 5));
  }
  random_flow_control(env);
  for (int i = 0; i < 400; i++) {
    const int kind = env.rng.range(0, 9);
    if (kind < 4) {
      env.send(malformed_packet(env));
    } else if (kind < 7) {
      env.send(packet_of(env, flows[size_t(env.rng.range(0, 11))], 20, 120, 0.7));
    } else if (kind == 7) {
      // Options cut short are fine when the key takes no ports
      Key k = env.random_key();
      k.proto = 1;
      k = env.normal(k);
      env.send(env.packet(k, 20, 0, false, env.rng.range(6, 15)));
    } else if (kind == 8) {
      // Exactly long enough
      Key k = flows[size_t(env.rng.range(0, 11))];
      const int ihl = env.rng.range(5, 15);
      env.send(env.packet(k, 4 * ihl + 4, 1, true, ihl));
    } else {
      Key k = env.random_key();
      k.frag = true;
      k.proto = 6;
      env.send(env.packet(env.normal(k), 20));
    }
  }
  env.drain();
  env.check_counters();
}

// Exact table commands under traffic

void test_exact_ops(Env& env) {
  env.bring_up();
  write_rules(env);
  env.set_default(rule_word(true, 250));
  std::vector<Key> flows;
  for (int i = 0; i < 24; i++) flows.push_back(random_flow(env));
  const Key target = flows[0];
  const unsigned row0 = hash_row(target, 0), row1 = hash_row(target, 1);
  std::vector<Key> crowd = {key_on_row(env, 0, row0), key_on_row(env, 0, row0), key_on_row(env, 1, row1),
                            key_on_row(env, 1, row1)};
  for (const auto& k : crowd) flows.push_back(k);

  random_flow_control(env);
  keep_sending(env, [&] {
    return env.rng.chance(0.1) ? malformed_packet(env) : packet_of(env, flows[size_t(env.rng.range(0, int(flows.size()) - 1))], 20, 90);
  });

  // INSERTED, then UPDATED with a new rule
  for (size_t i = 1; i < 24; i++) env.insert_flow(flows[i], any_rule(env));
  if (env.insert_flow(flows[3], 7) != Host::kPlanUpdated) env.error("second insert of a key is not UPDATED");
  const int slot = env.host.find_flow(flows[3]);
  env.execute(env.simple(kXRead, loc_exact(slot / 1024, slot % 2, (slot / 2) % 512)));

  // FULL: both rows of the target taken by other keys, bank 1 written directly
  env.insert_flow(crowd[0], 1);
  env.insert_flow(crowd[1], 2);
  std::vector<Command> direct;
  env.host.write_entry(1, 0, int(row1), crowd[2], 3, true, &direct);
  env.host.write_entry(1, 1, int(row1), crowd[3], 4, true, &direct);
  env.run_group(direct);
  Command probe;
  probe.code = kXInsert;
  probe.key = target;
  probe.data = 9;
  if (env.execute(probe) != kResFull) env.error("XINSERT into two full rows is not FULL in the model");
  for (int way = 0; way < 2; way++) {
    env.execute(env.simple(kXRead, loc_exact(0, way, int(row0))));
    env.execute(env.simple(kXRead, loc_exact(1, way, int(row1))));
  }

  // The host walk places it, moving keys between banks under traffic
  const Host::Plan plan = env.insert_flow(target, 9);
  if (plan != Host::kPlanWalk) env.error("the host walk did not place the key of two full rows (plan %d)", plan);

  // NOT_FOUND and DELETED
  Key absent = random_flow(env);
  if (env.delete_flow(absent)) env.error("test error: a random key is present");
  if (!env.delete_flow(flows[5])) env.error("test error: a flow is missing from the shadow");
  env.insert_flow(flows[5], 11);

  // Moves between banks under traffic, each key in the table at every moment
  int moves = 0;
  for (int round = 0; round < 3; round++)
    for (size_t i = 0; i < flows.size(); i++)
      if (env.move_flow(flows[i])) moves++;
  env.note("%d moves between banks", moves);

  // A key written at a row that is not its own is never found
  Key stray = random_flow(env);
  flows.push_back(stray);
  std::vector<Command> wrong;
  env.host.write_entry(0, 0, int((hash_row(stray, 0) + 1) % kRows), stray, 5, true, &wrong);
  env.run_group(wrong);

  // Duplicates: the first in bank and way order gives the rule
  Key twin = random_flow(env);
  flows.push_back(twin);
  std::vector<Command> twins;
  env.host.write_entry(1, 1, int(hash_row(twin, 1)), twin, 1, true, &twins);
  env.run_group(twins);
  twins.clear();
  env.host.write_entry(0, 1, int(hash_row(twin, 0)), twin, 5, true, &twins);
  env.run_group(twins);
  env.run(300);
  twins.clear();
  env.host.write_entry(0, 1, int(hash_row(twin, 0)), twin, 5, false, &twins);
  env.run_group(twins);

  env.run(500);
  env.drain();
  env.check_counters();
  for (const auto& [value, result] : env.result_codes) env.note("STATUS.RESULT %u for %s", value, result_name(result));
}

// Prefix adds and deletes under line-rate traffic

struct PrefixSpec {
  uint32_t addr;
  int len;
};

// Nested prefixes around one address, so adds split nodes and deletes free them
std::vector<PrefixSpec> nested(Env& env, uint32_t base) {
  std::vector<PrefixSpec> list;
  for (int len : {6, 8, 10, 12, 13, 16, 18, 20, 22, 24, 26, 27, 29, 31, 32}) {
    list.push_back({base & prefix_mask(len), len});
    list.push_back({(base ^ (1u << (32 - len))) & prefix_mask(len), len});
  }
  std::shuffle(list.begin(), list.end(), env.rng.gen);
  return list;
}

void test_prefix_line_rate(Env& env) {
  env.bring_up();
  write_rules(env);
  env.write(reg::kHyst, 255);
  const uint32_t base = 0xc0a81234u;
  auto specs = nested(env, base);
  line_rate(env);
  keep_sending(env, [&] {
    Key k = env.random_key();
    k.src = base ^ (uint32_t(env.rng.next()) & (env.rng.chance(0.5) ? 0xffu : 0x3ffffu));
    if (env.rng.chance(0.2)) k.src ^= 1u << env.rng.range(20, 31);
    return packet_of(env, env.normal(k), 20, 100, 0.0);
  });
  env.run(200);
  env.start_stats();

  for (int round = 0; round < 2; round++) {
    for (const auto& p : specs) env.add_prefix(p.addr, p.len, any_rule(env));
    std::shuffle(specs.begin(), specs.end(), env.rng.gen);
    for (size_t i = 0; i < specs.size() / 2; i++) env.add_prefix(specs[i].addr, specs[i].len, any_rule(env));
    for (const auto& p : specs) env.delete_prefix(p.addr, p.len);
  }
  for (int level = 1; level < kLevels; level++)
    if (env.host.free_nodes(level) != kNodes) env.error("level %d has %zu free nodes after every delete", level, env.host.free_nodes(level));
  if (env.stats.in_stalls) env.error("s_axis_tready fell for %llu cycles during table writes", static_cast<unsigned long long>(env.stats.in_stalls));
  env.note("%llu beats in over %llu cycles during the prefix changes", static_cast<unsigned long long>(env.stats.in_beats),
           static_cast<unsigned long long>(env.stats.cycles));
  env.drain();
  env.check_counters();
}

// A default change right after a prefix add

void test_default_after_prefix(Env& env) {
  env.bring_up();
  write_rules(env);
  env.write(reg::kHyst, 255);
  line_rate(env);
  keep_sending(env, [&] {
    Key k = env.random_key(0x01ffffffu, 0x0a000000u);
    return packet_of(env, k, 20, 60, 0.0);
  });
  env.run(100);
  env.start_stats();
  for (int i = 0; i < 12; i++) {
    const int len = env.rng.range(8, 24);
    const uint32_t addr = (0x0a000000u | (uint32_t(env.rng.next()) & 0x01ffffffu)) & prefix_mask(len);
    env.add_prefix(addr, len, uint16_t(env.rng.range(0, 4)));
    env.set_default(i % 2 ? rule_word(true, uint8_t(150 + i)) : rule_word(false, 0));
    if (i % 3 == 2) {
      env.delete_prefix(addr, len);
      env.set_default(rule_word(true, uint8_t(170 + i)));
    }
  }
  if (env.stats.in_stalls) env.error("s_axis_tready fell during the changes");
  env.drain();
  env.check_counters();
}

// CLEAR under traffic, with and without a change of the address bit

void test_clear_traffic(Env& env) {
  env.bring_up();
  write_rules(env);
  env.write(reg::kHyst, 255);
  std::vector<Key> flows;
  for (int i = 0; i < 16; i++) flows.push_back(random_flow(env));
  auto install = [&](bool destination) {
    for (const auto& k : flows) env.insert_flow(k, any_rule(env));
    for (int i = 0; i < 6; i++) {
      const Key& k = flows[size_t(i)];
      env.add_prefix(destination ? k.dst : k.src, env.rng.range(4, 28), any_rule(env));
    }
  };
  line_rate(env);
  keep_sending(env, [&] {
    Key k = flows[size_t(env.rng.range(0, 15))];
    if (env.rng.chance(0.5)) {
      // Same addresses, other ports: a prefix or default verdict
      k.sport ^= 1;
      k = env.normal(k);
    }
    return packet_of(env, k, 20, 80, 0.0);
  });
  install(false);
  env.start_stats();
  env.clear(false);
  if (env.read(reg::kStatus) & reg::kStatusAddrSel) env.error("ADDR_SEL set by a CLEAR without it");
  install(false);
  env.set_default(rule_word(true, 77));
  env.clear(true);
  if (!(env.read(reg::kStatus) & reg::kStatusAddrSel)) env.error("ADDR_SEL not set by CLEAR");
  install(true);
  env.run(300);
  env.clear(false);
  install(false);
  env.run(300);
  if (env.stats.in_stalls) env.error("s_axis_tready fell during CLEAR");
  env.drain();
  env.check_counters();
}

// CLEAR tokens meeting the keys of back-to-back 20-byte packets

void test_clear_keys(Env& env) {
  env.bring_up();
  write_rules(env);
  env.set_default(rule_word(true, 90));
  env.write(reg::kHyst, 255);
  std::vector<Key> flows;
  for (int i = 0; i < 12; i++) {
    static const uint8_t protos[] = {1, 47, 50, 6};
    Key k = random_flow(env);
    k.proto = protos[i % 4];
    k.frag = k.proto == 6;
    flows.push_back(env.normal(k));
  }
  auto install = [&](bool destination) {
    for (const auto& k : flows) env.insert_flow(k, any_rule(env));
    for (int i = 0; i < 6; i++) {
      const Key& k = flows[size_t(i)];
      env.add_prefix(destination ? k.dst : k.src, env.rng.range(4, 28), any_rule(env));
    }
  };

  // Every packet carries its key in 20 bytes, so a key is issued every third cycle
  line_rate(env);
  keep_sending(env, [&] {
    Key k = flows[size_t(env.rng.range(0, int(flows.size()) - 1))];
    if (env.rng.chance(0.5)) {
      k.src ^= uint32_t(env.rng.range(1, 255));
      k.dst ^= uint32_t(env.rng.range(1, 255));
    }
    return env.packet(k, 20, uint8_t(env.rng.range(0, 3)), env.rng.chance(0.8));
  });
  bool addr_sel = false;
  install(addr_sel);
  env.run(100);
  env.start_stats();

  // The CMD write is set up at each beat phase of two packets, with and
  // without a change of ADDR_SEL, so that the ADDR_SEL token meets a key in
  // some of them whatever the token cadence is
  for (int i = 0; i < 12; i++) {
    const uint64_t phase = uint64_t(i % 6);
    const bool change = (i % 2 == 1) != (i >= 6);
    if (change) addr_sel = !addr_sel;
    while (env.stats.in_beats % 6 != phase) env.tick();
    env.clear(addr_sel);
    if (bool(env.read(reg::kStatus) & reg::kStatusAddrSel) != addr_sel)
      env.error("STATUS.ADDR_SEL is not %d after CLEAR %d", addr_sel, i);
    install(addr_sel);
    env.run(uint64_t(env.rng.range(50, 200)));
  }
  if (env.stats.in_stalls) env.error("s_axis_tready fell for %llu cycles during CLEAR", static_cast<unsigned long long>(env.stats.in_stalls));
  env.drain();
  env.check_counters();
}

// Runts mixed with good packets while commands wait for issue slots

void test_runts_command(Env& env) {
  env.bring_up();
  write_rules(env);
  env.write(reg::kHyst, 255);
  std::vector<Key> flows;
  for (int i = 0; i < 8; i++) {
    Key k = random_flow(env);
    k.proto = 1;
    flows.push_back(env.normal(k));
    env.insert_flow(flows.back(), any_rule(env));
  }
  line_rate(env);
  keep_sending(env, [&] {
    if (env.rng.chance(0.5)) {
      std::vector<uint8_t> b(size_t(env.rng.range(1, 19)));
      for (auto& x : b) x = uint8_t(env.rng.next());
      b[0] = 0x45;
      return env.raw_packet(b);
    }
    return env.packet(flows[size_t(env.rng.range(0, 7))], 20, uint8_t(env.rng.range(0, 3)), true);
  });
  env.run(100);
  for (int i = 0; i < 40; i++) {
    switch (i % 4) {
      case 0: env.insert_flow(flows[size_t(env.rng.range(0, 7))], any_rule(env)); break;
      case 1: env.set_default(rule_word(env.rng.chance(0.5), uint8_t(i))); break;
      case 2: env.add_prefix(flows[size_t(env.rng.range(0, 7))].src, env.rng.range(8, 32), any_rule(env)); break;
      default: env.execute(env.simple(kTRead, loc_trie(0, env.rng.range(0, 255)))); break;
    }
  }
  env.drain();
  env.check_counters();
}

// A long m_axis stall with 20-byte packets and runts

void test_stall_runts(Env& env) {
  env.bring_up();
  write_rules(env);
  env.set_default(rule_word(true, 42));
  env.write(reg::kHyst, 255);
  env.run(50);
  for (int round = 0; round < 3; round++) {
    const uint64_t stall = 3000;
    env.stall_until = env.cycle + stall;
    line_rate(env);
    env.start_stats();
    uint64_t packets = 0, beats_at_first_stall = 0, packets_at_first_stall = 0;
    bool stalled = false;
    const uint64_t begin_packets = env.sent();
    keep_sending(env, [&] {
      packets++;
      if (round != 1 && env.rng.chance(0.4)) {
        std::vector<uint8_t> b(size_t(env.rng.range(1, round == 2 ? 8 : 19)));
        for (auto& x : b) x = uint8_t(env.rng.next());
        b[0] = 0x45;
        return env.raw_packet(b);
      }
      Key k = env.random_key();
      k.proto = 47;
      return env.packet(env.normal(k), 20);
    });
    while (env.cycle < env.stall_until) {
      env.tick();
      if (!stalled && env.stats.in_stalls) {
        stalled = true;
        beats_at_first_stall = env.stats.in_beats;
        packets_at_first_stall = env.sent() - begin_packets;
      }
    }
    env.note("stall %d: s_axis_tready fell after %llu beats and %llu packets", round,
             static_cast<unsigned long long>(beats_at_first_stall), static_cast<unsigned long long>(packets_at_first_stall));
    if (!stalled) env.error("a %llu-cycle m_axis stall never reached s_axis", static_cast<unsigned long long>(stall));
    if (beats_at_first_stall < 64 && packets_at_first_stall < 64)
      env.error("s_axis_tready fell with %llu beats and %llu packets waiting, before the FIFO or the packet limit was full",
                static_cast<unsigned long long>(beats_at_first_stall), static_cast<unsigned long long>(packets_at_first_stall));
    env.run(400);
    env.drain();
  }
  env.check_counters();
}

// Runts behind a permitted packet held at m_axis

TxPacket runt(Env& env) {
  std::vector<uint8_t> b(size_t(env.rng.range(1, 8)));
  for (auto& x : b) x = uint8_t(env.rng.next());
  b[0] = env.rng.chance(0.8) ? 0x45 : uint8_t(env.rng.next());
  return env.raw_packet(b, uint8_t(env.rng.range(0, 3)), env.rng.chance(0.5));
}

void test_desc_full(Env& env) {
  env.bring_up();
  env.set_default(rule_word(true, 42));
  env.write(reg::kHyst, 255);
  line_rate(env);
  const int offered = 100;
  const uint64_t malformed_before = env.model.count_low[kDropMalformed];
  uint64_t runts = 0;

  // Round 0 holds m_axis from the start, so the head packet's first beat
  // waits at m_axis. The later rounds send a packet and hold its last beat,
  // which keeps the next permitted packet whole in the FIFO. Runts behind a
  // held last beat can be dropped at once, so none are sent there.
  for (int round = 0; round < 3; round++) {
    env.run(50);
    env.start_stats();
    auto permitted = [&](int length) {
      Key k = env.random_key();
      k.proto = 47;
      return env.packet(env.normal(k), length);
    };
    uint64_t lead_beats = 0;
    if (round == 0) {
      env.stall_until = ~0ull;
    } else {
      const int lead_len = round == 1 ? env.rng.range(100, 400) : 20;
      lead_beats = uint64_t(lead_len + 7) / 8;
      env.send(permitted(lead_len));
    }
    env.send(permitted(round == 2 ? env.rng.range(20, 64) : 20));
    for (int i = 0; i < offered; i++) {
      env.send(runt(env));
      runts++;
    }
    if (round > 0) {
      env.wait_until([&] { return env.stats.out_beats + 1 >= lead_beats; }, 400, "the lead packet leaving");
      env.stall_until = ~0ull;
    }

    // Watch s_axis_tready until it falls, then a while longer
    bool fell = false;
    uint64_t fall_cycle = 0, most_waiting = 0, most_beats = 0;
    const uint64_t out_at_hold = env.stats.out_beats;
    const uint64_t end = env.cycle + 1500;
    while (env.cycle < end && (!fell || env.cycle < fall_cycle + 300)) {
      env.tick();
      const uint64_t inside = env.in_flight();
      const uint64_t open = env.stats.out_beats || env.m_valid() ? 1 : 0;
      const uint64_t waiting = inside - open;
      const uint64_t beats = env.stats.in_beats - env.stats.out_beats;
      most_waiting = std::max(most_waiting, waiting);
      most_beats = std::max(most_beats, beats);
      if (!fell && env.stats.in_stalls) {
        fell = true;
        fall_cycle = env.cycle;
        env.note("round %d: s_axis_tready fell with %llu packets inside, %llu waiting, %llu beats inside", round,
                 static_cast<unsigned long long>(inside), static_cast<unsigned long long>(waiting),
                 static_cast<unsigned long long>(beats));
        if (inside < 64 && beats < 64)
          env.error("s_axis_tready fell with %llu packets and %llu beats inside, below both limits",
                    static_cast<unsigned long long>(inside), static_cast<unsigned long long>(beats));
      }
    }
    if (!fell) env.error("round %d: s_axis_tready never fell with m_axis held and %d runts offered", round, offered);

    // Behind a held last beat the output stage may already have taken the
    // next packet, which then no longer counts as waiting, so we allow one more
    const uint64_t waiting_limit = round == 0 ? 64 : 65;
    if (most_waiting > waiting_limit)
      env.error("round %d: %llu packets waited at once", round, static_cast<unsigned long long>(most_waiting));
    if (env.stats.out_beats != out_at_hold) env.error("m_axis sent a beat with tready low");
    env.note("round %d: at most %llu packets waiting and %llu beats inside", round,
             static_cast<unsigned long long>(most_waiting), static_cast<unsigned long long>(most_beats));

    // Release m_axis; the scoreboard checks order and that nothing was lost
    env.stall_until = 0;
    env.drain();
  }
  const uint64_t counted = env.model.count_low[kDropMalformed] - malformed_before;
  if (counted != runts) env.error("%llu runts sent, %llu counted as malformed", static_cast<unsigned long long>(runts),
                                  static_cast<unsigned long long>(counted));
  env.check_counters();
}

// Fragments of flows that only an exact entry permits

void test_fragments(Env& env) {
  env.bring_up();
  write_rules(env);
  env.set_rule(100, rule_word(true, 61));
  env.set_rule(101, rule_word(true, 62));
  env.set_rule(102, rule_word(true, 63, false, 0, true, 17));
  env.set_rule(103, rule_word(true, 64));
  std::vector<Key> flows;
  for (int i = 0; i < 6; i++) {
    Key k = random_flow(env);
    k.proto = i % 2 ? 17 : 6;
    flows.push_back(env.normal(k));
    env.insert_flow(flows.back(), 100);
  }
  auto fragment_of = [&](const Key& k) {
    Key f = k;
    f.frag = true;
    return env.normal(f);
  };
  random_flow_control(env);
  auto burst = [&] {
    for (int i = 0; i < 120; i++) {
      const Key& k = flows[size_t(env.rng.range(0, 5))];
      const int kind = env.rng.range(0, 3);
      if (kind == 0) env.send(packet_of(env, k, 24, 200));
      else if (kind == 1) env.send(packet_of(env, fragment_of(k), 20, 200));
      else if (kind == 2) {
        // Real packets with ports 0 and 0
        Key z = k;
        z.sport = z.dport = 0;
        env.send(packet_of(env, z, 24, 80));
      } else {
        Key g = k;
        g.proto = 47;
        env.send(packet_of(env, env.normal(g), 20, 80));
      }
    }
  };
  burst();  // fragments fall to the default discard
  for (size_t i = 0; i < flows.size(); i += 2) env.insert_flow(fragment_of(flows[i]), i % 4 ? 101 : 102);
  burst();  // half the flows admit their fragments

  // An entry with zero ports and the bit clear admits packets of protocols without ports, never fragments
  for (const auto& k : flows) {
    Key g = k;
    g.proto = 47;
    env.insert_flow(env.normal(g), 103);
    Key z = k;
    z.sport = z.dport = 0;
    env.insert_flow(z, 103);
  }
  burst();
  env.drain();
  env.check_counters();
}

// 1,024 random flows placed with the host walk, each looked up

void test_flows_1024(Env& env) {
  env.bring_up();
  write_rules(env);
  env.idle_max = 0;
  std::vector<Key> flows;
  std::set<Key> seen;
  while (flows.size() < 1024) {
    Key k = random_flow(env);
    if (seen.insert(k).second) flows.push_back(k);
  }
  int walked = 0;
  for (const auto& k : flows) {
    const Host::Plan plan = env.insert_flow(k, any_rule(env));
    if (plan == Host::kPlanFull) env.error("flow %s did not fit", k.str().c_str());
    if (plan == Host::kPlanWalk) walked++;
  }
  env.note("1024 flows in, %d placed by the walk, the deepest %d moves", walked, env.host.deepest_walk);

  // Fill every row of the exact table and look every flow up
  line_rate(env);
  env.ready_chance = 0.9;
  for (const auto& k : flows) env.send(packet_of(env, k, 20, 64, 0.0));
  env.drain();
  env.check_counters();
  if (env.model.count_low[kHitExact] != 1024 || env.model.count_high[kHitExact] != 1024)
    env.error("the model expects %llu exact hits, not 1024", static_cast<unsigned long long>(env.model.count_low[kHitExact]));
}

// Any 256 prefixes fit

void test_prefixes_256(Env& env) {
  env.bring_up();
  write_rules(env);
  env.idle_max = 0;
  std::vector<PrefixSpec> specs;
  std::vector<int> tops(256);
  for (int i = 0; i < 256; i++) tops[size_t(i)] = i;
  std::shuffle(tops.begin(), tops.end(), env.rng.gen);
  // Distinct top bytes and lengths past 28 take a node of every level each
  for (int i = 0; i < 256; i++) {
    const int len = env.rng.range(29, 32);
    specs.push_back({(uint32_t(tops[size_t(i)]) << 24 | (uint32_t(env.rng.next()) & 0x00ffffffu)) & prefix_mask(len), len});
  }
  for (const auto& p : specs)
    if (!env.add_prefix(p.addr, p.len, any_rule(env))) break;
  for (int level = 1; level < kLevels; level++)
    if (env.host.free_nodes(level) != 0) env.error("level %d keeps %zu free nodes", level, env.host.free_nodes(level));

  // Every prefix looked up, and some entries read back
  random_flow_control(env);
  for (const auto& p : specs) {
    Key k = env.random_key();
    k.src = p.addr | (uint32_t(env.rng.next()) & ~prefix_mask(p.len));
    env.send(packet_of(env, env.normal(k), 20, 64, 0.0));
  }
  for (int i = 0; i < 32; i++) {
    const int level = env.rng.range(0, 6);
    env.execute(env.simple(kTRead, loc_trie(level, env.rng.range(0, level ? 4095 : 255))));
  }
  env.drain();

  // Deleting them all frees every node
  for (const auto& p : specs) env.delete_prefix(p.addr, p.len);
  for (int level = 1; level < kLevels; level++)
    if (env.host.free_nodes(level) != kNodes) env.error("level %d has %zu free nodes at the end", level, env.host.free_nodes(level));
  for (int i = 0; i < 64; i++) env.send(packet_of(env, env.random_key(), 20, 64, 0.0));
  env.drain();
  env.check_counters();
}

// Full rate and latency

void measure_rate(Env& env, int bytes, bool mixed) {
  env.bring_up();
  env.set_default(rule_word(true, 5));
  env.write(reg::kHyst, 255);
  line_rate(env);
  auto make = [&](int len) {
    Key k = env.random_key();
    if (len < 24) k.proto = 1;
    return env.packet(env.normal(k), len);
  };

  // Latency of a lone packet on a running classifier
  env.send(make(bytes));
  env.drain(100);
  env.run(20);
  TxPacket lone = make(bytes);
  const uint64_t serial = lone.serial;
  env.keep_serials.push_back(serial);
  env.send(lone);
  env.drain(100);
  if (!env.kept.count(serial) || !env.kept[serial].forwarded) env.fatal("the latency packet did not leave");
  const Record& r = env.kept[serial];
  const uint64_t latency = r.out_first - r.packet.first;
  printf("FIGURE latency_%s %llu\n", mixed ? "mix" : std::to_string(bytes).c_str(), static_cast<unsigned long long>(latency));
  if (latency > 48) env.error("first beat out %llu cycles after the first beat in, the target is 48", static_cast<unsigned long long>(latency));

  // Back-to-back packets with m_axis always ready
  env.run(20);
  const int total_beats = 4000;
  int beats = 0;
  while (beats < total_beats) {
    const int len = mixed ? (env.rng.chance(0.5) ? env.rng.range(20, 64) : env.rng.range(20, 1500)) : bytes;
    env.send(make(len));
    beats += (len + 7) / 8;
  }
  env.start_stats();
  env.drain(200);
  const Stats& s = env.stats;
  const double in_rate = double(s.in_beats) / double(s.last_in - s.first_in + 1);
  const double out_rate = double(s.out_beats) / double(s.last_out - s.first_out + 1);
  const std::string tag = mixed ? "mix" : std::to_string(bytes);
  printf("FIGURE in_beats_per_cycle_%s %.4f\n", tag.c_str(), in_rate);
  printf("FIGURE out_beats_per_cycle_%s %.4f\n", tag.c_str(), out_rate);
  if (s.in_stalls) env.error("s_axis_tready low for %llu cycles of the stream", static_cast<unsigned long long>(s.in_stalls));
  if (s.in_beats != s.last_in - s.first_in + 1) env.error("s_axis took %llu beats in %llu cycles", static_cast<unsigned long long>(s.in_beats), static_cast<unsigned long long>(s.last_in - s.first_in + 1));
  if (s.out_beats != s.last_out - s.first_out + 1) env.error("m_axis sent %llu beats in %llu cycles", static_cast<unsigned long long>(s.out_beats), static_cast<unsigned long long>(s.last_out - s.first_out + 1));
  env.check_counters();
}

void test_rate_20(Env& env) { measure_rate(env, 20, false); }
void test_rate_64(Env& env) { measure_rate(env, 64, false); }
void test_rate_1500(Env& env) { measure_rate(env, 1500, false); }
void test_rate_mix(Env& env) { measure_rate(env, 64, true); }

// Packets at and past the length limit

uint64_t read_counter(Env& env, int n) {
  const uint32_t low = env.read(uint16_t(reg::kCounters + 8 * n));
  return uint64_t(env.read(uint16_t(reg::kCounters + 8 * n + 4))) << 32 | low;
}

void test_long_packet(Env& env) {
  env.bring_up();
  env.set_default(rule_word(true, 11));
  env.write(reg::kHyst, 255);
  for (int length : {16392, 16383}) {
    if (length == 16383) random_flow_control(env);
    else line_rate(env);
    const uint64_t bytes_before = read_counter(env, kPermitBytes);
    const uint64_t packets_before = read_counter(env, kPermitPkts);
    TxPacket p = env.packet(random_flow(env), length, uint8_t(env.rng.range(0, 3)), true);
    const uint64_t serial = p.serial;
    env.keep_serials.push_back(serial);
    env.send(p);
    env.drain();
    if (!env.kept.count(serial) || !env.kept[serial].forwarded) env.error("the %d-byte packet did not leave", length);
    const uint64_t bytes = read_counter(env, kPermitBytes) - bytes_before;
    const uint64_t packets = read_counter(env, kPermitPkts) - packets_before;
    if (bytes != kMaxPacketBytes || packets != 1)
      env.error("a %d-byte packet added %llu to PERMIT_BYTES and %llu to PERMIT_PKTS, expected %llu and 1", length,
                static_cast<unsigned long long>(bytes), static_cast<unsigned long long>(packets),
                static_cast<unsigned long long>(kMaxPacketBytes));
  }
  env.check_counters();
}

// Reset in mid-traffic, and an access in the first cycle after it

void test_reset_traffic(Env& env) {
  env.bring_up();
  write_rules(env);
  std::vector<Key> flows;
  for (int round = 0; round < 3; round++) {
    std::vector<Key> next;
    for (int i = 0; i < 8; i++) {
      next.push_back(random_flow(env));
      env.insert_flow(next.back(), any_rule(env));
    }
    flows = next;
    env.add_prefix(flows[0].src, 12, any_rule(env));
    env.set_default(rule_word(true, 9));
    env.write(reg::kHyst, uint32_t(env.rng.range(0, 255)));
    env.valid_gap = round == 0 ? 0 : 0.2;
    env.ready_chance = round == 2 ? 0.3 : 1.0;
    keep_sending(env, [&] { return packet_of(env, flows[size_t(env.rng.range(0, 7))], 20, 300); });
    env.run(uint64_t(env.rng.range(300, 900)));

    // A command may be running when rst_n falls
    if (round == 1) env.execute(env.simple(kRWrite, 63, rule_for(63)), false);
    if (round == 2) env.execute(env.simple(kClear), false);
    env.run(uint64_t(round));
    env.refill = nullptr;
    env.reset_assert();
    env.run(uint64_t(env.rng.range(1, 5)));
    env.reset_release();

    // Set up inside the internal reset, then the first cycle after it
    if (round == 1) {
      while (env.cycle + 1 < env.released_at()) env.tick();
      env.read(reg::kStatus);
    } else {
      while (env.cycle < env.released_at()) env.tick();
      if (round == 0) env.read(reg::kId);
      else env.write(reg::kCmd, kConfig);
    }
    env.wait_init();
    env.read(reg::kHyst);
    env.read(reg::kDefaultRule);
    env.read(reg::kCmd);
    env.read(reg::kStatus);
    env.drain();
    env.check_counters();

    // The rule table kept its contents; rewrite the one a command may have left half done
    env.execute(env.simple(kRRead, uint32_t(env.rng.range(0, 62))));
    env.set_rule(63, rule_for(63));
    env.execute(env.simple(kTRead, loc_trie(0, int(flows[0].src >> 24))));
    env.run(300);
  }

  // Traffic after the last reset, counted from zero
  for (const auto& k : flows) env.insert_flow(k, any_rule(env));
  keep_sending(env, [&] { return packet_of(env, flows[size_t(env.rng.range(0, 7))], 20, 300); });
  env.run(1500);
  env.drain();
  env.check_counters();
}

// Commands during initialization

void test_init_commands(Env& env) {
  env.valid_gap = 0;
  env.send(env.packet(env.random_key(), 64));
  env.run(3);
  env.reset_release();
  while (env.cycle < env.released_at()) env.tick();
  env.write(reg::kCmd, kConfig);
  env.write(reg::kHyst, 17);
  env.write(reg::kKey0, 0x01020304u);
  env.write(reg::kLoc, 0xffffffffu);
  env.read(reg::kId);
  env.read(reg::kKey0);
  env.read(reg::kLoc);
  env.read(reg::kCmd);
  env.read(reg::kDefaultRule);
  int refused = 0;
  for (int i = 0; i < 400; i++) {
    const uint32_t status = env.read(reg::kStatus);
    if (!(status & reg::kStatusInit)) break;
    env.write(reg::kData, rule_word(true, uint8_t(i)));
    Access a = env.checked(true, reg::kCmd, kConfig);
    if (a.slverr) refused++;
    else break;
    env.run(uint64_t(env.rng.range(0, 5)));
  }
  env.note("%d CMD writes refused during initialization", refused);
  if (env.model.running()) env.wait_done();
  env.wait_init();
  env.note("initialization ended by cycle %llu after the internal reset",
           static_cast<unsigned long long>(env.cycle - env.released_at()));
  env.set_default(rule_word(true, 3));
  env.drain();
  env.check_counters();
}

// Every pslverr case

void test_pslverr(Env& env) {
  env.bring_up();
  auto refused_cmd = [&](uint8_t code, uint32_t loc, uint32_t data) {
    env.write(reg::kLoc, loc);
    env.write(reg::kData, data);
    Access a = env.checked(true, reg::kCmd, code);
    if (!a.slverr) env.error("%s with LOC 0x%08x DATA 0x%08x was accepted", command_name(code), loc, data);
    env.read(reg::kStatus);
    env.read(reg::kCmd);
  };
  for (uint8_t code : {0, 11, 12, 13, 14, 15}) refused_cmd(code, 0, 0);
  for (uint32_t row : {512u, 513u, 4095u}) {
    refused_cmd(kXRead, loc_exact(0, 0, int(row)), 0);
    refused_cmd(kXWrite, loc_exact(1, 1, int(row)), kExactValid);
  }
  for (int index : {256, 300, 4095}) {
    refused_cmd(kTRead, loc_trie(0, index), 0);
    refused_cmd(kTWrite, loc_trie(0, index), 0);
  }
  refused_cmd(kTRead, loc_trie(7, 0), 0);
  refused_cmd(kTWrite, loc_trie(7, 0), 0);
  refused_cmd(kTWrite, loc_trie(6, 5), kTrieChildValid);
  for (uint32_t index : {1024u, 2047u, 4095u}) {
    refused_cmd(kRRead, index, 0);
    refused_cmd(kRWrite, index, rule_word(true, 1));
  }
  env.read(reg::kIrqStatus);

  // Accepted edges of the same ranges
  env.execute(env.simple(kXRead, loc_exact(1, 1, 511)));
  env.execute(env.simple(kTWrite, loc_trie(0, 255), trie_word(false, 3, false, 0)));
  env.execute(env.simple(kTWrite, loc_trie(6, 4095), trie_word(true, 3, false, 0)));
  env.execute(env.simple(kRWrite, 1023, rule_word(true, 1)));
  env.execute(env.simple(kTRead, loc_trie(6, 4095)));
  env.execute(env.simple(kRRead, 1023));

  // A CMD or a staging write in the first BUSY cycle
  const uint16_t staging[] = {reg::kKey0, reg::kKey1, reg::kKey2, reg::kKey3, reg::kLoc, reg::kData, reg::kCmd};
  for (uint16_t addr : staging) {
    env.execute(env.simple(kClear), false);
    Access a = env.checked(true, addr, addr == reg::kCmd ? kConfig : 0x5a5a5a5au);
    if (!a.slverr) env.error("write of 0x%03x in the first BUSY cycle accepted", addr);
    env.wait_done();
    env.read(addr);
  }

  // Read-only and unmapped addresses
  for (uint16_t addr : {reg::kId, reg::kStatus, reg::kDefaultRule, uint16_t(reg::kCounters), uint16_t(reg::kCounters + 0x4c)})
    env.write(addr, 0xffffffffu);
  std::vector<uint16_t> unmapped = {0x01c, 0x038, 0x0fc, 0x150, 0x800, 0xffc};
  for (int i = 0; i < 16; i++) {
    const uint16_t addr = uint16_t(env.rng.range(0, 0xfff)) & 0xffc;
    if ((addr >= 0x01c && addr < 0x020) || (addr >= 0x038 && addr < 0x100) || addr >= 0x150) unmapped.push_back(addr);
  }
  for (uint16_t addr : unmapped) {
    env.read(addr);
    env.write(addr, uint32_t(env.rng.next()));
  }
  env.read(reg::kStatus);
  env.read(reg::kIrqStatus);
  env.check_counters();
}

// Register behaviour

void test_registers(Env& env) {
  env.run(3);
  env.reset_release();
  env.wait_init();
  for (uint16_t addr : {reg::kId, reg::kCmd, reg::kStatus, reg::kIrqStatus, reg::kIrqEnable, reg::kHyst, reg::kDefaultRule,
                        reg::kKey0, reg::kKey1, reg::kKey2, reg::kKey3, reg::kLoc, reg::kData})
    env.read(addr);
  for (int i = 0; i < 20; i++) {
    static const uint16_t rw[] = {reg::kIrqEnable, reg::kHyst, reg::kKey0, reg::kKey1, reg::kKey2, reg::kKey3, reg::kLoc, reg::kData};
    const uint16_t addr = rw[env.rng.range(0, 7)];
    env.write(addr, uint32_t(env.rng.next()));
    env.read(addr);
    env.read(uint16_t(addr | env.rng.range(1, 3)));  // byte lanes ignored
  }

  // DONE, its interrupt and the write-one-to-clear
  env.write(reg::kIrqEnable, 1);
  env.execute(env.simple(kConfig, 0, rule_word(true, 1)));
  env.run(4);
  if (!env.read(reg::kIrqStatus)) env.error("IRQ_STATUS.DONE not set by a command");
  env.write(reg::kIrqStatus, 0);
  env.run(3);
  env.write(reg::kIrqStatus, 1);
  env.run(3);
  env.read(reg::kIrqStatus);
  env.write(reg::kIrqEnable, 0);
  env.execute(env.simple(kRRead, 5));
  env.run(3);
  env.write(reg::kIrqEnable, 1);
  env.run(3);
  env.write(reg::kIrqStatus, 1);
  env.run(3);
  env.read(reg::kStatus);
  env.read(reg::kDefaultRule);

  // DEFAULT_RULE follows CONFIG alone, whatever DATA holds for other commands
  env.execute(env.simple(kConfig, 0, rule_word(false, 2)));
  env.read(reg::kDefaultRule);
  env.execute(env.simple(kRWrite, 9, rule_word(true, 3)));
  env.read(reg::kDefaultRule);
  env.execute(env.simple(kRRead, 9));
  env.read(reg::kDefaultRule);

  // Counter high words come from the snapshot of the last low read
  for (int n = 0; n < kCounters; n++) {
    env.read(uint16_t(reg::kCounters + 8 * n));
    env.read(uint16_t(reg::kCounters + 8 * ((n + 3) % kCounters) + 4));
  }
  env.check_counters();
}

// Rule outcomes

void test_rule_checks(Env& env) {
  env.bring_up();
  write_rules(env);
  std::vector<Key> flows;
  for (int i = 0; i < 32; i++) {
    Key k = random_flow(env);
    k.proto = env.rng.chance(0.5) ? 17 : 6;
    flows.push_back(env.normal(k));
    env.insert_flow(flows.back(), uint16_t(i));
  }
  env.add_prefix(0x0b000000u, 8, 5);
  env.add_prefix(0x0b800000u, 9, 6);
  env.add_prefix(0x0bc00000u, 10, 7);
  random_flow_control(env);
  for (int i = 0; i < 300; i++) {
    if (i % 3 == 0) env.send(packet_of(env, env.random_key(0x00ffffffu, 0x0b000000u), 20, 100));
    else env.send(packet_of(env, flows[size_t(env.rng.range(0, 31))], 20, 100));
  }
  env.drain();
  for (uint32_t word : {rule_word(false, 1), rule_word(true, 2, true, 1), rule_word(true, 3, false, 0, true, 6)}) {
    env.set_default(word);
    for (int i = 0; i < 60; i++) env.send(packet_of(env, env.random_key(), 20, 100));
    env.drain();
  }
  env.check_counters();
}

// Random tables, commands and traffic

void test_random(Env& env) {
  env.bring_up();
  write_rules(env);
  std::vector<Key> flows;
  std::vector<PrefixSpec> prefixes;
  random_flow_control(env);
  keep_sending(env, [&] {
    const int kind = env.rng.range(0, 9);
    if (kind == 0) return malformed_packet(env);
    if (kind < 5 && !flows.empty()) {
      Key k = flows[size_t(env.rng.range(0, int(flows.size()) - 1))];
      if (env.rng.chance(0.2)) k.frag = true;
      return packet_of(env, env.normal(k), 20, 300);
    }
    if (kind < 8 && !prefixes.empty()) {
      const PrefixSpec& p = prefixes[size_t(env.rng.range(0, int(prefixes.size()) - 1))];
      Key k = env.random_key();
      k.src = p.addr | (uint32_t(env.rng.next()) & ~prefix_mask(p.len));
      return packet_of(env, env.normal(k), 20, 300);
    }
    return packet_of(env, env.random_key(), 20, 300);
  });
  for (int op = 0; op < 500; op++) {
    const int kind = env.rng.range(0, 11);
    if (op % 50 == 49) {
      env.ready_chance = env.rng.chance(0.5) ? 1.0 : 0.5;
      env.valid_gap = env.rng.chance(0.5) ? 0.0 : 0.4;
    }
    switch (kind) {
      case 0:
      case 1:
      case 2: {
        Key k = random_flow(env);
        if (env.insert_flow(k, any_rule(env)) != Host::kPlanFull) flows.push_back(k);
        break;
      }
      case 3:
        if (!flows.empty()) {
          const size_t i = size_t(env.rng.range(0, int(flows.size()) - 1));
          env.delete_flow(flows[i]);
          flows.erase(flows.begin() + long(i));
        }
        break;
      case 4:
        if (!flows.empty()) env.move_flow(flows[size_t(env.rng.range(0, int(flows.size()) - 1))]);
        break;
      case 5:
      case 6: {
        const int len = env.rng.range(0, 32);
        PrefixSpec p{uint32_t(env.rng.next()) & prefix_mask(len), len};
        if (!prefixes.empty() && env.rng.chance(0.5)) p.addr = prefixes[0].addr & prefix_mask(len);
        env.add_prefix(p.addr, p.len, any_rule(env));
        prefixes.push_back(p);
        break;
      }
      case 7:
        if (!prefixes.empty()) {
          const size_t i = size_t(env.rng.range(0, int(prefixes.size()) - 1));
          env.delete_prefix(prefixes[i].addr, prefixes[i].len);
          prefixes.erase(prefixes.begin() + long(i));
        }
        break;
      case 8: {
        const int index = env.rng.range(0, kRuleCount - 1);
        env.set_rule(index, env.rng.chance(0.5) ? rule_for(env.rng.range(0, 63)) : rule_word(true, uint8_t(env.rng.next())));
        break;
      }
      case 9: env.set_default(env.rng.chance(0.3) ? 0 : rule_word(true, uint8_t(env.rng.next()))); break;
      case 10: {
        const int level = env.rng.range(0, 6);
        env.execute(env.simple(kTRead, loc_trie(level, env.rng.range(0, level ? 4095 : 255))));
        break;
      }
      default:
        env.execute(env.simple(kXRead, loc_exact(env.rng.range(0, 1), env.rng.range(0, 1), env.rng.range(0, 511))));
        break;
    }
    env.run(uint64_t(env.rng.range(0, 60)));
  }
  env.drain();
  env.check_counters();
}

// Wake from a gated clock

uint64_t lone_latency(Env& env, bool gated) {
  const uint32_t hyst = gated ? uint32_t(env.rng.range(0, 40)) : 255;
  env.write(reg::kHyst, hyst);
  env.send(env.packet(env.random_key(), 64));
  env.drain(100);
  env.run(60);

  // The clock runs at least HYST cycles past the last beat out
  if (gated && env.clk_en_fell < env.stats.last_out + hyst)
    env.error("datapath clock stopped in cycle %llu, the last beat left in %llu and HYST is %u",
              static_cast<unsigned long long>(env.clk_en_fell), static_cast<unsigned long long>(env.stats.last_out), hyst);
  if (gated) env.note("clock stopped %llu cycles after the last beat out with HYST %u",
                      static_cast<unsigned long long>(env.clk_en_fell - env.stats.last_out), hyst);
  if (gated == env.clk_en_now) env.error("datapath clock %s before the %s packet", env.clk_en_now ? "runs" : "stopped", gated ? "gated" : "running");
  if (gated && (env.read(reg::kStatus) & reg::kStatusClkOn)) env.error("STATUS.CLK_ON 1 with the clock stopped");
  TxPacket p = env.packet(env.random_key(), 64);
  const uint64_t serial = p.serial;
  env.keep_serials.push_back(serial);
  env.send(p);
  env.drain(100);
  if (!env.kept.count(serial) || !env.kept[serial].forwarded) env.fatal("the wake packet did not leave");
  const Record& r = env.kept[serial];
  return r.out_first - r.packet.offered;
}

void test_wake(Env& env) {
  env.bring_up();
  env.set_default(rule_word(true, 8));
  line_rate(env);
  uint64_t running = 0, gated = 0;
  for (int i = 0; i < 3; i++) {
    running = std::max(running, lone_latency(env, false));
    gated = std::max(gated, lone_latency(env, true));
  }
  printf("FIGURE latency_running_64 %llu\n", static_cast<unsigned long long>(running));
  printf("FIGURE latency_gated_64 %llu\n", static_cast<unsigned long long>(gated));
  printf("FIGURE wake_extra_cycles %lld\n", static_cast<long long>(gated) - static_cast<long long>(running));
  if (gated > running + 8) env.error("a packet at a gated classifier leaves %llu cycles later than at a running one, the bound is 8", static_cast<unsigned long long>(gated - running));

  // A CMD write wakes the clock too, within the command bound
  env.run(100);
  env.set_default(rule_word(true, 9));
  env.check_counters();
}

// Clock-enabled fraction at 10% load

void test_clock_fraction(Env& env) {
  env.bring_up();
  env.set_default(rule_word(true, 4));
  env.run(400);
  env.valid_gap = 0;
  env.ready_chance = 1.0;
  env.line_bits = 2.5e9 / 80e6;  // 2.5 Gb/s at 80 MHz
  const uint64_t period = 3840;  // 1500-byte packets at a tenth of 2.5 Gb/s
  const int packets = 40;
  const uint64_t start = env.cycle + 10;
  for (int i = 0; i < packets; i++) {
    TxPacket p = env.packet(env.random_key(), 1500);
    p.not_before = start + uint64_t(i) * period + uint64_t(env.rng.range(0, 800));
    env.send(p);
  }
  while (env.cycle < start) env.tick();
  env.start_stats();
  while (env.cycle < start + uint64_t(packets) * period) env.tick();
  const double fraction = double(env.stats.clk_en) / double(env.stats.cycles);
  printf("FIGURE clock_enabled_fraction %.4f\n", fraction);
  env.note("%llu of %llu cycles with csr_clk_en high, HYST %u", static_cast<unsigned long long>(env.stats.clk_en),
           static_cast<unsigned long long>(env.stats.cycles), env.model.hyst());
  if (fraction > 0.15) env.error("the datapath clock is enabled %.1f%% of the time, the target is 15%%", 100 * fraction);
  env.line_bits = 0;
  env.drain();
  env.check_counters();
}

// Idle and full-rate windows for the gate-level power replay, which records
// the pins with +vectors=<file>

void test_power(Env& env) {
  const uint64_t idle_cycles = env.plusarg("idle_cycles", 2000);
  const uint64_t full_cycles = env.plusarg("full_cycles", 1504);
  const int length = 1500;
  const uint64_t beats = (length + 7) / 8;
  env.hold_idle_inputs = true;
  env.bring_up();

  // Every packet of 10.0.0.0/8 through one prefix, the default rule drops
  const uint16_t rule = 12;
  env.set_rule(rule, rule_word(true, 33));
  env.add_prefix(0x0a000000u, 8, rule);

  // Idle: the datapath clock stopped, no access and no traffic
  env.wait_until([&] { return !env.clk_en_now && env.cycle > env.clk_en_fell + 8; }, 2000, "the datapath clock stop");
  if (env.read(reg::kStatus) & reg::kStatusClkOn) env.error("STATUS.CLK_ON is 1 with the datapath clock stopped");
  env.run(20);
  env.start_stats();
  const uint64_t idle_from = env.cycle;
  env.run(idle_cycles);
  printf("power-window idle %llu %llu\n", static_cast<unsigned long long>(idle_from),
         static_cast<unsigned long long>(env.cycle));
  if (env.stats.clk_en) env.error("the datapath clock ran for %llu cycles of the idle window", static_cast<unsigned long long>(env.stats.clk_en));

  // Full rate: back-to-back packets, m_axis always ready, the window opens
  // once the output stream has run for a packet
  line_rate(env);
  const uint64_t packets = (full_cycles + 3 * beats) / beats + 2;
  for (uint64_t i = 0; i < packets; i++) {
    Key key = env.random_key(0x00ffffffu, 0x0a000000u);
    key.frag = false;
    env.send(env.packet(env.normal(key), length, uint8_t(env.rng.range(0, 3)), env.rng.chance(0.8)));
  }
  env.start_stats();
  env.wait_until([&] { return env.stats.out_beats >= beats; }, 20 * beats, "the first packet out");
  env.start_stats();
  const uint64_t full_from = env.cycle;
  env.run(full_cycles);
  printf("power-window full %llu %llu\n", static_cast<unsigned long long>(full_from),
         static_cast<unsigned long long>(env.cycle));
  const Stats& s = env.stats;
  if (s.in_beats != full_cycles || s.out_beats != full_cycles || s.clk_en != full_cycles)
    env.error("the full-rate window of %llu cycles took %llu beats in and %llu out with the clock on for %llu",
              static_cast<unsigned long long>(full_cycles), static_cast<unsigned long long>(s.in_beats),
              static_cast<unsigned long long>(s.out_beats), static_cast<unsigned long long>(s.clk_en));

  env.drain();
  if (env.forwarded() != packets || env.dropped())
    env.error("%llu of %llu packets forwarded, %llu dropped", static_cast<unsigned long long>(env.forwarded()),
              static_cast<unsigned long long>(packets), static_cast<unsigned long long>(env.dropped()));
  if (read_counter(env, kHitPrefix) != packets) env.error("HIT_PREFIX does not count every packet");
  env.check_counters();
}

// Table writes at a stopped clock with HYST 0

// Stage the command, let the datapath clock stop, write CMD and poll STATUS
// back to back until the command is done and the clock has stopped again.
// The clock runs until the write has been made, so it must start once and
// stop once.
void write_at_stopped_clock(Env& env, const Command& c, int offset) {
  const auto keys = c.key.regs();
  if (c.code == kXWrite)
    for (int i = 0; i < 4; i++) env.write(uint16_t(reg::kKey0 + 4 * i), keys[size_t(i)]);
  if (c.code != kConfig) env.write(reg::kLoc, c.loc);
  env.write(reg::kData, c.data);

  const uint64_t stop_limit = env.cycle + 400;
  while ((env.read(reg::kStatus) & reg::kStatusClkOn) || env.clk_en_now)
    if (env.cycle > stop_limit) env.fatal("the datapath clock did not stop before %s", command_name(c.code));
  env.run(uint64_t(env.rng.range(0, 20)));
  if (env.clk_en_now) env.fatal("test error: the datapath clock woke before %s", command_name(c.code));

  const uint64_t rises = env.clk_en_rises;
  const uint64_t access = env.cycle + 1;
  env.write(reg::kCmd, c.code);
  env.run(uint64_t(offset));
  std::string seen;
  int after = 0;
  while (after < 8) {
    const uint32_t status = env.read(reg::kStatus);
    seen += (status & reg::kStatusClkOn) ? '1' : '0';
    if (!(status & (reg::kStatusBusy | reg::kStatusClkOn))) after++;
    if (env.cycle > access + 80) env.fatal("%s did not finish with the clock stopped", command_name(c.code));
  }

  const size_t on = seen.find('1');
  const size_t off = on == std::string::npos ? on : seen.find('0', on);
  if (off != std::string::npos && seen.find('1', off) != std::string::npos)
    env.error("%s at LOC 0x%08x issued at a stopped clock: STATUS.CLK_ON read %s every 2 cycles from cycle %llu",
              command_name(c.code), c.loc, seen.c_str(), static_cast<unsigned long long>(access + 1 + uint64_t(offset)));
  if (env.clk_en_rises - rises != 1)
    env.error("%s at LOC 0x%08x issued at a stopped clock: csr_clk_en rose %llu times, expected once",
              command_name(c.code), c.loc, static_cast<unsigned long long>(env.clk_en_rises - rises));
}

void test_hyst0_writes(Env& env) {
  env.bring_up();
  env.write(reg::kHyst, 0);
  std::set<int> prefixed;
  int offset = 0;
  for (int round = 0; round < 3; round++) {
    const int rule = env.rng.range(0, kRules - 1);
    int index;
    do index = env.rng.range(0, 255);
    while (prefixed.count(index));
    prefixed.insert(index);
    const int level = env.rng.range(1, 6);
    const int node_entry = env.rng.range(0, kNodes * 16 - 1);
    const uint32_t deep = trie_word(true, uint16_t(env.rng.range(0, kRules - 1)), level < 6 && env.rng.chance(0.5),
                                    uint8_t(env.rng.next()));
    Command exact = env.simple(kXWrite, 0, kExactValid | uint32_t(rule));
    const int bank = env.rng.range(0, 1), way = env.rng.range(0, 1), row = env.rng.range(0, kRows - 1);
    exact.loc = loc_exact(bank, way, row);
    exact.key = key_on_row(env, bank, unsigned(row));

    // Each write at a stopped clock
    write_at_stopped_clock(env, env.simple(kRWrite, uint32_t(rule), rule_word(env.rng.chance(0.75), uint8_t(env.rng.next()))),
                           offset++ & 1);
    env.model.open_group();
    write_at_stopped_clock(env, env.twrite(0, index, trie_word(true, uint16_t(rule), false, 0)), offset++ & 1);
    env.model.add_prefix(uint32_t(index) << 24, 8, uint16_t(rule));
    env.model.close_group();
    env.process_pending();
    write_at_stopped_clock(env, env.twrite(level, node_entry, deep), offset++ & 1);
    write_at_stopped_clock(env, exact, offset++ & 1);
    write_at_stopped_clock(env, env.simple(kConfig, 0, rule_word(env.rng.chance(0.5), uint8_t(env.rng.next()))),
                           offset++ & 1);

    // Read back
    env.execute(env.simple(kRRead, uint32_t(rule)));
    env.execute(env.simple(kTRead, loc_trie(0, index)));
    env.execute(env.simple(kTRead, loc_trie(level, node_entry)));
    env.execute(env.simple(kXRead, exact.loc));
    env.read(reg::kDefaultRule);

    // Look up: the prefix, the exact entry and the default rule
    Key through_prefix = random_flow(env);
    through_prefix.src = uint32_t(index) << 24 | (through_prefix.src & 0x00ffffffu);
    Key through_default = random_flow(env);
    while (prefixed.count(int(through_default.src >> 24))) through_default = random_flow(env);
    env.send(packet_of(env, through_prefix, 20, 200));
    env.send(packet_of(env, exact.key, 20, 200));
    env.send(packet_of(env, through_default, 20, 200));
    env.drain(100);
  }
  env.check_counters();
}

}  // namespace

const TestTable& test_table() {
  static const TestTable table = {
      {"smoke", test_smoke},
      {"malformed", test_malformed},
      {"exact_ops", test_exact_ops},
      {"prefix_line_rate", test_prefix_line_rate},
      {"default_after_prefix", test_default_after_prefix},
      {"clear_traffic", test_clear_traffic},
      {"clear_keys", test_clear_keys},
      {"runts_command", test_runts_command},
      {"stall_runts", test_stall_runts},
      {"desc_full", test_desc_full},
      {"fragments", test_fragments},
      {"flows_1024", test_flows_1024},
      {"prefixes_256", test_prefixes_256},
      {"rate_20", test_rate_20},
      {"rate_64", test_rate_64},
      {"rate_1500", test_rate_1500},
      {"rate_mix", test_rate_mix},
      {"long_packet", test_long_packet},
      {"reset_traffic", test_reset_traffic},
      {"init_commands", test_init_commands},
      {"pslverr", test_pslverr},
      {"registers", test_registers},
      {"rule_checks", test_rule_checks},
      {"random", test_random},
      {"wake", test_wake},
      {"clock_fraction", test_clock_fraction},
      {"power", test_power},
      {"hyst0_writes", test_hyst0_writes},
  };
  return table;
}

}  // namespace pcl
