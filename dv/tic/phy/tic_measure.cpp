// ============================================================================
// tic_measure.cpp : sine SNDR and equalized PAM4 SNR of the PHY
// ============================================================================
#include "tic_measure.h"

#include <cmath>
#include <complex>

#include "lq_serial_eq.h"

namespace tic {

namespace {

constexpr double kPi         = 3.14159265358979323846;
constexpr int    kDcBins     = 4;
constexpr int    kSignalBins = 5;

// 4-term Blackman-Harris, sidelobes near -92 dB
double window(int n, int size) {
  double x = 2.0 * kPi * n / size;
  return 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) - 0.01168 * std::cos(3 * x);
}

Figure serial_figure(const std::vector<double>& x, const std::vector<uint8_t>& symbols, const Stimulus& stimulus) {
  channel_model::SerialSettings settings;
  settings.main_pos = stimulus.main_pos;
  settings.dfe = true;
  channel_model::SerialResult result =
      channel_model::run_serial(x.data(), symbols.data(), static_cast<int64_t>(x.size()), settings);
  return {result.snr_db, result.ser};
}

}  // namespace

double sndr_db(const std::vector<double>& record) {
  const int size = static_cast<int>(record.size());
  channel_model::Fft fft(size);
  std::vector<std::complex<double>> data(size);
  for (int n = 0; n < size; ++n) data[n] = record[n] * window(n, size);
  fft.forward(data);

  std::vector<double> power(size / 2);
  for (int bin = 0; bin < size / 2; ++bin) power[bin] = std::norm(data[bin]);
  int peak = kDcBins;
  for (int bin = kDcBins; bin < size / 2; ++bin)
    if (power[bin] > power[peak]) peak = bin;

  double signal = 0.0;
  double rest = 0.0;
  for (int bin = kDcBins; bin < size / 2; ++bin) {
    if (std::abs(bin - peak) <= kSignalBins)
      signal += power[bin];
    else
      rest += power[bin];
  }
  return 10.0 * std::log10(signal / rest);
}

std::vector<Figure> measure(const Stimulus& stimulus, const Mismatch& mismatch, const std::vector<Codes>& sets,
                            uint64_t seed) {
  std::shared_ptr<Waveform> waveform = make_waveform(stimulus, seed);
  double adc_noise = stimulus.source == Source::kSine ? stimulus.noise_lsb : 0.0;
  std::vector<Phy> phys;
  for (const Codes& codes : sets) {
    phys.emplace_back(waveform, mismatch, adc_noise, seed * 7 + 5);
    phys.back().set_codes(codes);
  }

  const int64_t count = stimulus.source == Source::kSine ? kSndrPoints : kSerialSymbols;
  std::vector<std::vector<double>> records(sets.size(), std::vector<double>(count));
  std::vector<uint8_t> symbols(stimulus.source == Source::kSine ? 0 : count);
  for (int64_t s = 0; s < count; ++s) {
    for (size_t c = 0; c < sets.size(); ++c) records[c][s] = channel_model::quantize_adc(phys[c].analogue(s));
    if (!symbols.empty()) symbols[s] = waveform->level(s);
  }

  std::vector<Figure> figures;
  for (const std::vector<double>& record : records)
    figures.push_back(stimulus.source == Source::kSine ? Figure{sndr_db(record), 0.0}
                                                       : serial_figure(record, symbols, stimulus));
  return figures;
}

Figure measure_ideal(const Stimulus& stimulus, uint64_t seed) {
  std::shared_ptr<Waveform> waveform = make_waveform(stimulus, seed);
  const int64_t count = stimulus.source == Source::kSine ? kSndrPoints : kSerialSymbols;
  std::vector<double> record(count);
  std::vector<uint8_t> symbols(count);
  for (int64_t s = 0; s < count; ++s) {
    record[s] = waveform->value(s, 0.0);
    symbols[s] = waveform->level(s);
  }
  if (stimulus.source == Source::kSine) return {sndr_db(record), 0.0};
  return serial_figure(record, symbols, stimulus);
}

double sine_sndr_theory(const Stimulus& stimulus) {
  double amplitude = kFullScale * std::pow(10.0, kSineLevelDb / 20.0);
  double noise = 1.0 / 12.0 + stimulus.noise_lsb * stimulus.noise_lsb;
  return 10.0 * std::log10(amplitude * amplitude / 2.0 / noise);
}

}  // namespace tic
