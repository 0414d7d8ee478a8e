// Front-end signal model behind DPI-C

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <vector>

#include "svdpi.h"

namespace {

constexpr int kMaxSatellites = 12;
constexpr int64_t kRecordDepth = 65536;
constexpr double kTwoPi = 6.283185307179586476925;

// GPS C/A G2 phase taps per PRN 1..32, from the code phase assignments table
// of the GPS interface specification (Navstar GPS Space Segment/Navigation
// User Interfaces)
constexpr int kCaTaps[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
    {3, 10}, {2, 3}, {3, 4}, {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10},
    {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9}, {1, 3}, {4, 6},
    {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};
constexpr uint32_t kG1Taps = 0x204;  // 1 + x^3 + x^10
constexpr uint32_t kG2Taps = 0x3a6;  // 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10
constexpr int kCaLength = 1023;

uint64_t splitmix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

int parity(uint32_t x) { return __builtin_parity(x); }

// Fibonacci step: stage i is bit i-1, the output is the last stage, and the
// feedback (XOR of the tapped stages) enters stage 1.
int lfsr_step(uint32_t &state, int length, uint32_t taps) {
  const uint32_t mask = length >= 32 ? 0xffffffffu : ((1u << length) - 1u);
  const int out = (state >> (length - 1)) & 1;
  state = ((state << 1) | parity(state & taps)) & mask;
  return out;
}

struct Segment {
  int64_t start;  // absolute sample number
  double chips;   // unwrapped code phase at start
  double phase;   // carrier phase at start, cycles
  double doppler;
  double rate;
  double jerk;
};

struct Satellite {
  bool enabled = false;
  std::vector<uint8_t> code;
  double cn0_dbhz = 45.0;
  double chip_rate = 1.023e6;
  bool data_on = true;
  int64_t chips_per_bit = 20460;
  int boc_halves = 0;
  bool boc_cosine = false;
  double amplitude = 0.0;
  std::vector<Segment> segments;
};

struct Model {
  double sample_rate;
  double ppm = 0.0;
  double if_hz = 0.0;
  double carrier_hz = 1575.42e6;
  double sigma = 6.0;
  double gain = 1.0;
  bool noise_on = true;
  bool pattern = false;
  uint64_t pattern_seed = 0;
  uint64_t seed;
  uint64_t rng[4];
  Satellite sats[kMaxSatellites];

  int64_t next_abs = 0;     // next sample to generate
  int64_t last_abs = -1;    // last generated, not yet accepted
  int last_packed = 0;
  int64_t count = 0;        // samples accepted in this count epoch
  int64_t base = 0;         // absolute number of index 0
  bool base_pending = true;
  bool order_error = false;
  std::vector<uint8_t> record = std::vector<uint8_t>(kRecordDepth);

  double true_rate() const { return sample_rate * (1.0 + ppm * 1e-6); }
};

std::vector<std::unique_ptr<Model>> models;

Model *get(int handle) {
  if (handle < 0 || handle >= static_cast<int>(models.size())) {
    std::fprintf(stderr, "mgb_fe_model: bad handle %d\n", handle);
    return nullptr;
  }
  return models[handle].get();
}

Satellite *get_sat(int handle, int sat) {
  Model *m = get(handle);
  if (m == nullptr || sat < 0 || sat >= kMaxSatellites) return nullptr;
  return &m->sats[sat];
}

// xoshiro256** for the noise
uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
uint64_t next_random(Model &m) {
  const uint64_t result = rotl(m.rng[1] * 5, 7) * 9;
  const uint64_t t = m.rng[1] << 17;
  m.rng[2] ^= m.rng[0];
  m.rng[3] ^= m.rng[1];
  m.rng[1] ^= m.rng[2];
  m.rng[0] ^= m.rng[3];
  m.rng[2] ^= t;
  m.rng[3] = rotl(m.rng[3], 45);
  return result;
}
double uniform_open(Model &m) { return ((next_random(m) >> 11) + 0.5) * 0x1.0p-53; }

struct State {
  double chips, phase, doppler, code_rate;
};

// Truth at an absolute sample, with dynamics in true time
State evaluate(const Model &m, const Satellite &s, int64_t abs) {
  auto seg = s.segments.rbegin();
  while (seg + 1 != s.segments.rend() && seg->start > abs) ++seg;
  const double eps = m.ppm * 1e-6;
  const double t = static_cast<double>(abs - seg->start) / m.true_rate();
  const double doppler = seg->doppler + seg->rate * t + seg->jerk * t * t / 2.0;
  const double integral = seg->doppler * t + seg->rate * t * t / 2.0 + seg->jerk * t * t * t / 6.0;
  State st;
  st.phase = seg->phase + (m.if_hz - eps * (m.carrier_hz - m.if_hz)) * t + integral;
  st.chips = seg->chips + s.chip_rate * (t + integral / m.carrier_hz);
  st.doppler = (m.if_hz + doppler - eps * (m.carrier_hz - m.if_hz)) / (1.0 + eps) - m.if_hz;
  st.code_rate = s.chip_rate * (1.0 + doppler / m.carrier_hz) / (1.0 + eps);
  return st;
}

int data_bit(const Model &m, int sat, const Satellite &s, double chips) {
  if (!s.data_on) return 0;
  const int64_t bit = static_cast<int64_t>(std::floor(chips / static_cast<double>(s.chips_per_bit)));
  return splitmix(m.seed * 0x100000001b3ull + static_cast<uint64_t>(sat) * 0x51ed27ull +
                  static_cast<uint64_t>(bit) * 0x2545f4914f6cdd1dull) & 1;
}

double amplitude(const Model &m, const Satellite &s) {
  return m.sigma * std::sqrt(2.0 * std::pow(10.0, s.cn0_dbhz / 10.0) / m.sample_rate);
}

void refresh_amplitudes(Model &m) {
  for (Satellite &s : m.sats) s.amplitude = amplitude(m, s);
}

int quantize(double x) {
  const double code = std::floor(x / 2.0);
  return code < -8.0 ? -8 : code > 7.0 ? 7 : static_cast<int>(code);
}

int generate(Model &m, int64_t abs) {
  if (m.pattern) {
    const uint64_t r = splitmix(m.pattern_seed ^ (static_cast<uint64_t>(abs) * 0x9e3779b97f4a7c15ull));
    return static_cast<int>(r & 0xff);
  }
  double re = 0.0, im = 0.0;
  for (int k = 0; k < kMaxSatellites; ++k) {
    const Satellite &s = m.sats[k];
    if (!s.enabled || s.code.empty() || s.segments.empty()) continue;
    const State st = evaluate(m, s, abs);
    const int64_t length = static_cast<int64_t>(s.code.size());
    const double whole = std::floor(st.chips);
    int64_t chip = static_cast<int64_t>(whole) % length;
    if (chip < 0) chip += length;
    double sign = s.code[chip] ? -1.0 : 1.0;
    if (s.boc_halves > 0) {
      const double half = std::floor((st.chips - whole) * s.boc_halves + (s.boc_cosine ? 0.5 : 0.0));
      if (static_cast<int64_t>(half) & 1) sign = -sign;
    }
    if (data_bit(m, k, s, st.chips)) sign = -sign;
    const double angle = kTwoPi * (st.phase - std::floor(st.phase));
    const double a = s.amplitude * sign;
    re += a * std::cos(angle);
    im += a * std::sin(angle);
  }
  if (m.noise_on) {
    const double radius = m.sigma * std::sqrt(-2.0 * std::log(uniform_open(m)));
    const double angle = kTwoPi * uniform_open(m);
    re += radius * std::cos(angle);
    im += radius * std::sin(angle);
  }
  return ((quantize(m.gain * re) & 0xf) << 4) | (quantize(m.gain * im) & 0xf);
}

std::vector<uint8_t> lfsr_code(int length1, uint32_t taps1, uint32_t init1, int reload1, int length2,
                               uint32_t taps2, uint32_t init2, int reload2, int code_length) {
  std::vector<uint8_t> code(code_length);
  uint32_t s1 = init1, s2 = init2;
  int n1 = 0, n2 = 0;
  for (int i = 0; i < code_length; ++i) {
    int chip = lfsr_step(s1, length1, taps1);
    if (reload1 > 0 && ++n1 == reload1) s1 = init1, n1 = 0;
    if (length2 > 0) {
      chip ^= lfsr_step(s2, length2, taps2);
      if (reload2 > 0 && ++n2 == reload2) s2 = init2, n2 = 0;
    }
    code[i] = static_cast<uint8_t>(chip);
  }
  return code;
}

int64_t to_abs(const Model &m, int64_t index) { return (m.base_pending ? m.next_abs : m.base) + index; }

bool lfsr_ok(int length, int reload) { return length >= 2 && length <= 32 && reload >= 0; }

}  // namespace

extern "C" {

// Setup
int mgb_fe_create(double sample_rate_hz, unsigned seed) {
  auto m = std::make_unique<Model>();
  m->sample_rate = sample_rate_hz;
  m->seed = seed;
  uint64_t x = seed;
  for (auto &word : m->rng) word = splitmix(x++ * 0x632be59bd9b4e019ull);
  models.push_back(std::move(m));
  return static_cast<int>(models.size()) - 1;
}

void mgb_fe_set_clock(int handle, double ppm) {
  if (Model *m = get(handle)) m->ppm = ppm;
}

void mgb_fe_set_carrier(int handle, double carrier_hz, double if_hz) {
  if (Model *m = get(handle)) m->carrier_hz = carrier_hz, m->if_hz = if_hz;
}

void mgb_fe_set_levels(int handle, double noise_sigma, double gain, int noise_on) {
  if (Model *m = get(handle)) {
    m->sigma = noise_sigma;
    m->gain = gain;
    m->noise_on = noise_on != 0;
    refresh_amplitudes(*m);
  }
}

void mgb_fe_set_pattern(int handle, int on, unsigned seed) {
  if (Model *m = get(handle)) m->pattern = on != 0, m->pattern_seed = splitmix(seed);
}

// Codes
int mgb_fe_ca_g2_init(int prn) {
  if (prn < 1 || prn > 32) return -1;
  uint32_t g2 = 0x3ff, init = 0;
  for (int k = 0; k < 10; ++k) {
    const int out = ((g2 >> (kCaTaps[prn - 1][0] - 1)) ^ (g2 >> (kCaTaps[prn - 1][1] - 1))) & 1;
    init |= static_cast<uint32_t>(out) << (9 - k);
    lfsr_step(g2, 10, kG2Taps);
  }
  return static_cast<int>(init);
}

int mgb_fe_sat_ca(int handle, int sat, int prn) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || prn < 1 || prn > 32) return -1;
  s->code.assign(kCaLength, 0);
  uint32_t g1 = 0x3ff, g2 = 0x3ff;
  for (int i = 0; i < kCaLength; ++i) {
    const int g2i = ((g2 >> (kCaTaps[prn - 1][0] - 1)) ^ (g2 >> (kCaTaps[prn - 1][1] - 1))) & 1;
    s->code[i] = static_cast<uint8_t>(lfsr_step(g1, 10, kG1Taps) ^ g2i);
    lfsr_step(g2, 10, kG2Taps);
  }
  return 0;
}

