// Self-test of the reference model against known answers
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "al_crypto.h"
#include "al_model.h"

using namespace al;

namespace {

int failures_in_test = 0;

void expect(bool condition, const char* what, int line) {
  if (!condition) {
    std::printf("    line %d: %s\n", line, what);
    failures_in_test++;
  }
}

#define EXPECT(c) expect((c), #c, __LINE__)

Bytes hex(const char* text) {
  Bytes out;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) {
    unsigned value = 0;
    std::sscanf(text + i, "%2x", &value);
    out.push_back(uint8_t(value));
  }
  return out;
}

uint16_t get16(const Bytes& b, size_t at) { return uint16_t(b[at] << 8 | b[at + 1]); }

uint32_t get32(const Bytes& b, size_t at) {
  return uint32_t(b[at]) << 24 | uint32_t(b[at + 1]) << 16 | uint32_t(b[at + 2]) << 8 |
         b[at + 3];
}

uint64_t get64(const Bytes& b, size_t at) {
  return uint64_t(get32(b, at)) << 32 | get32(b, at + 4);
}

uint64_t get_le(const Bytes& b, size_t at, int bytes) {
  uint64_t v = 0;
  for (int i = bytes - 1; i >= 0; --i) v = v << 8 | b[at + size_t(i)];
  return v;
}

SaConfig make_sa(uint32_t spi, bool aes256, bool esn, bool prefrag, int df, int mtu,
                 uint64_t seq, uint8_t key_seed = 1) {
  SaConfig sa;
  for (size_t i = 0; i < sa.key.size(); ++i) sa.key[i] = uint8_t(key_seed * 37 + i * 11);
  sa.salt = 0xcafe0000u | key_seed;
  sa.spi = spi;
  sa.tun_src = 0xc0a80001;
  sa.tun_dst = 0xc0a80002;
  sa.mode = mode_word(aes256, esn, prefrag, df, 32, mtu);
  sa.seq = seq;
  return sa;
}

// Decrypts one unfragmented ESP tunnel packet with the SA, independently
// of the model, and returns the plaintext of the encrypted region
bool open_esp(const SaConfig& sa, const Bytes& packet, Bytes& plain, uint64_t seq) {
  const size_t header = size_t(packet[0] & 0xf) * 4;
  const uint8_t* esp = packet.data() + header;
  const size_t text = packet.size() - header - 32;
  uint8_t nonce[12];
  nonce[0] = uint8_t(sa.salt >> 24);
  nonce[1] = uint8_t(sa.salt >> 16);
  nonce[2] = uint8_t(sa.salt >> 8);
  nonce[3] = uint8_t(sa.salt);
  std::memcpy(nonce + 4, esp + 8, 8);
  Bytes aad(esp, esp + 8);
  if (sa.mode & 2u) {
    const Bytes high = {uint8_t(seq >> 56), uint8_t(seq >> 48), uint8_t(seq >> 40),
                        uint8_t(seq >> 32)};
    aad.insert(aad.begin() + 4, high.begin(), high.end());
  }
  plain.assign(text, 0);
  return gcm_open(sa.key.data(), (sa.mode & 1u) ? 32 : 16, nonce, aad.data(), aad.size(),
                  esp + 16, text, plain.data(), esp + 16 + text);
}

bool header_ok(const Bytes& packet) {
  const int header = (packet[0] & 0xf) * 4;
  return Model::ip_checksum(packet.data(), header) == 0 && get16(packet, 2) == packet.size();
}

uint64_t sum_counters(const Model& m, int first, int last) {
  uint64_t total = 0;
  for (int n = first; n <= last; ++n) total += m.counter(n);
  return total;
}

// GCM specification, test cases with 96-bit IVs

struct GcmCase {
  const char* name;
  const char* key;
  const char* iv;
  const char* plain;
  const char* aad;
  const char* cipher;
  const char* tag;
};

const char* kPlain3 =
    "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
    "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b391aafd255";
const char* kPlain4 =
    "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
    "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b39";
const char* kAad4 = "feedfacedeadbeeffeedfacedeadbeefabaddad2";

const GcmCase kGcmCases[] = {
    {"case 1", "00000000000000000000000000000000", "000000000000000000000000", "", "", "",
     "58e2fccefa7e3061367f1d57a4e7455a"},
    {"case 2", "00000000000000000000000000000000", "000000000000000000000000",
     "00000000000000000000000000000000", "", "0388dace60b6a392f328c2b971b2fe78",
     "ab6e47d42cec13bdf53a67b21257bddf"},
    {"case 3", "feffe9928665731c6d6a8f9467308308", "cafebabefacedbaddecaf888", kPlain3, "",
     "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e"
     "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091473f5985",
     "4d5c2af327cd64a62cf35abd2ba6fab4"},
    {"case 4", "feffe9928665731c6d6a8f9467308308", "cafebabefacedbaddecaf888", kPlain4, kAad4,
     "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e"
     "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091",
     "5bc94fbc3221a5db94fae95ae7121a47"},
    {"case 13", "0000000000000000000000000000000000000000000000000000000000000000",
     "000000000000000000000000", "", "", "", "530f8afbc74536b9a963b4f1c4cb738b"},
    {"case 14", "0000000000000000000000000000000000000000000000000000000000000000",
     "000000000000000000000000", "00000000000000000000000000000000", "",
     "cea7403d4d606b6e074ec5d3baf39d18", "d0d1c8a799996bf0265b98b5d48ab919"},
    {"case 15", "feffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308",
     "cafebabefacedbaddecaf888", kPlain3, "",
     "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
     "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad",
     "b094dac5d93471bdec1a502270e3cc6c"},
    {"case 16", "feffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308",
     "cafebabefacedbaddecaf888", kPlain4, kAad4,
     "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
     "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662",
     "76fc6ece0f4e1768cddf8853bb2d551b"},
};

