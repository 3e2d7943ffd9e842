// ============================================================================
// lq_serial_eq.cpp : double-precision serial LMS FFE and DFE
// ============================================================================
#include "lq_serial_eq.h"

#include <cmath>

namespace channel_model {

namespace {
const double kSymbolValue[4] = {-3.0, -1.0, 1.0, 3.0};
}

// ============================================================================
// SNR meter
// ============================================================================
void SnrMeter::add(double y, int level) {
  sum_[level] += y;
  square_[level] += y * y;
  ++count_[level];
  ++total_;
}

double SnrMeter::level_mean(int level) const { return count_[level] ? sum_[level] / count_[level] : 0.0; }

double SnrMeter::snr_db() const {
  double means[4];
  double centre = 0.0;
  double noise = 0.0;
  for (int s = 0; s < 4; ++s) {
    means[s] = level_mean(s);
    centre += means[s] / 4.0;
    noise += square_[s] - count_[s] * means[s] * means[s];
  }
  double signal = 0.0;
  for (int s = 0; s < 4; ++s) signal += (means[s] - centre) * (means[s] - centre) / 4.0;
  if (total_ == 0 || noise <= 0.0) return 0.0;
  return 10.0 * std::log10(signal / (noise / total_));
}

// ============================================================================
// Serial equalizer
// ============================================================================
int slice(double y, const double* thresholds) {
  return (y >= thresholds[0]) + (y >= thresholds[1]) + (y >= thresholds[2]);
}

SerialResult run_serial(const double* x, const uint8_t* symbols, int64_t count, const SerialSettings& settings) {
  return run_serial(x, symbols, count, settings, SerialObserver());
}

SerialResult run_serial(const double* x, const uint8_t* symbols, int64_t count, const SerialSettings& settings,
                        const SerialObserver& observer) {
  SerialResult result;
  const int main = settings.main_pos;

  // Step normalization
  double power = 0.0;
  int64_t probe = count < 4096 ? count : 4096;
  for (int64_t k = 0; k < probe; ++k) power += x[k] * x[k];
  power = probe ? power / probe : 1.0;

  // Cold start
  SerialState state;
  double* c = state.coefs;
  double* levels = state.levels;
  double* thresholds = state.thresholds;
  c[main] = 1.0;
  const double cold_levels[4] = {-48.0, -16.0, 16.0, 48.0};
  const double cold_thresholds[3] = {-32.0, 0.0, 32.0};
  for (int s = 0; s < 4; ++s) levels[s] = cold_levels[s];
  for (int j = 0; j < 3; ++j) thresholds[j] = cold_thresholds[j];

  const int64_t first = kTaps - 1;
  const int64_t last = count - 4;
  const int64_t train_end = first + settings.train;
  const int64_t acquire_end = train_end + settings.acquire;
  const int64_t measure_end = acquire_end + settings.measure < last ? acquire_end + settings.measure : last;

  SnrMeter meter;
  int previous = symbols[first - 1];
  for (int64_t k = first; k < measure_end; ++k) {
    bool training = k < train_end;
    double beta = training ? settings.beta_train : (k < acquire_end ? settings.beta_acquire : settings.beta_track);
    double step_tap = beta / (kTaps * power);
    double step_h1 = beta / 25.0;
    double step_level = beta / 3.0;

    // Equation (1): FFE sum minus decision feedback
    const double* window = x + k + main;
    double y = 0.0;
    for (int i = 0; i < kTaps; ++i) y += c[i] * window[-i];
    double feedback = settings.dfe ? kSymbolValue[previous] : 0.0;
    y -= state.h1 * feedback;

    int decision = slice(y, thresholds);
    int reference = training ? symbols[k] : decision;

    // LMS on taps, h1 and levels; the main tap stays at unity
    double error = y - levels[reference];
    for (int i = 0; i < kTaps; ++i)
      if (i != main) c[i] -= step_tap * error * window[-i];
    if (settings.dfe) state.h1 += step_h1 * error * feedback;
    levels[reference] += step_level * error;
    for (int j = 0; j < 3; ++j) thresholds[j] = 0.5 * (levels[j] + levels[j + 1]);

    if (k >= acquire_end) {
      meter.add(y, decision);
      result.errors += decision != symbols[k];
      ++result.measured;
    }
    if (observer) observer(k, y, decision, state);
    previous = reference;
  }

  result.ser = result.measured ? static_cast<double>(result.errors) / result.measured : 1.0;
  result.snr_db = meter.snr_db();
  for (int i = 0; i < kTaps; ++i) result.coefs[i] = c[i];
  result.h1 = state.h1;
  for (int s = 0; s < 4; ++s) result.levels[s] = levels[s];
  for (int j = 0; j < 3; ++j) result.thresholds[j] = thresholds[j];
  return result;
}

// ============================================================================
// Frozen equalizer
// ============================================================================
FrozenResult run_frozen(const double* x, const uint8_t* symbols, int64_t first, int64_t last, int main_pos, bool dfe,
                        const SerialState& state) {
  FrozenResult result;
  SnrMeter meter;
  int previous = symbols[first - 1];
  for (int64_t k = first; k < last; ++k) {
    const double* window = x + k + main_pos;
    double y = 0.0;
    for (int i = 0; i < kTaps; ++i) y += state.coefs[i] * window[-i];
    if (dfe) y -= state.h1 * kSymbolValue[previous];

    int decision = slice(y, state.thresholds);
    meter.add(y, decision);
    result.errors += decision != symbols[k];
    ++result.measured;
    previous = decision;
  }
  result.ser = result.measured ? static_cast<double>(result.errors) / result.measured : 1.0;
  result.snr_db = meter.snr_db();
  return result;
}

}  // namespace channel_model
