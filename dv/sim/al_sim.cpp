// Capture replay of al_top: SA file and pcaps in, pcaps, reports and counters out
#include <sys/stat.h>

#include <cerrno>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <cstring>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vsim_top.h"
#include "al_regs.h"
#include "verilated.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr int kExitOk = 0;
constexpr int kExitTraffic = 1;
constexpr int kExitSetup = 2;
constexpr int kExitAssert = 3;
constexpr int kExitHang = 4;

constexpr uint32_t kLinkEthernet = 1;
constexpr uint32_t kLinkRaw = 101;
constexpr uint32_t kLinkRawBsd = 12;
constexpr uint32_t kLinkRawOpenBsd = 14;
constexpr uint32_t kLinkIpv4 = 228;
constexpr uint16_t kEtherIpv4 = 0x0800;
constexpr uint16_t kEtherVlan = 0x8100;
constexpr uint16_t kEtherQinQ = 0x88a8;
constexpr int kEtherHeader = 14;
constexpr int kVlanTag = 4;
constexpr int kMaxFrame = 16383;

constexpr uint32_t kPcapMicro = 0xa1b2c3d4;
constexpr uint32_t kPcapNano = 0xa1b23c4d;

// 80 MHz, so 25 ns every two cycles
constexpr uint64_t kNsPerTwoCycles = 25;

constexpr int kResetCycles = 8;
constexpr int kInitPolls = 4000;
constexpr int kApbGuard = 64;
constexpr int kCmdPolls = 20000;

const char* const kStatNames[AL_NUM_STATS] = {
    "OUT_RX_PKTS",     "OUT_RX_BYTES",     "OUT_TX_PKTS",      "OUT_TX_BYTES",
    "OUT_TX_FRAMES",   "OUT_DROP_BYTES",   "OUT_MALFORMED",    "OUT_OVERSIZE",
    "OUT_SA_INVALID",  "OUT_SA_EXPIRED",   "OUT_DF",           "OUT_LENGTH",
    "OUT_OPTIONS_POST", "RESERVED_13",     "RESERVED_14",      "RESERVED_15",
    "IN_RX_PKTS",      "IN_RX_BYTES",      "IN_TX_PKTS",       "IN_TX_BYTES",
    "RAS_DROP_BYTES",  "DEC_DROP_BYTES",   "RAS_MALFORMED",    "RAS_NOT_ESP",
    "RAS_FRAG_OFF",    "RAS_DUPLICATE",    "RAS_OVERLAP",      "RAS_TOO_MANY",
    "RAS_TOO_LARGE",   "RAS_END",          "RAS_EVICTED",      "RAS_TIMEOUT",
    "RAS_NO_ROOM",     "RAS_POISONED",     "DEC_SHORT",        "DEC_LENGTH",
    "DEC_NO_SA",       "DEC_REPLAY",       "DEC_ICV",          "DEC_PAD",
    "DEC_NEXT_HEADER", "DEC_DUMMY",        "DEC_INNER",        "DEC_STALE",
    "DEC_REPLAY_COMMIT", "EXC_REPORTS",    "EXC_LOST",         "RAS_REASSEMBLED"};

[[noreturn]] void die(int code, const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  fprintf(stderr, "al_sim: ");
  vfprintf(stderr, fmt, ap);
  fprintf(stderr, "\n");
  va_end(ap);
  exit(code);
}

// SA file

struct SaLine {
  bool inbound = false;
  int index = 0;
  uint32_t spi = 0;
  Bytes key;
  uint32_t salt = 0;
  bool aes256 = false;
  bool esn = false;
  bool prefrag = false;
  uint32_t df = AL_DF_COPY;
  uint32_t ttl = 64;
  uint32_t mtu = 1500;
  uint32_t tunnel_source = 0;
  uint32_t tunnel_destination = 0;
  uint64_t seq = 0;
  int line = 0;
};

struct Route {
  uint32_t network = 0;
  uint32_t mask = 0;
  int index = 0;
};

struct SaFile {
  std::vector<SaLine> sas;
  std::vector<Route> routes;
  int default_index = -1;
  bool ras_enable = false;
};