void test_gcm_vectors() {
  for (const GcmCase& c : kGcmCases) {
    const Bytes key = hex(c.key), iv = hex(c.iv), plain = hex(c.plain), aad = hex(c.aad);
    const Bytes cipher = hex(c.cipher), tag = hex(c.tag);
    Bytes out(plain.size()), back(plain.size());
    uint8_t got[16];
    gcm_seal(key.data(), int(key.size()), iv.data(), aad.data(), aad.size(), plain.data(),
             plain.size(), out.data(), got);
    if (out != cipher || std::memcmp(got, tag.data(), 16) != 0) {
      std::printf("    GCM %s sealed wrong\n", c.name);
      failures_in_test++;
    }
    if (!gcm_open(key.data(), int(key.size()), iv.data(), aad.data(), aad.size(), cipher.data(),
                  cipher.size(), back.data(), tag.data()) ||
        back != plain) {
      std::printf("    GCM %s did not open\n", c.name);
      failures_in_test++;
    }
    Bytes bad = tag;
    bad[15] ^= 1;
    EXPECT(!gcm_open(key.data(), int(key.size()), iv.data(), aad.data(), aad.size(),
                     cipher.data(), cipher.size(), back.data(), bad.data()));
  }
}

// ESP layout and round trip

void test_esp_round_trip() {
  for (int variant = 0; variant < 4; ++variant) {
    const bool aes256 = variant & 1, esn = variant & 2;
    Model m;
    const SaConfig sa = make_sa(0x1000 + variant, aes256, esn, false, 0, 1500, 0);
    EXPECT(m.command(kCmdInstall, true, 7, sa) == kStOk);
    for (int length : {20, 41, 64, 333, 1500}) {
      const Bytes inner = Model::make_inner(length, 0x0a000001, 0x0a000002, 17, 0, false,
                                            uint32_t(length));
      const uint64_t seq = 1 + uint64_t(length);
      const Bytes packet = Model::peer_encapsulate(sa, inner, seq, 9, 0, false);

      // Wire layout checked without the model
      const size_t pad = size_t((6 - length % 4) % 4);
      EXPECT(packet.size() == size_t(20 + 16 + length + int(pad) + 2 + 16));
      EXPECT(packet[9] == 50 && header_ok(packet));
      EXPECT(get32(packet, 20) == sa.spi && get32(packet, 24) == uint32_t(seq));
      EXPECT(get64(packet, 28) == seq);
      Bytes plain;
      EXPECT(open_esp(sa, packet, plain, seq));
      EXPECT(Bytes(plain.begin(), plain.begin() + length) == inner);
      for (size_t i = 0; i < pad; ++i) EXPECT(plain[size_t(length) + i] == i + 1);
      EXPECT(plain[plain.size() - 2] == pad && plain.back() == 4);

      const InboundResult r = m.black_in(packet);
      EXPECT(r.drop_stat == -1 && r.delivered.size() == 1);
      if (r.delivered.size() == 1) EXPECT(r.delivered[0].data == inner && r.delivered[0].sa == 7);
    }
  }
}

// Outbound frames checked field by field and decrypted independently

void test_outbound_fields() {
  Model m;
  for (int df = 0; df < 3; ++df) {
    const SaConfig sa = make_sa(0xabcd0000u + uint32_t(df), df == 1, false, false, df, 1500,
                                100);
    EXPECT(m.command(kCmdInstall, false, uint8_t(df), sa) == kStOk);
    for (int k = 0; k < 3; ++k) {
      const bool inner_df = k == 1;
      Bytes inner = Model::make_inner(57 + k, 0x0a010101, 0x0a020202, 6, 0x28, inner_df,
                                      uint32_t(k));
      const OutboundResult r = m.red_in(inner, uint8_t(df));
      EXPECT(r.drop_stat == -1 && r.frames.size() == 1);
      if (r.frames.size() != 1) continue;
      const Bytes& f = r.frames[0].data;
      const bool want_df = df == 0 ? inner_df : df == 1;
      EXPECT(header_ok(f) && f[0] == 0x45 && f[1] == 0x28 && f[8] == 32 && f[9] == 50);
      EXPECT(get16(f, 4) == k);
      EXPECT(get16(f, 6) == (want_df ? 0x4000 : 0));
      EXPECT(get32(f, 12) == sa.tun_src && get32(f, 16) == sa.tun_dst);
      EXPECT(get32(f, 20) == sa.spi && get32(f, 24) == uint32_t(100 + k));
      EXPECT(get64(f, 28) == uint64_t(100 + k));
      Bytes plain;
      EXPECT(open_esp(sa, f, plain, uint64_t(100 + k)));
      EXPECT(Bytes(plain.begin(), plain.begin() + long(inner.size())) == inner);
      EXPECT(plain.back() == 4);
    }
    EXPECT(m.next_seq(uint8_t(df)) == 103 && m.next_ident(uint8_t(df)) == 3);
  }
}

