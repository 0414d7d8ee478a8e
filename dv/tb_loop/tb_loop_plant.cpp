// Signal model of the loop bench: one satellite's carrier and code against the engine's NCOs

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr double kTwoPi = 2.0 * M_PI;
constexpr double kTwo32 = 4294967296.0;
constexpr int kBlock = 512;

struct Plant {
  std::mt19937_64 rng;
  std::normal_distribution<double> normal{0.0, 1.0};

  double fs = 40.96e6;             // sample rate
  double chip_rate = 1.023e6;      // nominal chips per second
  double carrier_hz = 1575.42e6;   // carrier for code Doppler
  double amplitude = 30000.0;      // prompt amplitude of one integration at zero error
  double sigma = 3845.0;           // noise per component of one integration
  int samples = 40960;             // samples per integration

  // truth: Doppler and its rate, relative to the nominal rates
  double doppler = 0.0;
  double doppler_rate = 0.0;

  // errors, replica minus signal: carrier phase in cycles, code in chips
  double phase_error = 0.0;
  double code_error = 0.0;

  // NCO rates in force and the ones waiting for their block boundary
  double nco_carrier = 0.0;        // Hz
  double nco_code = 0.0;           // chips per second
  double next_carrier = 0.0;
  double next_code = 0.0;
  int switch_blocks = -1;          // blocks until the waiting rates apply

  double data_sign = 1.0;
  int bit_period = 20;             // integrations per data bit, 0 for no data
  int bit_phase = 0;
  double time = 0.0;

  // period mode: data bits in code periods, at any offset from the integrations
  int period_samples = 0;          // 0 for integration mode
  int bit_periods = 20;
  int64_t periods_done = 0;        // code periods integrated so far
  int bit_offset = 0;              // periods_done mod bit_periods at a bit edge

  // phase wander the loops cannot follow: a sawtooth of this peak, in cycles, stepped once per
  // integration and repeating every wander_steps integrations
  double wander = 0.0;
  int wander_steps = 1;
  int wander_index = 0;
};

double triangle(double x) {
  const double a = std::fabs(x);
  return a >= 1.0 ? 0.0 : 1.0 - a;
}

}  // namespace

