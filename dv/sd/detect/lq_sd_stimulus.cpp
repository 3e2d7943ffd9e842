// ============================================================================
// lq_sd_stimulus.cpp : 1+D detection stimuli and noise levels
// ============================================================================
#include "lq_sd_stimulus.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

#include "lq_channel.h"

namespace sd_detect {

using channel_model::Channel;
using channel_model::ChannelParams;
using channel_model::kOversample;

const double kPam4[4]      = {-3.0, -1.0, 1.0, 3.0};
const double kPam4Eye80[4] = {-3.0, -6.0 / 7.0, 6.0 / 7.0, 3.0};

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int64_t  kLead         = 32;
constexpr int64_t  kTrainSymbols = 1 << 16;
constexpr uint64_t kTrainSeed    = 101;
constexpr int      kSpan         = 2 * kFfeTaps - 1;

double target(int previous, int current) { return kRefUnit * (kPam4[current] + kPam4[previous]); }

bool optical(const std::string& stimulus) { return stimulus == "500m" || stimulus == "2km"; }

ChannelParams optical_params(const std::string& stimulus) {
  const ChannelParams* base = channel_model::find_channel(stimulus);
  if (!base) throw std::invalid_argument("no channel " + stimulus);
  ChannelParams params = *base;
  params.symbol_rate = kSdSymbolRate;
  return params;
}

// Symmetric positive definite solve by Cholesky
bool solve(std::vector<double> matrix, std::vector<double> vector, int size, double* result) {
  for (int j = 0; j < size; ++j) {
    double diagonal = matrix[j * size + j];
    for (int k = 0; k < j; ++k) diagonal -= matrix[j * size + k] * matrix[j * size + k];
    if (diagonal <= 0.0) return false;
    diagonal = std::sqrt(diagonal);
    matrix[j * size + j] = diagonal;
    for (int i = j + 1; i < size; ++i) {
      double sum = matrix[i * size + j];
      for (int k = 0; k < j; ++k) sum -= matrix[i * size + k] * matrix[j * size + k];
      matrix[i * size + j] = sum / diagonal;
    }
  }
  for (int i = 0; i < size; ++i) {
    double sum = vector[i];
    for (int k = 0; k < i; ++k) sum -= matrix[i * size + k] * vector[k];
    vector[i] = sum / matrix[i * size + i];
  }
  for (int i = size - 1; i >= 0; --i) {
    double sum = vector[i];
    for (int k = i + 1; k < size; ++k) sum -= matrix[k * size + i] * vector[k];
    vector[i] = sum / matrix[i * size + i];
  }
  for (int i = 0; i < size; ++i) result[i] = vector[i];
  return true;
}

}  // namespace

// ============================================================================
// Cases
// ============================================================================
const std::vector<Case>& case_table() {
  static const std::vector<Case> table = {
    {"ideal", false}, {"ideal", true}, {"eye80", false}, {"eye80", true},
    {"500m",  false}, {"500m",  true}, {"2km",   false}, {"2km",   true},
  };
  return table;
}

const char* precode_name(bool precode) { return precode ? "on" : "off"; }

