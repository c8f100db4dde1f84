// Top-level tests of al_top
#include <algorithm>
#include <cstdio>
#include <functional>
#include <initializer_list>
#include <set>
#include <string>

#include "tb_env.h"

namespace tb {

namespace {

using al::SaConfig;

constexpr int kDfCopy = 0;
constexpr int kDfSet = 1;
constexpr int kDfClear = 2;
constexpr uint64_t kSeq32Max = 0xffffffffull;

// One SA as the peer sees it, with the numbers it sends next
struct Peer {
  SaConfig cfg;
  int index = 0;
  uint64_t seq = 1;
  uint16_t ident = 0;
};

SaConfig make_cfg(Env& env, bool aes256, bool esn, bool prefrag, int df, int mtu, int ttl = 64,
                  uint64_t seq = 1) {
  SaConfig c;
  for (auto& b : c.key) b = uint8_t(env.rng.next());
  c.salt = uint32_t(env.rng.next());
  c.spi = 0x1000u + uint32_t(env.rng.next() % 0x7fff0000u);
  c.tun_src = 0xc0a80000u | uint32_t(env.rng.next() & 0xffff);
  c.tun_dst = 0xc6336400u | uint32_t(env.rng.next() & 0xff);
  c.mode = al::mode_word(aes256, esn, prefrag, df, ttl, mtu);
  c.seq = seq;
  return c;
}

void expect_status(Env& env, uint8_t got, uint8_t want, const char* what) {
  if (got != want) env.error("%s: command status %d, expected %d", what, got, want);
}

void install(Env& env, bool inbound, int index, const SaConfig& cfg) {
  expect_status(env, env.command(al::kCmdInstall, inbound, uint8_t(index), cfg), al::kStOk,
                inbound ? "inbound install" : "outbound install");
}

// Outbound SA and an inbound SA with the same key, for loopback
void install_pair(Env& env, int index, const SaConfig& cfg) {
  install(env, false, index, cfg);
  SaConfig in = cfg;
  in.seq = cfg.seq - 1;
  install(env, true, index, in);
}

Peer make_peer(Env& env, int index, bool aes256, bool esn, uint64_t top = 0) {
  Peer p;
  p.index = index;
  p.cfg = make_cfg(env, aes256, esn, false, kDfCopy, 1500, 64, top);
  p.seq = top + 1;
  install(env, true, index, p.cfg);
  return p;
}

Bytes inner(Env& env, int length, bool df = false, uint8_t tos = 0, uint8_t proto = 17) {
  return al::Model::make_inner(length, 0x0a000000u | uint32_t(env.rng.next() & 0xffff),
                               0x0a010000u | uint32_t(env.rng.next() & 0xffff), proto, tos, df,
                               uint32_t(env.rng.next()));
}

int random_size(Env& env, int lo = 20, int hi = 9198) {
  int pick = env.rng.range(0, 9);
  int size;
  if (pick < 2)
    size = env.rng.range(20, 100);
  else if (pick < 7)
    size = env.rng.range(20, 1500);
  else
    size = env.rng.range(1500, 9198);
  return std::clamp(size, lo, hi);
}

Bytes peer_packet(Peer& p, const Bytes& in, int pad_extra = 0, uint8_t next_header = 4) {
  Bytes b = al::Model::peer_encapsulate(p.cfg, in, p.seq, p.ident, 0, false, pad_extra,
                                        next_header);
  p.seq++;
  p.ident++;
  return b;
}

Bytes peer_at(Peer& p, const Bytes& in, uint64_t seq) {
  return al::Model::peer_encapsulate(p.cfg, in, seq, p.ident++, 0, false);
}

// Encrypted-region plaintext sealed by the testbench's own ESP code
Bytes peer_region(Peer& p, const Bytes& region) {
  Bytes b = esp_seal(p.cfg, region, p.seq, p.ident, 0, false, 64);
  p.seq++;
  p.ident++;
  return b;
}

void random_flow(Env& env, double src_p, double sink_p, bool long_stalls) {
  Flow src{src_p, 0.002, 5, 80};
  Flow sink{sink_p, 0.002, 20, 400};
  if (long_stalls) {
    sink.stall_prob = 0.0005;
    sink.stall_max = 3000;
  }
  env.red_in.gate.flow = src;
  env.black_in.gate.flow = src;
  env.red_out.gate.flow = sink;
  env.black_out.gate.flow = sink;
  env.exc_out.gate.flow = sink;
}

Bytes with_options(Bytes p) {
  Bytes out(p.begin(), p.begin() + 20);
  out.insert(out.end(), {1, 1, 1, 0});
  out.insert(out.end(), p.begin() + 20, p.end());
  out[0] = 0x46;
  put16(out, 2, uint16_t(out.size()));
  fix_checksum(out);
  return out;
}

Bytes as_fragment(Bytes p, int offset_units, bool mf) {
  put16(p, 6, uint16_t((mf ? 0x2000 : 0) | offset_units));
  fix_checksum(p);
  return p;
}

// ---------------------------------------------------------------------------

void t_smoke(Env& env) {
  env.reset();
  if (env.read(reg::kId) != reg::kIdValue) env.error("ID register reads wrong");
  SaConfig out = make_cfg(env, false, false, false, kDfCopy, 1500);
  install(env, false, 0, out);
  Peer peer = make_peer(env, 0, false, false);

  // the testbench's ESP code and the model's peer agree
  Bytes probe = inner(env, 100);
  Bytes a = al::Model::peer_encapsulate(peer.cfg, probe, 77, 5, 0, false);
  Bytes b = esp_seal(peer.cfg, esp_region(probe, 0, 4), 77, 5, 0, false, 64);
  if (a.size() != b.size() || !std::equal(a.begin() + 20, a.end(), b.begin() + 20))
    env.error("model peer_encapsulate and libcrypto ESP differ: %s vs %s", hex(a, 20, 48).c_str(),
              hex(b, 20, 48).c_str());

  for (int size : {64, 100, 1400, 46, 20, 333}) env.send_red(inner(env, size), 0);
  for (int size : {64, 100, 1400, 46, 20, 333}) env.send_black(peer_packet(peer, inner(env, size)));
  env.finish();
}

void t_registers(Env& env) {
  env.reset();
  bool err = false;
  if (env.read(reg::kId, &err) != reg::kIdValue || err) env.error("ID wrong or pslverr");
  if ((env.read(reg::kStatus) & 3) != 1) env.error("STATUS not INIT_DONE only after init");
  if (env.read(reg::kRasTimeout) != 1000) env.error("RAS_TIMEOUT reset value wrong");
  if (env.read(reg::kRasPrescale) != 8000) env.error("RAS_PRESCALE reset value wrong");
  if (env.read(reg::kCtrl) != 0 || env.read(reg::kIrqMask) != 0)
    env.error("CTRL or IRQ_MASK not zero after reset");
  for (uint16_t r = reg::kSaKey0; r <= reg::kSaSeqHi; r += 4)
    if (env.read(r) != 0) env.error("shadow register 0x%03x not zero after reset", r);
  env.write(reg::kRasTimeout, 0x1234);
  env.write(reg::kRasPrescale, 0xbeef);
  env.write(reg::kSaSpi, 0xdeadbeef);
  if (env.read(reg::kRasTimeout) != 0x1234 || env.read(reg::kRasPrescale) != 0xbeef ||
      env.read(reg::kSaSpi) != 0xdeadbeef)
    env.error("RW registers do not read back");
  env.write(reg::kId, 0, &err);
  if (err || env.read(reg::kId) != reg::kIdValue) env.error("write to ID not ignored quietly");
  for (uint16_t addr : {0x01C, 0x084, 0x0FC, 0x3FC, 0x580, 0xFFC}) {
    uint32_t v = env.read(addr, &err);
    if (v != 0 || !err) env.error("unlisted address 0x%03x read 0x%x, pslverr %d", addr, v, err);
  }
  for (int n = 0; n < 48; n++)
    if (env.read_counter(n) != 0) env.error("counter %d not zero after reset", n);

  // refused commands
  SaConfig c = make_cfg(env, false, false, false, kDfCopy, 1500);
  expect_status(env, env.command(al::kCmdMode, false, 3, c), al::kStNotValid, "MODE on invalid SA");
  expect_status(env, env.command(al::kCmdDelete, true, 3, c), al::kStNotValid,
                "DELETE on invalid SA");
  SaConfig bad = c;
  bad.mode = al::mode_word(false, false, false, kDfCopy, 64, 1023);
  expect_status(env, env.command(al::kCmdInstall, false, 4, bad), al::kStBadArg, "MTU 1023");
  bad.mode = al::mode_word(false, false, false, kDfCopy, 64, 9199);
  expect_status(env, env.command(al::kCmdInstall, true, 4, bad), al::kStBadArg, "MTU 9199");
  bad.mode = al::mode_word(false, false, false, 3, 64, 1500);
  expect_status(env, env.command(al::kCmdInstall, false, 4, bad), al::kStBadArg, "DF policy 3");
  expect_status(env, env.command(al::CmdOp(0), false, 4, c), al::kStBadArg, "operation 0");

  // interrupt from CMD_DONE
  env.write(reg::kIrqMask, 1);
  if (env.irq()) env.error("irq high with no status bit set");
  env.write(reg::kSaCmd, uint32_t(al::kCmdDelete) | 5u << 16);
  for (int i = 0; i < 1000 && (env.read(reg::kSaCmdStatus) & 1); i++) env.run(2);
  env.run(2);
  if (!env.irq() || !(env.read(reg::kIrqStatus) & 1)) env.error("CMD_DONE did not raise irq");
  env.write(reg::kIrqStatus, 1);
  env.run(2);
  if (env.irq() || (env.read(reg::kIrqStatus) & 1)) env.error("CMD_DONE not cleared by W1C");
  env.write(reg::kIrqMask, 0);
  al::SaConfig zero;
  // the register-level delete above, as the model sees it
  env.model.command(al::kCmdDelete, false, 5, zero);

  // busy: shadow write while a command runs is refused
  install(env, false, 1, c);
  env.write(reg::kSaCmd, uint32_t(al::kCmdInstall) | 2u << 16);
  uint32_t st = env.read(reg::kSaCmdStatus);
  if (st & 1) {
    env.write(reg::kSaSpi, 0x12345678, &err);
    if (!err) env.error("shadow write during a busy command answered without pslverr");
  } else {
    env.note("command finished before the busy check could run");
  }
  for (int i = 0; i < 1000 && (env.read(reg::kSaCmdStatus) & 1); i++) env.run(2);
  env.model.command(al::kCmdInstall, false, 2, c);
  if (env.read(reg::kSaSpi) != c.spi) env.error("shadow write during busy was not ignored");
  env.write(reg::kIrqStatus, 0xf);
  env.finish();
}

void t_loopback(Env& env, bool prefrag) {
  env.reset();
  env.budget = 4000000;
  env.loopback = true;
  random_flow(env, 0.8, 0.7, false);
  const int mtus[4] = {9198, 1500, 1024, 1492};
  for (int i = 0; i < 4; i++) {
    bool aes256 = i & 1;
    bool esn = i & 2;
    int mtu = prefrag ? mtus[(i + 1) & 3] : 9198;
    install_pair(env, i, make_cfg(env, aes256, esn, prefrag, kDfClear, mtu, 64, 1));
  }
  int count = prefrag ? 80 : 120;
  for (int n = 0; n < count; n++) {
    int sa = env.rng.range(0, 3);
    int size = random_size(env, 20, prefrag ? 5000 : 9198);
    env.send_red(inner(env, size), uint8_t(sa));
  }
  env.finish();
}

void t_loopback_post(Env& env) { t_loopback(env, false); }
void t_loopback_prefrag(Env& env) { t_loopback(env, true); }

void t_peer_inbound(Env& env) {
  env.reset();
  random_flow(env, 0.8, 0.7, false);
  std::vector<Peer> peers;
  for (int i = 0; i < 4; i++) peers.push_back(make_peer(env, 10 + i, i & 1, i & 2));
  for (int n = 0; n < 200; n++) {
    Peer& p = peers[size_t(env.rng.range(0, 3))];
    env.send_black(peer_packet(p, inner(env, random_size(env, 20, 9198), env.rng.chance(0.3),
                                        uint8_t(env.rng.next()))));
  }
  env.finish();
}

void t_postfrag(Env& env, int mtu) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 7, make_cfg(env, true, false, false, kDfClear, mtu, 33));
  install(env, false, 8, make_cfg(env, false, false, false, kDfCopy, mtu, 200));
  // sizes around the MTU boundary, then random ones
  for (int size = mtu - 60; size <= mtu - 44 && size <= 9198; size++)
    env.send_red(inner(env, size), 7);
  for (int n = 0; n < 40; n++) env.send_red(inner(env, random_size(env), env.rng.chance(0.2)), 7);
  for (int n = 0; n < 6; n++) env.send_red(inner(env, random_size(env)), 8);
  env.finish();
}

void t_postfrag_1024(Env& env) { t_postfrag(env, 1024); }
void t_postfrag_1492(Env& env) { t_postfrag(env, 1492); }
void t_postfrag_1500(Env& env) { t_postfrag(env, 1500); }
void t_postfrag_9198(Env& env) { t_postfrag(env, 9198); }

void t_prefrag(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 1, make_cfg(env, false, false, true, kDfClear, 1024));
  install(env, false, 2, make_cfg(env, true, true, true, kDfCopy, 1500));
  for (int sa : {1, 2}) {
    for (int n = 0; n < 8; n++) env.send_red(inner(env, random_size(env)), uint8_t(sa));
    env.send_red(inner(env, 9198), uint8_t(sa));
    env.send_red(as_fragment(inner(env, 3000), 100, true), uint8_t(sa));
    env.send_red(as_fragment(inner(env, 2501), 400, false), uint8_t(sa));
    env.send_red(with_options(inner(env, 3000)), uint8_t(sa));
    env.send_red(with_options(inner(env, 300)), uint8_t(sa));
  }
  env.finish();
}

void t_df_policy(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  int index = 0;
  for (int df : {kDfCopy, kDfSet, kDfClear})
    for (bool prefrag : {false, true}) {
      install(env, false, index, make_cfg(env, index & 1, false, prefrag, df, 1500));
      index++;
    }
  for (int n = 0; n < 48; n++) {
    int sa = n % 6;
    bool big = (n / 6) & 1;
    bool df = (n / 12) & 1;
    env.send_red(inner(env, big ? env.rng.range(1460, 4000) : env.rng.range(20, 1400), df),
                 uint8_t(sa));
  }
  env.finish();
}

void t_esn(Env& env) {
  env.reset();
  env.loopback = true;
  random_flow(env, 0.9, 0.8, false);
  // across the 2^32 boundary with ESN on, and plain counting with it off
  install_pair(env, 0, make_cfg(env, false, true, false, kDfCopy, 9198, 64, kSeq32Max - 4));
  install_pair(env, 1, make_cfg(env, true, true, true, kDfCopy, 1024, 64, kSeq32Max - 1));
  install_pair(env, 2, make_cfg(env, true, false, false, kDfCopy, 9198, 64, 1000));
  for (int n = 0; n < 30; n++) {
    int sa = n % 3;
    env.send_red(inner(env, sa == 1 ? env.rng.range(20, 2500) : random_size(env, 20, 4000)),
                 uint8_t(sa));
  }
  // inbound with the high word inferred near the boundary
  Peer p = make_peer(env, 20, true, true, kSeq32Max - 2);
  for (int n = 0; n < 8; n++) env.send_black(peer_packet(p, inner(env, env.rng.range(20, 600))));
  env.send_black(peer_at(p, inner(env, 80), kSeq32Max - 10));
  env.send_black(peer_at(p, inner(env, 80), kSeq32Max + 2));
  env.finish();
}

// A low word below the window infers the next high word (RFC 4303, A2.2)
void t_esn_window_wrap(Env& env) {
  env.reset();
  Peer p = make_peer(env, 21, false, true, 0x1fffffff0ull);
  // One packet at a time, so each pre-check sees the window that the packet
  // before it left; in flight together the outcome may differ (interface.rst)
  for (uint64_t s : {0x1fffffff1ull, 0x200000180ull, 0x200000054ull, 0x200000081ull}) {
    env.send_black(peer_at(p, inner(env, 60), s));
    env.wait_sources();
    env.run(600);
  }
  env.finish();
}

void t_rollover(Env& env) {
  env.reset();
  env.write(reg::kIrqMask, 1u << 3);
  install(env, false, 0, make_cfg(env, false, false, false, kDfCopy, 1500, 64, kSeq32Max - 2));
  install(env, false, 1, make_cfg(env, true, false, true, kDfClear, 1024, 64, kSeq32Max - 1));
  for (int n = 0; n < 6; n++) env.send_red(inner(env, 200 + n), 0);
  env.send_red(inner(env, 2500), 1);  // needs three pieces, only two numbers left
  env.send_red(inner(env, 500), 1);
  env.send_red(inner(env, 500), 1);
  env.send_red(inner(env, 500), 1);
  env.wait_sources();
  env.run(3000);
  if (!env.irq()) env.error("irq not raised for SA_EXPIRED");
  if (!(env.read(reg::kIrqStatus) & 8)) env.error("IRQ_STATUS.SA_EXPIRED not set");
  env.write(reg::kIrqStatus, 8);
  env.run(2);
  if (env.irq()) env.error("irq still high after clearing SA_EXPIRED");
  // a new install starts the SA again
  install(env, false, 0, make_cfg(env, false, false, false, kDfCopy, 1500, 64, 5));
  for (int n = 0; n < 3; n++) env.send_red(inner(env, 100), 0);
  env.finish();
}

void t_invalid_sa(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 3, make_cfg(env, false, false, false, kDfCopy, 1500));
  Peer p = make_peer(env, 3, false, false);
  Peer ghost;
  ghost.cfg = make_cfg(env, false, false, false, kDfCopy, 1500);
  for (int n = 0; n < 24; n++) {
    int kind = n % 3;
    env.send_red(inner(env, env.rng.range(20, 1400)), uint8_t(kind == 0 ? 3 : 100 + n));
    env.send_black(kind == 0 ? peer_packet(p, inner(env, 300)) : peer_packet(ghost, inner(env, 90)));
  }
  env.finish();
}

void t_red_oversize(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 2, make_cfg(env, true, false, false, kDfClear, 1500));
  for (int n = 0; n < 12; n++) {
    // Whole oversize packets, oversize headers on short frames, and good
    // packets between them that must still flow
    const int kind = n % 3;
    if (kind == 0) {
      env.send_red(inner(env, env.rng.range(9199, 9400)), 2);
    } else if (kind == 1) {
      Bytes head = inner(env, env.rng.range(9199, 16000));
      head.resize(size_t(env.rng.range(20, 200)));
      env.send_red(head, 2);
    } else {
      env.send_red(inner(env, env.rng.range(20, 1400)), 2);
    }
  }
  env.finish();
}

void t_bad_icv(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  Peer p = make_peer(env, 4, true, false);
  Peer q = make_peer(env, 5, false, true);
  for (int n = 0; n < 30; n++) {
    Peer& x = (n & 1) ? p : q;
    Bytes b = peer_packet(x, inner(env, env.rng.range(20, 2000)));
    switch (n % 5) {
      case 1: b[b.size() - 1 - size_t(env.rng.range(0, 15))] ^= 0x01; break;  // ICV
      case 2: b[36 + size_t(env.rng.range(0, 15))] ^= 0x80; break;            // ciphertext
      case 3: b[20 + 8 + size_t(env.rng.range(0, 7))] ^= 0x10; break;          // IV
      default: break;
    }
    env.send_black(b);
  }
  env.finish();
}

