// Transaction-level reference model of the tracking path

#ifndef MGB_MODEL_H
#define MGB_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "mgb_model_loop.h"

namespace mgb {

constexpr int kChannels = 64;
constexpr int kTaps = 5;
constexpr int kLanes = 8;
constexpr int kBlockSamples = 512;
constexpr int kGroups = 64;
constexpr int kCommitEntries = 8;
constexpr int kSignals = 8;
constexpr int kCodeMemBits = 131072;
constexpr int32_t kAccMax = (1 << 27) - 1;
constexpr int32_t kAccMin = -(1 << 27);

enum Ring { kRingDump = 0, kRingMeas = 1, kRingEvent = 2, kRingSnapshot = 3, kNumRings = 4 };
enum BlockKind { kBlockReady = 0, kBlockLost = 1, kBlockRestart = 2 };

enum EventCode {
  kEvCommitApplied = 1,
  kEvCommitLate = 2,
  kEvCommitCancelled = 3,
  kEvCommandApplied = 4,
  kEvCommandStale = 5,
  kEvCommandCancelled = 6,
  kEvBlockLost = 7,
  kEvChannelError = 8,
  kEvFrontEndRestart = 9,
  kEvLoopMode = 11
};

// Refusal codes returned when a request is posted
enum CommitStatus { kCommitOk = 0, kCommitBusy = 1, kCommitFull = 2, kCommitInvalid = 3 };
enum CommandStatus { kCommandOk = 0, kCommandNotEnabled = 1, kCommandHardwareLoop = 2 };

// Options for the records that another unit may own
enum Option {
  kOptBlockLostEvent = 0,    // emit event 7 for every lost block
  kOptEpochOffEvent = 1,     // mark a cancelled schedule on restart markers (event 9, beat 4)
  kOptCheckClosedForm = 2,   // compare stepped NCOs with closed form
  kOptRestartEvents = 3,     // emit events 3, 6, 11 and 9 at a front-end restart
  kOptLoopEngine = 4,        // pass records through the loop engine and apply its commands
  kOptLoopStaleEvent = 5,    // report a loop command whose generation is stale (event 5)
  kOptChannels = 6,          // channels of the build under test, up to kChannels
  kOptCommitEntries = 7,     // commit entries of the build under test, up to kCommitEntries
  kOptRestartLoopCommandEvent = 8,  // report a loop command cleared by a front-end restart (event 6)
  kNumOptions = 9
};

struct Signal {
  bool mem_code = false;
  int boc_k = 0;
  int boc_cos = 0;
  uint32_t length = 1023;
  int l1_length = 10;
  uint32_t l1_taps = 0;
  uint32_t l1_reload = 0;
  int l2_length = 0;
  uint32_t l2_taps = 0;
  uint32_t l2_reload = 0;
};

struct ChanCfg {
  int signal = 0;
  int int_periods = 1;
  int tap_offset[kTaps] = {0, 0, 0, 0, 0};
  uint32_t lfsr1_init = 0;
  uint32_t lfsr2_init = 0;
  uint32_t mem_base = 0;
  int loop_profile = 0;
  int loop_mode = 0;
};

// 256-bit configuration word, eight 32-bit words, word 0 holds bits 31..0
ChanCfg decode_cfg(const uint32_t words[8]);
void encode_cfg(const ChanCfg &cfg, uint32_t words[8]);

struct Track {
  uint32_t code_index = 0;
  uint32_t code_frac = 0;
  uint32_t code_rate = 0;
  uint32_t carrier_rate = 0;
  uint64_t carrier_phase = 0;
  uint32_t lfsr1_state = 0;
  uint32_t lfsr2_state = 0;
  uint32_t lfsr1_count = 0;
  uint32_t lfsr2_count = 0;
  int int_count = 1;
  int period_index = 0;
};

struct LfsrState {
  uint32_t state1 = 0;
  uint32_t state2 = 0;
  uint32_t count1 = 0;
  uint32_t count2 = 0;
};

struct Record {
  int ring = 0;
  uint64_t beat[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int64_t group = 0;  // step of the block stream that produced it
  int channel = -1;   // visit channel, -1 for block-level records
  // Rates of the loop fields that the record's item carries, given for dumps
  // only: the rates in force before the commit for a truncated dump, the
  // visit's rates for any other
  bool rates = false;
  uint32_t carrier_rate = 0;
  uint32_t code_rate = 0;
};

// Code generator state: LFSR pair at a chip and the chip stream ahead of it
struct CodeGen {
  LfsrState lfsr;
  uint32_t index = 0;       // chip index in the period of the next chip to emit
  int64_t next_pos = 0;     // absolute position of the next chip to emit
  int64_t base_pos = 0;     // absolute position of chips.front()
  std::deque<uint8_t> chips;
};

struct Commit {
  int channel = 0;
  bool start = false;
  uint64_t target = 0;
  ChanCfg cfg;
  uint32_t cfg_words[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  Track track;
};

struct Command {
  uint32_t carrier_rate = 0;
  uint32_t code_rate = 0;
  uint64_t target = 0;
  bool next_visit = false;
  int generation = 0;
  bool forced = false;         // effective block given by the caller
  uint64_t forced_block = 0;
};

struct Channel {
  bool enabled = false;
  bool error = false;
  int generation = 0;
  ChanCfg cfg;

