// Sweeps of the hardware loops on the reference model and the front-end model
//
// The model is bit-exact with the engine, so this runs the long sweeps of the
// top-level tests cn0_sweep_* and pull_in_sweep_* in a fraction of their
// time. The C/N0 sweep runs C/A channels on bit-aligned N-period
// integrations with edge search at 30 to 50 dB-Hz, static or dynamic
// Doppler, and checks every window of a cn0_window of 5 against the bound of the
// loop engine specification ("C/N0 estimate", "Bound"), except that the mean
// counts a window at 0, which the bound leaves out. The pull-in sweep
// starts channels from -250 to +250 Hz and a code error, switches them to
// the tracking profile 100 ms into a lasting PLL lock and checks the bound
// of the specification's "Pull-in" paragraph and the tracking after it. The
// realignment, recovery and jitter runs follow the top-level tests
// realign_four and realign_five, lock_recovery and jitter.

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "mgb_model.h"

extern "C" {
int mgb_fe_create(double sample_rate_hz, unsigned seed);
int mgb_fe_ca_g2_init(int prn);
int mgb_fe_sat_ca(int handle, int sat, int prn);
int mgb_fe_sat_signal(int handle, int sat, double cn0_dbhz, double chip_rate_hz, double code_phase_chips,
                      double carrier_phase_cycles, int data_on, int chips_per_bit);
int mgb_fe_sat_dynamics(int handle, int sat, double doppler_hz, double rate_hz_s, double jerk_hz_s2,
                        long long at_index);
int mgb_fe_sat_enable(int handle, int sat, int on);
int mgb_fe_next(int handle);
void mgb_fe_accept(int handle);
int mgb_fe_truth(int handle, int sat, long long index, double *code_phase, double *code_chips,
                 double *carrier_phase, double *doppler_hz, double *code_rate_hz, int *data);
}