void t_bad_padding(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  Peer p = make_peer(env, 6, false, false);
  for (int n = 0; n < 24; n++) {
    Bytes in = inner(env, env.rng.range(20, 1200));
    switch (n % 6) {
      case 0: env.send_black(peer_packet(p, in)); break;
      case 1: env.send_black(peer_packet(p, in, 4 * env.rng.range(1, 60))); break;
      case 2: {
        Bytes r = esp_region(in, 8, 4);
        r[in.size() + size_t(env.rng.range(0, 7))] ^= 0x20;  // one wrong padding byte
        env.send_black(peer_region(p, r));
        break;
      }
      case 3: {
        Bytes r = esp_region(in, 0, 4);
        r[r.size() - 2] = uint8_t(std::min<size_t>(255, r.size() - 1));  // longer than the region
        env.send_black(peer_region(p, r));
        break;
      }
      case 4: {
        Bytes r = esp_region(in, 4, 4);
        std::swap(r[in.size()], r[in.size() + 1]);  // padding 2, 1, ...
        env.send_black(peer_region(p, r));
        break;
      }
      default: env.send_black(peer_packet(p, in, 252 - int((2 - in.size()) & 3))); break;
    }
  }
  env.finish();
}

void t_dummy(Env& env) {
  env.reset();
  Peer p = make_peer(env, 7, true, false);
  for (int n = 0; n < 16; n++) {
    if (n % 2) {
      Bytes junk(size_t(env.rng.range(1, 300)));
      for (auto& b : junk) b = uint8_t(env.rng.next());
      env.send_black(peer_packet(p, junk, 0, 59));
    } else {
      env.send_black(peer_packet(p, inner(env, env.rng.range(20, 900))));
    }
  }
  env.finish();
}

void t_bad_next_header(Env& env) {
  env.reset();
  Peer p = make_peer(env, 8, false, false);
  const uint8_t headers[] = {0, 6, 17, 41, 58, 60, 255, 4};
  for (int n = 0; n < 16; n++)
    env.send_black(peer_packet(p, inner(env, env.rng.range(20, 700)), 0, headers[n % 8]));
  env.finish();
}

void t_bad_inner(Env& env) {
  env.reset();
  Peer p = make_peer(env, 9, false, false);
  for (int n = 0; n < 18; n++) {
    Bytes in = inner(env, env.rng.range(40, 900));
    switch (n % 6) {
      case 1: in[0] = 0x65; break;                                // version 6
      case 2: in[0] = 0x44; fix_checksum(in); break;              // IHL 4
      case 3: in[10] ^= 0x01; break;                              // checksum
      case 4: put16(in, 2, uint16_t(in.size() - 8)); fix_checksum(in); break;  // total length short
      case 5: put16(in, 2, uint16_t(in.size() + 4)); fix_checksum(in); break;  // total length long
      default: break;
    }
    env.send_black(peer_packet(p, in));
  }
  env.finish();
}

void t_red_short_long(Env& env) {
  env.reset();
  random_flow(env, 0.8, 0.8, false);
  install(env, false, 0, make_cfg(env, false, false, false, kDfClear, 1500));
  install(env, false, 1, make_cfg(env, true, false, true, kDfClear, 1024));
  for (int n = 0; n < 40; n++) {
    uint8_t sa = uint8_t(n & 1);
    Bytes in = inner(env, n % 4 == 0 ? env.rng.range(20, 60) : random_size(env, 20, 6000));
    switch (n % 5) {
      case 1:  // Ethernet padding or longer tail
        for (int k = env.rng.range(1, 30); k > 0; k--) in.push_back(uint8_t(env.rng.next()));
        break;
      case 2:  // ends before the total length
        in.resize(size_t(env.rng.range(21, int(in.size()) - 1 > 21 ? int(in.size()) - 1 : 21)));
        break;
      case 3:  // ends inside the header
        in.resize(size_t(env.rng.range(1, 19)));
        break;
      default: break;
    }
    env.send_red(in, sa);
  }
  // a 40-byte packet in a minimum Ethernet frame
  Bytes small = inner(env, 40);
  small.resize(46, 0);
  env.send_red(small, 0);
  env.finish();
}

void t_black_short_long(Env& env) {
  env.reset();
  random_flow(env, 0.8, 0.8, false);
  Peer p = make_peer(env, 11, false, false);
  for (int n = 0; n < 30; n++) {
    Bytes b = peer_packet(p, inner(env, random_size(env, 20, 4000)));
    switch (n % 4) {
      case 1:
        for (int k = env.rng.range(1, 40); k > 0; k--) b.push_back(uint8_t(env.rng.next()));
        break;
      case 2: b.resize(size_t(env.rng.range(20, int(b.size()) - 1))); break;
      case 3: b.resize(size_t(env.rng.range(1, 19))); break;
      default: break;
    }
    env.send_black(b);
  }
  // a whole unfragmented packet of the largest inner size
  env.send_black(peer_packet(p, inner(env, 9198)));
  env.finish();
}

void t_black_bogus_length(Env& env) {
  env.reset();
  Peer p = make_peer(env, 12, true, false);
  Bytes b = peer_packet(p, inner(env, 200));
  b.resize(100);
  put16(b, 2, 60000);
  fix_checksum(b);
  env.send_black(b);
  for (int n = 0; n < 10; n++) env.send_black(peer_packet(p, inner(env, env.rng.range(20, 3000))));
  env.wait_sources(200000);
  env.finish();
}

void t_malformed_outer(Env& env) {
  env.reset();
  Peer p = make_peer(env, 13, false, false);
  for (int n = 0; n < 22; n++) {
    Bytes b = peer_packet(p, inner(env, env.rng.range(20, 500)));
    switch (n % 11) {
      case 1: b[0] = 0x65; fix_checksum(b); break;
      case 2: b[0] = 0x44; fix_checksum(b); break;
      case 3: b[11] ^= 0x40; break;
      case 4: put16(b, 2, 16); fix_checksum(b); break;
      case 5: put16(b, 2, 9473); fix_checksum(b); break;
      case 6: b.resize(12); break;
      case 7: b[9] = 17; fix_checksum(b); break;
      case 8: b[9] = 6; b.resize(40); put16(b, 2, 40); fix_checksum(b); break;
      case 9: b = as_fragment(b, 0, true); break;
      case 10: b = with_options(b); break;
      default: break;
    }
    env.send_black(b);
  }
  env.finish();
}

void t_replay(Env& env) {
  env.reset();
  Peer p = make_peer(env, 14, false, false);
  Peer e = make_peer(env, 15, true, true, 0x1fffffff0ull);
  const uint64_t order[] = {1,   2,   3,   3,   5,   4,   4,   2,   300, 10,  44,  45,
                            299, 301, 301, 44,  1000, 745, 744, 746, 745, 999, 1001, 1001,
                            1002, 1003, 1002, 1000};
  for (uint64_t s : order) {
    Bytes in = inner(env, env.rng.range(20, 400));
    env.send_black(peer_at(p, in, s));
  }
  // copies in flight together, back to back
  for (uint64_t s = 1100; s < 1110; s++) {
    Bytes b = peer_at(p, inner(env, 60), s);
    env.send_black(b);
    env.send_black(b);
  }
  // ESN packets one at a time, because the inferred high word depends on the
  // window that the pre-check saw
  for (uint64_t s : {1ull, 2ull, 3ull, 2ull, 400ull, 100ull, 144ull, 145ull, 401ull, 145ull}) {
    env.send_black(peer_at(e, inner(env, 100), e.cfg.seq + s));
    env.wait_sources();
    env.run(600);
  }
  env.finish();
}

// Cases from the replay rule models

void t_replay_commit_recheck(Env& env) {
  env.reset();
  Peer p = make_peer(env, 40, false, false);
  Peer q = make_peer(env, 41, false, false);
  env.send_black(peer_at(p, inner(env, 20), 300));
  env.send_black(peer_at(p, inner(env, 20), 44));
  env.wait_sources();
  env.run(500);
  Bytes copy = peer_at(q, inner(env, 20), 100);
  env.send_black(copy);
  env.send_black(peer_at(q, inner(env, 20), 400));
  env.send_black(copy);
  env.finish();
}

void t_replay_install_sweep(Env& env) {
  env.reset();
  for (int offset = -40; offset <= 40; offset++) {
    int index = 100 + offset;
    Peer old = make_peer(env, index, false, false);
    Bytes packet = peer_at(old, inner(env, 20), 1);
    SaConfig fresh = make_cfg(env, false, false, false, kDfCopy, 1500, 64, 0);
    fresh.spi = old.cfg.spi;
    env.write_shadows(fresh);
    uint64_t release = env.cycle + 60;
    uint64_t last = release + (packet.size() + 7) / 8 - 1;
    env.send_black(packet, release);
    env.run_until(last + uint64_t(offset) - 1);
    expect_status(env, env.issue_command(al::kCmdInstall, true, uint8_t(index), fresh), al::kStOk,
                  "install during packet 1");
    env.run(300);
    Peer next;
    next.cfg = fresh;
    Bytes again = peer_at(next, inner(env, 20), 1);
    env.send_black(again);
    env.send_black(again);
    env.wait_sources();
    env.run(300);
  }
  env.finish();
}

void t_replay_back_to_back(Env& env) {
  env.reset();
  Peer p = make_peer(env, 42, true, false);
  std::vector<Bytes> packets;
  for (uint64_t s = 1; s <= 8; s++) packets.push_back(peer_at(p, inner(env, 20), s));
  for (const Bytes& b : packets) env.send_black(b);
  for (const Bytes& b : packets) env.send_black(b);
  env.finish();
}

void t_rekey_out(Env& env) {
  env.reset();
  random_flow(env, 1.0, 0.6, false);
  SaConfig old_cfg = make_cfg(env, false, false, false, kDfCopy, 1500);
  install(env, false, 0, old_cfg);
  install(env, false, 1, make_cfg(env, true, false, false, kDfCopy, 1500));
  for (int n = 0; n < 40; n++) env.send_red(inner(env, env.rng.range(20, 1400)), uint8_t(n % 3 ? 0 : 1));
  while (env.red_in.packets_done < 12) env.tick();
  // new SPI and key, sequence restarts at 1
  install(env, false, 0, make_cfg(env, true, false, false, kDfCopy, 1500, 64, 1));
  for (int n = 0; n < 10; n++) env.send_red(inner(env, env.rng.range(20, 1400)), 0);
  while (env.red_in.packets_done < 45) env.tick();
  // same SPI, new key
  SaConfig same = make_cfg(env, false, false, false, kDfCopy, 1500, 64, 1);
  same.spi = old_cfg.spi;
  install(env, false, 0, same);
  for (int n = 0; n < 10; n++) env.send_red(inner(env, env.rng.range(20, 1400)), 0);
  env.finish();
}

void t_rekey_in(Env& env) {
  env.reset();
  Peer p = make_peer(env, 16, true, false);
  env.red_out.gate.hold_off = true;
  for (int n = 0; n < 36; n++) env.send_black(peer_packet(p, inner(env, 1400)));
  env.run(4000);
  // same SPI and a new key while old packets sit in the engine
  Peer fresh;
  fresh.index = 16;
  fresh.cfg = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
  fresh.cfg.spi = p.cfg.spi;
  install(env, true, 16, fresh.cfg);
  env.red_out.gate.hold_off = false;
  for (int n = 0; n < 10; n++) env.send_black(peer_packet(fresh, inner(env, 500)));
  env.finish();
  if (env.final_counters[al::kDecStale] == 0)
    env.error("no old-generation packet was dropped as DEC_STALE");
}

void t_mode_update(Env& env) {
  env.reset();
  random_flow(env, 1.0, 0.7, false);
  SaConfig c = make_cfg(env, true, false, false, kDfCopy, 9198, 64);
  install(env, false, 2, c);
  for (int n = 0; n < 30; n++) env.send_red(inner(env, env.rng.range(900, 3000)), 2);
  while (env.red_in.packets_done < 10) env.tick();
  SaConfig m = c;
  m.mode = al::mode_word(true, false, false, kDfClear, 99, 1024);
  expect_status(env, env.command(al::kCmdMode, false, 2, m), al::kStOk, "outbound MODE");
  for (int n = 0; n < 5; n++) env.send_red(inner(env, env.rng.range(900, 3000)), 2);
  while (env.red_in.packets_done < 25) env.tick();
  m.mode = al::mode_word(true, false, true, kDfClear, 150, 1500);
  expect_status(env, env.command(al::kCmdMode, false, 2, m), al::kStOk, "outbound MODE");
  for (int n = 0; n < 5; n++) env.send_red(inner(env, env.rng.range(900, 3000)), 2);

  // inbound: the window survives a mode update
  Peer p = make_peer(env, 17, false, false);
  for (int n = 0; n < 12; n++) env.send_black(peer_packet(p, inner(env, 400)));
  SaConfig im = p.cfg;
  im.mode = al::mode_word(false, false, true, kDfSet, 10, 2000);
  expect_status(env, env.command(al::kCmdMode, true, 17, im), al::kStOk, "inbound MODE");
  for (uint64_t s : {3ull, 7ull, 12ull, 13ull, 13ull, 1ull}) env.send_black(peer_at(p, inner(env, 200), s));
  env.finish();
}

void t_delete_reinstall(Env& env) {
  env.reset();
  Peer p = make_peer(env, 3, false, false);
  install(env, false, 2, make_cfg(env, false, false, false, kDfCopy, 1500));
  for (int n = 0; n < 6; n++) {
    env.send_black(peer_packet(p, inner(env, 300)));
    env.send_red(inner(env, 300), 2);
  }
  env.drain();
  SaConfig none;
  expect_status(env, env.command(al::kCmdDelete, true, 3, none), al::kStOk, "inbound DELETE");
  expect_status(env, env.command(al::kCmdDelete, false, 2, none), al::kStOk, "outbound DELETE");
  SaConfig mode_only = make_cfg(env, false, false, false, kDfCopy, 1500);
  expect_status(env, env.command(al::kCmdMode, false, 2, mode_only), al::kStNotValid,
                "MODE after DELETE");
  for (int n = 0; n < 4; n++) {
    env.send_black(peer_packet(p, inner(env, 300)));
    env.send_red(inner(env, 300), 2);
  }
  env.drain();
  // the freed SPI goes to another SA
  Peer q;
  q.index = 7;
  q.cfg = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
  q.cfg.spi = p.cfg.spi;
  install(env, true, 7, q.cfg);
  install(env, false, 2, make_cfg(env, true, false, false, kDfCopy, 1500));
  for (int n = 0; n < 6; n++) {
    env.send_black(peer_packet(q, inner(env, 300)));
    env.send_red(inner(env, 300), 2);
  }
  env.finish();
}

void t_rekey_refused(Env& env) {
  env.reset();
  Peer a = make_peer(env, 1, false, false);
  Peer b = make_peer(env, 2, false, false);
  SaConfig out = make_cfg(env, false, false, false, kDfCopy, 1500);
  install(env, false, 0, out);
  for (int n = 0; n < 4; n++) {
    env.send_black(peer_packet(a, inner(env, 200)));
    env.send_red(inner(env, 200), 0);
  }
  env.drain();
  SaConfig dup = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
  dup.spi = b.cfg.spi;
  expect_status(env, env.command(al::kCmdInstall, true, 1, dup), al::kStDupSpi, "duplicate SPI");
  SaConfig bad = make_cfg(env, true, false, false, kDfCopy, 1000);
  expect_status(env, env.command(al::kCmdInstall, false, 0, bad), al::kStBadArg, "bad MTU rekey");
  for (int n = 0; n < 4; n++) {
    env.send_black(peer_packet(a, inner(env, 200)));
    env.send_black(peer_packet(b, inner(env, 200)));
    env.send_red(inner(env, 200), 0);
  }
  env.drain();
  // reinstall with its own SPI is allowed
  SaConfig again = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
  again.spi = a.cfg.spi;
  install(env, true, 1, again);
  a.cfg = again;
  a.seq = 1;
  for (int n = 0; n < 3; n++) env.send_black(peer_packet(a, inner(env, 200)));
  env.finish();
}

// Ethernet frames of one size both ways at 2.5 Gb/s under AES-256, counting
// the wire gap of 20 bytes, so a 64-byte frame comes every 21.5 cycles
void line_rate(Env& env, int frame_bytes, int count) {
  env.reset();
  env.budget = 600000;
  install(env, false, 0, make_cfg(env, true, false, false, kDfClear, 1492));
  Peer p = make_peer(env, 0, true, false);
  int packet_bytes = frame_bytes - 18;
  uint64_t start = env.cycle + 50;
  env.black_out.gate.flow = Flow{0.5, 0, 0, 0};
  for (int n = 0; n < count; n++) {
    uint64_t at = start + uint64_t(n) * uint64_t(frame_bytes + 20) * 256 / 1000;
    env.send_red(inner(env, packet_bytes), 0, at);
    env.send_black(peer_packet(p, inner(env, packet_bytes)), at);
  }
  env.red_in.stalled_cycles = 0;
  env.black_in.stalled_cycles = 0;
  while (env.red_in.packets_done < 20) env.tick();
  env.black_out.gate.flow = Flow();
  env.wait_sources();
  if (env.red_in.stalled_cycles)
    env.error("red in held tready low for %llu cycles with tvalid high at the rated load",
              static_cast<unsigned long long>(env.red_in.stalled_cycles));
  env.note("black in stalled %llu cycles",
           static_cast<unsigned long long>(env.black_in.stalled_cycles));
  env.finish();
}

void t_red_backpressure(Env& env) { line_rate(env, 64, 1500); }
void t_line_rate_512(Env& env) { line_rate(env, 512, 300); }
void t_line_rate_1518(Env& env) { line_rate(env, 1518, 150); }

void t_black_out_stall(Env& env) {
  env.reset();
  for (int sa = 0; sa < 4; sa++) install(env, false, sa, make_cfg(env, sa & 1, false, false, kDfCopy, 1500));
  uint64_t start = env.cycle + 20;
  for (int n = 0; n < 400; n++)
    env.send_red(inner(env, 46), uint8_t(env.rng.range(0, 3)), start + uint64_t(n) * 43 / 2);
  while (env.red_in.packets_done < 100) env.tick();
  env.black_out.gate.hold_off = true;
  env.run(300);
  env.black_out.gate.hold_off = false;
  while (env.red_in.packets_done < 250) env.tick();
  env.black_out.gate.hold_off = true;
  env.run(300);
  env.black_out.gate.hold_off = false;
  env.finish();
}

void t_exc_overflow(Env& env) {
  env.reset();
  env.exc_out.gate.hold_off = true;
  Peer p = make_peer(env, 0, false, false);
  for (int n = 0; n < 90; n++) {
    Bytes b = peer_packet(p, inner(env, env.rng.range(60, 300)));
    b[9] = 17;
    fix_checksum(b);
    env.send_black(b);
  }
  env.wait_sources();
  env.run(2000);
  uint32_t st = env.read(reg::kIrqStatus);
  if ((st & 6) != 6) env.error("IRQ_STATUS 0x%x, expected EXC_QUEUED and EXC_LOST set", st);
  for (int n = 0; n < 4; n++) env.send_black(peer_packet(p, inner(env, 100)));
  env.finish();
  if (env.final_counters[al::kExcLost] == 0) env.error("no exception report was lost");
}

