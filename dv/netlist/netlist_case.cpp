// Stimulus and expected records of the top-level netlist test
//
// We generate one C/A satellite with the front-end model, commit one channel
// onto it, and run the reference model over the same samples. The testbench
// replays the samples and the register writes and compares what the engine
// writes to memory with the records written here.

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "mgb_model.h"

extern "C" {
int mgb_fe_create(double sample_rate_hz, unsigned seed);
int mgb_fe_sat_ca(int handle, int sat, int prn);
int mgb_fe_sat_signal(int handle, int sat, double cn0_dbhz, double chip_rate_hz,
                      double code_phase_chips, double carrier_phase_cycles, int data_on,
                      int chips_per_bit);
int mgb_fe_sat_dynamics(int handle, int sat, double doppler_hz, double rate_hz_s,
                        double jerk_hz_s2, long long at_index);
int mgb_fe_next(int handle);
void mgb_fe_accept(int handle);
int mgb_fe_truth(int handle, int sat, long long index, double *code_phase, double *code_chips,
                 double *carrier_phase, double *doppler_hz, double *code_rate_hz, int *data);
int mgb_fe_ca_g2_init(int prn);
}

namespace {

// Case
// The front end runs fast against the core in the testbench, so the case
// models 2.048 Msps and one C/A period spans four blocks.
constexpr double kSampleRate = 2.048e6;
constexpr double kChipRate = 1.023e6;
constexpr int kMaxBlocks = 20;
constexpr int kChannel = 5;
constexpr int kPrn = 7;
constexpr uint64_t kCommitBlock = 3;
constexpr uint64_t kEpochStart = 6 * mgb::kBlockSamples + 100;
constexpr uint32_t kEpochPeriod = 1024;

// Registers
constexpr uint32_t kRegEpochStartLo = 0x0130;
constexpr uint32_t kRegEpochStartHi = 0x0134;
constexpr uint32_t kRegEpochPeriod = 0x0138;
constexpr uint32_t kRegEpochCtrl = 0x013C;
constexpr uint32_t kRegStageCfg = 0x0200;
constexpr uint32_t kRegSignal = 0x0400;
constexpr uint32_t kRegCommit = 0x0258;

struct Write {
  uint32_t addr;
  uint32_t data;
};

uint32_t rate_of(double hz) {
  return uint32_t(int64_t(std::llround(hz / kSampleRate * 4294967296.0)));
}

void fail(const std::string &text) {
  std::fprintf(stderr, "netlist_case: %s\n", text.c_str());
  std::exit(1);
}

FILE *open_file(const std::string &path) {
  FILE *file = std::fopen(path.c_str(), "w");
  if (file == nullptr) fail("cannot write " + path);
  return file;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 3) fail("usage: netlist_case OUT_DIR BLOCKS");
  const std::string out = argv[1];
  const int blocks = std::atoi(argv[2]);
  if (blocks < 8 || blocks > kMaxBlocks) fail("BLOCKS must be 8 to 20");

  // Front end
  const int fe = mgb_fe_create(kSampleRate, 31);
  if (mgb_fe_sat_ca(fe, 0, kPrn) != 0 ||
      mgb_fe_sat_signal(fe, 0, 48.0, kChipRate, 211.3, 0.2, 0, 20460) != 0 ||
      mgb_fe_sat_dynamics(fe, 0, 1250.0, 0.0, 0.0, -1) != 0)
    fail("front-end setup refused");
  const int samples = blocks * mgb::kBlockSamples;
  std::vector<uint8_t> packed(samples);
  for (int k = 0; k < samples; ++k) {
    packed[k] = uint8_t(mgb_fe_next(fe));
    mgb_fe_accept(fe);
  }

  // Signal table entry 0, the GPS C/A code
  mgb::Signal signal;
  signal.length = 1023;
  signal.l1_length = 10;
  signal.l1_taps = 0x204;
  signal.l2_length = 10;
  signal.l2_taps = 0x3a6;

  // Commit on the satellite's truth at the first sample of the commit block
  double code_phase, code_chips, carrier_phase, doppler, code_rate;
  int data;
  if (mgb_fe_truth(fe, 0, int64_t(kCommitBlock * mgb::kBlockSamples), &code_phase, &code_chips,
                   &carrier_phase, &doppler, &code_rate, &data) != 0)
    fail("front-end truth unavailable");
  mgb::Commit commit;
  commit.channel = kChannel;
  commit.start = true;
  commit.target = kCommitBlock;
  commit.cfg.signal = 0;
  commit.cfg.int_periods = 1;
  const int offsets[mgb::kTaps] = {-256, -128, 0, 128, 256};
  for (int t = 0; t < mgb::kTaps; ++t) commit.cfg.tap_offset[t] = offsets[t];
  commit.cfg.lfsr1_init = 0x3ff;
  commit.cfg.lfsr2_init = uint32_t(mgb_fe_ca_g2_init(kPrn));
  mgb::encode_cfg(commit.cfg, commit.cfg_words);
  mgb::Track &track = commit.track;
  track.code_index = uint32_t(std::floor(code_phase));
  track.code_frac = uint32_t(int64_t((code_phase - std::floor(code_phase)) * 4294967296.0));
  track.code_rate = rate_of(code_rate);
  track.carrier_rate = rate_of(doppler);
  track.carrier_phase = uint64_t((carrier_phase - std::floor(carrier_phase)) * 4294967296.0);
  track.int_count = 1;
  track.period_index = 0;

