// ============================================================================
// channel_check.cpp : self-checks of channel model and serial equalizer
// ============================================================================
#include <cmath>
#include <complex>
#include <cstdio>
#include <string>
#include <vector>

#include "lq_capture.h"

using namespace channel_model;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  condition ? ++passed : ++failed;
  std::printf("%s %s%s%s\n", condition ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
}

std::string format(const char* pattern, double a, double b = 0.0, double c = 0.0) {
  char text[200];
  std::snprintf(text, sizeof text, pattern, a, b, c);
  return text;
}

// ----------------------------------------------------------------------------
// Building blocks
// ----------------------------------------------------------------------------
void check_prbs() {
  Prbs31 prbs(0x12345678);
  std::vector<int> bits;
  for (int n = 0; n < 20000; ++n) bits.push_back(prbs.bit());
  bool recurrence = true;
  for (size_t n = 31; n < bits.size(); ++n) recurrence &= bits[n] == (bits[n - 31] ^ bits[n - 28]);
  check(recurrence, "PRBS31 bits follow x^31 + x^28 + 1");

  bool gray = gray_to_level(0, 0) == 0 && gray_to_level(0, 1) == 1 && gray_to_level(1, 1) == 2 &&
              gray_to_level(1, 0) == 3;
  check(gray, "Gray map 00 01 11 10 to levels 0 1 2 3");

  Prbs31 first(7), second(7);
  bool pairs = true;
  for (int n = 0; n < 1000; ++n) {
    int msb = first.bit();
    int lsb = first.bit();
    pairs &= second.level() == gray_to_level(msb, lsb);
  }
  check(pairs, "symbols take bit pairs MSB first");
}

void check_fft() {
  const int size = 64;
  Fft fft(size);
  Gaussian source(3);
  std::vector<std::complex<double>> data(size), copy;
  for (auto& value : data) value = {source.draw(), source.draw()};
  copy = data;

  fft.forward(data);
  double worst = 0.0;
  for (int bin = 0; bin < size; ++bin) {
    std::complex<double> sum = 0.0;
    for (int t = 0; t < size; ++t) sum += copy[t] * std::polar(1.0, -2.0 * M_PI * bin * t / size);
    worst = std::max(worst, std::abs(sum - data[bin]));
  }
  check(worst < 1e-9, "FFT against the direct DFT", format("max error %.2e", worst));

  fft.inverse(data);
  worst = 0.0;
  for (int t = 0; t < size; ++t) worst = std::max(worst, std::abs(copy[t] - data[t]));
  check(worst < 1e-12, "FFT round trip", format("max error %.2e", worst));
}

void check_adc() {
  bool edges = quantize_adc(0.49) == 0 && quantize_adc(0.5) == 1 && quantize_adc(-0.5) == 0 &&
               quantize_adc(-0.51) == -1 && quantize_adc(62.6) == 63 && quantize_adc(200.0) == 63 &&
               quantize_adc(-64.4) == -64 && quantize_adc(-300.0) == -64;
  check(edges, "ADC rounds half up and saturates to -64..63");
}

// ----------------------------------------------------------------------------
// Channel waveform
// ----------------------------------------------------------------------------
void check_waveform() {
  Channel channel(*find_channel("b2b"), 5);

  double sum = 0.0, square = 0.0, peak = 0.0;
  const int64_t symbols = 100000;
  for (int64_t k = 0; k < symbols; ++k) {
    int64_t j = k * kOversample + channel.nominal_offset();
    double n = channel.noise(j);
    sum += n;
    square += n * n;
    peak = std::max(peak, std::fabs(channel.signal(j)));
  }
  double rms = std::sqrt(square / symbols - (sum / symbols) * (sum / symbols));
  check(std::fabs(rms - 1.0) < 0.02, "thermal noise has unit RMS at the ADC input", format("%.4f", rms));
  check(peak < kAgcPeak + 6.0 && peak > kAgcPeak - 6.0, "gain puts the noiseless peak near the AGC target",
        format("peak %.2f LSB", peak));

  // No step where one frame hands over to the next
  Channel fresh(*find_channel("3km"), 5);
  const int64_t boundary = (1920 - 8) * kOversample;
  double local = 0.0;
  for (int64_t j = boundary - 64; j < boundary + 64; ++j)
    if (j != boundary) local = std::max(local, std::fabs(fresh.signal(j) - fresh.signal(j - 1)));
  double step = std::fabs(fresh.signal(boundary) - fresh.signal(boundary - 1));
  check(step <= 1.2 * local, "waveform continuous across frames", format("step %.3f, local %.3f LSB", step, local));

  // Cursors fall with fibre length
  std::vector<double> main;
  std::string text;
  for (const ChannelParams& params : channel_table()) {
    Channel probe(params, 5);
    main.push_back(probe.pulse()[4]);
    text += params.name + " " + format("%.2f ", probe.pulse()[4]);
  }
  bool falling = true;
  for (size_t i = 1; i < main.size(); ++i) falling &= main[i] < main[i - 1];
  check(falling, "dispersion lowers the main cursor", text);
}

