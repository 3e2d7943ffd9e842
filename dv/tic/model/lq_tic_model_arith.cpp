// ============================================================================
// lq_tic_model_arith.cpp : window sums, estimation and loop arithmetic
// ============================================================================
#include <cstdlib>

#include "lq_tic_model.h"

namespace tic {

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
int Size::q() const {
  int value = 0;
  while ((1 << (value + 1)) <= subadcs) ++value;
  return value;
}

int Size::g() const {
  int value = 0;
  while ((1 << (value + 1)) <= per_sub()) ++value;
  return value;
}

// ----------------------------------------------------------------------------
// Window sums
// ----------------------------------------------------------------------------
void Sums::clear(int subadcs) {
  s1.assign(subadcs, 0);
  s2.assign(subadcs, 0);
  s3.assign(subadcs, 0);
  fs.assign(subadcs, 0);
}

void add_word(const Size& size, const int8_t* samples, int previous, Sums& sums) {
  for (int n = 0; n < size.lanes; ++n) {
    const int k = n % size.subadcs;
    const int x = samples[n];
    const int before = n == 0 ? previous : samples[n - 1];
    sums.s1[k] += x;
    sums.s2[k] += std::abs(x);
    sums.s3[k] += std::abs(x - before);
    sums.fs[k] += (x == -64 || x == 63) ? 1 : 0;
  }
}

// ----------------------------------------------------------------------------
// Means and errors
// ----------------------------------------------------------------------------
int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t(1) << -shift);
  // Arithmetic shift is a floor division for negative values as well
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

Means window_means(const Size& size, const Sums& sums, int window_log) {
  const int shift = window_log + size.g();
  const int subadcs = size.subadcs;
  Means means;
  means.m1.resize(subadcs);
  means.m2.resize(subadcs);
  means.m3.resize(subadcs);
  int64_t total2 = 0;
  int64_t total3 = 0;
  for (int k = 0; k < subadcs; ++k) {
    means.m1[k] = floor_shift(sums.s1[k] * (1 << kMeanFrac), shift);
    means.m2[k] = floor_shift(sums.s2[k] * (1 << kMeanFrac), shift);
    means.m3[k] = floor_shift(sums.s3[k] * (1 << kMeanFrac), shift);
    total2 += means.m2[k];
    total3 += means.m3[k];
  }
  means.mean2 = floor_shift(total2, size.q());
  means.mean3 = floor_shift(total3, size.q());
  return means;
}

Errors window_errors(const Means& means) {
  const int subadcs = static_cast<int>(means.m1.size());
  Errors errors;
  errors.offset.resize(subadcs);
  errors.gain.resize(subadcs);
  errors.pair.resize(subadcs);
  errors.skew.resize(subadcs);
  for (int k = 0; k < subadcs; ++k) {
    const int before = (k + subadcs - 1) % subadcs;
    errors.offset[k] = -means.m1[k];
    errors.gain[k] = means.mean2 - means.m2[k];
    errors.pair[k] = 2 * means.m3[k] * means.mean2 - means.mean3 * (means.m2[k] + means.m2[before]);
  }
  for (int k = 0; k < subadcs; ++k)
    errors.skew[k] = errors.pair[(k + 1) % subadcs] - errors.pair[k];
  return errors;
}

// ----------------------------------------------------------------------------
// Loop update
// ----------------------------------------------------------------------------
Steps steps_of(uint32_t step_register) {
  Steps steps;
  steps.offset = static_cast<int>(step_register & 0xF);
  steps.gain = static_cast<int>((step_register >> 4) & 0xF);
  steps.skew = static_cast<int>((step_register >> 8) & 0xF);
  return steps;
}

void Loops::clear(int subadcs) {
  for (int trim = 0; trim < kTrims; ++trim) {
    acc[trim].assign(subadcs, 0);
    code[trim].assign(subadcs, 0);
  }
}

int32_t saturate_update(int64_t value) {
  if (value < kUpdateMin) return kUpdateMin;
  if (value > kUpdateMax) return kUpdateMax;
  return static_cast<int32_t>(value);
}

int32_t limit_acc(int64_t value) {
  if (value < -kAccLimit) return -kAccLimit;
  if (value > kAccLimit) return kAccLimit;
  return static_cast<int32_t>(value);
}

int round_code(int32_t acc) {
  return static_cast<int>(floor_shift(int64_t(acc) + (1 << (kFrac - 1)), kFrac));
}

UpdateResult apply_update(const Size& size, const Errors& errors, const Steps& steps,
                          unsigned enable, bool tracking, int max_step, Loops& loops) {
  const int subadcs = size.subadcs;
  const int q = size.q();
  UpdateResult result;
  for (int trim = 0; trim < kTrims; ++trim) result.delta[trim].assign(subadcs, 0);

  // Updates and common parts
  std::vector<int64_t> offset(subadcs), gain(subadcs), skew(subadcs);
  int64_t gain_total = 0;
  int64_t skew_total = 0;
  for (int k = 0; k < subadcs; ++k) {
    offset[k] = saturate_update(floor_shift(errors.offset[k] * (1 << kFrac), steps.offset));
    const int64_t gain_raw = saturate_update(floor_shift(errors.gain[k] * (1 << kFrac), steps.gain));
    gain[k] = floor_shift(gain_raw, q) * (int64_t(1) << q);
    const int64_t sign = errors.skew[k] > 0 ? 1 : errors.skew[k] < 0 ? -1 : 0;
    skew[k] = sign * (int64_t(1) << (kFrac - steps.skew));
    gain_total += gain[k];
    skew_total += skew[k];
  }
  const int64_t gain_common = gain_total / subadcs;
  const int64_t skew_common = skew_total / subadcs;

  // Accumulators
  for (int k = 0; k < subadcs; ++k) {
    const int64_t delta[kTrims] = {offset[k], gain[k] - gain_common, skew[k] - skew_common};
    for (int trim = 0; trim < kTrims; ++trim) {
      if (!((enable >> trim) & 1)) continue;
      result.delta[trim][k] = static_cast<int32_t>(delta[trim]);
      loops.acc[trim][k] = limit_acc(loops.acc[trim][k] + delta[trim]);
    }
  }
  for (int trim = 0; trim < kTrims; ++trim)
    for (int k = 0; k < subadcs; ++k)
      if (((enable >> trim) & 1) && std::abs(loops.acc[trim][k]) == kAccLimit)
        result.rails |= kIntRailOffset << trim;

  // Codes, rate-limited, with hysteresis in tracking
  for (int trim = 0; trim < kTrims; ++trim) {
    if (!((enable >> trim) & 1)) continue;
    const int limit = trim == kSkew ? 1 : max_step;
    for (int k = 0; k < subadcs; ++k) {
      const int32_t acc = loops.acc[trim][k];
      int& code = loops.code[trim][k];
      if (tracking && std::abs(int64_t(acc) - int64_t(code) * (1 << kFrac)) < (1 << kFrac)) continue;
      int step = round_code(acc) - code;
      if (step > limit) step = limit;
      if (step < -limit) step = -limit;
      if (std::abs(step) > 1) result.moved_more = true;
      code += step;
    }
  }
  return result;
}

}  // namespace tic
