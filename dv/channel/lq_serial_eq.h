// ============================================================================
// lq_serial_eq.h : double-precision serial LMS FFE and DFE
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

namespace channel_model {

constexpr int kTaps = 15;

// ----------------------------------------------------------------------------
// Equalized SNR from conditional level means
// ----------------------------------------------------------------------------
class SnrMeter {
 public:
  void add(double y, int level);
  double snr_db() const;
  double level_mean(int level) const;
  int64_t count() const { return total_; }

 private:
  double sum_[4] = {0, 0, 0, 0};
  double square_[4] = {0, 0, 0, 0};
  int64_t count_[4] = {0, 0, 0, 0};
  int64_t total_ = 0;
};

// ----------------------------------------------------------------------------
// Serial equalizer
// ----------------------------------------------------------------------------
struct SerialSettings {
  int main_pos = 2;
  bool dfe = false;
  int64_t train = 32768;
  int64_t acquire = 65536;
  int64_t measure = 1 << 20;
  double beta_train = 0.03;
  double beta_acquire = 0.01;
  double beta_track = 0.002;
};

struct SerialResult {
  int64_t errors = 0;
  int64_t measured = 0;
  double ser = 0.0;
  double snr_db = 0.0;
  double coefs[kTaps] = {};
  double h1 = 0.0;
  double levels[4] = {};
  double thresholds[3] = {};
};

struct SerialState {
  double coefs[kTaps] = {};
  double h1 = 0.0;
  double levels[4] = {};
  double thresholds[3] = {};
};

// Sees every equalized symbol, with the state after its update
using SerialObserver = std::function<void(int64_t symbol, double y, int decision, const SerialState& state)>;

// x[k] is the sample of symbol k at the chosen phase, in ADC LSBs, and
// symbols[k] its transmitted level index. Output y_k uses x[k+P-i] on tap i.
SerialResult run_serial(const double* x, const uint8_t* symbols, int64_t count, const SerialSettings& settings);
SerialResult run_serial(const double* x, const uint8_t* symbols, int64_t count, const SerialSettings& settings,
                        const SerialObserver& observer);

// ----------------------------------------------------------------------------
// Frozen state over symbols first to last - 1
// ----------------------------------------------------------------------------
struct FrozenResult {
  int64_t errors = 0;
  int64_t measured = 0;
  double ser = 0.0;
  double snr_db = 0.0;
};

FrozenResult run_frozen(const double* x, const uint8_t* symbols, int64_t first, int64_t last, int main_pos, bool dfe,
                        const SerialState& state);

int slice(double y, const double* thresholds);

}  // namespace channel_model
