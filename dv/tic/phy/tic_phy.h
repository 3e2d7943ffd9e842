// ============================================================================
// tic_phy.h : interleaved ADC with mismatch and trims
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "lq_channel.h"

namespace tic {

// ----------------------------------------------------------------------------
// PHY constants
// ----------------------------------------------------------------------------
constexpr int    kMaxSubAdcs     = 16;
constexpr int    kCodeMax        = 63;
constexpr double kSampleRate     = channel_model::kSymbolRate;
constexpr double kLsbOffset      = 1.0 / 8.0;    // ADC LSB per code
constexpr double kLsbGain        = 0.125e-2;     // relative gain per code
constexpr double kLsbSkew        = 50e-15;       // seconds per code
constexpr double kOffsetSpread   = 6.0;          // ADC LSB
constexpr double kGainSpread     = 0.06;
constexpr double kSkewSpread     = 1.5e-12;      // seconds
constexpr int    kDefaultDelay   = 48;           // cycles from port to samples
constexpr int    kMaxDelay       = 64;
constexpr double kFullScale      = 64.0;         // sine amplitude at 0 dBFS
constexpr double kSineLevelDb    = -1.0;
constexpr double kSineNoiseLsb   = 0.5;          // sub-ADC noise on the sines

using CodeSet = std::array<int, kMaxSubAdcs>;

struct Codes {
  CodeSet offset{};
  CodeSet gain{};
  CodeSet skew{};
  bool operator==(const Codes& other) const {
    return offset == other.offset && gain == other.gain && skew == other.skew;
  }
};

// Offsets in ADC LSB, gains as relative error, skews in seconds (late > 0)
struct Mismatch {
  int subadcs = kMaxSubAdcs;
  std::array<double, kMaxSubAdcs> offset{};
  std::array<double, kMaxSubAdcs> gain{};
  std::array<double, kMaxSubAdcs> skew{};
};

Mismatch draw_mismatch(uint64_t seed, int subadcs);
Codes best_codes(const Mismatch& mismatch);
std::string describe(const Mismatch& mismatch);
std::string describe(const Codes& codes, int subadcs);

// ----------------------------------------------------------------------------
// Stimuli
// ----------------------------------------------------------------------------
enum class Source { kSine, kChannel };

struct Stimulus {
  std::string name;
  Source source;
  double frequency = 0.0;  // sine, fraction of the sample rate
  std::string channel;     // channel table name
  double noise_lsb = 0.0;  // thermal noise of the channel, or sub-ADC noise of the sine
  int main_pos = 2;        // serial equalizer
  int phase_code = channel_model::kPhaseMid;
};

// Sines near 0.11 and 0.41 fs, and the channels at the noise level of the
// DFE variant's operating point
std::vector<Stimulus> stimuli(const std::string& levels_path);
const Stimulus* find_stimulus(const std::vector<Stimulus>& list, const std::string& name);

// ----------------------------------------------------------------------------
// Waveform at the sample instants
// ----------------------------------------------------------------------------
// value(s, delay) is the ADC input of sample s taken delay sample periods
// after its nominal instant. Samples must be asked for in about ascending
// order, so one waveform can feed several PHYs that run in step.
class Waveform {
 public:
  virtual ~Waveform() = default;
  virtual double value(int64_t sample, double delay) = 0;
  virtual uint8_t level(int64_t) { return 0; }
};

class SineWave : public Waveform {
 public:
  SineWave(double frequency, double amplitude, double phase);
  double value(int64_t sample, double delay) override;

 private:
  double frequency_;
  double amplitude_;
  double phase_;
};

// The channel's 32x oversampled signal and thermal noise, linearly
// interpolated between points
class ChannelWave : public Waveform {
 public:
  ChannelWave(const channel_model::ChannelParams& params, double noise_lsb, int phase_code, uint64_t seed);
  double value(int64_t sample, double delay) override;
  uint8_t level(int64_t symbol) override { return channel_.level(symbol); }
  channel_model::Channel& channel() { return channel_; }

 private:
  channel_model::Channel channel_;
  double noise_lsb_;
  int phase_shift_;
};

std::shared_ptr<Waveform> make_waveform(const Stimulus& stimulus, uint64_t seed);

// ----------------------------------------------------------------------------
// PHY
// ----------------------------------------------------------------------------
class Phy {
 public:
  Phy(std::shared_ptr<Waveform> waveform, const Mismatch& mismatch, double adc_noise_lsb, uint64_t noise_seed,
      int delay = kDefaultDelay);

  // Next word. codes are the trim ports in this cycle and reach the samples
  // delay cycles later.
  void word(int lanes, const Codes& codes, std::vector<int>& samples);

  // Codes in effect at once, with the history filled
  void set_codes(const Codes& codes);

  // Delay of every sub-ADC in sample periods, for a sampling phase that a
  // timing loop moves
  void set_common_delay(double delay) { common_delay_ = delay; }

  // Sample s before quantization with the codes now in effect
  double analogue(int64_t sample);

  // Mismatch-free sample at the nominal instant, without quantization
  double ideal(int64_t sample) { return waveform_->value(sample, 0.0); }

  int64_t samples_sent() const { return next_sample_; }
  const Mismatch& mismatch() const { return mismatch_; }
  const Codes& applied() const { return history_.front(); }
  Waveform& waveform() { return *waveform_; }

 private:
  std::shared_ptr<Waveform> waveform_;
  Mismatch mismatch_;
  double adc_noise_lsb_;
  channel_model::Gaussian noise_;
  std::deque<Codes> history_;
  double common_delay_ = 0.0;
  int64_t next_sample_ = 0;
};

}  // namespace tic
