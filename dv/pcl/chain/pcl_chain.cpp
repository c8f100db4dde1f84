// al_top's red out classified by al_pcl, run as pcl_chain +test=<name> [+seed=<n>]
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Val_top__Dpi.h"
#include "pcl_host.h"
#include "pcl_model.h"
#include "tb_env.h"

namespace {

using al::Bytes;

// Policy of the test
constexpr uint32_t kFlowSrc = 0x0a000101;  // 10.0.1.1
constexpr uint32_t kFlowDst = 0x0a010101;  // 10.1.1.1
constexpr uint16_t kFlowSport = 5000;
constexpr uint16_t kFlowDport = 4500;
constexpr uint32_t kRangeBase = 0x0a140000;  // 10.20.0.0/14
constexpr int kRangeLength = 14;
constexpr uint32_t kOtherBase = 0x0a630000;  // 10.99.0.0/16, no rule
constexpr uint8_t kUdp = 17;
constexpr uint8_t kTcp = 6;

constexpr uint16_t kRuleFlow = 1;
constexpr uint16_t kRuleFragments = 2;
constexpr uint16_t kRuleRange = 3;
constexpr uint8_t kClassFlow = 0x11;
constexpr uint8_t kClassFragments = 0x21;
constexpr uint8_t kClassRange = 0x30;
constexpr uint8_t kClassDefault = 0x7e;

// SA pairs, the same index outbound and inbound
constexpr int kSaFlow = 3;
constexpr int kSaOther = 9;
constexpr int kMtuFlow = 1024;
constexpr int kMtuOther = 1500;
constexpr int kDfClear = 2;

// What becomes of one inner packet or fragment at al_pcl
enum Outcome { kToFlow, kToFragments, kToRange, kDropSa, kDropProto, kDropDefault, kOutcomes };
const char* const kOutcomeNames[kOutcomes] = {"class 0x11", "class 0x21", "class 0x30",
                                              "DROP_SA",    "DROP_PROTO", "DROP_DEFAULT"};

struct Expected {
  Bytes data;
  uint8_t sa = 0;
  pcl::Verdict verdict;
};

// al_pcl side of the chain: APB master, m_axis sink and scoreboard
class Classifier {
 public:
  tb::Env* env = nullptr;
  tb::Rng rng{1};
  tb::Gate gate;
  pcl::Host host;
  pcl::Policy policy;
  std::array<int, kOutcomes> plan{};
  std::map<int, int> forwarded_by_class;

  void edge(bool rst_n, bool pready, uint32_t prdata, bool pslverr, bool m_valid, uint64_t m_data,
            uint8_t m_keep, bool m_last, uint32_t m_user, bool* psel, bool* penable, bool* pwrite,
            uint16_t* paddr, uint32_t* pwdata, bool* m_ready);
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data);
  uint32_t execute(const pcl::Command& cmd);
  uint64_t counter(int n);
  void on_input(const tb::Frame& f);
  void finish();

 private:
  enum Phase { kIdle, kSetup, kAccess };
  Phase phase_ = kIdle;
  bool request_ = false;
  bool done_ = false;
  bool write_ = false;
  uint16_t addr_ = 0;
  uint32_t wdata_ = 0;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
  int waits_ = 0;

  bool ready_ = false;
  bool held_ = false;
  uint64_t held_data_ = 0;
  uint8_t held_keep_ = 0;
  bool held_last_ = false;
  uint32_t held_user_ = 0;
  Bytes packet_;
  uint32_t packet_user_ = 0;

  std::deque<Expected> expected_;
  std::array<uint64_t, pcl::kCounters> counts_{};
  uint64_t inputs_ = 0;
  uint64_t outputs_ = 0;

  uint32_t access(bool is_write, uint16_t addr, uint32_t data);
  void take(uint64_t data, uint8_t keep, bool last, uint32_t user);
  void on_output(const Bytes& data, uint32_t user);
  bool permits_pending() const;
};

Classifier* chain = nullptr;

