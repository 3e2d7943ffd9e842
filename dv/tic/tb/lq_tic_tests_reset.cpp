// ============================================================================
// lq_tic_tests_reset.cpp : resets in mid-traffic and long random runs
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "lq_tic_bench.h"

using namespace tic;

namespace {

void prepare(TicBench& bench, int window, int settle, uint32_t phase_windows) {
  bench.stop();
  bench.setup(window, settle, phase_windows);
}

void impair_all(TicBench& bench) {
  for (int k = 0; k < TicBench::subadcs; ++k) {
    bench.impair(kOffset, k, 0.5 * bench.random_int(-6, 6));
    bench.impair(kGain, k, 0.01 * bench.random_int(-3, 3));
    bench.impair(kSkew, k, 0.01 * bench.random_int(-3, 3));
  }
  bench.phy.closed = true;
}

// A soft reset or stop written in t + T_U - 1 meets an open question of the
// interface, so a write whose access comes after the given cycles is moved
// clear of it
void clear_of_update(TicBench& bench, int ahead) {
  for (;;) {
    const int timer = bench.model.timer() + ahead;
    if (bench.model.state() != kEstimate || timer < TicBench::latency - 2 ||
        timer > TicBench::latency)
      return;
    bench.run(1);
  }
}

// One APB access of the given kind in the next cycle
void first_access(TicBench& bench, int round) {
  switch (round % 4) {
    case 0: bench.read_ok(kRegStatus); break;
    case 1: bench.write_ok(kRegWindow, 5); break;
    case 2: bench.read_ok(kRegCodeOffset0 + 4u * (round % TicBench::subadcs)); break;
    default: bench.write_ok(kRegIntEnable, kIntMask); break;
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Soft reset in mid-traffic
// ----------------------------------------------------------------------------
TIC_TEST(reset_soft_traffic, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic with PHY errors, phases of 2 windows, soft resets at random "
                   "points of windows and updates, an APB access in the first cycle after each";
  bench.traffic = true;
  impair_all(bench);
  prepare(bench, 4, 6, 2 | (2 << 8) | (2 << 16));
  bench.start();
  bench.expect(bench.wait_updates(4, 6 * window_cycles(4, 6)), "four updates");

  for (int round = 0; round < 8; ++round) {
    bench.run(bench.random_int(1, window_cycles(4, 6)));
    clear_of_update(bench, 3);
    const uint32_t ctrl = bench.read_ok(kRegCtrl);
    bench.write_ok(kRegCtrl, ctrl | kCtrlSoftReset);
    const uint64_t asserted = bench.harness.last_access_cycle();
    const Loops kept = bench.model.loops();
    bench.run(bench.random_int(0, 12));
    const uint32_t status = bench.read_ok(kRegStatus);
    bench.expect(status == kStatusSoftReset, "round %d: STATUS 0x%08X in soft reset", round, status);
    bench.expect(bench.read_ok(kRegUpdates) == 0, "round %d: UPDATES in soft reset", round);
    bench.expect(bench.read_ok(kRegSnapshots) == 0, "round %d: SNAPSHOTS in soft reset", round);
    bench.read_ok(kRegStatS10);
    if (round % 3 == 2) {
      // Stopped: a code write is accepted during the soft reset
      bench.write_ok(kRegCtrl, kCtrlSoftReset);
      bench.write_ok(kRegCodeGain0, 0x7C);
      bench.write_ok(kRegCtrl, kCtrlSoftReset | kCtrlRun);
    } else {
      bench.write_refused(kRegCodeGain0, 0x7C, "code write in soft reset with RUN at 1");
    }
    for (int trim = 0; trim < kTrims; ++trim)
      for (int k = (round % 3 == 2 && trim == kGain) ? 1 : 0; k < TicBench::subadcs; ++k)
        bench.expect(bench.model.loops().acc[trim][k] == kept.acc[trim][k] &&
                         bench.harness.trims()[trim][k] == kept.code[trim][k],
                     "round %d: trim %d of sub-ADC %d not kept", round, trim, k);
    bench.write_ok(kRegCtrl, ctrl & ~kCtrlSoftReset);
    const uint64_t released = bench.harness.last_access_cycle();
    bench.run(1);
    first_access(bench, round);
    bench.expect(bench.harness.last_access_cycle() == released + 3,
                 "round %d: access in cycle %llu, the engine leaves reset in %llu", round,
                 static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(released + 3));
    bench.expect(released > asserted, "round %d: order of the writes", round);
  }
  const uint32_t updates = bench.model.updates();
  bench.expect(bench.wait_updates(updates + 2, 4 * window_cycles(4, 6)), "updates after resets");
}

// ----------------------------------------------------------------------------
// rst_n in mid-traffic, with a transfer waiting across the reset
// ----------------------------------------------------------------------------
TIC_TEST(reset_hard_traffic, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic with PHY errors, rst_n low for 1 to 6 cycles at random "
                   "points, a transfer started in reset or in its access phase when rst_n falls, "
                   "completing in the first cycle after";
  bench.traffic = true;
  impair_all(bench);
  for (int round = 0; round < 6; ++round) {
    prepare(bench, 4, 6, 2 | (2 << 8) | (2 << 16));
    bench.start();
    bench.expect(bench.wait_updates(3, 5 * window_cycles(4, 6)), "round %d: three updates", round);
    bench.run(bench.random_int(1, window_cycles(4, 6)));
    int nonzero = 0;
    for (int k = 0; k < TicBench::subadcs; ++k) nonzero += bench.acc(kOffset, k) != 0;
    bench.expect(nonzero > 0, "round %d: accumulators all 0 before the reset", round);

    // Odd rounds assert rst_n in the access phase of a read already set up
    const int low = bench.random_int(1, 6);
    uint64_t release = bench.cycle() + static_cast<uint64_t>(low) + 2;
    if (round % 2) {
      bench.harness.apb_setup(false, kRegUpdates, 0);
      bench.run(1);
      release += 1;
      bench.harness.hold_reset(low);
      bench.harness.apb_access();
      while (!bench.harness.access()) bench.run(1);
      bench.harness.apb_idle();
      bench.expect(bench.harness.prdata() == 0, "round %d: UPDATES 0x%08X after rst_n", round,
                   bench.harness.prdata());
    } else {
      bench.harness.hold_reset(low);
      first_access(bench, round);
    }
    bench.expect(bench.harness.last_access_cycle() == release,
                 "round %d: access in cycle %llu, reset released in %llu", round,
                 static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(release));
    for (int trim = 0; trim < kTrims; ++trim)
      for (int k = 0; k < TicBench::subadcs; ++k)
        bench.expect(bench.harness.trims()[trim][k] == 0 && bench.acc(trim, k) == 0,
                     "round %d: trim %d of sub-ADC %d not reset", round, trim, k);
    bench.expect(bench.read_ok(kRegCtrl) == kCtrlRun, "round %d: CTRL after rst_n", round);
  }
}

// ----------------------------------------------------------------------------
// Long random run with random APB traffic
// ----------------------------------------------------------------------------
TIC_TEST(random_long, kTicEvery | kTicEarly) {
  begin(bench);
  bench.stimulus = "random or sine traffic with gaps, hold pulses and PHY errors; random reads, "
                   "writes, stops with mode and code changes, and soft resets";
  bench.traffic = true;
  bench.valid_ratio = 0.95;
  impair_all(bench);
  uint64_t hold_until = 0;
  bench.hold_rule = [&](uint64_t now) {
    if (now < hold_until) return true;
    if (bench.random_int(0, 1999) == 0) hold_until = now + bench.random_int(1, 6);
    return false;
  };
  prepare(bench, 4, 6, 2 | (1 << 8) | (2 << 16));
  bench.write_ok(kRegDecimate, 2);
  bench.start();

  uint32_t last_updates = 0;
  uint64_t applied = 0;
  bench.observer = [&](const TicPortCycle&) {
    const uint32_t now = bench.model.updates();
    if (now > last_updates) applied += now - last_updates;
    last_updates = now;
  };

  const uint64_t cycles = TicBench::lanes >= 160 ? 60000 : 200000;
  const uint64_t end = bench.cycle() + cycles;
  const uint32_t readable[] = {kRegId, kRegCtrl, kRegStatus, kRegIntStatus, kRegSnapshots,
                               kRegUpdates, kRegWindow, kRegDecimate, kRegStepAcq, kRegLosLevel};
  int stops = 0;
  while (bench.cycle() < end) {
    const int action = bench.random_int(0, 99);
    const int k = bench.random_int(0, TicBench::subadcs - 1);
    if (action < 35) {
      bench.read(readable[bench.random_int(0, 9)]);
    } else if (action < 50) {
      const uint32_t bases[] = {kRegCodeOffset0, kRegCodeGain0, kRegCodeSkew0, kRegStatS10,
                                kRegStatS20, kRegStatS30, kRegStatFs0};
      bench.read(bases[bench.random_int(0, 6)] + 4u * bench.random_int(0, 16));
    } else if (action < 55) {
      bench.read(static_cast<uint32_t>(bench.rng()) & 0xFFF);
    } else if (action < 62) {
      bench.write(kRegWindow, static_cast<uint32_t>(bench.random_int(3, 6)));
    } else if (action < 66) {
      bench.write(kRegDecimate, static_cast<uint32_t>(bench.random_int(0, 3)));
    } else if (action < 72) {
      bench.write(bench.random_int(0, 1) ? kRegIntEnable : kRegIntStatus,
                  static_cast<uint32_t>(bench.rng()));
    } else if (action < 73) {
      // Stop, change the mode and some settings, start again
      ++stops;
      clear_of_update(bench, 3);
      bench.stop();
      bench.run(bench.random_int(0, 40));
      bench.write(kRegCodeOffset0 + 4u * k, static_cast<uint32_t>(bench.random_int(-64, 63)));
      bench.write(kRegCodeGain0 + 4u * k, static_cast<uint32_t>(bench.random_int(-64, 63)));
      bench.write(kRegCodeSkew0 + 4u * k, static_cast<uint32_t>(bench.random_int(-64, 63)));
      bench.write(kRegSettle, static_cast<uint32_t>(bench.random_int(0, 12)));
      bench.write(kRegStepAcq, static_cast<uint32_t>(bench.rng()) & 0xAFF);
      bench.write(kRegStepTrk, static_cast<uint32_t>(bench.rng()) & 0xAFF);
      bench.write(kRegMaxStep, static_cast<uint32_t>(bench.random_int(0, 63)));
      bench.write(kRegLockWindows, static_cast<uint32_t>(bench.random_int(0, 6)));
      bench.write(kRegLosLevel, static_cast<uint32_t>(bench.random_int(0, 100)));
      bench.write(kRegPhaseWindows, static_cast<uint32_t>(bench.rng()) & 0x030303);
      bench.signal = bench.random_int(0, 1) ? TicSignal::kSine : TicSignal::kRandom;
      bench.amplitude = bench.random_int(0, 4) ? 44 : 4;
      const bool manual = bench.random_int(0, 2) == 0;
      bench.start(manual ? TicBench::manual(bench.random_int(0, 7), bench.random_int(0, 1) != 0)
                         : kCtrlRun);
    } else if (action < 74) {
      clear_of_update(bench, 1);
      const uint32_t ctrl = bench.model.ctrl();
      bench.write(kRegCtrl, ctrl | kCtrlSoftReset);
      bench.run(bench.random_int(0, 20));
      bench.write(kRegCtrl, ctrl & ~kCtrlSoftReset);
    } else {
      bench.run(bench.random_int(1, 60));
    }
  }
  bench.note("%llu updates applied, %d stops", static_cast<unsigned long long>(applied), stops);
  bench.expect_cycles(cycles, "random run");
}
