// ============================================================================
// lq_channel.cpp : IM/DD optical channel and PHY sampler
// ============================================================================
#include "lq_channel.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace channel_model {

namespace {

constexpr double kPi          = 3.14159265358979323846;
constexpr double kLightSpeed  = 299792458.0;
constexpr int    kSymbolLead  = 8;
constexpr int    kSymbolBase  = 128;

// 4th-order Bessel-Thomson low-pass, 3 dB at f3
std::complex<double> bessel4(double frequency, double f3) {
  const double w3 = 2.1139176749042;
  std::complex<double> s(0.0, w3 * frequency / f3);
  std::complex<double> den = (((s + 10.0) * s + 45.0) * s + 105.0) * s + 105.0;
  return 105.0 / den;
}

double bin_frequency(int bin, int size, double symbol_rate) {
  double fs = symbol_rate * kOversample;
  int signed_bin = bin < size / 2 ? bin : bin - size;
  return fs * signed_bin / size;
}

uint64_t splitmix(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

}  // namespace

// ============================================================================
// Channel table
// ============================================================================
// Project's choice. The chirp sign is picked so that chirp and dispersion
// add, which gives the worst case of the pairing.
const std::vector<ChannelParams>& channel_table() {
  // clang-format off
  static const std::vector<ChannelParams> table = {
    // name   km    nm      ps/nm/km  chirp  ER dB  tx GHz  rx GHz  RIN dB/Hz  AC Hz
    {"b2b",  0.0,  1271.0,  -6.0,     -3.0,  5.0,   25.0,   26.5625, -145.0,   100e3},
    {"500m", 0.5,  1271.0,  -6.0,     -3.0,  5.0,   25.0,   26.5625, -145.0,   100e3},
    {"2km",  2.0,  1271.0,  -6.0,     -3.0,  5.0,   25.0,   26.5625, -145.0,   100e3},
    {"3km",  3.0,  1271.0,  -6.0,     -3.0,  5.0,   25.0,   26.5625, -145.0,   100e3},
  };
  // clang-format on
  return table;
}

const ChannelParams* find_channel(const std::string& name) {
  for (const ChannelParams& params : channel_table())
    if (params.name == name) return &params;
  return nullptr;
}

// ============================================================================
// PRBS31
// ============================================================================
Prbs31::Prbs31(uint32_t seed) : state_(seed & 0x7FFFFFFFu) {
  if (state_ == 0) state_ = 1;
}

int Prbs31::bit() {
  int out = ((state_ >> 30) ^ (state_ >> 27)) & 1;
  state_ = ((state_ << 1) | static_cast<uint32_t>(out)) & 0x7FFFFFFFu;
  return out;
}

int Prbs31::level() {
  int msb = bit();
  int lsb = bit();
  return gray_to_level(msb, lsb);
}

uint8_t gray_to_level(int msb, int lsb) {
  static const uint8_t table[4] = {0, 1, 3, 2};
  return table[((msb & 1) << 1) | (lsb & 1)];
}

// ============================================================================
// Gaussian source (xoshiro256**, polar method)
// ============================================================================
Gaussian::Gaussian(uint64_t seed) {
  uint64_t x = seed;
  for (uint64_t& word : state_) word = splitmix(x);
}

uint64_t Gaussian::next() {
  uint64_t result = state_[1] * 5;
  result = ((result << 7) | (result >> 57)) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = (state_[3] << 45) | (state_[3] >> 19);
  return result;
}

double Gaussian::draw() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u, v, s;
  do {
    u = (next() >> 11) * 0x1.0p-52 - 1.0;
    v = (next() >> 11) * 0x1.0p-52 - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  double scale = std::sqrt(-2.0 * std::log(s) / s);
  spare_ = v * scale;
  spare_valid_ = true;
  return u * scale;
}

// ============================================================================
// FFT
// ============================================================================
Fft::Fft(int size) : size_(size), reverse_(size), twiddle_(size / 2) {
  int bits = 0;
  while ((1 << bits) < size) ++bits;
  if ((1 << bits) != size) throw std::invalid_argument("Fft: size is not a power of two");
  for (int i = 0; i < size; ++i) {
    int r = 0;
    for (int b = 0; b < bits; ++b)
      if (i & (1 << b)) r |= 1 << (bits - 1 - b);
    reverse_[i] = r;
  }
  for (int k = 0; k < size / 2; ++k) twiddle_[k] = std::polar(1.0, -2.0 * kPi * k / size);
}

void Fft::forward(std::vector<std::complex<double>>& data) const { transform(data, false); }

void Fft::inverse(std::vector<std::complex<double>>& data) const {
  transform(data, true);
  double scale = 1.0 / size_;
  for (auto& value : data) value *= scale;
}

void Fft::transform(std::vector<std::complex<double>>& data, bool inverse) const {
  for (int i = 0; i < size_; ++i)
    if (i < reverse_[i]) std::swap(data[i], data[reverse_[i]]);

  for (int length = 2; length <= size_; length <<= 1) {
    int half = length / 2;
    int stride = size_ / length;
    for (int start = 0; start < size_; start += length) {
      for (int k = 0; k < half; ++k) {
        std::complex<double> w = twiddle_[k * stride];
        if (inverse) w = std::conj(w);
        std::complex<double> a = data[start + k];
        std::complex<double> b = data[start + k + half] * w;
        data[start + k] = a + b;
        data[start + k + half] = a - b;
      }
    }
  }
}

// ============================================================================
// Channel
// ============================================================================
Channel::Channel(const ChannelParams& params, uint64_t seed, bool quiet)
    : params_(params),
      quiet_(quiet),
      fft_(kFrameSymbols * kOversample),
      prbs_(static_cast<uint32_t>(0x5A5A5A5Au ^ (seed * 0x9E3779B1u))),
      rin_source_(seed * 3 + 1),
      thermal_source_(seed * 3 + 2) {
  const int size = fft_.size();

  // Fibre and receiver responses
  dispersion_.resize(size);
  receiver_.resize(size);
  double lambda = params_.wavelength_nm * 1e-9;
  double dispersion = params_.dispersion_ps_nm_km * 1e-6;
  double length = params_.fibre_km * 1e3;
  double power_gain = 0.0;
  for (int bin = 0; bin < size; ++bin) {
    double f = bin_frequency(bin, size, params_.symbol_rate);
    double phase = kPi * dispersion * lambda * lambda * length * f * f / kLightSpeed;
    dispersion_[bin] = std::polar(1.0, phase);
    receiver_[bin] = bessel4(f, params_.rx_bandwidth_ghz * 1e9);
    power_gain += std::norm(receiver_[bin]);
  }
  noise_rms_ = std::sqrt(power_gain / size);

  // Transmitter response to one symbol of unit height
  std::vector<std::complex<double>> work(size, 0.0);
  for (int t = 0; t < kOversample; ++t) work[t] = 1.0;
  fft_.forward(work);
  for (int bin = 0; bin < size; ++bin)
    work[bin] *= bessel4(bin_frequency(bin, size, params_.symbol_rate), params_.tx_bandwidth_ghz * 1e9);
  fft_.inverse(work);
  tx_pulse_.resize(kPulseSymbols * kOversample);
  for (size_t t = 0; t < tx_pulse_.size(); ++t) tx_pulse_[t] = work[t].real();

  // RIN as white noise over the simulation bandwidth
  rin_sigma_ =
      quiet_ ? 0.0 : std::sqrt(std::pow(10.0, params_.rin_db_hz / 10.0) * params_.symbol_rate * kOversample / 2.0);

  rin_white_.assign(size, 0.0);
  thermal_white_.assign(size, 0.0);
  buffer_start_ = -static_cast<int64_t>(kSymbolLead) * kOversample;
  ac_step_ = quiet_ ? 0.0 : 2.0 * kPi * params_.ac_corner_hz / (params_.symbol_rate * kOversample);

  if (!quiet_) calibrate();
}

// Pulse peak, mean and gain from a noiseless copy of the same channel
void Channel::calibrate() {
  Channel probe(params_, 1, true);
  const int symbols = 8 * kValidSymbols;
  const int span = 24 * kOversample;

  double mean = 0.0;
  for (int k = 0; k < symbols; ++k)
    for (int o = 0; o < kOversample; ++o) mean += probe.signal(static_cast<int64_t>(k) * kOversample + o);
  mean /= static_cast<double>(symbols) * kOversample;

  std::vector<double> response(span, 0.0);
  double energy = 0.0;
  for (int k = 0; k < symbols; ++k) {
    double a = probe.level(k) - 1.5;
    energy += a * a;
    for (int o = 0; o < span; ++o) response[o] += a * (probe.signal(static_cast<int64_t>(k) * kOversample + o) - mean);
  }
  for (double& value : response) value /= energy;
  nominal_offset_ = static_cast<int>(std::max_element(response.begin(), response.end()) - response.begin());

  double peak = 0.0;
  for (int k = 0; k < symbols; ++k)
    peak = std::max(peak, std::fabs(probe.signal(static_cast<int64_t>(k) * kOversample + nominal_offset_) - mean));
  gain_ = kAgcPeak / peak;
  ac_mean_ = mean;

  // Cursors per unit symbol (A = 2 level - 3), main at index 4
  pulse_.clear();
  for (int m = -4; m <= 12; ++m) {
    int o = nominal_offset_ + m * kOversample;
    pulse_.push_back(o >= 0 && o < span ? 0.5 * gain_ * response[o] : 0.0);
  }
}

void Channel::extend_symbols(int64_t last) {
  while (static_cast<int64_t>(symbols_.size()) - kSymbolBase <= last) {
    int value = prbs_.level();
    if (precode_) {
      int previous = symbols_.empty() ? 0 : symbols_.back();
      data_.push_back(static_cast<uint8_t>(value));
      value = (value - previous + 4) % 4;
    }
    symbols_.push_back(static_cast<uint8_t>(value));
  }
}

void Channel::set_precode(bool enable) {
  if (!symbols_.empty()) throw std::logic_error("Channel: precoding set after symbols were drawn");
  precode_ = enable;
}

uint8_t Channel::data(int64_t symbol) {
  uint8_t line = level(symbol);
  return precode_ ? data_[symbol + kSymbolBase] : line;
}

uint8_t Channel::level(int64_t symbol) {
  if (symbol < -kSymbolBase) throw std::out_of_range("Channel: symbol before the start");
  extend_symbols(symbol);
  return symbols_[symbol + kSymbolBase];
}

void Channel::make_frame() {
  const int size = fft_.size();
  const int step = kValidSymbols * kOversample;
  const int64_t first = frame_ * kValidSymbols - kSymbolLead - kMarginSymbols;

  // White noise, kept across the overlap
  if (frame_ == 0) {
    for (int j = 0; j < size; ++j) {
      rin_white_[j] = rin_source_.draw();
      thermal_white_[j] = thermal_source_.draw();
    }
  } else {
    std::copy(rin_white_.begin() + step, rin_white_.end(), rin_white_.begin());
    std::copy(thermal_white_.begin() + step, thermal_white_.end(), thermal_white_.begin());
    for (int j = size - step; j < size; ++j) {
      rin_white_[j] = rin_source_.draw();
      thermal_white_[j] = thermal_source_.draw();
    }
  }

  // Transmitter drive, 0 to 1
  std::vector<double> drive(size, 0.0);
  extend_symbols(first + kFrameSymbols);
  for (int64_t k = first - kPulseSymbols + 1; k < first + kFrameSymbols; ++k) {
    double u = level(k) / 3.0;
    int64_t origin = (k - first) * kOversample;
    for (int t = 0; t < static_cast<int>(tx_pulse_.size()); ++t) {
      int64_t j = origin + t;
      if (j >= 0 && j < size) drive[j] += u * tx_pulse_[t];
    }
  }

  // Field of the modulator
  double extinction = std::pow(10.0, params_.extinction_db / 10.0);
  double floor_power = 2.0 / (extinction + 1.0);
  std::vector<std::complex<double>> field(size);
  for (int j = 0; j < size; ++j) {
    double power = std::max(floor_power * (1.0 + (extinction - 1.0) * drive[j]), 1e-9);
    double phase = 0.5 * params_.chirp * std::log(power);
    field[j] = std::polar(std::sqrt(power), phase);
  }

  // Fibre
  if (params_.fibre_km > 0.0) {
    fft_.forward(field);
    for (int bin = 0; bin < size; ++bin) field[bin] *= dispersion_[bin];
    fft_.inverse(field);
  }

  // Photodiode with RIN; thermal noise rides in the imaginary part
  for (int j = 0; j < size; ++j) {
    double intensity = std::norm(field[j]) * (1.0 + rin_sigma_ * rin_white_[j]);
    field[j] = std::complex<double>(intensity, quiet_ ? 0.0 : thermal_white_[j]);
  }

  // Receiver front end
  fft_.forward(field);
  for (int bin = 0; bin < size; ++bin) field[bin] *= receiver_[bin];
  fft_.inverse(field);

  // AC coupling and gain on the kept part
  int start = kMarginSymbols * kOversample;
  for (int j = start; j < start + step; ++j) {
    double v = field[j].real();
    signal_buffer_.push_back(gain_ * (v - ac_mean_));
    ac_mean_ += ac_step_ * (v - ac_mean_);
    noise_buffer_.push_back(field[j].imag() / noise_rms_);
  }
  ++frame_;

  while (static_cast<int64_t>(signal_buffer_.size()) > kKeepSamples) {
    signal_buffer_.erase(signal_buffer_.begin(), signal_buffer_.begin() + step);
    noise_buffer_.erase(noise_buffer_.begin(), noise_buffer_.begin() + step);
    buffer_start_ += step;
  }
}

void Channel::ensure(int64_t index) {
  if (index < buffer_start_) throw std::out_of_range("Channel: sample no longer kept");
  while (index >= buffer_start_ + static_cast<int64_t>(signal_buffer_.size())) make_frame();
}

double Channel::signal(int64_t index) {
  ensure(index);
  return signal_buffer_[index - buffer_start_];
}

double Channel::noise(int64_t index) {
  ensure(index);
  return noise_buffer_[index - buffer_start_];
}

// ============================================================================
// PHY
// ============================================================================
int quantize_adc(double value) {
  double rounded = std::floor(value + 0.5);
  if (rounded < kAdcMin) return kAdcMin;
  if (rounded > kAdcMax) return kAdcMax;
  return static_cast<int>(rounded);
}

Phy::Phy(const ChannelParams& params, double noise_lsb, uint64_t seed, int delay_words)
    : channel_(params, seed), noise_lsb_(noise_lsb), offsets_(kSubAdcs, 0.0) {
  phase_history_.assign(std::max(delay_words, 1), kPhaseMid);
}

void Phy::set_offsets(const std::vector<double>& offsets) {
  offsets_.assign(kSubAdcs, 0.0);
  for (int k = 0; k < kSubAdcs && k < static_cast<int>(offsets.size()); ++k) offsets_[k] = offsets[k];
}

double Phy::analogue(int64_t symbol, int phase_code) {
  int64_t index = symbol * kOversample + channel_.nominal_offset() + (phase_code - kPhaseMid);
  return swing_ * (channel_.signal(index) + noise_lsb_ * channel_.noise(index));
}

void Phy::word(int lanes, int phase_code, std::vector<int>& samples) {
  int code = phase_history_.front();
  phase_history_.pop_front();
  phase_history_.push_back(std::clamp(phase_code, 0, kPhaseMax));

  samples.resize(lanes);
  for (int n = 0; n < lanes; ++n) {
    int64_t k = next_symbol_ + n;
    samples[n] = quantize_adc(analogue(k, code) + offsets_[k % kSubAdcs]);
  }
  next_symbol_ += lanes;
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
    fields >> entry.channel >> entry.variant >> entry.noise_lsb >> entry.main_pos >> entry.phase_code;
    if (fields >> entry.ser >> entry.snr_db)
      levels.push_back(entry);
    else
      throw std::runtime_error("bad line in " + path + ": " + line);
  }
  return levels;
}

const NoiseLevel* find_noise_level(const std::vector<NoiseLevel>& levels, const std::string& channel,
                                   const std::string& variant) {
  for (const NoiseLevel& entry : levels)
    if (entry.channel == channel && entry.variant == variant) return &entry;
  return nullptr;
}

}  // namespace channel_model
