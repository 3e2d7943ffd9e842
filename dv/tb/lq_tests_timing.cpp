// ============================================================================
// lq_tests_timing.cpp : timing recovery tests on the channel model
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <memory>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

constexpr uint32_t kAcquire = regs::kAdaptRun | regs::kAdaptGroups;
constexpr uint32_t kTrack = kAcquire | regs::kAdaptTrack;

// Lock bound: within a quarter UI (8 codes) of the serial equalizer's best
// phase in the noise levels file
constexpr int kLockBound = 8;

// Port code of every cycle, with the checks that hold in any run: at most
// PHASE_STEP codes per update, so never a jump between the rails, and no
// change in the cycle after one with los. Code writes and resets are exempt.
struct CodeTrace {
  std::vector<int> code;
  std::vector<uint8_t> los;
  int step = 1;
  int jumps = 0;
  int moved_in_los = 0;
  uint64_t first = 0;
  bool exempt = true;

  void attach(LqBench& bench) {
    first = bench.cycle();
    bench.observer = [this, &bench](const LqPortCycle& port) {
      if (!code.empty() && !exempt) {
        int delta = std::abs(port.phase_code - code.back());
        if (delta > step) ++jumps;
        if (los.back() && delta) ++moved_in_los;
      }
      code.push_back(port.phase_code);
      los.push_back(port.los);
      bool code_write = port.psel && port.penable && port.pwrite && port.pready &&
                        !port.pslverr && port.paddr == regs::kPhaseCode;
      exempt = code_write || !port.rst_n || bench.model.dp_reset_active();
    };
  }

  int at(uint64_t cycle) const { return code[cycle - first]; }
  // Lowest and highest code from the given cycle on
  void range(uint64_t from, int& low, int& high) const {
    low = 127;
    high = 0;
    for (size_t k = from - first; k < code.size(); ++k) {
      low = std::min(low, code[k]);
      high = std::max(high, code[k]);
    }
  }
  // First cycle after which the code stays within [low, high]
  uint64_t settled(int low, int high) const {
    size_t k = code.size();
    while (k > 0 && code[k - 1] >= low && code[k - 1] <= high) --k;
    return first + k;
  }
};

void start_timing(LqBench& bench, uint32_t adapt) {
  bench.write_ok(regs::kAdaptCtrl, adapt);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
}

// ----------------------------------------------------------------------------
// Lock from cold on each channel
// ----------------------------------------------------------------------------
// From the cold code 64 and the cold set, in the order of the sequencer:
// levels and thresholds adapt first, then every group. Then, with the
// equalizer adapted at the best code, from 4 codes either side of it, inside
// the pull-in range of the decision-directed detector. These runs must come
// back to within 2 codes of the lock point of the first one.
void timing_lock(LqBench& bench, const char* channel) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, channel, 4, 1.0, 21);
  CodeTrace trace;
  trace.attach(bench);
  const int words = words_for(bench, 8000);
  const int best = level.phase_code;

  int lock = -1;
  auto settle = [&](int start_code) {
    uint64_t from = bench.cycle();
    bench.link.measure = false;
    bench.run(words * 3 / 4);
    bench.link.measure = true;
    uint64_t tail = bench.cycle();
    bench.run(words / 4);
    int low, high;
    trace.range(tail, low, high);
    uint64_t settled = trace.settled(best - kLockBound, best + kLockBound);
    double ser = take_ser(bench);
    bench.expect(low >= best - kLockBound && high <= best + kLockBound,
                 "%s from %d: code %d to %d in the last quarter, best %d", channel, start_code,
                 low, high, best);
    if (lock < 0)
      lock = (low + high) / 2;
    else
      bench.expect(low >= lock - 2 && high <= lock + 2,
                   "%s from %d: code %d to %d in the last quarter, first lock at %d", channel,
                   start_code, low, high, lock);
    lq_result("timing %s %s from code %d: settled within %d of %d after %llu words, last quarter "
              "%d to %d, SER %.2e",
              config(bench), channel, start_code, kLockBound, best,
              static_cast<unsigned long long>(settled > from ? settled - from : 0), low, high,
              ser);
  };

  start_timing(bench, regs::kAdaptRun | regs::kAdaptLevel);
  bench.run(regs::kSeqLenReset[1]);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  settle(64);

  for (int start_code : {best + 4, best - 4}) {
    bench.write_ok(regs::kTimingCtrl, regs::kTimingRun | regs::kTimingHold);
    bench.write_ok(regs::kPhaseCode, best);
    bench.run(words / 2);
    bench.write_ok(regs::kPhaseCode, start_code);
    bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
    settle(start_code);
  }
  bench.expect(trace.jumps == 0, "%d code steps larger than PHASE_STEP", trace.jumps);
  bench.expect(trace.moved_in_los == 0, "code moved %d times after a cycle with los",
               trace.moved_in_los);
  bench.expect_exact(static_cast<uint64_t>(words) * 3, channel);
  drain(bench);
}

}  // namespace

