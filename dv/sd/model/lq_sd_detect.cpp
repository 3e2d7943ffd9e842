// ============================================================================
// lq_sd_detect.cpp : min-plus span tree and block fold
// ============================================================================
#include <stdexcept>

#include "lq_sd_model.h"

namespace sd {

// ----------------------------------------------------------------------------
// References and branch metrics
// ----------------------------------------------------------------------------
RefSet grid_set(int unit) {
  static const int kAmplitude[kStates] = {-3, -1, 1, 3};
  RefSet set;
  for (int p = 0; p < kStates; ++p)
    for (int c = 0; c < kStates; ++c)
      set.ref[kStates * p + c] = static_cast<int8_t>(unit * (kAmplitude[c] + kAmplitude[p]));
  return set;
}

int branch_metric(int sample, int reference) {
  const int difference = sample - reference;
  const int metric = (difference * difference) >> kBmShift;
  return metric > kBmMax ? kBmMax : metric;
}

// ----------------------------------------------------------------------------
// Spans
// ----------------------------------------------------------------------------
Span step_span(int sample, const RefSet& refs) {
  Span span;
  for (int i = 0; i < kRefs; ++i) {
    span.metric[i] = branch_metric(sample, refs.ref[i]);
    span.survivor[i] = 0;
  }
  span.steps = 1;
  return span;
}

Span min_plus(const Span& earlier, const Span& later) {
  Span product;
  product.steps = earlier.steps + later.steps;
  const int middle_shift = 2 * (earlier.steps - 1);
  const int later_shift = 2 * earlier.steps;
  for (int s = 0; s < kStates; ++s) {
    for (int e = 0; e < kStates; ++e) {
      int best_m = 0;
      int32_t best = earlier.metric[kStates * s] + later.metric[e];
      for (int m = 1; m < kStates; ++m) {
        const int32_t sum = earlier.metric[kStates * s + m] + later.metric[kStates * m + e];
        if (sum < best) {
          best = sum;
          best_m = m;
        }
      }
      const int entry = kStates * s + e;
      product.metric[entry] = best;
      product.survivor[entry] = earlier.survivor[kStates * s + best_m] |
                                (static_cast<uint64_t>(best_m) << middle_shift) |
                                (later_shift < 64 ? later.survivor[kStates * best_m + e] << later_shift : 0);
    }
  }
  return product;
}

Span half_block_span(const int8_t* samples, int half, const RefSet& refs) {
  Span level[32];
  for (int j = 0; j < half / 2; ++j)
    level[j] = min_plus(step_span(samples[2 * j], refs), step_span(samples[2 * j + 1], refs));

  for (int count = half / 2; count > 1; count /= 2)
    for (int j = 0; j < count / 2; ++j) level[j] = min_plus(level[2 * j], level[2 * j + 1]);
  return level[0];
}

int survivor_symbol(const Span& span, int entry, int step) {
  return static_cast<int>((span.survivor[entry] >> (2 * step)) & 3);
}

Carry cleared_carry(int half) {
  Carry carry;
  carry.warm.steps = half;
  carry.last.steps = half;
  return carry;
}

// ----------------------------------------------------------------------------
// Block fold
// ----------------------------------------------------------------------------
BlockFold fold_window(const Span& warm, const Span& first, const Span& second, const Span& tail,
                      uint8_t* levels) {
  BlockFold fold;
  for (int s = 0; s < kStates; ++s) {
    int32_t alpha = warm.metric[s];
    int32_t beta = tail.metric[kStates * s];
    for (int j = 1; j < kStates; ++j) {
      if (warm.metric[kStates * j + s] < alpha) alpha = warm.metric[kStates * j + s];
      if (tail.metric[kStates * s + j] < beta) beta = tail.metric[kStates * s + j];
    }
    fold.alpha[s] = alpha;
    fold.beta[s] = beta;
  }

  for (int m = 0; m < kStates; ++m) {
    fold.u[m] = fold.alpha[0] + first.metric[m];
    fold.start[m] = 0;
    fold.v[m] = second.metric[kStates * m] + fold.beta[0];
    fold.end[m] = 0;
    for (int j = 1; j < kStates; ++j) {
      const int32_t u = fold.alpha[j] + first.metric[kStates * j + m];
      const int32_t v = second.metric[kStates * m + j] + fold.beta[j];
      if (u < fold.u[m]) {
        fold.u[m] = u;
        fold.start[m] = j;
      }
      if (v < fold.v[m]) {
        fold.v[m] = v;
        fold.end[m] = j;
      }
    }
  }

  fold.middle = 0;
  fold.cost = fold.u[0] + fold.v[0];
  for (int m = 1; m < kStates; ++m) {
    if (fold.u[m] + fold.v[m] < fold.cost) {
      fold.cost = fold.u[m] + fold.v[m];
      fold.middle = m;
    }
  }

  // Decisions
  const int m = fold.middle;
  const int first_entry = kStates * fold.start[m] + m;
  const int second_entry = kStates * m + fold.end[m];
  for (int j = 0; j < first.steps - 1; ++j) levels[j] = static_cast<uint8_t>(survivor_symbol(first, first_entry, j));
  levels[first.steps - 1] = static_cast<uint8_t>(m);
  uint8_t* rest = levels + first.steps;
  for (int j = 0; j < second.steps - 1; ++j) rest[j] = static_cast<uint8_t>(survivor_symbol(second, second_entry, j));
  rest[second.steps - 1] = static_cast<uint8_t>(fold.end[m]);
  return fold;
}

// ----------------------------------------------------------------------------
// Word detection
// ----------------------------------------------------------------------------
Detector::Detector(int lanes, int block) : lanes_(lanes), block_(block) {
  if (block < 4 || block > 64 || (block & (block - 1)) != 0)
    throw std::invalid_argument("BLOCK must be a power of two from 4 to 64");
  if (lanes <= 0 || lanes > 4096 || lanes % block != 0)
    throw std::invalid_argument("LANES must be a multiple of BLOCK, at most 4096");
}

void Detector::decide(const int8_t* samples, const RefSet& refs, Carry& carry, uint8_t* levels,
                      std::vector<Span>* halves, std::vector<BlockFold>* folds) const {
  const int h = half();
  const int count = 2 * lanes_ / block_;
  std::vector<Span> local;
  std::vector<Span>& spans = halves ? *halves : local;
  spans.resize(count);
  for (int j = 0; j < count; ++j) spans[j] = half_block_span(samples + j * h, h, refs);
  if (folds) folds->clear();

  for (int b = 0; b < lanes_ / block_; ++b) {
    const Span& warm = b == 0 ? carry.warm : spans[2 * b - 2];
    const Span& first = b == 0 ? carry.last : spans[2 * b - 1];
    BlockFold fold = fold_window(warm, first, spans[2 * b], spans[2 * b + 1], levels + b * block_);
    if (folds) folds->push_back(fold);
  }

  carry.warm = spans[count - 2];
  carry.last = spans[count - 1];
}

}  // namespace sd
