// Reference model of the loop engine

#include "mgb_model_loop.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace mgb {

namespace {

int64_t wrap_signed(int64_t value, int width) {
  const int shift = 64 - width;
  return int64_t(uint64_t(value) << shift) >> shift;
}

int leading_one(uint64_t d) { return 63 - __builtin_clzll(d); }

// d normalized to Q1.16, the leading one at bit 16
uint32_t mantissa_of(uint64_t d, int position) {
  if (position >= 16) return uint32_t(d >> (position - 16));
  return uint32_t(d << (16 - position));
}

}  // namespace

// ---------------------------------------------------------------- arithmetic units

double digamma(double x) {
  // recurrence up to 10, then the asymptotic series
  double result = 0.0;
  while (x < 10.0) {
    result -= 1.0 / x;
    x += 1.0;
  }
  const double inv = 1.0 / x;
  const double inv2 = inv * inv;
  return result + std::log(x) - 0.5 * inv -
         inv2 * (1.0 / 12.0 - inv2 * (1.0 / 120.0 - inv2 * (1.0 / 252.0 - inv2 / 240.0)));
}

int cordic_constant(int i) {
  return int(std::lround(65536.0 * std::atan(std::ldexp(1.0, -i)) / (2.0 * M_PI)));
}

CordicResult cordic(int64_t x_in, int64_t y_in, bool four_quadrant) {
  int64_t x = wrap_signed(x_in, 24);
  int64_t y = wrap_signed(y_in, 24);
  uint32_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = four_quadrant ? 0x8000u : 0u;
  }
  for (int i = 0; i < 16; ++i) {
    const int64_t xs = x >> i;
    const int64_t ys = y >> i;
    if (y >= 0) {
      x = wrap_signed(x + ys, 27);
      y = wrap_signed(y - xs, 27);
      z = (z + uint32_t(cordic_constant(i))) & 0xffffu;
    } else {
      x = wrap_signed(x - ys, 27);
      y = wrap_signed(y + xs, 27);
      z = (z - uint32_t(cordic_constant(i))) & 0xffffu;
    }
  }
  CordicResult r;
  r.angle = int(int16_t(uint16_t(z)));
  r.magnitude = x;
  return r;
}

int64_t mac(int64_t a, int64_t b, int64_t c, int shift) {
  const __int128 product = (__int128)wrap_signed(a, 25) * wrap_signed(b, 25);
  __int128 t = product;
  if (shift > 0) {
    const __int128 half = (__int128)1 << (shift - 1);
    const __int128 sum = product + half;
    // floor division by 2^shift
    t = sum >> shift;
  }
  return int64_t(uint64_t(c) + uint64_t(int64_t(t)));
}

int recip_table(int k) {
  // round(2^15 / (1 + (k + 1/2) / 64)) = round(2^22 / (129 + 2k)), never a tie
  const int64_t den = 129 + 2 * int64_t(k);
  return int(((int64_t(1) << 23) + den) / (2 * den));
}

RecipResult recip_seed(uint64_t d) {
  RecipResult r;
  d &= (uint64_t(1) << 48) - 1;
  if (d == 0) {
    r.zero = true;
    r.position = 0;
    r.mantissa = 1u << 16;
    r.seed = uint32_t(recip_table(0));
    return r;
  }
  r.zero = false;
  r.position = leading_one(d);
  r.mantissa = mantissa_of(d, r.position);
  r.seed = uint32_t(recip_table(int((r.mantissa >> 10) & 63)));
  return r;
}

int64_t recip_newton(uint32_t mantissa, uint32_t seed) {
  const int64_t e = mac(int64_t(mantissa), -int64_t(seed), int64_t(1) << 24, 8);
  return mac(int64_t(seed), e, 0, 15);
}

int window_bias(int v) {
  int bias = 0;
  if (v > 0 && v < kWindowShifts) {
    const double updates = double(1 << v);
    bias = int(std::lround(2560.0 / std::log(10.0) * (std::log(updates / 2.0) - digamma((updates - 1.0) / 2.0))));
  }
  return bias;
}

int length_offset(int n) {
  int offset = 0;
  if (n >= 1 && n <= kLengthOffsets) offset = int(std::lround(2560.0 * std::log10(double(n))));
  return offset;
}

// the largest e of 3 or less with 2^e L <= 8
int window_extension(int length) {
  int e = 3;
  while (e > 0 && (length << e) > 8) --e;
  return e;
}