extern "C" {

void *plant_new(int seed) {
  Plant *p = new Plant();
  p->rng.seed(uint64_t(uint32_t(seed)) * 0x9e3779b97f4a7c15ull + 1);
  return p;
}

void plant_free(void *handle) { delete static_cast<Plant *>(handle); }

// cn0 in dB-Hz, the coherent time follows from samples and fs
void plant_config(void *handle, double fs, double cn0, double sigma, int samples, int bit_period) {
  Plant *p = static_cast<Plant *>(handle);
  p->fs = fs;
  p->sigma = sigma;
  p->samples = samples;
  const double t = samples / fs;
  p->amplitude = sigma * std::sqrt(2.0 * std::pow(10.0, cn0 / 10.0) * t);
  p->bit_period = bit_period;
  p->bit_phase = 0;
}

// signal truth and the starting errors
void plant_truth(void *handle, double doppler, double doppler_rate, double phase_error,
                 double code_error) {
  Plant *p = static_cast<Plant *>(handle);
  p->doppler = doppler;
  p->doppler_rate = doppler_rate;
  p->phase_error = phase_error;
  p->code_error = code_error;
}

double plant_rate_hz(void *handle, int carrier_rate) {
  const Plant *p = static_cast<Plant *>(handle);
  return double(int32_t(carrier_rate)) * p->fs / kTwo32;
}

int plant_carrier_word(void *handle, double hz) {
  const Plant *p = static_cast<Plant *>(handle);
  return int(int32_t(std::llround(hz / p->fs * kTwo32)));
}

int plant_code_word(void *handle, double chips_per_second) {
  const Plant *p = static_cast<Plant *>(handle);
  return int(uint32_t(std::llround(chips_per_second / p->fs * kTwo32)));
}

// signal code rate in chips per second
double plant_signal_code(void *handle) {
  const Plant *p = static_cast<Plant *>(handle);
  return p->chip_rate * (1.0 + p->doppler / p->carrier_hz);
}

// rates from a command; they apply after delay_blocks block boundaries
void plant_nco(void *handle, int carrier_rate, int code_rate, int delay_blocks) {
  Plant *p = static_cast<Plant *>(handle);
  p->next_carrier = double(int32_t(carrier_rate)) * p->fs / kTwo32;
  p->next_code = double(uint32_t(code_rate)) * p->fs / kTwo32;
  p->switch_blocks = delay_blocks;
  if (delay_blocks <= 0) {
    p->nco_carrier = p->next_carrier;
    p->nco_code = p->next_code;
    p->switch_blocks = -1;
  }
}

// data bits by code period: bit edges where periods_done mod bit_periods equals offset
void plant_periods(void *handle, int period_samples, int bit_periods, int offset) {
  Plant *p = static_cast<Plant *>(handle);
  p->period_samples = period_samples;
  p->bit_periods = bit_periods;
  p->bit_offset = offset;
  p->periods_done = 0;
}

void plant_wander(void *handle, double peak_cycles, int steps) {
  Plant *p = static_cast<Plant *>(handle);
  p->wander = peak_cycles;
  p->wander_steps = std::max(1, steps);
}

// periods since the last bit edge at the end of the last integration, 0 on an edge
int plant_edge_phase(void *handle) {
  const Plant *p = static_cast<Plant *>(handle);
  int phase = int((p->periods_done - p->bit_offset) % p->bit_periods);
  return phase < 0 ? phase + p->bit_periods : phase;
}

// data sign of the last code period integrated, 1 for a negative bit
int plant_last_bit(void *handle) { return static_cast<Plant *>(handle)->data_sign < 0.0; }

// one integration of samples_total samples; taps[2t] is I and taps[2t+1] is Q of tap t, offsets
// in chips
static void integrate(Plant *p, int samples_total, const double *offsets, int *taps, int noise) {
  const int blocks = (samples_total + kBlock - 1) / kBlock;
  const bool by_period = p->period_samples > 0;
  double sum_i[5] = {0, 0, 0, 0, 0};
  double sum_q[5] = {0, 0, 0, 0, 0};
  const double step = p->wander_steps > 1 ? double(p->wander_index) / (p->wander_steps - 1) : 0.5;
  const double wander = p->wander * (2.0 * step - 1.0);
  p->wander_index = (p->wander_index + 1) % p->wander_steps;
  int block_in_period = 0;
  for (int b = 0; b < blocks; ++b) {
    if (by_period && block_in_period == 0) {
      if (plant_edge_phase(p) == 0 && (p->rng() & 1)) p->data_sign = -p->data_sign;
    }
    if (p->switch_blocks == 0) {
      p->nco_carrier = p->next_carrier;
      p->nco_code = p->next_code;
      p->switch_blocks = -1;
    } else if (p->switch_blocks > 0) {
      --p->switch_blocks;
    }
    const int n = std::min(kBlock, samples_total - b * kBlock);
    const double dt = n / p->fs;
    const double signal_code = p->chip_rate * (1.0 + p->doppler / p->carrier_hz);
    const double df = p->nco_carrier - p->doppler;  // replica minus signal
    // mean phasor over the block
    const double start = p->phase_error;
    const double span = df * dt;
    const double mid = start + 0.5 * span + wander;
    const double loss = std::fabs(span) < 1e-12 ? 1.0 : std::sin(M_PI * span) / (M_PI * span);
    const double code_mid = p->code_error + 0.5 * (p->nco_code - signal_code) * dt;
    const double sign = by_period ? p->data_sign : 1.0;
    for (int t = 0; t < 5; ++t) {
      const double r = sign * triangle(code_mid + offsets[t]) * loss * double(n) / p->samples;
      // wipe-off by exp(-j replica): the signal phase minus the replica phase
      sum_i[t] += r * std::cos(-kTwoPi * mid);
      sum_q[t] += r * std::sin(-kTwoPi * mid);
    }
    p->phase_error = std::fmod(start + span, 1.0);
    p->code_error += (p->nco_code - signal_code) * dt;
    p->doppler += p->doppler_rate * dt;
    p->time += dt;
    if (by_period && ++block_in_period * kBlock >= p->period_samples) {
      block_in_period = 0;
      ++p->periods_done;
    }
  }
  if (!by_period && p->bit_period > 0) {
    if (p->bit_phase == 0 && (p->rng() & 1)) p->data_sign = -p->data_sign;
    p->bit_phase = (p->bit_phase + 1) % p->bit_period;
  }
  const double limit = double((1 << 27) - 1);
  const double sigma = p->sigma * std::sqrt(double(samples_total) / p->samples);
  for (int t = 0; t < 5; ++t) {
    const double sign = by_period ? 1.0 : p->data_sign;
    double vi = p->amplitude * sign * sum_i[t];
    double vq = p->amplitude * sign * sum_q[t];
    if (noise) {
      vi += sigma * p->normal(p->rng);
      vq += sigma * p->normal(p->rng);
    }
    vi = std::fmax(-limit - 1.0, std::fmin(limit, std::round(vi)));
    vq = std::fmax(-limit - 1.0, std::fmin(limit, std::round(vq)));
    taps[2 * t] = int(vi);
    taps[2 * t + 1] = int(vq);
  }
}

void plant_integrate(void *handle, const double *offsets, int *taps, int noise) {
  Plant *p = static_cast<Plant *>(handle);
  integrate(p, p->samples, offsets, taps, noise);
}

// an integration of a given number of code periods, in period mode
void plant_integrate_periods(void *handle, int periods, const double *offsets, int *taps,
                             int noise) {
  Plant *p = static_cast<Plant *>(handle);
  integrate(p, periods * p->period_samples, offsets, taps, noise);
}

void plant_errors(void *handle, double *phase_error, double *freq_error, double *code_error) {
  const Plant *p = static_cast<Plant *>(handle);
  double ph = std::fmod(p->phase_error, 1.0);
  if (ph >= 0.5) ph -= 1.0;
  if (ph < -0.5) ph += 1.0;
  *phase_error = ph;
  *freq_error = p->nco_carrier - p->doppler;
  *code_error = p->code_error;
}

// assertion failures counted by the simulator
int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// exit() skips the end of the generated main, so coverage is written here
void tb_exit(int code) {
  std::fflush(stdout);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::exit(code);
}

}  // extern "C"