bool parse_number(const std::string& text, uint64_t limit, uint64_t* value) {
  if (text.empty()) return false;
  char* end = nullptr;
  errno = 0;
  unsigned long long v = strtoull(text.c_str(), &end, 0);
  if (errno || *end || v > limit) return false;
  *value = v;
  return true;
}

bool parse_address(const std::string& text, uint32_t* address) {
  unsigned a, b, c, d;
  char tail;
  if (sscanf(text.c_str(), "%u.%u.%u.%u%c", &a, &b, &c, &d, &tail) != 4) return false;
  if (a > 255 || b > 255 || c > 255 || d > 255) return false;
  *address = a << 24 | b << 16 | c << 8 | d;
  return true;
}

bool parse_hex(const std::string& text, Bytes* out) {
  if (text.size() % 2) return false;
  out->clear();
  for (size_t i = 0; i < text.size(); i += 2) {
    char pair[3] = {text[i], text[i + 1], 0};
    char* end = nullptr;
    long v = strtol(pair, &end, 16);
    if (*end) return false;
    out->push_back(uint8_t(v));
  }
  return true;
}

bool parse_flag(const std::string& text, bool* flag) {
  if (text == "0" || text == "1") {
    *flag = text == "1";
    return true;
  }
  return false;
}

bool parse_df(const std::string& text, uint32_t* df) {
  if (text == "copy") *df = AL_DF_COPY;
  else if (text == "set") *df = AL_DF_SET;
  else if (text == "clear") *df = AL_DF_CLEAR;
  else return false;
  return true;
}

SaFile read_sa_file(const std::string& path) {
  std::ifstream in(path);
  if (!in) die(kExitSetup, "cannot open SA file %s", path.c_str());
  SaFile file;
  std::string text;
  int number = 0;
  while (std::getline(in, text)) {
    number++;
    size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream words(text);
    std::vector<std::string> w;
    for (std::string s; words >> s;) w.push_back(s);
    if (w.empty()) continue;
    auto bad = [&](const char* what) {
      die(kExitSetup, "%s:%d: %s", path.c_str(), number, what);
    };
    uint64_t v = 0;

    if (w[0] == "sa") {
      if (w.size() != 15) bad("an sa line has 14 fields after 'sa'");
      SaLine sa;
      sa.line = number;
      if (w[1] == "in") sa.inbound = true;
      else if (w[1] != "out") bad("direction must be in or out");
      if (!parse_number(w[2], 255, &v)) bad("SA index must be 0 to 255");
      sa.index = int(v);
      if (!parse_number(w[3], 0xffffffffull, &v)) bad("bad SPI");
      sa.spi = uint32_t(v);
      Bytes salt;
      if (!parse_hex(w[4], &sa.key)) bad("bad key hex");
      if (!parse_hex(w[5], &salt) || salt.size() != 4) bad("salt must be 8 hex digits");
      sa.salt = uint32_t(salt[0]) << 24 | uint32_t(salt[1]) << 16 | uint32_t(salt[2]) << 8 |
                salt[3];
      if (!parse_flag(w[6], &sa.aes256)) bad("AES-256 flag must be 0 or 1");
      if (sa.key.size() != (sa.aes256 ? 32u : 16u))
        bad("key length does not match the AES-256 flag");
      if (!parse_flag(w[7], &sa.esn)) bad("ESN flag must be 0 or 1");
      if (!parse_flag(w[8], &sa.prefrag)) bad("PREFRAG flag must be 0 or 1");
      if (!parse_df(w[9], &sa.df)) bad("DF policy must be copy, set or clear");
      if (!parse_number(w[10], 255, &v)) bad("TTL must be 0 to 255");
      sa.ttl = uint32_t(v);
      if (!parse_number(w[11], 0x3fff, &v)) bad("bad MTU");
      sa.mtu = uint32_t(v);
      if (!parse_address(w[12], &sa.tunnel_source)) bad("bad tunnel source");
      if (!parse_address(w[13], &sa.tunnel_destination)) bad("bad tunnel destination");
      if (!parse_number(w[14], ~0ull, &sa.seq)) bad("bad starting sequence number");
      file.sas.push_back(sa);
    } else if (w[0] == "route") {
      if (w.size() != 3) bad("route takes a prefix and an SA index");
      Route r;
      std::string prefix = w[1];
      int length = 32;
      size_t slash = prefix.find('/');
      if (slash != std::string::npos) {
        if (!parse_number(prefix.substr(slash + 1), 32, &v)) bad("bad prefix length");
        length = int(v);
        prefix.resize(slash);
      }
      if (!parse_address(prefix, &r.network)) bad("bad route address");
      r.mask = length ? ~0u << (32 - length) : 0;
      r.network &= r.mask;
      if (!parse_number(w[2], 255, &v)) bad("SA index must be 0 to 255");
      r.index = int(v);
      file.routes.push_back(r);
    } else if (w[0] == "default") {
      if (w.size() != 2 || !parse_number(w[1], 255, &v)) bad("default takes one SA index");
      file.default_index = int(v);
    } else if (w[0] == "ras") {
      if (w.size() != 2 || (w[1] != "on" && w[1] != "off")) bad("ras takes on or off");
      file.ras_enable = w[1] == "on";
    } else {
      bad("unknown keyword");
    }
  }
  return file;
}