namespace {

constexpr double kFs = 2.048e6;
constexpr double kChipRate = 1.023e6;
constexpr int kWindow = 5;
const int kPrns[8] = {3, 8, 11, 16, 20, 24, 28, 32};
const double kDopplers[8] = {-3500.0, 2700.0, -1900.0, 1600.0, -2400.0, 3200.0, -3100.0, 2000.0};

// bias and spread of one window at a cn0_window of 5, the specification's tables for
// windows of full integrations (by N) and of the edge search's one-period integrations
// (by the N of the profile, 2 ms on)
const double kBias[6][5] = {{-0.18, 0.01, 0.02, -0.01, 0.01}, {-0.04, 0.01, -0.01, 0.02, 0.02}, {-0.05, 0.03, 0.02, 0.01, -0.01}, {-0.02, 0.03, -0.02, -0.01, 0.02}, {0.01, 0.03, -0.02, -0.01, 0.02}, {0.01, 0.01, 0.02, 0.00, -0.01}};
const double kSpread[6][5] = {{1.94, 0.58, 0.44, 0.41, 0.39}, {1.05, 0.64, 0.59, 0.57, 0.54}, {1.05, 0.85, 0.82, 0.79, 0.78}, {1.43, 1.19, 1.12, 1.12, 1.14}, {1.26, 1.19, 1.12, 1.13, 1.11}, {1.21, 1.15, 1.12, 1.14, 1.13}};
const double kSearchBias[6][5] = {{-0.16, -0.01, 0.02, 0.02, 0.00}, {-0.21, 0.01, -0.00, -0.00, 0.02}, {-0.14, -0.03, -0.01, -0.02, 0.01}, {-0.10, 0.03, 0.01, 0.00, 0.01}, {0.07, 0.04, 0.01, 0.02, 0.02}, {0.29, 0.13, 0.07, 0.02, 0.03}};
const double kSearchSpread[6][5] = {{2.01, 0.57, 0.44, 0.40, 0.40}, {2.25, 0.57, 0.43, 0.41, 0.38}, {1.79, 0.57, 0.43, 0.40, 0.39}, {2.04, 0.58, 0.44, 0.40, 0.38}, {1.34, 0.57, 0.44, 0.40, 0.39}, {1.62, 0.56, 0.44, 0.40, 0.38}};

struct Truth {
  double code_phase, chips, carrier_phase, doppler, code_rate;
  int data;
};

Truth truth(int fe, int sat, long long n) {
  Truth t;
  mgb_fe_truth(fe, sat, n, &t.code_phase, &t.chips, &t.carrier_phase, &t.doppler, &t.code_rate, &t.data);
  return t;
}

// largest shift whose mantissa stays below 1024, as the specification's "Profiles" tells software
uint32_t gain_field(double value) {
  if (value <= 0.0) return 0;
  for (int s = 63; s >= 0; --s) {
    const double m = value * std::ldexp(1.0, s - 8);
    if (m + 0.5 < 1024.0) return uint32_t(s) << 10 | uint32_t(std::floor(m + 0.5));
  }
  return 1023;
}

// a loop design as the top-level tests write it into a profile
struct Design {
  int periods = 1;
  int window = kWindow;
  bool extend = false;
  double pll = 15.0, fll = 0.0, dll = 1.0;
  bool third = false, dll_second = false, pull = false;
};

void profile(const Design &d, uint32_t w[8]) {
  const double t = d.periods * 1.0e-3;
  const double carrier = 4294967296.0 / kFs, code = 17179869184.0 / kFs;
  double k1, k2, k3 = 0.0, c1, c2 = 0.0;
  if (d.third) {
    const double wn = d.pll / 0.7845;
    k1 = 2.4 * wn;
    k2 = 1.1 * t * wn * wn;
    k3 = t * t * wn * wn * wn;
  } else {
    const double wn = d.pll / 0.53;
    k1 = 1.414 * wn;
    k2 = t * wn * wn;
  }
  if (d.dll_second) {
    const double wn = d.dll / 0.53;
    c1 = 1.414 * wn * 0.75;
    c2 = t * wn * wn * 0.75;
  } else {
    c1 = 4.0 * d.dll * 0.75;
  }
  const double ratio = kChipRate / 1575.42e6;
  int as = 8;
  while (as < 63 && ratio * std::ldexp(1.0, 16 + as + 1) + 0.5 < 16777216.0) ++as;
  const uint32_t am = uint32_t(std::floor(ratio * std::ldexp(1.0, 16 + as) + 0.5));
  const int t_offset = int(-10.0 * std::log10(t) * 256.0 + 0.5);
  const int floor_db =
      int(std::ceil(1.24 - 10.0 * std::log10(t) -
                    mgb::window_bias(d.window + (d.extend ? mgb::window_extension(d.periods) : 0)) / 256.0));
  for (int k = 0; k < 8; ++k) w[k] = 0;
  w[0] = gain_field(k2 * carrier) << 16 | gain_field(k1 * carrier);
  // the FLL shift must reach the window; at this rate the gain is lowered until it does
  uint32_t fll = gain_field(4.0 * d.fll * carrier);
  if (d.pull && fll != 0 && (fll >> 10) < 3) fll = 3u << 10 | 1023u;
  w[1] = fll << 16 | gain_field(k3 * carrier);
  w[2] = gain_field(c2 * code) << 16 | gain_field(c1 * code);
  w[3] = uint32_t(as) << 24 | am;
  w[4] = uint32_t(d.extend) << 29 | 38u << 18 | 4u << 15 | uint32_t(d.window) << 12 | 8u << 8 | 20u << 3;
  // the pull-in setting: whole-cycle angle, gate, window of 8 pairs
  if (d.pull) w[4] |= 1u << 24 | 1u << 25 | 3u << 26;
  w[5] = 3u << 24 | uint32_t(floor_db + 5) << 16 | (uint32_t(t_offset) & 0xffff);
}

// the sweep design of the C/N0 test for N periods
Design sweep_design(int periods, bool dynamic) {
  Design d;
  d.periods = periods;
  d.pll = periods == 1 ? 15.0 : periods == 2 ? 12.0 : periods <= 5 ? 10.0 : periods == 10 ? 6.0 : 3.0;
  d.dll = periods <= 2 ? 1.0 : 0.5;
  d.third = dynamic;
  d.extend = true;
  return d;
}

mgb::Signal ca_signal() {
  mgb::Signal ca;
  ca.length = 1023;
  ca.l1_length = 10;
  ca.l1_taps = 0x204;
  ca.l2_length = 10;
  ca.l2_taps = 0x3a6;
  return ca;
}

// a C/A hardware-loop commit from a track
mgb::Commit ca_commit(mgb::Model &model, int channel, int prn, int periods, int slot, uint64_t target) {
  mgb::Commit c;
  c.channel = channel;
  c.start = true;
  c.target = target;
  c.cfg.signal = 0;
  c.cfg.int_periods = periods;
  const int taps[5] = {128, 64, 0, -64, -128};
  for (int j = 0; j < 5; ++j) c.cfg.tap_offset[j] = taps[j];
  c.cfg.lfsr1_init = 0x3ff;
  c.cfg.lfsr2_init = uint32_t(mgb_fe_ca_g2_init(prn));
  c.cfg.loop_profile = slot;
  c.cfg.loop_mode = 1;
  c.track.int_count = 1;
  (void)model;
  return c;
}

void fill_lfsr(mgb::Model &model, mgb::Commit &c) {
  const mgb::LfsrState st = model.lfsr_behind(0, c.cfg.lfsr1_init, c.cfg.lfsr2_init, c.track.code_index);
  c.track.lfsr1_state = st.state1;
  c.track.lfsr2_state = st.state2;
  c.track.lfsr1_count = st.count1;
  c.track.lfsr2_count = st.count2;
}

// one block of front-end samples into the model
void feed_block(int fe, mgb::Model &model, uint64_t b) {
  for (int w = 0; w < 64; ++w) {
    uint64_t word = 0;
    for (int lane = 0; lane < 8; ++lane) {
      const int s = mgb_fe_next(fe);
      mgb_fe_accept(fe);
      // the front end gives I in the high nibble, a sample word holds it in the low one
      word |= uint64_t(((s >> 4) & 0xf) | ((s & 0xf) << 4)) << (8 * lane);
    }
    model.put_word(b * 64 + w, word);
  }
}

double phase_error(const Truth &t, const mgb::Record &r) {
  double e = t.carrier_phase - double(uint32_t(r.beat[2])) / 4294967296.0;
  return e - 0.5 * std::floor(2.0 * e + 0.5);
}

double code_error(const Truth &t, const mgb::Record &r) {
  double tau = t.code_phase - (double((r.beat[4] >> 32) & 0xffffff) + double(uint32_t(r.beat[4])) / 4294967296.0);
  if (tau > 511.5) tau -= 1023.0;
  if (tau < -511.5) tau += 1023.0;
  return tau;
}

// Pull-in from -250 to +250 Hz with one PLL order and one code error at 40 dB-Hz with
// data bits, a switch to the tracking profile 100 ms into a lasting PLL lock, and 1.3 s
// of tracking after it, as the top-level test pull_in_sweep_* does
int run_pull(bool third, double cerr, unsigned seed) {
  const int cases = 5;
  const int fe = mgb_fe_create(kFs, seed);
  for (int k = 0; k < cases; ++k) {
    mgb_fe_sat_ca(fe, k, kPrns[k]);
    mgb_fe_sat_signal(fe, k, 40.0, kChipRate, 41.3 + 123.9 * k + 20460.0, 0.1 * k, 1, 20460);
    mgb_fe_sat_dynamics(fe, k, kDopplers[k], (k % 2) ? -2.0 : 2.0, 0.0, -1);
  }
  mgb::Model model;
  model.set_option(mgb::kOptLoopEngine, 1);
  model.set_option(mgb::kOptLoopStaleEvent, 0);
  model.set_signal(0, ca_signal());
  Design pull;
  pull.pll = third ? 18.0 : 15.0;
  pull.fll = 10.0;
  pull.dll = 2.0;
  pull.third = third;
  pull.dll_second = third;
  pull.pull = true;
  Design track = pull;
  track.pull = false;
  track.fll = 0.0;
  if (!third) track.dll = 1.0;
  uint32_t words[8];
  profile(pull, words);
  model.set_profile(0, words);
  profile(track, words);
  model.set_profile(1, words);

  const uint64_t target = 4;
  const uint64_t start = 512 * target;
  for (int k = 0; k < cases; ++k) {
    const Truth t = truth(fe, k, long(start));
    mgb::Commit c = ca_commit(model, k, kPrns[k], 1, 0, target);
    double p = t.code_phase + cerr;
    if (p < 0.0) p += 1023.0;
    if (p >= 1023.0) p -= 1023.0;
    c.track.code_index = uint32_t(std::floor(p));
    c.track.code_frac = uint32_t((p - std::floor(p)) * 4294967296.0);
    c.track.code_rate = uint32_t(t.code_rate / kFs * 4294967296.0 + 0.5);
    const double ferr = -250.0 + 125.0 * k;
    c.track.carrier_rate = uint32_t(int32_t(std::lround((t.doppler + ferr) / kFs * 4294967296.0)));
    const double phase = t.carrier_phase + 0.3 - 0.1 * k;
    c.track.carrier_phase = uint64_t((phase - std::floor(phase)) * 4294967296.0);
    fill_lfsr(model, c);
    model.commit(c);
  }
  model.epoch_schedule(true, 512 * (target + 4) + 93, 2048);

  const long bound_ms = third ? 2500 : 1000;
  std::vector<uint64_t> lock_from(cases, ~0ull), lock_at(cases, ~0ull), switch_block(cases, 0);
  std::vector<bool> switched(cases, false), held(cases, true), synced(cases, false);
  std::vector<double> worst_phase(cases, 0.0), worst_code(cases, 0.0);
  // after the switch: measurements with the PLL lock flag clear, and the first with bit sync
  std::vector<int> unlocked(cases, 0), measured(cases, 0);
  std::vector<uint64_t> sync_at(cases, ~0ull), unlocked_last(cases, ~0ull);
  // the carrier rate that the switch commit carries, against the truth at its measurement
  std::vector<double> switch_hz(cases, 0.0);
  // Study setting: PULL_SWITCH_MEAN=n commits the mean carrier rate of the channel's last n
  // measurements at the switch instead of the rate of the last one.
  const int rate_mean = std::getenv("PULL_SWITCH_MEAN") ? std::atoi(std::getenv("PULL_SWITCH_MEAN")) : 1;
  std::vector<std::vector<int32_t>> rates(cases);
  const uint64_t last_block = target + 4 * (2600 + 1300);
  for (uint64_t b = 0; b < last_block; ++b) {
    feed_block(fe, model, b);
    model.block(mgb::kBlockReady, b);
    mgb::Record r;
    while (model.pop(mgb::kRingDump, r)) {
    }
    while (model.pop(mgb::kRingEvent, r)) {
    }
    while (model.pop(mgb::kRingMeas, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= cases || r.beat[1] < start) continue;
      const bool lock = (r.beat[6] >> 16) & 1;
      if (std::getenv("PULL_TRACE") && std::atoi(std::getenv("PULL_TRACE")) == c && r.beat[1] % 20480 < 2048) {
        const Truth t = truth(fe, c, long(r.beat[1]));
        std::printf("TRACE ms=%.0f switched=%d dcode=%.4f dfreq=%.2f phase=%.3f code=%.3f lock=%d sync=%d cn0=%.1f\n",
                    r.beat[1] / 2048.0, int(switched[c]), double(uint32_t(r.beat[3] >> 32)) / 4294967296.0 * kFs - t.code_rate,
                    double(int32_t(uint32_t(r.beat[3]))) / 4294967296.0 * kFs - t.doppler, phase_error(t, r),
                    code_error(t, r), int(lock), int((r.beat[6] >> 18) & 1), double(r.beat[6] & 0xffff) / 256.0);
      }
      if (!switched[c]) {
        rates[c].push_back(int32_t(uint32_t(r.beat[3])));
        if (int(rates[c].size()) > std::max(rate_mean, 1)) rates[c].erase(rates[c].begin());
        if (!lock) lock_from[c] = ~0ull;
        else if (lock_from[c] == ~0ull) lock_from[c] = r.beat[1];
        if (lock_from[c] != ~0ull && r.beat[1] - lock_from[c] >= 100 * 2048) {
          // continue the channel from this measurement on the tracking profile
          const uint64_t to = b + 6;
          const uint64_t distance = 512 * to - r.beat[1];
          const uint64_t span = uint64_t(1023) << 32;
          // The code rate comes from the carrier rate, as the aiding would give it: the
          // measured code rate holds the DLL's last correction, noise included, which
          // would stay in the new loop's code integrator.
          mgb::Commit s = ca_commit(model, c, kPrns[c], 1, 1, to);
          double mean_rate = 0.0;
          for (int32_t rate : rates[c]) mean_rate += rate;
          mean_rate /= double(rates[c].size());
          const double doppler = mean_rate / 4294967296.0 * kFs;
          s.track.carrier_rate = uint32_t(int32_t(std::lround(mean_rate)));
          s.track.code_rate = uint32_t(kChipRate * (1.0 + doppler / 1575.42e6) / kFs * 4294967296.0 + 0.5);
          s.track.carrier_phase = r.beat[2] + uint64_t(int64_t(int32_t(uint32_t(r.beat[3]))) * int64_t(distance));
          uint64_t position = (((r.beat[4] >> 32) & 0xffffff) << 32) | uint32_t(r.beat[4]);
          position = (position + (uint64_t(s.track.code_rate) * distance) % span) % span;
          s.track.code_index = uint32_t(position >> 32);
          s.track.code_frac = uint32_t(position);
          s.track.period_index = int(r.beat[5] & 0xffff);
          fill_lfsr(model, s);
          if (model.commit(s) != mgb::kCommitOk) std::printf("switch commit of channel %d refused\n", c);
          lock_at[c] = lock_from[c];
          switch_block[c] = to;
          switched[c] = true;
          switch_hz[c] = doppler - truth(fe, c, long(r.beat[1])).doppler;
        }
      }
      if (switched[c] && r.beat[1] >= 512 * switch_block[c]) {
        ++measured[c];
        unlocked[c] += !lock;
        if (!lock) unlocked_last[c] = r.beat[1];
        if (((r.beat[6] >> 18) & 1) && sync_at[c] == ~0ull) sync_at[c] = r.beat[1];
      }
      if (switched[c] && r.beat[1] >= 512 * (switch_block[c] + 4 * 250)) {
        const Truth t = truth(fe, c, long(r.beat[1]));
        held[c] = held[c] && lock;
        worst_phase[c] = std::max(worst_phase[c], std::fabs(phase_error(t, r)));
        worst_code[c] = std::max(worst_code[c], std::fabs(code_error(t, r)));
        synced[c] = (r.beat[6] >> 18) & 1;
      }
    }
    bool all = true;
    for (int k = 0; k < cases; ++k)
      all = all && (switched[k] ? b >= switch_block[k] + 4 * 1300 : b >= target + 4 * uint64_t(bound_ms + 150));
    if (all) break;
  }
  const std::string warnings = model.take_warnings();
  if (!warnings.empty()) std::printf("model warnings:\n%s", warnings.substr(0, 400).c_str());
  int failures = warnings.empty() ? 0 : 1;
  for (int k = 0; k < cases; ++k) {
    const double lock_ms = lock_at[k] == ~0ull ? -1.0 : double(lock_at[k] - start) / 2048.0;
    // the specification's figures after the switch: the lock flag set again within 250 ms and
    // bit sync within 500 ms
    const bool after_ok = unlocked_last[k] == ~0ull || unlocked_last[k] <= 512 * switch_block[k] + 250 * 2048;
    const bool sync_ok = sync_at[k] != ~0ull && sync_at[k] <= 512 * switch_block[k] + 500 * 2048;
    const bool ok = switched[k] && lock_ms <= bound_ms && held[k] && synced[k] && worst_phase[k] <= 0.1 &&
                    worst_code[k] <= 0.15 && after_ok && sync_ok;
    failures += !ok;
    const double sync_ms = sync_at[k] == ~0ull ? -1.0 : double(sync_at[k] - 512 * switch_block[k]) / 2048.0;
    const double clear_ms =
        unlocked_last[k] == ~0ull ? -1.0 : double(unlocked_last[k] - 512 * switch_block[k]) / 2048.0;
    std::printf("PULL order=%d freq_error=%+.0f code_error=%+.2f lock_ms=%.1f bound_ms=%ld held=%d sync=%d "
                "unlocked_after_switch=%d/%d last_unlocked_ms=%.0f sync_after_switch_ms=%.0f worst_phase=%.3f "
                "worst_code=%.3f switch_hz=%+.2f %s\n",
                third ? 3 : 2, -250.0 + 125.0 * k, cerr, lock_ms, bound_ms, int(held[k]), int(synced[k]),
                unlocked[k], measured[k], clear_ms, sync_ms, worst_phase[k], worst_code[k], switch_hz[k],
                ok ? "ok" : "FAIL");
  }
  std::printf("%d passed, %d failed\n", cases - failures, failures);
  return failures ? 1 : 0;
}

struct Case {
  double cn0;
  std::vector<double> estimates;
  std::vector<bool> search;
  double loss = 0.0, square = 0.0;
  int samples = 0;
  double last = -1.0;
};

}  // namespace

