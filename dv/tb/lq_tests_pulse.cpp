// ============================================================================
// lq_tests_pulse.cpp : bring-up on asymmetric pulses
// ============================================================================
#include <algorithm>
#include <cmath>
#include <memory>
#include <string>

#include "lq_loops.h"
#include "lq_pulse.h"

using namespace lq;
using namespace loops;

namespace {

// ----------------------------------------------------------------------------
// Line
// ----------------------------------------------------------------------------
constexpr double kGain = 14.0;
constexpr double kNoiseLsb = 1.2;
constexpr double kWidth = 0.4;  // UI
constexpr double kEcho = 0.3;
constexpr int kMainPos = 2;

// Echo one UI after the main cursor (post) or before it (pre)
enum class Echo { kPost, kPre };

double gaussian_pulse(double t) { return std::exp(-t * t / (2.0 * kWidth * kWidth)); }

double pulse(Echo echo, double t) {
  return gaussian_pulse(t) + kEcho * gaussian_pulse(echo == Echo::kPost ? t - 1.0 : t + 1.0);
}

// Code at which the noiseless first pre-cursor and post-cursor are equal,
// found by bisection within one UI either side of the middle. Returns -1
// when the ends do not bracket a zero.
double mueller_muller_zero(Echo echo) {
  auto difference = [echo](double code) {
    const double shift = (code - channel_model::kPhaseMid) / channel_model::kOversample;
    return pulse(echo, -1.0 + shift) - pulse(echo, 1.0 + shift);
  };
  double low = channel_model::kPhaseMid - 32.0;
  double high = channel_model::kPhaseMid + 32.0;
  if (!(difference(low) < 0.0 && difference(high) > 0.0)) return -1.0;
  for (int k = 0; k < 60; ++k) {
    const double middle = 0.5 * (low + high);
    if (difference(middle) < 0.0)
      low = middle;
    else
      high = middle;
  }
  return 0.5 * (low + high);
}

// ----------------------------------------------------------------------------
// Bring-up
// ----------------------------------------------------------------------------
// Limits of the run in words: 2^21 symbols, at least 1,000 words of TRACK,
// and a wait for TRACK well past the last step of the cold bring-up
constexpr int64_t kRunSymbols = int64_t{1} << 21;
constexpr uint64_t kTrackWords = 1000;
constexpr uint64_t kTrackWait = 20000;
constexpr uint64_t kPollWords = 64;
constexpr uint64_t kTraceFrom = 2000;
constexpr uint64_t kTraceEvery = 500;
constexpr double kSerLimit = 1e-3;
constexpr int kZeroBound = 4;

// Port code of every word since the cold start
struct WordCodes {
  std::vector<int> code;
  int low = 127;
  int high = 0;
  int64_t first_rail = -1;

  void attach(LqBench& bench) {
    bench.observer = [this, &bench](const LqPortCycle& port) {
      if (!port.adc_valid) return;
      code.push_back(port.phase_code);
      low = std::min(low, port.phase_code);
      high = std::max(high, port.phase_code);
      if (first_rail < 0 && (port.phase_code == 0 || port.phase_code == 127))
        first_rail = static_cast<int64_t>(bench.words_sent) - 1;
    };
  }
};

// Every register at reset except MAIN_POS, then SEQ_CTRL EN | AUTO and a
// pulse of CTRL.DP_RESET, as in Lorca-EQ measured performance, section 2.
// With clear_bias set, TIMING_BIAS is written 0 before the cold start.
void pulse_bringup(LqBench& bench, Echo echo, bool clear_bias, uint64_t noise_seed) {
  const char* name = echo == Echo::kPost ? "post" : "pre";
  const double zero = mueller_muller_zero(echo);
  bench.expect(zero > 0.0, "%s: no Mueller-Muller zero between codes 32 and 96", name);

  start(bench);
  bench.traffic = false;
  bench.run(bench.model.latency() + 2);
  bench.write_ok(kRegMainPos, kMainPos);
  if (clear_bias) bench.write_ok(regs::kTimingBias, 0);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn | regs::kSeqAuto);
  bench.soft_reset();
  bench.use_line(std::make_unique<LqPulseLine>([echo](double t) { return pulse(echo, t); }, kGain,
                                               kNoiseLsb, noise_seed),
                 channel_model::kPhyDelayWords);
  WordCodes codes;
  codes.attach(bench);
  bench.traffic = true;

