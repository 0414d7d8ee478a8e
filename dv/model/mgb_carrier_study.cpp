// Wipe-off replicas for the carrier-table study build (make carrier-study)

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "mgb_model.h"

namespace mgb {

namespace {

constexpr double kTwoPi = 6.283185307179586476925;

// coherent gain of the dithered table averaged over the phase
constexpr double kLength = 2.68;

// 16-entry table of the earlier design, indexed by PHI[31:28] without dither
constexpr int kOldSin[16] = {1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};
constexpr int kOldCos[16] = {3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};

enum Variant {
  kTable,
  kTableScaled,
  kExact,
  kFine,
  kAngle,
  kLengthOnly,
  kOld,
  kOldScaled,
  kDitherMs,
  kDitherXor,
  kDitherXor4
};

struct Choice {
  const char *name;
  Variant variant;
};

constexpr Choice kChoices[] = {{"table", kTable},
                               {"table_scaled", kTableScaled},
                               {"exact", kExact},
                               {"fine32", kFine},
                               {"angle", kAngle},
                               {"length", kLengthOnly},
                               {"table16", kOld},
                               {"table16_scaled", kOldScaled},
                               {"dither_ms", kDitherMs},
                               {"dither_xor", kDitherXor},
                               {"dither_xor4", kDitherXor4}};

Variant chosen() {
  static int variant = -1;
  if (variant < 0) {
    const char *name = std::getenv("MGB_CARRIER");
    if (name == nullptr) name = "table";
    for (const Choice &c : kChoices)
      if (std::strcmp(name, c.name) == 0) variant = c.variant;
    if (variant < 0) {
      std::fprintf(stderr, "MGB_CARRIER=%s names no replica of the study build\n", name);
      std::exit(2);
    }
    std::fprintf(stderr, "carrier replica %s\n", name);
  }
  return Variant(variant);
}

// Replicas computed in floating point are scaled by 16 by default, so that rounding a wiped
// sample to an integer costs nothing measurable. The scale also lifts the loop engine's
// lock and C/N0 arithmetic clear of its truncations, so table_scaled and table16_scaled give
// the tables at the same scale.
double replica_scale() {
  static double scale = -1.0;
  if (scale < 0.0) {
    const char *text = std::getenv("MGB_CARRIER_SCALE");
    scale = text ? std::atof(text) : 16.0;
  }
  return scale;
}

double angle_of(uint64_t phi) { return kTwoPi * double(uint32_t(phi)) / 4294967296.0; }

void rotate(int level_i, int level_q, double c, double s, int &wipe_i, int &wipe_q) {
  wipe_i = int(std::lround(level_i * c + level_q * s));
  wipe_q = int(std::lround(level_q * c - level_i * s));
}

void entry(int level_i, int level_q, int c, int s, int scale, int &wipe_i, int &wipe_q) {
  wipe_i = scale * (level_i * c + level_q * s);
  wipe_q = scale * (level_q * c - level_i * s);
}

// Block terms whose two low bits, which pick the entry at a phase on the table's grid, change
// their order from one millisecond (four blocks) to the next. dither_ms turns them after the
// multiply, which is no longer a permutation of the 512 blocks. dither_xor and dither_xor4
// turn the block index before it, which keeps one.
uint32_t block_term(uint64_t block) {
  const uint32_t b = uint32_t(block & 511u);
  if (chosen() == kDitherMs) return ((91u * b) & 511u) ^ ((b >> 2) & 3u);
  uint32_t turned = b ^ ((b >> 2) & 3u);
  if (chosen() == kDitherXor4) turned ^= ((b >> 4) & 3u) << 2;
  return (91u * turned) & 511u;
}

}  // namespace

void study_wipe(int level_i, int level_q, uint64_t phi, int offset, uint64_t block, int &wipe_i, int &wipe_q) {
  const int k = Model::carrier_index(phi, offset, block);
  const int c = Model::cos_table(k);
  const int s = Model::sin_table(k);
  const double gain = replica_scale() * kLength;
  switch (chosen()) {
    case kTable:
      entry(level_i, level_q, c, s, 1, wipe_i, wipe_q);
      break;
    case kTableScaled:
      entry(level_i, level_q, c, s, 16, wipe_i, wipe_q);
      break;
    case kExact: {
      const double theta = angle_of(phi);
      rotate(level_i, level_q, gain * std::cos(theta), gain * std::sin(theta), wipe_i, wipe_q);
      break;
    }
    case kFine: {
      // exact entries at the phases that the dithered index gives them, (k - 1.5)/32 cycle
      const double theta = kTwoPi * (k - 1.5) / 32.0;
      rotate(level_i, level_q, gain * std::cos(theta), gain * std::sin(theta), wipe_i, wipe_q);
      break;
    }
    case kAngle: {
      // the entry's angle at the mean length
      const double theta = std::atan2(double(s), double(c));
      rotate(level_i, level_q, gain * std::cos(theta), gain * std::sin(theta), wipe_i, wipe_q);
      break;
    }
    case kLengthOnly: {
      // the exact phase at the entry's length
      const double theta = angle_of(phi);
      const double length = replica_scale() * std::hypot(double(c), double(s));
      rotate(level_i, level_q, length * std::cos(theta), length * std::sin(theta), wipe_i, wipe_q);
      break;
    }
    case kOld:
    case kOldScaled: {
      const int j = int((phi >> 28) & 15);
      entry(level_i, level_q, kOldCos[j], kOldSin[j], chosen() == kOld ? 1 : 16, wipe_i, wipe_q);
      break;
    }
    case kDitherMs:
    case kDitherXor:
    case kDitherXor4: {
      const uint32_t dither = Model::reverse9(uint32_t(offset) & 511u) ^ Model::reverse9(block_term(block));
      const int j = int(((uint32_t(phi >> 20) + dither) & 0xfffu) >> 7);
      entry(level_i, level_q, Model::cos_table(j), Model::sin_table(j), 1, wipe_i, wipe_q);
      break;
    }
  }
}

}  // namespace mgb
