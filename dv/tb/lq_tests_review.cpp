// ============================================================================
// lq_tests_review.cpp : interval, calibration, gating and LOS window cases
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <string>
#include <vector>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

// Cycles from a word on the port to the application of its token (D)
int token_delay(const LqBench& bench) { return bench.dfe ? kErrDfe : kErrFfe; }

// Windows of one word, with los falling on the first word of signal and
// never rising again
void clear_los(LqBench& bench) {
  bench.write_ok(kRegLosWindow, 1);
  bench.write_ok(kRegLosOn, 0);
  bench.write_ok(kRegLosOff, 1);
  bench.valid_cycles.insert(bench.cycle() + 1);
  bench.run(12);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusLos), "los still 1 after a word of signal");
}

bool same_coefficients(const SetRead& a, const SetRead& b) {
  for (int i = 0; i < kTaps; ++i)
    if (a.coef[i] != b.coef[i]) return false;
  for (int j = 0; j < kThr; ++j)
    if (a.thr[j] != b.thr[j]) return false;
  return a.h1 == b.h1;
}

uint32_t trim_word(const int trims[kSubAdc], int reg) {
  uint32_t value = 0;
  for (int b = 0; b < 4; ++b)
    value |= (static_cast<uint32_t>(trims[4 * reg + b]) & 0x7F) << (8 * b);
  return value;
}

// Cycle in which irq first reads 1 from the given cycle on, 0 if never
struct IrqWatch {
  uint64_t from = 0;
  uint64_t rise = 0;
  void attach(LqBench& bench) {
    bench.observer = [this](const LqPortCycle& port) {
      if (port.cycle >= from && port.irq && !rise) rise = port.cycle;
    };
  }
  void arm(uint64_t cycle) {
    from = cycle;
    rise = 0;
  }
};

}  // namespace

// ============================================================================
// Interval counter held at zero by COMMIT_INTVL 0
// ============================================================================
// One token is applied at an interval of 3, then the interval is written 0
// and 2 with no token between. The count of 1 must not survive the two
// cycles at 0, so the first shadow write and commit request follow the
// second later token. Words are sent one at a time, so each commit waits
// pending for the next word.
LQ_TEST(commit_interval_zero, kBoth | kNarrow) {
  start(bench);
  const int delay = token_delay(bench);
  bench.signal = LqSignal::kPam4;
  clear_los(bench);
  bench.write_ok(regs::kStepAcq, regs::steps(10, 10, 10, 12));
  bench.write_ok(regs::kCommitIntvl, 3);
  const SetRead cold = read_set(bench, false);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);

  // Sends one word and polls STATUS every other cycle, with a read in cycle
  // t + D + 5. Returns the first read from t + D + 3 on with PENDING at 1,
  // counted from t, or 0. Earlier reads may still see the previous commit.
  auto token = [&](uint32_t updates) {
    const uint64_t port = bench.cycle() + 1 + ((delay + 5) % 2);
    bench.valid_cycles.insert(port);
    uint64_t pending = 0;
    while (bench.cycle() < port + delay + 8) {
      const uint32_t status = bench.read_ok(kRegStatus);
      const uint64_t access = bench.harness.last_access_cycle();
      if ((status & kStatusPending) && !pending && access >= port + delay + 3)
        pending = access - port;
    }
    bench.expect(bench.read_ok(regs::kUpdateCount) == updates, "UPDATE_COUNT is not %u", updates);
    return pending;
  };

  // First token at interval 3
  uint64_t pending = token(1);
  bench.expect(pending == 0, "commit pending after the first token at interval 3");
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "COMMIT_COUNT moved after one token");

  // Interval 0, then 2, with no token between
  bench.write_ok(regs::kCommitIntvl, 0);
  bench.write_ok(regs::kCommitIntvl, 2);

  pending = token(2);
  SetRead shadow = read_set(bench, false);
  bench.expect(pending == 0, "commit pending after one token at interval 2, count kept through 0");
  bench.expect(same_coefficients(shadow, cold), "shadow written after one token at interval 2: %s",
               set_text(shadow).c_str());
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "COMMIT_COUNT is not 0 after token 2");

  const uint64_t request = token(3);
  shadow = read_set(bench, false);
  bench.expect(request == static_cast<uint64_t>(delay + 5),
               "PENDING first read 1 in t + %llu after the second token (0: never), not t + %d",
               static_cast<unsigned long long>(request), delay + 5);
  bench.expect(!same_coefficients(shadow, cold), "shadow not written after the second token");
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "commit applied without a word");

  // The next word applies the pending set and starts a new interval
  pending = token(4);
  SetRead active = read_set(bench, true);
  bench.expect(pending == 0, "commit still pending, or requested, after token 4");
  bench.expect(bench.read_ok(kRegCommitCount) == 1, "COMMIT_COUNT is not 1 after token 4");
  bench.expect(same_coefficients(active, shadow), "active set differs from the written shadow: %s",
               set_text(active).c_str());

  pending = token(5);
  bench.expect(pending == static_cast<uint64_t>(delay + 5), "no request after token 5");
  token(6);
  bench.expect(bench.read_ok(kRegCommitCount) == 2, "COMMIT_COUNT is not 2 after token 6");

  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.run(10);
  read_set(bench, false);
  read_set(bench, true);
  bench.expect_exact(6, "commit_interval_zero");
  lq_result("%s interval 3, 0, 2: PENDING from t + %llu after token 3, %u commits after "
            "6 tokens",
            config(bench), static_cast<unsigned long long>(request),
            bench.read_ok(kRegCommitCount));
  drain(bench);
}

