// DPI-C entry points of the reference model

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "mgb_model.h"
#include "svdpi.h"

using mgb::Model;

namespace {

Model *model_of(void *handle) { return static_cast<Model *>(handle); }

void record_to_bits(const mgb::Record &record, svBitVecVal *bits) {
  for (int beat = 0; beat < 8; ++beat) {
    bits[2 * beat] = svBitVecVal(uint32_t(record.beat[beat]));
    bits[2 * beat + 1] = svBitVecVal(uint32_t(record.beat[beat] >> 32));
  }
}

std::string warning_text;

}  // namespace

extern "C" {

void *mgbm_new() { return new Model(); }

void mgbm_free(void *handle) { delete model_of(handle); }

void mgbm_reset(void *handle) { model_of(handle)->reset(); }

void mgbm_set_option(void *handle, int option, int value) { model_of(handle)->set_option(option, value); }

void mgbm_set_signal(void *handle, int entry, int mem_code, int boc_k, int boc_cos, int length,
                     int l1_length, int l1_taps, int l1_reload, int l2_length, int l2_taps,
                     int l2_reload) {
  mgb::Signal s;
  s.mem_code = mem_code != 0;
  s.boc_k = boc_k & 15;
  s.boc_cos = boc_cos & 1;
  s.length = uint32_t(length) & 0xffffff;
  s.l1_length = l1_length & 63;
  s.l1_taps = uint32_t(l1_taps);
  s.l1_reload = uint32_t(l1_reload) & 0xffffff;
  s.l2_length = l2_length & 63;
  s.l2_taps = uint32_t(l2_taps);
  s.l2_reload = uint32_t(l2_reload) & 0xffffff;
  model_of(handle)->set_signal(entry, s);
}

void mgbm_code_write(void *handle, int word, int data, int strobes) {
  model_of(handle)->write_code_word(word, uint32_t(data), strobes);
}

int mgbm_commit(void *handle, int channel, int start, long long target, const svBitVecVal *cfg,
                int code_index, int code_frac, int code_rate, int carrier_rate,
                long long carrier_phase, int lfsr1_state, int lfsr2_state, int lfsr1_count,
                int lfsr2_count, int int_count, int period_index) {
  mgb::Commit c;
  c.channel = channel & 63;
  c.start = start != 0;
  c.target = uint64_t(target);
  for (int w = 0; w < 8; ++w) c.cfg_words[w] = uint32_t(cfg[w]);
  c.cfg = mgb::decode_cfg(c.cfg_words);
  c.track.code_index = uint32_t(code_index) & 0xffffff;
  c.track.code_frac = uint32_t(code_frac);
  c.track.code_rate = uint32_t(code_rate);
  c.track.carrier_rate = uint32_t(carrier_rate);
  c.track.carrier_phase = uint64_t(carrier_phase);
  c.track.lfsr1_state = uint32_t(lfsr1_state);
  c.track.lfsr2_state = uint32_t(lfsr2_state);
  c.track.lfsr1_count = uint32_t(lfsr1_count) & 0xffffff;
  c.track.lfsr2_count = uint32_t(lfsr2_count) & 0xffffff;
  c.track.int_count = int_count & 0xff;
  c.track.period_index = period_index & 0xffff;
  return model_of(handle)->commit(c);
}

int mgbm_commit_cancel(void *handle, int channel) { return model_of(handle)->commit_cancel(channel) ? 1 : 0; }

int mgbm_command(void *handle, int channel, int carrier_rate, int code_rate, long long target,
                 int next_visit, int generation) {
  return model_of(handle)->command(channel, uint32_t(carrier_rate), uint32_t(code_rate),
                                   uint64_t(target), next_visit != 0, generation);
}

int mgbm_command_at(void *handle, int channel, int carrier_rate, int code_rate, long long target,
                    int next_visit, int generation, long long effective_block) {
  return model_of(handle)->command_at(channel, uint32_t(carrier_rate), uint32_t(code_rate),
                                      uint64_t(target), next_visit != 0, generation,
                                      uint64_t(effective_block));
}

void mgbm_epoch_schedule(void *handle, int enable, long long start, int period) {
  model_of(handle)->epoch_schedule(enable != 0, uint64_t(start), uint32_t(period));
}

void mgbm_put_word(void *handle, long long word_index, long long data) {
  model_of(handle)->put_word(uint64_t(word_index), uint64_t(data));
}

void mgbm_block(void *handle, int kind, long long block, int *epoch, int *late, int *offset) {
  const mgb::BlockTag tag = model_of(handle)->block(kind, uint64_t(block));
  *epoch = tag.epoch;
  *late = tag.late;
  *offset = tag.offset;
}

void mgbm_block_tagged(void *handle, int kind, long long block, int epoch, int late, int offset) {
  mgb::BlockTag tag;
  tag.epoch = epoch != 0;
  tag.late = late != 0;
  tag.offset = offset & 511;
  model_of(handle)->block_tagged(kind, uint64_t(block), tag);
}

int mgbm_pop(void *handle, int ring, svBitVecVal *record, long long *group, int *channel,
             int *rates, int *carrier_rate, int *code_rate) {
  mgb::Record r;
  if (!model_of(handle)->pop(ring, r)) return 0;
  record_to_bits(r, record);
  *group = r.group;
  *channel = r.channel;
  *rates = r.rates ? 1 : 0;
  *carrier_rate = int(r.carrier_rate);
  *code_rate = int(r.code_rate);
  return 1;
}

int mgbm_peek(void *handle, int ring, int position, svBitVecVal *record, long long *group,
              int *channel, int *rates, int *carrier_rate, int *code_rate) {
  const auto &queue = model_of(handle)->queue(ring);
  if (position < 0 || size_t(position) >= queue.size()) return 0;
  const mgb::Record &r = queue[size_t(position)];
  record_to_bits(r, record);
  *group = r.group;
  *channel = r.channel;
  *rates = r.rates ? 1 : 0;
  *carrier_rate = int(r.carrier_rate);
  *code_rate = int(r.code_rate);
  return 1;
}

int mgbm_remove(void *handle, int ring, int position) {
  if (position < 0) return 0;
  return model_of(handle)->remove(ring, size_t(position)) ? 1 : 0;
}

int mgbm_pending(void *handle, int ring) { return int(model_of(handle)->pending(ring)); }

void mgbm_lfsr_for_chip(void *handle, int signal, int init1, int init2, int chip, int *state1,
                        int *state2, int *count1, int *count2) {
  const mgb::LfsrState st =
      model_of(handle)->lfsr_for_chip(signal, uint32_t(init1), uint32_t(init2), uint32_t(chip));
  *state1 = int(st.state1);
  *state2 = int(st.state2);
  *count1 = int(st.count1);
  *count2 = int(st.count2);
}

void mgbm_lfsr_behind(void *handle, int signal, int init1, int init2, int code_index, int *state1,
                      int *state2, int *count1, int *count2) {
  const mgb::LfsrState st = model_of(handle)->lfsr_behind(signal, uint32_t(init1), uint32_t(init2),
                                                          uint32_t(code_index) & 0xffffff);
  *state1 = int(st.state1);
  *state2 = int(st.state2);
  *count1 = int(st.count1);
  *count2 = int(st.count2);
}

void mgbm_channel(void *handle, int channel, int *enabled, int *error, int *accumulating,
                  int *generation, long long *phi, int *carrier_rate, int *code_index,
                  int *code_frac, int *code_rate, int *int_count, int *period_index,
                  int *commit_pending, int *command_pending) {
  const mgb::ChannelView v = model_of(handle)->view(channel);
  *enabled = v.enabled;
  *error = v.error;
  *accumulating = v.accumulating;
  *generation = v.generation;
  *phi = (long long)v.phi;
  *carrier_rate = int(v.carrier_rate);
  *code_index = int(v.code_index);
  *code_frac = int(v.code_frac);
  *code_rate = int(v.code_rate);
  *int_count = v.int_count;
  *period_index = v.period_index;
  *commit_pending = v.commit_pending;
  *command_pending = v.command_pending;
}

void mgbm_clear_error(void *handle, int channel) { model_of(handle)->clear_error(channel); }

long long mgbm_next_block(void *handle) { return (long long)model_of(handle)->next_block(); }

void mgbm_set_profile(void *handle, int profile, const svBitVecVal *words) {
  uint32_t w[mgb::kProfileWords];
  for (int k = 0; k < mgb::kProfileWords; ++k) w[k] = uint32_t(words[k]);
  model_of(handle)->set_profile(profile, w);
}

void mgbm_loop_mode_at(void *handle, int channel, int hw_loop, long long effective_block) {
  model_of(handle)->loop_mode_at(channel, hw_loop != 0, uint64_t(effective_block));
}

int mgbm_hw_loop(void *handle, int channel) { return model_of(handle)->view(channel).hw_loop ? 1 : 0; }

// loop status of a channel as a measurement record would show it
long long mgbm_loop_status(void *handle, int channel) {
  return (long long)mgb::Loop::status_of(model_of(handle)->loop().state(channel));
}

const char *mgbm_warnings(void *handle) {
  warning_text = model_of(handle)->take_warnings();
  return warning_text.c_str();
}

}  // extern "C"
