// ============================================================================
// lq_model_timing.cpp : timing recovery cycle model
// ============================================================================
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

unsigned LqTiming::loop(int& pa, int& integral, int ted, int kp, int ki, int step) {
  const int q = ted >> ki;
  const int next_integral = saturate(integral + q, -(1 << 19), (1 << 19) - 1);
  const int limit = step << kPhaseFrac;
  const int d = saturate((ted >> kp) + next_integral, -limit, limit);

  unsigned rail = 0;
  const int target = pa + d;
  if (target < 0) {
    pa = 0;
    rail = kRailLow;
  } else if (target > kPhaseAccMax) {
    pa = kPhaseAccMax;
    rail = kRailHigh;
  } else {
    pa = target;
  }

  // The integral stops where it would push further into a rail
  const bool held = (rail == kRailLow && q < 0) || (rail == kRailHigh && q > 0);
  if (!held) integral = next_integral;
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
  ted_ = in.tim_valid ? detector(in.tim_x, in.tim_dec) : 0;
  return event_;
}
