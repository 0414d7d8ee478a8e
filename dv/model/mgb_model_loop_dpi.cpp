// DPI-C entry points of the loop engine model

#include <cstdint>
#include <string>

#include "mgb_model_loop.h"
#include "svdpi.h"

namespace {

mgb::Loop *loop_of(void *handle) { return static_cast<mgb::Loop *>(handle); }

uint64_t beat_of(const svBitVecVal *bits, int beat) {
  return uint64_t(uint32_t(bits[2 * beat])) | (uint64_t(uint32_t(bits[2 * beat + 1])) << 32);
}

void beats_to_bits(const uint64_t beat[8], svBitVecVal *bits) {
  for (int b = 0; b < 8; ++b) {
    bits[2 * b] = svBitVecVal(uint32_t(beat[b]));
    bits[2 * b + 1] = svBitVecVal(uint32_t(beat[b] >> 32));
  }
}

std::string loop_warning_text;

}  // namespace

extern "C" {

void *mgbl_new() { return new mgb::Loop(); }

void mgbl_free(void *handle) { delete loop_of(handle); }

void mgbl_reset(void *handle) { loop_of(handle)->reset(); }

void mgbl_set_profile(void *handle, int profile, const svBitVecVal *words) {
  uint32_t w[mgb::kProfileWords];
  for (int k = 0; k < mgb::kProfileWords; ++k) w[k] = uint32_t(words[k]);
  loop_of(handle)->set_profile(profile, w);
}

// one item; returns 1 when it gives a record
int mgbl_item(void *handle, int kind, int hw_loop, int profile, int int_periods, int carrier_rate,
              int code_rate, int ring, const svBitVecVal *record, svBitVecVal *out_record,
              int *out_ring, int *has_command, int *cmd_channel, int *cmd_generation,
              int *cmd_has_command, int *cmd_carrier_rate, int *cmd_code_rate, int *cmd_align,
              int *cmd_int_count) {
  mgb::LoopItem item;
  item.kind = kind;
  item.hw_loop = hw_loop != 0;
  item.profile = profile & 7;
  item.int_periods = int_periods & 0xff;
  item.carrier_rate = uint32_t(carrier_rate);
  item.code_rate = uint32_t(code_rate);
  item.ring = ring;
  for (int b = 0; b < 8; ++b) item.beat[b] = beat_of(record, b);
  const mgb::LoopOutput out = loop_of(handle)->process(item);
  beats_to_bits(out.beat, out_record);
  *out_ring = out.ring;
  *has_command = out.has_command;
  *cmd_channel = out.command.channel;
  *cmd_generation = out.command.generation;
  *cmd_has_command = out.command.has_command;
  *cmd_carrier_rate = int(out.command.carrier_rate);
  *cmd_code_rate = int(out.command.code_rate);
  *cmd_align = out.command.align;
  *cmd_int_count = out.command.int_count;
  return out.has_record ? 1 : 0;
}

int mgbl_state_valid(void *handle, int channel) { return loop_of(handle)->state(channel).valid; }

const char *mgbl_warnings(void *handle) {
  loop_warning_text = loop_of(handle)->take_warnings();
  return loop_warning_text.c_str();
}

}  // extern "C"