  // carrier NCO
  uint64_t phi = 0;
  uint32_t carrier_rate = 0;

  // code NCO
  uint32_t p_int = 0;
  uint32_t p_frac = 0;
  uint32_t code_rate = 0;
  int64_t p_abs = 0;           // absolute chip position of P_INT
  bool epoch_at_zero = false;  // sample 0 of the next block holds an epoch
  CodeGen gen;

  // integration
  int int_count = 1;
  int period_index = 0;
  bool accumulating = false;
  bool saturated = false;
  bool invalid = false;
  int32_t acc_i[kTaps] = {0, 0, 0, 0, 0};
  int32_t acc_q[kTaps] = {0, 0, 0, 0, 0};

  // closed-form anchor, the state at the last rate change
  uint64_t anchor_sample = 0;
  uint64_t anchor_phi = 0;
  unsigned __int128 anchor_code = 0;  // chips * 2^32 + fraction

  bool has_command = false;
  Command command;

  // loop engine command waiting for the channel's next visit
  bool has_loop_command = false;
  LoopCommand loop_command;

  // loop-mode change waiting for the block the engine reported
  bool mode_pending = false;
  bool mode_hw = false;
  uint64_t mode_block = 0;
};

struct ChannelView {
  bool enabled;
  bool error;
  bool accumulating;
  int generation;
  uint64_t phi;
  uint32_t carrier_rate;
  uint32_t code_index;
  uint32_t code_frac;
  uint32_t code_rate;
  int int_count;
  int period_index;
  bool commit_pending;
  bool command_pending;
  bool hw_loop;
};

struct BlockTag {
  bool epoch = false;
  bool late = false;
  int offset = 0;
};

class Model {
 public:
  Model();

  void reset();
  void set_option(int option, int value);

  // signal table and code memory
  void set_signal(int entry, const Signal &signal);
  void write_code_word(int word, uint32_t data, int strobes);
  int code_bit(uint32_t bit) const;

  // host requests, effective before the next block step
  int commit(const Commit &commit);
  bool commit_cancel(int channel);
  int command(int channel, uint32_t carrier_rate, uint32_t code_rate, uint64_t target,
              bool next_visit, int generation);
  int command_at(int channel, uint32_t carrier_rate, uint32_t code_rate, uint64_t target,
                 bool next_visit, int generation, uint64_t effective_block);

  // loop engine: profiles, and a loop-mode change at the block its event reported
  void set_profile(int profile, const uint32_t words[kProfileWords]);
  void loop_mode_at(int channel, bool hw_loop, uint64_t effective_block);
  const Loop &loop() const { return loop_; }

  // measurement epochs
  void epoch_schedule(bool enable, uint64_t start, uint32_t period);
  BlockTag next_tag(int kind, uint64_t block);

