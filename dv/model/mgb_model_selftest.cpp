// Self-checks of the reference model against hand-computed cases and a brute-force sum

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "mgb_model.h"
#include "mgb_model_loop.h"

using namespace mgb;

namespace {

int failures = 0;
int checks = 0;

void check(bool ok, const char *what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("  FAIL: %s\n", what);
  }
}

int64_t field_i(const Record &r, int tap) { return int32_t(uint32_t(r.beat[2 + tap])); }
int64_t field_q(const Record &r, int tap) { return int32_t(uint32_t(r.beat[2 + tap] >> 32)); }
int flags_of(const Record &r) { return int((r.beat[0] >> 16) & 0xff); }
int type_of(const Record &r) { return int(r.beat[0] & 0xff); }
int channel_of(const Record &r) { return int((r.beat[0] >> 8) & 0x3f); }
int generation_of(const Record &r) { return int((r.beat[0] >> 24) & 0xff); }

uint8_t pack_sample(int code_i, int code_q) { return uint8_t((code_i & 15) | ((code_q & 15) << 4)); }

// GPS C/A by the textbook phase-selector construction, stages numbered 1..10
std::vector<int> ca_reference(int tap_a, int tap_b) {
  int g1[11], g2[11];
  for (int s = 1; s <= 10; ++s) g1[s] = g2[s] = 1;
  std::vector<int> code;
  for (int n = 0; n < 1023; ++n) {
    code.push_back(g1[10] ^ g2[tap_a] ^ g2[tap_b]);
    const int f1 = g1[3] ^ g1[10];
    const int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int s = 10; s > 1; --s) {
      g1[s] = g1[s - 1];
      g2[s] = g2[s - 1];
    }
    g1[1] = f1;
    g2[1] = f2;
  }
  return code;
}

Signal ca_signal() {
  Signal s;
  s.length = 1023;
  s.l1_length = 10;
  s.l1_taps = 0x204;
  s.l2_length = 10;
  s.l2_taps = 0x3a6;
  return s;
}

// G2 initial state whose output is the selector sequence
uint32_t find_g2_init(const std::vector<int> &code) {
  const Signal sig = ca_signal();
  for (uint32_t init = 1; init < 1024; ++init) {
    LfsrState st;
    st.state1 = 0x3ff;
    st.state2 = init;
    bool match = true;
    for (uint32_t n = 0; n < 64 && match; ++n) {
      if (Model::lfsr_chip(sig, st) != code[n]) match = false;
      st = Model::lfsr_next(sig, 0x3ff, init, st, n);
    }
    if (match) return init;
  }
  return 0;
}

// The rules that the specification states for the carrier table and its dither
void test_tables() {
  std::printf("carrier table and dither\n");
  for (int k = 0; k < 32; ++k) {
    check(std::abs(Model::cos_table(k)) <= 3 && std::abs(Model::sin_table(k)) <= 3, "table entry beyond 3");
    check(Model::cos_table(k + 8) == -Model::sin_table(k) && Model::sin_table(k + 8) == Model::cos_table(k),
          "entry k + 8 is not entry k turned by a quarter cycle");
    double c = 0.0, s = 0.0;
    for (int step = 0; step < 4; ++step) {
      c += Model::cos_table(k + step);
      s += Model::sin_table(k + step);
    }
    double error = std::atan2(s, c) * 180.0 / M_PI - 11.25 * k;
    error -= 360.0 * std::floor(error / 360.0 + 0.5);
    const double length = std::hypot(c, s);
    check(std::fabs(error) <= 0.95, "sum of entries k to k + 3 more than 0.95 degrees from k/32 cycle");
    check(length >= 10.0 - 1e-9 && length <= 11.32, "sum of entries k to k + 3 outside a length of 10 to 11.3");
  }
  check(Model::cos_table(1) + Model::cos_table(2) + Model::cos_table(3) + Model::cos_table(4) == 11 &&
            Model::sin_table(1) + Model::sin_table(2) + Model::sin_table(3) + Model::sin_table(4) == 2,
        "sum of entries 1 to 4 is not (11, 2)");

  // the worked examples: R(91) = 436, so block 1 has D = 436 at s = 0 and 180 at s = 1
  check(Model::reverse9(1) == 256 && Model::reverse9(8) == 32 && Model::reverse9(91) == 436, "bit reversal");
  check(Model::carrier_dither(0, 0) == 0 && Model::carrier_dither(1, 0) == 256 && Model::carrier_dither(8, 0) == 32,
        "dither in block 0");
  check(Model::carrier_dither(0, 1) == 436 && Model::carrier_dither(1, 1) == 180, "dither in block 1");
  for (uint64_t top = 0; top < 32; ++top) {
    check(Model::carrier_index(top << 27, 0, 0) == int(top), "index at offset 0 of block 0");
    check(Model::carrier_index(top << 27 | 0x7ffffff, 0, 0) == int(top), "index at offset 0 of block 0");
    check(Model::carrier_index(top << 27, 1, 0) == int((top + 2) & 31), "index at offset 1 of block 0");
  }
  check(Model::carrier_index(uint64_t(96) << 20, 8, 0) == 1 && Model::carrier_index(uint64_t(95) << 20, 8, 0) == 0,
        "index at offset 8 of block 0");

  // by hand: block 1 s = 0 (D = 436), block 1 s = 1 (D = 180), block 2 (R(182) = 218) s = 0
  // and s = 3 (D = 384 ^ 218 = 346), block 6 (6 ^ 1 = 7, 91 * 7 mod 512 = 125, R(125) = 380) s = 0
  // and s = 1 (D = 256 ^ 380 = 124), block 4 (4 ^ 1 = 5, 91 * 5 = 455, R(455) = 455) s = 0
  check(Model::carrier_index(0, 0, 1) == 3, "index 0 + 436 in block 1");
  check(Model::carrier_index(uint64_t(75) << 20 | 0xfffff, 0, 1) == 3, "index 75 + 436 in block 1");
  check(Model::carrier_index(uint64_t(76) << 20, 0, 1) == 4, "index 76 + 436 in block 1");
  check(Model::carrier_index(0, 1, 1) == 1, "index 0 + 180 in block 1");
  check(Model::carrier_index(uint64_t(4000) << 20, 1, 1) == 0, "index 4000 + 180 in block 1");
  check(Model::carrier_index(uint64_t(0xdeadbeef) << 32 | uint64_t(4095) << 20, 1, 1) == 1, "index ignores PHI[63:32]");
  check(Model::carrier_index(0, 0, 2) == 1, "index 0 + 218 in block 2");
  check(Model::carrier_index(uint64_t(3900) << 20, 3, 2) == 1, "index 3900 + 346 in block 2");
  check(Model::carrier_index(uint64_t(3000) << 20, 3, 2) == 26, "index 3000 + 346 in block 2");
  check(Model::carrier_index(0, 0, 6) == 2 && Model::carrier_dither(0, 6) == 380, "index 0 + 380 in block 6");
  check(Model::carrier_index(0, 1, 6) == 0 && Model::carrier_dither(1, 6) == 124, "index 0 + 124 in block 6");
  check(Model::carrier_index(0, 0, 4) == 3 && Model::carrier_dither(0, 4) == 455, "index 0 + 455 in block 4");
  check(Model::carrier_dither(0, 7) == 136 && Model::carrier_dither(0, 5) == 109, "block terms of blocks 5 and 7");
  check(Model::carrier_dither(5, 513) == Model::carrier_dither(5, 1), "block term of block 513");

  // the block term takes every value once over 512 consecutive blocks
  std::vector<bool> seen(512, false);
  for (uint64_t block = 1000; block < 1512; ++block) seen[Model::carrier_dither(0, block)] = true;
  check(std::count(seen.begin(), seen.end(), true) == 512, "block term not a permutation of the blocks");

  // any 2^m consecutive offsets from a multiple of 2^m take 2^m evenly spaced values, in every block
  for (uint64_t block = 0; block < 512; ++block) {
    for (int m = 0; m <= 9; ++m) {
      const int run = 1 << m;
      for (int base = 0; base < 512; base += run) {
        std::vector<uint32_t> values;
        for (int s = base; s < base + run; ++s) values.push_back(Model::carrier_dither(s, block));
        std::sort(values.begin(), values.end());
        bool even = values[0] < uint32_t(512 / run);
        for (int j = 1; j < run; ++j) even = even && values[j] - values[j - 1] == uint32_t(512 / run);
        check(even, "dither run not evenly spaced");
      }
    }
  }

  // at a fixed phase, averaged over the dither of a block: angle within 1.06 degrees of the
  // full phase (either end of a PHI[31:20] step), 0.54 degrees rms, slope 0.82 to 1.06 from
  // one step to the next, length 2.5% rms
  double worst = 0.0, squares = 0.0, length_sum = 0.0, length_squares = 0.0;
  double slope_low = 1e9, slope_high = -1e9;
  std::vector<double> angle(4096);
  for (uint32_t p = 0; p < 4096; ++p) {
    double c = 0.0, s = 0.0;
    for (int offset = 0; offset < 512; ++offset) {
      const int k = Model::carrier_index(uint64_t(p) << 20, offset, 7);
      c += Model::cos_table(k);
      s += Model::sin_table(k);
    }
    angle[p] = std::atan2(s, c) * 180.0 / M_PI;
    double ends[2];
    for (int end = 0; end < 2; ++end) {
      double error = std::atan2(s, c) * 180.0 / M_PI - 360.0 * (p + end) / 4096.0;
      error -= 360.0 * std::floor(error / 360.0 + 0.5);
      worst = std::max(worst, std::fabs(error));
      ends[end] = error;
    }
    // the error is linear across the step
    squares += (ends[0] * ends[0] + ends[0] * ends[1] + ends[1] * ends[1]) / 3.0;
    const double length = std::hypot(c, s) / 512.0;
    length_sum += length;
    length_squares += length * length;
  }
  for (uint32_t p = 0; p < 4096; ++p) {
    double step = angle[(p + 1) % 4096] - angle[p];
    step -= 360.0 * std::floor(step / 360.0 + 0.5);
    slope_low = std::min(slope_low, step / (360.0 / 4096.0));
    slope_high = std::max(slope_high, step / (360.0 / 4096.0));
  }
  const double rms = std::sqrt(squares / 4096.0);
  const double length_mean = length_sum / 4096.0;
  const double length_rms = std::sqrt(length_squares / 4096.0 - length_mean * length_mean) / length_mean;
  std::printf("  dithered angle error %.3f degrees at worst, %.3f rms, slope %.3f to %.3f, length %.2f%% rms\n",
              worst, rms, slope_low, slope_high, 100.0 * length_rms);
  check(slope_low >= 0.815 && slope_high < 1.065, "dithered replica slope");
  check(worst <= 1.065 && std::fabs(rms - 0.54) < 0.005, "dithered replica angle");
  check(std::fabs(length_rms - 0.025) < 0.0005, "dithered replica length");

  // loss against an exact replica at an evenly sweeping phase, 0.39 dB
  double gain_c = 0.0, gain_s = 0.0, power = 0.0;
  for (uint32_t p = 0; p < 4096; ++p) {
    const double theta = 2.0 * M_PI * (p + 0.5) / 4096.0;
    for (int offset = 0; offset < 64; ++offset) {
      const int k = Model::carrier_index(uint64_t(p) << 20, offset, 3);
      const double c = Model::cos_table(k), s = Model::sin_table(k);
      // (c - js) exp(j theta)
      gain_c += c * std::cos(theta) + s * std::sin(theta);
      gain_s += c * std::sin(theta) - s * std::cos(theta);
      power += c * c + s * s;
    }
  }
  const double count = 4096.0 * 64.0;
  const double loss = -10.0 * std::log10((gain_c * gain_c + gain_s * gain_s) / (count * count) / (power / count));
  std::printf("  table loss %.3f dB\n", loss);
  check(std::fabs(loss - 0.39) < 0.005, "table loss is not the specification's 0.39 dB");
}