// Post-fragmentation on the 1,500-byte example

void test_fragment_example() {
  Model m;
  const SaConfig sa = make_sa(0x55, true, false, false, 2, 1492, 1);
  m.command(kCmdInstall, false, 3, sa);
  const Bytes inner = Model::make_inner(1500, 0x0a000001, 0x0a000002, 17, 0, true, 5);
  const OutboundResult r = m.red_in(inner, 3);
  EXPECT(r.drop_stat == -1 && r.frames.size() == 2);
  if (r.frames.size() != 2) return;
  const Bytes& a = r.frames[0].data;
  const Bytes& b = r.frames[1].data;
  EXPECT(a.size() == 1492 && b.size() == 84);
  EXPECT(get16(a, 6) == 0x2000 && get16(b, 6) == 184);
  EXPECT(header_ok(a) && header_ok(b) && get16(a, 4) == get16(b, 4));
  EXPECT(1472 + 64 == 1536 && 184 * 8 == 1472);

  // The peer rebuilds the ESP packet from both fragments
  Model peer;
  peer.set_ras_enable(true);
  peer.command(kCmdInstall, true, 0, make_sa(0x55, true, false, false, 0, 1500, 0));
  const InboundResult first = peer.black_in(b);
  EXPECT(first.held);
  const InboundResult second = peer.black_in(a);
  EXPECT(second.delivered.size() == 1 && second.delivered[0].data == inner);
  EXPECT(peer.counter(kRasReassembled) == 1 && peer.counter(kInTxBytes) == 1576);
  EXPECT(m.counter(kOutTxFrames) == 2 && m.counter(kOutTxBytes) == 1500);
}

// Pre-fragmentation

void test_prefrag() {
  Model m, peer;
  const SaConfig sa = make_sa(0x77, false, true, true, 0, 1500, 10);
  m.command(kCmdInstall, false, 1, sa);
  peer.command(kCmdInstall, true, 2, make_sa(0x77, false, true, true, 0, 1500, 9));
  const Bytes inner = Model::make_inner(3000, 0x0a000001, 0x0a000002, 17, 0, false, 8);
  const OutboundResult r = m.red_in(inner, 1);
  EXPECT(r.drop_stat == -1 && r.frames.size() == 3);
  const int payloads[3] = {1424, 1424, 132};
  Bytes rebuilt(inner.begin(), inner.begin() + 20);
  for (size_t i = 0; i < r.frames.size() && i < 3; ++i) {
    const Bytes& f = r.frames[i].data;
    EXPECT(f.size() <= 1500 && header_ok(f) && get16(f, 4) == i);
    EXPECT(get64(f, 28) == 10 + i);
    const InboundResult in = peer.black_in(f);
    EXPECT(in.delivered.size() == 1);
    if (in.delivered.size() != 1) continue;
    const Bytes& piece = in.delivered[0].data;
    EXPECT(header_ok(piece) && piece.size() == size_t(20 + payloads[i]));
    EXPECT(get16(piece, 6) == ((i < 2 ? 0x2000 : 0) | (i * 1424 / 8)));
    rebuilt.insert(rebuilt.end(), piece.begin() + 20, piece.end());
  }
  EXPECT(rebuilt == inner);
  EXPECT(m.counter(kOutTxPkts) == 1 && m.counter(kOutTxFrames) == 3);

  // Inner DF set is dropped, options fall back to post-fragmentation
  const Bytes df_inner = Model::make_inner(3000, 1, 2, 17, 0, true, 9);
  EXPECT(m.red_in(df_inner, 1).drop_stat == kOutDf);
  Bytes options = Model::make_inner(3004, 1, 2, 17, 0, false, 9);
  options.insert(options.begin() + 20, 4, 0);
  options.resize(3004);
  options[0] = 0x46;
  options[10] = options[11] = 0;
  const uint16_t sum = Model::ip_checksum(options.data(), 24);
  options[10] = uint8_t(sum >> 8);
  options[11] = uint8_t(sum);
  const OutboundResult post = m.red_in(options, 1);
  EXPECT(post.drop_stat == -1 && post.frames.size() == 3 && m.counter(kOutOptionsPost) == 1);
  EXPECT(m.next_seq(1) == 15);
}

// Outbound drops in their documented order, reports and short streams

