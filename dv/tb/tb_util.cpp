// Packet helpers and an independent ESP implementation on libcrypto
#include "tb_util.h"

#include <openssl/evp.h>

#include <algorithm>
#include <cstdio>
#include <map>

namespace tb {

uint16_t checksum(const uint8_t* data, int length) {
  uint32_t sum = 0;
  for (int i = 0; i + 1 < length; i += 2) sum += uint32_t(data[i]) << 8 | data[i + 1];
  if (length & 1) sum += uint32_t(data[length - 1]) << 8;
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return uint16_t(~sum);
}

uint16_t get16(const Bytes& b, size_t at) { return uint16_t(b[at] << 8 | b[at + 1]); }
uint32_t get32(const Bytes& b, size_t at) { return uint32_t(get16(b, at)) << 16 | get16(b, at + 2); }
uint64_t get64(const Bytes& b, size_t at) { return uint64_t(get32(b, at)) << 32 | get32(b, at + 4); }

void put16(Bytes& b, size_t at, uint16_t v) {
  b[at] = uint8_t(v >> 8);
  b[at + 1] = uint8_t(v);
}
void put32(Bytes& b, size_t at, uint32_t v) {
  put16(b, at, uint16_t(v >> 16));
  put16(b, at + 2, uint16_t(v));
}
void put64(Bytes& b, size_t at, uint64_t v) {
  put32(b, at, uint32_t(v >> 32));
  put32(b, at + 4, uint32_t(v));
}

std::string hex(const Bytes& b, size_t from, size_t count) {
  std::string s;
  char buf[4];
  for (size_t i = from; i < b.size() && i < from + count; i++) {
    snprintf(buf, sizeof buf, "%02x", b[i]);
    s += buf;
  }
  if (from + count < b.size()) s += "..";
  return s;
}

Ipv4 parse_ipv4(const Bytes& b) {
  Ipv4 h;
  if (b.size() < 20) return h;
  h.ihl = b[0] & 15;
  if ((b[0] >> 4) != 4 || h.ihl < 5 || b.size() < size_t(h.ihl) * 4) return h;
  h.ok = true;
  h.total = get16(b, 2);
  h.ident = get16(b, 4);
  uint16_t flags = get16(b, 6);
  h.df = flags & 0x4000;
  h.mf = flags & 0x2000;
  h.offset = (flags & 0x1fff) * 8;
  h.ttl = b[8];
  h.proto = b[9];
  h.checksum_ok = checksum(b.data(), h.ihl * 4) == 0;
  return h;
}

void fix_checksum(Bytes& packet) {
  int ihl = (packet[0] & 15) * 4;
  put16(packet, 10, 0);
  put16(packet, 10, checksum(packet.data(), ihl));
}

namespace {

const EVP_CIPHER* gcm_cipher(const al::SaConfig& sa) {
  return (sa.mode & 1) ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
}

Bytes nonce_of(const al::SaConfig& sa, uint64_t seq) {
  Bytes n(12);
  put32(n, 0, sa.salt);
  put64(n, 4, seq);
  return n;
}

Bytes aad_of(const al::SaConfig& sa, uint64_t seq) {
  bool esn = sa.mode & 2;
  Bytes a(esn ? 12 : 8);
  put32(a, 0, sa.spi);
  if (esn) {
    put32(a, 4, uint32_t(seq >> 32));
    put32(a, 8, uint32_t(seq));
  } else {
    put32(a, 4, uint32_t(seq));
  }
  return a;
}

// Runs GCM one way; on decryption the tag is checked
bool gcm(bool encrypt, const al::SaConfig& sa, uint64_t seq, const Bytes& in, Bytes* out,
         uint8_t tag[16]) {
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  Bytes nonce = nonce_of(sa, seq);
  Bytes aad = aad_of(sa, seq);
  int len = 0;
  bool good = true;
  out->assign(in.size(), 0);
  good &= EVP_CipherInit_ex(ctx, gcm_cipher(sa), nullptr, nullptr, nullptr, encrypt) == 1;
  good &= EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  good &= EVP_CipherInit_ex(ctx, nullptr, nullptr, sa.key.data(), nonce.data(), encrypt) == 1;
  good &= EVP_CipherUpdate(ctx, nullptr, &len, aad.data(), int(aad.size())) == 1;
  if (!in.empty()) good &= EVP_CipherUpdate(ctx, out->data(), &len, in.data(), int(in.size())) == 1;
  if (encrypt) {
    good &= EVP_CipherFinal_ex(ctx, nullptr, &len) == 1;
    good &= EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) == 1;
  } else {
    good &= EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, 16, tag) == 1;
    uint8_t scratch[16];
    good &= EVP_CipherFinal_ex(ctx, scratch, &len) == 1;
  }
  EVP_CIPHER_CTX_free(ctx);
  return good;
}

}  // namespace