  mgb::Model model;
  model.set_signal(0, signal);
  const mgb::LfsrState lfsr =
      model.lfsr_behind(0, commit.cfg.lfsr1_init, commit.cfg.lfsr2_init, track.code_index);
  track.lfsr1_state = lfsr.state1;
  track.lfsr2_state = lfsr.state2;
  track.lfsr1_count = lfsr.count1;
  track.lfsr2_count = lfsr.count2;

  // Register writes, in order, before the first sample
  std::vector<Write> writes;
  const uint32_t signal_words[8] = {0, signal.length, uint32_t(signal.l1_length), signal.l1_taps,
                                    signal.l1_reload, uint32_t(signal.l2_length), signal.l2_taps,
                                    signal.l2_reload};
  for (int k = 0; k < 8; ++k) writes.push_back({kRegSignal + 4u * k, signal_words[k]});
  writes.push_back({kRegEpochStartLo, uint32_t(kEpochStart)});
  writes.push_back({kRegEpochStartHi, uint32_t(kEpochStart >> 32)});
  writes.push_back({kRegEpochPeriod, kEpochPeriod});
  writes.push_back({kRegEpochCtrl, 1});
  for (int k = 0; k < 8; ++k) writes.push_back({kRegStageCfg + 4u * k, commit.cfg_words[k]});
  const uint32_t stage[] = {track.code_index,
                            track.code_frac,
                            track.code_rate,
                            track.carrier_rate,
                            uint32_t(track.carrier_phase),
                            uint32_t(track.carrier_phase >> 32),
                            track.lfsr1_state,
                            track.lfsr2_state,
                            track.lfsr1_count,
                            track.lfsr2_count,
                            uint32_t(track.int_count),
                            uint32_t(track.period_index),
                            uint32_t(kCommitBlock),
                            uint32_t(kCommitBlock >> 32)};
  for (size_t k = 0; k < sizeof(stage) / sizeof(stage[0]); ++k)
    writes.push_back({kRegStageCfg + 0x20u + 4u * uint32_t(k), stage[k]});
  writes.push_back({kRegCommit, (1u << 8) | kChannel});

  // Reference model over the same requests and samples
  model.epoch_schedule(true, kEpochStart, kEpochPeriod);
  if (model.commit(commit) != mgb::kCommitOk) fail("model refused the commit");
  for (int b = 0; b < blocks; ++b) {
    for (int w = 0; w < mgb::kBlockSamples / 8; ++w) {
      uint64_t word = 0;
      for (int lane = 0; lane < 8; ++lane) {
        const uint8_t s = packed[b * mgb::kBlockSamples + w * 8 + lane];
        const uint64_t byte = uint64_t(((s & 0xf) << 4) | (s >> 4));
        word |= byte << (8 * lane);
      }
      model.put_word(uint64_t(b) * (mgb::kBlockSamples / 8) + uint64_t(w), word);
    }
    model.block(mgb::kBlockReady, uint64_t(b));
  }
  const std::string warnings = model.take_warnings();
  if (!warnings.empty()) fail("model warnings: " + warnings);

  // Samples, one a line, I in the high nibble as on the port
  FILE *file = open_file(out + "/samples.hex");
  for (int k = 0; k < samples; ++k) std::fprintf(file, "%02x\n", packed[k]);
  std::fclose(file);

  // Register writes after their count, address in bits 47:32
  file = open_file(out + "/writes.hex");
  std::fprintf(file, "%012zx\n", writes.size());
  for (const Write &write : writes) std::fprintf(file, "%04x%08x\n", write.addr, write.data);
  std::fclose(file);

  // Expected records: the number of blocks, the counts of rings 0 to 2,
  // then their beats
  std::vector<mgb::Record> records[3];
  for (int r = 0; r < 3; ++r) {
    mgb::Record record;
    while (model.pop(r, record)) records[r].push_back(record);
  }
  file = open_file(out + "/expect.hex");
  std::fprintf(file, "%016llx\n", (unsigned long long)blocks);
  for (int r = 0; r < 3; ++r) std::fprintf(file, "%016llx\n", (unsigned long long)records[r].size());
  for (int r = 0; r < 3; ++r)
    for (const mgb::Record &record : records[r])
      for (int beat = 0; beat < 8; ++beat)
        std::fprintf(file, "%016llx\n", (unsigned long long)record.beat[beat]);
  std::fclose(file);

  std::printf("netlist case: %d samples, %zu writes, %zu dumps, %zu measurements, %zu events\n",
              samples, writes.size(), records[0].size(), records[1].size(), records[2].size());
  return 0;
}
