// Reference model of the loop engine

#ifndef MGB_MODEL_LOOP_H
#define MGB_MODEL_LOOP_H

#include <cstdint>
#include <string>

namespace mgb {

constexpr int kLoopChannels = 64;
constexpr int kLoopProfiles = 8;
constexpr int kProfileWords = 8;

enum LoopItemKind { kLoopItemRecord = 0, kLoopItemInit = 1 };

// Arithmetic units, exact integer rules of the loop engine specification
struct CordicResult {
  int angle;          // signed 16 bits, units of 2^-16 cycle
  int64_t magnitude;  // 27 bits, never negative
};

CordicResult cordic(int64_t x, int64_t y, bool four_quadrant);
int cordic_constant(int i);

int64_t mac(int64_t a, int64_t b, int64_t c, int shift);

struct RecipResult {
  bool zero;
  int position;
  uint32_t mantissa;  // Q1.16
  uint32_t seed;      // Q1.15
};

RecipResult recip_seed(uint64_t d);
int recip_table(int k);
// refined 1/m in Q.23 from the seed by the two MAC operations of the Newton step
int64_t recip_newton(uint32_t mantissa, uint32_t seed);

struct LogResult {
  bool zero;
  int level;  // units of 1/256 dB
};

LogResult log_level(uint64_t v);
int log_table(int k);

// C/N0 estimate constants: the window bias B[v] in 1/256 dB from its digamma formula for
// windows of 2^v updates (v to 10), the offset 2560 log10(N) of a window of one-period
// integrations (N to 20) and the extra log2 of the window for integrations of L periods
constexpr int kWindowShifts = 11;
constexpr int kLengthOffsets = 20;
double digamma(double x);
int window_bias(int v);
int length_offset(int n);
int window_extension(int length);

// Envelope correction C[k] in 1/256 dB from its formula, for ratios Q from 320 (1.25 dB)
// in steps of 32, and 0 past the last of its 128 entries
constexpr int kEnvelopeStart = 320;
constexpr int kEnvelopeSteps = 128;
double envelope_ratio_db(double rho);
int envelope_correction(int k);

struct LoopItem {
  int kind = kLoopItemRecord;
  bool hw_loop = false;
  int profile = 0;
  int int_periods = 1;
  uint32_t carrier_rate = 0;
  uint32_t code_rate = 0;
  int ring = 0;
  uint64_t beat[8] = {0, 0, 0, 0, 0, 0, 0, 0};
};

struct LoopCommand {
  int channel = 0;
  int generation = 0;
  bool has_command = false;
  uint32_t carrier_rate = 0;
  uint32_t code_rate = 0;
  bool align = false;
  int int_count = 0;
};

struct LoopOutput {
  bool has_record = false;
  int ring = 0;
  uint64_t beat[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  bool has_command = false;
  LoopCommand command;
};

// Loop state of one channel, the fields of the specification's four state words
struct LoopState {
  bool valid = false;  // a loop-init item has written the state since the model's reset
  int64_t vel = 0;
  int64_t acc = 0;
  int64_t base = 0;
  int32_t fref = 0;
  int32_t prompt_i = 0;
  int32_t prompt_q = 0;
  bool prompt_valid = false;
  int period_index = 0;
  bool period_valid = false;
  int position = 0;
  int edge = 0;
  bool sync = false;
  bool pll_lock = false;
  bool code_lock = false;
  bool data_bit = false;
  bool data_valid = false;
  bool bit_bad = false;
  int bit_count = 0;
  int32_t bit_sum = 0;
  int cn0 = 0;
  int32_t fd = 0;
  int32_t fp = 0;
  uint32_t first_envelope = 0;  // R, the first envelope of the window
  int64_t deviation_sum = 0;  // DS
  uint64_t square_sum = 0;    // SS
  int count = 0;
  bool single = false;        // the window holds one-period integrations
  int bins[20] = {0};
  int next_length = 0;  // E, the length the last command set for the next integration
  int64_t fll_cross = 0;  // SC
  int64_t fll_dot = 0;    // SD
  int fll_pairs = 0;      // J
  int32_t lock_i = 0;     // GI, lock group sums of the short integrations so far
  int32_t lock_q = 0;     // GQ
  int lock_length = 0;    // GL, periods in the lock group
};

// Profile fields as the engine reads them
struct LoopProfile {
  int k1m, k1s, k2m, k2s, k3m, k3s, kfm, kfs, c1m, c1s, c2m, c2s;
  int64_t am;
  int as;
  int tap_shift, bit_period, sync_threshold, cn0_window, lock_shift, lock_fraction;
  bool fll_wide = false;
  bool fll_gate = false;
  int fll_window = 0;
  bool cn0_extend = false;
  int t_offset, cn0_threshold, cn0_hysteresis;
};

LoopProfile decode_profile(const uint32_t words[kProfileWords]);

// Intermediate values of one full update, for the self-checks
struct LoopTrace {
  int ep = 0, ef = 0, d = 0;
  int64_t me = 0, ml = 0;
  bool continuous = false;
  bool short_integration = false;
  bool search = false;
  bool full = false;
  bool window_closed = false;
  bool lock_test = false;
  bool sync_declared = false;
  bool bit_done = false;
};

class Loop {
 public:
  Loop();

  // state after a reset of the engine: every channel's loop state unknown
  void reset();
  void set_profile(int profile, const uint32_t words[kProfileWords]);
  uint32_t profile_word(int profile, int word) const { return profiles_[profile & 7][word & 7]; }

  // one item in visit order; returns the record and command it gives
  LoopOutput process(const LoopItem &item);

  const LoopState &state(int channel) const { return state_[channel & 63]; }
  LoopState &state(int channel) { return state_[channel & 63]; }
  const LoopTrace &trace() const { return trace_; }
  static uint64_t status_of(const LoopState &s);
  std::string take_warnings();

 private:
  void init(int channel, const LoopItem &item);
  void dump(int channel, const LoopItem &item, LoopOutput &out);
  uint64_t status(int channel) const;
  void warn(const std::string &text);

  uint32_t profiles_[kLoopProfiles][kProfileWords];
  LoopState state_[kLoopChannels];
  LoopTrace trace_;
  std::string warnings_;
};

}  // namespace mgb

#endif