void check_phy() {
  const ChannelParams& params = *find_channel("500m");
  Phy phy(params, 0.0, 9);
  Phy reference(params, 0.0, 9);
  const int lanes = 20;
  std::vector<int> samples;

  // Code change shows after the PHY delay
  bool delay = true;
  for (int w = 0; w < 12; ++w) {
    int code = w < 3 ? kPhaseMid : 80;
    phy.word(lanes, code, samples);
    int seen = w < 3 + kPhyDelayWords ? kPhaseMid : 80;
    for (int n = 0; n < lanes; ++n)
      delay &= samples[n] == quantize_adc(reference.analogue(static_cast<int64_t>(w) * lanes + n, seen));
  }
  check(delay, "phase code reaches the samples after " + std::to_string(kPhyDelayWords) + " words");

  // Offsets per sub-ADC
  Phy offset_phy(params, 2.0, 11);
  Phy plain_phy(params, 2.0, 11);
  std::vector<double> offsets(kSubAdcs);
  for (int k = 0; k < kSubAdcs; ++k) offsets[k] = k - 8;
  offset_phy.set_offsets(offsets);
  std::vector<double> difference(kSubAdcs, 0.0);
  std::vector<int> plain;
  const int words = 2000;
  for (int w = 0; w < words; ++w) {
    offset_phy.word(lanes, kPhaseMid, samples);
    plain_phy.word(lanes, kPhaseMid, plain);
    for (int n = 0; n < lanes; ++n) difference[(w * lanes + n) % kSubAdcs] += samples[n] - plain[n];
  }
  double worst = 0.0;
  for (int k = 0; k < kSubAdcs; ++k)
    worst = std::max(worst, std::fabs(difference[k] / (words * lanes / kSubAdcs) - offsets[k]));
  check(worst < 0.3, "sub-ADC offsets follow the stream index", format("worst %.3f LSB", worst));

  // Swing scales signal and noise together
  Phy swing_phy(params, 2.0, 13);
  Phy nominal_phy(params, 2.0, 13);
  const double gain = std::pow(10.0, -6.0 / 20.0);
  swing_phy.set_swing(gain);
  double error = 0.0;
  for (int64_t k = 0; k < 4096; ++k)
    error = std::max(error, std::fabs(swing_phy.analogue(k, kPhaseMid) - gain * nominal_phy.analogue(k, kPhaseMid)));
  check(error < 1e-9, "swing scales signal and noise by the same gain", format("max error %.2e LSB", error));
}

// ----------------------------------------------------------------------------
// Serial equalizer
// ----------------------------------------------------------------------------
void check_serial() {
  const int64_t length = 32768 + 65536 + (1 << 18) + 64;
  Capture b2b = capture_channel(*find_channel("b2b"), 21, length, kPhaseMid, 1);

  SerialResult quiet = run_at(b2b, false, 0.5, 2, kPhaseMid, 1 << 18);
  check(quiet.errors == 0, "back-to-back at 0.5 LSB noise has no symbol errors",
        format("SER %.2e, SNR %.2f dB", quiet.ser, quiet.snr_db));

  double previous = 1.0;
  bool falling = true;
  std::string text;
  for (double noise : {5.0, 4.0, 3.0}) {
    SerialResult result = run_at(b2b, false, noise, 2, kPhaseMid, 1 << 18);
    falling &= result.ser < previous;
    previous = result.ser;
    text += format("%.1f LSB %.2e  ", noise, result.ser);
  }
  check(falling, "SER falls with lower noise", text);

  // Equalization helps and the DFE helps most at 3 km
  Capture far = capture_channel(*find_channel("3km"), 22, 32768 + 65536 + 65536 + 64, kPhaseMid, 1);
  std::vector<double> x;
  far.samples(kPhaseMid, 1.5, x);
  SnrMeter raw;
  for (int64_t k = 0; k < far.count; ++k) raw.add(x[k], far.symbols[k]);
  SerialResult ffe = run_at(far, false, 1.5, 4, kPhaseMid, 65536);
  SerialResult dfe = run_at(far, true, 1.5, 4, kPhaseMid, 65536);
  check(ffe.snr_db > raw.snr_db() + 3.0, "FFE opens the 3 km eye",
        format("%.2f dB against %.2f dB unequalized", ffe.snr_db, raw.snr_db()));
  check(dfe.snr_db > ffe.snr_db + 0.5, "DFE beats FFE at 3 km",
        format("%.2f dB against %.2f dB", dfe.snr_db, ffe.snr_db));

  // Pinned main tap and level order
  bool pinned = ffe.coefs[4] == 1.0 && ffe.levels[0] < ffe.levels[1] && ffe.levels[1] < ffe.levels[2] &&
                ffe.levels[2] < ffe.levels[3];
  check(pinned, "main tap stays at unity and levels stay ordered");
}

// ----------------------------------------------------------------------------
// Committed noise levels
// ----------------------------------------------------------------------------
void check_levels(const std::string& path) {
  std::vector<NoiseLevel> levels;
  try {
    levels = read_noise_levels(path);
  } catch (const std::exception& error) {
    check(false, "noise levels file reads", error.what());
    return;
  }
  bool complete = true;
  bool plausible = true;
  for (const ChannelParams& params : channel_table()) {
    for (const char* variant : {"lq_eq_ffe", "lq_eq_dfe"}) {
      const NoiseLevel* entry = find_noise_level(levels, params.name, variant);
      complete &= entry != nullptr;
      if (entry)
        plausible &= entry->ser > 0.8e-4 && entry->ser < 1.25e-4 && entry->noise_lsb > 0.0 && entry->main_pos >= 1 &&
                     entry->main_pos <= 4;
    }
  }
  check(complete, "noise levels cover every channel and variant");
  check(plausible, "noise levels sit at SER 1e-4");
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  std::string path = argc > 1 ? argv[1] : "dv/tests/cases/noise_levels.txt";
  check_prbs();
  check_fft();
  check_adc();
  check_waveform();
  check_phy();
  check_serial();
  check_levels(path);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