void reset_round(Env& env, bool first_out_heavy) {
  SaConfig out = make_cfg(env, true, false, false, kDfCopy, 1500);
  install(env, false, 0, out);
  Peer p = make_peer(env, 0, false, false);
  random_flow(env, 0.9, 0.7, false);
  for (int n = 0; n < 30; n++) {
    env.send_red(inner(env, first_out_heavy ? 1400 : 200), 0);
    env.send_black(peer_packet(p, inner(env, first_out_heavy ? 200 : 1400)));
  }
  env.run(uint64_t(env.rng.range(1500, 4000)));
  env.reset_assert();
  env.run(uint64_t(env.rng.range(2, 10)));

  // a beat on each input and an APB read in the first cycle out of reset
  env.red_in.gate.flow = Flow();
  env.black_in.gate.flow = Flow();
  env.send_red(inner(env, 120), 200);
  Peer ghost;
  ghost.cfg = make_cfg(env, false, false, false, kDfCopy, 1500);
  env.send_black(peer_packet(ghost, inner(env, 120)));
  env.reset_release();
  uint32_t id = env.read(reg::kId);
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave 0x%08x", id);
  if (env.read(reg::kStatus) & 1) env.note("INIT_DONE already set two cycles after reset");
  env.wait_init();
}

void t_reset_mid(Env& env) {
  env.reset();
  reset_round(env, true);
  reset_round(env, false);
  SaConfig out = make_cfg(env, false, true, false, kDfCopy, 1500);
  install(env, false, 1, out);
  Peer p = make_peer(env, 1, true, false);
  for (int n = 0; n < 12; n++) {
    env.send_red(inner(env, env.rng.range(20, 1500)), 1);
    env.send_black(peer_packet(p, inner(env, env.rng.range(20, 1500))));
  }
  env.finish();
}

// Power control under traffic: the defaults, every hysteresis at 0, or
// PWR_FORCE and the hysteresis registers rewritten at random times
enum class PowerMode { kDefault, kHysteresisZero, kRewrite };

void write_hysteresis(Env& env, uint32_t domains, uint32_t lanes) {
  for (int d = 0; d < reg::kPwrDomains; d++) env.write(uint16_t(reg::kPwrHyst0 + 4 * d), domains);
  env.write(reg::kPwrLaneHyst, lanes);
}

void rewrite_power(Env& env) {
  int writes = 0;
  while (!env.sources_idle()) {
    env.run(uint64_t(env.rng.range(1, 1500)));
    bool zero = env.rng.chance(0.3);
    switch (env.rng.range(0, 2)) {
      case 0:
        env.write(reg::kPwrForce, zero ? 0 : uint32_t(env.rng.next() & 0x1ff));
        break;
      case 1:
        env.write(reg::kPwrLaneHyst, zero ? 0 : uint32_t(env.rng.range(0, 255)));
        break;
      default: {
        int most = env.rng.chance(0.2) ? 65535 : 64;
        env.write(uint16_t(reg::kPwrHyst0 + 4 * env.rng.range(0, reg::kPwrDomains - 1)),
                  zero ? 0 : uint32_t(env.rng.range(0, most)));
        break;
      }
    }
    writes++;
  }
  env.note("%d power register writes during traffic", writes);
}

constexpr int kRasPages = 512;
constexpr int kScanCycles = 200;
constexpr int kFillDatagrams = 14;
constexpr int kJumboInner = 9198;
constexpr int kFillLastInner = 7860;  // 7,896 ESP bytes, 31 pages after 13 of 37

struct RasTimer {
  int ticks = 1000;
  int prescale = 8000;
  // A datagram has timed out by then, scan included
  uint64_t span() const { return uint64_t(ticks + 1) * uint64_t(prescale) + kScanCycles; }
};

RasTimer program_timer(Env& env, int ticks, int prescale) {
  env.set_ras_timer(uint16_t(ticks), uint16_t(prescale));
  RasTimer t;
  t.ticks = ticks;
  t.prescale = prescale;
  return t;
}

// Payload bytes [first, last) of a whole outer packet as one fragment
Bytes piece(const Bytes& packet, size_t first, size_t last, bool mf) {
  Bytes out(packet.begin(), packet.begin() + 20);
  out.insert(out.end(), packet.begin() + long(20 + first), packet.begin() + long(20 + last));
  put16(out, 2, uint16_t(out.size()));
  put16(out, 6, uint16_t((mf ? 0x2000 : 0) | (first / 8)));
  fix_checksum(out);
  return out;
}

// A fragment at any offset with filler payload, under another packet's header
Bytes piece_at(Env& env, const Bytes& packet, size_t first, size_t length, bool mf) {
  Bytes out(packet.begin(), packet.begin() + 20);
  for (size_t i = 0; i < length; i++) out.push_back(uint8_t(env.rng.next()));
  put16(out, 2, uint16_t(out.size()));
  put16(out, 6, uint16_t((mf ? 0x2000 : 0) | (first / 8)));
  fix_checksum(out);
  return out;
}

// Halves of a whole outer packet, split on an 8-byte boundary
std::pair<Bytes, Bytes> halves(const Bytes& packet) {
  size_t end = packet.size() - 20;
  size_t cut = (end / 2) & ~size_t(7);
  return {piece(packet, 0, cut, true), piece(packet, cut, end, false)};
}

// Waits one timeout after black in has gone quiet, so that every open or
// poisoned datagram has timed out, and lets the model do the same
void expire(Env& env, const RasTimer& timer) {
  env.wait_sources();
  env.run(timer.span());
  env.settle_inbound();
  env.model.ras_timeout();
}

// Sends a peer packet as two or three fragments in random order
void send_black_fragments(Env& env, const Bytes& packet) {
  size_t end = packet.size() - 20;
  int count = env.rng.range(2, 3);
  std::vector<size_t> cuts{0};
  for (int k = 1; k < count; k++) cuts.push_back((end * size_t(k) / size_t(count)) & ~size_t(7));
  cuts.push_back(end);
  std::vector<Bytes> pieces;
  for (size_t k = 0; k + 1 < cuts.size(); k++)
    if (cuts[k] < cuts[k + 1])
      pieces.push_back(piece(packet, cuts[k], cuts[k + 1], k + 2 < cuts.size()));
  for (size_t k = pieces.size(); k > 1; k--)
    std::swap(pieces[k - 1], pieces[size_t(env.rng.range(0, int(k) - 1))]);
  for (const Bytes& b : pieces) env.send_black(b);
}

void random_mixed(Env& env, int rounds, bool heavy_stalls,
                  PowerMode power = PowerMode::kDefault, bool reassembly = false) {
  env.reset();
  env.budget = 8000000;
  env.loopback = true;
  if (power == PowerMode::kHysteresisZero) write_hysteresis(env, 0, 0);
  // Post-fragmented packets that al_enc aborts come back incomplete, so their
  // datagrams are left to time out at the end
  RasTimer timer;
  if (reassembly) {
    env.set_ras_enable(true);
    timer = program_timer(env, 100, 1000);
  }
  if (heavy_stalls) {
    Flow src{0.5, 0.003, 50, 1500};
    Flow sink{0.4, 0.003, 100, 4000};
    env.red_in.gate.flow = src;
    env.black_in.gate.flow = src;
    env.red_out.gate.flow = sink;
    env.black_out.gate.flow = sink;
    env.exc_out.gate.flow = sink;
  } else {
    random_flow(env, 0.7, 0.6, true);
  }
  const int mtus[4] = {1024, 1492, 1500, 9198};
  for (int i = 0; i < 6; i++) {
    bool aes256 = env.rng.chance(0.5);
    bool esn = env.rng.chance(0.5);
    bool prefrag = env.rng.chance(0.4);
    int df = env.rng.range(0, 2);
    install_pair(env, i, make_cfg(env, aes256, esn, prefrag, df, mtus[env.rng.range(0, 3)],
                                  env.rng.range(1, 255), esn ? kSeq32Max - 20 : 1));
  }
  std::vector<Peer> peers;
  for (int i = 0; i < 3; i++) peers.push_back(make_peer(env, 30 + i, i & 1, i == 2));
  for (int n = 0; n < rounds; n++) {
    // outbound
    Bytes in = inner(env, random_size(env), env.rng.chance(0.3), uint8_t(env.rng.next()));
    int kind = env.rng.range(0, 19);
    uint8_t sa = uint8_t(env.rng.range(0, 5));
    if (kind == 0) sa = 77;
    if (kind == 1) in.resize(size_t(env.rng.range(1, int(in.size()))));
    if (kind == 2 || kind == 3)
      for (int k = env.rng.range(1, 20); k > 0; k--) in.push_back(0);
    env.send_red(in, sa);

    // inbound from the peers
    Peer& p = peers[size_t(env.rng.range(0, 2))];
    Bytes b = peer_packet(p, inner(env, random_size(env, 20, 4000)));
    kind = env.rng.range(0, 19);
    if (kind == 0) b[b.size() - 3] ^= 4;
    if (kind == 1) b.resize(size_t(env.rng.range(1, int(b.size()))));
    if (kind == 2) {
      b[9] = 17;
      fix_checksum(b);
    }
    if (reassembly && kind >= 4 && b.size() > 64 && env.rng.chance(0.5)) {
      send_black_fragments(env, b);
    } else {
      env.send_black(b);
      if (kind == 3) env.send_black(b);
    }
  }
  if (power == PowerMode::kRewrite) rewrite_power(env);
  if (reassembly) expire(env, timer);
  env.finish();
}

void t_random_mixed(Env& env) { random_mixed(env, 400, false); }
void t_random_stalls(Env& env) { random_mixed(env, 150, true); }


// Throughput at the rated load. Red in offers (frame - 18)-byte packets with
// a frame every (frame + 20) * 8 / 2.5 ns, and black in offers the peer's ESP
// packets for the same inner traffic at the same time. Outer packets above
// the black MTU (1,492 bytes, or the 1,024-byte minimum) are fragmented both
// ways, by the block outbound and by the peer inbound. Rates count each inner
// packet as its red Ethernet frame plus 20 bytes of preamble and gap, so the
// offered rate is 2.5 Gb/s times the load, and they are taken from the
// delivery of the packet a tenth of the way in to the last one, which leaves
// out the pipeline fill.
constexpr int kBlackMtu = 1492;
constexpr int kMinMtu = 1024;
constexpr int kEthOverhead = 18;
constexpr int kWireGap = 20;
constexpr double kCycleNs = 12.5;
constexpr double kRatedGbps = 2.5;
constexpr double kRateTolerance = 0.995;

struct FrameMix {
  int frame;
  int weight;
};

// Figures of one throughput run, over the cycles from the first release to
// the last delivery
struct Figures {
  uint64_t start = 0;  // cycle of the first release
  uint64_t cycles = 0;
  uint64_t red_stall = 0;
  uint64_t black_stall = 0;
  double out_gbps = 0;
  double in_gbps = 0;
  double lanes_busy = 0;
  double lanes_enabled = -1;  // below zero when the checker has no figure
  std::array<double, reg::kPwrDomains> domain_share{};
  bool domains_known = false;
  int64_t input_gap = 0;  // fewest idle cycles between two packets at either input
};

double window_gbps(const std::vector<std::pair<uint64_t, int>>& done, size_t first) {
  if (done.size() < first + 2) return 0.0;
  double bits = 0;
  for (size_t k = first + 1; k < done.size(); k++) bits += 8.0 * (done[k].second + kWireGap);
  uint64_t cycles = done.back().first - done[first].first;
  return cycles ? bits / (double(cycles) * kCycleNs) : 0.0;
}

int64_t beats(size_t bytes) { return int64_t((bytes + 7) / 8); }

double histogram_mean(const std::array<uint64_t, 9>& bins, uint64_t* total) {
  uint64_t cycles = 0, sum = 0;
  for (size_t n = 0; n < bins.size(); n++) {
    cycles += bins[n];
    sum += n * bins[n];
  }
  if (total) *total = cycles;
  return cycles ? double(sum) / double(cycles) : 0.0;
}

Figures throughput(Env& env, const char* label, const std::vector<FrameMix>& mix, int count,
                   int load_percent, int mtu = kBlackMtu) {
  env.reset();
  env.set_ras_enable(true);
  install(env, false, 0, make_cfg(env, true, false, false, kDfClear, mtu));
  Peer peer = make_peer(env, 0, true, false);

  // Deliveries as (cycle, red frame bytes), outbound in red order
  std::vector<int> frames;
  std::vector<std::pair<uint64_t, int>> out_done, in_done;
  auto black_next = env.black_out.on_frame;
  env.black_out.on_frame = [&, black_next](const Frame& f) {
    black_next(f);
    if (!f.abort && !parse_ipv4(f.data).mf && out_done.size() < frames.size())
      out_done.emplace_back(f.end_cycle, frames[out_done.size()]);
  };
  auto red_next = env.red_out.on_frame;
  env.red_out.on_frame = [&, red_next](const Frame& f) {
    red_next(f);
    in_done.emplace_back(f.end_cycle, int(f.data.size()) + kEthOverhead);
  };

  int total_weight = 0;
  for (const FrameMix& m : mix) total_weight += m.weight;
  uint64_t start = env.cycle + 64;
  uint64_t wire_bytes = 0;
  uint64_t release = start;
  int64_t red_free = 0, black_free = 0;
  Figures fig;
  fig.start = start;
  fig.input_gap = INT64_MAX;
  for (int n = 0; n < count; n++) {
    int pick = env.rng.range(1, total_weight);
    int frame = mix.back().frame;
    for (const FrameMix& m : mix) {
      if (pick <= m.weight) {
        frame = m.frame;
        break;
      }
      pick -= m.weight;
    }
    release = start + wire_bytes * 256 / uint64_t(10 * load_percent);
    wire_bytes += uint64_t(frame + kWireGap);
    frames.push_back(frame);
    int length = frame - kEthOverhead;
    if (n > 0)
      fig.input_gap = std::min({fig.input_gap, int64_t(release) - red_free,
                                int64_t(release) - black_free});
    env.send_red(inner(env, length), 0, release);
    red_free = int64_t(release) + beats(size_t(length));
    black_free = int64_t(release);
    for (const Bytes& piece : al::Model::fragment(peer_packet(peer, inner(env, length)), mtu)) {
      env.send_black(piece, release);
      black_free += beats(piece.size());
    }
  }
  uint64_t deadline = release + 200000;
  env.budget = deadline + 400000;

  env.run_until(start);
  env.red_in.stalled_cycles = 0;
  env.black_in.stalled_cycles = 0;
  std::array<uint64_t, 9> lanes_before = env.lane_histogram();
  std::array<uint64_t, 9> enabled_before{}, enabled{};
  std::array<uint64_t, reg::kPwrDomains> domains_before{}, domains{};
  bool enabled_known = env.lane_enable_histogram(&enabled_before);
  fig.domains_known = env.domain_enable_cycles(&domains_before);
  size_t want = size_t(count);
  while ((out_done.size() < want || in_done.size() < want) && env.cycle < deadline) env.tick();
  std::array<uint64_t, 9> lanes = env.lane_histogram();
  enabled_known = env.lane_enable_histogram(&enabled) && enabled_known;
  fig.domains_known = env.domain_enable_cycles(&domains) && fig.domains_known;
  fig.cycles = env.cycle - start;
  fig.red_stall = env.red_in.stalled_cycles;
  fig.black_stall = env.black_in.stalled_cycles;

  for (size_t n = 0; n < lanes.size(); n++) {
    lanes[n] -= lanes_before[n];
    enabled[n] -= enabled_before[n];
  }
  uint64_t lane_cycles = 0;
  fig.lanes_busy = histogram_mean(lanes, &lane_cycles);
  if (enabled_known) fig.lanes_enabled = histogram_mean(enabled, nullptr);
  for (size_t d = 0; d < domains.size() && fig.domains_known; d++)
    fig.domain_share[d] = double(domains[d] - domains_before[d]) / double(fig.cycles);
  size_t first = want / 10;
  double offered = kRatedGbps * load_percent / 100.0;
  fig.out_gbps = window_gbps(out_done, first);
  fig.in_gbps = window_gbps(in_done, first);

  printf("%s: %d packets each way, %s-byte frames, black MTU %d, offered %.3f Gb/s per direction "
         "(frame + 20 bytes), red out and black out always ready\n",
         env.test.c_str(), count, label, mtu, offered);
  printf("%s: red in stalled %llu cycles, black in stalled %llu cycles, delivered out %.3f Gb/s "
         "and in %.3f Gb/s, %.2f of 8 lanes busy on average over %llu cycles\n",
         env.test.c_str(), static_cast<unsigned long long>(fig.red_stall),
         static_cast<unsigned long long>(fig.black_stall), fig.out_gbps, fig.in_gbps,
         fig.lanes_busy, static_cast<unsigned long long>(lane_cycles));
  printf("%s: %llu red out packets passed an earlier one of the other kind (whole or "
         "reassembled)\n",
         env.test.c_str(), static_cast<unsigned long long>(env.red_crossed));
  printf("%s: cycles with n lanes busy (n: percent)", env.test.c_str());
  for (size_t n = 0; n < lanes.size(); n++)
    printf(" %zu: %.1f", n, lane_cycles ? 100.0 * double(lanes[n]) / double(lane_cycles) : 0.0);
  printf("\n");
  printf("throughput-row %s %s %d %llu %.3f %.3f %llu %.2f\n", env.test.c_str(), label, mtu,
         static_cast<unsigned long long>(fig.red_stall), fig.out_gbps, fig.in_gbps,
         static_cast<unsigned long long>(fig.black_stall), fig.lanes_busy);

  if (out_done.size() < want || in_done.size() < want)
    env.error("%zu of %d packets left black out and %zu left red out by cycle %llu",
              out_done.size(), count, in_done.size(), static_cast<unsigned long long>(deadline));
  if (fig.red_stall)
    env.error("red in held tready low for %llu cycles with tvalid high at the rated load",
              static_cast<unsigned long long>(fig.red_stall));
  if (fig.out_gbps < offered * kRateTolerance)
    env.error("outbound delivered %.3f Gb/s against %.3f offered", fig.out_gbps, offered);
  if (fig.in_gbps < offered * kRateTolerance)
    env.error("inbound delivered %.3f Gb/s against %.3f offered", fig.in_gbps, offered);
  env.finish();
  return fig;
}

void t_tput_64(Env& env) { throughput(env, "64", {{64, 1}}, 4000, 100); }
void t_tput_65(Env& env) { throughput(env, "65", {{65, 1}}, 4000, 100); }
void t_tput_128(Env& env) { throughput(env, "128", {{128, 1}}, 3000, 100); }
void t_tput_256(Env& env) { throughput(env, "256", {{256, 1}}, 3000, 100); }
void t_tput_512(Env& env) { throughput(env, "512", {{512, 1}}, 2000, 100); }
void t_tput_1024(Env& env) { throughput(env, "1024", {{1024, 1}}, 1500, 100); }
void t_tput_1280(Env& env) { throughput(env, "1280", {{1280, 1}}, 1500, 100); }
void t_tput_1518(Env& env) { throughput(env, "1518", {{1518, 1}}, 1500, 100); }
void t_tput_mix(Env& env) { throughput(env, "7:4:1", {{64, 7}, {594, 4}, {1518, 1}}, 3000, 100); }
void t_tput_load10(Env& env) { throughput(env, "1518", {{1518, 1}}, 150, 10); }
void t_tput_1024_m1024(Env& env) { throughput(env, "1024", {{1024, 1}}, 1500, 100, kMinMtu); }
void t_tput_1280_m1024(Env& env) { throughput(env, "1280", {{1280, 1}}, 1500, 100, kMinMtu); }
void t_tput_1518_m1024(Env& env) { throughput(env, "1518", {{1518, 1}}, 1500, 100, kMinMtu); }
void t_tput_mix_m1024(Env& env) {
  throughput(env, "7:4:1", {{64, 7}, {594, 4}, {1518, 1}}, 3000, 100, kMinMtu);
}