void test_ca() {
  std::printf("GPS C/A PRN 1 and 2\n");
  const Signal sig = ca_signal();
  const int taps[2][2] = {{2, 6}, {3, 7}};
  const char *first[2] = {"1100100000", "1110010000"};
  for (int prn = 0; prn < 2; ++prn) {
    const std::vector<int> ref = ca_reference(taps[prn][0], taps[prn][1]);
    std::string head;
    for (int n = 0; n < 10; ++n) head += char('0' + ref[n]);
    check(head == first[prn], "reference first ten chips");
    const uint32_t init = find_g2_init(ref);
    check(init != 0, "G2 initial state found");
    LfsrState st;
    st.state1 = 0x3ff;
    st.state2 = init;
    int ones = 0;
    bool same = true;
    for (uint32_t n = 0; n < 2046; ++n) {
      const int chip = Model::lfsr_chip(sig, st);
      same = same && chip == ref[n % 1023];
      ones += n < 1023 ? chip : 0;
      st = Model::lfsr_next(sig, 0x3ff, init, st, n % 1023);
    }
    check(same, "model chips equal the reference over two periods");
    check(ones == 512, "512 ones per period");
    const LfsrState at = Model::lfsr_for_chip(sig, 0x3ff, init, 1022);
    const LfsrState next = Model::lfsr_next(sig, 0x3ff, init, at, 1022);
    check(next.state1 == 0x3ff && next.state2 == init && next.count1 == 0, "reset after chip L-1");
    check(at.count1 == 1022 && at.count2 == 1022, "step counts");
    std::printf("  PRN %d G2 initial state 0x%03x, first chips %s\n", prn + 1, init, head.c_str());
  }
}

void test_reload() {
  std::printf("LFSR reload count (L5 XA style)\n");
  Signal sig;
  sig.length = 10230;
  sig.l1_length = 13;
  sig.l1_taps = 0x1b00;  // stages 9, 10, 12, 13
  sig.l1_reload = 8190;
  sig.l2_length = 0;
  const LfsrState at8189 = Model::lfsr_for_chip(sig, 0x1fff, 0, 8189);
  const LfsrState at8190 = Model::lfsr_for_chip(sig, 0x1fff, 0, 8190);
  const LfsrState at8191 = Model::lfsr_for_chip(sig, 0x1fff, 0, 8191);
  check(at8189.count1 == 8189 && at8189.state1 != 0x1fff, "before the reload");
  check(at8190.count1 == 0 && at8190.state1 == 0x1fff, "reloaded at count 8190");
  const LfsrState at1 = Model::lfsr_for_chip(sig, 0x1fff, 0, 1);
  check(at8191.state1 == at1.state1 && at8191.count1 == 1, "continues from the initial state");
  // without reload the maximal sequence returns after 8191 steps
  sig.l1_reload = 0;
  const LfsrState full = Model::lfsr_for_chip(sig, 0x1fff, 0, 8191);
  check(full.state1 == 0x1fff && full.count1 == 8191, "maximal length 8191");
  // second register of length zero outputs zero
  LfsrState st;
  st.state1 = 0x1000;
  st.state2 = 0xffffffff;
  check(Model::lfsr_chip(sig, st) == 1, "length-0 register adds nothing");
}

void test_boc_formula() {
  std::printf("BOC subcarrier formula\n");
  // BOC(1,1) sine: + in the first half chip, - in the second
  auto sub = [](int k, int c, int u, int m) { return (((k * u + 128 * c) >> 8) + (k & m & 1)) & 1; };
  check(sub(2, 0, 0, 0) == 0 && sub(2, 0, 127, 0) == 0 && sub(2, 0, 128, 0) == 1 && sub(2, 0, 255, 5) == 1,
        "BOC(1,1) sine");
  check(sub(2, 1, 0, 0) == 0 && sub(2, 1, 64, 0) == 1 && sub(2, 1, 191, 0) == 1 && sub(2, 1, 192, 0) == 0,
        "BOC(1,1) cosine");
  check(sub(1, 0, 200, 0) == 0 && sub(1, 0, 10, 1) == 1, "k=1 alternates per chip");
}

// one channel, all-zero memory code, constant samples
struct Bench {
  Model model;
  uint64_t next_block = 0;
  int code_i = 0;
  int code_q = 0;

  void fill_constant(uint64_t block) {
    uint64_t word = 0;
    for (int lane = 0; lane < 8; ++lane) word |= uint64_t(pack_sample(code_i, code_q)) << (8 * lane);
    for (int w = 0; w < 64; ++w) model.put_word(block * 64 + w, word);
  }
  BlockTag run(int kind = kBlockReady) {
    if (kind == kBlockReady) fill_constant(next_block);
    return model.block(kind, next_block++);
  }
};

Commit memory_commit(int channel, uint64_t target, uint32_t length_rate_frac) {
  Commit c;
  c.channel = channel;
  c.start = true;
  c.target = target;
  c.cfg.signal = 1;
  c.cfg.int_periods = 1;
  c.cfg.mem_base = 0;
  c.track.code_rate = length_rate_frac;
  c.track.int_count = 1;
  return c;
}

void test_constant_dump() {
  std::printf("dump of a constant input\n");
  Bench b;
  Signal mem;
  mem.mem_code = true;
  mem.length = 256;
  b.model.set_signal(1, mem);
  b.code_i = 0;  // level +1
  b.code_q = 0;  // level +1
  Commit c = memory_commit(5, 1, 0x80000000u);  // half a chip per sample, 512 samples a period
  c.track.period_index = 100;
  check(b.model.commit(c) == kCommitOk, "commit accepted");
  b.run();  // block 0
  b.run();  // block 1: commit, boundary at sample 512, no dump
  b.run();  // block 2: dump at sample 1024
  Record r;
  check(b.model.pop(kRingEvent, r) && type_of(r) == 3 && r.beat[2] == kEvCommitApplied && r.beat[1] == 1 &&
            r.beat[3] == 1 && generation_of(r) == 1 && channel_of(r) == 5,
        "commit applied event");
  check(b.model.pop(kRingDump, r), "one dump");
  // PHI = 0, so k = D >> 7, and the 512 dither values of a block give each k of 0 to 3 to
  // 128 samples. Levels +1 and +1 give (WI, WQ) of (1, 3), (3, 3), (3, 3) and (3, 1), so
  // each sum is 128 * 10 = 1280.
  check(r.beat[1] == 1024, "boundary sample index 1024");
  for (int t = 0; t < 5; ++t) check(field_i(r, t) == 1280 && field_q(r, t) == 1280, "tap sums 1280, 1280");
  check(r.beat[7] == 102, "period index 102");
  check(flags_of(r) == 0 && generation_of(r) == 1 && channel_of(r) == 5, "dump header");
  check(!b.model.pop(kRingDump, r), "no other dump");

  // levels -15 and +15 at k = 0 to 3: WI of -45, -45, -45 and -15, WQ of 15, 45, 45 and 45
  b.code_i = -8;
  b.code_q = 7;
  b.run();  // block 3
  check(b.model.pop(kRingDump, r) && r.beat[1] == 1536 && field_i(r, 0) == 1280, "block 2 dumped at 1536");
  b.run();  // block 4
  check(b.model.pop(kRingDump, r) && field_i(r, 0) == -150 * 128 && field_q(r, 4) == 150 * 128, "signed levels");
  std::string w = b.model.take_warnings();
  check(w.empty(), "no model warnings");
  if (!w.empty()) std::printf("%s", w.c_str());
}