// pcap files

uint32_t swap32(uint32_t v) { return __builtin_bswap32(v); }

struct Capture {
  std::vector<Bytes> packets;
  int skipped = 0;
};

Capture read_pcap(const std::string& path) {
  FILE* f = fopen(path.c_str(), "rb");
  if (!f) die(kExitSetup, "cannot open %s", path.c_str());
  uint32_t header[6];
  if (fread(header, 4, 6, f) != 6) die(kExitSetup, "%s: short pcap header", path.c_str());
  bool swapped = false;
  if (header[0] == swap32(kPcapMicro) || header[0] == swap32(kPcapNano)) swapped = true;
  else if (header[0] != kPcapMicro && header[0] != kPcapNano)
    die(kExitSetup, "%s: not a pcap file (pcapng is not read)", path.c_str());
  auto field = [&](uint32_t v) { return swapped ? swap32(v) : v; };
  uint32_t link = field(header[5]) & 0xffff;
  if (link != kLinkEthernet && link != kLinkRaw && link != kLinkRawBsd &&
      link != kLinkRawOpenBsd && link != kLinkIpv4)
    die(kExitSetup, "%s: link type %u is neither Ethernet nor raw IP", path.c_str(), link);

  Capture capture;
  uint32_t record[4];
  while (fread(record, 4, 4, f) == 4) {
    uint32_t included = field(record[2]);
    uint32_t original = field(record[3]);
    if (included > (1u << 20)) die(kExitSetup, "%s: record of %u bytes", path.c_str(), included);
    Bytes frame(included);
    if (included && fread(frame.data(), 1, included, f) != included)
      die(kExitSetup, "%s: truncated record", path.c_str());
    if (included < original)
      die(kExitSetup, "%s: packet %zu was cut to the snap length", path.c_str(),
          capture.packets.size() + capture.skipped + 1);

    size_t start = 0;
    if (link == kLinkEthernet) {
      start = kEtherHeader;
      uint16_t type = frame.size() >= start ? uint16_t(frame[12] << 8 | frame[13]) : 0;
      while ((type == kEtherVlan || type == kEtherQinQ) && frame.size() >= start + kVlanTag) {
        type = uint16_t(frame[start + 2] << 8 | frame[start + 3]);
        start += kVlanTag;
      }
      if (type != kEtherIpv4) {
        capture.skipped++;
        continue;
      }
    }
    if (frame.size() <= start || (frame[start] >> 4) != 4) {
      capture.skipped++;
      continue;
    }
    if (frame.size() - start > size_t(kMaxFrame))
      die(kExitSetup, "%s: packet longer than %d bytes", path.c_str(), kMaxFrame);
    capture.packets.emplace_back(frame.begin() + long(start), frame.end());
  }
  fclose(f);
  return capture;
}

void write_pcap(const std::string& path, const std::vector<std::pair<uint64_t, Bytes>>& packets) {
  FILE* f = fopen(path.c_str(), "wb");
  if (!f) die(kExitSetup, "cannot write %s", path.c_str());
  const uint32_t header[6] = {kPcapNano, 2u | 4u << 16, 0, 0, 65535, kLinkRaw};
  fwrite(header, 4, 6, f);
  for (const auto& [cycle, data] : packets) {
    uint64_t ns = cycle * kNsPerTwoCycles / 2;
    uint32_t record[4] = {uint32_t(ns / 1000000000ull), uint32_t(ns % 1000000000ull),
                          uint32_t(data.size()), uint32_t(data.size())};
    fwrite(record, 4, 4, f);
    fwrite(data.data(), 1, data.size(), f);
  }
  fclose(f);
}

