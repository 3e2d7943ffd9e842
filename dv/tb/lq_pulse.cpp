// ============================================================================
// lq_pulse.cpp : PAM4 line through a given pulse
// ============================================================================
#include "lq_pulse.h"

#include <stdexcept>
#include <utility>

namespace {

constexpr double kAmplitude[4] = {-3.0, -1.0, 1.0, 3.0};

}  // namespace

LqPulseLine::LqPulseLine(std::function<double(double)> pulse, double gain, double noise_lsb,
                         uint64_t noise_seed)
    : pulse_(std::move(pulse)), gain_(gain), noise_lsb_(noise_lsb), noise_(noise_seed) {}

// Levels and noise are drawn in symbol order, so a symbol always gets the
// same values however the samples are requested
void LqPulseLine::extend(int64_t last) {
  while (first_ + static_cast<int64_t>(levels_.size()) <= last) {
    levels_.push_back(static_cast<uint8_t>(prbs_.level()));
    noise_samples_.push_back(noise_.draw());
  }
  while (static_cast<int64_t>(levels_.size()) > kKeep) {
    levels_.pop_front();
    noise_samples_.pop_front();
    ++first_;
  }
}

void LqPulseLine::set_phase(int phase_code) {
  if (phase_code == phase_code_) return;
  phase_code_ = phase_code;
  const double shift = (phase_code - channel_model::kPhaseMid) / double(channel_model::kOversample);
  taps_.clear();
  for (int j = kFirstCursor; j <= kLastCursor; ++j) taps_.push_back(pulse_(j + shift));
}

double LqPulseLine::analogue(int64_t symbol, int phase_code) {
  extend(symbol - kFirstCursor);
  if (symbol - kLastCursor < first_) throw std::out_of_range("LqPulseLine: symbol no longer kept");
  set_phase(phase_code);
  double sum = 0.0;
  for (int j = kFirstCursor; j <= kLastCursor; ++j)
    sum += kAmplitude[levels_[symbol - j - first_]] * taps_[j - kFirstCursor];
  return gain_ * sum + noise_lsb_ * noise_samples_[symbol - first_];
}

uint8_t LqPulseLine::level(int64_t symbol) {
  extend(symbol);
  if (symbol < first_) throw std::out_of_range("LqPulseLine: symbol no longer kept");
  return levels_[symbol - first_];
}
