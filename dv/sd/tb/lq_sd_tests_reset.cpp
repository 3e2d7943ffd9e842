// ============================================================================
// lq_sd_tests_reset.cpp : rst_n and datapath reset under traffic
// ============================================================================
#include <cstdint>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

// Adaptation with large steps and noise, so the accumulators leave the grid
void move_accumulators(SdBench& bench, int cycles) {
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 4));
  bench.write_ok(kRegCommitIntvl, 3);
  bench.sigma = 9.0;
  bench.traffic = true;
  bench.run(cycles);
  int moved = 0;
  uint32_t unit = bench.read_ok(kRegRefUnit);
  for (int i = 0; i < kRefs; ++i) {
    int value = static_cast<int32_t>(bench.read_ok(kRegShadowRef0 + 4 * i));
    moved += value != SdBench::grid(static_cast<int>(unit), i);
  }
  bench.expect(moved > 0, "no reference left the grid before the reset");
}

// One access of a kind chosen by the round, named for the messages
const char* first_access(SdBench& bench, int round, int unit) {
  switch (round % 6) {
    case 0:
      bench.read(kRegStatus);
      return "read STATUS";
    case 1: {
      int entry = bench.random_int(0, kRefs - 1);
      int value = static_cast<int32_t>(bench.read(kRegShadowRef0 + 4 * entry));
      bench.expect(value == SdBench::grid(unit, entry),
                   "SHADOW_REF%d reads %d in the first cycle, grid of %d is %d", entry, value,
                   unit, SdBench::grid(unit, entry));
      return "read SHADOW_REF";
    }
    case 2:
      bench.write(kRegShadowRef0 + 4 * bench.random_int(0, kRefs - 1), bench.random_int(0, 255));
      return "write SHADOW_REF";
    case 3:
      bench.write(kRegCmd, kCmdCommit);
      return "write CMD.COMMIT";
    case 4:
      bench.write(kRegAdapt, SdBench::adapt_value(true, false, 10, 4));
      return "write ADAPT";
    default:
      bench.read(kRegActiveRef0 + 4 * bench.random_int(0, kRefs - 1));
      return "read ACTIVE_REF";
  }
}

}  // namespace

// ============================================================================
// rst_n
// ============================================================================
// rst_n falls between edges under traffic, and a transfer set up during the
// reset waits on pready. Its access cycle is the first cycle after the
// release, the second edge after rst_n rises.
SD_TEST(reset_rst_n_traffic, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 9 with gaps, rst_n of 1 to 4 cycles, access waiting on it";
  for (int round = 0; round < 12; ++round) {
    move_accumulators(bench, bench.random_int(60, 200));
    bench.valid_ratio = round % 2 ? 1.0 : 0.7;
    bench.run(bench.random_int(0, 12));

    int length = bench.random_int(1, 4);
    uint64_t low = bench.cycle();
    bench.harness.hold_reset(length);
    if (round % 3 == 2) bench.run(1);
    const char* what = first_access(bench, round, 16);
    uint64_t release = low + length + 2;
    bench.expect(bench.harness.last_access_cycle() == release,
                 "round %d: %s completed in cycle %llu, first cycle after release is %llu", round,
                 what, static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(release));
    bench.words_sent = 0;
    bench.run(bench.random_int(5, 30));
  }
  drain(bench);
  bench.expect_words(500, "rst_n under traffic");
}

// rst_n while the soft reset is active clears CTRL.DP_RESET too
SD_TEST(reset_rst_n_in_dp_reset, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 3, rst_n during the datapath reset";
  move_accumulators(bench, 100);
  bench.write_ok(kRegCtrl, kCtrlDpReset | kCtrlPrecode);
  bench.run(bench.random_int(1, 10));
  bench.harness.hold_reset(2);
  uint32_t ctrl = bench.read_ok(kRegCtrl);
  bench.expect(ctrl == 0, "CTRL reads 0x%08X after rst_n", ctrl);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(status == kStatusBusy, "STATUS reads 0x%08X after rst_n", status);
  bench.run(100);
  drain(bench);
  bench.expect_words(150, "rst_n in datapath reset");
}

// ============================================================================
// Datapath reset
// ============================================================================
// CTRL.DP_RESET under traffic, REF_UNIT written inside the reset, and an
// access in cycle c + 3 after the write of 0 in access cycle c.
SD_TEST(reset_dp_traffic, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 9 with gaps, CTRL.DP_RESET of 1 to 12 cycles, new REF_UNIT";
  int unit = 16;
  for (int round = 0; round < 12; ++round) {
    move_accumulators(bench, bench.random_int(60, 200));
    bench.valid_ratio = round % 2 ? 1.0 : 0.6;

    // Every third round enters with a software commit pending
    if (round % 3 == 1) {
      bench.stop_adapt();
      bench.traffic = false;
      bench.run(bench.model.latency() + 4);
      bench.write_shadow(bench.random_int(0, kRefs - 1), bench.random_int(-128, 127));
      bench.commit();
    }

    // A pending commit meets the reset before any word
    bench.write_ok(kRegCtrl, kCtrlDpReset);
    bench.traffic = true;
    bench.run(bench.random_int(0, 8));
    uint32_t status = bench.read_ok(kRegStatus);
    bench.expect(status == kStatusDpReset, "STATUS 0x%08X in the datapath reset", status);
    if (round % 2 == 0) {
      bench.write_ok(kRegRefUnit, static_cast<uint32_t>(bench.random_int(0, 21)));
      bench.read_ok(kRegShadowRef0 + 4 * bench.random_int(0, kRefs - 1));
    }
    unit = static_cast<int>(bench.read_ok(kRegRefUnit));
    bench.read_ok(kRegActiveRef0 + 4 * bench.random_int(0, kRefs - 1));
    bench.write_ok(kRegCtrl, 0);
    uint64_t written = bench.harness.last_access_cycle();
    bench.run(1);
    const char* what = first_access(bench, round, unit);
    bench.expect(bench.harness.last_access_cycle() == written + 3,
                 "round %d: %s in cycle %llu, the datapath leaves reset in cycle %llu", round, what,
                 static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(written + 3));
    bench.run(bench.random_int(5, 30));
  }
  drain(bench);
  bench.expect_words(500, "datapath reset under traffic");
}

// Reset lengths of 0 to 2 cycles between the writes, words on every cycle
SD_TEST(reset_dp_short, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 4 on every cycle, back-to-back CTRL.DP_RESET writes";
  bench.traffic = true;
  for (int round = 0; round < 10; ++round) {
    bench.run(bench.random_int(10, 60));
    bench.write_ok(kRegCtrl, kCtrlDpReset);
    bench.run(round % 3);
    bench.write_ok(kRegCtrl, 0);
    if (round % 2) bench.read_ok(kRegStatus);
  }
  drain(bench);
  bench.expect_words(60, "short datapath resets");
}