std::string dotted(uint32_t a) {
  char buf[20];
  snprintf(buf, sizeof buf, "%u.%u.%u.%u", a >> 24, a >> 16 & 255, a >> 8 & 255, a & 255);
  return buf;
}

// Stream models

struct Source {
  std::deque<std::pair<Bytes, uint8_t>> queue;
  size_t offset = 0;
  bool valid = false;

  bool idle() const { return queue.empty(); }

  void beat(uint64_t* data, uint8_t* keep, bool* last, uint8_t* user) const {
    const Bytes& b = queue.front().first;
    size_t n = std::min<size_t>(8, b.size() - offset);
    *data = 0;
    for (size_t i = 0; i < n; i++) *data |= uint64_t(b[offset + i]) << (8 * i);
    *keep = uint8_t((1u << n) - 1);
    *last = offset + n >= b.size();
    *user = queue.front().second;
  }

  void fire() {
    valid = false;
    offset += 8;
    if (offset >= queue.front().first.size()) {
      queue.pop_front();
      offset = 0;
    }
  }
};

struct Frame {
  uint64_t cycle = 0;
  Bytes data;
  uint8_t user = 0;
  bool abort = false;
};

struct Sink {
  const char* name = "";
  bool ready = true;
  Bytes current;
  uint8_t first_user = 0;
  bool in_frame = false;
  std::vector<Frame> frames;
  int protocol_errors = 0;

  void take(uint64_t data, uint8_t keep, bool last, uint8_t user, uint64_t cycle) {
    if (keep == 0 || (keep & uint8_t(keep + 1)) != 0 || (!last && keep != 0xff)) {
      if (protocol_errors++ < 10)
        fprintf(stderr, "al_sim: %s: tkeep 0x%02x with tlast %d at cycle %" PRIu64 "\n", name,
                keep, last, cycle);
    }
    if (!in_frame) {
      first_user = user;
      in_frame = true;
    }
    for (int i = 0; i < 8 && (keep >> i & 1); i++) current.push_back(uint8_t(data >> (8 * i)));
    if (!last) return;
    Frame f;
    f.cycle = cycle;
    f.data.swap(current);
    f.user = first_user;
    f.abort = user & 1;
    frames.push_back(std::move(f));
    in_frame = false;
  }
};

struct Options {
  std::string red_in;
  std::string black_in;
  std::string sa;
  std::string out_dir;
  uint64_t seed = 0;
  uint64_t expect_aborts = 0;
  uint64_t watchdog = 200000;
  uint64_t quiet = 20000;
  uint64_t max_cycles = 50000000;
};

class Harness {
 public:
  Harness(const Options& options, int argc, char** argv) : options_(options), rng_(options.seed) {
    ctx_ = new VerilatedContext;
    ctx_->randReset(2);
    ctx_->randSeed(int(options.seed & 0x7fffffff) + 1);
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    top_ = new Vsim_top(ctx_, "top");
    red_out_.name = "red out";
    black_out_.name = "black out";
    exc_out_.name = "exception";

    // Power up with rst_n high for a few edges and checks off, so that the
    // reset synchronizer sees a falling edge from a known high level.
    ctx_->assertOn(false);
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    for (int i = 0; i < 4; i++) edge();
    top_->rst_n = 0;
    top_->eval();
    ctx_->timeInc(1);
    ctx_->assertOn(true);
  }

  ~Harness() {
    top_->final();
    delete top_;
    delete ctx_;
  }

  uint64_t cycle = 0;
  Source red_in;
  Source black_in;

  void reset() {
    rst_n_ = false;
    run(kResetCycles);
    rst_n_ = true;
    run(4);
    for (int i = 0; i < kInitPolls; i++) {
      if (read(AL_REG_STATUS) & AL_STATUS_INIT_DONE) return;
      run(4);
    }
    die(kExitHang, "STATUS.INIT_DONE never set after reset");
  }

