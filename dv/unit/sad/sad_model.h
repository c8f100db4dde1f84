// Reference model of the SA store rules, one call per accepted request
#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <utility>
#include <vector>

namespace sad {

typedef unsigned __int128 u128;

enum CmdOp { OP_NONE = 0, OP_INSTALL = 1, OP_MODE = 2, OP_DELETE = 3 };
enum CmdStatus { ST_OK = 0, ST_BUSY = 1, ST_DUP_SPI = 2, ST_TABLE_FULL = 3, ST_NOT_VALID = 4, ST_BAD_ARG = 5 };
enum FetchStatus { FS_OK = 0, FS_INVALID = 1, FS_EXPIRED = 2 };
enum CommitStatus { CS_OK = 0, CS_REPLAY = 1, CS_STALE = 2 };

const int NUM_SA = 256;
const int WINDOW = 256;
const int WAYS = 4;

// SA_MODE fields
inline bool mode_aes256(uint32_t m) { return m & 1; }
inline bool mode_esn(uint32_t m) { return (m >> 1) & 1; }
inline bool mode_prefrag(uint32_t m) { return (m >> 2) & 1; }
inline unsigned mode_df(uint32_t m) { return (m >> 3) & 3; }
inline unsigned mode_mtu(uint32_t m) { return (m >> 16) & 0x3fff; }
// Sequence numbers a packet needs: one per inner piece when it is pre-fragmented
inline int pieces_needed(uint32_t mode, int len, bool ihl5, bool df) {
  const int mtu = int(mode_mtu(mode));
  const int pad = (2 - len) & 3;
  const bool fits = 20 + len + pad + 34 <= mtu;
  if (!mode_prefrag(mode) || !ihl5 || df || fits) return 1;
  const int piece = (mtu - 76) & ~7;
  return (len - 20 + piece - 1) / piece;
}

const uint32_t MODE_UPDATE_MASK = (1u << 2) | (3u << 3) | (0xffu << 8) | (0x3fffu << 16);

struct Key {
  uint64_t w[4];  // w[0] holds key bytes 0-7
  bool operator==(const Key &o) const {
    return w[0] == o.w[0] && w[1] == o.w[1] && w[2] == o.w[2] && w[3] == o.w[3];
  }
};

struct Block {
  uint64_t hi, lo;
  bool operator==(const Block &o) const { return hi == o.hi && lo == o.lo; }
};

// The testbench's stand-in for al_gcm computes this instead of E(K, 0)
inline uint64_t rotl(uint64_t x, int n) { return (x << n) | (x >> (64 - n)); }
inline Block h_stub(const Key &k, bool aes256) {
  Block b;
  b.hi = k.w[0] ^ rotl(k.w[2], 13) ^ 0x0123456789abcdefull ^ (aes256 ? 0x5aull : 0);
  b.lo = k.w[1] ^ rotl(k.w[3], 29) ^ 0xfedcba9876543210ull;
  return b;
}

// Bucket choices of the SPI table
inline int bucket_first(uint32_t s) {
  return ((s & 0x7f) ^ ((s >> 7) & 0x7f) ^ ((s >> 14) & 0x7f) ^ ((s >> 21) & 0x7f) ^ (s >> 28)) & 0x7f;
}
inline uint32_t rotl7(uint32_t x, int n) { return ((x << n) | (x >> (7 - n))) & 0x7f; }
inline int bucket_second(uint32_t s) {
  uint32_t top = s >> 28;
  return 128 | (rotl7(s & 0x7f, 1) ^ rotl7((s >> 7) & 0x7f, 3) ^ rotl7((s >> 14) & 0x7f, 5) ^
                rotl7((s >> 21) & 0x7f, 2) ^ (((top << 3) | (top >> 1)) & 0x7f));
}

struct Command {
  int op = 0;
  bool inbound = false;
  int index = 0;
  Key key{};
  uint32_t salt = 0, spi = 0, src = 0, dst = 0, mode = 0;
  uint64_t seq = 0;
};

struct Sa {
  bool valid = false;
  Key key{};
  Block h{};
  uint32_t salt = 0, spi = 0, src = 0, dst = 0, mode = 0;
  uint8_t gen = 0;
  // outbound
  uint64_t seq = 0;
  uint16_t ident = 0;
  bool expired = false;
  bool spent = false;
  // inbound
  uint64_t top = 0;
  std::bitset<WINDOW> window;
};

struct FetchResult {
  int status;
  int count;
  Sa sa;
  uint64_t seq;
  uint16_t ident;
};

struct Check {
  uint64_t seq;
  bool ok;
  bool operator==(const Check &o) const { return seq == o.seq && ok == o.ok; }
};

struct LookupResult {
  bool hit;
  int index;
  Sa sa;
  Check check;
};

inline bool window_ok(const Sa &sa, uint64_t s) {
  if (s > sa.top) return true;
  if (sa.top >= WINDOW && s <= sa.top - WINDOW) return false;
  return !sa.window[s % WINDOW];
}

class Model {
 public:
  std::array<Sa, NUM_SA> out, in;
  std::array<std::vector<std::pair<uint32_t, int>>, NUM_SA> table;

  void reset() {
    for (auto &s : out) s = Sa();
    for (auto &s : in) s = Sa();
    for (auto &b : table) b.clear();
  }