void Classifier::edge(bool rst_n, bool pready, uint32_t prdata, bool pslverr, bool m_valid,
                      uint64_t m_data, uint8_t m_keep, bool m_last, uint32_t m_user, bool* psel,
                      bool* penable, bool* pwrite, uint16_t* paddr, uint32_t* pwdata,
                      bool* m_ready) {
  // APB
  if (phase_ == kAccess) {
    if (pready) {
      rdata_ = prdata;
      slverr_ = pslverr;
      done_ = true;
      phase_ = kIdle;
    } else {
      waits_++;
    }
  } else if (phase_ == kSetup) {
    phase_ = kAccess;
  } else if (request_) {
    request_ = false;
    waits_ = 0;
    phase_ = kSetup;
  }
  *psel = phase_ != kIdle;
  *penable = phase_ == kAccess;
  *pwrite = write_;
  *paddr = addr_;
  *pwdata = wdata_;

  // m_axis
  if (rst_n && held_ &&
      (!m_valid || m_data != held_data_ || m_keep != held_keep_ || m_last != held_last_ ||
       m_user != held_user_))
    env->error("al_pcl m_axis changed or dropped tvalid before tready");
  if (rst_n && m_valid && ready_) take(m_data, m_keep, m_last, m_user);
  held_ = rst_n && m_valid && !ready_;
  held_data_ = m_data;
  held_keep_ = m_keep;
  held_last_ = m_last;
  held_user_ = m_user;
  ready_ = gate.step(rng);
  *m_ready = ready_;
}

uint32_t Classifier::access(bool is_write, uint16_t addr, uint32_t data) {
  request_ = true;
  done_ = false;
  write_ = is_write;
  addr_ = addr;
  wdata_ = data;
  const uint64_t start = env->cycle;
  while (!done_) {
    if (env->cycle - start > 32)
      env->fatal("al_pcl APB %s of 0x%03x never completed", is_write ? "write" : "read", addr);
    env->tick();
  }
  if (waits_)
    env->error("al_pcl APB %s of 0x%03x took %d wait states", is_write ? "write" : "read", addr,
               waits_);
  if (slverr_)
    env->error("al_pcl APB %s of 0x%03x ended with pslverr", is_write ? "write" : "read", addr);
  return rdata_;
}

uint32_t Classifier::read(uint16_t addr) { return access(false, addr, 0); }

void Classifier::write(uint16_t addr, uint32_t data) { access(true, addr, data); }

// Staging registers and CMD, then STATUS until BUSY falls
uint32_t Classifier::execute(const pcl::Command& cmd) {
  const std::array<uint32_t, 4> key = cmd.key.regs();
  for (int i = 0; i < 4; i++) write(uint16_t(pcl::reg::kKey0 + 4 * i), key[size_t(i)]);
  write(pcl::reg::kLoc, cmd.loc);
  write(pcl::reg::kData, cmd.data);
  write(pcl::reg::kCmd, cmd.code | (cmd.addr_sel ? 0x100u : 0u));
  const uint64_t start = env->cycle;
  uint32_t status = 0;
  do {
    if (env->cycle - start > 2000)
      env->fatal("al_pcl command %s still busy after 2000 cycles", pcl::command_name(cmd.code));
    status = read(pcl::reg::kStatus);
  } while (status & pcl::reg::kStatusBusy);
  if (!(status & pcl::reg::kStatusDone))
    env->error("al_pcl command %s: STATUS 0x%08x without DONE", pcl::command_name(cmd.code),
               status);
  write(pcl::reg::kIrqStatus, 1);
  return (status & pcl::reg::kStatusResult) >> pcl::reg::kStatusResultShift;
}

uint64_t Classifier::counter(int n) {
  const uint64_t low = read(uint16_t(pcl::reg::kCounters + 8 * n));
  const uint64_t high = read(uint16_t(pcl::reg::kCounters + 8 * n + 4));
  return high << 32 | low;
}