  uint32_t read(uint32_t address, bool* error = nullptr) {
    access(false, address, 0);
    if (error) *error = apb_error_;
    return apb_read_data_;
  }

  void write(uint32_t address, uint32_t data, bool* error = nullptr) {
    access(true, address, data);
    if (error) *error = apb_error_;
  }

  uint64_t read_counter(unsigned n) {
    uint64_t low = read(AL_REG_STAT_LO(n));
    uint64_t high = read(AL_REG_STAT_HI(n));
    return high << 32 | low;
  }

  void install(const SaLine& sa) {
    uint32_t words[AL_SA_KEY_WORDS] = {};
    for (size_t i = 0; i < sa.key.size(); i++)
      words[i / 4] |= uint32_t(sa.key[i]) << (24 - 8 * (i % 4));
    bool error = false;
    bool any_error = false;
    for (unsigned n = 0; n < AL_SA_KEY_WORDS; n++) {
      write(AL_REG_SA_KEY(n), words[n], &error);
      any_error |= error;
    }
    uint32_t mode = (sa.aes256 ? AL_MODE_AES256 : 0u) | (sa.esn ? AL_MODE_ESN : 0u) |
                    (sa.prefrag ? AL_MODE_PREFRAG : 0u) | sa.df << AL_MODE_DF_SHIFT |
                    sa.ttl << AL_MODE_TTL_SHIFT | sa.mtu << AL_MODE_MTU_SHIFT;
    const std::pair<uint32_t, uint32_t> shadows[] = {
        {AL_REG_SA_SALT, sa.salt},
        {AL_REG_SA_SPI, sa.spi},
        {AL_REG_SA_TUN_SRC, sa.tunnel_source},
        {AL_REG_SA_TUN_DST, sa.tunnel_destination},
        {AL_REG_SA_MODE, mode},
        {AL_REG_SA_SEQ_LO, uint32_t(sa.seq)},
        {AL_REG_SA_SEQ_HI, uint32_t(sa.seq >> 32)}};
    for (const auto& [address, value] : shadows) {
      write(address, value, &error);
      any_error |= error;
    }
    write(AL_REG_SA_CMD, AL_SA_CMD(AL_CMD_INSTALL, sa.inbound, sa.index), &error);
    if (any_error || error) die(kExitSetup, "pslverr while installing the SA of line %d", sa.line);

    uint32_t status = 0;
    for (int i = 0;; i++) {
      status = read(AL_REG_SA_CMD_STATUS);
      if (!(status & AL_SA_CMDST_BUSY) && (status & AL_SA_CMDST_DONE)) break;
      if (i > kCmdPolls) die(kExitHang, "SA install of line %d never completed", sa.line);
      run(2);
    }
    write(AL_REG_IRQ_STATUS, AL_IRQ_CMD_DONE);
    uint32_t code = (status & AL_SA_CMDST_CODE_MASK) >> AL_SA_CMDST_CODE_SHIFT;
    if (code != AL_CMDST_OK)
      die(kExitSetup, "SA install of line %d refused with status %u", sa.line, code);
  }

  // Accepted bytes not yet delivered or counted as dropped, in each direction
  bool balanced(int64_t* outbound, int64_t* inbound) {
    *outbound = int64_t(read_counter(AL_ST_OUT_RX_BYTES) - read_counter(AL_ST_OUT_TX_BYTES) -
                        read_counter(AL_ST_OUT_DROP_BYTES));
    *inbound = int64_t(read_counter(AL_ST_IN_RX_BYTES) - read_counter(AL_ST_IN_TX_BYTES) -
                       read_counter(AL_ST_RAS_DROP_BYTES) - read_counter(AL_ST_DEC_DROP_BYTES));
    return *outbound == 0 && *inbound == 0;
  }

