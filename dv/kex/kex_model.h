// Transaction-level model of al_kex: registers, host slots and commands
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace kex {

constexpr int kWords = 8;
using Value = std::array<uint32_t, kWords>;  // word 0 holds bits 31:0

// Command codes
constexpr uint8_t kCmdX25519 = 1;
constexpr uint8_t kCmdKeygen = 2;
constexpr uint8_t kCmdEcdh = 3;
constexpr uint8_t kCmdSign = 4;
constexpr uint8_t kCmdVerify = 5;
constexpr uint8_t kCmdClear = 6;
constexpr int kNumCodes = 16;

// Error codes
constexpr uint8_t kErrNone = 0;
constexpr uint8_t kErrKeyRange = 1;
constexpr uint8_t kErrNonceRange = 2;
constexpr uint8_t kErrPointInvalid = 3;
constexpr uint8_t kErrZeroResult = 4;
constexpr uint8_t kErrSigRetry = 5;
constexpr uint8_t kErrSigRange = 6;
constexpr uint8_t kErrSigInvalid = 7;

// Host slots
constexpr int kSlotKey = 0;
constexpr int kSlotNonce = 1;
constexpr int kSlotPx = 2;
constexpr int kSlotPy = 3;
constexpr int kSlotHash = 4;
constexpr int kSlotRes0 = 5;
constexpr int kSlotRes1 = 6;
constexpr int kNumSlots = 7;
using Slots = std::array<Value, kNumSlots>;

namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kIrqStatus = 0x00C;
constexpr uint16_t kIrqEnable = 0x010;
constexpr uint16_t kCmdCount = 0x014;
constexpr uint16_t kCycles = 0x018;
constexpr uint16_t kHyst = 0x01C;
constexpr uint16_t kWindow = 0x100;
constexpr uint16_t kWindowEnd = 0x1E0;  // first address past the window
constexpr uint32_t kIdValue = 0x414B0100;
constexpr uint32_t kHystReset = 8;

constexpr uint32_t kStatusInit = 1u << 0;
constexpr uint32_t kStatusBusy = 1u << 1;
constexpr uint32_t kStatusDone = 1u << 2;
constexpr uint32_t kStatusClkOn = 1u << 3;
constexpr int kStatusErrShift = 8;

inline uint16_t window(int slot, int word) { return uint16_t(kWindow + 32 * slot + 4 * word); }
}  // namespace reg

// Numbers
Value from_hex(const std::string& big_endian_hex);
Value from_le_bytes(const std::string& hex_bytes);  // X25519 byte strings
std::string to_hex(const Value& v);
std::string to_le_bytes(const Value& v);
bool is_zero(const Value& v);
int compare(const Value& a, const Value& b);

// Curve constants as values
const Value& p25519();
const Value& p256();
const Value& n256();
const Value& p256_b();
const Value& p256_gx();
const Value& p256_gy();

// Scalar arithmetic modulo n, for building test inputs
Value mod_n(const Value& a);
Value mul_mod_n(const Value& a, const Value& b);
Value neg_mod_n(const Value& a);

struct Outcome {
  uint8_t error = kErrNone;
  bool early = false;  // ended by an input check
  bool keep_res0 = false;
  bool keep_res1 = false;
  Value res0{};
  Value res1{};
};

// The result of one command on the given slots
Outcome compute(uint8_t code, const Slots& slots);
bool is_known_command(uint8_t code);
const char* command_name(uint8_t code);
const char* error_name(uint8_t code);

// Cycle counts: the value of CYCLES, zero where not known yet
struct Timing {
  std::array<uint64_t, kNumCodes> full{};
  std::array<uint64_t, kNumCodes> early{};
  uint64_t init = 0;
};

// APB answer of the model, with the number of wait states it expects
struct Response {
  uint32_t data = 0;
  bool slverr = false;
  int waits = 0;
  bool waits_either = false;  // the clock state at the setup phase is not known exactly
  uint32_t care = ~0u;        // read data bits the model predicts
};

// Registers and slots, clocked by the cycle number of every access. Cycle t
// is the clock period that ends with rising edge t + 1. An access completes
// in cycle t and its effect is seen from cycle t + 1.
class Model {
 public:
  explicit Model(const Timing& timing);

  // Reset held, then released: the internal reset ends at cycle released
  void reset();
  void release(uint64_t released);

  // Brings command and init ends up to cycle t
  void advance(uint64_t t);

  // Window state decides the answer in the first access-phase cycle
  Response read(uint64_t setup, uint16_t addr);
  Response write(uint64_t setup, uint16_t addr, uint32_t data);
  int window_waits(uint64_t setup, bool is_write, bool* either);
  int init_waits(uint64_t setup) const;

  // State in cycle t, after advance(t)
  bool init_at(uint64_t t) const;
  bool busy_at(uint64_t t) const;
  bool clock_on(uint64_t t, bool* either) const;
  bool irq() const { return (irq_status_ & irq_enable_ & 1) != 0; }
  uint32_t status(uint64_t t) const;
  uint32_t cycles(uint64_t t) const;

  // Lengths still to be learned from the design for the running command
  bool length_known() const { return !running_ || length_ != 0; }
  bool init_known() const { return init_length_ != 0; }
  void learn_length(uint64_t cycles);
  void learn_init(uint64_t first_idle);
  uint64_t end_cycle() const { return start_ + length_; }  // last BUSY cycle
  uint64_t start_cycle() const { return start_; }           // CTRL write cycle
  bool running() const { return running_; }
  uint8_t last_code() const { return ctrl_; }
  uint8_t last_error() const { return error_; }
  bool last_early() const { return outcome_.early; }
  const Outcome& last_outcome() const { return outcome_; }
  const Slots& slots() const { return slots_; }
  uint32_t hyst() const { return hyst_; }
  uint32_t cmd_count() const { return cmd_count_; }
  bool irq_enabled() const { return irq_enable_ & 1; }
  Timing timing;

 private:
  void finish();
  void note_activity(uint64_t first, uint64_t last);
  uint64_t expected_length(uint8_t code, bool early) const;

  Slots slots_{};
  uint8_t ctrl_ = 0;
  uint8_t error_ = 0;
  bool done_ = false;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t cmd_count_ = 0;
  uint32_t hyst_ = reg::kHystReset;
  uint32_t hyst_before_ = reg::kHystReset;
  uint64_t hyst_written_ = 0;
  uint64_t last_cycles_ = 0;

  bool in_reset_ = true;
  Response read_decoded(uint64_t setup, uint16_t addr);
  Response write_decoded(uint64_t setup, uint16_t addr, uint32_t data);
  uint64_t released_ = 0;
  uint64_t init_length_ = 0;
  bool init_exact_ = true;

  bool running_ = false;
  uint8_t code_ = 0;
  uint64_t start_ = 0;
  uint64_t length_ = 0;
  Outcome outcome_;

  uint64_t last_activity_ = 0;
  bool any_activity_ = false;
};

}  // namespace kex
