// ============================================================================
// lq_tic_tests_loops.cpp : bring-up, loop signs, review cases and lock
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <string>
#include <vector>

#include "lq_tic_bench.h"

using namespace tic;

namespace {

const char* const kTrimNames[3] = {"offset", "gain", "skew"};

// Stopped engine with short windows and the given steps
void prepare(TicBench& bench, int window, int settle, uint32_t phase_windows) {
  bench.stop();
  bench.setup(window, settle, phase_windows);
}

int code_sum(TicBench& bench, int trim) {
  int sum = 0;
  for (int k = 0; k < TicBench::subadcs; ++k) sum += bench.harness.trims()[trim][k];
  return sum;
}

// Sine with one sub-ADC's error, one loop in manual acquisition, PHY closed
void sign_test(TicBench& bench, int trim, double error, uint32_t step_acq, int windows) {
  const int target = TicBench::subadcs > 4 ? 5 : 1;
  begin(bench);
  bench.signal = TicSignal::kSine;
  bench.sigma = 0.3;
  bench.phy.closed = true;
  bench.impair(trim, target, error);
  bench.traffic = true;
  prepare(bench, 7, 8, 0);
  bench.write_ok(kRegStepAcq, step_acq);
  bench.start(TicBench::manual(1u << trim, false));
  const bool done = bench.wait_updates(static_cast<uint32_t>(windows),
                                       windows * window_cycles(7, 8) + 1000);
  bench.expect(done, "%d updates not reached", windows);

  // The target's code moves against its error, and beyond every other code
  const int moved = bench.harness.trims()[trim][target];
  int others = 0;
  for (int k = 0; k < TicBench::subadcs; ++k)
    if (k != target) others = std::max(others, std::abs(bench.harness.trims()[trim][k]));
  bench.note("%s code of sub-ADC %d at %d after %d windows, others within %d", kTrimNames[trim],
             target, moved, windows, others);
  bench.expect(moved < 0, "%s code of sub-ADC %d is %d, not below 0, for a positive error",
               kTrimNames[trim], target, moved);
  bench.expect(-moved > others, "%s code of sub-ADC %d is %d, others reach %d", kTrimNames[trim],
               target, moved, others);
  for (int other = 0; other < kTrims; ++other)
    if (other != trim)
      for (int k = 0; k < TicBench::subadcs; ++k)
        bench.expect(bench.harness.trims()[other][k] == 0, "%s code of sub-ADC %d moved to %d",
                     kTrimNames[other], k, bench.harness.trims()[other][k]);
}

}  // namespace

// ----------------------------------------------------------------------------
// Bring-up through every phase
// ----------------------------------------------------------------------------
TIC_TEST(seq_bringup, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic of amplitude 48 with small PHY errors, phases of 2, 2 and 3 "
                   "windows, WINDOW 4, tracking with DECIMATE 2";
  bench.traffic = true;
  for (int k = 0; k < TicBench::subadcs; ++k) {
    bench.impair(kOffset, k, bench.random_int(-3, 3));
    bench.impair(kGain, k, 0.01 * bench.random_int(-3, 3));
  }
  bench.phy.closed = true;
  prepare(bench, 4, 8, 2 | (2 << 8) | (3 << 16));
  bench.write_ok(kRegDecimate, 2);
  bench.write_ok(kRegIntEnable, kIntTrack);
  bench.start();

  const int phases[] = {kPhaseOffset, kPhaseGain, kPhaseSkew, kPhaseTrack};
  const uint32_t counts[] = {2, 4, 7};
  for (int i = 0; i < 3; ++i) {
    const uint32_t status = bench.read_ok(kRegStatus);
    bench.expect(((status >> kStatusPhaseLsb) & 7) == static_cast<uint32_t>(phases[i]),
                 "STATUS 0x%08X in phase %d", status, phases[i]);
    bench.expect(bench.wait_updates(counts[i], 6 * window_cycles(4, 8)),
                 "phase %d did not complete", phases[i]);
    bench.run(2);
  }
  const uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(((status >> kStatusPhaseLsb) & 7) == kPhaseTrack, "STATUS 0x%08X, not TRACK",
               status);
  bench.expect((bench.read_ok(kRegIntStatus) & kIntTrack) != 0, "INT_STATUS.TRACK not set");
  bench.expect(bench.harness.irq(), "irq not raised for TRACK");
  bench.expect(bench.wait_updates(10, 5 * window_cycles(4, 8, 2)), "tracking windows");
  bench.expect_cycles(500, "bring-up");
}