  // Runs until every input is sent, the outputs have been quiet for a while
  // and the byte counters balance
  void run_traffic() {
    last_progress_ = cycle;
    for (;;) {
      tick();
      bool pending = !red_in.idle() || !black_in.idle() || red_out_.in_frame ||
                     black_out_.in_frame || exc_out_.in_frame;
      uint64_t silent = cycle - last_progress_;
      if (pending && silent > options_.watchdog)
        die(kExitHang, "hang: no stream transfer for %" PRIu64 " cycles at cycle %" PRIu64
            " (red in %zu, black in %zu packets left)",
            silent, cycle, red_in.queue.size(), black_in.queue.size());
      if (!pending && silent >= options_.quiet) {
        int64_t outbound = 0;
        int64_t inbound = 0;
        if (balanced(&outbound, &inbound)) return;
        if (cycle - last_progress_ > options_.watchdog)
          die(kExitHang, "hang: %" PRId64 " outbound and %" PRId64
              " inbound bytes neither delivered nor dropped at cycle %" PRIu64,
              outbound, inbound, cycle);
      }
      if (cycle > options_.max_cycles)
        die(kExitHang, "cycle limit of %" PRIu64 " reached", options_.max_cycles);
    }
  }

  const Sink& red_out() const { return red_out_; }
  const Sink& black_out() const { return black_out_; }
  const Sink& exc_out() const { return exc_out_; }

 private:
  Options options_;
  std::mt19937_64 rng_;
  VerilatedContext* ctx_;
  Vsim_top* top_;
  bool rst_n_ = false;
  uint64_t last_progress_ = 0;

  Sink red_out_;
  Sink black_out_;
  Sink exc_out_;

  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint32_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  bool apb_done_ = false;
  uint32_t apb_read_data_ = 0;
  bool apb_error_ = false;

  // Idle and stall cycles on every stream only when a seed is given
  bool chance() { return options_.seed == 0 || (rng_() & 3) != 0; }

  void edge() {
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
  }

  void drive() {
    top_->rst_n = rst_n_;
    uint64_t data = 0;
    uint8_t keep = 0;
    uint8_t user = 0;
    bool last = false;

    // A valid once raised is held until its transfer
    if (!red_in.valid) red_in.valid = rst_n_ && !red_in.idle() && chance();
    if (red_in.valid) red_in.beat(&data, &keep, &last, &user);
    top_->s_red_tvalid = red_in.valid;
    top_->s_red_tdata = data;
    top_->s_red_tkeep = keep;
    top_->s_red_tlast = last;
    top_->s_red_tuser = user;

    data = 0;
    keep = 0;
    last = false;
    if (!black_in.valid) black_in.valid = rst_n_ && !black_in.idle() && chance();
    if (black_in.valid) black_in.beat(&data, &keep, &last, &user);
    top_->s_black_tvalid = black_in.valid;
    top_->s_black_tdata = data;
    top_->s_black_tkeep = keep;
    top_->s_black_tlast = last;

    red_out_.ready = chance();
    black_out_.ready = chance();
    exc_out_.ready = chance();
    top_->m_red_tready = red_out_.ready;
    top_->m_black_tready = black_out_.ready;
    top_->m_exc_tready = exc_out_.ready;

    top_->psel = psel_;
    top_->penable = penable_;
    top_->pwrite = pwrite_;
    top_->paddr = paddr_;
    top_->pwdata = pwdata_;
    top_->pstrb = 0xf;
  }

  void sample() {
    if (top_->s_red_tvalid && top_->s_red_tready) {
      red_in.fire();
      last_progress_ = cycle;
    }
    if (top_->s_black_tvalid && top_->s_black_tready) {
      black_in.fire();
      last_progress_ = cycle;
    }
    if (psel_ && penable_ && top_->pready) {
      apb_done_ = true;
      apb_read_data_ = top_->prdata;
      apb_error_ = top_->pslverr;
    }
    if (!rst_n_) return;
    if (top_->m_red_tvalid && top_->m_red_tready) {
      red_out_.take(top_->m_red_tdata, top_->m_red_tkeep, top_->m_red_tlast, top_->m_red_tuser,
                    cycle);
      last_progress_ = cycle;
    }
    if (top_->m_black_tvalid && top_->m_black_tready) {
      black_out_.take(top_->m_black_tdata, top_->m_black_tkeep, top_->m_black_tlast,
                      top_->m_black_tuser, cycle);
      last_progress_ = cycle;
    }
    if (top_->m_exc_tvalid && top_->m_exc_tready) {
      exc_out_.take(top_->m_exc_tdata, top_->m_exc_tkeep, top_->m_exc_tlast, 0, cycle);
      last_progress_ = cycle;
    }
  }