// ============================================================================
// Calibration run of zero words
// ============================================================================
// A first run at CAL_SHIFT 6 moves the trims and writes CAL_AMPL. The trims
// are then written and four runs of zero words are started under traffic,
// each with a different access in cycle c + 2: a STATUS read, a second
// CAL_START, a TRIM0 write and a clear of CAL_DONE, which loses to the set.
LQ_TEST(calibration_zero_words, kBoth | kNarrow) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  clear_los(bench);
  const int offsets[kSubAdc] = {3, -2, 4, -1, 0, 2, -4, 1, -3, 2, 0, -1, 4, -2, 1, 3};
  for (int k = 0; k < kSubAdc; ++k) bench.offset[k] = offsets[k];
  bench.write_ok(kRegIrqEnable, 1u << kIrqCalDone);
  bench.write_ok(kRegCalShift, 6);
  bench.write_ok(kRegCalWords, 1100);
  bench.traffic = true;
  bench.run(10);
  bench.write_ok(kRegCmd, kCmdCalStart);
  bench.run(1150);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusCalBusy), "first run never ended");
  const uint32_t ampl = bench.read_ok(kRegCalAmpl);
  bench.expect(ampl & kCalAmplValid, "CAL_AMPL not valid after 1,100 words");

  // Trims away from the offsets, so any correction would show
  int trims[kSubAdc];
  for (int k = 0; k < kSubAdc; ++k) trims[k] = (k % 2 ? 7 : -9) + k;
  for (int r = 0; r < 4; ++r) bench.write_ok(kRegTrim0 + 4 * r, trim_word(trims, r));
  bench.write_ok(kRegCalWords, 0);

  IrqWatch watch;
  watch.attach(bench);
  const char* const kCases[4] = {"STATUS read", "CAL_START", "TRIM0 write", "CAL_DONE clear"};
  for (int step = 0; step < 4; ++step) {
    bench.write_ok(kRegIrqStatus, 1u << kIrqCalDone);
    bench.run(3);
    watch.arm(bench.cycle());
    bench.write_ok(kRegCmd, kCmdCalStart);
    const uint64_t start_cycle = bench.harness.last_access_cycle();

    // Access in cycle c + 2
    switch (step) {
      case 0:
        bench.expect(!(bench.read_ok(kRegStatus) & kStatusCalBusy), "CAL_BUSY reads 1 in c + 2");
        break;
      case 1:
        bench.write_ok(kRegCmd, kCmdCalStart);
        break;
      case 2:
        trims[0] = -20;
        trims[3] = 17;
        bench.write_ok(kRegTrim0, trim_word(trims, 0));
        break;
      default:
        bench.write_ok(kRegIrqStatus, 1u << kIrqCalDone);
        break;
    }
    bench.expect(bench.harness.last_access_cycle() == start_cycle + 2,
                 "%s: access not in cycle c + 2", kCases[step]);
    bench.run(40);

    bench.expect(watch.rise == start_cycle + 3, "%s: CAL_DONE rose in c + %lld, not c + 3",
                 kCases[step],
                 watch.rise ? static_cast<long long>(watch.rise - start_cycle) : -1LL);
    bench.expect(bench.read_ok(kRegIrqStatus) & (1u << kIrqCalDone), "%s: CAL_DONE not set",
                 kCases[step]);
    for (int r = 0; r < 4; ++r)
      bench.expect(bench.read_ok(kRegTrim0 + 4 * r) == trim_word(trims, r),
                   "%s: TRIM%d changed by a run of zero words", kCases[step], r);
    bench.expect(bench.read_ok(kRegCalAmpl) == ampl, "%s: CAL_AMPL changed by a run of zero words",
                 kCases[step]);
  }

  // CAL_BUSY of the sequencer's own start, seen through the end of OFFSET.
  // A zero-length OFFSET step ends in the first cycle after the start with
  // CAL_BUSY at 0, so the step shows OFFSET in s + 1 and s + 2 and TIMING
  // from s + 3.
  bench.observer = nullptr;
  bench.write_ok(regs::kSeqLenOffset, 0);
  bench.write_ok(regs::kSeqLenTiming, 1000);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  for (int gap = 0; gap < 2; ++gap) {
    bench.write_ok(kRegCmd, regs::kCmdSeqStart);
    const uint64_t entry = bench.harness.last_access_cycle() + 1;
    bench.run(gap);
    const uint32_t first = bench.read_ok(regs::kSeqState);
    const uint64_t first_cycle = bench.harness.last_access_cycle();
    const uint32_t second = bench.read_ok(regs::kSeqState);
    bench.expect((first & 7) == regs::kOffset, "SEQ_STATE step %u in s + %llu, not OFFSET",
                 first & 7, static_cast<unsigned long long>(first_cycle - entry));
    bench.expect((second & 7) == regs::kTiming && (second >> regs::kSeqDoneLsb & 1),
                 "SEQ_STATE 0x%05X in s + %llu, not TIMING with OFFSET done", second,
                 static_cast<unsigned long long>(first_cycle + 2 - entry));
    bench.run(30);
  }
  bench.write_ok(regs::kSeqCtrl, 0);
  bench.run(20);
  bench.expect_exact(1000, "calibration_zero_words");
  lq_result("%s calibration of zero words: CAL_DONE in c + 3, trims and CAL_AMPL kept",
            config(bench));
  drain(bench);
}