// Realignment from every starting offset of N-period integrations (N = 4 or 5) at
// 45 dB-Hz with data bits, as the top-level tests realign_four and realign_five run it:
// after bit sync no bit edge may fall inside an integration, and the data bits must
// equal the transmitted ones or all their complements
int run_realign(int periods, unsigned seed) {
  const int fe = mgb_fe_create(kFs, seed);
  for (int k = 0; k < periods; ++k) {
    mgb_fe_sat_ca(fe, k, kPrns[k]);
    mgb_fe_sat_signal(fe, k, 45.0, kChipRate, 41.3 + 123.9 * k + 20460.0, 0.1 * k, 1, 20460);
    mgb_fe_sat_dynamics(fe, k, kDopplers[k], 0.0, 0.0, -1);
  }
  mgb::Model model;
  model.set_option(mgb::kOptLoopEngine, 1);
  model.set_option(mgb::kOptLoopStaleEvent, 0);
  model.set_signal(0, ca_signal());
  Design d;
  d.periods = periods;
  d.pll = 10.0;
  d.dll = 0.5;
  uint32_t words[8];
  profile(d, words);
  model.set_profile(0, words);
  const uint64_t target = 4;
  for (int k = 0; k < periods; ++k) {
    const Truth t = truth(fe, k, long(512 * target));
    mgb::Commit c = ca_commit(model, k, kPrns[k], periods, 0, target);
    double p = t.code_phase + 0.05;
    if (p >= 1023.0) p -= 1023.0;
    c.track.code_index = uint32_t(std::floor(p));
    c.track.code_frac = uint32_t((p - std::floor(p)) * 4294967296.0);
    c.track.code_rate = uint32_t(t.code_rate / kFs * 4294967296.0 + 0.5);
    c.track.carrier_rate = uint32_t(int32_t(std::lround((t.doppler + 2.0) / kFs * 4294967296.0)));
    const double phase = t.carrier_phase + 0.05;
    c.track.carrier_phase = uint64_t((phase - std::floor(phase)) * 4294967296.0);
    // the first boundary on an epoch k periods after a bit edge
    const long next_epoch = long(std::ceil(t.chips / 1023.0));
    int count = 1;
    while ((next_epoch + count - 1) % periods != k) ++count;
    c.track.int_count = count;
    fill_lfsr(model, c);
    model.commit(c);
  }
  model.epoch_schedule(true, 512 * (target + 4) + 300, 2048);
  std::vector<uint64_t> sync_at(periods, ~0ull), previous(periods, ~0ull);
  std::vector<int> inside(periods, 0), on_edge(periods, 0), last_count(periods, -1);
  std::vector<int> agree(periods, 0), disagree(periods, 0), invalid(periods, 0);
  std::vector<uint64_t> last_boundary(periods, 0);
  for (uint64_t b = 0; b < target + 6000; ++b) {
    feed_block(fe, model, b);
    model.block(mgb::kBlockReady, b);
    mgb::Record r;
    while (model.pop(mgb::kRingEvent, r)) {
    }
    while (model.pop(mgb::kRingDump, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= periods || ((r.beat[0] >> 16) & 0xff) != 0) continue;
      const uint64_t here = r.beat[1];
      if (previous[c] != ~0ull && sync_at[c] != ~0ull && previous[c] > sync_at[c] + 20 * 2048) {
        const Truth first = truth(fe, c, long(previous[c] + 1)), last = truth(fe, c, long(here - 2));
        if (std::floor(first.chips / 20460.0) != std::floor(last.chips / 20460.0)) ++inside[c];
        else if (std::floor(truth(fe, c, long(here + 1)).chips / 20460.0) != std::floor(last.chips / 20460.0))
          ++on_edge[c];
      }
      previous[c] = here;
      last_boundary[c] = here;
    }
    while (model.pop(mgb::kRingMeas, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= periods) continue;
      const bool sync = (r.beat[6] >> 18) & 1;
      const int count = int((r.beat[6] >> 24) & 0xff);
      if (sync && sync_at[c] == ~0ull) sync_at[c] = r.beat[1];
      if (sync && last_count[c] >= 0 && count != last_count[c]) {
        // the bit that closed at the latest boundary, judged at its middle
        const Truth t = truth(fe, c, long(last_boundary[c] - 10 * 2048));
        if (!((r.beat[6] >> 20) & 1)) ++invalid[c];
        else if (int((r.beat[6] >> 19) & 1) == t.data) ++agree[c];
        else ++disagree[c];
      }
      last_count[c] = sync ? count : -1;
    }
  }
  int failures = 0;
  for (int k = 0; k < periods; ++k) {
    const bool ok = sync_at[k] != ~0ull && inside[k] == 0 && on_edge[k] >= 10 && agree[k] + disagree[k] >= 20 &&
                    (agree[k] == 0 || disagree[k] == 0);
    failures += !ok;
    std::printf("REALIGN periods=%d offset=%d sync_ms=%.0f edges_inside=%d boundaries_on_edges=%d bits=%d agree=%d "
                "complemented=%d bad=%d %s\n",
                periods, k, sync_at[k] == ~0ull ? -1.0 : double(sync_at[k] - 512 * target) / 2048.0, inside[k],
                on_edge[k], agree[k] + disagree[k] + invalid[k], agree[k], disagree[k], invalid[k],
                ok ? "ok" : "FAIL");
  }
  std::printf("%d passed, %d failed\n", periods - failures, failures);
  return failures ? 1 : 0;
}