// ---------------------------------------------------------------------------
// Reassembly at the top level

// Polls the inbound byte counters until every accepted byte has left or been
// dropped, for traffic whose drops show nothing at the ports
void wait_balanced(Env& env) {
  env.wait_sources();
  for (int guard = 0; guard < 200; guard++) {
    uint64_t rx = env.read_counter(al::kInRxBytes);
    uint64_t done = env.read_counter(al::kInTxBytes) + env.read_counter(al::kRasDropBytes) +
                    env.read_counter(al::kDecDropBytes);
    if (rx == done) return;
    env.run(1000);
  }
  env.error("inbound byte counters never balanced");
}

// Fourteen datagrams that need all 512 pages at once. Everything but an
// 8-byte filler inside each is sent first, so a page that never came back to
// the free list forces an eviction. Later fragments start on 256-byte slot
// boundaries and share no slot with one already stored.
void fill_buffer(Env& env, Peer& p) {
  env.settle_inbound();
  if (env.model.ras_open() != 0 || env.model.ras_free_pages() != kRasPages)
    env.error("model holds %d datagrams and %d free pages before the full-buffer workload",
              env.model.ras_open(), env.model.ras_free_pages());
  std::vector<Bytes> early, fillers;
  std::vector<std::vector<Bytes>> aligned(kFillDatagrams);
  for (int k = 0; k < kFillDatagrams; k++) {
    Bytes whole = peer_packet(p, inner(env, k + 1 < kFillDatagrams ? kJumboInner : kFillLastInner));
    size_t end = whole.size() - 20;
    early.push_back(piece(whole, 0, 1000, true));
    early.push_back(piece(whole, 1008, 1280, true));
    for (size_t first = 1280; first < end; first += 1280)
      aligned[size_t(k)].push_back(
          piece(whole, first, std::min(first + 1280, end), first + 1280 < end));
    fillers.push_back(piece(whole, 1000, 1008, true));
  }
  uint64_t evicted = env.read_counter(al::kRasEvicted);
  for (const Bytes& b : early) env.send_black(b);
  for (size_t i = 0;; i++) {
    bool any = false;
    for (const auto& list : aligned) {
      if (i >= list.size()) continue;
      env.send_black(list[i]);
      any = true;
    }
    if (!any) break;
  }
  env.wait_sources();
  env.run(300);
  env.settle_inbound();
  if (env.model.ras_free_pages() != 0)
    env.error("full-buffer workload leaves %d pages free in the model", env.model.ras_free_pages());
  uint64_t now = env.read_counter(al::kRasEvicted);
  if (now != evicted)
    env.error("%llu datagrams evicted while the full-buffer workload took the 512 pages, so "
              "pages were still held from earlier traffic",
              static_cast<unsigned long long>(now - evicted));
  for (const Bytes& b : fillers) env.send_black(b);
  env.wait_sources();
}

void t_ras_loopback(Env& env) {
  env.reset();
  env.budget = 6000000;
  env.loopback = true;
  env.set_ras_enable(true);
  program_timer(env, 200, 500);
  random_flow(env, 0.8, 0.7, false);
  install_pair(env, 0, make_cfg(env, false, false, false, kDfClear, 1024));
  install_pair(env, 1, make_cfg(env, true, false, false, kDfClear, 1492));
  install_pair(env, 2, make_cfg(env, true, true, false, kDfClear, 1024, 64, kSeq32Max - 30));
  install_pair(env, 3, make_cfg(env, false, false, false, kDfSet, 1492));

  uint64_t fragments = 0, whole = 0, fragmented = 0;
  auto next = env.black_out.on_frame;
  env.black_out.on_frame = [&, next](const Frame& f) {
    next(f);
    if (f.abort) return;
    Ipv4 h = parse_ipv4(f.data);
    if (h.mf || h.offset) {
      fragments++;
      if (h.offset == 0) fragmented++;
    } else {
      whole++;
    }
  };
  int count = 100;
  for (int n = 0; n < count; n++) {
    int sa = n % 3;
    env.send_red(inner(env, random_size(env, 20, kJumboInner)), uint8_t(sa));
    // DF set and small enough to fit the MTU
    if (n % 10 == 0) env.send_red(inner(env, env.rng.range(20, 1400)), 3);
  }
  env.finish();
  auto& c = env.final_counters;
  uint64_t sent = uint64_t(count + count / 10);
  if (c[al::kOutTxPkts] != sent || c[al::kInTxPkts] != sent)
    env.error("%llu red packets sent, %llu left black out and %llu came back on red out",
              static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(c[al::kOutTxPkts]),
              static_cast<unsigned long long>(c[al::kInTxPkts]));
  if (c[al::kInRxPkts] != fragments + whole)
    env.error("IN_RX_PKTS %llu, but %llu frames were looped back",
              static_cast<unsigned long long>(c[al::kInRxPkts]),
              static_cast<unsigned long long>(fragments + whole));
  if (c[al::kRasReassembled] != fragmented)
    env.error("RAS_REASSEMBLED %llu, but %llu packets left fragmented",
              static_cast<unsigned long long>(c[al::kRasReassembled]),
              static_cast<unsigned long long>(fragmented));
  if (c[al::kInTxPkts] != whole + c[al::kRasReassembled])
    env.error("IN_TX_PKTS is not the whole packets plus the reassembled datagrams");
  if (c[al::kInRxBytes] != c[al::kInTxBytes] || c[al::kOutRxBytes] != c[al::kOutTxBytes])
    env.error("bytes dropped in a loopback without errors");
  env.note("%llu packets looped back, %llu of them as %llu fragments",
           static_cast<unsigned long long>(sent), static_cast<unsigned long long>(fragmented),
           static_cast<unsigned long long>(fragments));
}

// Second fragment of datagram 2, first of datagram 1, whole packet 3, second
// of 1, first of 2: red out must carry 3, 1, 2
void t_ras_three_packet(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  program_timer(env, 100, 500);
  Peer p = make_peer(env, 5, true, false);
  std::vector<Bytes> seen;
  auto next = env.red_out.on_frame;
  env.red_out.on_frame = [&, next](const Frame& f) {
    next(f);
    seen.push_back(f.data);
  };
  const int sizes[4][3] = {{800, 800, 100}, {3000, 1500, 1400}, {60, 4000, 20}, {9198, 2000, 700}};
  for (int round = 0; round < 4; round++) {
    if (round >= 2) {
      env.black_in.gate.flow = Flow{0.6, 0.01, 5, 60};
      env.red_out.gate.flow = Flow{0.5, 0.01, 20, 200};
    }
    Bytes in1 = inner(env, sizes[round][0]);
    Bytes in2 = inner(env, sizes[round][1]);
    Bytes in3 = inner(env, sizes[round][2]);
    auto d1 = halves(peer_packet(p, in1));
    auto d2 = halves(peer_packet(p, in2));
    Bytes w = peer_packet(p, in3);
    seen.clear();
    env.send_black(d2.second);
    env.send_black(d1.first);
    env.send_black(w);
    env.send_black(d1.second);
    env.send_black(d2.first);
    env.wait_sources();
    for (int guard = 0; seen.size() < 3 && guard < 20000; guard++) env.tick();
    const Bytes* want[3] = {&in3, &in1, &in2};
    bool same = seen.size() == 3;
    for (size_t i = 0; same && i < 3; i++) same = seen[i] == *want[i];
    if (!same) {
      std::string got;
      for (const Bytes& b : seen)
        got += " " + std::to_string(b == in1 ? 1 : b == in2 ? 2 : b == in3 ? 3 : 0);
      env.error("round %d: red out carried%s, expected 3 1 2", round, got.c_str());
    }
  }
  env.finish();
  if (env.final_counters[al::kRasReassembled] != 8) env.error("RAS_REASSEMBLED is not 8");
}

// A fragment of a datagram that is complete but still held in al_ras. Two
// jumbo packets ahead of it fill the commit buffer while red out is held, so
// the datagram cannot have left al_ras when the late fragment arrives.
void t_ras_overlap_after_complete(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 60, 250);
  Peer p = make_peer(env, 9, false, false);
  std::vector<Bytes> seen;
  auto next = env.red_out.on_frame;
  env.red_out.on_frame = [&, next](const Frame& f) {
    next(f);
    seen.push_back(f.data);
  };
  for (int round = 0; round < 2; round++) {
    seen.clear();
    env.red_out.gate.hold_off = true;
    env.send_black(peer_packet(p, inner(env, kJumboInner)));
    env.send_black(peer_packet(p, inner(env, kJumboInner)));
    env.send_black(peer_packet(p, inner(env, 2000)));
    Bytes in = inner(env, 2500);
    Bytes d = peer_packet(p, in);
    std::vector<Bytes> frags = al::Model::fragment(d, 1024);
    for (const Bytes& f : frags) env.send_black(f);
    // an overlapping fragment, then an exact copy of the first one
    env.send_black(round == 0 ? piece(d, 504, 1504, true) : frags[0]);
    uint64_t start = env.cycle;
    while (!env.black_in.idle() && env.cycle - start < 40000) env.tick();
    if (!env.black_in.idle()) env.error("round %d: black in stalled with red out held", round);
    env.run(400);
    env.red_out.gate.hold_off = false;
    for (int guard = 0; seen.size() < 4 && guard < 40000; guard++) env.tick();
    // The merge may put the datagram ahead of the 2,000-byte whole packet
    if (seen.size() != 4 || std::find(seen.begin() + 2, seen.end(), in) == seen.end())
      env.error("round %d: the completed datagram did not leave intact after the jumbo packets",
                round);
    else if (seen[3] != in)
      env.note("round %d: the datagram left ahead of the last whole packet", round);
  }
  expire(env, timer);
  uint64_t timeouts = env.read_counter(al::kRasTimeout);
  uint64_t overlaps = env.read_counter(al::kRasOverlap) + env.read_counter(al::kRasDuplicate) +
                      env.read_counter(al::kRasPoisoned);
  if (timeouts != 2 || overlaps != 0)
    env.error("late fragments counted RAS_TIMEOUT %llu and overlap, duplicate or poisoned %llu, "
              "expected 2 and 0",
              static_cast<unsigned long long>(timeouts), static_cast<unsigned long long>(overlaps));
  program_timer(env, 200, 1000);
  fill_buffer(env, p);
  env.finish();
}

// Reassembly rules, each on its own datagram, with the counters worked out
// here from the rules as well as by the model
void t_ras_rules(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 100, 200);
  Peer p = make_peer(env, 11, true, false);
  uint64_t rx_pkts = 0, rx_bytes = 0, tx_bytes = 0, dec_bytes = 0;
  auto send = [&](const Bytes& b) {
    env.send_black(b);
    rx_pkts++;
    rx_bytes += b.size();
  };

  // Duplicates of a first and a last fragment, then completion
  Bytes a = peer_packet(p, inner(env, 2500));
  size_t a_end = a.size() - 20;
  Bytes a1 = piece(a, 0, 1000, true), a2 = piece(a, 1000, 2000, true),
        a3 = piece(a, 2000, a_end, false);
  for (const Bytes* b : {&a1, &a3, &a1, &a3, &a2}) send(*b);
  tx_bytes = a1.size() + a2.size() + a3.size();

  // Overlap, then later fragments of the poisoned datagram
  Bytes b = peer_packet(p, inner(env, 2500));
  send(piece(b, 0, 1000, true));
  send(piece(b, 504, 1504, true));
  send(piece(b, 1000, 2000, true));
  send(piece(b, 2000, b.size() - 20, false));

  // 17th fragment, then an 18th
  Bytes c = peer_packet(p, inner(env, 800));
  for (size_t i = 0; i < 18; i++) send(piece(c, i * 40, i * 40 + 40, true));

  // Past 9,472 bytes, after a stored fragment and as the first of a datagram
  Bytes d = peer_packet(p, inner(env, 2500));
  send(piece(d, 0, 1000, true));
  send(piece_at(env, d, 9000, 600, true));
  send(piece(d, 1000, 2000, true));
  Bytes e = peer_packet(p, inner(env, 2500));
  send(piece_at(env, e, 9400, 200, true));
  send(piece(e, 0, 1000, true));

  // End consistency, all six orders of [0,1480) MF, [2000,2480) last, [2480,3000) MF
  int orders[6][3] = {{0, 1, 2}, {0, 2, 1}, {1, 0, 2}, {1, 2, 0}, {2, 0, 1}, {2, 1, 0}};
  for (auto& order : orders) {
    Bytes g = peer_packet(p, inner(env, 3000));
    Bytes parts[3] = {piece(g, 0, 1480, true), piece(g, 2000, 2480, false),
                      piece(g, 2480, 3000, true)};
    for (int k : order) send(parts[k]);
  }

  // An open datagram that times out
  Bytes t = peer_packet(p, inner(env, 2500));
  send(piece(t, 0, 1000, true));

  // A fragment whose stream ends early: the datagram completes and is dropped short
  Bytes s = peer_packet(p, inner(env, 2500));
  Bytes s2 = piece(s, 1000, 2000, true);
  s2.resize(20 + 600);
  Bytes s_parts[3] = {piece(s, 0, 1000, true), s2, piece(s, 2000, s.size() - 20, false)};
  for (const Bytes& part : s_parts) {
    send(part);
    dec_bytes += part.size();
  }

  expire(env, timer);
  struct Want {
    int stat;
    uint64_t value;
  };
  const Want wants[] = {
      {al::kInRxPkts, rx_pkts},
      {al::kInRxBytes, rx_bytes},
      {al::kInTxPkts, 1},
      {al::kInTxBytes, tx_bytes},
      {al::kRasDropBytes, rx_bytes - tx_bytes - dec_bytes},
      {al::kDecDropBytes, dec_bytes},
      {al::kRasDuplicate, 2},
      {al::kRasOverlap, 1},
      {al::kRasTooMany, 1},
      {al::kRasTooLarge, 2},
      {al::kRasEnd, 6},
      {al::kRasEvicted, 0},
      {al::kRasTimeout, 1},
      {al::kRasNoRoom, 0},
      {al::kRasPoisoned, 3 + 17 + 3 + 12},
      {al::kRasReassembled, 2},
      {al::kDecShort, 1},
  };
  for (const Want& w : wants) {
    uint64_t got = env.read_counter(w.stat);
    if (got != w.value)
      env.error("counter %d is %llu after the rules traffic, expected %llu", w.stat,
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(w.value));
  }
  program_timer(env, 200, 1000);
  fill_buffer(env, p);
  env.finish();
}

// 64 jumbo datagrams at MTU 1,500, drawn in random order from a sliding
// window of eight, with 1% of the fragments lost
void t_ras_64(Env& env) {
  env.reset();
  env.budget = 4000000;
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 200, 1000);
  random_flow(env, 0.9, 0.8, false);
  Peer p = make_peer(env, 20, true, false);

  struct Open {
    std::vector<Bytes> left;
    bool lost = false;
  };
  std::vector<Open> window;
  constexpr int kDatagrams = 64;
  constexpr size_t kWindow = 8;
  int opened = 0, lost_fragments = 0, lost_datagrams = 0, fragments = 0;
  while (opened < kDatagrams || !window.empty()) {
    while (window.size() < kWindow && opened < kDatagrams) {
      Open o;
      o.left = al::Model::fragment(peer_packet(p, inner(env, kJumboInner)), 1500);
      window.push_back(std::move(o));
      opened++;
    }
    size_t w = size_t(env.rng.range(0, int(window.size()) - 1));
    Open& o = window[w];
    size_t k = size_t(env.rng.range(0, int(o.left.size()) - 1));
    if (env.rng.chance(0.01)) {
      lost_fragments++;
      if (!o.lost) lost_datagrams++;
      o.lost = true;
    } else {
      env.send_black(o.left[k]);
      fragments++;
    }
    o.left.erase(o.left.begin() + long(k));
    if (o.left.empty()) window.erase(window.begin() + long(w));
  }
  uint64_t complete = uint64_t(kDatagrams - lost_datagrams);

  uint64_t start = env.cycle;
  env.wait_sources();
  for (int guard = 0; env.red_delivered < complete && guard < 200000; guard++) env.tick();
  uint64_t cycles = env.cycle - start;
  if (env.red_delivered != complete)
    env.error("%llu of %llu complete datagrams delivered",
              static_cast<unsigned long long>(env.red_delivered),
              static_cast<unsigned long long>(complete));
  uint64_t evicted = env.read_counter(al::kRasEvicted);
  printf("ras_64: %d datagrams of %d bytes in %d fragments sent, %d fragments lost from %d "
         "datagrams, %llu delivered of %llu complete, %llu cycles to the last delivery, "
         "%llu evicted\n",
         kDatagrams, kJumboInner, fragments, lost_fragments, lost_datagrams,
         static_cast<unsigned long long>(env.red_delivered),
         static_cast<unsigned long long>(complete), static_cast<unsigned long long>(cycles),
         static_cast<unsigned long long>(evicted));

  expire(env, timer);
  printf("ras_64: RAS_TIMEOUT %llu after one timeout of %llu cycles\n",
         static_cast<unsigned long long>(env.read_counter(al::kRasTimeout)),
         static_cast<unsigned long long>(timer.span()));
  fill_buffer(env, p);
  env.finish();
}

// The 64 jumbo datagrams of ras_64 as one random permutation of all their
// fragments, far more than the 512 pages hold, with red traffic and random
// flow on every stream. Contexts are evicted, and the buffer must come back
// whole: after one timeout the full-buffer workload has to fit without an
// eviction.
void t_ras_exhaust(Env& env) {
  env.reset();
  env.budget = 8000000;
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 400, 1000);
  random_flow(env, 0.8, 0.7, false);
  install(env, false, 1, make_cfg(env, true, false, false, kDfClear, 1492));
  Peer p = make_peer(env, 21, true, false);

  constexpr int kDatagrams = 64;
  std::vector<Bytes> fragments;
  for (int k = 0; k < kDatagrams; k++)
    for (const Bytes& f : al::Model::fragment(peer_packet(p, inner(env, kJumboInner)), 1500))
      fragments.push_back(f);
  std::shuffle(fragments.begin(), fragments.end(), env.rng.gen);

  // Short datagrams whose fragments arrive together complete while the
  // buffer is full, so some datagrams must still come out whole
  constexpr int kShort = 40;
  std::vector<std::vector<Bytes>> shorts(fragments.size());
  for (int k = 0; k < kShort; k++)
    shorts[size_t(env.rng.range(0, int(fragments.size()) - 1))].push_back(
        peer_packet(p, inner(env, env.rng.range(1600, 4000))));
  int lost = 0;
  for (size_t i = 0; i < fragments.size(); i++) {
    if (env.rng.chance(0.01))
      lost++;
    else
      env.send_black(fragments[i]);
    for (const Bytes& whole : shorts[i])
      for (const Bytes& f : al::Model::fragment(whole, 1500)) env.send_black(f);
  }
  uint64_t start = env.cycle;
  for (int n = 0; n < 120; n++)
    env.send_red(inner(env, random_size(env)), 1, start + uint64_t(n) * 1200);

  // Every datagram must still be open when its last fragment is taken, or
  // timeouts would race with the traffic
  while (!env.black_in.idle()) env.tick();
  uint64_t black_cycles = env.cycle - start;
  if (black_cycles >= uint64_t(timer.ticks) * uint64_t(timer.prescale))
    env.error("black in took %llu cycles, longer than the reassembly timeout",
              static_cast<unsigned long long>(black_cycles));
  env.wait_sources();
  env.run(5000);
  uint64_t evicted = env.read_counter(al::kRasEvicted);
  uint64_t delivered = env.red_delivered;
  expire(env, timer);
  printf("ras_exhaust: %d fragments of %d jumbo datagrams in one random order with %d short "
         "datagrams among them, %d lost, black in took %llu cycles, %llu datagrams delivered, "
         "%llu fragments evicted, %llu timed out\n",
         int(fragments.size()), kDatagrams, kShort, lost,
         static_cast<unsigned long long>(black_cycles),
         static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(evicted),
         static_cast<unsigned long long>(env.read_counter(al::kRasTimeout)));
  if (evicted == 0) env.error("no datagram was evicted, so the buffer never ran out");

  // The inbound counters must already agree with the model
  for (int n = al::kInRxPkts; n <= al::kRasPoisoned; n++) {
    uint64_t got = env.read_counter(n), want = env.model.counter(n);
    if (got != want)
      env.error("counter %d is %llu after the exhaustion traffic, expected %llu", n,
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
  }
  fill_buffer(env, p);
  env.finish();
}