// Q(rho) of the envelope estimate for a prompt signal-to-noise ratio rho, in dB
double envelope_ratio_db(double rho) {
  const double a = std::exp(-rho / 2.0);
  const double i0 = a * std::cyl_bessel_i(0.0, rho / 2.0);
  const double i1 = a * std::cyl_bessel_i(1.0, rho / 2.0);
  const double root = (1.0 + rho) * i0 + rho * i1;
  const double r = M_PI / 4.0 * root * root / (1.0 + rho);
  return 10.0 * std::log10((2.0 * r - 1.0) / (2.0 * (1.0 - r)));
}

int envelope_correction(int k) {
  static int table[kEnvelopeSteps];
  static bool made = false;
  if (!made) {
    for (int j = 0; j < kEnvelopeSteps; ++j) {
      // rho at the middle of step j, by bisection on its logarithm
      const double q = (320.0 + 32.0 * j + 16.0) / 256.0;
      double lo = std::log(1.0e-6), hi = std::log(1.0e4);
      for (int n = 0; n < 200; ++n) {
        const double mid = 0.5 * (lo + hi);
        if (envelope_ratio_db(std::exp(mid)) < q) lo = mid;
        else hi = mid;
      }
      const double rho = std::exp(0.5 * (lo + hi));
      table[j] = int(std::lround((q - 10.0 * std::log10(rho)) * 256.0));
    }
    made = true;
  }
  return k >= 0 && k < kEnvelopeSteps ? table[k] : 0;
}

int log_table(int k) { return int(std::lround(65536.0 * std::log2(1.0 + k / 64.0))); }

LogResult log_level(uint64_t v) {
  LogResult r;
  v &= (uint64_t(1) << 48) - 1;
  if (v == 0) {
    r.zero = true;
    r.level = 0;
    return r;
  }
  r.zero = false;
  const int p = leading_one(v);
  const uint32_t f = mantissa_of(v, p) - (1u << 16);
  const int k = int(f >> 10);
  const int64_t rest = f & 1023;
  const int64_t diff = log_table(k + 1) - log_table(k);
  const int64_t y = log_table(k) + ((diff * rest + 512) >> 10);
  const int64_t x = int64_t(p) * 65536 + y;
  const int64_t big_k = 789132;
  r.level = int((x * big_k + (int64_t(1) << 25)) >> 26);
  return r;
}

// ---------------------------------------------------------------- engine

Loop::Loop() {
  for (auto &p : profiles_)
    for (auto &w : p) w = 0;
  reset();
}

void Loop::reset() {
  for (auto &s : state_) s = LoopState();
  warnings_.clear();
}

void Loop::set_profile(int profile, const uint32_t words[kProfileWords]) {
  for (int w = 0; w < kProfileWords; ++w) profiles_[profile & 7][w] = words[w];
}

void Loop::warn(const std::string &text) {
  warnings_ += text;
  warnings_ += '\n';
}

std::string Loop::take_warnings() {
  std::string text;
  text.swap(warnings_);
  return text;
}

LoopProfile decode_profile(const uint32_t w[kProfileWords]) {
  LoopProfile p;
  auto mant = [](uint32_t g) { return int(g & 0x3ff); };
  auto shift = [](uint32_t g) { return int((g >> 10) & 0x3f); };
  p.k1m = mant(w[0]);
  p.k1s = shift(w[0]);
  p.k2m = mant(w[0] >> 16);
  p.k2s = shift(w[0] >> 16);
  p.k3m = mant(w[1]);
  p.k3s = shift(w[1]);
  p.kfm = mant(w[1] >> 16);
  p.kfs = shift(w[1] >> 16);
  p.c1m = mant(w[2]);
  p.c1s = shift(w[2]);
  p.c2m = mant(w[2] >> 16);
  p.c2s = shift(w[2] >> 16);
  p.am = int64_t(w[3] & 0xffffff);
  p.as = int((w[3] >> 24) & 0x3f);
  p.tap_shift = int(w[4] & 7);
  p.bit_period = int((w[4] >> 3) & 31);
  p.sync_threshold = int((w[4] >> 8) & 15);
  p.cn0_window = int((w[4] >> 12) & 7);
  p.lock_shift = int((w[4] >> 15) & 7);
  p.lock_fraction = int((w[4] >> 18) & 63);
  p.fll_wide = ((w[4] >> 24) & 1) != 0;
  p.fll_gate = ((w[4] >> 25) & 1) != 0;
  p.fll_window = int((w[4] >> 26) & 7);
  p.cn0_extend = ((w[4] >> 29) & 1) != 0;
  p.t_offset = int(int16_t(uint16_t(w[5] & 0xffff)));
  p.cn0_threshold = int((w[5] >> 16) & 0xff);
  p.cn0_hysteresis = int((w[5] >> 24) & 15);
  return p;
}