// ============================================================================
// Software commit with gating from reset
// ============================================================================
// GATE_CTRL.EN and GATE_THRESH keep their reset values (1 and 2). Taps below
// 2 are gated by the first commit, and a gated tap written above the
// threshold stays gated until GATE_CLEAR.
LQ_TEST(gating_after_reset, kBoth | kNarrow) {
  start(bench);
  const int main_pos = kMainPosReset;
  bench.expect(bench.read_ok(kRegGateCtrl) == 1, "GATE_CTRL.EN is not 1 after reset");
  bench.expect(bench.read_ok(kRegGateThresh) == kGateThreshReset,
               "GATE_THRESH is not 2 after reset");

  int shadow[kTaps] = {1, -1, kUnity, 2, -2, 0, 40, -30, 12, -256, 255, 3, -3, 7, -5};
  for (int i = 0; i < kTaps; ++i) bench.write_shadow_coef(i, shadow[i]);
  const uint32_t first_flags = (1u << 0) | (1u << 1) | (1u << 5);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.commit();
  bench.run(20);

  auto check = [&](const char* when, uint32_t shadow_flags, uint32_t active_flags) {
    SetRead active = read_set(bench, true);
    SetRead written = read_set(bench, false);
    bench.expect(written.gated == shadow_flags, "%s: SHADOW_GATED 0x%04X, expected 0x%04X", when,
                 written.gated, shadow_flags);
    bench.expect(active.gated == active_flags, "%s: ACTIVE_GATED 0x%04X, expected 0x%04X", when,
                 active.gated, active_flags);
    for (int i = 0; i < kTaps; ++i) {
      bench.expect(written.coef[i] == shadow[i], "%s: SHADOW_C%d reads %d, not %d", when, i,
                   written.coef[i], shadow[i]);
      const int expected = (active_flags >> i) & 1 ? 0 : shadow[i];
      bench.expect(active.coef[i] == expected, "%s: ACTIVE_C%d reads %d, not %d", when, i,
                   active.coef[i], expected);
    }
  };
  check("first commit", first_flags, first_flags);

  // Tap 0 above the threshold stays gated by its flag
  shadow[0] = 100;
  bench.write_shadow_coef(0, shadow[0]);
  bench.commit();
  bench.run(20);
  check("tap 0 written 100", first_flags, first_flags);

  // GATE_CLEAR clears only the shadow flags
  bench.write_ok(kRegCmd, kCmdGateClear);
  bench.run(5);
  check("after GATE_CLEAR", 0, first_flags);

  // The next commit evaluates again, and tap 0 is restored
  bench.commit();
  bench.run(20);
  const uint32_t second_flags = (1u << 1) | (1u << 5);
  check("commit after GATE_CLEAR", second_flags, second_flags);

  // COMMIT with GATE_CLEAR uses the flags held before the write
  shadow[1] = 50;
  bench.write_shadow_coef(1, shadow[1]);
  bench.write_ok(kRegCmd, kCmdCommit | kCmdGateClear);
  bench.run(20);
  check("COMMIT with GATE_CLEAR", 0, second_flags);
  bench.commit();
  bench.run(20);
  check("commit after COMMIT with GATE_CLEAR", 1u << 5, 1u << 5);

  bench.expect(!((bench.read_ok(kRegActiveGated) >> main_pos) & 1), "main tap gated");
  bench.expect(bench.read_ok(kRegCommitCount) == 5, "COMMIT_COUNT is not 5");
  bench.expect_exact(100, "gating_after_reset");
  lq_result("%s gating from reset: flags 0x%04X, 0x%04X and 0x%04X", config(bench),
            first_flags, second_flags, 1u << 5);
  drain(bench);
}