// ============================================================================
// FFE training
// ============================================================================
// Least squares on a run without thermal noise, over every offset within one
// symbol and every main position, keeping the smallest error. RIN stays in,
// because it belongs to the channel.
Equalizer train_equalizer(const std::string& stimulus, bool precode) {
  ChannelParams params = optical_params(stimulus);
  Channel channel(params, kTrainSeed);
  channel.set_precode(precode);
  const int shifts = kOversample;
  const int first_shift = -kOversample / 2;
  const int64_t length = kTrainSymbols + kSpan;

  // Samples of symbols -(taps - 1) .. train + taps - 2 at every offset
  std::vector<double> samples(static_cast<size_t>(length) * shifts);
  std::vector<double> noise(static_cast<size_t>(length) * shifts);
  for (int64_t k = 0; k < length; ++k) {
    int64_t symbol = k - (kFfeTaps - 1) + kLead;
    for (int s = 0; s < shifts; ++s) {
      int64_t index = symbol * kOversample + channel.nominal_offset() + first_shift + s;
      samples[k * shifts + s] = channel.signal(index);
      noise[k * shifts + s] = channel.noise(index);
    }
  }
  std::vector<double> targets(kTrainSymbols);
  for (int64_t n = 0; n < kTrainSymbols; ++n)
    targets[n] = target(channel.level(n + kLead - 1), channel.level(n + kLead));

  Equalizer best;
  best.mse = INFINITY;
  for (int s = 0; s < shifts; ++s) {
    // Gram matrix of x(n - 14) .. x(n + 14) and its correlation with the target
    std::vector<double> gram(kSpan * kSpan, 0.0);
    std::vector<double> cross(kSpan, 0.0);
    double energy = 0.0;
    for (int64_t n = 0; n < kTrainSymbols; ++n) {
      const double* window = &samples[0] + n * shifts + s;
      double t = targets[n];
      energy += t * t;
      for (int i = 0; i < kSpan; ++i) {
        double xi = window[i * shifts];
        cross[i] += xi * t;
        for (int j = 0; j <= i; ++j) gram[i * kSpan + j] += xi * window[j * shifts];
      }
    }
    for (int i = 0; i < kSpan; ++i)
      for (int j = 0; j < i; ++j) gram[j * kSpan + i] = gram[i * kSpan + j];

    // Window index of x(n + P - i) is P - i + 14
    for (int main_pos = 0; main_pos < kFfeTaps; ++main_pos) {
      std::vector<double> matrix(kFfeTaps * kFfeTaps), vector(kFfeTaps);
      for (int i = 0; i < kFfeTaps; ++i) {
        int wi = main_pos - i + kFfeTaps - 1;
        vector[i] = cross[wi];
        for (int j = 0; j < kFfeTaps; ++j) matrix[i * kFfeTaps + j] = gram[wi * kSpan + main_pos - j + kFfeTaps - 1];
      }
      double taps[kFfeTaps];
      if (!solve(matrix, vector, kFfeTaps, taps)) continue;
      double explained = 0.0;
      for (int i = 0; i < kFfeTaps; ++i) explained += taps[i] * vector[i];
      double mse = (energy - explained) / kTrainSymbols;
      if (mse < best.mse) {
        best.mse = mse;
        best.shift = first_shift + s;
        best.main_pos = main_pos;
        std::copy(taps, taps + kFfeTaps, best.taps);
      }
    }
  }
  if (!std::isfinite(best.mse)) throw std::runtime_error("FFE training failed for " + stimulus);

  // Output RMS for unit thermal noise at the input
  double power = 0.0;
  int s = best.shift - first_shift;
  for (int64_t n = 0; n < kTrainSymbols; ++n) {
    double sum = 0.0;
    for (int i = 0; i < kFfeTaps; ++i)
      sum += best.taps[i] * noise[(n + best.main_pos - i + kFfeTaps - 1) * shifts + s];
    power += sum * sum;
  }
  best.noise_gain = std::sqrt(power / kTrainSymbols);
  return best;
}