void test_saturation() {
  std::printf("saturation with a long integration\n");
  Bench b;
  Signal mem;
  mem.mem_code = true;
  mem.length = 1 << 20;
  b.model.set_signal(1, mem);
  b.code_i = 7;   // +15
  b.code_q = -1;  // -1, WI of 31, 45, 45 and 29, WQ of 13, -3, -3 and -17 at k = 0 to 3
  Commit c = memory_commit(0, 0, 0x80000000u);  // 2^21 samples per period = 4096 blocks
  c.cfg.int_periods = 2;
  c.track.int_count = 1;
  b.model.commit(c);
  // boundary at sample 0, next at 2^22 samples. Every block adds 128 * 150 to I and
  // 128 * -10 to Q, so I passes 2^27 - 1 near sample 3.58 million and Q ends at -2.5 * 2^22.
  for (int k = 0; k < 8193; ++k) b.run();
  Record r;
  check(b.model.pop(kRingDump, r), "dump after two periods");
  check(r.beat[1] == (uint64_t(1) << 22), "boundary at 2^22");
  check(field_i(r, 0) == kAccMax && field_q(r, 0) == -5LL * (1 << 21), "I clamped, Q exact");
  check(flags_of(r) == 2, "saturated flag only");
}

// Brute-force reference of one channel from its commit on: absolute phases, no contexts
struct Reference {
  std::vector<int> code;  // one period of chips
  uint32_t length;
  int boc_k = 0, boc_cos = 0;
  int taps[5];
  int periods;
  int int_count;
  uint64_t commit_sample;
  unsigned __int128 code0;  // chips * 2^32 + fraction at the commit sample
  uint32_t code_rate;
  uint64_t phi0;
  uint32_t carrier_rate;
  std::vector<uint8_t> samples;  // from sample 0

  struct Dump {
    uint64_t sample;
    int64_t i[5], q[5];
  };

  unsigned __int128 phase(uint64_t n) const { return code0 + (unsigned __int128)(n - commit_sample) * code_rate; }

  std::vector<Dump> run(uint64_t end) const {
    std::vector<Dump> dumps;
    const unsigned __int128 period = (unsigned __int128)length << 32;
    int count = int_count;
    bool open = false;
    Dump acc{};
    for (uint64_t n = commit_sample; n < end; ++n) {
      const unsigned __int128 p = phase(n);
      const bool epoch = n == commit_sample ? p < code_rate : p / period != phase(n - 1) / period;
      if (epoch) {
        if (count == 1) {
          count = periods;
          if (open) {
            acc.sample = n;
            dumps.push_back(acc);
          }
          acc = Dump{};
          open = true;
        } else {
          --count;
        }
      }
      if (!open) continue;
      const uint64_t phi = phi0 + (n - commit_sample) * uint64_t(int64_t(int32_t(carrier_rate)));
      // D(s, b) = R(s) XOR R(91 (b XOR b[3:2]) mod 512), spelled out apart from the model's own
      const uint64_t block = n / 512;
      const uint32_t block_term = uint32_t((91 * (block ^ ((block / 4) % 4))) % 512);
      uint32_t dither = 0;
      for (int j = 0; j < 9; ++j) {
        if ((n % 512) >> j & 1) dither ^= 256u >> j;
        if (block_term >> j & 1) dither ^= 256u >> j;
      }
      const int k = int(((((phi >> 20) & 0xfff) + dither) & 0xfff) >> 7);
      const int s = samples[n];
      const int li = 2 * ((s & 8) ? (s & 15) - 16 : (s & 15)) + 1;
      const int sq = s >> 4;
      const int lq = 2 * ((sq & 8) ? sq - 16 : sq) + 1;
      const int wi = li * Model::cos_table(k) + lq * Model::sin_table(k);
      const int wq = lq * Model::cos_table(k) - li * Model::sin_table(k);
      for (int t = 0; t < 5; ++t) {
        const __int128 tp = (__int128)p + (__int128)taps[t] * (1 << 24);
        const __int128 chip_abs = tp >> 32;
        const int64_t m = int64_t(((chip_abs % length) + length) % length);
        const uint32_t u = uint32_t(tp) >> 24;
        int bit = code[m];
        if (boc_k) bit ^= (((boc_k * int(u) + 128 * boc_cos) >> 8) + (boc_k & int(m) & 1)) & 1;
        const int r = bit ? -1 : 1;
        acc.i[t] += r * wi;
        acc.q[t] += r * wq;
      }
    }
    return dumps;
  }
};

void test_brute_force(unsigned seed) {
  std::mt19937_64 rng(seed);
  const bool use_mem = rng() & 1;
  Model model;
  Signal sig;
  std::vector<int> code;
  ChanCfg cfg;
  cfg.signal = 3;
  if (use_mem) {
    sig.mem_code = true;
    sig.length = 64 + uint32_t(rng() % 900);
    cfg.mem_base = uint32_t(rng() % 512);
    for (int w = 0; w < 4096; ++w) model.write_code_word(w, uint32_t(rng()), 15);
    for (uint32_t n = 0; n < sig.length; ++n) code.push_back(model.code_bit(256 * cfg.mem_base + n));
  } else {
    sig.l1_length = 1 + int(rng() % 32);
    sig.l1_taps = uint32_t(rng());
    sig.l1_reload = (rng() % 3 == 0) ? uint32_t(1 + rng() % 200) : 0;
    sig.l2_length = int(rng() % 33);
    sig.l2_taps = uint32_t(rng());
    sig.l2_reload = (rng() % 3 == 0) ? uint32_t(1 + rng() % 300) : 0;
    sig.length = 64 + uint32_t(rng() % 1200);
    cfg.lfsr1_init = uint32_t(rng()) | 1;
    cfg.lfsr2_init = uint32_t(rng()) | 2;
    LfsrState st;
    st.state1 = cfg.lfsr1_init;
    st.state2 = cfg.lfsr2_init;
    for (uint32_t n = 0; n < sig.length; ++n) {
      code.push_back(Model::lfsr_chip(sig, st));
      st = Model::lfsr_next(sig, cfg.lfsr1_init, cfg.lfsr2_init, st, n);
    }
  }
  if (rng() % 3 == 0) {
    sig.boc_k = 1 + int(rng() % 15);
    sig.boc_cos = int(rng() & 1);
  }
  model.set_signal(3, sig);
  cfg.int_periods = 1 + int(rng() % 3);
  for (int t = 0; t < 5; ++t) cfg.tap_offset[t] = int(rng() % 513) - 256;

  Reference ref;
  ref.code = code;
  ref.length = sig.length;
  ref.boc_k = sig.boc_k;
  ref.boc_cos = sig.boc_cos;
  for (int t = 0; t < 5; ++t) ref.taps[t] = cfg.tap_offset[t];
  ref.periods = cfg.int_periods;
  ref.int_count = 1 + int(rng() % cfg.int_periods);
  const uint64_t target = 2;
  ref.commit_sample = target * 512;
  const uint32_t index = uint32_t(rng() % sig.length);
  const uint32_t frac = (rng() % 4 == 0) ? uint32_t(rng() % 64) : uint32_t(rng());
  ref.code0 = ((unsigned __int128)index << 32) | frac;
  ref.code_rate = (rng() % 4 == 0) ? 0xffffffffu - uint32_t(rng() % 1000) : uint32_t(rng());
  // keep one boundary per block: an integration must span more than 512 samples
  const double samples_per_int = double(sig.length) * cfg.int_periods / (ref.code_rate / 4294967296.0);
  if (samples_per_int < 600) ref.code_rate = uint32_t(double(sig.length) * cfg.int_periods / 600.0 * 4294967296.0);
  ref.phi0 = rng();
  ref.carrier_rate = uint32_t(int32_t(rng() % 20000000) - 10000000);
  const int blocks = 40;
  ref.samples.resize(size_t(blocks) * 512);
  for (auto &s : ref.samples) s = uint8_t(rng());
  for (uint64_t w = 0; w < uint64_t(blocks) * 64; ++w) {
    uint64_t word = 0;
    for (int lane = 0; lane < 8; ++lane) word |= uint64_t(ref.samples[w * 8 + lane]) << (8 * lane);
    model.put_word(w, word);
  }

  Commit c;
  c.channel = int(rng() % 64);
  c.start = true;
  c.target = target;
  c.cfg = cfg;
  c.track.code_index = index;
  c.track.code_frac = frac;
  c.track.code_rate = ref.code_rate;
  c.track.carrier_rate = ref.carrier_rate;
  c.track.carrier_phase = ref.phi0;
  const uint32_t behind = index == 0 ? sig.length - 1 : index - 1;
  const LfsrState st = model.lfsr_for_chip(3, cfg.lfsr1_init, cfg.lfsr2_init, behind);
  c.track.lfsr1_state = st.state1;
  c.track.lfsr2_state = st.state2;
  c.track.lfsr1_count = st.count1;
  c.track.lfsr2_count = st.count2;
  c.track.int_count = ref.int_count;
  c.track.period_index = 7;
  check(model.commit(c) == kCommitOk, "random commit accepted");
  model.epoch_schedule(true, 3 * 512 + 77, 1000);
  for (int blk = 0; blk < blocks; ++blk) model.block(kBlockReady, uint64_t(blk));

  const std::vector<Reference::Dump> expect = ref.run(uint64_t(blocks) * 512);
  Record r;
  size_t k = 0;
  bool ok = true;
  while (model.pop(kRingDump, r)) {
    if (k >= expect.size()) {
      ok = false;
      break;
    }
    bool same = r.beat[1] == expect[k].sample && flags_of(r) == 0;
    for (int t = 0; t < 5; ++t) same = same && field_i(r, t) == expect[k].i[t] && field_q(r, t) == expect[k].q[t];
    if (!same && ok) {
      std::printf("  seed %u dump %zu: sample %llu vs %llu, I0 %lld vs %lld\n", seed, k,
                  (unsigned long long)r.beat[1], (unsigned long long)expect[k].sample, (long long)field_i(r, 0),
                  (long long)expect[k].i[0]);
    }
    ok = ok && same;
    ++k;
  }
  ok = ok && k == expect.size();
  char text[64];
  std::snprintf(text, sizeof text, "seed %u: %zu dumps equal brute force", seed, expect.size());
  check(ok, text);

  // measurements: closed-form phases
  int measured = 0;
  bool meas_ok = true;
  while (model.pop(kRingMeas, r)) {
    const uint64_t n = r.beat[1];
    const uint64_t phi = ref.phi0 + (n - ref.commit_sample) * uint64_t(int64_t(int32_t(ref.carrier_rate)));
    const unsigned __int128 p = ref.phase(n);
    const uint32_t chip = uint32_t((p >> 32) % sig.length);
    meas_ok = meas_ok && r.beat[2] == phi && uint32_t(r.beat[4]) == uint32_t(p) && (r.beat[4] >> 32) == chip;
    ++measured;
  }
  check(meas_ok && measured > 10, "measurement phases equal closed form");
  const std::string w = model.take_warnings();
  check(w.empty(), "no model warnings");
  if (!w.empty()) std::printf("%s", w.c_str());
}

