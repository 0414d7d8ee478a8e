// Self-checks of the reference model against hand-computed cases and a brute-force sum

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "mgb_model.h"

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

void test_tables() {
  std::printf("sin/cos table\n");
  for (int k = 0; k < 16; ++k) {
    const double angle = 2.0 * M_PI * (k + 0.5) / 16.0;
    check(Model::sin_table(k) == int(std::lround(3.0 * std::sin(angle))), "sine entry");
    check(Model::cos_table(k) == int(std::lround(3.0 * std::cos(angle))), "cosine entry");
  }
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
  // k = 0: COS 3, SIN 1, so WI = 3 + 1 = 4 and WQ = 3 - 1 = 2 for each of 512 samples
  check(r.beat[1] == 1024, "boundary sample index 1024");
  for (int t = 0; t < 5; ++t) check(field_i(r, t) == 2048 && field_q(r, t) == 1024, "tap sums 2048, 1024");
  check(r.beat[7] == 102, "period index 102");
  check(flags_of(r) == 0 && generation_of(r) == 1 && channel_of(r) == 5, "dump header");
  check(!b.model.pop(kRingDump, r), "no other dump");

  // level -15 +15 at k = 0: WI = -45 + 15 = -30, WQ = 45 + 15 = 60
  b.code_i = -8;
  b.code_q = 7;
  b.run();  // block 3
  check(b.model.pop(kRingDump, r) && r.beat[1] == 1536 && field_i(r, 0) == 2048, "block 2 dumped at 1536");
  b.run();  // block 4
  check(b.model.pop(kRingDump, r) && field_i(r, 0) == -30 * 512 && field_q(r, 4) == 60 * 512, "signed levels");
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
  b.code_i = 7;  // +15
  b.code_q = 7;  // +15, WI = 60, WQ = 30
  Commit c = memory_commit(0, 0, 0x80000000u);  // 2^21 samples per period = 4096 blocks
  c.cfg.int_periods = 2;
  c.track.int_count = 1;
  b.model.commit(c);
  // boundary at sample 0, next at 2^22 samples: 60 * 2^22 passes 2^27 - 1 at sample 2236963
  for (int k = 0; k < 8193; ++k) b.run();
  Record r;
  check(b.model.pop(kRingDump, r), "dump after two periods");
  check(r.beat[1] == (uint64_t(1) << 22), "boundary at 2^22");
  check(field_i(r, 0) == kAccMax && field_q(r, 0) == 30LL * (1 << 22), "I clamped, Q exact");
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
      const int k = int((phi >> 28) & 15);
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
  std::printf("brute-force comparison, %d seeds\n", seeds);
  for (int s = 1; s <= seeds; ++s) test_brute_force(unsigned(s));
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