void test_outbound_drops() {
  Model m;
  const SaConfig sa = make_sa(0x99, false, false, false, 1, 1024, 0xfffffffeull);
  m.command(kCmdInstall, false, 4, sa);
  Bytes good = Model::make_inner(100, 1, 2, 17, 0, false, 3);

  Bytes bad_sum = good;
  bad_sum[10] ^= 1;
  EXPECT(m.red_in(bad_sum, 4).drop_stat == kOutMalformed);
  EXPECT(m.red_in(Bytes(good.begin(), good.begin() + 19), 4).drop_stat == kOutMalformed);
  EXPECT(m.red_in(Model::make_inner(9199, 1, 2, 17, 0, false, 1), 9).drop_stat == kOutOversize);
  EXPECT(m.red_in(good, 9).drop_stat == kOutSaInvalid);

  // Ethernet padding is trimmed
  Bytes padded = Model::make_inner(40, 1, 2, 17, 0, false, 4);
  padded.resize(46, 0xee);
  const OutboundResult small = m.red_in(padded, 4);
  EXPECT(small.drop_stat == -1 && small.frames.size() == 1 && small.frames[0].data.size() == 96);

  // DF set by policy on a packet that does not fit
  const Bytes big = Model::make_inner(1200, 1, 2, 17, 0, false, 5);
  m.exceptions.clear();
  EXPECT(m.red_in(big, 4).drop_stat == kOutDf);
  EXPECT(m.exceptions.size() == 1);
  if (m.exceptions.size() == 1) {
    const Bytes& e = m.exceptions[0];
    EXPECT(e.size() == 24 + 64 && e[0] == kOutDf && e[1] == 0 && e[2] == 4);
    EXPECT(get_le(e, 4, 2) == 1200 && e[6] == 64 && get_le(e, 8, 4) == 0x99);
    EXPECT(get_le(e, 16, 8) == 0 && Bytes(e.begin() + 24, e.end()) == Bytes(big.begin(), big.begin() + 64));
  }

  // ESN off runs out after 2^32 - 1, which the DF drop above used up
  EXPECT(m.next_seq(4) == 0x100000000ull);
  EXPECT(m.red_in(good, 4).drop_stat == kOutSaExpired);
  EXPECT(m.red_in(good, 4).drop_stat == kOutSaExpired);
  EXPECT((m.irq_status() & 8u) != 0 && m.exceptions.size() == 3);
  EXPECT(m.command(kCmdInstall, false, 4, sa) == kStOk);
  EXPECT(m.red_in(good, 4).drop_stat == -1);

  // ESN on runs to 2^64 - 1
  m.command(kCmdInstall, false, 5, make_sa(0x9a, false, true, false, 0, 1500, ~0ull - 1));
  EXPECT(m.red_in(good, 5).drop_stat == -1);
  const OutboundResult last = m.red_in(good, 5);
  EXPECT(last.drop_stat == -1 && get64(last.frames[0].data, 28) == ~0ull);
  EXPECT(m.red_in(good, 5).drop_stat == kOutSaExpired);

  // Short stream, post-fragmented: leading fragments may leave, the rest abort
  m.command(kCmdInstall, false, 6, make_sa(0x9b, false, false, false, 2, 1024, 1));
  const Bytes whole = Model::make_inner(3000, 1, 2, 17, 0, false, 6);
  const OutboundResult cut = m.red_in(Bytes(whole.begin(), whole.begin() + 1500), 6);
  EXPECT(cut.drop_stat == kOutLength && cut.frames.size() == 4);
  if (cut.frames.size() == 4) {
    EXPECT(cut.frames[0].may_abort && !cut.frames[0].must_abort);
    EXPECT(cut.frames[1].must_abort && cut.frames[3].must_abort && cut.frames[3].data.size() == 56);
  }
  EXPECT(m.counter(kOutLength) == 1 && m.counter_max(kOutTxFrames) == m.counter(kOutTxFrames) + 1);
  EXPECT(m.next_seq(6) == 2);

  // Short stream, pre-fragmented: whole inner fragments may leave
  m.command(kCmdInstall, false, 7, make_sa(0x9c, false, false, true, 0, 1500, 1));
  const OutboundResult pieces = m.red_in(Bytes(whole.begin(), whole.begin() + 1600), 7);
  EXPECT(pieces.drop_stat == kOutLength && pieces.frames.size() == 3);
  if (pieces.frames.size() == 3) {
    EXPECT(pieces.frames[0].may_abort && pieces.frames[1].must_abort && pieces.frames[2].must_abort);
    EXPECT(pieces.frames[2].data.size() == 20 + 16 + 156 + 16);
  }
  EXPECT(m.next_seq(7) == 4 && m.counter(kOutLength) == 2);

  // The unaborted leading frame equals that of the whole packet
  Model twin;
  twin.command(kCmdInstall, false, 6, make_sa(0x9b, false, false, false, 2, 1024, 1));
  const OutboundResult full = twin.red_in(whole, 6);
  EXPECT(full.frames.size() == 4 && full.frames[0].data == cut.frames[0].data);
}

// Inbound drops in their documented order