void test_events() {
  std::printf("commits, commands, lost blocks, channel error, restart\n");
  Bench b;
  Signal mem;
  mem.mem_code = true;
  mem.length = 256;
  b.model.set_signal(1, mem);
  b.model.set_signal(2, mem);
  Record r;

  // two channels, 0.5 chip per sample, epochs at every block start
  Commit c0 = memory_commit(0, 2, 0x80000000u);
  Commit c9 = memory_commit(9, 2, 0x80000000u);
  check(b.model.commit(c9) == kCommitOk && b.model.commit(c0) == kCommitOk, "commits in descending order");
  check(b.model.commit(c0) == kCommitBusy, "second commit for a channel refused");
  b.run();
  b.run();
  b.run();  // block 2 applies both
  int applied = 0;
  while (b.model.pop(kRingEvent, r)) applied += r.beat[2] == kEvCommitApplied && r.beat[1] == 2;
  check(applied == 2, "both commits applied at block 2");

  // late commit: target 3 posted after block 3
  b.run();  // block 3: dumps start
  Commit late = memory_commit(4, 3, 0x80000000u);
  b.model.commit(late);
  b.run();  // block 4
  check(b.model.pop(kRingEvent, r) && r.beat[2] == kEvCommitLate && r.beat[1] == 4 && flags_of(r) == 0 &&
            channel_of(r) == 4,
        "late commit refused at block 4");

  // commands: target 6 on time, target 5 found at 6 is late, next-visit
  check(b.model.command(0, 1000, 0x80000000u, 6, false, -1) == kCommandOk, "command accepted");
  check(b.model.command(3, 1, 1, 6, false, -1) == kCommandNotEnabled, "command to a disabled channel refused");
  b.run();  // 5
  check(!b.model.pop(kRingEvent, r), "command waits for its block");
  b.model.command(9, 2000, 0x80000000u, 5, false, -1);
  b.run();  // 6
  check(b.model.pop(kRingEvent, r) && r.beat[2] == kEvCommandApplied && r.beat[1] == 6 && flags_of(r) == 0 &&
            channel_of(r) == 0,
        "command applied at 6");
  check(b.model.pop(kRingEvent, r) && r.beat[2] == kEvCommandApplied && r.beat[1] == 6 && flags_of(r) == 1 &&
            channel_of(r) == 9,
        "command late at 6");
  while (b.model.pop(kRingDump, r)) {
  }
  while (b.model.pop(kRingMeas, r)) {
  }

  // lost block mid-integration: dump of block 8 (boundary at its sample 0) is valid, block 9's invalid
  b.run();  // 7
  while (b.model.pop(kRingDump, r)) {
  }
  b.run(kBlockLost);  // 8
  check(b.model.pop(kRingEvent, r) && r.beat[2] == kEvBlockLost && r.beat[1] == 8, "block lost event");
  check(b.model.pop(kRingDump, r) && r.beat[1] == 8 * 512 && flags_of(r) == 0, "boundary at sample 0 of lost block valid");
  b.run();  // 9
  check(b.model.pop(kRingDump, r) && r.beat[1] == 8 * 512 && channel_of(r) == 9, "channel 9 same");
  check(b.model.pop(kRingDump, r) && r.beat[1] == 9 * 512 && flags_of(r) == 1 && field_i(r, 0) == 0,
        "integration over the lost block invalid, empty");
  while (b.model.pop(kRingDump, r)) {
  }

  // reprogram channel 9 mid-integration with a pending command: truncated dump, cancel, applied
  b.model.command(9, 5, 0x80000000u, 20, false, -1);
  Commit re = memory_commit(9, 11, 0x80000000u);
  re.cfg.signal = 2;
  re.track.code_index = 128;  // epoch at sample 256 of block 11
  b.model.commit(re);
  b.run();  // 10
  while (b.model.pop(kRingDump, r)) {
  }
  b.run();  // 11
  int dumps9 = 0;
  bool trunc = false;
  while (b.model.pop(kRingDump, r)) {
    if (channel_of(r) != 9) continue;
    ++dumps9;
    trunc = trunc || (flags_of(r) == 4 && r.beat[1] == 11 * 512 && generation_of(r) == 1);
  }
  check(dumps9 == 1 && trunc, "one truncated dump, no boundary dump");
  bool cancelled = false, applied9 = false;
  while (b.model.pop(kRingEvent, r)) {
    cancelled = cancelled || (r.beat[2] == kEvCommandCancelled && channel_of(r) == 9 && r.beat[1] == 11);
    applied9 = applied9 || (r.beat[2] == kEvCommitApplied && channel_of(r) == 9 && generation_of(r) == 2);
  }
  check(cancelled && applied9, "command cancelled and commit applied");
  b.run();  // 12: first dump of the new code at sample 12*512+256
  bool first_new = false;
  while (b.model.pop(kRingDump, r)) first_new = first_new || (channel_of(r) == 9 && r.beat[1] == 12 * 512 + 256);
  check(first_new, "new code's first dump one period after its epoch");

  // second boundary in one visit: length 64 at 0.75 chip per sample
  Signal short_code;
  short_code.mem_code = true;
  short_code.length = 64;
  b.model.set_signal(3, short_code);
  Commit fast = memory_commit(20, 14, 0xc0000000u);
  fast.cfg.signal = 3;
  b.model.commit(fast);
  b.model.epoch_schedule(true, 14 * 512 + 300, 512);
  b.run();  // 13
  b.run();  // 14
  bool error = false;
  int dumps20 = 0, meas20 = 0;
  while (b.model.pop(kRingEvent, r)) error = error || (r.beat[2] == kEvChannelError && channel_of(r) == 20 && r.beat[1] == 14);
  while (b.model.pop(kRingDump, r)) dumps20 += channel_of(r) == 20;
  while (b.model.pop(kRingMeas, r)) meas20 += channel_of(r) == 20;
  check(error && dumps20 == 0 && meas20 == 0 && !b.model.view(20).enabled, "channel error at the second boundary");

  // front-end restart with a commit and a command pending
  b.model.commit(memory_commit(30, 40, 0x80000000u));
  b.model.command(0, 1, 2, 50, false, -1);
  b.run(kBlockLost);     // 15
  b.run(kBlockRestart);  // restart marker
  while (b.model.pop(kRingDump, r)) {
  }
  int seen[16] = {0};
  uint64_t mask = 0;
  bool fe_flags = true;
  uint64_t epoch_off = 0;
  while (b.model.pop(kRingEvent, r)) {
    if (r.beat[2] == kEvBlockLost) continue;
    seen[r.beat[2] & 15]++;
    fe_flags = fe_flags && flags_of(r) == 2 && r.beat[1] == 0;
    if (r.beat[2] == kEvFrontEndRestart) {
      mask = r.beat[3];
      epoch_off = r.beat[4];
    }
  }
  check(seen[kEvCommitCancelled] == 1 && seen[kEvCommandCancelled] == 1 && epoch_off == 1 &&
            seen[kEvFrontEndRestart] == 1 && fe_flags,
        "restart cancels and reports");
  check(mask == ((1ull << 0) | (1ull << 9)), "restart stops channels 0 and 9");
  b.next_block = 0;
  b.run();
  check(b.model.take_warnings().empty(), "block 0 after restart in sequence");
}


// ---------------------------------------------------------------- loop engine arithmetic

