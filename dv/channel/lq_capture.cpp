// ============================================================================
// lq_capture.cpp : channel capture over one UI of phases
// ============================================================================
#include "lq_capture.h"

#include <stdexcept>

namespace channel_model {

namespace {
constexpr int64_t kSearchTrain   = 16384;
constexpr int64_t kSearchAcquire = 16384;
constexpr int64_t kSearchMeasure = 16384;
}  // namespace

Capture capture_channel(const ChannelParams& params, uint64_t seed, int64_t count, int first_code, int codes) {
  Channel channel(params, seed);
  Capture capture;
  capture.channel = params.name;
  capture.count = count;
  capture.first_code = first_code;
  capture.codes = codes;
  capture.signal.resize(count * codes);
  capture.noise.resize(count * codes);
  capture.symbols.resize(count);
  int64_t origin = channel.nominal_offset() + first_code - kPhaseMid;
  for (int64_t k = 0; k < count; ++k) {
    capture.symbols[k] = channel.level(k);
    for (int o = 0; o < codes; ++o) {
      int64_t j = k * kOversample + origin + o;
      capture.signal[k * codes + o] = static_cast<float>(channel.signal(j));
      capture.noise[k * codes + o] = static_cast<float>(channel.noise(j));
    }
  }
  return capture;
}

void Capture::samples(int phase_code, double noise_lsb, std::vector<double>& x, int64_t limit) const {
  int o = phase_code - first_code;
  if (o < 0 || o >= codes) throw std::out_of_range("Capture: phase code not captured");
  int64_t length = limit < 0 || limit > count ? count : limit;
  x.resize(length);
  for (int64_t k = 0; k < length; ++k) {
    int64_t j = k * codes + o;
    x[k] = signal[j] + noise_lsb * noise[j];
  }
}

SerialResult run_at(const Capture& capture, bool dfe, double noise_lsb, int main_pos, int phase_code, int64_t measure) {
  std::vector<double> x;
  capture.samples(phase_code, noise_lsb, x);
  SerialSettings settings;
  settings.main_pos = main_pos;
  settings.dfe = dfe;
  settings.measure = measure;
  return run_serial(x.data(), capture.symbols.data(), capture.count, settings);
}

namespace {

Operating search(const Capture& capture, bool dfe, double noise_lsb, int first_code, int last_code, int64_t measure) {
  Operating best;
  double best_snr = -1e9;
  std::vector<double> x;
  const int64_t span = kSearchTrain + kSearchAcquire + kSearchMeasure + 32;

  // Short runs over main position and phase, ranked by equalized SNR
  for (int phase_code = first_code; phase_code <= last_code; ++phase_code) {
    capture.samples(phase_code, noise_lsb, x, span);
    for (int main_pos = 1; main_pos <= 4; ++main_pos) {
      SerialSettings settings;
      settings.main_pos = main_pos;
      settings.dfe = dfe;
      settings.train = kSearchTrain;
      settings.acquire = kSearchAcquire;
      settings.measure = kSearchMeasure;
      SerialResult result = run_serial(x.data(), capture.symbols.data(), span, settings);
      if (result.snr_db > best_snr) {
        best_snr = result.snr_db;
        best.main_pos = main_pos;
        best.phase_code = phase_code;
      }
    }
  }

  best.result = run_at(capture, dfe, noise_lsb, best.main_pos, best.phase_code, measure);
  return best;
}

}  // namespace

Operating search_operating(const Capture& capture, bool dfe, double noise_lsb, int64_t measure) {
  return search(capture, dfe, noise_lsb, kFirstPhaseCode, kFirstPhaseCode + kOversample - 1, measure);
}

Operating search_main_pos(const Capture& capture, bool dfe, double noise_lsb, int phase_code, int64_t measure) {
  return search(capture, dfe, noise_lsb, phase_code, phase_code, measure);
}

}  // namespace channel_model