Bytes esp_region(const Bytes& inner, int pad_extra, uint8_t next_header) {
  int pad = int((2 - inner.size()) & 3) + pad_extra;
  Bytes r(inner);
  for (int i = 1; i <= pad; i++) r.push_back(uint8_t(i));
  r.push_back(uint8_t(pad));
  r.push_back(next_header);
  return r;
}

Bytes esp_seal(const al::SaConfig& sa, const Bytes& region, uint64_t seq, uint16_t ident,
               uint8_t tos, bool df, uint8_t ttl) {
  size_t esp_len = 16 + region.size() + 16;
  Bytes p(20 + esp_len, 0);
  p[0] = 0x45;
  p[1] = tos;
  put16(p, 2, uint16_t(p.size()));
  put16(p, 4, ident);
  put16(p, 6, df ? 0x4000 : 0);
  p[8] = ttl;
  p[9] = 50;
  put32(p, 12, sa.tun_src);
  put32(p, 16, sa.tun_dst);
  fix_checksum(p);
  put32(p, 20, sa.spi);
  put32(p, 24, uint32_t(seq));
  put64(p, 28, seq);
  Bytes cipher;
  uint8_t tag[16];
  gcm(true, sa, seq, region, &cipher, tag);
  std::copy(cipher.begin(), cipher.end(), p.begin() + 36);
  std::copy(tag, tag + 16, p.begin() + 36 + long(cipher.size()));
  return p;
}

bool esp_open(const al::SaConfig& sa, const Bytes& outer, Bytes* region, std::string* why) {
  Ipv4 h = parse_ipv4(outer);
  if (!h.ok || !h.checksum_ok || h.proto != 50 || size_t(h.total) != outer.size()) {
    *why = "bad outer header";
    return false;
  }
  size_t esp = size_t(h.ihl) * 4;
  if (outer.size() < esp + 36) {
    *why = "ESP too short";
    return false;
  }
  if (get32(outer, esp) != sa.spi) {
    *why = "SPI differs from the SA";
    return false;
  }
  uint64_t seq = get64(outer, esp + 8);
  if (uint32_t(seq) != get32(outer, esp + 4)) {
    *why = "IV does not carry the sequence number";
    return false;
  }
  Bytes cipher(outer.begin() + long(esp) + 16, outer.end() - 16);
  uint8_t tag[16];
  std::copy(outer.end() - 16, outer.end(), tag);
  if (!gcm(false, sa, seq, cipher, region, tag)) {
    *why = "ICV does not verify under libcrypto";
    return false;
  }
  return true;
}

bool reassemble(const std::vector<Bytes>& fragments, Bytes* whole, std::string* why) {
  std::map<int, const Bytes*> by_offset;
  int end = -1;
  for (const Bytes& f : fragments) {
    Ipv4 h = parse_ipv4(f);
    if (!h.ok || !h.checksum_ok || size_t(h.total) != f.size()) {
      *why = "bad fragment header";
      return false;
    }
    by_offset[h.offset] = &f;
    if (!h.mf) end = h.offset + h.total - h.ihl * 4;
  }
  if (end < 0 || by_offset.begin()->first != 0) {
    *why = "fragments incomplete";
    return false;
  }
  const Bytes& first = *by_offset.begin()->second;
  int ihl = (first[0] & 15) * 4;
  whole->assign(first.begin(), first.begin() + ihl);
  for (auto& [offset, frag] : by_offset) {
    if (int(whole->size()) - ihl != offset) {
      *why = "fragment gap or overlap";
      return false;
    }
    whole->insert(whole->end(), frag->begin() + ihl, frag->end());
  }
  if (int(whole->size()) - ihl != end) {
    *why = "fragments past the last one";
    return false;
  }
  put16(*whole, 2, uint16_t(whole->size()));
  put16(*whole, 6, 0);
  fix_checksum(*whole);
  return true;
}

}  // namespace tb