void test_loop_tables() {
  std::printf("loop engine tables against the specification\n");
  const int angles[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
  bool same = true;
  for (int i = 0; i < 16; ++i) same = same && cordic_constant(i) == angles[i];
  check(same, "CORDIC constants A_i");
  const int seeds[8] = {32514, 32018, 31536, 31069, 30615, 30175, 29747, 29331};
  same = true;
  for (int k = 0; k < 8; ++k) same = same && recip_table(k) == seeds[k];
  check(same && recip_table(63) == 16448 && recip_table(32) == 21732, "reciprocal seeds S[k]");
  const int logs[8] = {0, 1466, 2909, 4331, 5732, 7112, 8473, 9814};
  same = true;
  for (int k = 0; k < 8; ++k) same = same && log_table(k) == logs[k];
  check(same && log_table(63) == 64794 && log_table(64) == 65536 && log_table(40) == 45904,
        "logarithm table T[k]");
}

// angle error in units of 2^-16 cycle, wrapped
double angle_error(int angle, double exact_cycles) {
  double e = angle / 65536.0 - exact_cycles;
  e -= std::round(e);
  return std::fabs(e) * 65536.0;
}

// The constants' rounding adds up to 3.36 units and the last step leaves 0.32, and the
// truncating shifts add an error that falls with the vector's length.
double cordic_angle_tolerance(double radius) { return 3.7 + 65536.0 / radius; }
double cordic_gain_tolerance(double radius) { return 8.0 / radius; }

void test_cordic() {
  std::printf("CORDIC against atan2, tolerance 3.7 + 2^16 / |v| units of 2^-16 cycle\n");
  std::mt19937 rng(7);
  double worst_angle = 0.0;
  double worst_gain = 0.0;
  bool angle_ok = true;
  bool folded_ok = true;
  bool gain_ok = true;
  bool never_negative = true;
  for (int n = 0; n < 200000; ++n) {
    int64_t x, y;
    const int scale = int(rng() % 23) + 1;
    x = int64_t(int32_t(rng()) >> (31 - scale));
    y = int64_t(int32_t(rng()) >> (31 - scale));
    if (n < 8) {
      const int64_t corners[8][2] = {{8388607, 0}, {-8388608, 0}, {0, 8388607}, {0, -8388608},
                                     {-8388608, -8388608}, {8388607, 8388607}, {-8388608, 1},
                                     {1, -8388608}};
      x = corners[n][0];
      y = corners[n][1];
    }
    const double radius = std::hypot(double(x), double(y));
    const CordicResult full = cordic(x, y, true);
    const CordicResult half = cordic(x, y, false);
    never_negative = never_negative && full.magnitude >= 0 && full.magnitude < (int64_t(1) << 25);
    if (radius < 256.0) continue;
    const double exact = std::atan2(double(y), double(x)) / (2.0 * M_PI);
    const double error = angle_error(full.angle, exact);
    angle_ok = angle_ok && error <= cordic_angle_tolerance(radius);
    const double gain = std::fabs(full.magnitude / radius / 1.646760258 - 1.0);
    gain_ok = gain_ok && gain <= cordic_gain_tolerance(radius);
    if (radius >= 65536.0) {
      worst_angle = std::max(worst_angle, error);
      worst_gain = std::max(worst_gain, gain);
    }
    const double folded = std::atan(double(y) / double(x)) / (2.0 * M_PI);
    if (x != 0) folded_ok = folded_ok && angle_error(half.angle, folded) <= cordic_angle_tolerance(radius);
  }
  std::printf("  from |v| = 2^16: worst angle error %.2f units, worst gain error %.2e\n",
              worst_angle, worst_gain);
  check(angle_ok, "four-quadrant angle within tolerance");
  check(folded_ok, "folded angle within tolerance");
  check(gain_ok, "magnitude gain within 8 / |v|");
  check(never_negative, "magnitude in [0, 2^25)");
  const CordicResult zero = cordic(0, 0, true);
  check(zero.magnitude == 0 && (zero.angle & 0xffff) == 18182, "input (0, 0)");
}

void test_mac() {
  std::printf("MAC rounding\n");
  check(mac(3, 1, 0, 1) == 2 && mac(-3, 1, 0, 1) == -1, "half rounds toward plus infinity");
  check(mac(16777215, 16777215, 0, 0) == 281474943156225LL, "full-width product");
  check(mac(-16777216, -16777216, 0, 63) == 0 && mac(-16777216, 16777215, 5, 50) == 5,
        "shift of 50 and more");
  check(mac(1, 1, INT64_MAX, 0) == INT64_MIN, "sum wraps modulo 2^64");
  std::mt19937_64 rng(11);
  bool ok = true;
  for (int n = 0; n < 100000; ++n) {
    const int64_t a = int64_t(rng() % (1 << 25)) - (1 << 24);
    const int64_t b = int64_t(rng() % (1 << 25)) - (1 << 24);
    const int s = int(rng() % 40);
    const double exact = std::floor(double(a) * double(b) / std::ldexp(1.0, s) + 0.5);
    if (std::fabs(double(a) * double(b)) < 9.0e15) ok = ok && double(mac(a, b, 0, s)) == exact;
  }
  check(ok, "random products against floor(P / 2^s + 1/2)");
}

void test_recip() {
  std::printf("reciprocal seed and Newton step over every mantissa\n");
  double worst_seed = 0.0;
  double low = 0.0;
  double high = 0.0;
  for (uint32_t f = 0; f < 65536; ++f) {
    const uint64_t d = (uint64_t(1) << 16) | f;
    const RecipResult r = recip_seed(d);
    const double m = double(r.mantissa) / 65536.0;
    worst_seed = std::max(worst_seed, std::fabs(1.0 - m * double(r.seed) / 32768.0));
    const int64_t r1 = recip_newton(r.mantissa, r.seed);
    const double e = double(r1) * double(r.mantissa) * std::ldexp(1.0, -39) - 1.0;
    low = std::min(low, e);
    high = std::max(high, e);
  }
  std::printf("  seed error %.5f, Newton error %.3e to %.3e\n", worst_seed, low, high);
  check(worst_seed <= 0.00776, "seed relative error at most 0.00776");
  check(low >= -6.01e-5 && high <= 1.7e-7, "Newton error within -6.01e-5 .. +1.7e-7");
  const RecipResult z = recip_seed(0);
  check(z.zero && z.position == 0 && z.mantissa == 65536 && z.seed == 32514, "zero operand");
  const RecipResult small = recip_seed(5);
  check(small.position == 2 && small.mantissa == 5u << 14, "operand below 2^16");
  const RecipResult big = recip_seed((uint64_t(1) << 48) - 1);
  check(big.position == 47 && big.mantissa == 131071, "largest operand");
}

void test_log() {
  std::printf("logarithm over every mantissa at several positions\n");
  double worst = 0.0;
  const int positions[6] = {0, 5, 16, 17, 30, 47};
  for (int pi = 0; pi < 6; ++pi) {
    const int p = positions[pi];
    for (uint32_t f = 0; f < 65536; ++f) {
      uint64_t v;
      if (p >= 16) {
        v = (((uint64_t(1) << 16) | f) << (p - 16));
      } else {
        if (f & ((1u << (16 - p)) - 1)) continue;
        v = ((uint64_t(1) << 16) | f) >> (16 - p);
      }
      const LogResult r = log_level(v);
      const double exact = 2560.0 * std::log10(double(v));
      worst = std::max(worst, std::fabs(r.level - exact));
    }
  }
  std::printf("  worst error %.3f units of 1/256 dB\n", worst);
  check(worst <= 0.557, "level within 0.557 units");
  check(log_level(0).zero && log_level(0).level == 0, "zero operand");
  check(log_level((uint64_t(1) << 48) - 1).level == 36991, "largest operand 36991");
}

// ---------------------------------------------------------------- loop engine microprogram

// profile words of the specification's tracking example, with optional FLL and third order
void example_profile(uint32_t words[8], bool fll, bool third) {
  const uint32_t base[8] = {0x2EA0160D, 0, 0x00001E75, 0x12AA392F, 0x209A58A0, 0x03201E00, 0, 0};
  for (int k = 0; k < 8; ++k) words[k] = base[k];
  if (fll) words[1] |= 0x160C0000u;
  if (third) words[1] |= 0x0000160Du;  // K3 with the mantissa and shift of K1
}

struct LoopBench {
  Loop loop;
  int period = 100;
  int generation = 7;

  void init(uint32_t carrier, uint32_t code, int profile = 0) {
    LoopItem it;
    it.kind = kLoopItemInit;
    it.hw_loop = true;
    it.profile = profile;
    it.carrier_rate = carrier;
    it.code_rate = code;
    it.beat[0] = (3u << 8) | (uint64_t(generation) << 24);
    loop.process(it);
  }
  // taps 1 to 3 as (I, Q) pairs, early, prompt, late
  LoopOutput dump(const int64_t taps[6], int flags = 0, int profile = 0, int periods = 1, int length = 0) {
    LoopItem it;
    it.kind = kLoopItemRecord;
    it.hw_loop = true;
    it.profile = profile;
    it.int_periods = periods;
    it.ring = 0;
    it.beat[0] = 1 | (3u << 8) | (uint64_t(flags) << 16) | (uint64_t(generation) << 24);
    for (int t = 0; t < 3; ++t) {
      it.beat[3 + t] = uint64_t(uint32_t(int32_t(taps[2 * t]))) |
                       (uint64_t(uint32_t(int32_t(taps[2 * t + 1]))) << 32);
    }
    period = (period + (length > 0 ? length : periods)) & 0xffff;
    it.beat[7] = uint64_t(period);
    return loop.process(it);
  }
  LoopOutput prompt(double amplitude, double phase_cycles, double el = 0.0) {
    const int64_t i = std::llround(amplitude * std::cos(2 * M_PI * phase_cycles));
    const int64_t q = std::llround(amplitude * std::sin(2 * M_PI * phase_cycles));
    const int64_t taps[6] = {std::llround(i * (0.5 + el)), std::llround(q * (0.5 + el)), i, q,
                             std::llround(i * (0.5 - el)), std::llround(q * (0.5 - el))};
    return dump(taps);
  }
};

double folded_cycles(double c) {
  while (c > 0.25) c -= 0.5;
  while (c < -0.25) c += 0.5;
  return c;
}

void test_discriminators() {
  std::printf("discriminators against double-precision formulas\n");
  uint32_t words[8];
  example_profile(words, false, false);
  std::mt19937 rng(21);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  bool costas_ok = true, fll_ok = true, eml_ok = true;
  double worst_costas = 0, worst_fll = 0, worst_eml = 0;
  for (int n = 0; n < 2000; ++n) {
    LoopBench b;
    b.loop.set_profile(0, words);
    b.init(0, 107268000);
    const double amplitude = 20000.0 + 3.0e6 * uni(rng);
    const double phase = uni(rng);
    const double step = (uni(rng) - 0.5) * 0.49;  // within the quarter-cycle pull-in range
    b.prompt(amplitude, phase);
    const double el = (uni(rng) - 0.5) * 0.9;
    const double e_mag = amplitude * (0.5 + el), l_mag = amplitude * (0.5 - el);
    b.prompt(amplitude, phase + step, el);
    const LoopTrace &t = b.loop.trace();
    // Costas: tolerance of the CORDIC at this length, in units of 2^-16 cycle
    const double tol = 3.7 + 65536.0 / amplitude + 1.0;
    const double ec = std::fabs(t.ep / 65536.0 - folded_cycles(phase + step)) * 65536.0;
    worst_costas = std::max(worst_costas, ec);
    costas_ok = costas_ok && ec <= tol;
    // FLL: the folded phase advance between the two prompts
    const double ef = std::fabs(t.ef / 65536.0 - folded_cycles(step)) * 65536.0;
    worst_fll = std::max(worst_fll, ef);
    fll_ok = fll_ok && ef <= 8.0;
    // early minus late: 2^14 (|E| - |L|) / (|E| + |L|) within 4 units
    const double exact = 16384.0 * (e_mag - l_mag) / (e_mag + l_mag);
    const double ed = std::fabs(t.d - exact);
    worst_eml = std::max(worst_eml, ed);
    eml_ok = eml_ok && ed <= 4.0;
  }
  std::printf("  worst errors: Costas %.2f, FLL %.2f (2^-16 cycle), early minus late %.2f (2^-14)\n",
              worst_costas, worst_fll, worst_eml);
  check(costas_ok, "Costas within 4.7 + 2^16 / |P| units");
  check(fll_ok, "FLL within 8 units");
  check(eml_ok, "early minus late within 4 units");
}

void test_filter_steps() {
  std::printf("loop filter step responses against the continuous-time gains\n");
  const double fs = 40.96e6;
  const double hz = fs / 4294967296.0;  // one carrier rate LSB in Hz
  // second-order PLL, constant phase error, no FLL (the cross product is zero)
  uint32_t words[8];
  example_profile(words, false, false);
  LoopBench b;
  b.loop.set_profile(0, words);
  b.init(0, 107268000);
  const double e = 0.01;
  const double wn = 15.0 / 0.53;
  const double k1 = 1.414 * wn, k2 = 0.001 * wn * wn;
  bool pll_ok = true;
  for (int k = 0; k < 40; ++k) {
    const LoopOutput o = b.prompt(1.0e6, e);
    const double got = int32_t(o.command.carrier_rate) * hz;
    const double ep = b.loop.trace().ep / 65536.0;
    const double expected = ep * (k1 + k * k2);
    pll_ok = pll_ok && std::fabs(got - expected) <= 0.01 * std::fabs(expected) + 2 * hz;
  }
  check(pll_ok, "second-order PLL: F = e (K1 + k K2) within 1 %");

  // third order: the acceleration term grows with k(k-1)/2
  example_profile(words, false, true);
  LoopBench b3;
  b3.loop.set_profile(0, words);
  b3.init(0, 107268000);
  const double k3 = 525.0 * std::ldexp(1.0, 8 - 5) * fs / 4294967296.0;  // field of K1 reused
  bool third_ok = true;
  for (int k = 0; k < 40; ++k) {
    const LoopOutput o = b3.prompt(1.0e6, e);
    const double got = int32_t(o.command.carrier_rate) * hz;
    const double ep = b3.loop.trace().ep / 65536.0;
    const double expected = ep * (k1 + k * k2 + 0.5 * k * (k - 1) * k3);
    third_ok = third_ok && std::fabs(got - expected) <= 0.01 * std::fabs(expected) + 2 * hz;
  }
  check(third_ok, "third-order PLL adds the acceleration integral within 1 %");

  // FLL: a constant frequency moves VEL by KF times the phase advance per update
  example_profile(words, true, false);
  LoopBench bf;
  bf.loop.set_profile(0, words);
  bf.init(0, 107268000);
  bf.prompt(1.0e6, 0.0);
  const LoopOutput o1 = bf.prompt(1.0e6, 0.1);
  const double first = int32_t(o1.command.carrier_rate) * hz;
  const LoopOutput o2 = bf.prompt(1.0e6, 0.2);
  const double second = int32_t(o2.command.carrier_rate) * hz;
  // the first continuous update moves VEL by KF eF = 40 Hz/cycle * 0.1 cycle, which the
  // next command shows together with its own proportional term
  check(std::fabs(first - 0.1 * k1) <= 0.05, "proportional term of the first update");
  check(std::fabs(second - (0.1 * 40.0 + 0.1 * k2 + 0.2 * k1)) <= 0.05, "FLL moves VEL by KF eF");

  // DLL: a constant early-minus-late error moves the code rate by C1 D
  example_profile(words, false, false);
  LoopBench bd;
  bd.loop.set_profile(0, words);
  const uint32_t r0 = 107268000;
  bd.init(0, r0);
  const LoopOutput od = bd.prompt(1.0e6, 0.0, 0.1);
  const double dn = bd.loop.trace().d / 16384.0;
  const double chips = (double(od.command.code_rate) - r0) * fs / 4294967296.0;
  check(std::fabs(dn - 0.2 / 1.0) < 0.002, "D = (|E| - |L|) / (|E| + |L|)");
  check(std::fabs(chips - 3.0 * dn) <= 0.01 * 3.0 * dn + fs / 4294967296.0,
        "first-order DLL: code rate moves by C1 D within 1 %");

  // carrier aiding: a carrier change moves the code rate by the chip-to-carrier ratio
  LoopBench ba;
  ba.loop.set_profile(0, words);
  ba.init(uint32_t(int32_t(std::llround(1000.0 / hz))), r0);
  const LoopOutput oa = ba.prompt(1.0e6, 0.05);
  const double df = int32_t(oa.command.carrier_rate) * hz - 1000.0;
  const double aid = (double(oa.command.code_rate) - r0) * fs / 4294967296.0;
  check(std::fabs(aid - df / 1540.0) <= 1.0e-3 * std::fabs(df / 1540.0) + fs / 4294967296.0,
        "carrier aiding at 1/1540");
}

void test_bit_sync() {
  std::printf("bit synchronization on a synthetic bit stream\n");
  uint32_t words[8];
  example_profile(words, false, false);
  for (int edge = 0; edge < 20; edge += 7) {
    LoopBench b;
    b.loop.set_profile(0, words);
    b.init(0, 107268000);
    std::mt19937 rng(100 + edge);
    std::vector<int> sent;
    int position = 0;  // bit position of the current integration's end
    int sign = 1;
    bool aligned = false;
    int align_count = 0;
    bool declared = false;
    int declared_at = -1;
    int bits_done = 0;
    int bit_errors = 0;
    for (int k = 0; k < 2000; ++k) {
      // integration k ends at position (k + 1) mod 20 relative to the stream's start
      const int end = (k + 1) % 20;
      const int start = k % 20;
      if (start == edge) {
        sign = (rng() & 1) ? 1 : -1;
        if (declared) sent.push_back(sign < 0 ? 1 : 0);
      }
      (void)end;
      const LoopOutput o = b.prompt(1.0e6, sign > 0 ? 0.0 : 0.5);
      if (o.command.align) {
        aligned = true;
        align_count = o.command.int_count;
      }
      if (b.loop.trace().sync_declared) {
        declared = true;
        declared_at = k;
      }
      // a completed bit ends with this integration, whose sign is the bit's
      if (b.loop.trace().bit_done) {
        ++bits_done;
        if (b.loop.state(3).data_bit != (sign < 0) || !b.loop.state(3).data_valid) ++bit_errors;
      }
      position = b.loop.state(3).position;
    }
    const LoopState &s = b.loop.state(3);
    // dump k has bit position k, and a bit starting with integration e changes sign at the
    // boundary of dump e - 1
    const int expected_edge = (edge + 19) % 20;
    check(declared && s.sync, "sync declared");
    check(s.edge == expected_edge, "bit edge found at the transition position");
    check(aligned && align_count == 1, "realignment command with int_count 1 for N = 1");
    check(bits_done > 50 && bit_errors == 0, "every data bit after sync decoded");
    (void)declared_at;
    (void)position;
  }
}

// Windowed whole-cycle FLL: eF only at window ends, a bit change inside the window leaves
// the angle alone, the gain is applied once per window, and the gate drops it in PLL lock
void test_fll_window() {
  std::printf("windowed FLL and its gate\n");
  uint32_t words[8];
  example_profile(words, true, false);
  words[4] |= (1u << 24) | (3u << 26);  // whole cycle, window of 8 pairs
  LoopBench b;
  b.loop.set_profile(0, words);
  b.init(0, 107268000);
  const double step = 0.3;  // cycles per integration, beyond the folded range
  bool zero_between = true, ends_ok = true;
  int ends = 0;
  for (int k = 0; k < 33; ++k) {
    // a data bit change between integrations 12 and 13, inside the second window
    const double flip = k >= 13 ? 0.5 : 0.0;
    b.prompt(1.0e6, step * k + flip);
    const LoopTrace &t = b.loop.trace();
    if (k >= 1 && k % 8 == 0) {
      ++ends;
      const double e = std::fabs(t.ef / 65536.0 - step) * 65536.0;
      ends_ok = ends_ok && e <= 16.0;
    } else {
      zero_between = zero_between && t.ef == 0;
    }
  }
  check(ends == 4 && ends_ok, "eF at every eighth pair is the advance per integration, bit change or not");
  check(zero_between, "eF is 0 inside the window");

  // With the PLL gains at zero only the FLL moves VEL: one window end moves it by
  // 8 KF eF, KF.s being reduced by the window.
  const double hz = 40.96e6 / 4294967296.0;
  words[0] = 0;
  {
    LoopBench g;
    g.loop.set_profile(0, words);
    g.init(0, 107268000);
    double ef = 0.0;
    for (int k = 0; k <= 8; ++k) {
      const LoopOutput o = g.prompt(1.0e6, 0.1 * k);
      if (k == 8) ef = int(int16_t(uint16_t(o.beat[7] >> 48))) / 65536.0;
    }
    const double vel = double(g.loop.state(3).vel) / 65536.0 * hz;
    check(std::fabs(vel - 8.0 * 40.0 * ef) <= 0.01 * 8.0 * 40.0 * ef && std::fabs(ef - 0.1) < 0.001,
          "one window end moves VEL by 8 KF eF");
  }

  // the gate, in lock on a prompt that turns slowly enough to keep cos 2 phi high
  for (int gated = 0; gated < 2; ++gated) {
    if (gated) words[4] |= 1u << 25;
    LoopBench g;
    g.loop.set_profile(0, words);
    g.init(0, 107268000);
    // the windows end on prompts 8, 16, ..., so the eight turning prompts fill one
    for (int k = 0; k <= 80; ++k) g.prompt(1.0e6, 0.0);
    bool locked = g.loop.state(3).pll_lock;
    int reported = 0;
    for (int k = 1; k <= 8; ++k) {
      const LoopOutput o = g.prompt(1.0e6, 0.005 * k);
      locked = locked && g.loop.state(3).pll_lock;
      if (k == 8) reported = int(int16_t(uint16_t(o.beat[7] >> 48)));
    }
    const double vel = double(g.loop.state(3).vel) / 65536.0 * hz;
    if (gated) {
      check(locked && reported != 0 && vel == 0.0, "gated FLL reports eF and leaves VEL alone in lock");
    } else {
      check(locked && std::fabs(vel - 8.0 * 40.0 * reported / 65536.0) <= 0.02, "ungated FLL applies in lock");
    }
  }
}

// Realignment of N-period integrations: a period-level plant that starts each integration
// with the length the last command set, as the correlator does, and bits of 20 periods
void test_realign() {
  std::printf("edge search and realignment of 4- and 5-period integrations\n");
  for (int n = 4; n <= 5; ++n) {
    for (int offset = 0; offset < n; ++offset) {
      uint32_t words[8];
      example_profile(words, false, false);
      LoopBench b;
      b.loop.set_profile(0, words);
      b.init(0, 107268000);
      std::mt19937 rng(300 + 10 * n + offset);
      std::vector<int> bit_sign(4000);
      for (int &v : bit_sign) v = (rng() & 1) ? 1 : -1;
      // period p belongs to bit p / 20; the first boundary sits offset periods after an edge
      long start = 40 + offset;
      int length = n;
      bool declared = false, searched = false, short_seen = false;
      int misaligned = 0, aligned_boundaries = 0, bits_done = 0, bit_errors = 0;
      long sync_at = -1;
      for (int k = 0; k < 3000 && start + 20 < long(bit_sign.size()) * 20; ++k) {
        long sum = 0;
        for (long q = start; q < start + length; ++q) sum += bit_sign[q / 20];
        const int64_t i = 2000 * sum;
        const int64_t taps[6] = {i / 2, 0, i, 0, i / 2, 0};
        b.period = (b.period + length - n) & 0xffff;  // dump() adds n
        const LoopOutput o = b.dump(taps, 0, 0, n);
        const LoopTrace &t = b.loop.trace();
        searched = searched || t.search;
        short_seen = short_seen || t.short_integration;
        if (t.sync_declared) {
          declared = true;
          sync_at = start + length;
        }
        const long end = start + length;
        if (declared && sync_at >= 0 && end > sync_at + 20) {
          if (end % 20 == 0) ++aligned_boundaries;
          if ((start / 20) != ((end - 1) / 20)) ++misaligned;
        }
        if (t.bit_done && declared && end > sync_at) {
          ++bits_done;
          const int sent = bit_sign[(end - 1) / 20];
          if (b.loop.state(3).data_bit != (sent < 0) || !b.loop.state(3).data_valid) ++bit_errors;
        }
        start = end;
        length = (o.command.has_command && o.command.align) ? o.command.int_count : n;
      }
      const std::string tag = " (N = " + std::to_string(n) + ", offset " + std::to_string(offset) + ")";
      check(searched && short_seen, ("edge search on short integrations" + tag).c_str());
      check(declared && b.loop.state(3).sync, ("sync declared" + tag).c_str());
      check(misaligned == 0 && aligned_boundaries > 20, ("integrations on bit edges after sync" + tag).c_str());
      check(bits_done > 20 && bit_errors == 0, ("data bits decoded" + tag).c_str());
    }
  }
}

// C/N0 estimate: constants, one window against the formula in double precision, the mean
// error of many windows of Gaussian prompts, noise alone, and the windows of the edge search
void test_cn0() {
  std::printf("C/N0 estimate on the prompt envelope\n");
  const int table[11] = {0, 2183, 730, 315, 148, 72, 35, 17, 9, 4, 2};
  bool same = true;
  for (int v = 0; v < 11; ++v) same = same && window_bias(v) == table[v];
  check(same, "window bias B[v]");
  check(length_offset(1) == 0 && length_offset(2) == 771 && length_offset(10) == 2560 && length_offset(20) == 3331,
        "offset 2560 log10(N) of a window of one-period integrations");
  check(window_extension(1) == 3 && window_extension(2) == 2 && window_extension(3) == 1 &&
            window_extension(4) == 1 && window_extension(5) == 0 && window_extension(20) == 0,
        "window extension, the largest e of 3 or less with 2^e L <= 8");

  // the example profile: 1 ms, cn0_window 5, so windows of 256 updates
  uint32_t words[8];
  example_profile(words, false, false);
  const int updates = 256;
  std::mt19937 rng(45);
  std::normal_distribution<double> normal(0.0, 1.0);
  bool formula_ok = true;
  double worst = 0.0;
  double sum_error = 0.0;
  int windows = 0;
  for (int trial = 0; trial < 100; ++trial) {
    LoopBench b;
    b.loop.set_profile(0, words);
    b.init(0, 107268000);
    // 45 dB-Hz at 1 ms: amplitude over noise per component is sqrt(2 C/N0 T)
    const double noise = 4000.0 + 100.0 * (trial % 7);
    const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, 4.5) * 1.0e-3);
    const int64_t lead[6] = {0, 0, int64_t(amplitude), 0, 0, 0};
    b.dump(lead);
    double envelope = 0.0, power = 0.0;
    int closed = 0;
    for (int k = 0; k <= updates; ++k) {
      const double phase = 0.02 * normal(rng);
      const double sign = (rng() & 1) ? 1.0 : -1.0;
      const int64_t i = std::llround(sign * amplitude * std::cos(2 * M_PI * phase) + noise * normal(rng));
      const int64_t q = std::llround(sign * amplitude * std::sin(2 * M_PI * phase) + noise * normal(rng));
      const int64_t taps[6] = {i / 2, q / 2, i, q, i / 2, q / 2};
      b.dump(taps);
      // the window of the first 256 is evaluated at the update after it
      closed += b.loop.trace().window_closed;
      if (k < updates) {
        envelope += std::hypot(double(i), double(q)) / updates;
        power += (double(i) * i + double(q) * q) / updates;
      }
    }
    const double exact = 10.0 * std::log10((2.0 * envelope * envelope - power) / (2.0 * (power - envelope * envelope))) +
                         30.0 - table[8] / 256.0;
    const double got = b.loop.state(3).cn0 / 256.0;
    const double e = std::fabs(got - exact);
    worst = std::max(worst, e);
    // The CORDIC's gain error and the rounded squares move the estimate by a few
    // hundredths of a dB; the envelope correction adds about 0.03 dB at 45 dB-Hz.
    formula_ok = formula_ok && closed == 1 && b.loop.trace().window_closed && e <= 0.08;
    sum_error += got - 45.0;
    ++windows;
  }
  const double mean_error = sum_error / windows;
  std::printf("  worst difference from the formula %.4f dB, mean error of %d windows at 45 dB-Hz %+.3f dB\n",
              worst, windows, mean_error);
  check(formula_ok, "one window of 256 updates within 0.08 dB of the formula, closed at the update after it");
  // the specification gives -0.01 dB and 0.41 dB for one window; 100 windows average to 0.04 dB
  check(std::fabs(mean_error + 0.01) < 0.15, "mean error of 100 windows at 45 dB-Hz");

  // the envelope correction: the ends the specification gives, never rising
  bool falling = true;
  for (int k = 1; k < kEnvelopeSteps; ++k) falling = falling && envelope_correction(k) <= envelope_correction(k - 1);
  check(envelope_correction(0) == 2362 && envelope_correction(kEnvelopeSteps - 1) == 6 &&
            envelope_correction(kEnvelopeSteps) == 0 && falling,
        "envelope correction falls from 2362 to 6, 0 past its end");

  // noise alone: the specification gives about half the windows at 0 and none at 30 dB-Hz
  int zero = 0, high = 0;
  for (int trial = 0; trial < 100; ++trial) {
    LoopBench b;
    b.loop.set_profile(0, words);
    b.init(0, 107268000);
    const int64_t lead[6] = {0, 0, 4000, 0, 0, 0};
    b.dump(lead);
    for (int k = 0; k <= updates; ++k) {
      const int64_t i = std::llround(4000.0 * normal(rng)), q = std::llround(4000.0 * normal(rng));
      const int64_t taps[6] = {i / 2, q / 2, i, q, i / 2, q / 2};
      b.dump(taps);
    }
    const int cn0 = b.loop.state(3).cn0;
    zero += cn0 == 0;
    high += cn0 >= 32 * 256;
  }
  std::printf("  noise alone at 1 ms: %d of 100 windows read 0, %d reach 32 dB-Hz\n", zero, high);
  check(zero >= 30 && zero <= 70 && high == 0, "noise alone: about half the windows at 0, none at 32 dB-Hz");

  // a discontinuity empties the window, so 256 more updates are needed
  {
    LoopBench b;
    b.loop.set_profile(0, words);
    b.init(0, 107268000);
    const int64_t taps[6] = {50000, 0, 100000, 0, 50000, 0};
    int closed = 0;
    for (int k = 0; k < 20; ++k) b.dump(taps);
    b.period = (b.period + 3) & 0xffff;
    for (int k = 0; k <= updates; ++k) {
      b.dump(taps);
      closed += b.loop.trace().window_closed;
    }
    check(closed == 0, "no window closes within 257 dumps of a discontinuity");
    b.dump(taps);
    check(b.loop.trace().window_closed, "the window is evaluated at the update after its 256th");
  }

  // 4-period integrations with bits on: none counts before bit sync, and the edge search's
  // one-period integrations fill windows of 256 with the offset 10 log10(4)
  {
    uint32_t four[8];
    example_profile(four, false, false);
    four[5] = (four[5] & 0xffff0000u) | uint32_t(std::lround(-10.0 * std::log10(4.0e-3) * 256.0));
    LoopBench b;
    b.loop.set_profile(0, four);
    b.init(0, 107268000);
    const double noise = 4000.0;
    const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, 4.5) * 1.0e-3);
    int length = 4, searched = 0, closed_long = 0, closed = 0;
    double estimate = 0.0;
    for (int k = 0; k < 1400 && closed == 0; ++k) {
      const double scale = std::sqrt(double(length));
      const double sign = (rng() & 1) ? 1.0 : -1.0;
      const int64_t i = std::llround(sign * amplitude * length + noise * scale * normal(rng));
      const int64_t q = std::llround(noise * scale * normal(rng));
      const int64_t taps[6] = {i / 2, q / 2, i, q, i / 2, q / 2};
      const LoopOutput out = b.dump(taps, 0, 0, 4, length);
      if (b.loop.trace().window_closed) {
        if (length == 4) ++closed_long;
        else ++closed;
        estimate = b.loop.state(3).cn0 / 256.0;
      }
      searched += length == 1;
      length = (out.has_command && out.command.align) ? out.command.int_count : 4;
    }
    std::printf("  edge search at N = 4: %d one-period updates, estimate %.2f dB-Hz for 45\n", searched, estimate);
    check(closed_long == 0 && closed == 1 && std::fabs(estimate - 45.0) < 2.0,
          "edge-search windows at N = 4 give C/N0 before bit sync, with their own offset");
  }
}

