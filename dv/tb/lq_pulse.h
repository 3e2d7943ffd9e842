// ============================================================================
// lq_pulse.h : PAM4 line through a given pulse
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "lq_bench.h"

// Sample k at phase code c is
//   round(gain x sum over j of A[a(k - j)] x p(j + (c - 64) / 32) + n(k))
// for j = kFirstCursor to kLastCursor, with a the Gray-decoded PRBS31 levels
// of the channel model and n Gaussian noise. The bench rounds and saturates.
class LqPulseLine : public LqLine {
 public:
  static constexpr int kFirstCursor = -3;
  static constexpr int kLastCursor = 6;

  LqPulseLine(std::function<double(double)> pulse, double gain, double noise_lsb,
              uint64_t noise_seed);

  double analogue(int64_t symbol, int phase_code) override;
  uint8_t level(int64_t symbol) override;

 private:
  // Symbols and noise are kept this far behind the newest one drawn, which
  // covers the output latency at every lane count
  static constexpr int64_t kKeep = 1 << 16;

  void extend(int64_t last);
  void set_phase(int phase_code);

  std::function<double(double)> pulse_;
  double gain_;
  double noise_lsb_;
  channel_model::Prbs31 prbs_;
  channel_model::Gaussian noise_;

  int64_t first_ = -kLastCursor;  // symbol of levels_.front()
  std::deque<uint8_t> levels_;
  std::deque<double> noise_samples_;

  int phase_code_ = -1;
  std::vector<double> taps_;  // p(j + (c - 64) / 32), j from kFirstCursor
};