// ----------------------------------------------------------------------------
// Sign of every loop
// ----------------------------------------------------------------------------
TIC_TEST(sign_offset, kTicEvery) {
  bench.stimulus = "sine of amplitude 48, one sub-ADC offset by +3 LSB, offset loop alone";
  sign_test(bench, kOffset, 3.0, 6 | (5 << 4) | (1 << 8), 6);
}

TIC_TEST(sign_gain, kTicEvery) {
  bench.stimulus = "sine of amplitude 48, one sub-ADC gain +6 percent, gain loop alone";
  sign_test(bench, kGain, 0.06, 6 | (5 << 4) | (1 << 8), 6);
}

TIC_TEST(sign_skew, kTicEvery) {
  bench.stimulus = "sine of amplitude 48, one sub-ADC late by 0.05 samples, skew loop alone";
  sign_test(bench, kSkew, 0.05, 6 | (5 << 4) | (0 << 8), 14);
}

// ----------------------------------------------------------------------------
// Review cases
// ----------------------------------------------------------------------------
// TIC2: the gain and skew loops keep the sums of their accumulators
TIC_TEST(review_tic2, kTicEvery) {
  begin(bench);
  bench.stimulus = "sine of amplitude 40, every sub-ADC with gain errors within 6 percent and "
                   "delay errors within 0.024 samples, gain and skew loops";
  bench.signal = TicSignal::kSine;
  bench.amplitude = 40;
  bench.sigma = 0.3;
  bench.phy.closed = true;
  for (int k = 0; k < TicBench::subadcs; ++k) {
    bench.impair(kGain, k, 0.01 * bench.random_int(-6, 6));
    bench.impair(kSkew, k, 0.004 * bench.random_int(-6, 6));
  }
  bench.traffic = true;
  prepare(bench, 6, 8, 0);
  bench.write_ok(kRegStepAcq, 6 | (5 << 4) | (1 << 8));
  bench.start(TicBench::manual(6, false));
  int kept = 0;
  for (uint32_t update = 1; update <= 16; ++update) {
    if (!bench.wait_updates(update, 2 * window_cycles(6, 8))) break;
    long long gain = 0, skew = 0;
    bool rail = false;
    for (int k = 0; k < TicBench::subadcs; ++k) {
      gain += bench.acc(kGain, k);
      skew += bench.acc(kSkew, k);
      rail = rail || std::abs(bench.acc(kGain, k)) == kAccLimit ||
             std::abs(bench.acc(kSkew, k)) == kAccLimit;
    }
    bench.expect(rail || (gain == 0 && skew == 0),
                 "update %u: accumulator sums gain %lld skew %lld without a rail", update, gain,
                 skew);
    ++kept;
  }
  bench.expect(kept == 16, "only %d updates", kept);
  bench.run(4);
  const int gain_sum = code_sum(bench, kGain);
  const int skew_sum = code_sum(bench, kSkew);
  bench.note("code sums gain %d skew %d", gain_sum, skew_sum);
  // Each code rounds its accumulator to half a code, and a skew code may
  // trail its accumulator by one more step
  bench.expect(std::abs(gain_sum) <= TicBench::subadcs / 2, "gain code sum %d", gain_sum);
  bench.expect(std::abs(skew_sum) <= TicBench::subadcs, "skew code sum %d", skew_sum);
  bench.expect((bench.model.int_status() & (kIntRailGain | kIntRailSkew)) == 0, "a rail was hit");
}

// TIC3: a gain error alone leaves the skew zero in place. With every loop
// off, the skew errors of the model, which every port compare follows, are
// taken for a 4 percent gain error and for a delay of 0.02 samples on one
// sub-ADC, and the gain error must look like less than 0.005 samples. The
// skew loop then runs on the gain error, and its codes, averaged over six
// updates against the dither of the sign loop, stay within 1.5 of 0.
namespace {

double mean_skew_error(TicBench& bench, int windows, int k) {
  double sum = 0;
  const uint32_t first = bench.model.updates();
  for (int i = 1; i <= windows; ++i) {
    bench.expect(bench.wait_updates(first + i, 2 * window_cycles(10, 8)), "update %d", i);
    const std::vector<int64_t>& skew = bench.model.last_errors().skew;
    if (k >= 0) {
      sum += static_cast<double>(skew[k]);
    } else {
      int64_t worst = 0;
      for (int64_t value : skew) worst = std::max<int64_t>(worst, std::abs(value));
      sum += static_cast<double>(worst);
    }
  }
  return sum / windows;
}

}  // namespace