// Loss of lock and recovery at 40 dB-Hz with data bits, as the top-level test
// lock_recovery runs it: the signals of channels 0 and 1 disappear for 100 and 400 ms
// after 900 ms of tracking; their PLL and code lock must drop and come back, and the
// carrier and code must be tracked again from 500 ms after the return
int run_recovery(unsigned seed) {
  const int channels = 3;
  const int fe = mgb_fe_create(kFs, seed);
  for (int k = 0; k < channels; ++k) {
    mgb_fe_sat_ca(fe, k, kPrns[k]);
    mgb_fe_sat_signal(fe, k, 40.0, kChipRate, 41.3 + 123.9 * k + 20460.0, 0.1 * k, 1, 20460);
    mgb_fe_sat_dynamics(fe, k, kDopplers[k], 0.5 - 0.5 * k, 0.0, -1);
  }
  mgb::Model model;
  model.set_option(mgb::kOptLoopEngine, 1);
  model.set_option(mgb::kOptLoopStaleEvent, 0);
  model.set_signal(0, ca_signal());
  Design d;
  uint32_t words[8];
  profile(d, words);
  model.set_profile(0, words);
  const uint64_t target = 4;
  for (int k = 0; k < channels; ++k) {
    const Truth t = truth(fe, k, long(512 * target));
    mgb::Commit c = ca_commit(model, k, kPrns[k], 1, 0, target);
    double p = t.code_phase + 0.05;
    if (p >= 1023.0) p -= 1023.0;
    c.track.code_index = uint32_t(std::floor(p));
    c.track.code_frac = uint32_t((p - std::floor(p)) * 4294967296.0);
    c.track.code_rate = uint32_t(t.code_rate / kFs * 4294967296.0 + 0.5);
    c.track.carrier_rate = uint32_t(int32_t(std::lround((t.doppler + 3.0) / kFs * 4294967296.0)));
    const double phase = t.carrier_phase + 0.05;
    c.track.carrier_phase = uint64_t((phase - std::floor(phase)) * 4294967296.0);
    fill_lfsr(model, c);
    model.commit(c);
  }
  model.epoch_schedule(true, 512 * (target + 4) + 61, 2048);
  const uint64_t gone = target + 3600, back[2] = {gone + 400, gone + 1600};
  const uint64_t end = back[1] + 4400;
  std::vector<bool> pll_dropped(2, false), code_dropped(2, false);
  std::vector<double> pll_back(2, -1.0), code_back(2, -1.0), worst_phase(channels, 0.0), worst_code(channels, 0.0);
  std::vector<bool> held(channels, true);
  for (uint64_t b = 0; b < end; ++b) {
    if (b == gone) mgb_fe_sat_enable(fe, 0, 0), mgb_fe_sat_enable(fe, 1, 0);
    if (b == back[0]) mgb_fe_sat_enable(fe, 0, 1);
    if (b == back[1]) mgb_fe_sat_enable(fe, 1, 1);
    feed_block(fe, model, b);
    model.block(mgb::kBlockReady, b);
    mgb::Record r;
    while (model.pop(mgb::kRingDump, r)) {
    }
    while (model.pop(mgb::kRingEvent, r)) {
    }
    while (model.pop(mgb::kRingMeas, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= channels) continue;
      const bool pll = (r.beat[6] >> 16) & 1, code = (r.beat[6] >> 17) & 1;
      const uint64_t n = r.beat[1];
      if (c < 2 && n >= 512 * gone && n < 512 * back[c]) {
        pll_dropped[c] = pll_dropped[c] || !pll;
        code_dropped[c] = code_dropped[c] || !code;
      }
      if (c < 2 && n >= 512 * back[c]) {
        if (pll_back[c] < 0 && pll) pll_back[c] = double(n - 512 * back[c]) / 2048.0;
        if (code_back[c] < 0 && code) code_back[c] = double(n - 512 * back[c]) / 2048.0;
      }
      const uint64_t check_from = c == 2 ? 512 * (target + 1200) : 512 * (back[1] + 2000);
      const bool outside_outage = c == 2 || n < 512 * gone;
      if ((n >= check_from) || (outside_outage && n >= 512 * (target + 1200))) {
        const Truth t = truth(fe, c, long(n));
        held[c] = held[c] && pll;
        worst_phase[c] = std::max(worst_phase[c], std::fabs(phase_error(t, r)));
        worst_code[c] = std::max(worst_code[c], std::fabs(code_error(t, r)));
      }
    }
  }
  int failures = 0;
  for (int k = 0; k < channels; ++k) {
    const bool outage_ok = k == 2 || (pll_dropped[k] && code_dropped[k] && pll_back[k] >= 0 && code_back[k] >= 0);
    const bool ok = outage_ok && held[k] && worst_phase[k] <= 0.1 && worst_code[k] <= 0.15;
    failures += !ok;
    std::printf("RECOVERY channel=%d outage_ms=%d pll_dropped=%d code_dropped=%d pll_back_ms=%.0f code_back_ms=%.0f "
                "held=%d worst_phase=%.3f worst_code=%.3f %s\n",
                k, k == 0 ? 100 : k == 1 ? 400 : 0, k < 2 ? int(pll_dropped[k]) : -1,
                k < 2 ? int(code_dropped[k]) : -1, k < 2 ? pll_back[k] : 0.0, k < 2 ? code_back[k] : 0.0,
                int(held[k]), worst_phase[k], worst_code[k], ok ? "ok" : "FAIL");
  }
  std::printf("%d passed, %d failed\n", channels - failures, failures);
  return failures ? 1 : 0;
}