LQ_TEST(timing_lock_b2b, kBoth) { timing_lock(bench, "b2b"); }
LQ_TEST(timing_lock_500m, kBoth | kNarrow) { timing_lock(bench, "500m"); }
LQ_TEST(timing_lock_2km, kBoth) { timing_lock(bench, "2km"); }
LQ_TEST(timing_lock_3km, kBoth | kNarrow) { timing_lock(bench, "3km"); }

// ----------------------------------------------------------------------------
// PHY delay
// ----------------------------------------------------------------------------
// Delays of 0 to 8 words between the port code and the samples it sets. The
// equalizer adapts at the best code first, then the loop starts 6 codes off
// and must end within 2 codes of the lock point of the first delay.
LQ_TEST(timing_phy_delay, kBoth | kNarrow | kEarly) {
  start(bench);
  const int words = 4000;
  int lock = -1;
  for (int delay = 0; delay <= 8; ++delay) {
    const channel_model::NoiseLevel& level = open_link(bench, "2km", delay, 1.0, 30 + delay);
    const int best = level.phase_code;
    CodeTrace trace;
    trace.attach(bench);
    bench.write_ok(regs::kPhaseCode, best);
    bench.write_ok(regs::kAdaptCtrl, kAcquire);
    bench.run(3000);
    bench.write_ok(regs::kPhaseCode, best + 6);
    start_timing(bench, kAcquire);
    bench.run(words * 3 / 4);
    uint64_t tail = bench.cycle();
    bench.run(words / 4);
    int low, high;
    trace.range(tail, low, high);
    bench.expect(low >= best - kLockBound && high <= best + kLockBound,
                 "delay %d: code %d to %d in the last quarter, best %d", delay, low, high, best);
    if (lock < 0) lock = (low + high) / 2;
    bench.expect(low >= lock - 2 && high <= lock + 2,
                 "delay %d: code %d to %d in the last quarter, lock at %d with delay 0", delay,
                 low, high, lock);
    bench.expect(trace.jumps == 0, "delay %d: %d code steps larger than PHASE_STEP", delay,
                 trace.jumps);
    lq_result("timing %s PHY delay %d words: settled after %llu words, last quarter %d to %d",
              config(bench), delay,
              static_cast<unsigned long long>(trace.settled(best - kLockBound, best + kLockBound) -
                                              trace.first),
              low, high);
    bench.write_ok(regs::kTimingCtrl, 0);
    bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
    bench.observer = nullptr;
  }
  bench.expect_exact(9 * words * 9 / 10, "phy_delay");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Rails
// ----------------------------------------------------------------------------
// The PHY offset puts a lock point 4 codes beyond a rail, and the code is
// written at the rail, inside the pull-in range of about 6 codes that the
// decisions allow. The loop must stop at the rail without
// wrapping, set the sticky bit and the interrupt, and leave the rail when the
// offset moves the lock point back inside.
LQ_TEST(timing_rail, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "b2b", 4, 1.0, 22);
  CodeTrace trace;
  trace.attach(bench);
  const int best = level.phase_code;
  const int words = words_for(bench, 3000);

  // TIMING_BIAS is cleared, so the lock point is the unbiased one. The reset
  // bias of lq_eq_ffe leaves only about 4 codes of pull-in above the lock
  // point on b2b, and the starts below are 4 and 5 codes off it.
  bench.write_ok(regs::kTimingBias, 0);
  bench.write_ok(kRegIrqEnable, 1u << regs::kIrqPhaseRail);
  bench.write_ok(regs::kPhaseStep, 2);
  trace.step = 2;
  start_timing(bench, regs::kAdaptRun | regs::kAdaptLevel);
  bench.run(words);
  const int lock = bench.harness.phase_code();
  bench.expect(std::abs(lock - best) <= kLockBound, "no lock before the rails: code %d, best %d",
               lock, best);

  struct Side {
    const char* name;
    int rail;
    uint32_t bit;
    int offset;  // lock point 4 codes beyond the rail
    int code;    // start at the rail
    int back;    // lock point 5 codes inside the rail
  };
  const Side sides[2] = {
      {"low", 0, regs::kRailLow, lock + 4, 0, lock - 5},
      {"high", 127, regs::kRailHigh, lock - 131, 127, lock - 122},
  };
  for (const Side& side : sides) {
    bench.write_ok(regs::kTimingCtrl, regs::kTimingRun | regs::kTimingHold);
    bench.link.phase_offset = side.offset;
    bench.write_ok(regs::kPhaseCode, side.code);
    bench.write_ok(kRegIrqStatus, 1u << regs::kIrqPhaseRail);
    bench.write_ok(regs::kTimingStatus, 3);
    bench.expect(bench.read_ok(regs::kTimingStatus) == 0, "%s: TIMING_STATUS not cleared",
                 side.name);
    bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
    uint64_t from = bench.cycle();
    bench.run(words);
    int low, high;
    trace.range(bench.cycle() - words / 2, low, high);
    bench.expect(low == side.rail && high == side.rail, "%s: code %d to %d, not held at %d",
                 side.name, low, high, side.rail);
    uint32_t status = bench.read_ok(regs::kTimingStatus);
    bench.expect(status == side.bit, "%s: TIMING_STATUS 0x%X", side.name, status);
    bench.expect(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPhaseRail),
                 "%s: PHASE_RAIL not set", side.name);
    bench.expect(bench.harness.irq(), "%s: irq low with PHASE_RAIL enabled", side.name);
    int integral = read_signed(bench, regs::kTimingInteg, 32);

    // Off the rail; the status bit stays until written
    bench.link.phase_offset = side.back;
    bench.run(words);
    uint64_t left = trace.settled(side.rail == 0 ? 1 : 0, side.rail == 0 ? 127 : 126);
    int code = bench.harness.phase_code();
    bench.expect(code != side.rail && std::abs(code - (lock - side.back)) <= kLockBound,
                 "%s: code %d after the offset moved back, lock point %d", side.name, code,
                 lock - side.back);
    bench.expect(bench.read_ok(regs::kTimingStatus) == side.bit, "%s: rail bit not sticky",
                 side.name);
    bench.write_ok(kRegIrqStatus, 1u << regs::kIrqPhaseRail);
    bench.write_ok(regs::kTimingStatus, side.bit);
    bench.run(20);
    bench.expect(bench.read_ok(regs::kTimingStatus) == 0, "%s: rail bit not cleared off the rail",
                 side.name);
    bench.expect(!(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPhaseRail)),
                 "%s: PHASE_RAIL set again off the rail", side.name);
    lq_result("timing %s rail %s: held at %d, integral %d, left after %llu words", config(bench),
              side.name, side.rail, integral,
              static_cast<unsigned long long>(left > from ? left - from : 0));
  }
  bench.expect(trace.jumps == 0, "%d code steps larger than PHASE_STEP or wraps", trace.jumps);
  bench.expect_exact(static_cast<uint64_t>(words) * 4, "rail");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Loss of signal, hold and code writes