void Classifier::take(uint64_t data, uint8_t keep, bool last, uint32_t user) {
  if (keep == 0 || (keep & uint8_t(keep + 1)) != 0 || (!last && keep != 0xff))
    env->error("al_pcl m_axis: tkeep 0x%02x with tlast %d", keep, last);
  if (packet_.empty()) {
    packet_user_ = user;
  } else if (user != packet_user_) {
    env->error("al_pcl m_axis_tuser 0x%05x within a packet that began with 0x%05x", user,
               packet_user_);
  }
  for (int i = 0; i < 8 && (keep >> i & 1); i++) packet_.push_back(uint8_t(data >> (8 * i)));
  if (!last) return;
  Bytes done;
  done.swap(packet_);
  on_output(done, packet_user_);
}

// Every packet al_pcl takes gets its verdict from the classifier model
void Classifier::on_input(const tb::Frame& f) {
  inputs_++;
  Expected x;
  x.data = f.data;
  x.sa = f.user;
  const pcl::Parse parse = pcl::parse(f.data);
  if (parse.malformed) {
    counts_[pcl::kDropMalformed]++;
    expected_.push_back(std::move(x));
    return;
  }
  x.verdict = policy.classify(parse.key, f.user, true);
  const pcl::Verdict& v = x.verdict;
  if (v.hit == pcl::kFromExact) counts_[pcl::kHitExact]++;
  if (v.hit == pcl::kFromPrefix) counts_[pcl::kHitPrefix]++;
  if (v.hit == pcl::kFromDefault) counts_[pcl::kHitDefault]++;
  switch (v.reason) {
    case pcl::kForward:
      counts_[pcl::kPermitPkts]++;
      counts_[pcl::kPermitBytes] += f.data.size();
      break;
    case pcl::kDiscard:
      counts_[pcl::kDropDiscard]++;
      break;
    case pcl::kDefaultDiscard:
      counts_[pcl::kDropDefault]++;
      break;
    case pcl::kSaMismatch:
      counts_[pcl::kDropSa]++;
      break;
    case pcl::kProtoMismatch:
      counts_[pcl::kDropProto]++;
      break;
    default:
      break;
  }
  expected_.push_back(std::move(x));
}

void Classifier::on_output(const Bytes& data, uint32_t user) {
  outputs_++;
  std::vector<Expected> skipped;
  while (!expected_.empty() && !expected_.front().verdict.permit) {
    skipped.push_back(std::move(expected_.front()));
    expected_.pop_front();
  }
  for (const Expected& s : skipped) {
    if (s.data != data) continue;
    env->error("al_pcl forwarded a packet of %zu bytes SA %d that it must drop: %s",
               data.size(), s.sa, s.verdict.str().c_str());
    return;
  }
  if (expected_.empty()) {
    env->error("al_pcl forwarded %zu bytes with tuser 0x%05x, but no permitted packet is due",
               data.size(), user);
    return;
  }
  const Expected x = std::move(expected_.front());
  expected_.pop_front();
  const uint32_t want = uint32_t(x.sa) | 1u << 8 | uint32_t(x.verdict.cls) << 9;
  if (data != x.data)
    env->error("al_pcl forwarded %zu bytes (%s), expected the %zu bytes of %s", data.size(),
               tb::hex(data, 0, 24).c_str(), x.data.size(), x.verdict.str().c_str());
  else if (user != want)
    env->error("al_pcl m_axis_tuser 0x%05x, expected 0x%05x for %s", user, want,
               x.verdict.str().c_str());
  forwarded_by_class[int(user >> 9 & 0xff)]++;
}

bool Classifier::permits_pending() const {
  return std::any_of(expected_.begin(), expected_.end(),
                     [](const Expected& x) { return x.verdict.permit; });
}

