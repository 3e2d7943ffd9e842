// ============================================================================
// tic_phy.cpp : interleaved ADC with mismatch and trims
// ============================================================================
#include "tic_phy.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <stdexcept>

namespace tic {

namespace {

constexpr double kPi = 3.14159265358979323846;

// Sines at 0.11 and 0.41 fs moved by sqrt(2) and sqrt(3) x 1e-4 fs, so that
// the phases of every sub-ADC never repeat
const double kSineLow  = 0.11 + 1.4142135623730951e-4;
const double kSineHigh = 0.41 - 1.7320508075688772e-4;

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double uniform(uint64_t& state, double spread) {
  double unit = (splitmix(state) >> 11) * 0x1.0p-53;
  return spread * (2.0 * unit - 1.0);
}

int clip_code(double value) {
  return std::clamp(static_cast<int>(std::lround(value)), -kCodeMax, kCodeMax);
}

}  // namespace

// ============================================================================
// Mismatch
// ============================================================================
Mismatch draw_mismatch(uint64_t seed, int subadcs) {
  Mismatch mismatch;
  mismatch.subadcs = subadcs;
  uint64_t state = 0x7A3C5E91D2B4F608ull ^ (seed * 0x100000001B3ull);
  for (int k = 0; k < subadcs; ++k) {
    mismatch.offset[k] = uniform(state, kOffsetSpread);
    mismatch.gain[k] = uniform(state, kGainSpread);
    mismatch.skew[k] = uniform(state, kSkewSpread);
  }
  return mismatch;
}

// Gain and skew codes are taken against the mean gain and mean delay, which
// the engine leaves alone
Codes best_codes(const Mismatch& mismatch) {
  const int count = mismatch.subadcs;
  double gain_mean = 0.0;
  double skew_mean = 0.0;
  for (int k = 0; k < count; ++k) {
    gain_mean += (1.0 + mismatch.gain[k]) / count;
    skew_mean += mismatch.skew[k] / count;
  }
  Codes codes;
  for (int k = 0; k < count; ++k) {
    codes.offset[k] = clip_code(-mismatch.offset[k] / kLsbOffset);
    codes.gain[k] = clip_code(-((1.0 + mismatch.gain[k]) / gain_mean - 1.0) / kLsbGain);
    codes.skew[k] = clip_code(-(mismatch.skew[k] - skew_mean) / kLsbSkew);
  }
  return codes;
}

std::string describe(const Mismatch& mismatch) {
  double offset = 0.0, gain = 0.0, skew = 0.0;
  for (int k = 0; k < mismatch.subadcs; ++k) {
    offset = std::max(offset, std::fabs(mismatch.offset[k]));
    gain = std::max(gain, std::fabs(mismatch.gain[k]));
    skew = std::max(skew, std::fabs(mismatch.skew[k]));
  }
  char text[120];
  std::snprintf(text, sizeof text, "largest offset %.2f LSB, gain %.2f %%, skew %.3f ps", offset, 100.0 * gain,
                skew * 1e12);
  return text;
}

std::string describe(const Codes& codes, int subadcs) {
  std::string text;
  const CodeSet* sets[3] = {&codes.offset, &codes.gain, &codes.skew};
  const char* names[3] = {"O", "G", "T"};
  for (int t = 0; t < 3; ++t) {
    text += t ? " | " : "";
    text += names[t];
    for (int k = 0; k < subadcs; ++k) text += " " + std::to_string((*sets[t])[k]);
  }
  return text;
}

// ============================================================================
// Stimuli
// ============================================================================
std::vector<Stimulus> stimuli(const std::string& levels_path) {
  std::vector<Stimulus> list;
  list.push_back({"sine011", Source::kSine, kSineLow, "", kSineNoiseLsb});
  list.push_back({"sine041", Source::kSine, kSineHigh, "", kSineNoiseLsb});

  std::vector<channel_model::NoiseLevel> levels = channel_model::read_noise_levels(levels_path);
  for (const char* name : {"b2b", "2km"}) {
    const channel_model::NoiseLevel* level = channel_model::find_noise_level(levels, name, "lq_eq_dfe");
    if (!level) throw std::runtime_error(std::string("no noise level for ") + name);
    Stimulus stimulus{name, Source::kChannel, 0.0, name, level->noise_lsb};
    stimulus.main_pos = level->main_pos;
    stimulus.phase_code = level->phase_code;
    list.push_back(stimulus);
  }
  return list;
}

const Stimulus* find_stimulus(const std::vector<Stimulus>& list, const std::string& name) {
  for (const Stimulus& stimulus : list)
    if (stimulus.name == name) return &stimulus;
  return nullptr;
}

// ============================================================================
// Waveforms
// ============================================================================
SineWave::SineWave(double frequency, double amplitude, double phase)
    : frequency_(frequency), amplitude_(amplitude), phase_(phase) {}

// The cycle count is reduced exactly before the fraction is added, to keep
// the phase accurate over 2^27 samples
double SineWave::value(int64_t sample, double delay) {
  double cycles = std::fmod(static_cast<double>(sample) * frequency_, 1.0);
  return amplitude_ * std::sin(2.0 * kPi * (cycles + frequency_ * delay) + phase_);
}

ChannelWave::ChannelWave(const channel_model::ChannelParams& params, double noise_lsb, int phase_code,
                         uint64_t seed)
    : channel_(params, seed), noise_lsb_(noise_lsb) {
  phase_shift_ = channel_.nominal_offset() + phase_code - channel_model::kPhaseMid;
}

double ChannelWave::value(int64_t sample, double delay) {
  double position = delay * channel_model::kOversample;
  double whole = std::floor(position);
  double fraction = position - whole;
  int64_t index = sample * channel_model::kOversample + phase_shift_ + static_cast<int64_t>(whole);
  double first = channel_.signal(index) + noise_lsb_ * channel_.noise(index);
  if (fraction == 0.0) return first;
  double second = channel_.signal(index + 1) + noise_lsb_ * channel_.noise(index + 1);
  return first + fraction * (second - first);
}

std::shared_ptr<Waveform> make_waveform(const Stimulus& stimulus, uint64_t seed) {
  if (stimulus.source == Source::kSine) {
    double amplitude = kFullScale * std::pow(10.0, kSineLevelDb / 20.0);
    double phase = 2.0 * kPi * ((splitmix(seed) >> 11) * 0x1.0p-53);
    return std::make_shared<SineWave>(stimulus.frequency, amplitude, phase);
  }
  const channel_model::ChannelParams* params = channel_model::find_channel(stimulus.channel);
  if (!params) throw std::runtime_error("no channel " + stimulus.channel);
  return std::make_shared<ChannelWave>(*params, stimulus.noise_lsb, stimulus.phase_code, seed);
}

// ============================================================================
// PHY
// ============================================================================
Phy::Phy(std::shared_ptr<Waveform> waveform, const Mismatch& mismatch, double adc_noise_lsb, uint64_t noise_seed,
         int delay)
    : waveform_(std::move(waveform)), mismatch_(mismatch), adc_noise_lsb_(adc_noise_lsb), noise_(noise_seed) {
  if (delay < 1 || delay > kMaxDelay) throw std::invalid_argument("Phy: delay outside 1 to 64 cycles");
  history_.assign(delay, Codes());
}

void Phy::set_codes(const Codes& codes) { std::fill(history_.begin(), history_.end(), codes); }

double Phy::analogue(int64_t sample) {
  const Codes& codes = history_.front();
  int k = static_cast<int>(sample % mismatch_.subadcs);
  double delay = (mismatch_.skew[k] + codes.skew[k] * kLsbSkew) * kSampleRate + common_delay_;
  double gain = (1.0 + mismatch_.gain[k]) * (1.0 + codes.gain[k] * kLsbGain);
  double offset = mismatch_.offset[k] + codes.offset[k] * kLsbOffset;
  double noise = adc_noise_lsb_ > 0.0 ? adc_noise_lsb_ * noise_.draw() : 0.0;
  return gain * waveform_->value(sample, delay) + offset + noise;
}

void Phy::word(int lanes, const Codes& codes, std::vector<int>& samples) {
  samples.resize(lanes);
  for (int n = 0; n < lanes; ++n) samples[n] = channel_model::quantize_adc(analogue(next_sample_ + n));
  next_sample_ += lanes;
  history_.pop_front();
  history_.push_back(codes);
}

}  // namespace tic
