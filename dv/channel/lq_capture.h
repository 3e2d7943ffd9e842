// ============================================================================
// lq_capture.h : channel capture over one UI of phases
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "lq_channel.h"
#include "lq_serial_eq.h"

namespace channel_model {

constexpr int kFirstPhaseCode = kPhaseMid - kOversample / 2;

// Noiseless signal and unit thermal noise of every symbol at the phase codes
// first_code to first_code + codes - 1, stored as [k * codes + code - first_code]
struct Capture {
  std::string channel;
  int64_t count = 0;
  int first_code = kFirstPhaseCode;
  int codes = kOversample;
  std::vector<float> signal;
  std::vector<float> noise;
  std::vector<uint8_t> symbols;

  void samples(int phase_code, double noise_lsb, std::vector<double>& x, int64_t limit = -1) const;
};

Capture capture_channel(const ChannelParams& params, uint64_t seed, int64_t count, int first_code = kFirstPhaseCode,
                        int codes = kOversample);

// Serial equalizer at its best main position and phase for one noise level
struct Operating {
  int main_pos = 2;
  int phase_code = kPhaseMid;
  SerialResult result;
};

Operating search_operating(const Capture& capture, bool dfe, double noise_lsb, int64_t measure);
Operating search_main_pos(const Capture& capture, bool dfe, double noise_lsb, int phase_code, int64_t measure);
SerialResult run_at(const Capture& capture, bool dfe, double noise_lsb, int main_pos, int phase_code, int64_t measure);

}  // namespace channel_model