std::vector<double> number_list(const std::string &list) {
  std::vector<double> values;
  for (size_t at = 0; at <= list.size();) {
    const size_t comma = list.find(',', at);
    values.push_back(std::atof(list.substr(at, comma - at).c_str()));
    if (comma == std::string::npos) break;
    at = comma + 1;
  }
  return values;
}

// Pooled variance about each channel's mean and the relative standard error of the
// standard deviation from batch variances, as the top-level jitter test takes them
void jitter_estimate(const std::vector<std::vector<double>> &errors, size_t batch, double &sigma,
                     double &rel_error, size_t &samples) {
  std::vector<double> vars;
  samples = 0;
  for (const auto &e : errors) {
    if (e.size() < batch) continue;
    double mean = 0.0;
    for (double v : e) mean += v;
    mean /= double(e.size());
    for (size_t b = 0; b + batch <= e.size(); b += batch) {
      double v = 0.0;
      for (size_t k = b; k < b + batch; ++k) v += (e[k] - mean) * (e[k] - mean);
      vars.push_back(v / double(batch));
      samples += batch;
    }
  }
  double total = 0.0, spread = 0.0;
  for (double v : vars) total += v;
  const double mean_var = total / double(vars.size());
  for (double v : vars) spread += (v - mean_var) * (v - mean_var);
  spread = std::sqrt(spread / double(vars.size() - 1));
  sigma = std::sqrt(mean_var);
  rel_error = 0.5 * spread / std::sqrt(double(vars.size())) / mean_var;
}

