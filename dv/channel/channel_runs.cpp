// ============================================================================
// channel_runs.cpp : fixed-coefficient channel runs of the top
// ============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "lq_capture.h"
#include "lq_harness.h"
#include "lq_eq_regs.h"
#include "lq_model.h"

#if LQ_RUN_DFE
#include "Vlq_eq_dfe.h"
using Top = Vlq_eq_dfe;
constexpr bool kDfe = true;
#else
#include "Vlq_eq_ffe.h"
using Top = Vlq_eq_ffe;
constexpr bool kDfe = false;
#endif

#ifndef LQ_RUN_LANES
#define LQ_RUN_LANES 160
#endif

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int     kLanes          = LQ_RUN_LANES;
constexpr int64_t kSymbols        = 1 << 20;
constexpr int64_t kSerialMeasure  = 1 << 20;
constexpr int64_t kSerialCapture  = kSerialMeasure + 32768 + 65536 + 64;
constexpr int     kWarmupWords    = 2;
constexpr int     kDrainCycles    = 32;
constexpr int     kCoefMin        = -256;
constexpr int     kCoefMax        = 255;
constexpr int     kThrMin         = -512;
constexpr int     kThrMax         = 511;
constexpr int     kH1Min          = -(1 << (LQ_H1_FIELD_W - 1));
constexpr int     kH1Max          = (1 << (LQ_H1_FIELD_W - 1)) - 1;
constexpr double  kZPerLsb        = 8.0;
constexpr double  kH1PerLsb       = kZPerLsb * (1 << LQ_H1_FIELD_FRAC);

const char* const kVariant = kDfe ? "lq_eq_dfe" : "lq_eq_ffe";

int quantize(double value, double scale, int low, int high) {
  long rounded = std::lround(value * scale);
  return static_cast<int>(rounded < low ? low : (rounded > high ? high : rounded));
}

struct RunResult {
  bool completed = false;
  int64_t words_out = 0;
  int64_t reset_words = 0;
  int64_t words_mismatched = 0;
  int64_t first_mismatch = -1;
  std::string mismatch;
  int64_t errors = 0;
  int64_t measured = 0;
  double snr_db = 0.0;
  std::string problem;
};