namespace {

int32_t clamp_operand(int64_t x) {
  const int64_t limit = (int64_t(1) << 22) - 1;
  return int32_t(x > limit ? limit : x < -limit ? -limit : x);
}

int32_t operand(uint64_t beat_half, int shift) {
  return clamp_operand(int64_t(int32_t(uint32_t(beat_half))) >> shift);
}

int bit_length(uint64_t v) { return v == 0 ? 0 : 64 - __builtin_clzll(v); }

// one's complement of a negative value, so that -2^n needs no more bits than 2^n - 1
int64_t magnitude_bits(int64_t v) { return v < 0 ? -1 - v : v; }

int32_t wrap32(int64_t v) { return int32_t(uint32_t(uint64_t(v))); }

// extra shift of the integrator gains on a short integration, floor(log2(floor(3 N / 2)))
int short_gain_shift(int n_periods) {
  const int v = (3 * n_periods) / 2;
  return v <= 1 ? 0 : bit_length(uint64_t(v)) - 1;
}

// log2 of the FLL window from the profile field: 1 acts as 2 and 5 to 7 as 4
int fll_window_log(int field) { return field == 1 ? 2 : std::min(field, 4); }

// whether N divides Nb, the condition of bit synchronization with N <= Nb <= 20
bool divides(int n_periods, int bit_period) { return n_periods >= 1 && bit_period % n_periods == 0; }

// a gain field applied to a discriminator, MAC(g.m, e << 8, g.s, c)
int64_t gain(int m, int s, int e, int64_t c) { return mac(m, int64_t(e) * 256, c, s); }

}  // namespace

LoopOutput Loop::process(const LoopItem &item) {
  LoopOutput out;
  const int channel = int((item.beat[0] >> 8) & 63);
  if (item.kind == kLoopItemInit) {
    init(channel, item);
    return out;
  }
  out.has_record = true;
  out.ring = item.ring;
  for (int b = 0; b < 8; ++b) out.beat[b] = item.beat[b];
  const int type = int(item.beat[0] & 0xff);
  if (type == 1) {
    out.beat[7] &= 0xffff;
    if (item.hw_loop) dump(channel, item, out);
  } else if (type == 2) {
    out.beat[6] = item.hw_loop ? status(channel) : 0;
  }
  return out;
}

void Loop::init(int channel, const LoopItem &item) {
  LoopState &s = state_[channel];
  s = LoopState();
  s.valid = true;
  s.vel = int64_t(int32_t(item.carrier_rate)) * 65536;
  s.acc = 0;
  s.base = int64_t(uint64_t(item.code_rate) << 16);
  s.fref = int32_t(item.carrier_rate);
}

