// Transaction-level reference model of the tracking path

#include "mgb_model.h"

#include <cstdio>
#include <cstring>

namespace mgb {

namespace {

constexpr int kCosTable[32] = {2,  3,  3,  2,  3,  2,  2,  1,  1,  0,  0,  -1, -1, -2, -2, -3,
                               -2, -3, -3, -2, -3, -2, -2, -1, -1, 0,  0,  1,  1,  2,  2,  3};
constexpr int kSinTable[32] = {-1, 0,  0,  1,  1,  2,  2,  3,  2,  3,  3,  2,  3,  2,  2,  1,
                               1,  0,  0,  -1, -1, -2, -2, -3, -2, -3, -3, -2, -3, -2, -2, -1};

constexpr uint32_t kCountMask = 0xffffff;
constexpr uint64_t kBlockMask = (uint64_t(1) << 55) - 1;

uint32_t length_mask(int length) {
  if (length <= 0) return 0;
  if (length >= 32) return 0xffffffffu;
  return (uint32_t(1) << length) - 1;
}

uint64_t get_bits(const uint32_t words[8], int lo, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lo + b;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

void put_bits(uint32_t words[8], int lo, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lo + b;
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((value >> b) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

int sign_extend(uint64_t value, int width) {
  const int64_t shifted = int64_t(value << (64 - width));
  return int(shifted >> (64 - width));
}

int32_t clamp_add(int32_t acc, int32_t partial, bool &saturated) {
  const int64_t sum = int64_t(acc) + partial;
  if (sum > kAccMax) {
    saturated = true;
    return kAccMax;
  }
  if (sum < kAccMin) {
    saturated = true;
    return kAccMin;
  }
  return int32_t(sum);
}

uint64_t sext_acc(int32_t value) { return uint64_t(uint32_t(value)); }

uint64_t header(int type, int channel, int flags, int generation) {
  return uint64_t(type & 0xff) | (uint64_t(channel & 0x3f) << 8) |
         (uint64_t(flags & 0xff) << 16) | (uint64_t(generation & 0xff) << 24);
}

// one register step with its reload rule
void step_register(uint32_t &state, uint32_t &count, int length, uint32_t taps, uint32_t init,
                   uint32_t reload) {
  const uint32_t mask = length_mask(length);
  const uint32_t feedback = __builtin_parity(state & taps & mask);
  uint32_t next = ((state << 1) | feedback) & mask;
  uint32_t next_count = (count + 1) & kCountMask;
  if (reload != 0 && next_count == (reload & kCountMask)) {
    next = init;
    next_count = 0;
  }
  state = next;
  count = next_count;
}

}  // namespace

ChanCfg decode_cfg(const uint32_t words[8]) {
  ChanCfg cfg;
  cfg.signal = int(get_bits(words, 0, 3));
  cfg.int_periods = int(get_bits(words, 3, 8));
  for (int t = 0; t < kTaps; ++t) cfg.tap_offset[t] = sign_extend(get_bits(words, 11 + 10 * t, 10), 10);
  cfg.lfsr1_init = uint32_t(get_bits(words, 61, 32));
  cfg.lfsr2_init = uint32_t(get_bits(words, 93, 32));
  cfg.mem_base = uint32_t(get_bits(words, 125, 9));
  cfg.loop_profile = int(get_bits(words, 134, 3));
  cfg.loop_mode = int(get_bits(words, 137, 1));
  return cfg;
}

void encode_cfg(const ChanCfg &cfg, uint32_t words[8]) {
  for (int w = 0; w < 8; ++w) words[w] = 0;
  put_bits(words, 0, 3, uint64_t(cfg.signal));
  put_bits(words, 3, 8, uint64_t(cfg.int_periods));
  for (int t = 0; t < kTaps; ++t) put_bits(words, 11 + 10 * t, 10, uint64_t(cfg.tap_offset[t]) & 0x3ff);
  put_bits(words, 61, 32, cfg.lfsr1_init);
  put_bits(words, 93, 32, cfg.lfsr2_init);
  put_bits(words, 125, 9, cfg.mem_base);
  put_bits(words, 134, 3, uint64_t(cfg.loop_profile));
  put_bits(words, 137, 1, uint64_t(cfg.loop_mode));
}

Model::Model() : code_mem_(kCodeMemBits / 32, 0) { reset(); }

void Model::reset() {
  for (auto &s : signals_) s = Signal();
  for (auto &c : chans_) c = Channel();
  for (int c = 0; c < kChannels; ++c) commit_pending_[c] = false;
  commit_count_ = 0;
  epoch_enabled_ = false;
  epoch_next_ = 0;
  epoch_period_ = 0;
  blocks_.clear();
  present_.clear();
  for (auto &q : out_) q.clear();
  started_ = false;
  next_block_ = 0;
  options_[kOptBlockLostEvent] = 1;
  options_[kOptEpochOffEvent] = 1;
  options_[kOptCheckClosedForm] = 1;
  options_[kOptRestartEvents] = 1;
  options_[kOptLoopEngine] = 0;
  options_[kOptLoopStaleEvent] = 1;
  options_[kOptChannels] = kChannels;
  options_[kOptCommitEntries] = kCommitEntries;
  options_[kOptRestartLoopCommandEvent] = 1;
  loop_.reset();
  loop_returns_.clear();
  warnings_.clear();
}

void Model::set_option(int option, int value) {
  if (option >= 0 && option < kNumOptions) options_[option] = value;
}

int Model::sin_table(int k) { return kSinTable[k & 31]; }
int Model::cos_table(int k) { return kCosTable[k & 31]; }

uint32_t Model::reverse9(uint32_t value) {
  uint32_t reversed = 0;
  for (int j = 0; j < 9; ++j) reversed |= ((value >> (8 - j)) & 1u) << j;
  return reversed;
}

// The block index is XORed with its bits 3:2 before the multiply by 91
uint32_t Model::carrier_dither(int offset, uint64_t block) {
  const uint32_t b = uint32_t(block & 511u);
  const uint32_t turned = b ^ ((b >> 2) & 3u);
  return reverse9(uint32_t(offset) & 511u) ^ reverse9((91u * turned) & 511u);
}

// The top five bits of PHI[31:20] plus the dither, modulo 2^12
int Model::carrier_index(uint64_t phi, int offset, uint64_t block) {
  const uint32_t top = uint32_t(phi >> 20) & 0xfffu;
  return int(((top + carrier_dither(offset, block)) & 0xfffu) >> 7);
}

void Model::warn(const std::string &text) {
  warnings_ += text;
  warnings_ += '\n';
}

std::string Model::take_warnings() {
  std::string text;
  text.swap(warnings_);
  return text;
}

// ---------------------------------------------------------------- code tables

void Model::set_signal(int entry, const Signal &signal) { signals_[entry & 7] = signal; }

void Model::write_code_word(int word, uint32_t data, int strobes) {
  uint32_t &target = code_mem_[size_t(word) % code_mem_.size()];
  for (int b = 0; b < 4; ++b) {
    if ((strobes >> b) & 1) {
      const uint32_t mask = uint32_t(0xff) << (8 * b);
      target = (target & ~mask) | (data & mask);
    }
  }
}

int Model::code_bit(uint32_t bit) const {
  bit %= kCodeMemBits;
  return int((code_mem_[bit / 32] >> (bit % 32)) & 1);
}

int Model::lfsr_chip(const Signal &signal, const LfsrState &state) {
  int chip = 0;
  if (signal.l1_length > 0) chip ^= int((state.state1 >> (signal.l1_length - 1)) & 1);
  if (signal.l2_length > 0) chip ^= int((state.state2 >> (signal.l2_length - 1)) & 1);
  return chip;
}

LfsrState Model::lfsr_next(const Signal &signal, uint32_t init1, uint32_t init2,
                           const LfsrState &state, uint32_t index) {
  LfsrState next = state;
  if (index + 1 >= signal.length) {
    next.state1 = init1;
    next.state2 = init2;
    next.count1 = 0;
    next.count2 = 0;
    return next;
  }
  step_register(next.state1, next.count1, signal.l1_length, signal.l1_taps, init1,
                signal.l1_reload);
  step_register(next.state2, next.count2, signal.l2_length, signal.l2_taps, init2,
                signal.l2_reload);
  return next;
}

LfsrState Model::lfsr_for_chip(const Signal &signal, uint32_t init1, uint32_t init2,
                               uint32_t chip) {
  LfsrState state;
  state.state1 = init1;
  state.state2 = init2;
  for (uint32_t j = 0; j < chip; ++j) state = lfsr_next(signal, init1, init2, state, j);
  return state;
}

LfsrState Model::lfsr_for_chip(int signal, uint32_t init1, uint32_t init2, uint32_t chip) const {
  return lfsr_for_chip(signals_[signal & 7], init1, init2, chip);
}

LfsrState Model::lfsr_behind(int signal, uint32_t init1, uint32_t init2, uint32_t code_index) const {
  const uint32_t length = signals_[signal & 7].length;
  const uint32_t chip = code_index == 0 ? length - 1 : code_index - 1;
  return lfsr_for_chip(signal, init1, init2, chip);
}

// chip at an absolute position of the channel's continuous chip stream
int Model::chip_at(Channel &ch, int64_t pos) {
  CodeGen &gen = ch.gen;
  const Signal &sig = signals_[ch.cfg.signal];
  if (pos < gen.base_pos) {
    warn("chip stream read behind its window");
    return 0;
  }
  while (gen.next_pos <= pos) {
    int chip;
    if (sig.mem_code) {
      chip = code_bit(256 * ch.cfg.mem_base + gen.index);
    } else {
      chip = lfsr_chip(sig, gen.lfsr);
    }
    gen.chips.push_back(uint8_t(chip));
    gen.lfsr = lfsr_next(sig, ch.cfg.lfsr1_init, ch.cfg.lfsr2_init, gen.lfsr, gen.index);
    gen.index = (gen.index + 1 >= sig.length) ? 0 : gen.index + 1;
    ++gen.next_pos;
  }
  return gen.chips[size_t(pos - gen.base_pos)];
}

// ---------------------------------------------------------------- samples

void Model::put_word(uint64_t word_index, uint64_t data) {
  const uint64_t block = word_index / 64;
  blocks_[block][word_index % 64] = data;
  present_[block] |= uint64_t(1) << (word_index % 64);
}

uint64_t Model::get_word(uint64_t word_index) const {
  auto it = blocks_.find(word_index / 64);
  if (it == blocks_.end()) return 0;
  return it->second[word_index % 64];
}

// ---------------------------------------------------------------- records

void Model::emit(Record &record, int ring, int visit_channel) {
  if (options_[kOptLoopEngine]) loop_item(int((record.beat[0] >> 8) & 63), ring, record);
  record.ring = ring;
  record.group = 2 * step_;
  record.channel = visit_channel;
  out_[ring].push_back(record);
}

void Model::emit_event(int code, int channel, int flags, int generation, uint64_t block,
                       uint64_t detail, int visit_channel) {
  Record r;
  r.beat[0] = header(3, channel, flags, generation);
  r.beat[1] = block & kBlockMask;
  r.beat[2] = uint64_t(code & 0xff);
  r.beat[3] = detail;
  emit(r, kRingEvent, visit_channel);
}

bool Model::pop(int ring, Record &record) {
  if (out_[ring].empty()) return false;
  record = out_[ring].front();
  out_[ring].pop_front();
  return true;
}

// ---------------------------------------------------------------- host requests

int Model::commit(const Commit &request) {
  const int c = request.channel & 63;
  if (c >= options_[kOptChannels]) return kCommitInvalid;
  if (commit_pending_[c]) return kCommitBusy;
  if (commit_count_ >= options_[kOptCommitEntries]) return kCommitFull;
  const ChanCfg &cfg = request.cfg;
  bool valid = cfg.int_periods != 0 && request.track.int_count != 0 &&
               request.track.int_count <= cfg.int_periods;
  for (int t = 0; t < kTaps; ++t) valid = valid && cfg.tap_offset[t] >= -256 && cfg.tap_offset[t] <= 256;
  if (!valid) return kCommitInvalid;
  commits_[c] = request;
  commits_[c].channel = c;
  commit_pending_[c] = true;
  ++commit_count_;
  return kCommitOk;
}

bool Model::commit_cancel(int channel) {
  const int c = channel & 63;
  if (!commit_pending_[c]) return false;
  commit_pending_[c] = false;
  --commit_count_;
  Record r;
  r.beat[0] = header(3, c, 0, chans_[c].generation);
  r.beat[2] = kEvCommitCancelled;
  r.ring = kRingEvent;
  r.group = 2 * step_ + 1;
  r.channel = c;
  out_[kRingEvent].push_back(r);
  return true;
}

int Model::command(int channel, uint32_t carrier_rate, uint32_t code_rate, uint64_t target,
                   bool next_visit, int generation) {
  Channel &ch = chans_[channel & 63];
  if (!ch.enabled) return kCommandNotEnabled;
  if (ch.cfg.loop_mode) return kCommandHardwareLoop;
  ch.has_command = true;
  ch.command = Command();
  ch.command.carrier_rate = carrier_rate;
  ch.command.code_rate = code_rate;
  ch.command.target = target & kBlockMask;
  ch.command.next_visit = next_visit;
  ch.command.generation = generation < 0 ? ch.generation : (generation & 0xff);
  return kCommandOk;
}

int Model::command_at(int channel, uint32_t carrier_rate, uint32_t code_rate, uint64_t target,
                      bool next_visit, int generation, uint64_t effective_block) {
  const int status = command(channel, carrier_rate, code_rate, target, next_visit, generation);
  if (status != kCommandOk) return status;
  Command &cmd = chans_[channel & 63].command;
  if (!next_visit && effective_block < cmd.target) {
    warn("command_at: effective block before the command's target");
  }
  if (effective_block < next_block_) warn("command_at: effective block already processed");
  cmd.forced = true;
  cmd.forced_block = effective_block;
  return kCommandOk;
}

// ---------------------------------------------------------------- epochs

void Model::epoch_schedule(bool enable, uint64_t start, uint32_t period) {
  epoch_enabled_ = enable;
  epoch_next_ = start;
  epoch_period_ = period;
  if (enable && period < 512) warn("epoch period below 512");
}

BlockTag Model::next_tag(int kind, uint64_t block) {
  BlockTag tag;
  // A restart marker's epoch bit says that the schedule was on and is now off
  if (kind == kBlockRestart) {
    tag.epoch = epoch_enabled_ && options_[kOptEpochOffEvent] != 0;
    return tag;
  }
  if (!epoch_enabled_) return tag;
  const uint64_t first = block * kBlockSamples;
  if (epoch_next_ >= first && epoch_next_ < first + kBlockSamples) {
    tag.epoch = true;
    tag.offset = int(epoch_next_ - first);
    epoch_next_ += epoch_period_;
  } else if (epoch_next_ < first) {
    tag.epoch = true;
    tag.late = true;
    tag.offset = 0;
    epoch_next_ += epoch_period_;
  }
  return tag;
}

// ---------------------------------------------------------------- block stream

BlockTag Model::block(int kind, uint64_t block) {
  const BlockTag tag = next_tag(kind, block);
  block_tagged(kind, block, tag);
  return tag;
}

void Model::block_tagged(int kind, uint64_t block, const BlockTag &tag) {
  ++step_;
  if (kind == kBlockRestart) {
    restart(tag.epoch);
    next_block_ = 0;
    started_ = true;
    return;
  }
  block &= kBlockMask;
  if (started_ && block != next_block_) {
    char text[96];
    std::snprintf(text, sizeof text, "block %llu out of sequence, expected %llu",
                  (unsigned long long)block, (unsigned long long)next_block_);
    warn(text);
  }
  started_ = true;
  next_block_ = block + 1;
  const bool lost = kind == kBlockLost;
  if (!lost && present_[block] != ~uint64_t(0)) warn("ready block without all its samples");
  if (lost && options_[kOptBlockLostEvent]) emit_event(kEvBlockLost, 0, 0, 0, block, 0, -1);

  for (int c = 0; c < kChannels; ++c) {
    if (commit_pending_[c]) {
      const Commit &pending = commits_[c];
      if (pending.target == block) {
        const Commit copy = pending;
        commit_pending_[c] = false;
        --commit_count_;
        apply_commit(chans_[c], c, copy, block);
      } else if (pending.target < block) {
        commit_pending_[c] = false;
        --commit_count_;
        emit_event(kEvCommitLate, c, 0, chans_[c].generation, block, 0, c);
      }
    }
    if (chans_[c].enabled) visit(c, block, lost, tag);
    settle_loop_commands(block);
  }
  blocks_.erase(block);
  present_.erase(block);
}

void Model::set_anchor(Channel &ch, uint64_t block) {
  ch.anchor_sample = block * kBlockSamples;
  ch.anchor_phi = ch.phi;
  ch.anchor_code = ((unsigned __int128)ch.p_int << 32) | ch.p_frac;
}

void Model::check_closed_form(const Channel &ch, uint64_t sample, uint64_t phi, uint32_t p_int,
                              uint32_t p_frac) {
  if (!options_[kOptCheckClosedForm]) return;
  const uint64_t distance = sample - ch.anchor_sample;
  const uint64_t phi_closed = ch.anchor_phi + distance * uint64_t(int64_t(int32_t(ch.carrier_rate)));
  const unsigned __int128 code = ch.anchor_code + (unsigned __int128)distance * ch.code_rate;
  const uint32_t length = signals_[ch.cfg.signal].length;
  const uint32_t int_closed = length ? uint32_t((code >> 32) % length) : 0;
  const uint32_t frac_closed = uint32_t(code);
  if (phi_closed != phi || int_closed != p_int || frac_closed != p_frac) {
    warn("stepped NCO state differs from closed form");
  }
}

void Model::load_track(Channel &ch, const Track &track, uint64_t block) {
  const Signal &sig = signals_[ch.cfg.signal];
  const uint32_t length = sig.length;
  if (length < 64) warn("code length below 64");
  if (track.code_index >= length) warn("commit code index not below the code length");
  ch.phi = track.carrier_phase;
  ch.carrier_rate = track.carrier_rate;
  ch.code_rate = track.code_rate;
  ch.p_int = track.code_index & 0xffffff;
  ch.p_frac = track.code_frac;
  ch.p_abs = int64_t(ch.p_int);
  ch.epoch_at_zero = ch.p_int == 0 && ch.p_frac < ch.code_rate;
  ch.int_count = track.int_count & 0xff;
  ch.period_index = track.period_index & 0xffff;

  CodeGen &gen = ch.gen;
  gen.chips.clear();
  gen.lfsr.state1 = track.lfsr1_state;
  gen.lfsr.state2 = track.lfsr2_state;
  gen.lfsr.count1 = track.lfsr1_count & kCountMask;
  gen.lfsr.count2 = track.lfsr2_count & kCountMask;
  gen.index = ch.p_int == 0 ? length - 1 : ch.p_int - 1;
  gen.next_pos = ch.p_abs - 1;
  gen.base_pos = gen.next_pos;
  set_anchor(ch, block);
}

void Model::apply_commit(Channel &ch, int index, const Commit &request, uint64_t block) {
  // 1. truncated dump of the open integration
  if (ch.enabled && ch.accumulating) {
    Record r;
    const int flags = (ch.invalid ? 1 : 0) | (ch.saturated ? 2 : 0) | 4;
    r.beat[0] = header(1, index, flags, ch.generation);
    r.beat[1] = block * kBlockSamples;
    for (int t = 0; t < kTaps; ++t) r.beat[2 + t] = sext_acc(ch.acc_i[t]) | (sext_acc(ch.acc_q[t]) << 32);
    r.beat[7] = uint64_t(ch.period_index);
    r.rates = true;
    r.carrier_rate = ch.carrier_rate;
    r.code_rate = ch.code_rate;
    emit(r, kRingDump, index);
  }

  // 2. configuration
  ch.cfg = request.cfg;

  // 3. track, pending command, generation
  if (ch.has_command || ch.has_loop_command) {
    emit_event(kEvCommandCancelled, index, 0, ch.generation, block, 0, index);
    ch.has_command = false;
    ch.has_loop_command = false;
  }
  ch.generation = (ch.generation + 1) & 0xff;
  load_track(ch, request.track, block);
  ch.accumulating = false;
  ch.saturated = false;
  ch.invalid = false;
  for (int t = 0; t < kTaps; ++t) ch.acc_i[t] = ch.acc_q[t] = 0;

  // 4. enable, and the loop state from the committed rates
  ch.enabled = request.start;
  ch.has_loop_command = false;
  ch.mode_pending = false;
  loop_init(index, block);

  // 5. report
  emit_event(kEvCommitApplied, index, 0, ch.generation, block, request.start ? 1 : 0, index);
}

void Model::visit(int index, uint64_t block, bool lost, const BlockTag &tag) {
  Channel &ch = chans_[index];

  // loop-mode change reported for this block. A host command pending from
  // before the change still applies at this visit if it is due.
  const int generation_before_mode = ch.generation;
  bool mode_changed = false;
  if (ch.mode_pending && block >= ch.mode_block) {
    mode_changed = true;
    if (block > ch.mode_block) warn("loop_mode_at: effective block was skipped");
    ch.mode_pending = false;
    ch.cfg.loop_mode = ch.mode_hw ? 1 : 0;
    ch.generation = (ch.generation + 1) & 0xff;
    emit_event(kEvLoopMode, index, 0, ch.generation, block, ch.mode_hw ? 1 : 0, index);
    if (ch.mode_hw) loop_init(index, block);
  }

  // loop engine command from the last dump; it was written into the pending
  // slot before this visit, so a mode change of this visit does not make it stale
  apply_loop_command(ch, index, block, mode_changed ? generation_before_mode : ch.generation);

  // pending host command
  if (ch.has_command) {
    Command &cmd = ch.command;
    bool apply = false;
    bool late = false;
    const bool current = cmd.generation == ch.generation ||
                         (mode_changed && cmd.generation == generation_before_mode);
    if (!current) {
      emit_event(kEvCommandStale, index, 0, ch.generation, block, 0, index);
      ch.has_command = false;
    } else if (cmd.forced) {
      if (block >= cmd.forced_block) {
        if (block > cmd.forced_block) warn("command_at: effective block was skipped");
        apply = true;
        late = !cmd.next_visit && cmd.target < block;
      }
    } else if (cmd.next_visit || cmd.target == block) {
      apply = true;
    } else if (cmd.target < block) {
      apply = true;
      late = true;
    }
    if (apply) {
      ch.carrier_rate = cmd.carrier_rate;
      ch.code_rate = cmd.code_rate;
      ch.has_command = false;
      set_anchor(ch, block);
      emit_event(kEvCommandApplied, index, late ? 1 : 0, ch.generation, block, 0, index);
    }
  }

  const Signal &sig = signals_[ch.cfg.signal];
  const uint32_t length = sig.length;
  const int periods = ch.cfg.int_periods;
  const uint64_t first = block * kBlockSamples;
  const std::array<uint64_t, 64> *data = nullptr;
  if (!lost) {
    auto it = blocks_.find(block);
    if (it != blocks_.end()) data = &it->second;
  }
  const int64_t step_rate = int64_t(int32_t(ch.carrier_rate));

  bool latched = false;
  uint64_t latch_phi = 0;
  uint32_t latch_int = 0;
  uint32_t latch_frac = 0;
  int latch_period = 0;
  int latch_count = 0;
  bool latch_accumulating = false;
  int boundaries = 0;

  for (int g = 0; g < kGroups; ++g) {
    int wipe_i[kLanes];
    int wipe_q[kLanes];
    int replica[kTaps][kLanes];
    int boundary_lane = -1;

    for (int lane = 0; lane < kLanes; ++lane) {
      const int n = kLanes * g + lane;
      bool epoch = false;
      if (n == 0) {
        epoch = ch.epoch_at_zero;
      } else {
        ch.phi += uint64_t(step_rate);
        const uint64_t sum = uint64_t(ch.p_frac) + ch.code_rate;
        ch.p_frac = uint32_t(sum);
        if (sum >> 32) {
          ++ch.p_int;
          ++ch.p_abs;
          if (ch.p_int == length) {
            ch.p_int = 0;
            epoch = true;
          }
        }
      }

      if (epoch) {
        ch.period_index = (ch.period_index + 1) & 0xffff;
        bool boundary = false;
        if (ch.int_count == 1) {
          boundary = true;
          ch.int_count = periods;
        } else {
          ch.int_count = (ch.int_count - 1) & 0xff;
        }
        if (boundary) {
          ++boundaries;
          if (boundaries == 2) {
            // second boundary: the channel stops here
            ch.enabled = false;
            ch.error = true;
            emit_event(kEvChannelError, index, 0, ch.generation, block, 0, index);
            return;
          }
          boundary_lane = lane;
        }
      }

      if (tag.epoch && n == tag.offset) {
        latched = true;
        latch_phi = ch.phi;
        latch_int = ch.p_int;
        latch_frac = ch.p_frac;
        latch_period = ch.period_index;
        latch_count = ch.int_count;
        latch_accumulating = ch.accumulating || boundary_lane >= 0;
        check_closed_form(ch, first + n, ch.phi, ch.p_int, ch.p_frac);
      }

      // wipe-off
      if (!lost) {
        const uint64_t word = data ? (*data)[g] : 0;
        const int byte = int((word >> (8 * lane)) & 0xff);
        const int level_i = 2 * sign_extend(uint64_t(byte & 0xf), 4) + 1;
        const int level_q = 2 * sign_extend(uint64_t(byte >> 4), 4) + 1;
        const int k = carrier_index(ch.phi, n, block);
        wipe_i[lane] = level_i * kCosTable[k] + level_q * kSinTable[k];
        wipe_q[lane] = level_q * kCosTable[k] - level_i * kSinTable[k];
      } else {
        wipe_i[lane] = 0;
        wipe_q[lane] = 0;
      }

      // replica bits
      for (int t = 0; t < kTaps; ++t) {
        const int64_t frac = int64_t(ch.p_frac) + int64_t(ch.cfg.tap_offset[t]) * (int64_t(1) << 24);
        const int64_t delta = frac >> 32;  // floor: -1, 0 or +1
        const uint32_t tap_frac = uint32_t(frac - delta * (int64_t(1) << 32));
        const int64_t chip_index = int64_t(ch.p_int) + delta;
        const uint32_t m = chip_index < 0 ? length - 1
                           : uint32_t(chip_index) >= length ? uint32_t(chip_index) - length
                                                            : uint32_t(chip_index);
        int bit = chip_at(ch, ch.p_abs + delta);
        if (sig.boc_k != 0) {
          const uint32_t u = tap_frac >> 24;
          const uint32_t kk = uint32_t(sig.boc_k);
          const uint32_t sub = (((kk * u + 128u * uint32_t(sig.boc_cos)) >> 8) + (kk & m & 1u)) & 1u;
          bit ^= int(sub);
        }
        replica[t][lane] = bit ? -1 : 1;
      }
    }

    // trim the chip stream behind the late taps
    while (ch.gen.base_pos < ch.p_abs - 1 && !ch.gen.chips.empty()) {
      ch.gen.chips.pop_front();
      ++ch.gen.base_pos;
    }

    // partial sums and accumulation
    const int split = boundary_lane >= 0 ? boundary_lane : kLanes;
    int32_t close_i[kTaps] = {0, 0, 0, 0, 0};
    int32_t close_q[kTaps] = {0, 0, 0, 0, 0};
    int32_t open_i[kTaps] = {0, 0, 0, 0, 0};
    int32_t open_q[kTaps] = {0, 0, 0, 0, 0};
    for (int t = 0; t < kTaps; ++t) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const int32_t pi = replica[t][lane] * wipe_i[lane];
        const int32_t pq = replica[t][lane] * wipe_q[lane];
        if (lane < split) {
          close_i[t] += pi;
          close_q[t] += pq;
        } else {
          open_i[t] += pi;
          open_q[t] += pq;
        }
      }
    }

    if (ch.accumulating && split > 0) {
      if (lost) ch.invalid = true;
      for (int t = 0; t < kTaps; ++t) {
        ch.acc_i[t] = clamp_add(ch.acc_i[t], close_i[t], ch.saturated);
        ch.acc_q[t] = clamp_add(ch.acc_q[t], close_q[t], ch.saturated);
      }
    }
    if (boundary_lane >= 0) {
      if (ch.accumulating) {
        Record r;
        const int flags = (ch.invalid ? 1 : 0) | (ch.saturated ? 2 : 0);
        r.beat[0] = header(1, index, flags, ch.generation);
        r.beat[1] = first + uint64_t(kLanes * g + boundary_lane);
        for (int t = 0; t < kTaps; ++t) r.beat[2 + t] = sext_acc(ch.acc_i[t]) | (sext_acc(ch.acc_q[t]) << 32);
        r.beat[7] = uint64_t(ch.period_index);
        r.rates = true;
        r.carrier_rate = ch.carrier_rate;
        r.code_rate = ch.code_rate;
        emit(r, kRingDump, index);
      }
      ch.accumulating = true;
      ch.saturated = false;
      ch.invalid = lost;
      for (int t = 0; t < kTaps; ++t) {
        ch.acc_i[t] = open_i[t];
        ch.acc_q[t] = open_q[t];
      }
    }
  }

  // state at sample 0 of the next block
  ch.phi += uint64_t(step_rate);
  {
    const uint64_t sum = uint64_t(ch.p_frac) + ch.code_rate;
    ch.p_frac = uint32_t(sum);
    ch.epoch_at_zero = false;
    if (sum >> 32) {
      ++ch.p_int;
      ++ch.p_abs;
      if (ch.p_int == length) {
        ch.p_int = 0;
        ch.epoch_at_zero = true;
      }
    }
  }
  check_closed_form(ch, first + kBlockSamples, ch.phi, ch.p_int, ch.p_frac);

  // measurement
  if (latched) {
    Record r;
    const int flags = (tag.late ? 1 : 0) | (lost ? 2 : 0) | (latch_accumulating ? 4 : 0);
    r.beat[0] = header(2, index, flags, ch.generation);
    r.beat[1] = first + uint64_t(tag.offset);
    r.beat[2] = latch_phi;
    r.beat[3] = uint64_t(ch.carrier_rate) | (uint64_t(ch.code_rate) << 32);
    r.beat[4] = uint64_t(latch_frac) | (uint64_t(latch_int & 0xffffff) << 32);
    r.beat[5] = uint64_t(latch_period & 0xffff) | (uint64_t(latch_count & 0xff) << 16);
    emit(r, kRingMeas, index);
  }
}

void Model::restart(bool epoch_off) {
  uint64_t stopped = 0;
  for (int c = 0; c < kChannels; ++c) {
    if (chans_[c].enabled) {
      chans_[c].enabled = false;
      chans_[c].error = true;
      stopped |= uint64_t(1) << c;
    }
  }
  const bool report = options_[kOptRestartEvents] != 0;
  for (int c = 0; c < kChannels; ++c) {
    if (commit_pending_[c]) {
      commit_pending_[c] = false;
      --commit_count_;
      if (report) emit_event(kEvCommitCancelled, c, 2, chans_[c].generation, 0, 0, -1);
    }
  }
  // The pending slot holds a host command or a loop-engine command. The
  // documents say the restart clears the slot, but they list only the host
  // command among the cancels it reports, so the report of a loop command is
  // an option.
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chans_[c];
    const bool reported = ch.has_command || (ch.has_loop_command && options_[kOptRestartLoopCommandEvent]);
    if (report && reported) emit_event(kEvCommandCancelled, c, 2, ch.generation, 0, 0, -1);
    ch.has_command = false;
    ch.has_loop_command = false;
  }

