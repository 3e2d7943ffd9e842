// ============================================================================
// lq_channel.h : IM/DD optical channel and PHY sampler
// ============================================================================
#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace channel_model {

// ----------------------------------------------------------------------------
// Line constants
// ----------------------------------------------------------------------------
constexpr double kSymbolRate     = 53.125e9;
constexpr int    kOversample     = 32;
constexpr int    kPhaseMid       = 64;
constexpr int    kPhaseMax       = 127;
constexpr int    kSubAdcs        = 16;
constexpr int    kAdcMin         = -64;
constexpr int    kAdcMax         = 63;
constexpr int    kPhyDelayWords  = 4;

// Noiseless peak at the nominal phase, leaving headroom for noise
constexpr double kAgcPeak        = 54.0;

// ----------------------------------------------------------------------------
// Channel parameters
// ----------------------------------------------------------------------------
struct ChannelParams {
  std::string name;
  double fibre_km;
  double wavelength_nm;
  double dispersion_ps_nm_km;
  double chirp;
  double extinction_db;
  double tx_bandwidth_ghz;
  double rx_bandwidth_ghz;
  double rin_db_hz;
  double ac_corner_hz;
  double symbol_rate = kSymbolRate;
};

const std::vector<ChannelParams>& channel_table();
const ChannelParams* find_channel(const std::string& name);

// ----------------------------------------------------------------------------
// PRBS31 symbol source, x^31 + x^28 + 1, Gray-mapped pairs
// ----------------------------------------------------------------------------
class Prbs31 {
 public:
  explicit Prbs31(uint32_t seed = 0x7FFFFFFF);
  int bit();
  int level();

 private:
  uint32_t state_;
};

uint8_t gray_to_level(int msb, int lsb);

// ----------------------------------------------------------------------------
// Gaussian source with a fixed algorithm, so every platform draws the same
// ----------------------------------------------------------------------------
class Gaussian {
 public:
  explicit Gaussian(uint64_t seed);
  double draw();

 private:
  uint64_t next();
  uint64_t state_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

// ----------------------------------------------------------------------------
// Radix-2 complex FFT
// ----------------------------------------------------------------------------
class Fft {
 public:
  explicit Fft(int size);
  void forward(std::vector<std::complex<double>>& data) const;
  void inverse(std::vector<std::complex<double>>& data) const;
  int size() const { return size_; }

 private:
  void transform(std::vector<std::complex<double>>& data, bool inverse) const;
  int size_;
  std::vector<int> reverse_;
  std::vector<std::complex<double>> twiddle_;
};

// ----------------------------------------------------------------------------
// Channel waveform at 32 samples per symbol
// ----------------------------------------------------------------------------
// signal(j) is the AC-coupled, gain-scaled receiver output in ADC LSBs at
// sample j = 32 k + offset of symbol k, without thermal noise. noise(j) is the
// thermal noise at the same instant with unit RMS. Samples are produced in
// frames and kept for a window behind the newest request only.
class Channel {
 public:
  Channel(const ChannelParams& params, uint64_t seed, bool quiet = false);

  double signal(int64_t index);
  double noise(int64_t index);
  uint8_t level(int64_t symbol);

  // With precoding on, level() gives the line symbol a(n) = (d(n) - a(n-1))
  // mod 4 and data() the PRBS symbol d(n). Set it before the first sample or
  // symbol is requested, because symbols are drawn ahead of use.
  void set_precode(bool enable);
  uint8_t data(int64_t symbol);

  // Sample index of symbol 0 at phase code 64 (the pulse peak)
  int nominal_offset() const { return nominal_offset_; }
  double gain() const { return gain_; }
  const std::vector<double>& pulse() const { return pulse_; }
  const ChannelParams& params() const { return params_; }

 private:
  static constexpr int kFrameSymbols  = 2048;
  static constexpr int kMarginSymbols = 64;
  static constexpr int kValidSymbols  = kFrameSymbols - 2 * kMarginSymbols;
  static constexpr int kPulseSymbols  = 16;
  static constexpr int kKeepSamples   = 16 * kOversample * kValidSymbols;

  void calibrate();
  void make_frame();
  void extend_symbols(int64_t last);
  void ensure(int64_t index);

  ChannelParams params_;
  bool quiet_;
  Fft fft_;
  std::vector<std::complex<double>> dispersion_;
  std::vector<std::complex<double>> receiver_;
  std::vector<double> tx_pulse_;
  double noise_rms_ = 1.0;
  double rin_sigma_ = 0.0;

  Prbs31 prbs_;
  Gaussian rin_source_;
  Gaussian thermal_source_;
  std::vector<uint8_t> symbols_;
  std::vector<uint8_t> data_;
  bool precode_ = false;
  std::vector<double> rin_white_;
  std::vector<double> thermal_white_;

  int64_t frame_ = 0;
  int64_t buffer_start_ = 0;
  std::deque<double> signal_buffer_;
  std::deque<double> noise_buffer_;

  double ac_mean_ = 0.0;
  double ac_step_ = 0.0;
  double gain_ = 1.0;
  int nominal_offset_ = 0;
  std::vector<double> pulse_;
};

// ----------------------------------------------------------------------------
// PHY: ADC words at the commanded phase
// ----------------------------------------------------------------------------
class Phy {
 public:
  Phy(const ChannelParams& params, double noise_lsb, uint64_t seed, int delay_words = kPhyDelayWords);

  // Next word of lanes samples. phase_code is the block's output in this
  // cycle and reaches the samples delay_words words later.
  void word(int lanes, int phase_code, std::vector<int>& samples);

  // Analogue sample before quantization, at a given phase code
  double analogue(int64_t symbol, int phase_code);

  void set_offsets(const std::vector<double>& offsets);

  // Signal and noise are scaled together, so the SNR is kept. The sub-ADC
  // offsets are not scaled.
  void set_swing(double gain) { swing_ = gain; }
  double swing() const { return swing_; }
  uint8_t level(int64_t symbol) { return channel_.level(symbol); }
  int64_t symbols_sent() const { return next_symbol_; }
  int applied_phase() const { return phase_history_.front(); }
  Channel& channel() { return channel_; }
  double noise_lsb() const { return noise_lsb_; }

 private:
  Channel channel_;
  double noise_lsb_;
  double swing_ = 1.0;
  std::vector<double> offsets_;
  std::deque<int> phase_history_;
  int64_t next_symbol_ = 0;
};

int quantize_adc(double value);

}  // namespace channel_model

namespace channel_model {

// ----------------------------------------------------------------------------
// Noise levels file (dv/tests/cases/noise_levels.txt)
// ----------------------------------------------------------------------------
struct NoiseLevel {
  std::string channel;
  std::string variant;
  double noise_lsb;
  int main_pos;
  int phase_code;
  double ser;
  double snr_db;
};

std::vector<NoiseLevel> read_noise_levels(const std::string& path);
const NoiseLevel* find_noise_level(const std::vector<NoiseLevel>& levels, const std::string& channel,
                                   const std::string& variant);

}  // namespace channel_model