// CTRL.RAS_EN off and on between black packets while red traffic runs and
// datagrams are open. A datagram opened before the switch keeps its context
// and completes once reassembly is back on.
void t_ras_toggle(Env& env) {
  env.reset();
  env.budget = 4000000;
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 200, 1000);
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 1, make_cfg(env, true, false, false, kDfClear, 1492));
  Peer p = make_peer(env, 30, false, true);
  Bytes carry_in = inner(env, 3000);
  std::vector<Bytes> carry = al::Model::fragment(peer_packet(p, carry_in), 1024);
  uint64_t frag_off = 0;
  bool on = true;
  for (int phase = 0; phase < 8; phase++) {
    uint64_t now = env.cycle;
    for (int n = 0; n < 6; n++)
      env.send_red(inner(env, random_size(env, 20, 4000)), 1, now + uint64_t(n) * 300);
    for (int n = 0; n < 8; n++) {
      Bytes b = peer_packet(p, inner(env, random_size(env, 20, 6000)));
      std::vector<Bytes> frags = al::Model::fragment(b, env.rng.chance(0.5) ? 1024 : 1500);
      if (env.rng.chance(0.4)) std::reverse(frags.begin(), frags.end());
      for (const Bytes& f : frags) env.send_black(f);
      if (!on && frags.size() > 1) frag_off += frags.size();
    }
    if (phase == 0) {
      env.send_black(carry[0]);
      env.send_black(carry[1]);
    } else if (phase == 1) {
      env.send_black(carry[2]);
      frag_off++;
    } else if (phase == 2) {
      env.send_black(carry[2]);
      env.send_black(carry[3]);
    }
    while (!env.black_in.idle()) env.tick();
    on = !on;
    env.set_ras_enable(on);
  }
  env.set_ras_enable(true);
  expire(env, timer);
  uint64_t counted = env.read_counter(al::kRasFragOff);
  if (counted != frag_off)
    env.error("RAS_FRAG_OFF %llu, expected %llu", static_cast<unsigned long long>(counted),
              static_cast<unsigned long long>(frag_off));
  fill_buffer(env, p);
  env.finish();
}

// Second review, case 2: eight jumbo datagrams of one SA wait behind a held
// red out while small packets of the same SA follow at link rate
void t_ras_replay_merge(Env& env) {
  env.reset();
  env.budget = 3000000;
  env.set_ras_enable(true);
  program_timer(env, 200, 1000);
  Peer p = make_peer(env, 40, true, false);
  env.red_out.gate.hold_off = true;
  int frag_count = 0;
  for (int k = 0; k < 8; k++)
    for (const Bytes& f : al::Model::fragment(peer_packet(p, inner(env, kJumboInner)), 1500)) {
      env.send_black(f);
      frag_count++;
    }
  // 100-byte black packets, a 138-byte slot on the wire at 2.5 Gb/s
  constexpr int kSmall = 300;
  constexpr int kSmallWire = 100 + 18 + 20;
  uint64_t t0 = env.cycle + 100;
  for (int n = 0; n < kSmall; n++)
    env.send_black(peer_packet(p, inner(env, 46)), t0 + uint64_t(n) * kSmallWire * 256 / 1000);
  while (env.black_in.packets_done < uint64_t(frag_count)) env.tick();
  env.run(8000);
  env.note("red out resumes with %llu small packets accepted",
           static_cast<unsigned long long>(env.black_in.packets_done) - uint64_t(frag_count));
  env.red_out.gate.hold_off = false;
  // Dropped jumbo datagrams leave no trace at the ports while al_dec reads them
  wait_balanced(env);
  env.finish();
  printf("ras_replay_merge: a ready datagram was overtaken by at most %d whole packets, %llu "
         "packets crossed in all\n",
         env.overtaken_most, static_cast<unsigned long long>(env.red_crossed));
  if (env.final_counters[al::kInTxPkts] != uint64_t(8 + kSmall))
    env.error("IN_TX_PKTS %llu, expected %d",
              static_cast<unsigned long long>(env.final_counters[al::kInTxPkts]), 8 + kSmall);
}

// Reset with fragments in flight, then a fragment beat and a CTRL write in the
// first cycle after it
void t_ras_reset(Env& env) {
  env.reset();
  env.budget = 4000000;
  for (int round = 0; round < 2; round++) {
    env.set_ras_enable(true);
    program_timer(env, 100, 1000);
    install(env, false, 0, make_cfg(env, true, false, false, kDfClear, 1024));
    Peer p = make_peer(env, 3, false, false);
    random_flow(env, 0.9, 0.7, false);
    if (round == 1) env.red_out.gate.hold_off = true;
    for (int n = 0; n < 20; n++) {
      env.send_red(inner(env, env.rng.range(20, 3000)), 0);
      for (const Bytes& f :
           al::Model::fragment(peer_packet(p, inner(env, env.rng.range(20, 6000))), 1024))
        env.send_black(f);
      if (n % 4 == 3) env.send_black(piece(peer_packet(p, inner(env, 3000)), 0, 1000, true));
    }
    if (round == 0)
      env.run(uint64_t(env.rng.range(3000, 8000)));
    else
      while (env.black_in.packets_done < 40) env.tick();
    env.reset_assert();
    env.run(uint64_t(env.rng.range(2, 10)));

    env.red_in.gate.flow = Flow();
    env.black_in.gate.flow = Flow();
    env.red_out.gate = Gate();
    Peer fresh;
    fresh.index = 4;
    fresh.cfg = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
    std::vector<Bytes> frags = al::Model::fragment(peer_packet(fresh, inner(env, 2000)), 1024);
    env.send_black(frags[0]);
    env.reset_release();
    // The write waits for the internal reset, and the fragment for the end of
    // initialization, so the fragment meets reassembly on
    env.write(reg::kCtrl, 1);
    env.model.set_ras_enable(true);
    if (env.read(reg::kCtrl) != 1) env.error("CTRL write in the first cycle after reset was lost");
    env.wait_init();
    install(env, true, 4, fresh.cfg);
    for (size_t i = 1; i < frags.size(); i++) env.send_black(frags[i]);
    env.wait_sources();
    env.drain();
    if (env.red_delivered != 1)
      env.error("round %d: the datagram after reset was not delivered", round);
  }
  RasTimer timer = program_timer(env, 40, 500);
  Peer p = make_peer(env, 6, true, false);
  for (int n = 0; n < 10; n++)
    for (const Bytes& f :
         al::Model::fragment(peer_packet(p, inner(env, env.rng.range(20, 9198))), 1500))
      env.send_black(f);
  expire(env, timer);
  program_timer(env, 200, 1000);
  fill_buffer(env, p);
  env.finish();
}

// ---------------------------------------------------------------------------
// Customer features at their limits

uint32_t cmd_word(al::CmdOp op, bool inbound, int index) {
  return uint32_t(op) | (inbound ? 1u << 8 : 0u) | uint32_t(index) << 16;
}

// SA_CMD written and polled by hand, outside the scoreboards, for commands
// that change no SA
uint32_t raw_command(Env& env, uint32_t word) {
  bool err = false;
  env.write(reg::kSaCmd, word, &err);
  if (err) env.error("pslverr on SA_CMD 0x%08x with no command busy", word);
  for (int i = 0; i < 20000; i++) {
    uint32_t st = env.read(reg::kSaCmdStatus);
    if (!(st & 1) && (st & 2)) return st;
    env.run(2);
  }
  env.fatal("SA command 0x%08x never completed", word);
  return 0;
}

struct CounterWant {
  int stat;
  uint64_t value;
};

void expect_counters(Env& env, const char* when, std::initializer_list<CounterWant> wants) {
  for (const CounterWant& w : wants) {
    uint64_t got = env.read_counter(w.stat);
    if (got != w.value)
      env.error("counter %d is %llu %s, expected %llu", w.stat,
                static_cast<unsigned long long>(got), when,
                static_cast<unsigned long long>(w.value));
  }
}

Bytes with_total(Bytes p, int total) {
  put16(p, 2, uint16_t(total));
  fix_checksum(p);
  return p;
}

Bytes not_esp(Env& env, Peer& p, int length) {
  Bytes b = peer_packet(p, inner(env, length));
  b[9] = 17;
  fix_checksum(b);
  return b;
}

// Outbound checks alone and in pairs, where the first failing check of the
// table counts, and the DF rule right at the MTU
void t_red_checks(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  install(env, false, 0, make_cfg(env, false, false, false, kDfSet, 1500));
  install(env, false, 1, make_cfg(env, true, false, true, kDfCopy, 1024));
  install(env, false, 2, make_cfg(env, true, false, false, kDfClear, 9198));
  constexpr uint8_t kNoSa = 200;

  // Malformed inner headers
  Bytes v6 = inner(env, 300);
  v6[0] = 0x65;
  fix_checksum(v6);
  Bytes ihl4 = inner(env, 300);
  ihl4[0] = 0x44;
  fix_checksum(ihl4);
  Bytes bad_sum = inner(env, 300);
  bad_sum[10] ^= 0x01;
  Bytes below_ihl = with_total(inner(env, 300), 16);
  Bytes below_options = with_total(with_options(inner(env, 300)), 22);
  for (const Bytes* b : {&v6, &ihl4, &bad_sum, &below_ihl, &below_options}) env.send_red(*b, 0);

  // Two failing checks at once
  Bytes bad_big = inner(env, 9300);
  bad_big[10] ^= 0x01;
  env.send_red(bad_big, kNoSa);
  env.send_red(inner(env, 9199), kNoSa);
  env.send_red(inner(env, 4000, true), kNoSa);

  // Inner length limit
  env.send_red(inner(env, 9198), 2);
  env.send_red(inner(env, 9199), 2);

  // DF SET at the MTU: 1,446 bytes make exactly 1,500, 1,447 make 1,504
  env.send_red(inner(env, 1446), 0);
  env.send_red(inner(env, 1447), 0);

  // PREFRAG with inner DF, and inner options that fall back to the outer rule
  env.send_red(inner(env, 3000, true), 1);
  env.send_red(with_options(inner(env, 3000, true)), 1);
  env.send_red(with_options(inner(env, 3000, false)), 1);

  // Smallest packet, alone and in a padded Ethernet frame
  env.send_red(inner(env, 20), 2);
  Bytes padded = inner(env, 20);
  padded.resize(46, 0);
  env.send_red(padded, 2);
  env.finish();
}

// Frames of 16,383 bytes, the longest at any stream port, whose bytes past
// the IPv4 total length are discarded
void t_stream_limits(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  constexpr size_t kFrameMax = 16383;
  install(env, false, 4, make_cfg(env, false, false, false, kDfClear, 9198));
  install(env, false, 5, make_cfg(env, true, false, true, kDfClear, 1024));
  Peer p = make_peer(env, 4, true, false);
  auto stretch = [&](Bytes b) {
    while (b.size() < kFrameMax) b.push_back(uint8_t(env.rng.next()));
    return b;
  };
  for (int length : {20, 100, 9198}) {
    env.send_red(stretch(inner(env, length)), 4);
    env.send_red(stretch(inner(env, length)), 5);
  }
  env.send_red(stretch(inner(env, 9199)), 4);
  env.send_red(inner(env, 300), 4);

  // 9,416 inner bytes make the longest outer packet, 9,472 bytes
  env.send_black(stretch(peer_packet(p, inner(env, 9416))));
  env.send_black(stretch(peer_packet(p, inner(env, 40))));
  env.send_black(stretch(not_esp(env, p, 80)));
  env.send_black(peer_packet(p, inner(env, 300)));
  env.finish();
}

// Sequence numbers at 2^64 - 1 with ESN on, both ways, and an inbound high
// word that may not be inferred below 0 or above 2^32 - 1
void t_esn_limits(Env& env) {
  env.reset();
  constexpr uint64_t kSeq64Max = ~0ull;
  env.write(reg::kIrqMask, 1u << 3);
  SaConfig a = make_cfg(env, false, true, false, kDfCopy, 1500, 64, kSeq64Max - 2);
  install(env, false, 0, a);
  install(env, false, 1, make_cfg(env, true, true, true, kDfClear, 1024, 64, kSeq64Max - 1));
  install(env, false, 2, make_cfg(env, false, false, false, kDfSet, 1500, 64, kSeq32Max));
  for (int n = 0; n < 5; n++) env.send_red(inner(env, 100 + n), 0);
  env.send_red(inner(env, 2500), 1);  // three pieces, two numbers left
  env.send_red(inner(env, 200), 1);
  env.send_red(inner(env, 3000), 2);  // the DF drop spends the last number
  env.send_red(inner(env, 200), 2);
  env.wait_sources();
  env.run(3000);
  if (!env.irq() || !(env.read(reg::kIrqStatus) & 8))
    env.error("irq or IRQ_STATUS.SA_EXPIRED not raised by SAs out of numbers");
  env.write(reg::kIrqStatus, 0xf);

  // MODE keeps the spent numbers, an install brings them back
  SaConfig m = a;
  m.mode = al::mode_word(false, true, false, kDfClear, 90, 9198);
  expect_status(env, env.command(al::kCmdMode, false, 0, m), al::kStOk, "MODE on an expired SA");
  env.send_red(inner(env, 100), 0);
  env.wait_sources();
  env.run(1000);
  install(env, false, 0, make_cfg(env, true, true, false, kDfCopy, 1500, 64, kSeq64Max));
  env.send_red(inner(env, 100), 0);
  env.send_red(inner(env, 100), 0);

  // Inbound one packet at a time, because the inferred high word depends on
  // the window that the pre-check sees
  Peer top = make_peer(env, 50, true, true, kSeq64Max - 1);
  Peer low = make_peer(env, 51, false, true, 5);
  Peer plain = make_peer(env, 52, false, false, kSeq32Max - 1);
  struct Shot {
    Peer* peer;
    uint64_t seq;
  };
  const Shot shots[] = {
      {&top, kSeq64Max},       {&top, kSeq64Max},       {&top, 5},
      {&top, kSeq64Max - 255}, {&top, kSeq64Max - 256}, {&low, kSeq64Max - 15},
      {&low, 3},               {&low, 0},               {&low, 0},
      {&low, 5},               {&low, 6},               {&plain, kSeq32Max},
      {&plain, kSeq32Max},     {&plain, kSeq32Max - 255}, {&plain, kSeq32Max - 256},
  };
  for (const Shot& s : shots) {
    env.send_black(peer_at(*s.peer, inner(env, 80), s.seq));
    env.wait_sources();
    env.run(600);
  }
  env.finish();
}

// Replay window edges with ESN off: an install marks its top as received,
// every number from 0 is in the window while the top is below 256, and a
// move by exactly 256 empties the window
void t_replay_edges(Env& env) {
  env.reset();
  random_flow(env, 0.9, 0.8, false);
  Peer p = make_peer(env, 60, false, false, 100);
  const uint64_t order[] = {0,   100, 99,  356, 100, 101,    611,   355,   356,
                            357, 867, 611, 612, 100000, 99745, 99744, 99745};
  for (uint64_t s : order) env.send_black(peer_at(p, inner(env, env.rng.range(20, 300)), s));
  env.finish();
}

// Inbound packets failing two checks count under the earlier entry of the
// table, and ESP lengths at their limits, whole and reassembled
void t_dec_check_order(Env& env) {
  env.reset();
  Peer p = make_peer(env, 70, false, false);
  Peer ghost;
  ghost.cfg = make_cfg(env, true, false, false, kDfCopy, 1500);

  // Outer checks: a bad checksum before the protocol, the protocol before
  // a fragment with reassembly off
  Bytes stale_sum = peer_packet(p, inner(env, 200));
  stale_sum[9] = 17;
  env.send_black(stale_sum);
  Bytes udp_fragment = as_fragment(not_esp(env, p, 200), 0, true);
  env.send_black(udp_fragment);

  // Unknown SPI with a short stream or a bad length, so no report
  Bytes short_ghost = peer_packet(ghost, inner(env, 300));
  short_ghost.resize(100);
  env.send_black(short_ghost);
  env.send_black(peer_region(ghost, Bytes(3, 0)));
  env.send_black(peer_region(ghost, Bytes(6, 0)));

  // Shortest ESP packet, 36 bytes, from an unknown SPI with a tail, then known
  Bytes tiny = peer_region(ghost, Bytes{1, 2, 2, 4});
  tiny.insert(tiny.end(), 24, 0xee);
  env.send_black(tiny);
  env.send_black(peer_region(p, Bytes{1, 2, 2, 4}));
  env.send_black(peer_region(p, Bytes{0, 0, 2, 4}));

  // Pad length at its limit, then one above
  env.send_black(peer_region(p, Bytes{1, 2, 3, 4, 5, 6, 6, 4}));
  env.send_black(peer_region(p, Bytes{1, 2, 3, 4, 5, 6, 7, 4}));

  // ICV before padding, padding before a dummy, dummy and next header
  // before the inner header
  Bytes in = inner(env, 300);
  Bytes region = esp_region(in, 4, 4);
  region[in.size()] ^= 0x40;
  Bytes icv_and_pad = peer_region(p, region);
  icv_and_pad.back() ^= 0x01;
  env.send_black(icv_and_pad);
  region = esp_region(in, 4, 59);
  region[in.size()] ^= 0x40;
  env.send_black(peer_region(p, region));
  Bytes junk = inner(env, 300);
  junk[0] = 0x65;
  env.send_black(peer_region(p, esp_region(junk, 0, 59)));
  env.send_black(peer_region(p, esp_region(junk, 0, 17)));

  // Longest ESP packets: 9,452 bytes under a 20-byte header, 9,448 under 24
  for (int length : {9416, 9417, 9418, 9419}) env.send_black(peer_packet(p, inner(env, length)));
  al::PeerOptions options;
  options.outer_options = 1;
  for (int length : {9412, 9416}) {
    env.send_black(
        al::Model::peer_encapsulate(p.cfg, inner(env, length), p.seq, p.ident, options));
    p.seq++;
    p.ident++;
  }

  // Replay before a bad ICV, with the first copy accepted before the second
  Bytes first = peer_at(p, inner(env, 100), 5000);
  env.send_black(first);
  env.wait_sources();
  env.run(600);
  Bytes again = peer_at(p, inner(env, 100), 5000);
  again.back() ^= 0x01;
  env.send_black(again);
  env.wait_sources();
  env.run(600);
  p.seq = 5001;

  // Reassembled ESP lengths of 9,452, 9,456 and the datagram limit of 9,472
  env.set_ras_enable(true);
  std::vector<Bytes> datagrams = {peer_packet(p, inner(env, 9416)), peer_region(p, Bytes(9424, 0)),
                                  peer_region(p, Bytes(9440, 0))};
  for (const Bytes& d : datagrams) {
    env.send_black(piece(d, 0, 4000, true));
    env.send_black(piece(d, 4000, d.size() - 20, false));
  }
  env.finish();
}