  // pending loop-mode changes, the generation and the mode kept
  for (int c = 0; c < kChannels; ++c) {
    Channel &ch = chans_[c];
    if (!ch.mode_pending) continue;
    ch.mode_pending = false;
    if (report) emit_event(kEvLoopMode, c, 2, ch.generation, 0, ch.mode_hw ? 1 : 0, -1);
  }
  epoch_enabled_ = false;
  if (report) {
    Record r;
    r.beat[0] = header(3, 0, 2, 0);
    r.beat[1] = 0;
    r.beat[2] = uint64_t(kEvFrontEndRestart);
    r.beat[3] = stopped;
    r.beat[4] = epoch_off ? 1 : 0;
    emit(r, kRingEvent, -1);
  }
  blocks_.clear();
  present_.clear();
}

ChannelView Model::view(int channel) const {
  const Channel &ch = chans_[channel & 63];
  ChannelView v;
  v.enabled = ch.enabled;
  v.error = ch.error;
  v.accumulating = ch.accumulating;
  v.generation = ch.generation;
  v.phi = ch.phi;
  v.carrier_rate = ch.carrier_rate;
  v.code_index = ch.p_int;
  v.code_frac = ch.p_frac;
  v.code_rate = ch.code_rate;
  v.int_count = ch.int_count;
  v.period_index = ch.period_index;
  v.commit_pending = commit_pending_[channel & 63];
  v.command_pending = ch.has_command || ch.has_loop_command;
  v.hw_loop = ch.cfg.loop_mode != 0;
  return v;
}

// ---------------------------------------------------------------- loop engine

void Model::set_profile(int profile, const uint32_t words[kProfileWords]) {
  loop_.set_profile(profile, words);
}

void Model::loop_mode_at(int channel, bool hw_loop, uint64_t effective_block) {
  Channel &ch = chans_[channel & 63];
  if (effective_block < next_block_) warn("loop_mode_at: effective block already processed");
  ch.mode_pending = true;
  ch.mode_hw = hw_loop;
  ch.mode_block = effective_block & kBlockMask;
}

// one record on its way from the correlator through the loop engine
void Model::loop_item(int channel, int ring, Record &record) {
  const Channel &ch = chans_[channel];
  LoopItem item;
  item.kind = kLoopItemRecord;
  item.hw_loop = ch.cfg.loop_mode != 0;
  item.profile = ch.cfg.loop_profile;
  item.int_periods = ch.cfg.int_periods;
  item.carrier_rate = ch.carrier_rate;
  item.code_rate = ch.code_rate;
  item.ring = ring;
  for (int b = 0; b < 8; ++b) item.beat[b] = record.beat[b];
  const LoopOutput out = loop_.process(item);
  for (int b = 0; b < 8; ++b) record.beat[b] = out.beat[b];
  if (out.has_command) loop_returns_.push_back({channel, out.command});
  const std::string text = loop_.take_warnings();
  if (!text.empty()) warn(text.substr(0, text.size() - 1));
}

void Model::loop_init(int channel, uint64_t block) {
  (void)block;
  if (!options_[kOptLoopEngine]) return;
  const Channel &ch = chans_[channel];
  LoopItem item;
  item.kind = kLoopItemInit;
  item.hw_loop = ch.cfg.loop_mode != 0;
  item.profile = ch.cfg.loop_profile;
  item.int_periods = ch.cfg.int_periods;
  item.carrier_rate = ch.carrier_rate;
  item.code_rate = ch.code_rate;
  item.beat[0] = header(0, channel, 0, ch.generation);
  loop_.process(item);
}

// Commands reach the correlator within the visit that follows their dump, so their
// generation is compared once the dump's visit and any commit in it are done.
void Model::settle_loop_commands(uint64_t block) {
  for (const auto &entry : loop_returns_) {
    Channel &ch = chans_[entry.first];
    const LoopCommand &cmd = entry.second;
    if (cmd.generation != ch.generation) {
      // A command without rates (the answer to a truncated dump) goes unreported
      if (cmd.has_command && options_[kOptLoopStaleEvent]) {
        emit_event(kEvCommandStale, entry.first, 0, ch.generation, block, 0, -1);
      }
      continue;
    }
    if (!cmd.has_command) continue;
    ch.has_loop_command = true;
    ch.loop_command = cmd;
  }
  loop_returns_.clear();
}

void Model::apply_loop_command(Channel &ch, int index, uint64_t block, int generation) {
  if (!ch.has_loop_command) return;
  ch.has_loop_command = false;
  if (ch.loop_command.generation != generation) {
    if (options_[kOptLoopStaleEvent]) {
      emit_event(kEvCommandStale, index, 0, ch.generation, block, 0, index);
    }
    return;
  }
  ch.carrier_rate = ch.loop_command.carrier_rate;
  ch.code_rate = ch.loop_command.code_rate;
  if (ch.loop_command.align) ch.int_count = ch.loop_command.int_count & 0xff;
  set_anchor(ch, block);
}

}  // namespace mgb