void test_inbound_drops() {
  Model m;
  const SaConfig sa = make_sa(0x4242, true, false, false, 0, 1500, 0);
  m.command(kCmdInstall, true, 11, sa);
  const Bytes inner = Model::make_inner(200, 1, 2, 17, 0, false, 1);
  uint64_t seq = 1;
  auto peer = [&](const PeerOptions& o) { return Model::peer_encapsulate(sa, inner, seq++, 0, o); };
  PeerOptions plain_options;

  Bytes malformed = peer(plain_options);
  malformed[0] = 0x65;
  EXPECT(m.black_in(malformed).drop_stat == kRasMalformed);

  Bytes not_esp = Model::make_inner(90, 1, 2, 17, 0, false, 2);
  m.exceptions.clear();
  EXPECT(m.black_in(not_esp).drop_stat == kRasNotEsp && m.exceptions.size() == 1);
  if (!m.exceptions.empty()) {
    const Bytes& e = m.exceptions.back();
    EXPECT(e[0] == kRasNotEsp && e[1] == 1 && e[2] == 0 && get_le(e, 4, 2) == 90);
    EXPECT(e[6] == 64 && get_le(e, 8, 4) == 0 && Bytes(e.begin() + 24, e.end()) ==
                                                      Bytes(not_esp.begin(), not_esp.begin() + 64));
  }

  const std::vector<Bytes> frags = Model::fragment(peer(plain_options), 120);
  EXPECT(frags.size() == 3 && m.black_in(frags[0]).drop_stat == kRasFragOff);

  Bytes short_stream = peer(plain_options);
  short_stream.pop_back();
  EXPECT(m.black_in(short_stream).drop_stat == kDecShort);

  PeerOptions odd;
  odd.pad_extra = 1;
  EXPECT(m.black_in(peer(odd)).drop_stat == kDecLength);

  SaConfig stranger = sa;
  stranger.spi = 0x4243;
  m.exceptions.clear();
  const Bytes lost = Model::peer_encapsulate(stranger, inner, 77, 0, plain_options);
  EXPECT(m.black_in(lost).drop_stat == kDecNoSa && m.exceptions.size() == 1);
  if (!m.exceptions.empty()) {
    const Bytes& e = m.exceptions.back();
    EXPECT(e[0] == kDecNoSa && e[1] == 1 && get_le(e, 8, 4) == 0x4243 && get_le(e, 16, 8) == 77);
  }

  PeerOptions icv;
  icv.corrupt_icv = true;
  EXPECT(m.black_in(peer(icv)).drop_stat == kDecIcv);
  PeerOptions text;
  text.corrupt_text = true;
  EXPECT(m.black_in(peer(text)).drop_stat == kDecIcv);

  PeerOptions padding;
  padding.pad_extra = 4;
  padding.bad_padding = true;
  EXPECT(m.black_in(peer(padding)).drop_stat == kDecPad);
  padding.bad_padding = false;
  EXPECT(m.black_in(peer(padding)).delivered.size() == 1);

  PeerOptions dummy;
  dummy.next_header = 59;
  EXPECT(m.black_in(peer(dummy)).drop_stat == kDecDummy);
  PeerOptions other;
  other.next_header = 41;
  EXPECT(m.black_in(peer(other)).drop_stat == kDecNextHeader);

  Bytes bad_inner = inner;
  bad_inner[10] ^= 0x40;
  EXPECT(m.black_in(Model::peer_encapsulate(sa, bad_inner, seq++, 0, plain_options)).drop_stat ==
         kDecInner);
  Bytes long_inner = inner;
  long_inner.resize(204, 0);
  EXPECT(m.black_in(Model::peer_encapsulate(sa, long_inner, seq++, 0, plain_options)).drop_stat ==
         kDecInner);

  // Trailing bytes after the total length are dropped, the ingress length counts them
  Bytes trailing = peer(plain_options);
  const uint64_t before = m.counter(kInTxBytes);
  trailing.resize(trailing.size() + 5, 0x55);
  EXPECT(m.black_in(trailing).delivered.size() == 1);
  EXPECT(m.counter(kInTxBytes) - before == trailing.size());

  // Outer options move the ESP start
  PeerOptions options;
  options.outer_options = 2;
  EXPECT(m.black_in(peer(options)).delivered.size() == 1);
}

// Anti-replay window edges

void test_replay_window() {
  Model m;
  const SaConfig sa = make_sa(0x3030, false, false, false, 0, 1500, 0);
  m.command(kCmdInstall, true, 0, sa);
  const Bytes inner = Model::make_inner(60, 1, 2, 17, 0, false, 1);
  auto send = [&](uint64_t seq) {
    return m.black_in(Model::peer_encapsulate(sa, inner, seq, 0, 0, false));
  };
  auto accepted = [&](uint64_t seq) { return send(seq).delivered.size() == 1; };

  EXPECT(!accepted(0));
  EXPECT(accepted(1));
  EXPECT(!accepted(1));
  EXPECT(accepted(1000));
  EXPECT(!accepted(744));
  EXPECT(accepted(745));
  EXPECT(!accepted(745));
  EXPECT(accepted(999));
  EXPECT(!accepted(1000));
  EXPECT(accepted(1001));
  EXPECT(!accepted(745));
  EXPECT(accepted(5000));
  EXPECT(!accepted(4744));
  EXPECT(accepted(4745));
  EXPECT(accepted(4999));

  const InboundResult again = send(5000);
  EXPECT(again.drop_stat == kDecReplay && again.alt_drop_stat == kDecReplayCommit);
  const InboundResult forged =
      m.black_in([&] {
        PeerOptions o;
        o.corrupt_icv = true;
        return Model::peer_encapsulate(sa, inner, 4999, 0, o);
      }());
  EXPECT(forged.drop_stat == kDecReplay && forged.alt_drop_stat == kDecIcv);

  // A failed ICV never moves the window
  PeerOptions o;
  o.corrupt_icv = true;
  EXPECT(m.black_in(Model::peer_encapsulate(sa, inner, 100000, 0, o)).drop_stat == kDecIcv);
  EXPECT(accepted(5001) && accepted(4746));

  // Install with a start and a reinstall reset the window
  SaConfig later = sa;
  later.seq = 300;
  EXPECT(m.command(kCmdInstall, true, 0, later) == kStOk);
  EXPECT(!accepted(300) && accepted(45) && !accepted(44) && accepted(301));

  m.recount(kDecReplay, kDecReplayCommit);
  EXPECT(m.counter(kDecReplayCommit) == 1);
}

// ESN high word inferred across 2^32