// SA command rules: a command during initialization, the order of the
// refusal codes, DELETE without shadows, MODE keeping AES256 and ESN, DONE
// and BUSY in the status registers, and SA_CMD written while busy
void t_cmd_rules(Env& env) {
  env.reset_assert();
  env.run(8);
  env.reset_release();
  env.write(reg::kIrqMask, 1);
  env.write_shadows(make_cfg(env, false, false, false, kDfCopy, 1500));
  if (env.read(reg::kStatus) & 1)
    env.error("INIT_DONE already set after 16 APB writes, so BUSY is not tested");
  uint32_t st = raw_command(env, cmd_word(al::kCmdInstall, false, 5));
  if ((st >> 4 & 7) != al::kStBusy)
    env.error("install during initialization: status %u, expected BUSY", st >> 4 & 7);
  if (!(env.read(reg::kIrqStatus) & 1))
    env.error("CMD_DONE not set by the command during initialization");
  for (int guard = 0;; guard++) {
    bool high = env.irq();
    if (env.read(reg::kStatus) & 1) break;
    if (high) {
      env.error("irq high during initialization");
      break;
    }
    if (guard > 4000) env.fatal("STATUS.INIT_DONE never set after reset");
  }
  env.run(2);
  if (!env.irq()) env.error("irq low after initialization with CMD_DONE set and unmasked");
  env.write(reg::kIrqStatus, 1);
  env.write(reg::kIrqMask, 0);
  env.send_red(inner(env, 100), 5);

  // Refusal order: BAD_ARG, NOT_VALID, DUP_SPI
  SaConfig good = make_cfg(env, false, false, false, kDfCopy, 1500);
  SaConfig bad_mtu = good;
  bad_mtu.mode = al::mode_word(false, false, false, kDfCopy, 64, 1023);
  SaConfig bad_df = good;
  bad_df.mode = al::mode_word(false, false, false, 3, 64, 1500);
  SaConfig zero_mode = good;
  zero_mode.mode = 0;
  expect_status(env, env.command(al::kCmdMode, false, 6, bad_mtu), al::kStBadArg,
                "MODE with MTU 1023 on an invalid SA");
  expect_status(env, env.command(al::kCmdMode, true, 6, bad_df), al::kStBadArg,
                "inbound MODE with DF 3 on an invalid SA");
  expect_status(env, env.command(al::kCmdDelete, false, 6, zero_mode), al::kStNotValid,
                "DELETE on an invalid SA with MTU 0 in the shadows");
  install(env, false, 7, good);
  expect_status(env, env.command(al::kCmdDelete, false, 7, zero_mode), al::kStOk,
                "DELETE with MTU 0 in the shadows");
  env.send_red(inner(env, 100), 7);

  Peer a = make_peer(env, 8, false, false);
  SaConfig dup = make_cfg(env, true, false, false, kDfCopy, 1500, 64, 0);
  dup.spi = a.cfg.spi;
  SaConfig dup_bad = dup;
  dup_bad.mode = al::mode_word(true, false, false, kDfCopy, 64, 9199);
  expect_status(env, env.command(al::kCmdInstall, true, 9, dup_bad), al::kStBadArg,
                "inbound install with a taken SPI and MTU 9199");
  expect_status(env, env.command(al::kCmdInstall, true, 9, dup), al::kStDupSpi,
                "inbound install with a taken SPI");
  expect_status(env, env.command(al::kCmdDelete, true, 8, zero_mode), al::kStOk,
                "inbound DELETE with MTU 0 in the shadows");
  install(env, true, 9, dup);
  Peer b;
  b.index = 9;
  b.cfg = dup;
  for (int n = 0; n < 2; n++) {
    env.send_black(peer_packet(a, inner(env, 200)));
    env.send_black(peer_packet(b, inner(env, 200)));
  }

  // MODE ignores AES256 and ESN, and a refused MODE changes nothing
  SaConfig c = make_cfg(env, false, false, false, kDfCopy, 1500, 64);
  install(env, false, 10, c);
  for (int n = 0; n < 3; n++) env.send_red(inner(env, env.rng.range(20, 1400)), 10);
  SaConfig flip = c;
  flip.mode = al::mode_word(true, true, false, kDfClear, 77, 1024);
  expect_status(env, env.command(al::kCmdMode, false, 10, flip), al::kStOk,
                "MODE with AES256 and ESN set");
  for (int n = 0; n < 4; n++) env.send_red(inner(env, env.rng.range(900, 2000)), 10);
  SaConfig refused = c;
  refused.mode = al::mode_word(false, false, true, kDfSet, 9, 9199);
  expect_status(env, env.command(al::kCmdMode, false, 10, refused), al::kStBadArg,
                "MODE with MTU 9199");
  for (int n = 0; n < 3; n++) env.send_red(inner(env, env.rng.range(900, 2000)), 10);
  Peer q = make_peer(env, 11, true, false);
  for (int n = 0; n < 3; n++) env.send_black(peer_packet(q, inner(env, 300)));
  SaConfig qflip = q.cfg;
  qflip.mode = al::mode_word(false, true, false, kDfCopy, 64, 1500);
  expect_status(env, env.command(al::kCmdMode, true, 11, qflip), al::kStOk,
                "inbound MODE with AES256 clear and ESN set");
  for (int n = 0; n < 3; n++) env.send_black(peer_packet(q, inner(env, 300)));
  env.drain();

  // DONE and the code stay until the next command
  uint32_t held = env.read(reg::kSaCmdStatus);
  env.run(300);
  if (!(held & 2) || env.read(reg::kSaCmdStatus) != held)
    env.error("SA_CMD_STATUS 0x%x did not keep DONE and its code", held);

  // A second SA_CMD right behind the first
  SaConfig c12 = make_cfg(env, true, false, false, kDfCopy, 1500);
  env.write_shadows(c12);
  bool err = false;
  env.write(reg::kSaCmd, cmd_word(al::kCmdInstall, false, 12), &err);
  env.write(reg::kSaCmd, cmd_word(al::kCmdInstall, false, 13), &err);
  uint32_t first = env.read(reg::kSaCmdStatus);
  uint32_t status = env.read(reg::kStatus);
  uint32_t second = env.read(reg::kSaCmdStatus);
  if ((first & 3) == 3 || (second & 3) == 3)
    env.error("SA_CMD_STATUS 0x%x then 0x%x, BUSY with DONE still set", first, second);
  if ((first & 1) && (second & 1) && !(status & 2))
    env.error("STATUS.CMD_BUSY clear while SA_CMD_STATUS.BUSY was set");
  for (int i = 0; (env.read(reg::kSaCmdStatus) & 3) != 2; i++)
    if (i > 20000) env.fatal("install of SA 12 never completed");
  env.write(reg::kIrqStatus, 1);
  env.model.command(al::kCmdInstall, false, 12, c12);
  if (!err) {
    env.note("the first command ended before the second SA_CMD write, so both ran");
    env.model.command(al::kCmdInstall, false, 13, c12);
  }
  expect_status(env, env.command(al::kCmdMode, false, 12, c12), al::kStOk, "MODE on SA 12");
  expect_status(env, env.command(al::kCmdMode, false, 13, c12), err ? al::kStNotValid : al::kStOk,
                "MODE on SA 13");
  env.finish();
}

// All 256 SAs of each direction at once with traffic on every index, then
// a quarter of them deleted and installed again under new SPIs
void t_sa_all(Env& env) {
  env.reset();
  env.budget = 8000000;
  env.loopback = true;
  env.set_ras_enable(true);
  random_flow(env, 0.9, 0.8, false);
  std::set<uint32_t> spis;
  auto fresh_cfg = [&](int index) {
    const int mtus[4] = {1024, 1492, 1500, 9198};
    SaConfig c;
    do {
      c = make_cfg(env, index & 1, index & 2, index % 5 == 0, kDfClear, mtus[(index >> 2) & 3],
                   1 + index % 250, 1);
    } while (!spis.insert(c.spi).second);
    return c;
  };
  for (int i = 0; i < al::kNumSa; i++) install_pair(env, i, fresh_cfg(i));

  std::set<int> seen;
  auto next = env.red_out.on_frame;
  env.red_out.on_frame = [&, next](const Frame& f) {
    next(f);
    seen.insert(f.user);
  };
  auto traffic = [&](int rounds) {
    std::vector<int> order;
    for (int r = 0; r < rounds; r++)
      for (int i = 0; i < al::kNumSa; i++) order.push_back(i);
    std::shuffle(order.begin(), order.end(), env.rng.gen);
    for (int i : order) {
      int length = env.rng.chance(0.05) ? env.rng.range(1500, 4000) : env.rng.range(20, 600);
      env.send_red(inner(env, length), uint8_t(i));
    }
  };
  traffic(2);
  env.drain();
  if (seen.size() != size_t(al::kNumSa))
    env.error("%zu of 256 inbound SAs delivered a packet", seen.size());

  SaConfig none;
  std::vector<int> picked;
  for (int i = 0; i < al::kNumSa; i++)
    if (env.rng.chance(0.25) || i == 0 || i == al::kNumSa - 1) picked.push_back(i);
  for (int i : picked) {
    expect_status(env, env.command(al::kCmdDelete, true, uint8_t(i), none), al::kStOk,
                  "inbound DELETE");
    expect_status(env, env.command(al::kCmdDelete, false, uint8_t(i), none), al::kStOk,
                  "outbound DELETE");
  }
  for (int i : picked) install_pair(env, i, fresh_cfg(i + 1));
  seen.clear();
  traffic(1);
  env.drain();
  if (seen.size() != size_t(al::kNumSa))
    env.error("%zu of 256 inbound SAs delivered a packet after the reinstall", seen.size());
  env.finish();
}

// 256 inbound SAs whose SPIs differ only in a few bits, so that they crowd
// the hashed lookup, each found again by its own packet
void t_sa_spi_patterns(Env& env) {
  env.reset();
  env.budget = 8000000;
  random_flow(env, 0.9, 0.8, false);
  const std::function<uint32_t(uint32_t)> patterns[] = {
      [](uint32_t i) { return i + 1; },
      [](uint32_t i) { return (i + 1) << 24; },
      [](uint32_t i) { return 0x10000u * (i + 1); },
      [](uint32_t i) { return 0x5a5a0000u | (i << 8) | i; },
  };
  SaConfig none;
  for (const auto& spi_of : patterns) {
    std::vector<Peer> peers(al::kNumSa);
    for (int i = 0; i < al::kNumSa; i++) {
      peers[size_t(i)].index = i;
      peers[size_t(i)].cfg = make_cfg(env, i & 1, false, false, kDfCopy, 1500, 64, 0);
      peers[size_t(i)].cfg.spi = spi_of(uint32_t(i));
      install(env, true, i, peers[size_t(i)].cfg);
    }
    std::vector<int> order(al::kNumSa);
    for (int i = 0; i < al::kNumSa; i++) order[size_t(i)] = i;
    std::shuffle(order.begin(), order.end(), env.rng.gen);
    for (int i : order)
      env.send_black(peer_packet(peers[size_t(i)], inner(env, env.rng.range(20, 300))));
    env.drain();
    for (int i = 0; i < al::kNumSa; i++)
      expect_status(env, env.command(al::kCmdDelete, true, uint8_t(i), none), al::kStOk,
                    "inbound DELETE");
  }
  env.finish();
}

// All 64 reassembly contexts taken: a new datagram evicts the oldest open
// or poisoned one, and later fragments of an evicted datagram start over
void t_ras_contexts(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 100, 1000);
  Peer p = make_peer(env, 43, false, false);
  constexpr int kContexts = 64;
  std::vector<Bytes> whole;
  for (int k = 0; k < kContexts + 2; k++) whole.push_back(peer_packet(p, inner(env, 1000)));
  const size_t end = whole[0].size() - 20;
  for (int k = 0; k < kContexts; k++) env.send_black(piece(whole[size_t(k)], 0, 512, true));
  env.send_black(piece(whole[0], 256, 768, true));
  env.send_black(piece(whole[kContexts], 0, 512, true));
  env.send_black(piece(whole[kContexts + 1], 0, 512, true));
  for (int k = 2; k < kContexts + 2; k++) env.send_black(piece(whole[size_t(k)], 512, end, false));
  env.send_black(piece(whole[0], 512, end, false));
  env.send_black(piece(whole[1], 512, end, false));
  expire(env, timer);

  expect_counters(env, "with every context taken",
                  {{al::kRasOverlap, 1},
                   {al::kRasPoisoned, 1},
                   {al::kRasEvicted, 1},
                   {al::kRasTimeout, 2},
                   {al::kRasReassembled, 64},
                   {al::kInTxPkts, 64},
                   {al::kRasNoRoom, 0}});
  program_timer(env, 200, 1000);
  fill_buffer(env, p);
  env.finish();
}

// The reassembly timeout counts from a datagram's first fragment. A datagram
// completed before RAS_TIMEOUT ticks is delivered, and one whose last
// fragment comes after RAS_TIMEOUT + 1 ticks and the scan is not.
void t_ras_timeout_edge(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 20, 100);
  Peer p = make_peer(env, 42, true, false);
  const uint64_t inside = uint64_t(timer.ticks) * uint64_t(timer.prescale) - 300;
  const uint64_t outside = timer.span() + 200;
  auto thirds = [&](const Bytes& d) {
    size_t end = d.size() - 20;
    return std::vector<Bytes>{piece(d, 0, 480, true), piece(d, 480, 960, true),
                              piece(d, 960, end, false)};
  };
  constexpr int kRounds = 3;
  for (int round = 0; round < kRounds; round++) {
    auto d = thirds(peer_packet(p, inner(env, 1400)));
    uint64_t start = env.cycle + 20;
    env.send_black(d[0], start);
    env.send_black(d[1], start + inside / 2);
    env.send_black(d[2], start + inside);
    env.wait_sources();
    env.run(500);

    auto e = thirds(peer_packet(p, inner(env, 1400)));
    start = env.cycle + 20;
    env.send_black(e[0], start);
    env.send_black(e[1], start + inside);
    env.run_until(start + outside);
    env.settle_inbound();
    env.model.ras_timeout();
    env.send_black(e[2]);
    env.wait_sources();
    env.run(300);
  }
  expire(env, timer);
  expect_counters(env, "after the timeout rounds",
                  {{al::kRasTimeout, 3 * kRounds}, {al::kRasReassembled, kRounds}});
  env.finish();
}

// The ingress length of a reassembled datagram must fit 16,383 bytes. The
// fragments carry trailing bytes beyond their total length, and the one that
// would take the sum past the limit is dropped and marks the datagram.
Bytes trailing(Bytes b, size_t extra) {
  b.insert(b.end(), extra, uint8_t(0xa5));
  return b;
}

void t_ras_ingress_limit(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 100, 100);
  Peer p = make_peer(env, 43, false, false);
  constexpr size_t kLimit = 16383;
  auto one_at_a_time = [&](const Bytes& b) {
    env.send_black(b);
    env.wait_sources();
    env.run(300);
  };
  auto thirds = [&](const Bytes& d) {
    size_t end = d.size() - 20;
    return std::vector<Bytes>{piece(d, 0, 480, true), piece(d, 480, 960, true),
                              piece(d, 960, end, false)};
  };

  // Exactly at the limit: delivered, with 16,383 bytes of ingress
  auto a = thirds(peer_packet(p, inner(env, 1400)));
  one_at_a_time(trailing(a[0], 7000));
  one_at_a_time(trailing(a[1], 7000));
  one_at_a_time(trailing(a[2], kLimit - (a[0].size() + a[1].size() + a[2].size() + 14000)));
  expect_counters(env, "at the limit", {{al::kRasReassembled, 1}, {al::kRasTooLarge, 0}});

  // One byte more: the last fragment is dropped, and the datagram's next
  // fragment poisons it, so the two stored fragments are dropped as well
  auto b = thirds(peer_packet(p, inner(env, 1400)));
  one_at_a_time(trailing(b[0], 7000));
  one_at_a_time(trailing(b[1], 7000));
  one_at_a_time(trailing(b[2], kLimit + 1 - (b[0].size() + b[1].size() + b[2].size() + 14000)));
  expect_counters(env, "after the fragment past the limit",
                  {{al::kRasReassembled, 1}, {al::kRasTooLarge, 1}, {al::kRasPoisoned, 0}});
  one_at_a_time(b[2]);
  one_at_a_time(b[1]);
  expect_counters(env, "after the poisoning fragment",
                  {{al::kRasReassembled, 1}, {al::kRasTooLarge, 2}, {al::kRasPoisoned, 3}});

  // Past the limit on the last fragment to arrive: the stored ones time out
  auto c = thirds(peer_packet(p, inner(env, 1400)));
  one_at_a_time(trailing(c[2], 6000));
  one_at_a_time(trailing(c[0], 6000));
  one_at_a_time(trailing(c[1], 6000));
  expire(env, timer);
  expect_counters(env, "after the timeout",
                  {{al::kRasReassembled, 1}, {al::kRasTooLarge, 3}, {al::kRasTimeout, 2}});
  env.finish();
}

// RAS_PRESCALE of 0 counts as 1, and RAS_TIMEOUT of 0 times a datagram out
// within one tick of its first fragment, scan included
void t_ras_timer_zero(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  Peer p = make_peer(env, 44, true, false);
  auto halves_of = [&](int length) { return halves(peer_packet(p, inner(env, length))); };

  // Prescale 0 with 2,000 ticks: inside the timeout it completes, outside it does not
  RasTimer timer = program_timer(env, 2000, 0);
  timer.prescale = 1;
  auto a = halves_of(1000);
  env.send_black(a.first);
  env.send_black(a.second, env.cycle + 1000);
  env.wait_sources();
  env.run(500);
  expect_counters(env, "with prescale 0 inside the timeout", {{al::kRasReassembled, 1}});
  auto b = halves_of(1000);
  uint64_t start = env.cycle + 20;
  env.send_black(b.first, start);
  env.run_until(start + timer.span() + 200);
  env.settle_inbound();
  env.model.ras_timeout();
  expect_counters(env, "with prescale 0 past the timeout", {{al::kRasTimeout, 1}});
  env.send_black(b.second);
  expire(env, timer);

  // Timeout 0 with 1,000-cycle ticks
  timer = program_timer(env, 0, 1000);
  auto c = halves_of(1000);
  start = env.cycle + 20;
  env.send_black(c.first, start);
  env.run_until(start + timer.span());
  env.settle_inbound();
  env.model.ras_timeout();
  expect_counters(env, "with timeout 0", {{al::kRasTimeout, 3}});
  env.send_black(c.second);
  expire(env, timer);

  // Both 0: a datagram whose halves are 1,000 cycles apart never completes
  timer = program_timer(env, 0, 0);
  timer.prescale = 1;
  for (int round = 0; round < 3; round++) {
    auto d = halves_of(1000);
    start = env.cycle + 20;
    env.send_black(d.first, start);
    env.run_until(start + 1000);
    env.settle_inbound();
    env.model.ras_timeout();
    env.send_black(d.second);
    expire(env, timer);
  }
  expect_counters(env, "with both 0", {{al::kRasTimeout, 10}, {al::kRasReassembled, 1}});
  if (env.model.ras_free_pages() != kRasPages) env.error("model pages not all free");
  env.finish();
}

