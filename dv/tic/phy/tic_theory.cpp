// ============================================================================
// tic_theory.cpp : PHY figures at codes 0 and at the best codes
// ============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tic_measure.h"

namespace {

using tic::Codes;
using tic::Figure;
using tic::Source;
using tic::Stimulus;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr uint64_t kFirstSeed       = 1;
constexpr int      kSeeds           = 4;
constexpr uint64_t kMeasureSeed     = 901;
constexpr double   kSineTheoryLimit = 0.2;   // dB, mismatch-free FFT against quantization and noise
constexpr double   kSerialLimit     = 0.3;   // dB, mismatch-free ADC codes against the operating point
constexpr double   kBestLimit       = 0.5;   // dB, best codes against mismatch-free ADC codes

const char* verdict(bool pass) { return pass ? "PASS" : "FAIL"; }

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s LEVELS [STIMULUS]...\n", argv[0]);
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  std::vector<Stimulus> list;
  std::vector<channel_model::NoiseLevel> levels;
  try {
    list = tic::stimuli(argv[1]);
    levels = channel_model::read_noise_levels(argv[1]);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n0 passed, 1 failed\n", error.what());
    return 1;
  }

  int passed = 0;
  int failed = 0;
  auto check = [&](bool pass) { pass ? ++passed : ++failed; };

  for (const Stimulus& stimulus : list) {
    bool chosen = argc == 2;
    for (int a = 2; a < argc; ++a) chosen |= stimulus.name == argv[a];
    if (!chosen) continue;
    const bool sine = stimulus.source == Source::kSine;
    const char* figure = sine ? "SNDR" : "SNR";

    // Mismatch-free, quantized and unquantized
    tic::Mismatch none = tic::draw_mismatch(0, tic::kMaxSubAdcs);
    none.offset.fill(0.0);
    none.gain.fill(0.0);
    none.skew.fill(0.0);
    Figure clean = tic::measure(stimulus, none, {Codes()}, kMeasureSeed)[0];
    Figure ideal = tic::measure_ideal(stimulus, kMeasureSeed);
    if (sine) {
      double expected = tic::sine_sndr_theory(stimulus);
      bool pass = std::fabs(clean.db - expected) <= kSineTheoryLimit;
      check(pass);
      std::printf("%s f %.7f fs, noise %.2f LSB: no mismatch %s %6.2f dB, quantization and noise %6.2f dB, "
                  "limit +-%.1f  %s\n",
                  stimulus.name.c_str(), stimulus.frequency, stimulus.noise_lsb, figure, clean.db, expected,
                  kSineTheoryLimit, verdict(pass));
    } else {
      const channel_model::NoiseLevel* level =
          channel_model::find_noise_level(levels, stimulus.channel, "lq_eq_dfe");
      bool pass = level && std::fabs(clean.db - level->snr_db) <= kSerialLimit;
      check(pass);
      std::printf("%s noise %.4f LSB, P %d, phase code %d: no mismatch %s %6.2f dB SER %.2e (unquantized %6.2f dB "
                  "SER %.2e), operating point %6.2f dB, limit +-%.1f  %s\n",
                  stimulus.name.c_str(), stimulus.noise_lsb, stimulus.main_pos, stimulus.phase_code, figure,
                  clean.db, clean.ser, ideal.db, ideal.ser, level ? level->snr_db : 0.0, kSerialLimit,
                  verdict(pass));
    }

    // Each mismatch seed at codes 0 and at its best codes
    for (uint64_t seed = kFirstSeed; seed < kFirstSeed + kSeeds; ++seed) {
      tic::Mismatch mismatch = tic::draw_mismatch(seed, tic::kMaxSubAdcs);
      Codes best = tic::best_codes(mismatch);
      std::vector<Figure> figures = tic::measure(stimulus, mismatch, {Codes(), best}, kMeasureSeed);
      bool pass = figures[1].db >= clean.db - kBestLimit;
      check(pass);
      std::printf("  seed %llu, %s\n    best codes %s\n", static_cast<unsigned long long>(seed),
                  tic::describe(mismatch).c_str(), tic::describe(best, tic::kMaxSubAdcs).c_str());
      std::printf("    %s codes 0 %6.2f dB, best codes %6.2f dB, no mismatch %6.2f dB, limit >= %6.2f  %s\n", figure,
                  figures[0].db, figures[1].db, clean.db, clean.db - kBestLimit, verdict(pass));
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