  int command(const Command &c, bool initialized) {
    if (!initialized) return ST_BUSY;
    Sa &sa = c.inbound ? in[c.index] : out[c.index];
    bool args_bad = c.op == OP_NONE ||
                    ((c.op == OP_INSTALL || c.op == OP_MODE) &&
                     (mode_mtu(c.mode) < 1024 || mode_mtu(c.mode) > 9198 || mode_df(c.mode) == 3));
    if (args_bad) return ST_BAD_ARG;
    if (c.op != OP_INSTALL && !sa.valid) return ST_NOT_VALID;
    if (c.op == OP_MODE) {
      sa.mode = (sa.mode & ~MODE_UPDATE_MASK) | (c.mode & MODE_UPDATE_MASK);
      return ST_OK;
    }
    if (c.op == OP_DELETE) {
      sa.valid = false;
      if (c.inbound) table_remove(c.index);
      return ST_OK;
    }
    if (c.inbound) {
      for (int i = 0; i < NUM_SA; i++)
        if (i != c.index && in[i].valid && in[i].spi == c.spi) return ST_DUP_SPI;
      int first = bucket_first(c.spi), second = bucket_second(c.spi);
      int load_first = load_without(first, c.index), load_second = load_without(second, c.index);
      if (load_first == WAYS && load_second == WAYS) return ST_TABLE_FULL;
      table_remove(c.index);
      table[load_second < load_first ? second : first].push_back({c.spi, c.index});
    }
    Key k = c.key;
    if (!mode_aes256(c.mode)) k.w[2] = k.w[3] = 0;
    sa.valid = true;
    sa.key = k;
    sa.h = h_stub(k, mode_aes256(c.mode));
    sa.salt = c.salt;
    sa.spi = c.spi;
    sa.src = c.src;
    sa.dst = c.dst;
    sa.mode = c.mode;
    sa.gen = uint8_t(sa.gen + 1);
    sa.seq = c.seq;
    sa.ident = 0;
    sa.expired = false;
    sa.spent = false;
    sa.top = c.seq;
    sa.window.reset();
    sa.window[c.seq % WINDOW] = true;
    return ST_OK;
  }

  FetchResult fetch(int index, int len, bool ihl5, bool df) {
    Sa &sa = out[index];
    const int count = pieces_needed(sa.mode, len, ihl5, df);
    FetchResult r{FS_OK, count, sa, sa.seq, sa.ident};
    if (!sa.valid) {
      r.status = FS_INVALID;
      return r;
    }
    u128 last = u128(sa.seq) + count - 1;
    u128 limit = mode_esn(sa.mode) ? u128(UINT64_MAX) : u128(UINT32_MAX);
    if (sa.expired || sa.spent || last > limit) {
      r.status = FS_EXPIRED;
      sa.expired = true;
      return r;
    }
    u128 next = u128(sa.seq) + count;
    if (next >> 64) sa.spent = true;
    sa.seq = uint64_t(next);
    sa.ident = uint16_t(sa.ident + count);
    return r;
  }

  int find_spi(uint32_t spi) const {
    for (int i = 0; i < NUM_SA; i++)
      if (in[i].valid && in[i].spi == spi) return i;
    return -1;
  }

  // High word as in RFC 4303 Appendix A, and the window test on the result
  static Check precheck(const Sa &sa, uint32_t low) {
    if (!mode_esn(sa.mode)) return Check{low, window_ok(sa, low)};
    uint32_t top_low = uint32_t(sa.top), top_high = uint32_t(sa.top >> 32);
    uint32_t base = top_low - (WINDOW - 1);
    int64_t high;
    if (top_low >= WINDOW - 1)
      high = low >= base ? int64_t(top_high) : int64_t(top_high) + 1;
    else
      high = low >= base ? int64_t(top_high) - 1 : int64_t(top_high);
    bool in_range = high >= 0 && high <= int64_t(UINT32_MAX);
    uint64_t seq = (uint64_t(uint32_t(high)) << 32) | low;
    return Check{seq, in_range && window_ok(sa, seq)};
  }

  LookupResult lookup(uint32_t spi, uint32_t low) const {
    LookupResult r{};
    r.index = find_spi(spi);
    r.hit = r.index >= 0;
    if (r.hit) {
      r.sa = in[r.index];
      r.check = precheck(in[r.index], low);
    }
    return r;
  }

  int commit(int index, uint64_t s, uint8_t gen) {
    Sa &sa = in[index];
    if (!sa.valid || sa.gen != gen) return CS_STALE;
    if (!window_ok(sa, s)) return CS_REPLAY;
    if (s > sa.top) {
      if (s - sa.top >= WINDOW) {
        sa.window.reset();
      } else {
        for (uint64_t k = sa.top + 1; k < s; k++) sa.window[k % WINDOW] = false;
      }
      sa.top = s;
    }
    sa.window[s % WINDOW] = true;
    return CS_OK;
  }

 private:
  int load_without(int bucket, int index) const {
    int n = 0;
    for (auto &e : table[bucket])
      if (e.second != index) n++;
    return n;
  }

  void table_remove(int index) {
    for (auto &b : table)
      for (size_t i = 0; i < b.size(); i++)
        if (b[i].second == index) {
          b.erase(b.begin() + i);
          return;
        }
  }
};

}  // namespace sad