TIC_TEST(review_tic3, kTicEvery) {
  begin(bench);
  bench.stimulus = "sine of amplitude 40, one sub-ADC gain +4 percent or delay 0.02 samples, "
                   "loops off, then the skew loop alone on the gain error, WINDOW 10";
  const int target = TicBench::subadcs > 4 ? 6 : 2;
  bench.signal = TicSignal::kSine;
  bench.amplitude = 40;
  bench.sigma = 0.3;
  bench.traffic = true;
  prepare(bench, 10, 8, 0);
  bench.write_ok(kRegStepAcq, 6 | (5 << 4) | (1 << 8));

  // Estimator: delay against gain
  bench.impair(kSkew, target, 0.02);
  bench.start(TicBench::manual(0, false));
  const double delay_error = -mean_skew_error(bench, 3, target);
  bench.stop();
  bench.impair(kSkew, target, 0.0);
  bench.impair(kGain, target, 0.04);
  bench.start(TicBench::manual(0, false));
  const double gain_error = mean_skew_error(bench, 3, -1);
  bench.stop();
  bench.expect(delay_error > 0, "skew error %.0f of a late sub-ADC is not negative", -delay_error);
  const double equivalent = delay_error > 0 ? 0.02 * gain_error / delay_error : 1.0;
  bench.note("skew error %.0f for 0.02 samples, %.0f for 4 percent gain, as %.4f samples",
             delay_error, gain_error, equivalent);
  bench.expect(equivalent < 0.005, "a 4 percent gain error looks like %.4f samples of delay",
               equivalent);

  // Skew loop on the gain error
  bench.phy.closed = true;
  bench.start(TicBench::manual(4, false));
  std::vector<int> sums(TicBench::subadcs, 0);
  const uint32_t first = bench.model.updates();
  for (uint32_t update = 1; update <= 12; ++update) {
    bench.expect(bench.wait_updates(first + update, 2 * window_cycles(10, 8)), "update %u", update);
    if (update > 6)
      for (int k = 0; k < TicBench::subadcs; ++k) sums[k] += bench.harness.trims()[kSkew][k];
  }
  bench.run(2);
  double worst = 0;
  for (int k = 0; k < TicBench::subadcs; ++k) worst = std::max(worst, std::abs(sums[k] / 6.0));
  bench.note("largest mean skew code %.2f", worst);
  bench.expect(worst <= 1.5, "mean skew code %.2f after a gain error", worst);
}

// ----------------------------------------------------------------------------
// Lock and its interrupt
// ----------------------------------------------------------------------------
TIC_TEST(seq_lock, kTicEvery) {
  begin(bench);
  bench.stimulus = "sine of amplitude 40, small offset errors, offset loop with step 7, LOCK_WINDOWS 3";
  bench.signal = TicSignal::kSine;
  bench.amplitude = 40;
  bench.sigma = 0.2;
  bench.phy.closed = true;
  for (int k = 0; k < TicBench::subadcs; ++k) bench.impair(kOffset, k, 0.5 * bench.random_int(-4, 4));
  bench.traffic = true;
  prepare(bench, 6, 8, 0);
  bench.write_ok(kRegLockWindows, 3);
  bench.write_ok(kRegStepAcq, 7 | (5 << 4) | (1 << 8));
  bench.write_ok(kRegIntEnable, kIntLock);
  bench.start(TicBench::manual(1, false));
  const uint64_t limit = bench.cycle() + 30 * window_cycles(6, 8);
  while (bench.cycle() < limit && !(bench.model.int_status() & kIntLock)) bench.run(1);
  bench.expect((bench.model.int_status() & kIntLock) != 0, "no lock in 30 windows");
  bench.run(2);
  const uint32_t status = bench.read_ok(kRegStatus);
  bench.expect((status & kStatusLock) != 0, "STATUS 0x%08X without LOCK", status);
  bench.expect(bench.harness.irq(), "irq not raised for LOCK");
  bench.write_ok(kRegIntStatus, kIntLock);
  bench.run(1);
  bench.expect(!bench.harness.irq(), "irq after clearing LOCK");

  // RUN cleared returns the count to 0 with the window state
  bench.stop();
  bench.run(3);
  bench.expect((bench.read_ok(kRegStatus) & kStatusLock) == 0, "LOCK after RUN cleared");
}