// RAS_TIMEOUT of 65,535 with one-cycle ticks. Two single first fragments,
// the second opened at a random point of the first one's life, must each be
// dropped between 65,535 and 65,536 ticks after they arrive, so the age has
// to pass 65,535 and the tick count wraps under both of them. A third one
// runs under a timeout a few ticks below 65,535, where an age that wraps at
// 65,536 ticks leaves the scan only those few cycles to see it.
void t_ras_timeout_max(Env& env) {
  env.reset();
  env.set_ras_enable(true);
  RasTimer timer = program_timer(env, 65535, 1);
  Peer p = make_peer(env, 45, false, false);
  constexpr uint64_t kEarly = 32;

  struct Opened {
    Bytes fragment;
    uint64_t first = 0;
    uint64_t last = 0;
  };
  auto send_first = [&](Opened& d, uint64_t release) {
    d.fragment = piece(peer_packet(p, inner(env, 1500)), 0, 1480, true);
    env.send_black(d.fragment, release);
    SrcPacket& sent = env.black_in.queue.back();
    sent.on_first = [&d, earlier = sent.on_first](uint64_t c) {
      earlier(c);
      d.first = c;
    };
    sent.on_last = [&d](uint64_t c) { d.last = c; };
  };

  // Reads RAS_TIMEOUT just before the datagram may go, then polls it until
  // the datagram has gone or its latest time has passed
  auto watch = [&](const char* name, const Opened& d, uint64_t before, uint64_t drop_bytes) {
    const uint64_t least = uint64_t(timer.ticks) * uint64_t(timer.prescale);
    env.run_until(d.first + least - kEarly);
    uint64_t got = env.read_counter(al::kRasTimeout);
    if (got != before)
      env.error("datagram %s: RAS_TIMEOUT %llu %llu cycles after its first beat, expected %llu",
                name, static_cast<unsigned long long>(got),
                static_cast<unsigned long long>(env.cycle - d.first),
                static_cast<unsigned long long>(before));
    const uint64_t latest = d.last + timer.span() + 200;
    while (got <= before && env.cycle < latest) got = env.read_counter(al::kRasTimeout);
    uint64_t age = env.cycle - d.first;
    if (got <= before) {
      env.error("datagram %s of %zu bytes not timed out %llu cycles after its first beat with a "
                "timeout of %d ticks, RAS_TIMEOUT %llu, expected %llu",
                name, d.fragment.size(), static_cast<unsigned long long>(age), timer.ticks,
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(before + 1));
      return;
    }
    if (age < least)
      env.error("datagram %s timed out %llu cycles after its first beat, before %llu",
                name, static_cast<unsigned long long>(age),
                static_cast<unsigned long long>(least));
    env.note("datagram %s timed out with a timeout of %d ticks, seen %llu cycles after its "
             "first beat",
             name, timer.ticks, static_cast<unsigned long long>(age));
    expect_counters(env, "after the timeout",
                    {{al::kRasTimeout, before + 1}, {al::kRasDropBytes, drop_bytes}});
  };

  Opened a, b;
  send_first(a, env.cycle + 20);
  env.wait_sources();
  send_first(b, a.first + uint64_t(env.rng.range(20000, 45000)));
  env.wait_sources();
  watch("A", a, 0, a.fragment.size());
  watch("B", b, 1, a.fragment.size() + b.fragment.size());
  env.settle_inbound();
  env.model.ras_timeout();

  timer = program_timer(env, 65535 - env.rng.range(1, 16), 1);
  Opened c;
  send_first(c, env.cycle + 20);
  env.wait_sources();
  watch("C", c, 2, a.fragment.size() + b.fragment.size() + c.fragment.size());
  env.settle_inbound();
  env.model.ras_timeout();

  // The timer stays as it is, so pages still held can only come back by eviction
  fill_buffer(env, p);
  env.finish();
}

// Each IRQ_STATUS source under every IRQ_MASK value, and W1C one bit at a time
void t_irq_sources(Env& env) {
  env.reset();
  auto expect_irq = [&](uint32_t want, uint64_t settle, const char* what) {
    env.run(settle);
    uint32_t st = env.read(reg::kIrqStatus);
    if (st != want) env.error("%s: IRQ_STATUS 0x%x, expected 0x%x", what, st, want);
    for (uint32_t mask = 0; mask < 16; mask++) {
      env.write(reg::kIrqMask, mask);
      env.run(2);
      if (env.irq() != ((st & mask) != 0))
        env.error("%s: irq %d with IRQ_STATUS 0x%x and IRQ_MASK 0x%x", what, env.irq(), st, mask);
    }
    env.write(reg::kIrqMask, 0);
  };
  expect_irq(0, 0, "after reset");

  // CMD_DONE from a refused DELETE, which changes nothing
  uint32_t st = raw_command(env, cmd_word(al::kCmdDelete, false, 99));
  if ((st >> 4 & 7) != al::kStNotValid)
    env.error("DELETE of an invalid SA: status %u, expected NOT_VALID", st >> 4 & 7);
  expect_irq(1, 2, "CMD_DONE");
  env.write(reg::kIrqStatus, 0);
  env.write(reg::kIrqStatus, 0xe);
  expect_irq(1, 2, "CMD_DONE after writing 0 and then the other bits");
  env.write(reg::kIrqStatus, 1);
  expect_irq(0, 2, "CMD_DONE cleared");

  // EXC_QUEUED from a packet that is not ESP
  Peer p = make_peer(env, 3, false, false);
  env.send_black(not_esp(env, p, 100));
  env.wait_sources();
  expect_irq(2, 1000, "EXC_QUEUED");
  env.write(reg::kIrqStatus, 2);
  expect_irq(0, 2, "EXC_QUEUED cleared");

  // SA_EXPIRED, with its report
  install(env, false, 4, make_cfg(env, false, false, false, kDfCopy, 1500, 64, kSeq32Max));
  env.send_red(inner(env, 100), 4);
  env.send_red(inner(env, 100), 4);
  env.wait_sources();
  expect_irq(8 | 2, 2000, "SA_EXPIRED");
  env.write(reg::kIrqStatus, 2);
  expect_irq(8, 2, "SA_EXPIRED after clearing EXC_QUEUED");
  env.write(reg::kIrqStatus, 8);
  expect_irq(0, 2, "SA_EXPIRED cleared");

  // EXC_LOST from a burst of reports with the exception port held
  env.exc_out.gate.hold_off = true;
  for (int n = 0; n < 90; n++) env.send_black(not_esp(env, p, env.rng.range(60, 300)));
  env.wait_sources();
  expect_irq(4 | 2, 2000, "EXC_LOST");
  env.write(reg::kIrqStatus, 4);
  expect_irq(2, 2, "EXC_QUEUED after clearing EXC_LOST");
  env.write(reg::kIrqStatus, 2);
  expect_irq(0, 2, "EXC_LOST and EXC_QUEUED cleared");
  env.exc_out.gate.hold_off = false;
  env.finish();
  if (env.final_counters[al::kExcLost] == 0) env.error("no exception report was lost");
}

// APB details: pstrb and address bits 1:0 ignored, bits outside fields,
// writes to read-only registers, reserved counters, and a statistics read
// as the first access after reset
void t_apb_rules(Env& env) {
  env.reset_assert();
  env.run(8);
  env.reset_release();
  bool err = false;
  uint32_t first = env.read(uint16_t(reg::kStats + 8 * al::kOutRxPkts), &err);
  if (first != 0 || err) env.error("statistics read after reset gave 0x%x, pslverr %d", first, err);
  env.wait_init();

  env.apb_strobe = 0;
  env.write(reg::kRasTimeout, 0x1357);
  env.apb_strobe = 0x1;
  env.write(reg::kSaSpi, 0xa5a5c3c3);
  env.apb_strobe = 0xf;
  if (env.read(reg::kRasTimeout) != 0x1357 || env.read(reg::kSaSpi) != 0xa5a5c3c3)
    env.error("a write with pstrb below 0xf was not a whole-word write");

  for (uint16_t addr : {0x001, 0x002, 0x003}) {
    uint32_t v = env.read(addr, &err);
    if (v != reg::kIdValue || err)
      env.error("read of 0x%03x gave 0x%08x, pslverr %d", addr, v, err);
  }
  env.write(reg::kRasPrescale + 3, 0x0246);
  if (env.read(reg::kRasPrescale) != 0x0246) env.error("write to RAS_PRESCALE + 3 was lost");

  struct Field {
    uint16_t addr;
    uint32_t mask;
  };
  const Field fields[] = {{reg::kCtrl, 0x1},          {reg::kIrqMask, 0xf},
                          {reg::kRasTimeout, 0xffff}, {reg::kRasPrescale, 0xffff},
                          {reg::kSaSeqHi, 0xffffffff},
                          {uint16_t(reg::kSaKey0 + 28), 0xffffffff}};
  for (const Field& f : fields) {
    env.write(f.addr, 0xffffffff, &err);
    uint32_t v = env.read(f.addr);
    if (err || v != f.mask)
      env.error("0x%03x reads 0x%08x after writing all ones (pslverr %d), expected 0x%08x", f.addr,
                v, err, f.mask);
  }
  env.write(reg::kCtrl, 0);
  env.write(reg::kIrqMask, 0);
  env.write(reg::kRasTimeout, 1000);
  env.write(reg::kRasPrescale, 8000);

  for (uint16_t addr : {reg::kId, reg::kStatus, reg::kSaCmdStatus}) {
    uint32_t before = env.read(addr);
    env.write(addr, ~before, &err);
    if (err || env.read(addr) != before)
      env.error("write to read-only 0x%03x not ignored quietly (pslverr %d)", addr, err);
  }
  for (int n = 13; n <= 15; n++)
    for (int half = 0; half < 2; half++) {
      uint16_t addr = uint16_t(reg::kStats + 8 * n + 4 * half);
      uint32_t v = env.read(addr, &err);
      if (v != 0 || err)
        env.error("reserved counter word 0x%03x read 0x%x, pslverr %d", addr, v, err);
    }

  // Writes to counters are ignored
  install(env, false, 0, make_cfg(env, false, false, false, kDfCopy, 1500));
  for (int n = 0; n < 3; n++) env.send_red(inner(env, 100), 0);
  env.drain();
  uint64_t before = env.read_counter(al::kOutRxPkts);
  env.write(uint16_t(reg::kStats + 8 * al::kOutRxPkts), 0, &err);
  if (err || env.read_counter(al::kOutRxPkts) != before)
    env.error("write to OUT_RX_PKTS not ignored quietly (pslverr %d)", err);
  uint32_t last = env.read(reg::kStatsLast, &err);
  if (err) env.error("read of 0x%03x answered with pslverr", reg::kStatsLast);
  (void)last;
  env.finish();
}

// SA_EXPIRED is raised by every expired packet, also by later packets of
// an SA that is already out of numbers and after a MODE command on it
void t_expired_irq_each(Env& env) {
  env.reset();
  env.write(reg::kIrqMask, 1u << 3);
  SaConfig c = make_cfg(env, false, false, false, kDfCopy, 1500, 64, kSeq32Max);
  install(env, false, 2, c);
  auto expired_packet = [&](const char* what) {
    env.send_red(inner(env, 200), 2);
    env.wait_sources();
    env.run(3000);
    uint32_t st = env.read(reg::kIrqStatus);
    if (!(st & 8) || !env.irq())
      env.error("%s: IRQ_STATUS 0x%x and irq %d, SA_EXPIRED not raised", what, st, env.irq());
    env.write(reg::kIrqStatus, 0xf);
  };
  env.send_red(inner(env, 200), 2);
  expired_packet("first expired packet");
  expired_packet("second expired packet");
  SaConfig m = c;
  m.mode = al::mode_word(false, false, false, kDfClear, 90, 9198);
  expect_status(env, env.command(al::kCmdMode, false, 2, m), al::kStOk, "MODE on an expired SA");
  expired_packet("expired packet after MODE");
  env.finish();
}

// SA_MODE keeps only its fields, and a mode word with the other bits set
// installs as its fields say
void t_sa_mode_fields(Env& env) {
  env.reset();
  constexpr uint32_t kModeFields = 0x3fffff1f;
  env.write(reg::kSaMode, 0xffffffff);
  uint32_t v = env.read(reg::kSaMode);
  if (v != kModeFields)
    env.error("SA_MODE reads 0x%08x after writing all ones, expected 0x%08x", v, kModeFields);
  SaConfig c = make_cfg(env, true, false, false, kDfClear, 1024, 99);
  c.mode |= ~kModeFields;
  install(env, false, 1, c);
  for (int n = 0; n < 6; n++) env.send_red(inner(env, env.rng.range(20, 3000)), 1);
  env.finish();
}

// DELETE with packets of the SA in flight, each way
void t_delete_in_flight(Env& env) {
  env.reset();
  random_flow(env, 1.0, 0.7, false);
  install(env, false, 2, make_cfg(env, true, false, false, kDfCopy, 1500));
  for (int n = 0; n < 30; n++) env.send_red(inner(env, env.rng.range(20, 1400)), 2);
  while (env.red_in.packets_done < 10) env.tick();
  SaConfig none;
  expect_status(env, env.command(al::kCmdDelete, false, 2, none), al::kStOk,
                "outbound DELETE under traffic");

  // Two jumbo packets held behind red out when their SA goes, so the second
  // waits between lookup and acceptance. We send nothing behind them,
  // because a packet not yet looked up would count DEC_NO_SA with a report
  // that the scoreboard cannot foresee.
  Peer p = make_peer(env, 5, false, false);
  env.red_out.gate.hold_off = true;
  env.send_black(peer_packet(p, inner(env, kJumboInner)));
  env.send_black(peer_packet(p, inner(env, kJumboInner)));
  env.wait_sources();
  env.run(2000);
  expect_status(env, env.command(al::kCmdDelete, true, 5, none), al::kStOk,
                "inbound DELETE with packets held");
  env.red_out.gate.hold_off = false;
  for (int n = 0; n < 3; n++) env.send_black(peer_packet(p, inner(env, 300)));
  env.finish();
  env.note("DEC_STALE %llu of the two held packets",
           static_cast<unsigned long long>(env.final_counters[al::kDecStale]));
}

// CMD_DONE seen at irq and through APB in the same cycle, and a W1C in the
// cycle of the event that sets it leaves the bit set. Every domain is kept
// running so that identical commands take the same time. Cycles are counted
// from the access phase of the SA_CMD write.
void t_irq_clear_race(Env& env) {
  env.reset();
  env.write(reg::kPwrForce, 0x1ff);
  env.run(100);
  const uint32_t refused = cmd_word(al::kCmdDelete, false, 77);
  constexpr int kMostGap = 200;
  auto wait_done = [&]() {
    for (int i = 0; env.read(reg::kSaCmdStatus) & 1; i++)
      if (i > 1000) env.fatal("DELETE of an invalid SA never completed");
    env.run(20);
  };
  auto clean = [&]() {
    env.write(reg::kIrqStatus, 1);
    env.run(20);
  };

  // First cycle with irq high
  env.write(reg::kIrqMask, 1);
  env.write(reg::kSaCmd, refused);
  int irq_at = 1;
  while (!env.irq() && irq_at < kMostGap) {
    env.tick();
    irq_at++;
  }
  wait_done();
  clean();
  env.write(reg::kIrqMask, 0);

  // An access started `gap` cycles after the SA_CMD write returns has its
  // access phase in cycle 2 + gap
  auto read_after = [&](int gap) {
    env.write(reg::kSaCmd, refused);
    env.run(uint64_t(gap));
    uint32_t seen = env.read(reg::kIrqStatus) & 1;
    wait_done();
    clean();
    return seen;
  };
  auto clear_after = [&](int gap) {
    env.write(reg::kSaCmd, refused);
    env.run(uint64_t(gap));
    env.write(reg::kIrqStatus, 1);
    wait_done();
    uint32_t left = env.read(reg::kIrqStatus) & 1;
    clean();
    return left;
  };
  int read_at = -1;
  for (int gap = 0; gap <= kMostGap && read_at < 0; gap++)
    if (read_after(gap)) read_at = 2 + gap;
  if (read_at > 2 && (read_after(read_at - 3) || !read_after(read_at - 2)))
    env.error("CMD_DONE of identical commands is not set in the same cycle each time");
  env.note("CMD_DONE raises irq in cycle %d and is first read in cycle %d", irq_at, read_at);
  if (read_at != irq_at)
    env.error("irq high from cycle %d but IRQ_STATUS.CMD_DONE first read as set in cycle %d",
              irq_at, read_at);

  // The event is in the cycle before irq rises
  const int event = irq_at - 1;
  struct Case {
    int access;
    uint32_t want;
    const char* what;
  };
  const Case cases[] = {{event - 1, 1, "one cycle before the event"},
                        {event, 1, "in the cycle of the event"},
                        {event + 1, 0, "one cycle after the event"}};
  for (const Case& c : cases) {
    if (c.access < 2) {
      env.note("no W1C %s, which would come before the SA_CMD write ends", c.what);
      continue;
    }
    uint32_t left = clear_after(c.access - 2);
    if (left != c.want)
      env.error("W1C of CMD_DONE %s (cycle %d) left the bit %s", c.what, c.access,
                left ? "set" : "clear");
  }
  env.write(reg::kPwrForce, 0);
  env.finish();
}

// Reports of one unit leave in the order of their packets
void t_exc_order(Env& env) {
  env.reset();
  install(env, false, 0, make_cfg(env, false, false, false, kDfSet, 1500));
  install(env, false, 1, make_cfg(env, false, false, false, kDfCopy, 1500, 64, kSeq32Max - 3));
  Peer p = make_peer(env, 2, false, false);
  Peer ghost;
  ghost.cfg = make_cfg(env, true, false, false, kDfCopy, 1500);
  uint64_t at = env.cycle + 50;
  for (int n = 0; n < 24; n++) {
    at += 400;
    if (n % 2)
      env.send_red(inner(env, 100 + n), 1, at);
    else
      env.send_red(inner(env, 3000 + n), 0, at);
    if (n % 2)
      env.send_black(peer_packet(ghost, inner(env, 60 + n)), at);
    else
      env.send_black(not_esp(env, p, 60 + n), at);
  }
  env.finish();

  auto unit = [](const Bytes& r) {
    int reason = r.empty() ? -1 : r[0];
    return reason == al::kOutDf || reason == al::kOutSaExpired ? 0
           : reason == al::kRasNotEsp                          ? 1
           : reason == al::kDecNoSa                            ? 2
                                                               : 3;
  };
  if (env.final_counters[al::kExcLost] != 0) env.error("reports lost with the port always ready");
  for (int u = 0; u < 3; u++) {
    std::vector<Bytes> seen, want;
    for (const Bytes& r : env.exc_seen)
      if (unit(r) == u) seen.push_back(r);
    for (const Bytes& r : env.exc_expected)
      if (unit(r) == u) want.push_back(r);
    if (seen != want)
      env.error("reports of unit %d left out of packet order (%zu seen, %zu expected)", u,
                seen.size(), want.size());
  }
}