  void tick() {
    drive();
    top_->eval();
    sample();
    edge();
    cycle++;
    if (ctx_->gotFinish() || ctx_->gotError())
      die(kExitAssert, "stopped by an assertion at cycle %" PRIu64, cycle);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void access(bool is_write, uint32_t address, uint32_t data) {
    psel_ = true;
    penable_ = false;
    pwrite_ = is_write;
    paddr_ = address;
    pwdata_ = data;
    apb_done_ = false;
    tick();
    penable_ = true;
    for (int guard = 0; !apb_done_; guard++) {
      if (guard > kApbGuard) die(kExitHang, "APB access to 0x%03x never completed", address);
      tick();
    }
    psel_ = false;
    penable_ = false;
  }
};

int route(const SaFile& file, const Bytes& packet) {
  if (packet.size() >= 20) {
    uint32_t destination = uint32_t(packet[16]) << 24 | uint32_t(packet[17]) << 16 |
                           uint32_t(packet[18]) << 8 | packet[19];
    for (const Route& r : file.routes)
      if ((destination & r.mask) == r.network) return r.index;
  }
  return file.default_index;
}

uint64_t le64(const Bytes& b, size_t at) {
  uint64_t v = 0;
  for (int i = 0; i < 8 && at + i < b.size(); i++) v |= uint64_t(b[at + i]) << (8 * i);
  return v;
}

std::string hex(const Bytes& b, size_t from, size_t count) {
  std::string s;
  char buf[4];
  for (size_t i = from; i < b.size() && i < from + count; i++) {
    snprintf(buf, sizeof buf, "%02x", b[i]);
    s += buf;
  }
  return s;
}

void write_exceptions(const std::string& path, const std::vector<Frame>& reports) {
  FILE* f = fopen(path.c_str(), "w");
  if (!f) die(kExitSetup, "cannot write %s", path.c_str());
  for (const Frame& r : reports) {
    uint64_t head = le64(r.data, 0);
    unsigned reason = unsigned(head & AL_EXC_REASON_MASK);
    unsigned snap = unsigned((head & AL_EXC_SNAP_MASK) >> AL_EXC_SNAP_SHIFT);
    unsigned sa = unsigned((head & AL_EXC_SA_MASK) >> AL_EXC_SA_SHIFT);
    unsigned length = unsigned((head & AL_EXC_LEN_MASK) >> AL_EXC_LEN_SHIFT);
    fprintf(f,
            "cycle %" PRIu64 " reason %u counter %s dir %s sa %u length %u spi 0x%08x seq %" PRIu64
            " snapshot %s\n",
            r.cycle, reason, reason < AL_NUM_STATS ? kStatNames[reason] : "UNKNOWN",
            (head & AL_EXC_DIR_IN) ? "in" : "out", sa, length, unsigned(le64(r.data, 8)),
            le64(r.data, 16), snap ? hex(r.data, 8 * AL_EXC_HDR_BEATS, snap).c_str() : "-");
    if (r.data.size() != 8 * AL_EXC_HDR_BEATS + snap)
      fprintf(f, "  report of %zu bytes does not match its snapshot count\n", r.data.size());
  }
  fclose(f);
}

void usage() {
  fprintf(stderr,
          "usage: al_sim --sa FILE --out-dir DIR [--red-in PCAP] [--black-in PCAP]\n"
          "              [--seed N] [--expect-aborts N] [--watchdog CYCLES] [--max-cycles N]\n");
  exit(kExitSetup);
}

Options parse_options(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a[0] == '+') continue;  // Verilator run-time options
    if (i + 1 >= argc) usage();
    std::string v = argv[++i];
    uint64_t n = 0;
    bool numeric = parse_number(v, ~0ull, &n);
    if (a == "--red-in") o.red_in = v;
    else if (a == "--black-in") o.black_in = v;
    else if (a == "--sa") o.sa = v;
    else if (a == "--out-dir") o.out_dir = v;
    else if (a == "--seed" && numeric) o.seed = n;
    else if (a == "--expect-aborts" && numeric) o.expect_aborts = n;
    else if (a == "--watchdog" && numeric) o.watchdog = n;
    else if (a == "--max-cycles" && numeric) o.max_cycles = n;
    else usage();
  }
  if (o.sa.empty() || o.out_dir.empty() || (o.red_in.empty() && o.black_in.empty())) usage();
  o.quiet = std::min(o.quiet, o.watchdog);
  return o;
}

}  // namespace

