// Transaction-level reference model of Alliston-IPsec
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace al {

using Bytes = std::vector<uint8_t>;

constexpr int kNumSa = 256;
constexpr int kNumStats = 48;

enum CmdOp : uint8_t { kCmdInstall = 1, kCmdMode = 2, kCmdDelete = 3 };

enum CmdStatus : uint8_t {
  kStOk = 0,
  kStBusy = 1,
  kStDupSpi = 2,
  kStTableFull = 3,
  kStNotValid = 4,
  kStBadArg = 5
};

// Counter numbers, as in the register map
enum Stat : int {
  kOutRxPkts = 0,
  kOutRxBytes = 1,
  kOutTxPkts = 2,
  kOutTxBytes = 3,
  kOutTxFrames = 4,
  kOutDropBytes = 5,
  kOutMalformed = 6,
  kOutOversize = 7,
  kOutSaInvalid = 8,
  kOutSaExpired = 9,
  kOutDf = 10,
  kOutLength = 11,
  kOutOptionsPost = 12,
  kInRxPkts = 16,
  kInRxBytes = 17,
  kInTxPkts = 18,
  kInTxBytes = 19,
  kRasDropBytes = 20,
  kDecDropBytes = 21,
  kRasMalformed = 22,
  kRasNotEsp = 23,
  kRasFragOff = 24,
  kRasDuplicate = 25,
  kRasOverlap = 26,
  kRasTooMany = 27,
  kRasTooLarge = 28,
  kRasEnd = 29,
  kRasEvicted = 30,
  kRasTimeout = 31,
  kRasNoRoom = 32,
  kRasPoisoned = 33,
  kDecShort = 34,
  kDecLength = 35,
  kDecNoSa = 36,
  kDecReplay = 37,
  kDecIcv = 38,
  kDecPad = 39,
  kDecNextHeader = 40,
  kDecDummy = 41,
  kDecInner = 42,
  kDecStale = 43,
  kDecReplayCommit = 44,
  kExcReports = 45,
  kExcLost = 46,
  kRasReassembled = 47
};

// The SA shadow registers as the host writes them
struct SaConfig {
  std::array<uint8_t, 32> key{};  // key bytes 0..31, AES-128 uses 0..15
  uint32_t salt = 0;
  uint32_t spi = 0;
  uint32_t tun_src = 0;
  uint32_t tun_dst = 0;
  uint32_t mode = 0;  // SA_MODE layout
  uint64_t seq = 0;   // SA_SEQ_HI:SA_SEQ_LO
};

// SA_MODE fields
inline uint32_t mode_word(bool aes256, bool esn, bool prefrag, int df, int ttl, int mtu) {
  return (aes256 ? 1u : 0u) | (esn ? 2u : 0u) | (prefrag ? 4u : 0u) | (uint32_t(df & 3) << 3) |
         (uint32_t(ttl & 0xff) << 8) | (uint32_t(mtu & 0x3fff) << 16);
}

// One expected frame at black out
struct BlackFrame {
  Bytes data;              // exact bytes when the frame is not aborted
  bool must_abort = false; // the frame holds filler, so tuser[0] must be set
  bool may_abort = false;  // the frame belongs to a short packet and may be aborted
};

// One expected packet at red out
struct RedPacket {
  Bytes data;
  uint8_t sa = 0;
};

// Outcome of one inbound packet
struct InboundResult {
  std::vector<RedPacket> delivered;  // zero or one packet with reassembly off
  int drop_stat = -1;                // counter that counted the drop, or -1
  // DEC_REPLAY drops only: the counter the hardware uses instead when the
  // pre-check saw the window before an earlier packet of the SA committed
  int alt_drop_stat = -1;
  bool held = false;  // fragment stored for reassembly, so far counted as received only
};

// Options of a peer ESP packet, for building good and bad inbound traffic
struct PeerOptions {
  uint8_t tos = 0;
  bool df = false;
  int pad_extra = 0;          // padding beyond the minimum, pad length stays below 256
  uint8_t next_header = 4;
  bool bad_padding = false;   // first padding byte wrong, needs some padding
  bool corrupt_icv = false;   // last ICV byte flipped
  bool corrupt_text = false;  // first encrypted byte flipped after sealing
  int outer_options = 0;      // 32-bit option words in the outer header (zero bytes)
  uint8_t ttl = 64;
};

// Outcome of one outbound packet
struct OutboundResult {
  std::vector<BlackFrame> frames;
  int drop_stat = -1;
};

class Model {
 public:
  Model();
  ~Model();
  Model(const Model& other);
  Model& operator=(const Model& other);

  // Reset state: every SA invalid, counters zero, registers at reset values
  void reset();

  // SA command with the given shadow registers, returns the status code
  uint8_t command(CmdOp op, bool inbound, uint8_t index, const SaConfig& shadow);

  // CTRL.RAS_EN
  void set_ras_enable(bool on);

  // A red packet as streamed into red in (trailing bytes included)
  OutboundResult red_in(const Bytes& stream, uint8_t sa);

  // A black packet as streamed into black in
  InboundResult black_in(const Bytes& stream);

  // Counter n after every packet so far
  uint64_t counter(int n) const;

  // Highest value counter n may have. Only OUT_TX_FRAMES differs from
  // counter(), by the may_abort frames of short packets that left unmarked.
  uint64_t counter_max(int n) const;

  // Moves one count from one drop counter to another, for outcomes that the
  // specification leaves to timing (DEC_REPLAY against alt_drop_stat)
  void recount(int from, int to);

  // SA commands return BUSY while this is set (memory initialization)
  void set_initializing(bool on);

  // IRQ_STATUS as the events so far leave it, and its W1C clear
  uint32_t irq_status() const;
  void irq_clear(uint32_t bits);

  // False once reassembly met a case the model does not follow
  bool counters_exact() const;

  // Every open or poisoned datagram times out now (its stored fragments
  // count in RAS_TIMEOUT); call when the hardware timeout has surely passed
  void ras_timeout();

  // Datagrams open or poisoned, and free reassembly pages
  int ras_open() const;
  int ras_free_pages() const;

  // Exception reports expected on m_exc, each as its bytes on the wire, in
  // call order. Reports of the two directions may interleave differently.
  std::deque<Bytes> exceptions;

  // Next outbound sequence number and Identification of an SA
  uint64_t next_seq(uint8_t sa) const;
  uint16_t next_ident(uint8_t sa) const;

  // Peer side: the ESP tunnel packet that a correct peer sends for an inner
  // packet, unfragmented, with the given sequence number and Identification
  static Bytes peer_encapsulate(const SaConfig& sa, const Bytes& inner, uint64_t seq,
                                uint16_t ident, uint8_t tos, bool df, int pad_extra = 0,
                                uint8_t next_header = 4);

  static Bytes peer_encapsulate(const SaConfig& sa, const Bytes& inner, uint64_t seq,
                                uint16_t ident, const PeerOptions& options);

  // Fragments of an IPv4 packet at an MTU, as an RFC 791 router cuts them
  static std::vector<Bytes> fragment(const Bytes& packet, int mtu);

  // IPv4 helpers
  static uint16_t ip_checksum(const uint8_t* header, int length);
  static Bytes make_inner(int total_length, uint32_t src, uint32_t dst, uint8_t proto,
                          uint8_t tos, bool df, uint32_t payload_seed);

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace al