// the loop engine inside the full model: loop-init at a commit, commands at the next visit,
// loop fields in the records, a mode change and a stale command
void test_model_loop() {
  std::printf("hardware loops inside the full model\n");
  Bench b;
  b.model.set_option(kOptLoopEngine, 1);
  uint32_t words[8];
  example_profile(words, false, false);
  b.model.set_profile(2, words);
  Signal mem;
  mem.mem_code = true;
  mem.length = 256;
  b.model.set_signal(1, mem);
  b.code_i = 2;
  b.code_q = -3;
  Commit c = memory_commit(4, 1, 0x80000000u);  // one period and one dump per block
  c.cfg.loop_mode = 1;
  c.cfg.loop_profile = 2;
  c.track.carrier_rate = 5000;
  check(b.model.commit(c) == kCommitOk, "hardware-loop commit accepted");
  check(b.model.command(4, 1, 1, 3, false, -1) == kCommandNotEnabled, "channel not enabled yet");
  b.run();
  b.run();  // block 1: commit, loop-init from the committed rates
  check(b.model.loop().state(4).valid && b.model.loop().state(4).fref == 5000, "loop-init at the commit");
  check(b.model.command(4, 1, 1, 3, false, -1) == kCommandHardwareLoop, "host command refused");
  b.run();  // block 2: first dump, a PLL-only update
  Record r;
  while (b.model.pop(kRingEvent, r)) {
  }
  check(b.model.pop(kRingDump, r) && (r.beat[7] >> 16) != 0 && ((r.beat[7] >> 48) & 0xffff) == 0,
        "dump carries Costas and DLL results, no FLL result on the first update");
  const uint32_t f1 = b.model.view(4).carrier_rate;
  check(f1 == 5000, "rates hold until the next visit");
  b.run();  // block 3: the command applies, then the second dump
  check(b.model.view(4).carrier_rate != 5000, "loop command applied at the next visit");
  check(b.model.pop(kRingDump, r) && b.model.loop().trace().continuous && b.model.loop().trace().full,
        "second dump is a continuous full update");

  // back to software loops at block 5
  const int generation = b.model.view(4).generation;
  b.model.loop_mode_at(4, false, 5);
  b.run();  // block 4
  b.run();  // block 5
  bool mode_event = false;
  while (b.model.pop(kRingEvent, r)) {
    if (r.beat[2] == kEvLoopMode && r.beat[1] == 5 && r.beat[3] == 0 && generation_of(r) == ((generation + 1) & 255))
      mode_event = true;
  }
  check(mode_event, "loop-mode event with the new generation");
  while (b.model.pop(kRingDump, r)) {
    if (r.beat[1] / 512 == 5) check((r.beat[7] >> 16) == 0, "software-loop dump has zero loop results");
  }
  const uint32_t held = b.model.view(4).carrier_rate;
  b.run();
  check(b.model.view(4).carrier_rate == held, "no loop command in software loops");
  check(b.model.command(4, 7, 7, 7, false, -1) == kCommandOk, "host command accepted again");
  check(b.model.take_warnings().empty(), "no model warnings");
}