// ----------------------------------------------------------------------------
// The code moves toward the lock point when los rises; it must not change in
// any cycle after one with los at 1. HOLD freezes it in the same way, and a
// code write sets the code and clears the integral.
LQ_TEST(timing_los_hold, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 23);
  CodeTrace trace;
  trace.attach(bench);
  const int best = level.phase_code;

  // The release is checked against the unbiased best code, so TIMING_BIAS is
  // cleared. With the reset bias of lq_eq_ffe and only the levels adapting,
  // the loop on 500m returns from no more than 4 codes below its lock point.
  bench.write_ok(regs::kTimingBias, 0);
  bench.write_ok(regs::kPhaseCode, best + 5);
  start_timing(bench, regs::kAdaptRun | regs::kAdaptLevel);
  bench.run(40);

  // Quiet input for two LOS windows
  int los_cycles = 0;
  auto count_los = bench.observer;
  bench.observer = [&](const LqPortCycle& port) {
    count_los(port);
    if (port.los) ++los_cycles;
  };
  bench.stop_channel();
  bench.signal = LqSignal::kQuiet;
  bench.run(64 * 3);
  bench.use_channel("500m", 4, 1.0, 24);
  bench.run(64 * 3);
  bench.expect(los_cycles > 64, "los high in only %d cycles", los_cycles);
  bench.expect(trace.moved_in_los == 0, "code moved %d times after cycles with los",
               trace.moved_in_los);

  // Hold: the code stays, a write sets it and clears the integral
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun | regs::kTimingHold);
  int held = bench.harness.phase_code();
  bench.run(300);
  bench.expect(bench.harness.phase_code() == held, "code moved under HOLD from %d to %d", held,
               bench.harness.phase_code());
  bench.write_ok(regs::kPhaseCode, best - 5);
  uint64_t access = bench.harness.last_access_cycle();
  bench.run(2);
  bench.expect(trace.at(access) == held && trace.at(access + 1) == best - 5,
               "code write: port %d in the access cycle and %d after, expected %d then %d",
               trace.at(access), trace.at(access + 1), held, best - 5);
  bench.expect(read_signed(bench, regs::kTimingInteg, 32) == 0, "integral not cleared by the write");
  bench.expect(bench.read_ok(regs::kPhaseCode) == static_cast<uint32_t>(best - 5),
               "PHASE_CODE does not read the written code");
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.run(4000);
  int code = bench.harness.phase_code();
  bench.expect(std::abs(code - best) <= kLockBound, "code %d after release, best %d", code, best);
  bench.expect(trace.jumps == 0, "%d code steps larger than PHASE_STEP", trace.jumps);
  bench.expect_exact(3000, "los_hold");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Resets under traffic