int main(int argc, char** argv) {
  Options options = parse_options(argc, argv);
  SaFile file = read_sa_file(options.sa);
  if (mkdir(options.out_dir.c_str(), 0755) && errno != EEXIST)
    die(kExitSetup, "cannot create %s", options.out_dir.c_str());

  Capture red;
  Capture black;
  if (!options.red_in.empty()) red = read_pcap(options.red_in);
  if (!options.black_in.empty()) black = read_pcap(options.black_in);

  Harness sim(options, argc, argv);
  sim.reset();
  uint32_t id = sim.read(AL_REG_ID);
  if (id != AL_ID_VALUE) die(kExitSetup, "ID reads 0x%08x", id);
  if (file.ras_enable) sim.write(AL_REG_CTRL, AL_CTRL_RAS_EN);
  for (const SaLine& sa : file.sas) sim.install(sa);

  // Outbound SA per red packet
  for (size_t i = 0; i < red.packets.size(); i++) {
    int index = route(file, red.packets[i]);
    if (index < 0)
      die(kExitSetup, "red packet %zu to %s matches no route and there is no default", i + 1,
          dotted(uint32_t(red.packets[i][16]) << 24 | uint32_t(red.packets[i][17]) << 16 |
                 uint32_t(red.packets[i][18]) << 8 | red.packets[i][19])
              .c_str());
    sim.red_in.queue.emplace_back(red.packets[i], uint8_t(index));
  }
  for (const Bytes& b : black.packets) sim.black_in.queue.emplace_back(b, 0);
  uint64_t start = sim.cycle;
  sim.run_traffic();
  uint64_t traffic_cycles = sim.cycle - start;

  // Results
  std::string dir = options.out_dir + "/";
  std::vector<std::pair<uint64_t, Bytes>> black_frames;
  std::vector<std::pair<uint64_t, Bytes>> red_frames;
  uint64_t aborts = 0;
  FILE* log = fopen((dir + "frames.txt").c_str(), "w");
  if (!log) die(kExitSetup, "cannot write %sframes.txt", dir.c_str());
  for (const Frame& f : sim.black_out().frames) {
    fprintf(log, "black cycle %" PRIu64 " length %zu%s\n", f.cycle, f.data.size(),
            f.abort ? " aborted" : "");
    if (f.abort) aborts++;
    else black_frames.emplace_back(f.cycle, f.data);
  }
  for (const Frame& f : sim.red_out().frames) {
    fprintf(log, "red cycle %" PRIu64 " length %zu sa %u\n", f.cycle, f.data.size(), f.user);
    red_frames.emplace_back(f.cycle, f.data);
  }
  fclose(log);
  write_pcap(dir + "black_out.pcap", black_frames);
  write_pcap(dir + "red_out.pcap", red_frames);
  write_exceptions(dir + "exceptions.txt", sim.exc_out().frames);

  FILE* counters = fopen((dir + "counters.txt").c_str(), "w");
  if (!counters) die(kExitSetup, "cannot write %scounters.txt", dir.c_str());
  for (unsigned n = 0; n < AL_NUM_STATS; n++)
    fprintf(counters, "%2u %-18s %" PRIu64 "\n", n, kStatNames[n], sim.read_counter(n));
  fclose(counters);

  printf("al_sim: red in %zu (%d skipped), black in %zu (%d skipped), black out %zu frames "
         "(%" PRIu64 " aborted), red out %zu, exceptions %zu, %" PRIu64 " cycles\n",
         red.packets.size(), red.skipped, black.packets.size(), black.skipped,
         black_frames.size(), aborts, red_frames.size(), sim.exc_out().frames.size(),
         traffic_cycles);

  int errors = sim.red_out().protocol_errors + sim.black_out().protocol_errors +
               sim.exc_out().protocol_errors;
  if (errors) {
    fprintf(stderr, "al_sim: %d stream protocol errors\n", errors);
    return kExitTraffic;
  }
  if (aborts > options.expect_aborts) {
    fprintf(stderr, "al_sim: %" PRIu64 " aborted black frames, %" PRIu64 " expected\n", aborts,
            options.expect_aborts);
    return kExitTraffic;
  }
  return kExitOk;
}