void test_esn_boundary() {
  Model m;
  const uint64_t start = 0x100000000ull - 10;
  const SaConfig sa = make_sa(0x5151, true, true, false, 0, 1500, start);
  m.command(kCmdInstall, true, 1, sa);
  const Bytes inner = Model::make_inner(80, 1, 2, 17, 0, false, 3);
  auto accepted = [&](uint64_t seq) {
    return m.black_in(Model::peer_encapsulate(sa, inner, seq, 0, 0, false)).delivered.size() == 1;
  };
  EXPECT(accepted(start + 1));
  EXPECT(accepted(0x100000000ull + 5));
  EXPECT(accepted(0x100000000ull - 3));
  EXPECT(!accepted(start));
  EXPECT(accepted(0x100000000ull));
  EXPECT(accepted(0x100000000ull + 0x80000000ull));

  // The high word follows the top, so the same low word a subspace later is new
  EXPECT(accepted(0x200000000ull + 5));
  EXPECT(!accepted(0x100000000ull + 5));

  // A peer using the wrong high word fails the ICV
  Bytes packet = Model::peer_encapsulate(sa, inner, 0x300000000ull + 6, 0, 0, false);
  EXPECT(m.black_in(packet).drop_stat == kDecIcv);

  // Below the first window of the space the high word would be negative, so the pre-check refuses it
  Model low;
  const SaConfig young = make_sa(0x5252, false, true, false, 0, 1500, 5);
  low.command(kCmdInstall, true, 2, young);
  EXPECT(low.black_in(Model::peer_encapsulate(young, inner, 0xfffffff0ull, 0, 0, false))
             .drop_stat == kDecReplay);
  EXPECT(low.black_in(Model::peer_encapsulate(young, inner, 3, 0, 0, false)).delivered.size() == 1);
}

// SA command status codes and refusals

void test_commands() {
  Model m;
  const SaConfig a = make_sa(0x10, false, false, false, 0, 1500, 1);
  m.set_initializing(true);
  EXPECT(m.command(kCmdInstall, true, 0, a) == kStBusy);
  m.set_initializing(false);

  SaConfig wrong = a;
  wrong.mode = mode_word(false, false, false, 0, 64, 1023);
  EXPECT(m.command(kCmdInstall, true, 0, wrong) == kStBadArg);
  wrong.mode = mode_word(false, false, false, 0, 64, 9199);
  EXPECT(m.command(kCmdInstall, false, 0, wrong) == kStBadArg);
  wrong.mode = mode_word(false, false, false, 3, 64, 1500);
  EXPECT(m.command(kCmdInstall, false, 0, wrong) == kStBadArg);
  EXPECT(m.command(CmdOp(0), false, 0, a) == kStBadArg);
  EXPECT(m.command(kCmdMode, false, 0, a) == kStNotValid);
  EXPECT(m.command(kCmdDelete, true, 0, a) == kStNotValid);

  EXPECT(m.command(kCmdInstall, true, 0, a) == kStOk);
  EXPECT(m.command(kCmdInstall, true, 1, a) == kStDupSpi);
  EXPECT(m.command(kCmdInstall, true, 0, a) == kStOk);
  EXPECT(m.command(kCmdInstall, false, 1, a) == kStOk);
  EXPECT(m.command(kCmdDelete, true, 0, a) == kStOk);
  EXPECT(m.command(kCmdInstall, true, 1, a) == kStOk);
  EXPECT((m.irq_status() & 1u) != 0);

  // A refused rekey keeps the old SA running, a MODE keeps the numbers
  const Bytes inner = Model::make_inner(1400, 1, 2, 17, 0, false, 1);
  EXPECT(m.red_in(inner, 1).drop_stat == -1);
  SaConfig rekey = make_sa(0x11, true, false, false, 3, 1500, 50, 9);
  EXPECT(m.command(kCmdInstall, false, 1, rekey) == kStBadArg);
  const OutboundResult kept = m.red_in(inner, 1);
  EXPECT(kept.frames.size() == 1 && get64(kept.frames[0].data, 28) == 2);
  SaConfig mode = a;
  mode.mode = mode_word(true, true, false, 1, 9, 1024);
  EXPECT(m.command(kCmdMode, false, 1, mode) == kStOk);
  EXPECT(m.red_in(inner, 1).drop_stat == kOutDf);
  mode.mode = mode_word(true, true, false, 2, 9, 1024);
  EXPECT(m.command(kCmdMode, false, 1, mode) == kStOk);
  const OutboundResult after = m.red_in(inner, 1);
  EXPECT(after.frames.size() == 2 && get64(after.frames[0].data, 28) == 4);
  EXPECT(after.frames.size() == 2 && after.frames[0].data[8] == 9);
  Bytes plain;
  EXPECT(m.next_ident(1) == 4);
  EXPECT(m.command(kCmdDelete, false, 1, wrong) == kStOk);
  EXPECT(m.red_in(inner, 1).drop_stat == kOutSaInvalid);
}

// Outbound through the model and back in through a second model