void Classifier::finish() {
  gate.flow = tb::Flow();
  gate.stall_left = 0;
  const uint64_t start = env->cycle;
  while (permits_pending() || !packet_.empty()) {
    if (env->cycle - start > 50000) {
      env->error("al_pcl still owes permitted packets 50000 cycles after the engine drained");
      break;
    }
    env->tick();
  }
  env->run(16);

  std::array<uint64_t, pcl::kCounters> seen{};
  for (int n = 0; n < pcl::kCounters; n++) {
    seen[size_t(n)] = counter(n);
    if (seen[size_t(n)] != counts_[size_t(n)])
      env->error("al_pcl counter %s is %llu, expected %llu", pcl::counter_name(n),
                 static_cast<unsigned long long>(seen[size_t(n)]),
                 static_cast<unsigned long long>(counts_[size_t(n)]));
  }
  const uint64_t counted = seen[pcl::kHitExact] + seen[pcl::kHitPrefix] +
                           seen[pcl::kHitDefault] + seen[pcl::kDropMalformed];
  if (counted != inputs_)
    env->error("al_pcl took %llu packets but counted %llu",
               static_cast<unsigned long long>(inputs_), static_cast<unsigned long long>(counted));

  // Outcomes planned from the pieces the engine must cut
  const int got[kOutcomes] = {forwarded_by_class[kClassFlow],
                              forwarded_by_class[kClassFragments],
                              forwarded_by_class[kClassRange],
                              int(seen[pcl::kDropSa]),
                              int(seen[pcl::kDropProto]),
                              int(seen[pcl::kDropDefault])};
  printf("al_pcl: %llu packets in, %llu out;", static_cast<unsigned long long>(inputs_),
         static_cast<unsigned long long>(outputs_));
  for (int o = 0; o < kOutcomes; o++) printf(" %s %d", kOutcomeNames[o], got[o]);
  printf("\n");
  for (int o = 0; o < kOutcomes; o++)
    if (got[o] != plan[size_t(o)])
      env->error("%d packets with outcome %s, planned %d", got[o], kOutcomeNames[o],
                 plan[size_t(o)]);
}

// Inner packets and fragments after pre-fragmentation at an MTU
int pieces(int length, int mtu) {
  const int pad = ((2 - length) % 4 + 4) % 4;
  if (20 + length + pad + 34 <= mtu) return 1;
  const int chunk = (mtu - 76) & ~7;
  return (length - 20 + chunk - 1) / chunk;
}

al::SaConfig sa_config(tb::Env& env, bool aes256, int mtu) {
  al::SaConfig c;
  for (auto& b : c.key) b = uint8_t(env.rng.next());
  c.salt = uint32_t(env.rng.next());
  c.spi = 0x1000u + uint32_t(env.rng.next() % 0x7fff0000u);
  c.tun_src = 0xc0a80001u;
  c.tun_dst = 0xc6336401u;
  c.mode = al::mode_word(aes256, false, true, kDfClear, 64, mtu);
  c.seq = 1;
  return c;
}

void install_pair(tb::Env& env, int index, al::SaConfig cfg) {
  if (env.command(al::kCmdInstall, false, uint8_t(index), cfg) != al::kStOk)
    env.error("outbound install of SA %d refused", index);
  cfg.seq = 0;
  if (env.command(al::kCmdInstall, true, uint8_t(index), cfg) != al::kStOk)
    env.error("inbound install of SA %d refused", index);
}

pcl::Key flow_key(bool fragment) {
  pcl::Key k;
  k.src = kFlowSrc;
  k.dst = kFlowDst;
  k.proto = kUdp;
  k.sport = fragment ? 0 : kFlowSport;
  k.dport = fragment ? 0 : kFlowDport;
  k.frag = fragment;
  return k;
}