// a front-end restart with a loop command and loop-mode changes pending: the
// slot cleared, the cancels in order with the front-end flag, mode and
// generation kept, and no cancel left for a later commit
void test_model_loop_restart() {
  std::printf("front-end restart with hardware loops\n");
  for (int report = 0; report <= 1; ++report) {
    Bench b;
    b.model.set_option(kOptLoopEngine, 1);
    b.model.set_option(kOptRestartLoopCommandEvent, report);
    uint32_t words[8];
    example_profile(words, false, false);
    b.model.set_profile(2, words);
    Signal mem;
    mem.mem_code = true;
    mem.length = 256;
    b.model.set_signal(1, mem);
    b.code_i = 2;
    b.code_q = -3;
    Commit hw = memory_commit(4, 1, 0x80000000u);
    hw.cfg.loop_mode = 1;
    hw.cfg.loop_profile = 2;
    hw.track.carrier_rate = 5000;
    Commit sw = memory_commit(7, 1, 0x80000000u);
    sw.cfg.loop_profile = 2;
    check(b.model.commit(hw) == kCommitOk && b.model.commit(sw) == kCommitOk, "two commits accepted");
    b.run();
    b.run();  // block 1: both commits
    b.run();  // block 2: the hardware-loop channel dumps
    check(b.model.view(4).command_pending, "loop command pending after the dump");
    check(b.model.command(7, 11, 12, 40, false, -1) == kCommandOk, "host command on the software channel");
    const int generation4 = b.model.view(4).generation;
    const int generation7 = b.model.view(7).generation;
    b.model.loop_mode_at(7, true, b.model.next_block());
    b.model.loop_mode_at(4, false, b.model.next_block());
    Record r;
    while (b.model.pop(kRingEvent, r)) {
    }
    b.run(kBlockRestart);
    std::vector<Record> events;
    while (b.model.pop(kRingEvent, r)) events.push_back(r);
    const size_t want = report ? 5 : 4;
    bool order = events.size() == want;
    size_t k = 0;
    if (order && report) {
      order = events[k].beat[2] == kEvCommandCancelled && channel_of(events[k]) == 4 &&
              generation_of(events[k]) == generation4;
      ++k;
    }
    if (order) {
      order = events[k].beat[2] == kEvCommandCancelled && channel_of(events[k]) == 7 &&
              events[k + 1].beat[2] == kEvLoopMode && channel_of(events[k + 1]) == 4 &&
              events[k + 1].beat[3] == 0 && generation_of(events[k + 1]) == generation4 &&
              events[k + 2].beat[2] == kEvLoopMode && channel_of(events[k + 2]) == 7 &&
              events[k + 2].beat[3] == 1 && generation_of(events[k + 2]) == generation7 &&
              events[k + 3].beat[2] == kEvFrontEndRestart && events[k + 3].beat[3] == 0x90;
    }
    for (const Record &e : events) order = order && flags_of(e) == 2 && e.beat[1] == 0;
    check(order, report ? "restart: command cancels, loop-mode cancels, restart, loop command reported"
                        : "restart: command cancel, loop-mode cancels, restart, loop command cleared silently");
    check(!b.model.view(4).command_pending && !b.model.view(7).command_pending, "restart clears the pending slot");
    check(b.model.view(4).hw_loop && !b.model.view(7).hw_loop, "cancelled changes keep the modes");
    check(b.model.view(4).generation == generation4 && b.model.view(7).generation == generation7,
          "cancelled changes keep the generations");

    // a commit after the restart finds no command to cancel
    b.next_block = 0;
    Commit again = memory_commit(4, 1, 0x80000000u);
    again.cfg.loop_mode = 1;
    again.cfg.loop_profile = 2;
    check(b.model.commit(again) == kCommitOk, "commit after the restart accepted");
    b.run();
    b.run();
    bool cancelled = false, applied = false, mode = false;
    while (b.model.pop(kRingEvent, r)) {
      cancelled = cancelled || r.beat[2] == kEvCommandCancelled;
      applied = applied || (r.beat[2] == kEvCommitApplied && channel_of(r) == 4 && r.beat[1] == 1);
      mode = mode || r.beat[2] == kEvLoopMode;
    }
    check(applied && !cancelled && !mode, "commit after the restart: applied, no cancel, no mode change");
    check(b.model.take_warnings().empty(), "no model warnings");
  }
}
}  // namespace

int main(int argc, char **argv) {
  const int seeds = argc > 1 ? std::atoi(argv[1]) : 40;
  test_tables();
  test_ca();
  test_reload();
  test_boc_formula();
  test_constant_dump();
  test_saturation();
  test_events();
  test_loop_tables();
  test_cordic();
  test_mac();
  test_recip();
  test_log();
  test_discriminators();
  test_filter_steps();
  test_bit_sync();
  test_fll_window();
  test_realign();
  test_cn0();
  test_model_loop();
  test_model_loop_restart();
  std::printf("brute-force comparison, %d seeds\n", seeds);
  for (int s = 1; s <= seeds; ++s) test_brute_force(unsigned(s));
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