// PLL and DLL jitter at 45 dB-Hz on eight channels, as the top-level jitter tests run
// it, against the thermal-noise theory of those tests. With no offsets the channels sit at
// the Dopplers of the test jitter, 2 s to settle and 8 s measured. Otherwise channel k
// sits at carrier offset k of the list, taken in turn, and at the code phase that the
// tests jitter_offset_* and jitter_low_short give it, so that the C/A cross-correlation
// between these satellites stays at -1 over the lags they see. Near the same frequency
// it would not average out. At an offset the DLL is only reported.
int run_jitter(unsigned seed, const std::vector<double> &offsets, long settle_ms, long measure_ms) {
  const int channels = 8;
  const bool at_offset = !offsets.empty();
  const double jitter_dopplers[8] = {-3500.0, -2700.0, -1900.0, 1600.0, 2400.0, 3200.0, -3100.0, 2000.0};
  std::vector<double> clean_phases = {41.3, 755.3, 863.3, 812.3, 55.3, 702.3, 261.3, 132.3};
  // Study settings: JITTER_PHASES replaces the code phases of the offset runs, and
  // JITTER_SATELLITES lists the satellites left in the signal, the noise unchanged.
  if (const char *list = std::getenv("JITTER_PHASES")) {
    const std::vector<double> phases = number_list(list);
    for (size_t k = 0; k < phases.size() && k < clean_phases.size(); ++k) clean_phases[k] = phases[k];
  }
  std::vector<bool> present(channels, true);
  if (const char *list = std::getenv("JITTER_SATELLITES")) {
    present.assign(channels, false);
    for (double k : number_list(list))
      if (k >= 0 && k < channels) present[size_t(k)] = true;
  }
  const int fe = mgb_fe_create(kFs, seed);
  std::vector<double> hz(channels);
  for (int k = 0; k < channels; ++k) {
    hz[k] = at_offset ? offsets[k % offsets.size()] : jitter_dopplers[k];
    mgb_fe_sat_ca(fe, k, kPrns[k]);
    mgb_fe_sat_signal(fe, k, 45.0, kChipRate, at_offset ? clean_phases[k] : 41.3 + 123.9 * k, 0.1 * k, 0, 20460);
    mgb_fe_sat_dynamics(fe, k, hz[k], 0.0, 0.0, -1);
    if (!present[k]) mgb_fe_sat_enable(fe, k, 0);
  }
  mgb::Model model;
  model.set_option(mgb::kOptLoopEngine, 1);
  model.set_option(mgb::kOptLoopStaleEvent, 0);
  model.set_signal(0, ca_signal());
  Design d;
  uint32_t words[8];
  profile(d, words);
  model.set_profile(0, words);
  const uint64_t target = 4;
  for (int k = 0; k < channels; ++k) {
    const Truth t = truth(fe, k, long(512 * target));
    mgb::Commit c = ca_commit(model, k, kPrns[k], 1, 0, target);
    double p = t.code_phase + 0.03;
    if (p >= 1023.0) p -= 1023.0;
    c.track.code_index = uint32_t(std::floor(p));
    c.track.code_frac = uint32_t((p - std::floor(p)) * 4294967296.0);
    c.track.code_rate = uint32_t(t.code_rate / kFs * 4294967296.0 + 0.5);
    c.track.carrier_rate = uint32_t(int32_t(std::lround((t.doppler + 3.0) / kFs * 4294967296.0)));
    const double phase = t.carrier_phase + 0.02;
    c.track.carrier_phase = uint64_t((phase - std::floor(phase)) * 4294967296.0);
    fill_lfsr(model, c);
    model.commit(c);
  }
  model.epoch_schedule(true, 512 * (target + 4) + 211, 2048);
  const uint64_t settle = uint64_t(4 * settle_ms), measure = uint64_t(4 * measure_ms);
  const uint64_t from = 512 * (target + settle);
  std::vector<std::vector<double>> phase(channels), code(channels);
  std::vector<int> unlocked(channels, 0);
  for (uint64_t b = 0; b < target + settle + measure; ++b) {
    feed_block(fe, model, b);
    model.block(mgb::kBlockReady, b);
    mgb::Record r;
    while (model.pop(mgb::kRingDump, r)) {
    }
    while (model.pop(mgb::kRingEvent, r)) {
    }
    while (model.pop(mgb::kRingMeas, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= channels || r.beat[1] < from) continue;
      const Truth t = truth(fe, c, long(r.beat[1]));
      unlocked[c] += !((r.beat[6] >> 16) & 1);
      phase[c].push_back(2.0 * M_PI * phase_error(t, r));
      code[c].push_back(code_error(t, r));
    }
  }
  const double cn0 = std::pow(10.0, 4.5);
  const double pll_theory = std::sqrt(15.0 / cn0 * (1.0 + 1.0 / (2.0 * 1.0e-3 * cn0)));
  const double dll_theory = std::sqrt(0.5 / (2.0 * cn0) * (1.0 + 2.0 / (1.0e-3 * cn0 * 1.5)));
  double pll, pll_error, dll = 0.0, dll_error = 1.0;
  size_t pll_n, dll_n = 0;
  jitter_estimate(phase, 250, pll, pll_error, pll_n);
  const bool dll_measured = measure_ms >= 4000;
  if (dll_measured) jitter_estimate(code, 2000, dll, dll_error, dll_n);
  std::string where = "dopplers=test";
  if (at_offset) {
    where = "offsets_hz=";
    for (size_t j = 0; j < offsets.size(); ++j) {
      char text[32];
      std::snprintf(text, sizeof text, "%s%g", j ? "," : "", offsets[j]);
      where += text;
    }
  }

  // each channel alone
  int clear = 0;
  for (int k = 0; k < channels; ++k) {
    double sigma, error, mean = 0.0;
    size_t n;
    jitter_estimate({phase[k]}, 250, sigma, error, n);
    for (double e : phase[k]) mean += e;
    mean /= double(phase[k].size());
    clear += unlocked[k];
    std::printf("JITTER_CHANNEL channel=%d hz=%g pll_ratio=%.3f stat_error=%.3f mean_rad=%+.3f without_lock=%d\n", k,
                hz[k], sigma / pll_theory, error, mean, unlocked[k]);
  }
  std::printf("JITTER %s pll_rad=%.5f theory_rad=%.5f ratio=%.3f stat_error=%.3f samples=%zu without_lock=%d\n",
              where.c_str(), pll, pll_theory, pll / pll_theory, pll_error, pll_n, clear);
  bool ok = std::fabs(pll / pll_theory - 1.0) <= 0.2 && pll_error < 0.07;
  if (dll_measured) {
    std::printf("JITTER %s dll_chips=%.6f theory_chips=%.6f ratio=%.3f stat_error=%.3f samples=%zu%s\n", where.c_str(),
                dll, dll_theory, dll / dll_theory, dll_error, dll_n, at_offset ? " (reported only)" : "");
    if (!at_offset) ok = ok && std::fabs(dll / dll_theory - 1.0) <= 0.2 && dll_error < 0.07;
  }
  std::printf("%s\n", ok ? "1 passed, 0 failed" : "0 passed, 1 failed");
  return ok ? 0 : 1;
}