int mgb_fe_sat_ca_init(int handle, int sat, int g2_init) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr) return -1;
  s->code = lfsr_code(10, kG1Taps, 0x3ff, 0, 10, kG2Taps, static_cast<uint32_t>(g2_init) & 0x3ff, 0, kCaLength);
  return 0;
}

int mgb_fe_sat_lfsr(int handle, int sat, int length1, unsigned taps1, unsigned init1, int reload1, int length2,
                    unsigned taps2, unsigned init2, int reload2, int code_length) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || !lfsr_ok(length1, reload1) || (length2 != 0 && !lfsr_ok(length2, reload2)) ||
      code_length < 1 || code_length > (1 << 24))
    return -1;
  s->code = lfsr_code(length1, taps1, init1, reload1, length2, taps2, init2, reload2, code_length);
  return 0;
}

int mgb_fe_sat_memory(int handle, int sat, int code_length) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || code_length < 1 || code_length > (1 << 24)) return -1;
  s->code.assign(code_length, 0);
  return 0;
}

int mgb_fe_sat_memory_word(int handle, int sat, int word, unsigned bits) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || word < 0 || static_cast<size_t>(word) * 32 >= s->code.size()) return -1;
  for (size_t k = 0; k < 32 && word * 32 + k < s->code.size(); ++k) s->code[word * 32 + k] = (bits >> k) & 1;
  return 0;
}