// ----------------------------------------------------------------------------
// The code returns to 64 in the datapath reset and after it, by the soft
// reset and by rst_n
LQ_TEST(timing_reset_traffic, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "2km", 4, 1.0, 25);
  CodeTrace trace;
  trace.attach(bench);
  for (int round = 0; round < 2; ++round) {
    bench.write_ok(regs::kTimingCtrl, 0);
    bench.write_ok(regs::kPhaseCode, level.phase_code - 20);
    start_timing(bench, kAcquire);
    bench.run(500);
    bench.expect(bench.harness.phase_code() != 64, "round %d: code at 64 before the reset", round);
    uint64_t asserted = 0;
    uint64_t released = 0;
    if (round == 0) {
      bench.write_ok(kRegCtrl, 1);
      asserted = bench.harness.last_access_cycle() + 1;
      bench.run(4);
      bench.write_ok(kRegCtrl, 0);
      released = bench.harness.last_access_cycle() + 3;
    } else {
      asserted = bench.cycle();
      bench.harness.hold_reset(3);
      bench.read_ok(regs::kPhaseCode);
      released = bench.harness.last_access_cycle();
    }
    bench.run(30);
    for (uint64_t cycle = asserted; cycle <= released + 1; ++cycle)
      bench.expect(trace.at(cycle) == 64, "round %d: code %d in cycle %llu of the reset", round,
                   trace.at(cycle), static_cast<unsigned long long>(cycle));
    bench.expect(bench.read_ok(regs::kTimingInteg) == 0, "round %d: integral not 0", round);
  }
  drain(bench);
}

// ----------------------------------------------------------------------------
// Long tracking run
// ----------------------------------------------------------------------------
// Acquisition at the best code, the loop closed, then tracking with the FFE
// and h1 adapting for 2^22 symbols. The code must stay within the lock bound
// of the best phase all along, so neither h1 (R1) nor the FFE taps (R2) pull
// the lock point.
LQ_TEST(timing_track_long, kBoth | kNarrow | kEarly) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "2km", 4, 1.0, 26);
  const int best = level.phase_code;
  bench.write_ok(regs::kPhaseCode, best);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  bench.run(4000);
  CodeTrace trace;
  trace.attach(bench);
  start_timing(bench, kAcquire);
  bench.run(4000);
  bench.write_ok(regs::kAdaptCtrl, kTrack);
  uint64_t from = bench.cycle();
  const uint64_t words = (uint64_t{1} << 22) / bench.lanes;
  int low = 127, high = 0;
  uint64_t done = 0;
  bench.link.measure = true;
  while (done < words) {
    uint64_t chunk = std::min<uint64_t>(words - done, 16384);
    bench.run(static_cast<int>(chunk));
    done += chunk;
    int chunk_low, chunk_high;
    trace.range(bench.cycle() - chunk, chunk_low, chunk_high);
    low = std::min(low, chunk_low);
    high = std::max(high, chunk_high);
    trace.code.clear();
    trace.los.clear();
    trace.first = bench.cycle();
  }
  double ser = take_ser(bench);
  SetRead active = read_set(bench, true);
  bench.expect(low >= best - kLockBound && high <= best + kLockBound,
               "code %d to %d in tracking, best %d", low, high, best);
  bench.expect(trace.jumps == 0, "%d code steps larger than PHASE_STEP", trace.jumps);
  lq_result("timing %s long tracking: %llu symbols, code %d to %d (best %d, bound %d), SER %.2e, "
            "%s",
            config(bench), static_cast<unsigned long long>((bench.cycle() - from) * bench.lanes),
            low, high, best, kLockBound, ser, set_text(active).c_str());
  bench.expect_exact(words, "track_long");
  drain(bench);
}