  // samples
  void put_word(uint64_t word_index, uint64_t data);
  uint64_t get_word(uint64_t word_index) const;

  // block stream; the tag is computed from the schedule by block()
  BlockTag block(int kind, uint64_t block);
  void block_tagged(int kind, uint64_t block, const BlockTag &tag);

  // expected records
  bool pop(int ring, Record &record);
  size_t pending(int ring) const { return out_[ring].size(); }
  const std::deque<Record> &queue(int ring) const { return out_[ring]; }
  bool remove(int ring, size_t position) {
    if (position >= out_[ring].size()) return false;
    out_[ring].erase(out_[ring].begin() + long(position));
    return true;
  }
  void clear_error(int channel) { chans_[channel & 63].error = false; }

  ChannelView view(int channel) const;
  int64_t step() const { return step_; }
  uint64_t next_block() const { return next_block_; }
  std::string take_warnings();

  // LFSR pair state after 'chip' chips of a period, stepped from the initial states
  LfsrState lfsr_for_chip(int signal, uint32_t init1, uint32_t init2, uint32_t chip) const;
  // the state a commit carries: chip code_index - 1, modulo the code length
  LfsrState lfsr_behind(int signal, uint32_t init1, uint32_t init2, uint32_t code_index) const;
  static LfsrState lfsr_for_chip(const Signal &signal, uint32_t init1, uint32_t init2,
                                 uint32_t chip);
  // the chip that the LFSR pair outputs in the given state
  static int lfsr_chip(const Signal &signal, const LfsrState &state);
  // the LFSR pair state for the chip after 'state' (chip index 'index' in the period)
  static LfsrState lfsr_next(const Signal &signal, uint32_t init1, uint32_t init2,
                             const LfsrState &state, uint32_t index);

  static int sin_table(int k);
  static int cos_table(int k);
  // the nine bits of a value in reverse order
  static uint32_t reverse9(uint32_t value);
  // carrier dither of the sample at offset 'offset' (0 to 511) of block 'block'
  static uint32_t carrier_dither(int offset, uint64_t block);
  // carrier table index of that sample at phase phi
  static int carrier_index(uint64_t phi, int offset, uint64_t block);

 private:
  void emit_event(int code, int channel, int flags, int generation, uint64_t block,
                  uint64_t detail, int visit_channel);
  void emit(Record &record, int ring, int visit_channel);
  void apply_commit(Channel &ch, int index, const Commit &commit, uint64_t block);
  void visit(int index, uint64_t block, bool lost, const BlockTag &tag);
  void restart(bool epoch_off);
  void load_track(Channel &ch, const Track &track, uint64_t block);
  void set_anchor(Channel &ch, uint64_t block);
  void check_closed_form(const Channel &ch, uint64_t sample, uint64_t phi, uint32_t p_int,
                         uint32_t p_frac);
  int chip_at(Channel &ch, int64_t pos);
  void loop_item(int channel, int kind, Record &record);
  void loop_init(int channel, uint64_t block);
  void settle_loop_commands(uint64_t block);
  void apply_loop_command(Channel &ch, int index, uint64_t block, int generation);
  void warn(const std::string &text);

  Signal signals_[kSignals];
  std::vector<uint32_t> code_mem_;
  Channel chans_[kChannels];
  bool commit_pending_[kChannels];
  Commit commits_[kChannels];
  int commit_count_ = 0;

  bool epoch_enabled_ = false;
  uint64_t epoch_next_ = 0;
  uint32_t epoch_period_ = 0;

  std::map<uint64_t, std::array<uint64_t, 64>> blocks_;
  std::map<uint64_t, uint64_t> present_;  // block -> bit mask of words present

  Loop loop_;
  std::vector<std::pair<int, LoopCommand>> loop_returns_;

  std::deque<Record> out_[kNumRings];
  int64_t step_ = 0;
  uint64_t next_block_ = 0;
  bool started_ = false;
  int options_[kNumOptions];
  std::string warnings_;
};

}  // namespace mgb

#endif
