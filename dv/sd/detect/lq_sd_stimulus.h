// ============================================================================
// lq_sd_stimulus.h : 1+D detection stimuli and noise levels
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace sd_detect {

// ----------------------------------------------------------------------------
// Line constants
// ----------------------------------------------------------------------------
constexpr double kSdSymbolRate = 106.25e9;
constexpr int    kRefUnit      = 16;
constexpr int    kFfeTaps      = 15;
constexpr int    kSampleMin    = -128;
constexpr int    kSampleMax    = 127;

extern const double kPam4[4];
extern const double kPam4Eye80[4];

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
struct Case {
  std::string stimulus;
  bool precode;
};

// ideal, eye80, 500m and 2km, each without and with precoding
const std::vector<Case>& case_table();

// ----------------------------------------------------------------------------
// FFE of the optical stimuli
// ----------------------------------------------------------------------------
// y(n) = sum over i of taps[i] * x(n + main_pos - i), where x(n) is the
// sample of symbol n at offset shift from the channel's nominal sample
struct Equalizer {
  int shift = 0;
  int main_pos = 0;
  double taps[kFfeTaps] = {};
  double mse = 0.0;
  double noise_gain = 0.0;
};

Equalizer train_equalizer(const std::string& stimulus, bool precode);

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------
// clean[n] is the sample of symbol n before the added noise and rounding, and
// noise[n] the added noise of unit sigma as it reaches the sample. means[4 * p + c] is the
// true conditional mean of transition (p, c).
struct Run {
  Case entry;
  int64_t count = 0;
  int initial = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> line;
  std::vector<double> clean;
  std::vector<double> noise;
  double means[16] = {};
  Equalizer equalizer;

  void samples(double sigma, std::vector<int8_t>& out) const;
};

Run make_run(const Case& entry, int64_t count, uint64_t seed);

// Means rounded to the 8-bit references of the block
void round_references(const double* means, int* references);

// ----------------------------------------------------------------------------
// Noise levels file (dv/tests/cases/sd_noise_levels.txt)
// ----------------------------------------------------------------------------
struct NoiseLevel {
  std::string stimulus;
  bool precode = false;
  double sigma = 0.0;
  double ser = 0.0;
};

std::vector<NoiseLevel> read_noise_levels(const std::string& path);
const NoiseLevel* find_noise_level(const std::vector<NoiseLevel>& levels, const Case& entry);

const char* precode_name(bool precode);

}  // namespace sd_detect