// ============================================================================
// LOS_WINDOW written below the running count
// ============================================================================
// Continuous traffic in windows of 64 words, with LOS_ON and LOS_OFF at 1. In
// access cycle c, k words into a window, LOS_WINDOW is written with v from 1
// to k + 2. The window ends with the word on the port in c - 1 when k >= v,
// and with the word in c + v - k - 1 otherwise. los changes 5 cycles after
// that word and the interrupt reads 1 one cycle later. The falling case
// lowers the first window, which holds PAM4 words. The rising case lowers a
// quiet third window, after LOS_CLEAR of the first window has been cleared.
LQ_TEST(los_window_below_count, kBoth) {
  constexpr int kWindow = 64;
  int cases = 0;
  int on_time[2] = {};
  for (int rising = 0; rising < 2; ++rising) {
    for (int count : {3, 17, 40}) {
      for (int value : {1, count - 1, count, count + 1, count + 2}) {
        const std::string name = std::string(rising ? "rising" : "falling") + ", count " +
                                 std::to_string(count) + ", value " + std::to_string(value);
        LqBench local(950 + static_cast<uint32_t>(cases++));
        start(local);
        local.write_ok(kRegLosOn, 1);
        local.write_ok(kRegLosOff, 1);
        local.write_ok(kRegIrqEnable, (1u << kIrqLosSet) | (1u << kIrqLosClear));

        // Port values, and cycles the model leaves undecided
        std::vector<uint8_t> los;
        std::vector<uint8_t> irq;
        int unknown = 0;
        const uint64_t first = local.cycle();
        local.observer = [&](const LqPortCycle& port) {
          los.push_back(port.los);
          irq.push_back(port.irq);
          if (!local.checker.last().los_known || !local.checker.last().irq_known) ++unknown;
        };
        local.signal = LqSignal::kPam4;
        local.traffic = true;

        // Window that is lowered
        uint64_t window_start = first;
        if (rising) {
          local.run_until(first + kWindow + 20);
          local.write_ok(kRegIrqStatus, 1u << kIrqLosClear);
          window_start = first + 2 * kWindow;
          local.run_until(window_start);
          local.signal = LqSignal::kQuiet;
        }
        const uint64_t access = window_start + static_cast<uint64_t>(count);
        local.run_until(access - 1);
        local.write_ok(kRegLosWindow, static_cast<uint32_t>(value));
        const uint64_t end = value <= count ? access - 1
                                            : access + static_cast<uint64_t>(value - count - 1);

        // Four more windows of the new length
        local.run_until(end + 4 * static_cast<uint64_t>(value) + 12);
        const bool before = !rising;
        uint64_t change = window_start + 6;
        while (change < local.cycle() - 1 && los[change - first] == before) ++change;
        uint64_t rise = window_start + 6;
        while (rise < local.cycle() - 1 && !irq[rise - first]) ++rise;
        const long long expected = static_cast<long long>(end + 5 - access);
        const uint64_t seen = local.harness.last_access_cycle();
        bench.expect(seen == access, "%s: access in cycle %llu, not %llu", name.c_str(),
                     static_cast<unsigned long long>(seen),
                     static_cast<unsigned long long>(access));
        if (change == end + 5 && rise == end + 6) ++on_time[rising];
        bench.expect(change == end + 5 && rise == end + 6,
                     "%s: los changed in c %+lld and irq rose in c %+lld, expected c %+lld and "
                     "c %+lld",
                     name.c_str(), static_cast<long long>(change - access),
                     static_cast<long long>(rise - access), expected, expected + 1);
        bench.expect(unknown == 0, "%s: los or irq left uncompared in %d cycles", name.c_str(),
                     unknown);
        local.observer = nullptr;
        drain(local);
        std::vector<std::string> lines;
        local.summary(lines);
        bench.expect(local.passed(), "%s: %s", name.c_str(),
                     lines.empty() ? "" : lines.front().c_str());
      }
    }
  }
  lq_result("%s LOS_WINDOW lowered below the count: los and irq changed in the expected cycle "
            "in %d of %d falling and %d of %d rising cases",
            config(bench), on_time[0], cases / 2, on_time[1], cases / 2);
}