int mgb_fe_sat_boc(int handle, int sat, int halves, int cosine) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || halves < 0) return -1;
  s->boc_halves = halves;
  s->boc_cosine = cosine != 0;
  return 0;
}

int mgb_fe_code_bit(int handle, int sat, int chip) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || chip < 0 || static_cast<size_t>(chip) >= s->code.size()) return -1;
  return s->code[chip];
}

int mgb_fe_code_length(int handle, int sat) {
  Satellite *s = get_sat(handle, sat);
  return s == nullptr ? -1 : static_cast<int>(s->code.size());
}

// Signal and dynamics
int mgb_fe_sat_signal(int handle, int sat, double cn0_dbhz, double chip_rate_hz, double code_phase_chips,
                      double carrier_phase_cycles, int data_on, int chips_per_bit) {
  Model *m = get(handle);
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || chips_per_bit < 1) return -1;
  s->cn0_dbhz = cn0_dbhz;
  s->chip_rate = chip_rate_hz;
  s->data_on = data_on != 0;
  s->chips_per_bit = chips_per_bit;
  const Segment old = s->segments.empty() ? Segment{} : s->segments.back();
  s->segments.assign(1, Segment{m->next_abs, code_phase_chips, carrier_phase_cycles, old.doppler, old.rate, old.jerk});
  s->enabled = true;
  refresh_amplitudes(*m);
  return 0;
}