// Rules, exact entries, the prefix and the default, as the host writes them
void program(Classifier& pcl_side, bool fragment_entry) {
  tb::Env& env = *pcl_side.env;
  if (pcl_side.read(pcl::reg::kId) != pcl::reg::kIdValue) env.error("al_pcl ID mismatch");
  const uint64_t start = env.cycle;
  while (pcl_side.read(pcl::reg::kStatus) & pcl::reg::kStatusInit)
    if (env.cycle - start > 2000) env.fatal("al_pcl STATUS.INIT still set");

  auto rules = std::make_shared<pcl::RuleTable>();
  const std::map<uint16_t, uint32_t> words = {
      {kRuleFlow, pcl::rule_word(true, kClassFlow, true, kSaFlow)},
      {kRuleFragments, pcl::rule_word(true, kClassFragments, true, kSaFlow)},
      {kRuleRange, pcl::rule_word(true, kClassRange, false, 0, true, kUdp)}};
  uint32_t ok_result = 0;
  for (const auto& [index, word] : words) {
    pcl::Command c;
    c.code = pcl::kRWrite;
    c.loc = index;
    c.data = word;
    ok_result = pcl_side.execute(c);
    rules->word[index] = word;
    rules->known[index] = true;
  }

  // The host's shadow says where each insert lands
  std::vector<pcl::Command> inserts;
  if (pcl_side.host.insert_flow(flow_key(false), kRuleFlow, &inserts) != pcl::Host::kPlanInserted)
    env.fatal("host shadow refused the flow entry");
  if (fragment_entry &&
      pcl_side.host.insert_flow(flow_key(true), kRuleFragments, &inserts) !=
          pcl::Host::kPlanInserted)
    env.fatal("host shadow refused the fragment entry");
  std::vector<uint32_t> insert_results;
  for (const pcl::Command& c : inserts) insert_results.push_back(pcl_side.execute(c));
  for (uint32_t r : insert_results)
    if (r != insert_results[0] || r == ok_result)
      env.error("XINSERT results %u and %u into an empty table, RWRITE result %u",
                insert_results[0], r, ok_result);

  std::vector<pcl::Command> trie;
  if (!pcl_side.host.add_prefix(kRangeBase, kRangeLength, kRuleRange, &trie))
    env.fatal("host shadow has no node for the prefix");
  for (const pcl::Command& c : trie) pcl_side.execute(c);

  pcl::Command config;
  config.code = pcl::kConfig;
  config.data = pcl::rule_word(false, kClassDefault);
  pcl_side.execute(config);
  if (pcl_side.read(pcl::reg::kDefaultRule) != config.data)
    env.error("DEFAULT_RULE does not hold the CONFIG word");

  auto exact = std::make_shared<pcl::ExactTable>();
  for (int slot = 0; slot < pcl::kEntries; slot++)
    if (pcl_side.host.exact(slot).valid) exact->set(slot, pcl_side.host.exact(slot));
  auto prefixes = std::make_shared<pcl::PrefixList>();
  prefixes->add(kRangeBase, kRangeLength, kRuleRange);
  pcl_side.policy = pcl::Policy{exact, prefixes, rules, config.data, false};
}

Bytes make_packet(tb::Env& env, uint32_t src, uint32_t dst, uint8_t proto, uint16_t sport,
                  uint16_t dport, int length) {
  Bytes p = al::Model::make_inner(length, src, dst, proto, 0, false, uint32_t(env.rng.next()));
  tb::put16(p, 20, sport);
  tb::put16(p, 22, dport);
  return p;
}

enum Kind { kFlow, kFlowOtherSa, kFlowOtherPort, kRangeUdp, kRangeTcp, kOther };

struct Send {
  Kind kind;
  bool large;
};