// ----------------------------------------------------------------------------
// One run of the top with a fixed set
// ----------------------------------------------------------------------------
RunResult run_block(const channel_model::ChannelParams& params, double noise_lsb, int main_pos,
                    const LqCoefSet& set, uint64_t seed) {
  RunResult run;
  LqHarness<Top> harness(kLanes, kDfe, static_cast<uint32_t>(seed));
  channel_model::Phy phy(params, noise_lsb, seed);
  LqDatapath model(kLanes, kDfe);
  channel_model::SnrMeter meter;

  const int64_t words = (kSymbols + kLanes - 1) / kLanes + kWarmupWords + 1;
  int64_t words_in = 0;
  bool streaming = false;
  bool armed = false;
  std::deque<LqWord> expected;

  auto write = [&](uint32_t addr, uint32_t data) {
    if (harness.apb_write(addr, data) && run.problem.empty())
      run.problem = "PSLVERR on write to " + std::to_string(addr);
  };

  // ADC words from the PHY, equalized by the model at the same time
  harness.set_source([&](std::vector<int>& samples) {
    if (!streaming || words_in >= words) return false;
    phy.word(kLanes, harness.phase_code(), samples);
    LqWord word;
    model.process(samples, word);
    expected.push_back(std::move(word));
    ++words_in;
    return true;
  });

  // Decisions against the model and against the transmitted symbols
  // A flop whose asynchronous reset net starts low from the random initial
  // state sees no reset edge, so words while rst_n is first held are counted
  // apart and left out of the comparison.
  harness.set_sink([&](const std::vector<uint8_t>& levels) {
    if (!armed) {
      ++run.reset_words;
      return;
    }
    if (expected.empty()) {
      if (run.words_mismatched++ == 0)
        run.mismatch = " output word without input in cycle " + std::to_string(harness.cycle()) +
                       (streaming ? "" : " before streaming");
      return;
    }
    const LqWord& word = expected.front();
    int64_t index = run.words_out;
    if (levels != word.levels) {
      if (run.words_mismatched++ == 0) {
        run.first_mismatch = index;
        for (int n = 0; n < kLanes; ++n)
          if (levels[n] != word.levels[n])
            run.mismatch += " lane " + std::to_string(n) + " expected " + std::to_string(word.levels[n]) + " seen " +
                            std::to_string(levels[n]) + " (z " + std::to_string(word.z[n]) + ")";
      }
    }
    if (index >= kWarmupWords) {
      for (int n = 0; n < kLanes; ++n) {
        int64_t symbol = index * kLanes + n - main_pos;
        run.errors += levels[n] != phy.level(symbol);
        ++run.measured;
        meter.add(word.yhat[n], word.levels[n]);
      }
    }
    expected.pop_front();
    ++run.words_out;
  });

  harness.hard_reset(4);
  armed = true;

  // Cold start at the serial equalizer's main position
  if (main_pos != LQ_MAIN_POS_RESET) {
    write(LQ_REG_MAIN_POS, static_cast<uint32_t>(main_pos));
    write(LQ_REG_CTRL, 1u << LQ_CTRL_DP_RESET);
    write(LQ_REG_CTRL, 0);
    harness.run(4);
  }
  if (harness.apb_read(LQ_REG_STATUS) & (1u << LQ_STATUS_DP_RESET)) run.problem = "datapath still in reset";

  // Shadow set and commit, ungated so that the set applies as written
  write(LQ_REG_GATE_CTRL, 0);
  for (int i = 0; i < lq::kTaps; ++i) write(LQ_REG_SHADOW_C0 + 4 * i, static_cast<uint32_t>(set.coef[i]));
  if (kDfe) write(LQ_REG_SHADOW_H1, static_cast<uint32_t>(set.h1));
  for (int j = 0; j < lq::kThr; ++j) write(LQ_REG_SHADOW_T0 + 4 * j, static_cast<uint32_t>(set.thr[j]));
  write(LQ_REG_CMD, 1u << LQ_CMD_COMMIT);
  harness.run(2);

  int thresh_init[lq::kThr] = {LQ_THRESH_INIT0_RESET, LQ_THRESH_INIT1_RESET, LQ_THRESH_INIT2_RESET};
  model.cold_start(main_pos, thresh_init);
  model.set_active(set);

  // Stream, then drain the pipeline
  streaming = true;
  while (words_in < words) harness.step();
  harness.run(kDrainCycles);

  if (harness.assertion_errors() && run.problem.empty()) run.problem = "assertion errors";
  if (run.words_out != words && run.problem.empty())
    run.problem = "words out " + std::to_string(run.words_out) + " of " + std::to_string(words);
  run.snr_db = meter.snr_db();
  run.completed = run.problem.empty();
  return run;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  std::string path = argc > 1 ? argv[1] : "dv/tests/cases/noise_levels.txt";
  std::vector<channel_model::NoiseLevel> levels;
  try {
    levels = channel_model::read_noise_levels(path);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n0 passed, 1 failed\n", error.what());
    return 1;
  }

  int passed = 0;
  int failed = 0;
  std::printf("%s, LANES = %d, %lld symbols per run, SNR of the block from the model's z\n", kVariant, kLanes,
              static_cast<long long>(kSymbols));
  std::printf("%-6s %8s %2s | %-18s | %-18s | %-18s | %s\n", "", "noise", "", "serial, own phase", "serial, code 64",
              "block, code 64", "RTL vs model");
  std::printf("%-6s %8s %2s | %9s %8s | %9s %8s | %9s %8s |\n", "chan", "LSB", "P", "SER", "SNR dB", "SER", "SNR dB",
              "SER", "SNR dB");

  const std::vector<channel_model::ChannelParams>& table = channel_model::channel_table();
  for (size_t index = 0; index < table.size(); ++index) {
    const channel_model::ChannelParams& params = table[index];
    const channel_model::NoiseLevel* level = channel_model::find_noise_level(levels, params.name, kVariant);
    if (!level) {
      std::printf("FAIL %s %s: no noise level\n", params.name.c_str(), kVariant);
      ++failed;
      continue;
    }

    // Serial equalizer at the block's phase
    channel_model::Capture capture =
        channel_model::capture_channel(params, 1 + index, kSerialCapture, channel_model::kPhaseMid, 1);
    channel_model::Operating serial =
        channel_model::search_main_pos(capture, kDfe, level->noise_lsb, channel_model::kPhaseMid, kSerialMeasure);

    // Block formats
    LqCoefSet set;
    for (int i = 0; i < lq::kTaps; ++i)
      set.coef[i] = quantize(serial.result.coefs[i], lq::kUnity, kCoefMin, kCoefMax);
    set.h1 = kDfe ? quantize(serial.result.h1, kH1PerLsb, kH1Min, kH1Max) : 0;
    for (int j = 0; j < lq::kThr; ++j) set.thr[j] = quantize(serial.result.thresholds[j], kZPerLsb, kThrMin, kThrMax);

    RunResult run = run_block(params, level->noise_lsb, serial.main_pos, set, 101 + index);
    bool pass = run.completed && run.words_mismatched == 0;
    pass ? ++passed : ++failed;

    double block_ser = run.measured ? static_cast<double>(run.errors) / run.measured : 1.0;
    std::printf("%-6s %8.4f %2d | %9.3e %8.2f | %9.3e %8.2f | %9.3e %8.2f | %s", params.name.c_str(),
                level->noise_lsb, serial.main_pos, level->ser, level->snr_db, serial.result.ser,
                serial.result.snr_db, block_ser, run.snr_db, pass ? "PASS" : "FAIL");
    if (run.words_mismatched)
      std::printf(" %lld words differ, first word %lld:%s", static_cast<long long>(run.words_mismatched),
                  static_cast<long long>(run.first_mismatch), run.mismatch.c_str());
    if (run.reset_words)
      std::printf("\n       note: %lld words with dec_valid = 1 while rst_n was held low",
                  static_cast<long long>(run.reset_words));
    if (!run.problem.empty()) std::printf(" %s", run.problem.c_str());
    std::printf("\n");

    std::printf("       set: c =");
    for (int i = 0; i < lq::kTaps; ++i) std::printf(" %d", set.coef[i]);
    std::printf(", h1 = %.2f, T = %d %d %d\n", set.h1 / double(1 << LQ_H1_FIELD_FRAC), set.thr[0], set.thr[1],
                set.thr[2]);
    std::fflush(stdout);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