// ----------------------------------------------------------------------------
// Manual mode, each loop alone and all, acquisition and tracking
// ----------------------------------------------------------------------------
TIC_TEST(seq_manual_loops, kTicEvery) {
  begin(bench);
  bench.stimulus = "sine of amplitude 44 with offset, gain and delay errors on every sub-ADC, "
                   "manual mode with each loop set";
  bench.signal = TicSignal::kSine;
  bench.amplitude = 44;
  bench.sigma = 0.4;
  bench.phy.closed = true;
  for (int k = 0; k < TicBench::subadcs; ++k) {
    bench.impair(kOffset, k, 0.5 * bench.random_int(-4, 4));
    bench.impair(kGain, k, 0.01 * bench.random_int(-3, 3));
    bench.impair(kSkew, k, 0.005 * bench.random_int(-3, 3));
  }
  bench.traffic = true;
  prepare(bench, 5, 8, 0);
  bench.write_ok(kRegDecimate, 2);
  uint32_t updates = 0;
  for (unsigned loops = 0; loops < 8; ++loops) {
    for (int tracking = 0; tracking < 2; ++tracking) {
      std::vector<int> codes[3];
      for (int trim = 0; trim < kTrims; ++trim) codes[trim] = bench.model.loops().code[trim];
      bench.start(TicBench::manual(loops, tracking != 0));
      bench.run(3);
      const uint32_t status = bench.read_ok(kRegStatus);
      bench.expect(((status >> kStatusPhaseLsb) & 7) == kPhaseManual, "STATUS 0x%08X in manual",
                   status);
      updates += 2;
      bench.expect(bench.wait_updates(updates, 3 * window_cycles(5, 8, 2)),
                   "loops %u tracking %d: two updates not reached", loops, tracking);
      for (int trim = 0; trim < kTrims; ++trim)
        if (!((loops >> trim) & 1))
          bench.expect(bench.model.loops().code[trim] == codes[trim],
                       "loops %u: %s codes moved while the loop is off", loops, kTrimNames[trim]);
      bench.stop();
      bench.run(4);
    }
  }
}

// ----------------------------------------------------------------------------
// Phases with no windows are skipped
// ----------------------------------------------------------------------------
TIC_TEST(seq_phase_skip, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, PHASE_WINDOWS with GAIN 0, then all 0, then OFFSET 0";
  bench.traffic = true;
  const uint32_t settings[3] = {1 | (0 << 8) | (1 << 16), 0, (1 << 8) | (1 << 16)};
  const int first[3] = {kPhaseOffset, kPhaseTrack, kPhaseGain};
  const int second[3] = {kPhaseSkew, kPhaseTrack, kPhaseSkew};
  for (int round = 0; round < 3; ++round) {
    prepare(bench, 4, 4, settings[round]);
    bench.write_ok(kRegIntStatus, kIntMask);
    bench.start();
    bench.run(2);
    uint32_t status = bench.read_ok(kRegStatus);
    bench.expect(((status >> kStatusPhaseLsb) & 7) == static_cast<uint32_t>(first[round]),
                 "round %d: STATUS 0x%08X at the start", round, status);
    bench.expect(((bench.read_ok(kRegIntStatus) & kIntTrack) != 0) == (first[round] == kPhaseTrack),
                 "round %d: INT_STATUS.TRACK at the start", round);
    const uint32_t updates = bench.model.updates();
    bench.expect(bench.wait_updates(updates + 1, 2 * window_cycles(4, 4, 64)), "round %d: update",
                 round);
    bench.run(2);
    status = bench.read_ok(kRegStatus);
    bench.expect(((status >> kStatusPhaseLsb) & 7) == static_cast<uint32_t>(second[round]),
                 "round %d: STATUS 0x%08X after one update", round, status);
  }
}