void run_chain(tb::Env& env, Classifier& pcl_side, bool fragment_entry) {
  env.reset();
  env.loopback = true;
  env.red_in.gate.flow = tb::Flow{0.8, 0.002, 5, 80};
  env.black_in.gate.flow = tb::Flow{0.8, 0.002, 5, 80};
  env.black_out.gate.flow = tb::Flow{0.8, 0.002, 20, 200};
  pcl_side.gate.flow = tb::Flow{0.7, 0.004, 20, 300};

  install_pair(env, kSaFlow, sa_config(env, true, kMtuFlow));
  install_pair(env, kSaOther, sa_config(env, false, kMtuOther));
  program(pcl_side, fragment_entry);

  // Packet mix in random order
  std::vector<Send> mix;
  auto add = [&](Kind kind, int whole, int large) {
    for (int i = 0; i < whole; i++) mix.push_back({kind, false});
    for (int i = 0; i < large; i++) mix.push_back({kind, true});
  };
  add(kFlow, 8, 6);
  add(kFlowOtherSa, 2, 2);
  add(kFlowOtherPort, 0, 3);
  add(kRangeUdp, 4, 3);
  add(kRangeTcp, 1, 2);
  add(kOther, 3, 2);
  for (size_t i = mix.size(); i > 1; i--)
    std::swap(mix[i - 1], mix[size_t(env.rng.range(0, int(i) - 1))]);

  // Non-initial fragments of the flow's address pair meet the fragment entry or the default
  const Outcome later_fragment = fragment_entry ? kToFragments : kDropDefault;
  const Outcome later_other_sa = fragment_entry ? kDropSa : kDropDefault;
  for (const Send& s : mix) {
    const int sa = s.kind == kFlowOtherSa ? kSaOther : kSaFlow;
    const int mtu = sa == kSaOther ? kMtuOther : kMtuFlow;
    const int length = s.large ? env.rng.range(mtu + 200, 3800) : env.rng.range(40, mtu - 124);
    const uint32_t range_src = kRangeBase | uint32_t(env.rng.next() & 0x3ffff);
    const uint32_t any_dst = 0x0a010000u | uint32_t(env.rng.next() & 0xffff);
    Bytes p;
    Outcome first = kDropDefault;
    Outcome later = kDropDefault;
    switch (s.kind) {
      case kFlow:
        p = make_packet(env, kFlowSrc, kFlowDst, kUdp, kFlowSport, kFlowDport, length);
        first = kToFlow;
        later = later_fragment;
        break;
      case kFlowOtherSa:
        p = make_packet(env, kFlowSrc, kFlowDst, kUdp, kFlowSport, kFlowDport, length);
        first = kDropSa;
        later = later_other_sa;
        break;
      case kFlowOtherPort:
        p = make_packet(env, kFlowSrc, kFlowDst, kUdp, kFlowSport, kFlowDport + 1, length);
        first = kDropDefault;
        later = later_fragment;
        break;
      case kRangeUdp:
        p = make_packet(env, range_src, any_dst, kUdp, 53, 53, length);
        first = later = kToRange;
        break;
      case kRangeTcp:
        p = make_packet(env, range_src, any_dst, kTcp, 80, 443, length);
        first = later = kDropProto;
        break;
      case kOther:
        p = make_packet(env, kOtherBase | uint32_t(env.rng.next() & 0xffff), any_dst, kUdp, 7, 7,
                        length);
        break;
    }
    const int n = pieces(length, mtu);
    pcl_side.plan[first]++;
    pcl_side.plan[later] += n - 1;
    env.send_red(p, uint8_t(sa));
  }

  env.finish();
  pcl_side.finish();
}

}  // namespace

extern "C" void al_pcl_chain_edge(svBit rst_n, svBit pready, unsigned int prdata, svBit pslverr,
                                  svBit m_valid, unsigned long long m_data, unsigned char m_keep,
                                  svBit m_last, unsigned int m_user, svBit* psel, svBit* penable,
                                  svBit* pwrite, unsigned short* paddr, unsigned int* pwdata,
                                  svBit* m_ready) {
  bool sel = false, enable = false, write = false, ready = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  if (chain && chain->env)
    chain->edge(rst_n, pready, prdata, pslverr, m_valid, m_data, m_keep, m_last, m_user, &sel,
                &enable, &write, &addr, &wdata, &ready);
  *psel = sel;
  *penable = enable;
  *pwrite = write;
  *paddr = addr;
  *pwdata = wdata;
  *m_ready = ready;
}

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 7;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  const std::map<std::string, bool> tests = {{"pcl_chain_fragment_entry", true},
                                             {"pcl_chain_no_fragment_entry", false}};
  auto it = tests.find(test);
  if (it == tests.end()) {
    printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }
  printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));

  Classifier pcl_side;
  pcl_side.rng = tb::Rng(seed * 0x9E3779B97F4A7C15ull + 1);
  chain = &pcl_side;
  tb::Env env(test, seed, argc, argv);
  pcl_side.env = &env;
  auto engine_check = env.red_out.on_frame;
  env.red_out.on_frame = [&](const tb::Frame& f) {
    engine_check(f);
    pcl_side.on_input(f);
  };

  run_chain(env, pcl_side, it->second);
  if (env.errors) {
    printf("FAIL %s (%d errors)\n", test.c_str(), env.errors);
    return 1;
  }
  printf("PASS %s\n", test.c_str());
  return 0;
}
