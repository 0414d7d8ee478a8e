// Reference arithmetic for tb_loop_arith, written from the loop engine
// specification's "Arithmetic units" section. The tables are rebuilt here
// from their formulas rather than read from the RTL package.

#include <cmath>
#include <cstdint>

namespace {

constexpr int kIterations = 16;
constexpr int kSegments = 64;

struct Tables {
  int angle[kIterations];
  int seed[kSegments];
  int point[kSegments + 1];
  int64_t scale;

  Tables() {
    const double pi = std::acos(-1.0);
    for (int i = 0; i < kIterations; i++) {
      angle[i] = static_cast<int>(std::llround(65536.0 * std::atan(std::ldexp(1.0, -i)) / (2 * pi)));
    }
    for (int k = 0; k < kSegments; k++) {
      seed[k] = static_cast<int>(std::llround(32768.0 / (1.0 + (k + 0.5) / kSegments)));
    }
    for (int k = 0; k <= kSegments; k++) {
      point[k] = static_cast<int>(std::llround(65536.0 * std::log2(1.0 + double(k) / kSegments)));
    }
    scale = std::llround(1024.0 * 2560.0 * std::log10(2.0));
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

// Arithmetic shift right that rounds toward minus infinity
int64_t floor_shift(int64_t value, int shift) {
  int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

// floor(value / 2^shift) on 128 bits, for the MAC
__int128 floor_shift128(__int128 value, int shift) {
  __int128 divisor = __int128(1) << shift;
  __int128 quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

int leading_one(uint64_t value) {
  int position = 0;
  while (position < 63 && (value >> (position + 1)) != 0) position++;
  return position;
}

// Mantissa with its leading one, Q1.16
int64_t mantissa_of(uint64_t value, int position) {
  if (position >= 16) return static_cast<int64_t>(value >> (position - 16));
  return static_cast<int64_t>(value << (16 - position));
}

int log_level(uint64_t value) {
  const Tables& t = tables();
  if (value == 0) return 0;
  int p = leading_one(value);
  int64_t f = mantissa_of(value, p) - 65536;
  int k = static_cast<int>(f >> 10);
  int64_t r = f & 1023;
  int64_t slope = t.point[k + 1] - t.point[k];
  int64_t y = t.point[k] + floor_shift(slope * r + 512, 10);
  int64_t x = int64_t(p) * 65536 + y;
  return static_cast<int>(floor_shift(x * t.scale + (int64_t(1) << 25), 26));
}

}  // namespace

extern "C" {

void ref_cordic(int x_in, int y_in, int four_quadrant, int* angle, int* magnitude) {
  const Tables& t = tables();
  int64_t x = x_in;
  int64_t y = y_in;
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = four_quadrant ? 0x8000 : 0;
  }
  for (int i = 0; i < kIterations; i++) {
    int64_t xs = floor_shift(x, i);
    int64_t ys = floor_shift(y, i);
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += t.angle[i];
    } else {
      x -= ys;
      y += xs;
      z -= t.angle[i];
    }
    // The specification keeps x and y in 27 signed bits; they never leave it.
    if (x >= (int64_t(1) << 26) || x < -(int64_t(1) << 26) || y >= (int64_t(1) << 26) ||
        y < -(int64_t(1) << 26)) {
      *angle = -1;
      *magnitude = -1;
      return;
    }
  }
  *angle = static_cast<int>(z & 0xFFFF);
  *magnitude = static_cast<int>(x);
}

// Angle error in units of 2^-16 cycle and magnitude error in LSB against
// atan2 and the CORDIC gain times the radius
void ref_cordic_error(int x, int y, int four_quadrant, int angle, int magnitude,
                      double* angle_error, double* magnitude_error) {
  const double pi = std::acos(-1.0);
  double gain = 1.0;
  for (int i = 0; i < kIterations; i++) gain *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  double exact = std::atan2(double(y), double(x));
  if (!four_quadrant && x < 0) exact = std::atan(double(y) / double(x));
  double units = exact / (2 * pi) * 65536.0;
  double measured = angle >= 32768 ? angle - 65536.0 : double(angle);
  double difference = std::fmod(measured - units + 98304.0, 65536.0) - 32768.0;
  *angle_error = std::fabs(difference);
  double radius = std::sqrt(double(x) * x + double(y) * y);
  *magnitude_error = std::fabs(magnitude - gain * radius);
}

long long ref_mac(long long a, long long b, long long c, int shift) {
  __int128 product = __int128(a) * __int128(b);
  __int128 term = product;
  if (shift > 0) term = floor_shift128(product + (__int128(1) << (shift - 1)), shift);
  unsigned __int128 sum = static_cast<unsigned __int128>(__int128(c) + term);
  return static_cast<long long>(static_cast<uint64_t>(sum));
}

void ref_recip(long long operand, int* zero, int* position, int* mantissa, int* seed) {
  const Tables& t = tables();
  uint64_t d = static_cast<uint64_t>(operand);
  *zero = d == 0;
  int p = d == 0 ? 0 : leading_one(d);
  int64_t m = d == 0 ? 65536 : mantissa_of(d, p);
  *position = p;
  *mantissa = static_cast<int>(m);
  *seed = t.seed[(m >> 10) & 63];
}

void ref_log(long long value, int* zero, int* level) {
  *zero = value == 0;
  *level = log_level(static_cast<uint64_t>(value));
}

double ref_log_error(long long value, int level) {
  long double exact = 2560.0L * std::log10(static_cast<long double>(static_cast<uint64_t>(value)));
  return static_cast<double>(std::fabs(static_cast<long double>(level) - exact));
}

// Worst error of the rules over every mantissa at every position, taken at
// both ends of the run of values that truncate to the same mantissa
double ref_log_worst_error() {
  double worst = 0.0;
  for (int p = 0; p < 48; p++) {
    for (int64_t f = 0; f < 65536; f++) {
      uint64_t low;
      uint64_t high;
      if (p >= 16) {
        low = uint64_t(65536 + f) << (p - 16);
        high = low + (uint64_t(1) << (p - 16)) - 1;
      } else {
        if (f & ((int64_t(1) << (16 - p)) - 1)) continue;
        low = uint64_t(65536 + f) >> (16 - p);
        high = low;
      }
      int level = log_level(low);
      if (log_level(high) != level) return -1.0;
      double error_low = ref_log_error(static_cast<long long>(low), level);
      double error_high = ref_log_error(static_cast<long long>(high), level);
      if (error_low > worst) worst = error_low;
      if (error_high > worst) worst = error_high;
    }
  }
  return worst;
}

}  // extern "C"