void test_end_to_end() {
  Model out, in;
  in.set_ras_enable(true);
  std::mt19937 rng(7);
  for (int sa = 0; sa < 8; ++sa) {
    const bool aes256 = sa & 1, esn = sa & 2, prefrag = sa & 4;
    const int mtu = 1024 + 97 * sa;
    out.command(kCmdInstall, false, uint8_t(sa),
                make_sa(0x700 + uint32_t(sa), aes256, esn, prefrag, 2, mtu, 1, uint8_t(sa)));
    in.command(kCmdInstall, true, uint8_t(40 + sa),
               make_sa(0x700 + uint32_t(sa), aes256, esn, false, 0, 1500, 0, uint8_t(sa)));
  }
  int delivered = 0;
  for (int i = 0; i < 200; ++i) {
    const uint8_t sa = uint8_t(rng() % 8);
    const int length = 20 + int(rng() % 4000);
    const Bytes inner = Model::make_inner(length, 1, 2, 17, 0, false, uint32_t(i));
    const OutboundResult r = out.red_in(inner, sa);
    EXPECT(r.drop_stat == -1);
    Bytes rebuilt;
    int pieces = 0;
    for (const BlackFrame& f : r.frames) {
      const InboundResult got = in.black_in(f.data);
      for (const RedPacket& p : got.delivered) {
        EXPECT(p.sa == 40 + sa);
        pieces++;
        if (pieces == 1) rebuilt = p.data;
        else rebuilt.insert(rebuilt.end(), p.data.begin() + 20, p.data.end());
      }
    }
    if (pieces == 1) EXPECT(rebuilt == inner);
    if (pieces > 1) EXPECT(Bytes(rebuilt.begin() + 20, rebuilt.end()) ==
                           Bytes(inner.begin() + 20, inner.end()));
    delivered += pieces > 0;
  }
  EXPECT(delivered == 200 && in.counters_exact());
}

// Reassembly rules

Bytes piece_of(const Bytes& packet, size_t first, size_t last, bool mf) {
  Bytes out(packet.begin(), packet.begin() + 20);
  out.insert(out.end(), packet.begin() + long(20 + first), packet.begin() + long(20 + last));
  const uint16_t field = uint16_t((mf ? 0x2000 : 0) | (first / 8));
  out[2] = uint8_t(out.size() >> 8);
  out[3] = uint8_t(out.size());
  out[6] = uint8_t(field >> 8);
  out[7] = uint8_t(field);
  out[10] = out[11] = 0;
  const uint16_t sum = Model::ip_checksum(out.data(), 20);
  out[10] = uint8_t(sum >> 8);
  out[11] = uint8_t(sum);
  return out;
}

void test_reassembly() {
  Model m;
  m.set_ras_enable(true);
  const SaConfig sa = make_sa(0x6161, true, false, false, 0, 1500, 0);
  m.command(kCmdInstall, true, 9, sa);
  uint64_t seq = 1;
  uint16_t ident = 100;
  auto packet = [&](int length) {
    const Bytes inner = Model::make_inner(length, 1, 2, 17, 0, false, uint32_t(seq));
    return Model::peer_encapsulate(sa, inner, seq++, ident++, 0, false);
  };

  // Last fragment first, then the rest backwards
  Bytes a = packet(3000);
  std::vector<Bytes> f = Model::fragment(a, 1024);
  EXPECT(f.size() == 4);
  for (size_t i = f.size(); i-- > 1;) EXPECT(m.black_in(f[i]).held);
  const InboundResult whole = m.black_in(f[0]);
  EXPECT(whole.delivered.size() == 1 && whole.delivered[0].sa == 9);
  EXPECT(m.counter(kRasReassembled) == 1 && m.ras_open() == 0 && m.ras_free_pages() == 512);

  // Exact duplicate, then completion
  Bytes b = packet(2000);
  f = Model::fragment(b, 1024);
  EXPECT(m.black_in(f[0]).held && m.black_in(f[0]).drop_stat == kRasDuplicate);
  EXPECT(m.black_in(f[2]).held && m.black_in(f[1]).delivered.size() == 1);

  // Overlap poisons, later fragments count as poisoned until the timeout
  Bytes c = packet(3000);
  EXPECT(m.black_in(piece_of(c, 0, 1000, true)).held);
  EXPECT(m.black_in(piece_of(c, 504, 1504, true)).drop_stat == kRasOverlap);
  EXPECT(m.counter(kRasPoisoned) == 1 && m.ras_free_pages() == 512);
  EXPECT(m.black_in(piece_of(c, 1504, 2000, true)).drop_stat == kRasPoisoned);
  m.ras_timeout();
  EXPECT(m.ras_open() == 0 && m.counter(kRasTimeout) == 0);

  // End rules
  Bytes d = packet(3000);
  const size_t end = d.size() - 20;
  EXPECT(m.black_in(piece_of(d, 2000, end, false)).held);
  EXPECT(m.black_in(piece_of(d, 1000, end, true)).drop_stat == kRasEnd);
  Bytes e = packet(3000);
  EXPECT(m.black_in(piece_of(e, 2000, end, true)).held);
  EXPECT(m.black_in(piece_of(e, 1000, 1600, false)).drop_stat == kRasEnd);
  EXPECT(m.counter(kRasPoisoned) == 4 && m.counter(kRasEnd) == 2);

  // Too large and too many
  Bytes g = packet(200);
  EXPECT(m.black_in(piece_of(g, 0, 96, true)).held);
  Bytes far = piece_of(g, 0, 96, true);
  far[6] = 0x24;
  far[7] = 0x9c;  // offset 1180 units, payload ends at 9536
  far[10] = far[11] = 0;
  const uint16_t sum = Model::ip_checksum(far.data(), 20);
  far[10] = uint8_t(sum >> 8);
  far[11] = uint8_t(sum);
  EXPECT(m.black_in(far).drop_stat == kRasTooLarge);
  Bytes h = packet(400);
  for (size_t i = 0; i < 16; ++i) EXPECT(m.black_in(piece_of(h, i * 16, i * 16 + 16, true)).held);
  EXPECT(m.black_in(piece_of(h, 256, 272, true)).drop_stat == kRasTooMany);
  m.ras_timeout();

  // Timeout of an open datagram
  Bytes t = packet(3000);
  EXPECT(m.black_in(piece_of(t, 0, 1000, true)).held);
  m.ras_timeout();
  EXPECT(m.counter(kRasTimeout) == 1 && m.ras_free_pages() == 512);

  // Page exhaustion evicts the oldest open datagram
  for (int k = 0; k < 15; ++k) {
    const std::vector<Bytes> parts = Model::fragment(packet(9000), 1500);
    for (size_t i = 0; i + 1 < parts.size(); ++i) m.black_in(parts[i]);
    EXPECT(m.ras_free_pages() >= 0);
  }
  EXPECT(m.counter(kRasEvicted) == 6 && m.ras_open() == 14);
  EXPECT(m.ras_free_pages() == 512 - 14 * 35);
  m.ras_timeout();

  EXPECT(m.counter(kInRxBytes) ==
         m.counter(kInTxBytes) + m.counter(kRasDropBytes) + m.counter(kDecDropBytes));
  EXPECT(m.counters_exact() && m.counter(kInTxPkts) == 2);
}