  // SEQ_STATE is polled every kPollWords, and errors count from the poll
  // that first shows TRACK
  const uint64_t run_words = static_cast<uint64_t>((kRunSymbols + bench.lanes - 1) / bench.lanes);
  uint64_t track_word = 0;
  for (;;) {
    if (!track_word && (bench.read_ok(regs::kSeqState) & 7) == regs::kTrack) {
      track_word = bench.words_sent;
      take_ser(bench);
      bench.link.measure = true;
    }
    const uint64_t end =
        track_word ? std::max(run_words, track_word + kTrackWords) : run_words + kTrackWait;
    if (bench.words_sent >= end) break;
    bench.run(static_cast<int>(std::min(kPollWords, end - bench.words_sent)));
  }
  bench.link.measure = false;
  const uint64_t measured = bench.link.symbols;
  const double ser = take_ser(bench);
  const int code = bench.harness.phase_code();
  const uint32_t timing_status = bench.read_ok(regs::kTimingStatus);
  const bool phase_rail = bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPhaseRail);

  // Checks
  bench.expect(track_word != 0, "%s: TRACK not entered in %llu words", name,
               static_cast<unsigned long long>(bench.words_sent));
  bench.expect(timing_status == 0, "%s: TIMING_STATUS %u at the end", name, timing_status);
  bench.expect(!phase_rail, "%s: PHASE_RAIL set at the end", name);
  bench.expect(codes.low > 0 && codes.high < 127,
               "%s: code %d to %d, first at a rail in word %lld", name, codes.low, codes.high,
               static_cast<long long>(codes.first_rail));
  bench.expect(std::abs(code - zero) <= kZeroBound, "%s: final code %d, Mueller-Muller zero %.2f",
               name, code, zero);
  bench.expect(measured > 0 && ser < kSerLimit, "%s: SER %.2e over %llu symbols in TRACK", name,
               ser, static_cast<unsigned long long>(measured));

  // Record
  std::string trace;
  for (uint64_t word = kTraceFrom; word < codes.code.size(); word += kTraceEvery) {
    if (track_word && word > track_word + kTrackWords) break;
    trace += " " + std::to_string(word) + ":" + std::to_string(codes.code[word]);
  }
  bench.note("codes every %llu words:%s", static_cast<unsigned long long>(kTraceEvery),
             trace.c_str());
  lq_result("timing pulse %s %s%s: Mueller-Muller zero %.2f, final code %d, codes %d to %d, "
            "TIMING_STATUS %u, PHASE_RAIL %d, TRACK seen at word %llu, %llu words, SER %.2e",
            name, config(bench), clear_bias ? " TIMING_BIAS 0" : "", zero, code, codes.low,
            codes.high, timing_status, phase_rail ? 1 : 0,
            static_cast<unsigned long long>(track_word),
            static_cast<unsigned long long>(bench.words_sent), ser);
  drain(bench);
  bench.expect_exact(run_words, name);
}

}  // namespace

LQ_TEST(timing_pulse_post, kBoth) { pulse_bringup(bench, Echo::kPost, false, 71); }
LQ_TEST(timing_pulse_pre, kBoth) { pulse_bringup(bench, Echo::kPre, false, 72); }

// The same with TIMING_BIAS 0, where the lock point is the Mueller-Muller zero
LQ_TEST(timing_pulse_post_no_bias, kFfe) { pulse_bringup(bench, Echo::kPost, true, 71); }
LQ_TEST(timing_pulse_pre_no_bias, kDfe) { pulse_bringup(bench, Echo::kPre, true, 72); }
