// Top-level tests of al_top
#include <algorithm>
#include <cstdio>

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

void random_mixed(Env& env, int rounds, bool heavy_stalls) {
  env.reset();
  env.budget = 8000000;
  env.loopback = true;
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
    env.send_black(b);
    if (kind == 3) env.send_black(b);
  }
  env.finish();
}

void t_random_mixed(Env& env) { random_mixed(env, 400, false); }
void t_random_stalls(Env& env) { random_mixed(env, 150, true); }


// Throughput at the rated load. Red in offers (frame - 18)-byte packets with
// a frame every (frame + 20) * 8 / 2.5 ns, and black in offers the peer's ESP
// packets for the same inner traffic at the same time. Outer packets above
// the 1,492-byte black MTU are fragmented both ways, by the block outbound and
// by the peer inbound. Rates count each inner packet as its red Ethernet frame
// plus 20 bytes of preamble and gap, so the offered rate is 2.5 Gb/s times the
// load, and they are taken from the delivery of the packet a tenth of the way
// in to the last one, which leaves out the pipeline fill.
constexpr int kBlackMtu = 1492;
constexpr int kEthOverhead = 18;
constexpr int kWireGap = 20;
constexpr double kCycleNs = 12.5;
constexpr double kRatedGbps = 2.5;
constexpr double kRateTolerance = 0.995;

struct FrameMix {
  int frame;
  int weight;
};

double window_gbps(const std::vector<std::pair<uint64_t, int>>& done, size_t first) {
  if (done.size() < first + 2) return 0.0;
  double bits = 0;
  for (size_t k = first + 1; k < done.size(); k++) bits += 8.0 * (done[k].second + kWireGap);
  uint64_t cycles = done.back().first - done[first].first;
  return cycles ? bits / (double(cycles) * kCycleNs) : 0.0;
}

void throughput(Env& env, const char* label, const std::vector<FrameMix>& mix, int count,
                int load_percent) {
  env.reset();
  env.set_ras_enable(true);
  install(env, false, 0, make_cfg(env, true, false, false, kDfClear, kBlackMtu));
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
    env.send_red(inner(env, length), 0, release);
    for (const Bytes& piece : al::Model::fragment(peer_packet(peer, inner(env, length)), kBlackMtu))
      env.send_black(piece, release);
  }
  uint64_t deadline = release + 200000;
  env.budget = deadline + 400000;

  env.run_until(start);
  env.red_in.stalled_cycles = 0;
  env.black_in.stalled_cycles = 0;
  std::array<uint64_t, 9> lanes_before = env.lane_histogram();
  size_t want = size_t(count);
  while ((out_done.size() < want || in_done.size() < want) && env.cycle < deadline) env.tick();
  std::array<uint64_t, 9> lanes = env.lane_histogram();
  uint64_t red_stall = env.red_in.stalled_cycles;
  uint64_t black_stall = env.black_in.stalled_cycles;

  uint64_t lane_cycles = 0, lane_sum = 0;
  for (size_t n = 0; n < lanes.size(); n++) {
    lanes[n] -= lanes_before[n];
    lane_cycles += lanes[n];
    lane_sum += n * lanes[n];
  }
  double lanes_busy = lane_cycles ? double(lane_sum) / double(lane_cycles) : 0.0;
  size_t first = want / 10;
  double offered = kRatedGbps * load_percent / 100.0;
  double out_gbps = window_gbps(out_done, first);
  double in_gbps = window_gbps(in_done, first);

  printf("%s: %d packets each way, %s-byte frames, offered %.3f Gb/s per direction "
         "(frame + 20 bytes), red out and black out always ready\n",
         env.test.c_str(), count, label, offered);
  printf("%s: red in stalled %llu cycles, black in stalled %llu cycles, delivered out %.3f Gb/s "
         "and in %.3f Gb/s, %.2f of 8 lanes busy on average over %llu cycles\n",
         env.test.c_str(), static_cast<unsigned long long>(red_stall),
         static_cast<unsigned long long>(black_stall), out_gbps, in_gbps, lanes_busy,
         static_cast<unsigned long long>(lane_cycles));
  printf("%s: %llu red out packets passed an earlier one of the other kind (whole or "
         "reassembled)\n",
         env.test.c_str(), static_cast<unsigned long long>(env.red_crossed));
  printf("%s: cycles with n lanes busy (n: percent)", env.test.c_str());
  for (size_t n = 0; n < lanes.size(); n++)
    printf(" %zu: %.1f", n, lane_cycles ? 100.0 * double(lanes[n]) / double(lane_cycles) : 0.0);
  printf("\n");
  printf("throughput-row %s %s %llu %.3f %.3f %llu %.2f\n", env.test.c_str(), label,
         static_cast<unsigned long long>(red_stall), out_gbps, in_gbps,
         static_cast<unsigned long long>(black_stall), lanes_busy);

  if (out_done.size() < want || in_done.size() < want)
    env.error("%zu of %d packets left black out and %zu left red out by cycle %llu",
              out_done.size(), count, in_done.size(), static_cast<unsigned long long>(deadline));
  if (red_stall)
    env.error("red in held tready low for %llu cycles with tvalid high at the rated load",
              static_cast<unsigned long long>(red_stall));
  if (out_gbps < offered * kRateTolerance)
    env.error("outbound delivered %.3f Gb/s against %.3f offered", out_gbps, offered);
  if (in_gbps < offered * kRateTolerance)
    env.error("inbound delivered %.3f Gb/s against %.3f offered", in_gbps, offered);
  env.finish();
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
  };
  return table;
}

}  // namespace tb