// Completed datagrams that cannot leave keep their pages, so a fragment that
// needs pages stalls black in instead of evicting a datagram or dropping
void t_ras_full_stall(Env& env) {
  env.reset();
  env.budget = 4000000;
  env.set_ras_enable(true);
  program_timer(env, 200, 1000);
  Peer p = make_peer(env, 44, true, false);
  env.red_out.gate.hold_off = true;
  constexpr int kDatagrams = 18;
  for (int k = 0; k < kDatagrams; k++)
    for (const Bytes& f : al::Model::fragment(peer_packet(p, inner(env, kJumboInner)), 1500))
      env.send_black(f);
  env.run(20000);
  if (env.black_in.idle())
    env.error("black in took %d jumbo datagrams with red out held, more than 512 pages hold",
              kDatagrams);
  env.red_out.gate.hold_off = false;
  env.wait_sources();
  env.drain();
  if (env.red_delivered != kDatagrams)
    env.error("%llu of %d datagrams delivered", static_cast<unsigned long long>(env.red_delivered),
              kDatagrams);
  expect_counters(env, "after the stall", {{al::kRasEvicted, 0}, {al::kRasNoRoom, 0}});
  fill_buffer(env, p);
  env.finish();
}

// Pre-fragmentation of inner fragments whose offsets pass 8,191 units
void t_prefrag_offset_wrap(Env& env) {
  env.reset();
  install(env, false, 3, make_cfg(env, false, false, true, kDfClear, 1024));
  install(env, false, 4, make_cfg(env, true, true, true, kDfCopy, 9198));
  env.send_red(as_fragment(inner(env, 3000), 8100, true), 3);
  env.send_red(as_fragment(inner(env, 2000), 8150, false), 3);
  env.send_red(as_fragment(inner(env, 1500), 8191, true), 3);
  env.send_red(as_fragment(inner(env, 9198), 8000, false), 4);
  env.send_red(inner(env, 9198), 4);
  env.finish();
}

// Identification wraps at 2^16 after 65,536 ESP packets of one SA
void t_ident_wrap(Env& env) {
  env.reset();
  env.budget = 20000000;
  install(env, false, 6, make_cfg(env, false, false, false, kDfClear, 1500));
  constexpr int kPackets = 65536 + 40;
  for (int n = 0; n < kPackets; n++) env.send_red(inner(env, 20 + n % 16), 6);
  env.finish();
}

// ---------------------------------------------------------------------------
// Power control

constexpr uint32_t kForceAll = 0x1ff;
constexpr uint32_t kLaneHystReset = 2;
constexpr uint32_t kHystReset = 32;
constexpr double kLanesEnabledTarget = 1.5;
constexpr uint64_t kWakeTarget = 24;

// One line of the make power table: test, figure, measured, target
void power_row(Env& env, const char* figure, const std::string& measured, const char* target) {
  printf("power-row|%s|%s|%s|%s\n", env.test.c_str(), figure, measured.c_str(), target);
}

std::string format(const char* fmt, double value) {
  char text[48];
  snprintf(text, sizeof text, fmt, value);
  return text;
}

// Polls PWR_EN until every domain and lane has stopped
bool wait_gated(Env& env, uint64_t limit) {
  for (uint64_t start = env.cycle; env.cycle - start < limit;) {
    bool err = false;
    if (env.read(reg::kPwrEn, &err) == 0 && !err) return true;
    env.run(8);
  }
  return false;
}

uint32_t longest_hysteresis(Env& env) {
  uint32_t most = env.read(reg::kPwrLaneHyst);
  for (int d = 0; d < reg::kPwrDomains; d++)
    most = std::max(most, env.read(uint16_t(reg::kPwrHyst0 + 4 * d)));
  return most;
}

void t_pwr_registers(Env& env) {
  env.reset();
  bool err = false;

  // Reset values and idle
  if (env.read(reg::kPwrForce, &err) != 0 || err) env.error("PWR_FORCE not 0 after reset, or pslverr");
  if (env.read(reg::kPwrLaneHyst, &err) != kLaneHystReset || err)
    env.error("PWR_LANE_HYST not %u after reset, or pslverr", kLaneHystReset);
  for (int d = 0; d < reg::kPwrDomains; d++) {
    uint32_t v = env.read(uint16_t(reg::kPwrHyst0 + 4 * d), &err);
    if (v != kHystReset || err) env.error("PWR_HYST%d is %u after reset, expected %u", d, v, kHystReset);
  }
  env.run(2 * kHystReset + 16);
  uint32_t idle = env.read(reg::kPwrEn, &err);
  if (idle != 0 || err)
    env.error("PWR_EN 0x%04x (pslverr %d) once idle after initialization, expected 0", idle, err);
  for (uint16_t addr : {0x0AC, 0x0D0}) {
    uint32_t v = env.read(addr, &err);
    if (v != 0 || !err) env.error("unlisted address 0x%03x read 0x%x, pslverr %d", addr, v, err);
  }

  // Read-back, with the bits above each field reading zero
  env.write(reg::kPwrForce, 0xffffffff);
  if (env.read(reg::kPwrForce) != kForceAll) env.error("PWR_FORCE does not read back 0x1ff");
  env.write(reg::kPwrLaneHyst, 0xffffffff);
  if (env.read(reg::kPwrLaneHyst) != 0xff) env.error("PWR_LANE_HYST does not read back 0xff");
  env.write(reg::kPwrLaneHyst, 0x5a);
  if (env.read(reg::kPwrLaneHyst) != 0x5a) env.error("PWR_LANE_HYST does not read back 0x5a");
  for (int d = 0; d < reg::kPwrDomains; d++) {
    uint16_t addr = uint16_t(reg::kPwrHyst0 + 4 * d);
    env.write(addr, 0xffffffff);
    if (env.read(addr) != 0xffff) env.error("PWR_HYST%d does not read back 0xffff", d);
    env.write(addr, 0x1000u + 0x111u * uint32_t(d));
  }
  for (int d = 0; d < reg::kPwrDomains; d++) {
    uint32_t v = env.read(uint16_t(reg::kPwrHyst0 + 4 * d));
    if (v != 0x1000u + 0x111u * uint32_t(d)) env.error("PWR_HYST%d reads 0x%x", d, v);
  }
  write_hysteresis(env, kHystReset, kLaneHystReset);

  // PWR_EN follows PWR_FORCE, and a write to it is ignored
  const uint32_t forces[] = {kForceAll, 0x0a5, 0x100, 0x05a, 0};
  for (uint32_t force : forces) {
    env.write(reg::kPwrForce, force);
    env.run(2 * kHystReset + 16);
    uint32_t want = (force & 0xff) | (force & 0x100 ? 0xff00 : 0);
    uint32_t en = env.read(reg::kPwrEn);
    if (en != want) env.error("PWR_EN 0x%04x with PWR_FORCE 0x%03x, expected 0x%04x", en, force, want);
  }
  env.write(reg::kPwrEn, 0xffff, &err);
  if (err || env.read(reg::kPwrEn) != 0) env.error("write to PWR_EN not ignored quietly");

  // A dropped red packet runs the encapsulator domain for its own hysteresis
  constexpr uint32_t kLongHold = 3000;
  env.write(reg::kPwrHyst0, kLongHold);
  env.send_red(inner(env, 100), 9);
  env.wait_sources();
  env.run(600);
  uint32_t held = env.read(reg::kPwrEn);
  if (held != 1u << 0)
    env.error("PWR_EN 0x%04x 600 cycles after a dropped packet with PWR_HYST0 %u, expected 0x0001",
              held, kLongHold);
  env.run(kLongHold);
  if (!wait_gated(env, 200)) env.error("encapsulator domain still running after its hysteresis");
  if (env.read_counter(al::kOutSaInvalid) != 1)
    env.error("OUT_SA_INVALID read while gated is not 1");
  env.finish();
}

// 10% of the rated load in 1,500-byte packets both ways, from the defaults
void t_pwr_load10(Env& env) {
  Figures fig = throughput(env, "1518", {{1518, 1}}, 150, 10);
  uint32_t hold = longest_hysteresis(env);
  if (fig.domains_known) {
    printf("pwr_load10: share of cycles with each clock domain enabled:");
    for (size_t d = 0; d < fig.domain_share.size(); d++) printf(" %zu: %.2f", d, fig.domain_share[d]);
    printf("\n");
  } else {
    env.error("al_top_chk_domain_en_cycles is missing from the top checker, no domain figures");
  }
  if (fig.lanes_enabled < 0) {
    env.error("al_top_chk_lane_en_cycles is missing from the top checker, no lane figure");
    power_row(env, "AES lanes enabled, average of 8", "missing", "at most 1.5");
  } else {
    printf("pwr_load10: %.2f of 8 AES lanes enabled on average at 10%% load of 1,500-byte "
           "packets both ways (target at most %.1f)\n",
           fig.lanes_enabled, kLanesEnabledTarget);
    power_row(env, "AES lanes enabled, average of 8", format("%.2f", fig.lanes_enabled),
              "at most 1.5");
    if (fig.lanes_enabled > kLanesEnabledTarget)
      env.error("%.2f lanes enabled on average, target at most %.1f", fig.lanes_enabled,
                kLanesEnabledTarget);
  }
  printf("pwr_load10: red in stalled %llu cycles at 10%% load with input gaps of at least %lld "
         "cycles against a longest hysteresis of %u (target 0)\n",
         static_cast<unsigned long long>(fig.red_stall), static_cast<long long>(fig.input_gap),
         hold);
  power_row(env, "red in stall cycles, gaps over every hysteresis",
            format("%.0f", double(fig.red_stall)), "0");
  if (fig.input_gap <= int64_t(hold))
    env.error("input gaps of %lld cycles are not longer than the hysteresis of %u",
              static_cast<long long>(fig.input_gap), hold);
}

// Gate-level power runs, 1,500-byte packets both ways. The activity window
// opens a warm-up after the first release and spans whole packet periods, 5
// at 10% load and 10 at full load, which keeps the gate-level replay of the
// full load short. Enough packets are sent to keep traffic going past the
// window's end. Idle inputs hold their last value, as a MAC's do, because the
// random data other tests drive there would count as switching in the units.
constexpr int kPowerFrame = 1518;
constexpr uint64_t kPowerWarmup = 4096;

void power_load(Env& env, int load_percent, int count, int periods) {
  env.hold_idle = true;
  Figures fig = throughput(env, "1518", {{kPowerFrame, 1}}, count, load_percent);
  double period = (kPowerFrame + kWireGap) * 8 / kRatedGbps / kCycleNs * 100 / load_percent;
  uint64_t from = fig.start + kPowerWarmup;
  uint64_t to = from + uint64_t(periods * period + 0.5);
  printf("power-window %llu %llu\n", static_cast<unsigned long long>(from),
         static_cast<unsigned long long>(to));
  if (fig.start + fig.cycles < to)
    env.error("traffic ended at cycle %llu, inside the activity window up to %llu",
              static_cast<unsigned long long>(fig.start + fig.cycles),
              static_cast<unsigned long long>(to));
}

void t_power_load10(Env& env) { power_load(env, 10, 8, 5); }
void t_power_full(Env& env) { power_load(env, 100, 28, 10); }

// Latency from tvalid of a packet to the first beat of its first frame out
uint64_t first_byte_latency(Env& env, Sink& out, const std::function<void(uint64_t)>& send) {
  uint64_t release = env.cycle + 8;
  uint64_t first = 0;
  bool seen = false;
  auto next = out.on_frame;
  out.on_frame = [&, next](const Frame& f) {
    next(f);
    if (!seen) first = f.start_cycle;
    seen = true;
  };
  send(release);
  while (!seen && env.cycle < release + 40000) env.tick();
  out.on_frame = next;
  if (!seen) {
    env.error("nothing left %s after a packet sent at cycle %llu", out.name.c_str(),
              static_cast<unsigned long long>(release));
    return 0;
  }
  env.drain(500);
  return first - release;
}

// The same packet from a running engine (PWR_FORCE) and from one that has
// stopped every domain and lane, in each direction
void t_pwr_wake(Env& env) {
  env.reset();
  install(env, false, 0, make_cfg(env, true, false, false, kDfClear, kBlackMtu));
  Peer peer = make_peer(env, 0, true, false);
  std::string worst[2] = {"0", "0"};
  uint64_t most[2] = {0, 0};
  for (int length : {46, 1500}) {
    Bytes red = inner(env, length);
    Bytes clear = inner(env, length);
    for (int dir = 0; dir < 2; dir++) {
      const bool outbound = dir == 0;
      const char* name = outbound ? "outbound" : "inbound";
      Sink& out = outbound ? env.black_out : env.red_out;
      auto send = [&](uint64_t at) {
        if (outbound)
          env.send_red(red, 0, at);
        else
          env.send_black(peer_packet(peer, clear), at);
      };

      // Warm, after one packet to settle, then from a stopped engine
      env.write(reg::kPwrForce, kForceAll);
      env.run(100);
      first_byte_latency(env, out, send);
      uint64_t warm = first_byte_latency(env, out, send);
      env.write(reg::kPwrForce, 0);
      if (!wait_gated(env, 5000)) {
        env.error("PWR_EN never read 0 with PWR_FORCE clear and the engine idle");
        worst[dir] = "not gated";
        continue;
      }
      uint64_t cold = first_byte_latency(env, out, send);
      long long extra = static_cast<long long>(cold) - static_cast<long long>(warm);
      printf("pwr_wake: %s, %d-byte packet, first byte out %llu cycles after tvalid warm and "
             "%llu from a stopped engine, %lld more (target at most %llu)\n",
             name, length, static_cast<unsigned long long>(warm),
             static_cast<unsigned long long>(cold), extra,
             static_cast<unsigned long long>(kWakeTarget));
      if (extra > static_cast<long long>(kWakeTarget))
        env.error("%s wake from a stopped engine costs %lld cycles, target at most %llu", name,
                  extra, static_cast<unsigned long long>(kWakeTarget));
      if (worst[dir] != "not gated" && extra > static_cast<long long>(most[dir])) {
        most[dir] = uint64_t(extra);
        worst[dir] = std::to_string(extra);
      }
    }
  }
  power_row(env, "wake latency outbound, extra cycles", worst[0], "at most 24");
  power_row(env, "wake latency inbound, extra cycles", worst[1], "at most 24");
  env.finish();
}

void t_pwr_stress_hyst0(Env& env) { random_mixed(env, 250, false, PowerMode::kHysteresisZero); }
void t_pwr_stress_force(Env& env) { random_mixed(env, 250, false, PowerMode::kRewrite); }
void t_pwr_stress_hyst0_ras(Env& env) {
  random_mixed(env, 250, false, PowerMode::kHysteresisZero, true);
}
void t_pwr_stress_force_ras(Env& env) { random_mixed(env, 250, false, PowerMode::kRewrite, true); }

}  // namespace

const std::map<std::string, TestFn>& test_table() {
  static const std::map<std::string, TestFn> table = {
      {"smoke", t_smoke},
      {"registers", t_registers},
      {"loopback_post", t_loopback_post},
      {"loopback_prefrag", t_loopback_prefrag},
      {"peer_inbound", t_peer_inbound},
      {"postfrag_1024", t_postfrag_1024},
      {"postfrag_1492", t_postfrag_1492},
      {"postfrag_1500", t_postfrag_1500},
      {"postfrag_9198", t_postfrag_9198},
      {"prefrag", t_prefrag},
      {"df_policy", t_df_policy},
      {"esn", t_esn},
      {"esn_window_wrap", t_esn_window_wrap},
      {"red_oversize", t_red_oversize},
      {"rollover", t_rollover},
      {"invalid_sa", t_invalid_sa},
      {"bad_icv", t_bad_icv},
      {"bad_padding", t_bad_padding},
      {"dummy", t_dummy},
      {"bad_next_header", t_bad_next_header},
      {"bad_inner", t_bad_inner},
      {"red_short_long", t_red_short_long},
      {"black_short_long", t_black_short_long},
      {"black_bogus_length", t_black_bogus_length},
      {"malformed_outer", t_malformed_outer},
      {"replay", t_replay},
      {"replay_commit_recheck", t_replay_commit_recheck},
      {"replay_install_sweep", t_replay_install_sweep},
      {"replay_back_to_back", t_replay_back_to_back},
      {"rekey_out", t_rekey_out},
      {"rekey_in", t_rekey_in},
      {"mode_update", t_mode_update},
      {"delete_reinstall", t_delete_reinstall},
      {"rekey_refused", t_rekey_refused},
      {"red_backpressure", t_red_backpressure},
      {"line_rate_512", t_line_rate_512},
      {"line_rate_1518", t_line_rate_1518},
      {"black_out_stall", t_black_out_stall},
      {"exc_overflow", t_exc_overflow},
      {"reset_mid", t_reset_mid},
      {"random_mixed", t_random_mixed},
      {"random_stalls", t_random_stalls},
      {"tput_64", t_tput_64},
      {"tput_65", t_tput_65},
      {"tput_128", t_tput_128},
      {"tput_256", t_tput_256},
      {"tput_512", t_tput_512},
      {"tput_1024", t_tput_1024},
      {"tput_1280", t_tput_1280},
      {"tput_1518", t_tput_1518},
      {"tput_mix", t_tput_mix},
      {"tput_load10", t_tput_load10},
      {"tput_1024_m1024", t_tput_1024_m1024},
      {"tput_1280_m1024", t_tput_1280_m1024},
      {"tput_1518_m1024", t_tput_1518_m1024},
      {"tput_mix_m1024", t_tput_mix_m1024},
      {"ras_loopback", t_ras_loopback},
      {"ras_three_packet", t_ras_three_packet},
      {"ras_overlap_after_complete", t_ras_overlap_after_complete},
      {"ras_rules", t_ras_rules},
      {"ras_64", t_ras_64},
      {"ras_exhaust", t_ras_exhaust},
      {"ras_toggle", t_ras_toggle},
      {"ras_replay_merge", t_ras_replay_merge},
      {"ras_reset", t_ras_reset},
      {"red_checks", t_red_checks},
      {"stream_limits", t_stream_limits},
      {"esn_limits", t_esn_limits},
      {"expired_irq_each", t_expired_irq_each},
      {"replay_edges", t_replay_edges},
      {"dec_check_order", t_dec_check_order},
      {"cmd_rules", t_cmd_rules},
      {"sa_all", t_sa_all},
      {"sa_spi_patterns", t_sa_spi_patterns},
      {"ras_contexts", t_ras_contexts},
      {"ras_timeout_edge", t_ras_timeout_edge},
      {"ras_full_stall", t_ras_full_stall},
      {"irq_sources", t_irq_sources},
      {"irq_clear_race", t_irq_clear_race},
      {"exc_order", t_exc_order},
      {"apb_rules", t_apb_rules},
      {"sa_mode_fields", t_sa_mode_fields},
      {"delete_in_flight", t_delete_in_flight},
      {"prefrag_offset_wrap", t_prefrag_offset_wrap},
      {"ident_wrap", t_ident_wrap},
      {"pwr_registers", t_pwr_registers},
      {"pwr_load10", t_pwr_load10},
      {"pwr_wake", t_pwr_wake},
      {"pwr_stress_hyst0", t_pwr_stress_hyst0},
      {"pwr_stress_force", t_pwr_stress_force},
      {"pwr_stress_hyst0_ras", t_pwr_stress_hyst0_ras},
      {"pwr_stress_force_ras", t_pwr_stress_force_ras},
      {"ras_ingress_limit", t_ras_ingress_limit},
      {"ras_timer_zero", t_ras_timer_zero},
      {"ras_timeout_max", t_ras_timeout_max},
      {"power_load10", t_power_load10},
      {"power_full", t_power_full},
  };
  return table;
}

}  // namespace tb