// Counter conservation under mixed traffic

void test_conservation() {
  Model m;
  std::mt19937 rng(15);
  std::vector<SaConfig> peers;
  for (int sa = 0; sa < 4; ++sa) {
    const uint64_t start = sa == 2 ? 0xffffffc0ull : 1;
    const SaConfig cfg = make_sa(0x900 + uint32_t(sa), sa & 1, false, sa == 3, int(rng() % 3),
                                 1024 + int(rng() % 2000), start, uint8_t(sa));
    m.command(kCmdInstall, false, uint8_t(sa), cfg);
    m.command(kCmdInstall, true, uint8_t(sa), cfg);
    peers.push_back(cfg);
  }
  for (int i = 0; i < 600; ++i) {
    const int kind = int(rng() % 10);
    const uint8_t sa = uint8_t(rng() % 6);
    const int length = kind == 9 ? 9150 + int(rng() % 100) : 20 + int(rng() % 3000);
    Bytes inner = Model::make_inner(length, 1, 2, 17, 0, rng() % 4 == 0, uint32_t(i));
    if (kind == 0) inner[10] ^= 1;
    if (kind == 1) inner.resize(inner.size() / 2 + 10);
    if (kind == 2) inner.resize(inner.size() + rng() % 9, 0);
    m.red_in(inner, sa);

    SaConfig peer = peers[sa % 4];
    if (kind == 7) peer.spi ^= 0x10000;
    PeerOptions o;
    o.corrupt_icv = kind == 3;
    o.next_header = kind == 4 ? 59 : 4;
    Bytes black = Model::peer_encapsulate(peer, inner, uint64_t(1 + 2 * i) + rng() % 40, 0, o);
    if (kind == 5) black.resize(black.size() - 3);
    if (kind == 6) {
      black[9] = 6;
      black[10] = black[11] = 0;
      const uint16_t sum = Model::ip_checksum(black.data(), 20);
      black[10] = uint8_t(sum >> 8);
      black[11] = uint8_t(sum);
    }
    m.black_in(black);
  }
  EXPECT(m.counter(kOutRxBytes) == m.counter(kOutTxBytes) + m.counter(kOutDropBytes));
  EXPECT(m.counter(kOutRxPkts) == m.counter(kOutTxPkts) + sum_counters(m, kOutMalformed, kOutLength));
  EXPECT(m.counter(kInRxBytes) ==
         m.counter(kInTxBytes) + m.counter(kRasDropBytes) + m.counter(kDecDropBytes));
  EXPECT(m.counter(kInRxPkts) == m.counter(kInTxPkts) + sum_counters(m, kRasMalformed, kDecReplayCommit));
  EXPECT(m.counter(kExcReports) == m.exceptions.size());
  EXPECT(m.counter(kOutTxPkts) > 100 && m.counter(kInTxPkts) > 50);
  EXPECT(m.counter_max(kOutTxFrames) > m.counter(kOutTxFrames));
  for (int n = kOutMalformed; n <= kOutLength; ++n) EXPECT(m.counter(n) > 0);
  for (int n : {kDecShort, kDecNoSa, kDecReplay, kDecIcv, kDecDummy, kRasNotEsp})
    EXPECT(m.counter(n) > 0);
}

}  // namespace

int main() {
  const std::vector<std::pair<const char*, std::function<void()>>> tests = {
      {"gcm_vectors", test_gcm_vectors},
      {"esp_round_trip", test_esp_round_trip},
      {"outbound_fields", test_outbound_fields},
      {"fragment_example", test_fragment_example},
      {"prefrag", test_prefrag},
      {"outbound_drops", test_outbound_drops},
      {"inbound_drops", test_inbound_drops},
      {"replay_window", test_replay_window},
      {"esn_boundary", test_esn_boundary},
      {"commands", test_commands},
      {"end_to_end", test_end_to_end},
      {"reassembly", test_reassembly},
      {"conservation", test_conservation},
  };
  int passed = 0, failed = 0;
  for (const auto& test : tests) {
    failures_in_test = 0;
    test.second();
    std::printf("%-18s %s\n", test.first, failures_in_test ? "FAIL" : "ok");
    (failures_in_test ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