int main(int argc, char **argv) {
  if (argc >= 3 && std::string(argv[1]) == "realign")
    return run_realign(std::atoi(argv[2]), argc > 3 ? unsigned(std::atoi(argv[3])) : 1);
  if (argc >= 2 && std::string(argv[1]) == "recovery") return run_recovery(argc > 2 ? unsigned(std::atoi(argv[2])) : 1);
  if (argc >= 2 && std::string(argv[1]) == "jitter") {
    const unsigned seed = argc > 2 ? unsigned(std::atoi(argv[2])) : 1;
    std::vector<double> offsets;
    if (argc > 3 && std::string(argv[3]) != "test") {
      const std::string list = argv[3];
      for (size_t at = 0; at <= list.size() && offsets.size() < 8;) {
        const size_t comma = list.find(',', at);
        offsets.push_back(std::atof(list.substr(at, comma - at).c_str()));
        if (comma == std::string::npos) break;
        at = comma + 1;
      }
    }
    const long settle = argc > 5 ? std::atol(argv[4]) : 2000, measure = argc > 5 ? std::atol(argv[5]) : 8000;
    return run_jitter(seed, offsets, settle, measure);
  }
  if (argc >= 4 && std::string(argv[1]) == "pull")
    return run_pull(std::atoi(argv[2]) == 3, std::atof(argv[3]), argc > 4 ? unsigned(std::atoi(argv[4])) : 1);
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s PERIODS DYNAMIC [WINDOWS] [SEED] [TRACE_CHANNEL]\n"
                 "       %s pull ORDER CODE_ERROR [SEED]\n       %s realign PERIODS [SEED]\n       %s recovery [SEED]\n"
                 "       %s jitter [SEED [test|OFFSET_HZ[,OFFSET_HZ...] [SETTLE_MS MEASURE_MS]]]\n",
                 argv[0], argv[0], argv[0], argv[0], argv[0]);
    return 2;
  }
  const int periods = std::atoi(argv[1]);
  const bool dynamic = std::atoi(argv[2]) != 0;
  const int windows = argc > 3 ? std::atoi(argv[3]) : 8;
  const unsigned seed = argc > 4 ? unsigned(std::atoi(argv[4])) : 1;
  const int trace = argc > 5 ? std::atoi(argv[5]) : -1;
  const int cases = 5;

  const int fe = mgb_fe_create(kFs, seed);
  double power = 0.0;
  std::vector<Case> result(cases);
  // Study setting: SWEEP_CN0_SHIFT_DB moves every satellite's C/N0 in the front end, while the
  // cases and their bounds keep their nominal C/N0.
  const double shift_db = std::getenv("SWEEP_CN0_SHIFT_DB") ? std::atof(std::getenv("SWEEP_CN0_SHIFT_DB")) : 0.0;
  for (int k = 0; k < cases; ++k) {
    result[k].cn0 = 30.0 + 5.0 * k;
    power += std::pow(10.0, result[k].cn0 / 10.0);
    mgb_fe_sat_ca(fe, k, kPrns[k]);
    mgb_fe_sat_signal(fe, k, result[k].cn0 + shift_db, kChipRate, 41.3 + 123.9 * k + 20460.0, 0.1 * k, 1, 20460);
    mgb_fe_sat_dynamics(fe, k, kDopplers[(k + periods) % 8], dynamic ? ((k % 2) ? -6.0 : 6.0) : 0.0, 0.0, -1);
  }

  mgb::Model model;
  model.set_option(mgb::kOptLoopEngine, 1);
  model.set_option(mgb::kOptLoopStaleEvent, 0);
  model.set_signal(0, ca_signal());
  uint32_t words[8];
  profile(sweep_design(periods, dynamic), words);
  model.set_profile(0, words);

  // commits at block 4 on the satellites' bit edges, within a hertz and 0.03 chip
  const uint64_t target = 4;
  for (int k = 0; k < cases; ++k) {
    const Truth t = truth(fe, k, long(512 * target));
    mgb::Commit c;
    c.channel = k;
    c.start = true;
    c.target = target;
    c.cfg.signal = 0;
    c.cfg.int_periods = periods;
    const int taps[5] = {128, 64, 0, -64, -128};
    for (int j = 0; j < 5; ++j) c.cfg.tap_offset[j] = taps[j];
    c.cfg.lfsr1_init = 0x3ff;
    c.cfg.lfsr2_init = uint32_t(mgb_fe_ca_g2_init(kPrns[k]));
    c.cfg.loop_profile = 0;
    c.cfg.loop_mode = 1;
    double p = t.code_phase + 0.03;
    if (p >= 1023.0) p -= 1023.0;
    c.track.code_index = uint32_t(std::floor(p));
    c.track.code_frac = uint32_t((p - std::floor(p)) * 4294967296.0);
    c.track.code_rate = uint32_t(t.code_rate / kFs * 4294967296.0 + 0.5);
    c.track.carrier_rate = uint32_t(int32_t(std::lround((t.doppler + 1.0) / kFs * 4294967296.0)));
    const double phase = t.carrier_phase + 0.02;
    c.track.carrier_phase = uint64_t((phase - std::floor(phase)) * 4294967296.0);
    const long next_epoch = long(std::ceil(t.chips / 1023.0));
    int count = 1;
    while ((next_epoch + count - 1) % periods != 0) ++count;
    c.track.int_count = count;
    const mgb::LfsrState st = model.lfsr_behind(0, c.cfg.lfsr1_init, c.cfg.lfsr2_init, c.track.code_index);
    c.track.lfsr1_state = st.state1;
    c.track.lfsr2_state = st.state2;
    c.track.lfsr1_count = st.count1;
    c.track.lfsr2_count = st.count2;
    if (model.commit(c) != mgb::kCommitOk) {
      std::printf("FAIL commit of channel %d refused\n", k);
      return 1;
    }
  }
  model.epoch_schedule(true, 512 * (target + 4) + 117, 4096);

  const long settle_ms = 200;
  const long window_ms = long(periods) << (kWindow + mgb::window_extension(periods));
  const long run_ms = settle_ms + 600 + window_ms * (windows + 1);
  const uint64_t blocks = uint64_t(run_ms) * 4 + 16;
  const uint64_t from = 512 * (target + 4 * settle_ms);
  for (uint64_t b = 0; b < blocks; ++b) {
    for (int w = 0; w < 64; ++w) {
      uint64_t word = 0;
      for (int lane = 0; lane < 8; ++lane) {
        const int s = mgb_fe_next(fe);
        mgb_fe_accept(fe);
        // the front end gives I in the high nibble, a sample word holds it in the low one
        word |= uint64_t(((s >> 4) & 0xf) | ((s & 0xf) << 4)) << (8 * lane);
      }
      model.put_word(b * 64 + w, word);
    }
    model.block(mgb::kBlockReady, b);
    mgb::Record r;
    while (model.pop(mgb::kRingDump, r)) {
    }
    while (model.pop(mgb::kRingEvent, r)) {
    }
    while (model.pop(mgb::kRingMeas, r)) {
      const int c = int((r.beat[0] >> 8) & 63);
      if (c >= cases) continue;
      Case &e = result[c];
      if (trace == c && r.beat[1] % (4096 * 10) < 4096) {
        const Truth t = truth(fe, c, long(r.beat[1]));
        double ph = t.carrier_phase - double(uint32_t(r.beat[2])) / 4294967296.0;
        ph -= 0.5 * std::floor(2.0 * ph + 0.5);
        const double f = double(int32_t(uint32_t(r.beat[3]))) / 4294967296.0 * kFs - t.doppler;
        std::printf("TRACE n=%llu ms=%.0f dfreq=%.2f phase=%.3f cn0=%.2f pll=%d sync=%d pos=%d edge=%d\n",
                    (unsigned long long)r.beat[1], r.beat[1] / 2048.0, f, ph, double(r.beat[6] & 0xffff) / 256.0,
                    int(r.beat[6] >> 16 & 1), int(r.beat[6] >> 18 & 1), int(r.beat[6] >> 32 & 31),
                    int(r.beat[6] >> 40 & 31));
      }
      const double v = double(r.beat[6] & 0xffff) / 256.0;
      // before bit sync with N > 1 a window holds the one-period integrations of the edge search
      const bool search = periods > 1 && !((r.beat[6] >> 18) & 1);
      if (r.beat[1] >= from && v != e.last) {
        e.estimates.push_back(v);
        e.search.push_back(search);
      }
      e.last = v;
      if (r.beat[1] < from) continue;
      const Truth t = truth(fe, c, long(r.beat[1]));
      double tau = t.code_phase - (double((r.beat[4] >> 32) & 0xffffff) + double(uint32_t(r.beat[4])) / 4294967296.0);
      if (tau > 511.5) tau -= 1023.0;
      if (tau < -511.5) tau += 1023.0;
      e.loss += 20.0 * std::log10(1.0 - std::fabs(tau));
      e.square += tau * tau;
      ++e.samples;
    }
  }
  const std::string warnings = model.take_warnings();
  if (!warnings.empty()) std::printf("model warnings:\n%s", warnings.c_str());

  // the prompt's C/N0: carrier table 0.39 dB, quantization 0.050 dB, the other
  // satellites' power as noise and the code offset of the prompt
  const int row = periods == 1 ? 0 : periods == 2 ? 1 : periods == 4 ? 2 : periods == 5 ? 3 : periods == 10 ? 4 : 5;
  int failures = 0;
  for (int k = 0; k < cases; ++k) {
    Case &e = result[k];
    const int n = int(e.estimates.size());
    const double offset_loss = e.samples ? e.loss / e.samples : 0.0;
    const double prompt = e.cn0 - 0.39 - 0.050 -
                          10.0 * std::log10(1.0 + (power - std::pow(10.0, e.cn0 / 10.0)) / kFs) + offset_loss;
    double mean = 0.0, spread = 0.0, variance = 0.0;
    for (double v : e.estimates) mean += v - prompt;
    if (n) mean /= n;
    for (double v : e.estimates) spread += (v - prompt - mean) * (v - prompt - mean);
    if (n > 1) spread = std::sqrt(spread / (n - 1));
    int outside = 0, searched = 0;
    for (int j = 0; j < n; ++j) {
      const bool search = e.search[j];
      const double bias = search ? kSearchBias[row][k] : kBias[row][k];
      const double sigma = search ? kSearchSpread[row][k] : kSpread[row][k];
      // the specification's single-window range, wider below at 30 dB-Hz
      const double below = k == 0 ? 6.5 : 4.5;
      const double error = e.estimates[j] - prompt - bias;
      outside += error < -below * sigma || error > 5.0 * sigma;
      variance += sigma * sigma;
      searched += search;
    }
    // three standard errors of the mean of windows with the specified spreads
    const double limit = (k == 0 ? 0.6 : 0.3) + 3.0 * std::sqrt(variance) / double(n ? n : 1);
    const bool ok = n > 0 && std::fabs(mean) <= limit && outside == 0;
    failures += !ok;
    std::printf("CN0 periods=%d dynamic=%d cn0=%.1f prompt=%.2f windows=%d search=%d bias=%+.2f spread=%.2f "
                "limit=%.2f outside=%d code_rms=%.4f %s\n",
                periods, dynamic, e.cn0, prompt, n, searched, mean, spread, limit, outside,
                e.samples ? std::sqrt(e.square / e.samples) : 0.0, ok ? "ok" : "FAIL");
    if (!ok) {
      std::printf("  windows:");
      for (double v : e.estimates) std::printf(" %.2f", v);
      std::printf("\n");
    }
  }
  std::printf("%d passed, %d failed\n", cases - failures, failures);
  return failures ? 1 : 0;
}