// ============================================================================
// Runs
// ============================================================================
Run make_run(const Case& entry, int64_t count, uint64_t seed) {
  Run run;
  run.entry = entry;
  run.count = count;
  run.data.resize(count);
  run.line.resize(count);
  run.clean.resize(count);
  run.noise.resize(count);

  if (entry.stimulus == "ideal" || entry.stimulus == "eye80") {
    const double* levels = entry.stimulus == "ideal" ? kPam4 : kPam4Eye80;
    channel_model::Prbs31 prbs(static_cast<uint32_t>(0x2545F491u ^ (seed * 0x9E3779B1u)));
    channel_model::Gaussian gaussian(seed * 2 + 1);
    int previous = 0;
    for (int64_t n = 0; n < count; ++n) {
      int d = prbs.level();
      int a = entry.precode ? (d - previous + 4) % 4 : d;
      run.data[n] = static_cast<uint8_t>(d);
      run.line[n] = static_cast<uint8_t>(a);
      run.clean[n] = kRefUnit * (levels[a] + levels[previous]);
      run.noise[n] = gaussian.draw();
      previous = a;
    }
    for (int p = 0; p < 4; ++p)
      for (int c = 0; c < 4; ++c) run.means[4 * p + c] = kRefUnit * (levels[c] + levels[p]);
    return run;
  }

  if (!optical(entry.stimulus)) throw std::invalid_argument("unknown stimulus " + entry.stimulus);
  run.equalizer = train_equalizer(entry.stimulus, entry.precode);
  const Equalizer& ffe = run.equalizer;
  Channel channel(optical_params(entry.stimulus), seed);
  channel.set_precode(entry.precode);

  // Channel samples of symbols -(taps - 1) .. count + taps - 2
  const int64_t length = count + kSpan;
  std::vector<float> samples(length), noise(length);
  for (int64_t k = 0; k < length; ++k) {
    int64_t index = (k - (kFfeTaps - 1) + kLead) * kOversample + channel.nominal_offset() + ffe.shift;
    samples[k] = static_cast<float>(channel.signal(index));
    noise[k] = static_cast<float>(channel.noise(index));
  }

  for (int64_t n = 0; n < count; ++n) {
    double clean = 0.0, filtered = 0.0;
    for (int i = 0; i < kFfeTaps; ++i) {
      int64_t k = n + ffe.main_pos - i + kFfeTaps - 1;
      clean += ffe.taps[i] * samples[k];
      filtered += ffe.taps[i] * noise[k];
    }
    run.clean[n] = clean;
    run.noise[n] = filtered;
    run.data[n] = channel.data(n + kLead);
    run.line[n] = channel.level(n + kLead);
  }
  run.initial = channel.level(kLead - 1);

  // Conditional means over the run without thermal noise
  double sum[16] = {};
  int64_t hits[16] = {};
  int previous = run.initial;
  for (int64_t n = 0; n < count; ++n) {
    int t = 4 * previous + run.line[n];
    sum[t] += run.clean[n];
    ++hits[t];
    previous = run.line[n];
  }
  for (int t = 0; t < 16; ++t) run.means[t] = hits[t] ? sum[t] / hits[t] : target(t / 4, t % 4);
  return run;
}

void Run::samples(double sigma, std::vector<int8_t>& out) const {
  out.resize(count);
  for (int64_t n = 0; n < count; ++n) {
    double value = std::floor(clean[n] + sigma * noise[n] + 0.5);
    out[n] = static_cast<int8_t>(std::clamp(value, static_cast<double>(kSampleMin), static_cast<double>(kSampleMax)));
  }
}

void round_references(const double* means, int* references) {
  for (int t = 0; t < 16; ++t)
    references[t] = static_cast<int>(std::clamp(std::lround(means[t]), static_cast<long>(kSampleMin),
                                                static_cast<long>(kSampleMax)));
}

// ============================================================================
// Noise levels file
// ============================================================================
std::vector<NoiseLevel> read_noise_levels(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::vector<NoiseLevel> levels;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    NoiseLevel entry;
    std::string precode;
    if (!(fields >> entry.stimulus >> precode >> entry.sigma >> entry.ser) || (precode != "on" && precode != "off"))
      throw std::runtime_error("bad line in " + path + ": " + line);
    entry.precode = precode == "on";
    levels.push_back(entry);
  }
  return levels;
}

const NoiseLevel* find_noise_level(const std::vector<NoiseLevel>& levels, const Case& entry) {
  for (const NoiseLevel& level : levels)
    if (level.stimulus == entry.stimulus && level.precode == entry.precode) return &level;
  return nullptr;
}

}  // namespace sd_detect