void Loop::dump(int channel, const LoopItem &item, LoopOutput &out) {
  LoopState &s = state_[channel];
  if (!s.valid) warn("dump of a hardware-loop channel whose loop state was never initialized");
  const LoopProfile p = decode_profile(profiles_[item.profile & 7]);
  const int n_periods = item.int_periods & 0xff;
  const int flags = int((item.beat[0] >> 16) & 0xff);
  const bool short_path = (flags & 5) != 0;
  const int pi = int(item.beat[7] & 0xffff);
  trace_ = LoopTrace();

  // operands
  const int32_t ie = operand(item.beat[3], p.tap_shift);
  const int32_t qe = operand(item.beat[3] >> 32, p.tap_shift);
  const int32_t ip = operand(item.beat[4], p.tap_shift);
  const int32_t qp = operand(item.beat[4] >> 32, p.tap_shift);
  const int32_t il = operand(item.beat[5], p.tap_shift);
  const int32_t ql = operand(item.beat[5] >> 32, p.tap_shift);

  // continuity
  // the length of this integration against the one the last command set
  const int length = (pi - s.period_index) & 0xffff;
  const bool continuous = s.period_valid && length == s.next_length;
  const bool short_integration = continuous && length < n_periods;
  trace_.continuous = continuous;
  trace_.short_integration = short_integration;

  // discriminators
  const CordicResult prompt = cordic(ip, qp, false);
  const int ep = (ip == 0 && qp == 0) ? 0 : prompt.angle;
  const int64_t mp = prompt.magnitude;

  // cross and dot products summed over the FLL window
  const int64_t cross = mac(-int64_t(s.prompt_q), ip, mac(s.prompt_i, qp, s.fll_cross, 0), 0);
  const int64_t dot = mac(s.prompt_q, qp, mac(s.prompt_i, ip, s.fll_dot, 0), 0);
  const bool measured = s.prompt_valid && continuous;
  const int pairs = s.fll_pairs + 1;
  const int fll_window = fll_window_log(p.fll_window);
  const bool fll_end = measured && pairs >= (1 << fll_window);
  int ef = 0;
  if (fll_end && !(cross == 0 && dot == 0)) {
    const uint64_t both = uint64_t(magnitude_bits(cross) | magnitude_bits(dot));
    const int k = std::max(0, bit_length(both) - 22);
    ef = cordic(dot >> k, cross >> k, p.fll_wide).angle;
  }
  const int64_t me = cordic(ie, qe, false).magnitude;
  const int64_t ml = cordic(il, ql, false).magnitude;
  const int64_t sum = me + ml;
  const int64_t dif = me - ml;
  int d = 0;
  if (sum != 0) {
    const RecipResult r = recip_seed(uint64_t(sum));
    const int64_t en = mac(r.mantissa, -int64_t(r.seed), int64_t(1) << 24, 8);
    const int64_t q0 = mac(dif, r.seed, 0, 15);
    d = int(mac(q0, en, 0, 9 + r.position));
  }
  trace_.me = me;
  trace_.ml = ml;

  const bool bits_on = p.bit_period >= 2 && p.bit_period <= 20 && n_periods <= p.bit_period &&
                       divides(n_periods, p.bit_period);
  const int old_position = s.position;

  // bit position
  int position = 0;
  if (bits_on) {
    if (continuous) {
      position = s.position + length;
      if (position >= p.bit_period) position -= p.bit_period;
    } else {
      for (int &bin : s.bins) bin = 0;
      s.sync = false;
      s.edge = 0;
      s.data_bit = false;
      s.data_valid = false;
      s.bit_bad = false;
      s.bit_count = 0;
      s.bit_sum = 0;
    }
  }

  out.has_command = true;
  out.command.channel = channel;
  out.command.generation = int((item.beat[0] >> 24) & 0xff);

  // an invalid integration drops its pairs and keeps the window
  if (!continuous || (measured && !short_path && fll_end)) {
    s.fll_cross = 0;
    s.fll_dot = 0;
    s.fll_pairs = 0;
  } else if (short_path || !measured) {
  } else {
    s.fll_cross = wrap_signed(cross, 50);
    s.fll_dot = wrap_signed(dot, 50);
    s.fll_pairs = pairs;
  }

  if (short_path) {
    s.prompt_valid = false;
    s.lock_i = 0;
    s.lock_q = 0;
    s.lock_length = 0;
    // the C/N0 window survives an invalid dump, as the FLL window does
    if (!continuous) {
      s.first_envelope = 0;
      s.deviation_sum = 0;
      s.square_sum = 0;
      s.count = 0;
      s.single = false;
    }
    if (bits_on && s.sync) s.bit_bad = true;
  } else {
    trace_.full = true;
    trace_.ep = ep;
    trace_.ef = ef;
    trace_.d = d;

    // lock operands: the prompt, or the sum of a lock group of short integrations
    int32_t ik = ip;
    int32_t qk = qp;
    bool lock_test = true;
    if (short_integration) {
      const int32_t gi = s.lock_i + ip;
      const int32_t gq = s.lock_q + qp;
      const int gl = s.lock_length + length;
      if (gl >= n_periods) {
        ik = clamp_operand(gi);
        qk = clamp_operand(gq);
        s.lock_i = 0;
        s.lock_q = 0;
        s.lock_length = 0;
      } else {
        lock_test = false;
        s.lock_i = gi;
        s.lock_q = gq;
        s.lock_length = gl;
      }
    } else {
      s.lock_i = 0;
      s.lock_q = 0;
      s.lock_length = 0;
    }
    trace_.lock_test = lock_test;

    // lock detectors, held while a lock group fills
    const bool lock_before = s.pll_lock;
    if (lock_test) {
      const int64_t ki = mac(ik, ik, 0, 16);
      const int64_t kq = mac(qk, qk, 0, 16);
      const int64_t lp = ki + kq;
      const int64_t ld = ki - kq;
      const int32_t fp = wrap32(int64_t(s.fp) + (int64_t(wrap32(lp - s.fp)) >> p.lock_shift));
      const int32_t fd = wrap32(int64_t(s.fd) + (int64_t(wrap32(ld - s.fd)) >> p.lock_shift));
      const int64_t lk = mac(p.lock_fraction, -(int64_t(fp) >> 5), (int64_t(fd) >> 5) * 64, 0);
      s.fp = fp;
      s.fd = fd;
      s.pll_lock = lk >= 0;
    }

    // carrier and code filters
    const int64_t va = int64_t(uint64_t(s.vel) + uint64_t(s.acc));
    const int64_t fnew = gain(p.k1m, p.k1s, ep, s.vel);
    // integrator gains of a short integration act over fewer periods
    const int scale = short_integration ? short_gain_shift(n_periods) : 0;
    const int64_t t1 = gain(p.k2m, std::min(63, p.k2s + scale), ep, va);
    const int64_t acc = gain(p.k3m, std::min(63, p.k3s + 2 * scale), ep, s.acc);
    // the FLL is applied once per window, and not at all in PLL lock when gated
    if (p.kfm != 0 && p.kfs < fll_window) warn("profile FLL gain shift below the FLL window");
    const int eg = (p.fll_gate && s.pll_lock) ? 0 : ef;
    const int64_t vel = gain(p.kfm, std::max(0, p.kfs - fll_window), eg, t1);
    const int32_t f = int32_t(uint32_t(uint64_t(fnew) >> 16));
    const int64_t df = int64_t(f) - int64_t(s.fref);
    if (p.as < 8) warn("profile aiding shift below 8");
    const int64_t aid1 = mac(p.am, df & 0xff, s.base, p.as);
    const int64_t aid2 = mac(p.am, df >> 8, aid1, (p.as - 8) & 63);
    const int64_t rnew = gain(p.c1m, p.c1s, d, aid2);
    const int64_t base = gain(p.c2m, std::min(63, p.c2s + scale), d, s.base);
    const uint32_t r = uint32_t(uint64_t(rnew) >> 16);
    s.vel = vel;
    s.acc = acc;
    s.base = base;

    // C/N0 window evaluated at the first full update after it fills
    const int window_length = s.single ? 1 : n_periods;
    const int shift = p.cn0_window + (p.cn0_extend ? window_extension(window_length) : 0);
    if (s.count >= (1 << shift)) {
      const int64_t mean_deviation = s.deviation_sum >> shift;
      const int64_t mean_square = int64_t(s.square_sum >> shift);
      const int64_t mean = int64_t(s.first_envelope) + mean_deviation;
      const int64_t variance = mac(mean_deviation, -mean_deviation, mean_square, 8);
      const int64_t ps = mac(mean, mean, -variance, 8);
      const int64_t pn = mac(mean_deviation, -mean_deviation, 2 * mean_square, 7);
      // the ratio, corrected for the envelope's rise near the noise
      const int64_t q = int64_t(log_level(uint64_t(std::max<int64_t>(ps, 1))).level) -
                        log_level(uint64_t(std::max<int64_t>(pn, 1))).level;
      const int offset = s.single ? length_offset(std::min(n_periods, kLengthOffsets)) : 0;
      int64_t cn0 = 0;
      if (q >= kEnvelopeStart) {
        cn0 = q - envelope_correction(int((q - kEnvelopeStart) >> 5)) + p.t_offset + offset - window_bias(shift);
        cn0 = std::min<int64_t>(65535, std::max<int64_t>(0, cn0));
      }
      s.cn0 = int(cn0);
      s.first_envelope = 0;
      s.deviation_sum = 0;
      s.square_sum = 0;
      s.count = 0;
      s.single = false;
      if (s.cn0 >= 256 * p.cn0_threshold) {
        s.code_lock = true;
      } else if (s.cn0 < 256 * (p.cn0_threshold - p.cn0_hysteresis)) {
        s.code_lock = false;
      }
      trace_.window_closed = true;
    }

    // Windows hold continuous integrations of N periods, or of one period (which never
    // straddles a bit edge), and of N periods only once they are on the bit edges. Other
    // continuous updates pass the window by, and a discontinuity empties it.
    const bool aligned = length == 1 || !bits_on || s.sync;
    const bool countable = continuous && (length == 1 || length == n_periods) && aligned;
    if (!continuous) {
      s.first_envelope = 0;
      s.deviation_sum = 0;
      s.square_sum = 0;
      s.count = 0;
      s.single = false;
    } else if (!countable) {
      // the window keeps its updates
    } else if (s.count == 0 || s.single != (length == 1)) {
      s.first_envelope = uint32_t(mp);
      s.deviation_sum = 0;
      s.square_sum = 0;
      s.count = 1;
      s.single = length == 1;
    } else {
      const int64_t deviation = mp - int64_t(s.first_envelope);
      s.deviation_sum = wrap_signed(s.deviation_sum + deviation, 35);
      s.square_sum = uint64_t(mac(deviation, deviation, int64_t(s.square_sum), 8)) & ((uint64_t(1) << 50) - 1);
      s.count = (s.count + 1) & 0x7ff;
    }

    // bit synchronization histogram
    bool declared = false;
    const bool sync_before = s.sync;
    if (bits_on && continuous && s.prompt_valid && lock_before && !s.sync) {
      if ((s.prompt_i < 0) != (ip < 0)) {
        int &bin = s.bins[old_position];
        bin = (bin + 1) & 15;
        if (bin == p.sync_threshold) {
          bool clean = true;
          for (int j = 0; j < 20; ++j) {
            if (j != old_position && 2 * s.bins[j] > p.sync_threshold) clean = false;
          }
          for (int &b : s.bins) b = 0;
          if (clean) {
            declared = true;
            s.sync = true;
            s.edge = old_position;
            s.bit_sum = ip;
          }
        }
      }
    } else if (bits_on && s.sync) {
      s.bit_sum = wrap32(int64_t(s.bit_sum) + ip);
    }
    trace_.sync_declared = declared;
    if (declared) {
      int delta = (s.edge - position) % p.bit_period;
      if (delta < 0) delta += p.bit_period;
      if (delta == 0) delta = p.bit_period;
      out.command.align = true;
      out.command.int_count = ((delta - 1) % n_periods) + 1;
    } else if (bits_on && n_periods > 1 && s.pll_lock && !sync_before) {
      // edge search on one-period integrations
      out.command.align = true;
      out.command.int_count = 1;
      trace_.search = true;
    }

    s.prompt_i = ip;
    s.prompt_q = qp;
    s.prompt_valid = true;

    out.command.has_command = true;
    out.command.carrier_rate = uint32_t(f);
    out.command.code_rate = r;
    out.beat[7] |= (uint64_t(uint16_t(ep)) << 16) | (uint64_t(uint16_t(d)) << 32) |
                   (uint64_t(uint16_t(ef)) << 48);
  }

  // data bit at the edge
  if (bits_on && s.sync && position == s.edge) {
    s.data_bit = s.bit_sum < 0;
    s.data_valid = !s.bit_bad;
    s.bit_count = (s.bit_count + 1) & 0xff;
    s.bit_sum = 0;
    s.bit_bad = false;
    trace_.bit_done = true;
  }

  s.position = bits_on ? position : 0;
  if (!bits_on) {
    s.edge = 0;
    s.sync = false;
    s.data_bit = false;
    s.data_valid = false;
    s.bit_bad = false;
    s.bit_count = 0;
    s.bit_sum = 0;
    for (int &bin : s.bins) bin = 0;
  }
  s.period_index = pi;
  s.period_valid = true;
  s.next_length = (out.command.has_command && out.command.align) ? out.command.int_count : n_periods;

  // ACC in the scale of the next integration, short or N periods
  const int acc_shift = short_gain_shift(n_periods);
  const bool next_short = s.next_length < n_periods;
  if (short_integration && !next_short) {
    s.acc = int64_t(uint64_t(s.acc) << acc_shift);
  } else if (!short_integration && next_short) {
    s.acc = s.acc >> acc_shift;
  }
}

uint64_t Loop::status_of(const LoopState &s) {
  return uint64_t(s.cn0 & 0xffff) | (uint64_t(s.pll_lock) << 16) | (uint64_t(s.code_lock) << 17) |
         (uint64_t(s.sync) << 18) | (uint64_t(s.data_bit) << 19) | (uint64_t(s.data_valid) << 20) |
         (uint64_t(s.prompt_valid) << 21) | (uint64_t(s.bit_count & 0xff) << 24) |
         (uint64_t(s.position & 31) << 32) | (uint64_t(s.edge & 31) << 40);
}

uint64_t Loop::status(int channel) const { return status_of(state_[channel]); }

}  // namespace mgb