int mgb_fe_sat_power(int handle, int sat, double cn0_dbhz) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr) return -1;
  s->cn0_dbhz = cn0_dbhz;
  refresh_amplitudes(*get(handle));
  return 0;
}

int mgb_fe_sat_dynamics(int handle, int sat, double doppler_hz, double rate_hz_s, double jerk_hz_s2,
                        long long at_index) {
  Model *m = get(handle);
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || s->segments.empty()) return -1;
  const int64_t abs = at_index < 0 ? m->next_abs : to_abs(*m, at_index);
  if (abs < m->next_abs || abs < s->segments.back().start) return -1;
  const State st = evaluate(*m, *s, abs);
  if (abs == s->segments.back().start) s->segments.pop_back();
  s->segments.push_back(Segment{abs, st.chips, st.phase, doppler_hz, rate_hz_s, jerk_hz_s2});
  return 0;
}

int mgb_fe_sat_enable(int handle, int sat, int on) {
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr) return -1;
  s->enabled = on != 0;
  return 0;
}

double mgb_fe_sat_amplitude(int handle, int sat) {
  Model *m = get(handle);
  Satellite *s = get_sat(handle, sat);
  return s == nullptr ? 0.0 : amplitude(*m, *s);
}

// Sample stream
int mgb_fe_next(int handle) {
  Model *m = get(handle);
  if (m == nullptr) return 0;
  m->last_abs = m->next_abs++;
  m->last_packed = generate(*m, m->last_abs);
  return m->last_packed;
}

void mgb_fe_accept(int handle) {
  Model *m = get(handle);
  if (m == nullptr || m->last_abs < 0) return;
  if (m->base_pending) {
    m->base = m->last_abs;
    m->base_pending = false;
  } else if (m->last_abs != m->base + m->count && !m->order_error) {
    std::fprintf(stderr, "mgb_fe_model: sample %lld generated but never accepted, truth is off\n",
                 static_cast<long long>(m->base + m->count));
    m->order_error = true;
  }
  m->record[m->count % kRecordDepth] = static_cast<uint8_t>(m->last_packed);
  ++m->count;
  m->last_abs = -1;
}

void mgb_fe_restart(int handle) {
  if (Model *m = get(handle)) m->count = 0, m->base_pending = true, m->last_abs = -1;
}

long long mgb_fe_count(int handle) {
  Model *m = get(handle);
  return m == nullptr ? 0 : m->count;
}

int mgb_fe_get_sample(int handle, long long index) {
  Model *m = get(handle);
  if (m == nullptr || index < 0 || index >= m->count || index < m->count - kRecordDepth) return -1;
  return m->record[index % kRecordDepth];
}

int mgb_fe_truth(int handle, int sat, long long index, double *code_phase, double *code_chips,
                 double *carrier_phase, double *doppler_hz, double *code_rate_hz, int *data) {
  Model *m = get(handle);
  Satellite *s = get_sat(handle, sat);
  if (s == nullptr || s->code.empty() || s->segments.empty()) return -1;
  const State st = evaluate(*m, *s, to_abs(*m, index));
  const double length = static_cast<double>(s->code.size());
  *code_phase = st.chips - length * std::floor(st.chips / length);
  *code_chips = st.chips;
  *carrier_phase = st.phase;
  *doppler_hz = st.doppler;
  *code_rate_hz = st.code_rate;
  *data = data_bit(*m, sat, *s, st.chips);
  return m->order_error ? -1 : 0;
}
}
