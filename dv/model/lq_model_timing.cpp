// ============================================================================
// lq_model_timing.cpp : timing recovery cycle model
// ============================================================================
#include <cstdint>

#include "lq_model.h"

using namespace lq;

// ============================================================================
// Arithmetic
// ============================================================================
// Mueller-Muller output over the ten lanes of a token
int LqTiming::detector(const int x[][2], const int dec[][2]) {
  int ted = 0;
  for (int j = 0; j < kAdaptLanes; ++j)
    ted += x[j][0] * kAmplitude[dec[j][1]] - x[j][1] * kAmplitude[dec[j][0]];
  return ted;
}

int LqTiming::scaled_bias(int bias, uint32_t cal_ampl) {
  const int64_t scale = (cal_ampl & kCalAmplValid) ? (cal_ampl & kCalAmplMask) : 128;
  return static_cast<int>((bias * scale) >> 7);
}

unsigned LqTiming::loop(int& pa, int32_t& integral, int ted, int kp, int ki, int step) {
  const int64_t sum = static_cast<int64_t>(integral) + ted;
  const int64_t next_integral = sum > INT32_MAX ? INT32_MAX : (sum < INT32_MIN ? INT32_MIN : sum);
  const int64_t limit = static_cast<int64_t>(step) << kPhaseFrac;
  const int64_t unlimited = (static_cast<int64_t>(ted) >> kp) + (next_integral >> ki);
  const int64_t d = unlimited < -limit ? -limit : (unlimited > limit ? limit : unlimited);

  unsigned rail = 0;
  const int64_t target = pa + d;
  if (target < 0) {
    pa = 0;
    rail = kRailLow;
  } else if (target > kPhaseAccMax) {
    pa = kPhaseAccMax;
    rail = kRailHigh;
  } else {
    pa = static_cast<int>(target);
  }

  // I stops when ted points past a limit that changed d or PA in this update
  const bool low = unlimited < -limit || rail == kRailLow;
  const bool high = unlimited > limit || rail == kRailHigh;
  const bool held = (ted < 0 && low) || (ted > 0 && high);
  if (!held) integral = static_cast<int32_t>(next_integral);
  return rail;
}

// ============================================================================
// Cycle model
// ============================================================================
void LqTiming::reset() {
  pa_ = kPhaseMid << kPhaseFrac;
  integral_ = 0;
  rails_ = 0;
  event_ = false;
  token_valid_ = false;
}

void LqTiming::outputs(Out& out) const {
  out.phase_code = phase_code();
  out.rails = rails_;
  out.rail_event = event_;
  out.integral = integral_;
}

bool LqTiming::clock(const In& in) {
  if (!in.rst_n) {
    reset();
    return false;
  }
  rails_ &= ~in.rail_clear;
  event_ = false;

  // Token registered in t + D + 1, applied at the end of t + D + 2
  if (in.phase_write) {
    pa_ = static_cast<int>(in.phase_data & 0x7F) << kPhaseFrac;
    integral_ = 0;
  } else if (token_valid_ && !in.halt_t) {
    const int shift = token_track_ ? 8 : 0;
    const int kp = (in.gain >> shift) & 15;
    const int ki = (in.gain >> (shift + 4)) & 15;
    const unsigned rail = loop(pa_, integral_, ted_, kp, ki, in.phase_step);
    rails_ |= rail;
    event_ = rail != 0;
  }

  token_valid_ = in.tim_valid;
  token_track_ = in.tim_track;
  ted_ = in.tim_valid ? detector(in.tim_x, in.tim_dec) + in.bias : 0;
  return event_;
}
