// ============================================================================
// lq_tests_seq.cpp : bring-up sequencer and reset tests
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <memory>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

constexpr int kLosWindow = 16;

// Step lengths in words. Calibration runs 16 words at the reset CAL_SHIFT, so
// no trim moves, and OFFSET ends on its count well after the calibration.
struct Lengths {
  uint32_t offset, timing, ffe, dfe;
};

Lengths lengths_for(const LqBench& bench) {
  if (bench.lanes >= 160) return {200, 600, 1000, 600};
  return {regs::kSeqLenReset[0], regs::kSeqLenReset[1], regs::kSeqLenReset[2],
          regs::kSeqLenReset[3]};
}

void set_lengths(LqBench& bench, const Lengths& lengths) {
  bench.write_ok(regs::kSeqLenOffset, lengths.offset);
  bench.write_ok(regs::kSeqLenTiming, lengths.timing);
  bench.write_ok(regs::kSeqLenFfe, lengths.ffe);
  if (bench.dfe) bench.write_ok(regs::kSeqLenDfe, lengths.dfe);
  bench.write_ok(kRegCalWords, 16);
}

int step_of(uint32_t state) { return static_cast<int>(state & 7); }

// Polls SEQ_STATE with back-to-back reads until the step is reached or the
// limit passes. Returns the access cycle of the first read that showed it.
uint64_t wait_step(LqBench& bench, int step, uint64_t limit) {
  uint64_t end = bench.cycle() + limit;
  while (bench.cycle() < end) {
    uint32_t state = bench.read_ok(regs::kSeqState);
    if (step_of(state) == step) return bench.harness.last_access_cycle();
  }
  return 0;
}

// Step entry cycles from the model's sequencer, for the record of a run
struct StepWatch {
  std::vector<std::pair<uint64_t, int>> entries;
  int last = -1;
  void attach(LqBench& bench) {
    auto chained = bench.observer;
    bench.observer = [this, &bench, chained](const LqPortCycle& port) {
      if (chained) chained(port);
      int step = bench.model.sequencer().step();
      if (step != last) entries.push_back({port.cycle + 1, step});
      last = step;
    };
  }
};

}  // namespace

// ============================================================================
// Bring-up
// ============================================================================
// SEQ_START with the timing loop closed, twice. SEQ_STATE is polled every
// other cycle, so a step entered in s is first seen in s or s + 1. With
// continuous traffic every step after OFFSET lasts exactly its length in
// cycles, and the checker compares every read with the model.
void seq_bringup(LqBench& bench, const char* channel) {
  start(bench);
  const Lengths lengths = lengths_for(bench);
  set_lengths(bench, lengths);
  bench.write_ok(kRegIrqEnable, 1u << regs::kIrqSeqDone);
  const channel_model::NoiseLevel& level = open_link(bench, channel, 4, 1.0, 51);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  const int best = level.phase_code;

  std::vector<int> steps = {regs::kOffset, regs::kTiming, regs::kFfe};
  std::vector<uint32_t> lengths_of = {0, lengths.timing, lengths.ffe};
  if (bench.dfe) {
    steps.push_back(regs::kDfe);
    lengths_of.push_back(lengths.dfe);
  }
  steps.push_back(regs::kTrack);

  std::vector<std::vector<uint64_t>> seen(2);
  for (int pass = 0; pass < 2; ++pass) {
    bench.write_ok(kRegIrqStatus, 1u << regs::kIrqSeqDone);
    if (pass == 1) bench.run(1);
    bench.write_ok(kRegCmd, regs::kCmdSeqStart);
    uint64_t start_cycle = bench.harness.last_access_cycle();
    for (int step : steps) {
      uint64_t cycle = wait_step(bench, step, 20000);
      bench.expect(cycle != 0, "%s pass %d: step %d never entered", channel, pass, step);
      seen[pass].push_back(cycle);
    }
    bench.expect(seen[pass][0] == start_cycle + 1 || seen[pass][0] == start_cycle + 2,
                 "%s pass %d: OFFSET seen in cycle %llu after SEQ_START in %llu", channel, pass,
                 static_cast<unsigned long long>(seen[pass][0]),
                 static_cast<unsigned long long>(start_cycle));
    uint32_t state = bench.read_ok(regs::kSeqState);
    uint32_t done = bench.dfe ? 0xF : 0x7;
    bench.expect(((state >> regs::kSeqDoneLsb) & 0xF) == done && !(state & regs::kSeqFrozen),
                 "%s pass %d: SEQ_STATE 0x%X in TRACK", channel, pass, state);
    bench.expect(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqSeqDone),
                 "%s pass %d: SEQ_DONE not set", channel, pass);
    bench.run(64 * 40);
  }

  // Exact entries: a step entered in s is first seen in s or s + 1 by a pass
  bool aligned = true;
  for (size_t k = 1; k + 1 < steps.size(); ++k) {
    for (int pass = 0; pass < 2; ++pass) {
      uint64_t duration_low = seen[pass][k + 1] - seen[pass][k] - 1;
      uint64_t duration_high = seen[pass][k + 1] - seen[pass][k] + 1;
      if (lengths_of[k] < duration_low || lengths_of[k] > duration_high) aligned = false;
    }
  }
  bench.expect(aligned, "%s: a step did not last its length", channel);

  // Lock and errors in tracking
  bench.link.measure = true;
  bench.run(words_for(bench, 4000));
  double ser = take_ser(bench);
  int code = bench.harness.phase_code();
  bench.expect(std::abs(code - best) <= 8, "%s: code %d in TRACK, best %d", channel, code, best);
  bench.expect(ser < 2e-2, "%s: SER %.2e in TRACK", channel, ser);
  std::string text;
  for (size_t k = 0; k < steps.size(); ++k)
    text += " " + std::to_string(steps[k]) + "@" + std::to_string(seen[0][k]);
  lq_result("seq %s %s: entries%s, code %d (best %d), SER %.2e", config(bench), channel,
            text.c_str(), code, best, ser);
  bench.expect_exact(static_cast<uint64_t>(lengths.timing + lengths.ffe), channel);
  drain(bench);
}

LQ_TEST(seq_bringup_b2b, kBoth | kEarly) { seq_bringup(bench, "b2b"); }
LQ_TEST(seq_bringup_500m, kBoth | kNarrow) { seq_bringup(bench, "500m"); }
LQ_TEST(seq_bringup_2km, kBoth | kEarly) { seq_bringup(bench, "2km"); }
LQ_TEST(seq_bringup_3km, kBoth | kNarrow) { seq_bringup(bench, "3km"); }

// AUTO: the sequencer starts at the cold start of every datapath reset
LQ_TEST(seq_auto_start, kBoth) {
  start(bench);
  Lengths lengths = {60, 60, 80, 50};
  set_lengths(bench, lengths);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn | regs::kSeqAuto);
  StepWatch watch;
  watch.attach(bench);
  open_link(bench, "2km", 4, 1.0, 52);
  bench.expect(step_of(bench.read_ok(regs::kSeqState)) == regs::kOffset,
               "not in OFFSET after a reset with AUTO");
  uint64_t track = wait_step(bench, regs::kTrack, 2000);
  bench.expect(track != 0, "TRACK not reached");

  // EN to 0 returns to IDLE and keeps DONE
  bench.write_ok(regs::kSeqCtrl, regs::kSeqAuto);
  uint32_t state = bench.read_ok(regs::kSeqState);
  bench.expect(step_of(state) == regs::kIdle && ((state >> regs::kSeqDoneLsb) & 0xF) != 0,
               "SEQ_STATE 0x%X after EN written 0", state);
  bench.expect(!(bench.read_ok(kRegStatus) & (regs::kStatusAdaptRun | regs::kStatusTimingRun)),
               "run bits set in IDLE");
  bench.expect(bench.write(kRegCmd, regs::kCmdSeqStart), "SEQ_START accepted with EN 0");

  // SEQ_START while running restarts at OFFSET
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  bench.write_ok(kRegCmd, regs::kCmdSeqStart);
  wait_step(bench, regs::kFfe, 2000);
  bench.write_ok(kRegCmd, regs::kCmdSeqStart);
  state = bench.read_ok(regs::kSeqState);
  bench.expect(step_of(state) == regs::kOffset && ((state >> regs::kSeqDoneLsb) & 0xF) == 0,
               "SEQ_STATE 0x%X after SEQ_START in FFE", state);
  std::string text;
  for (const auto& entry : watch.entries)
    text += " " + std::to_string(entry.second) + "@" + std::to_string(entry.first);
  lq_result("seq %s auto start: model steps%s", config(bench), text.c_str());
  bench.expect_exact(200, "auto_start");
  drain(bench);
}

// ============================================================================
// Loss of signal in every step
// ============================================================================
// Quiet input for three LOS windows in each step. FROZEN must be read while
// los is 1, the step must not advance, and the restart step is OFFSET while
// OFFSET is not done and TIMING after.
LQ_TEST(seq_los_each_step, kBoth) {
  start(bench);
  Lengths lengths = {300, 300, 300, 300};
  set_lengths(bench, lengths);
  bench.write_ok(kRegLosWindow, kLosWindow);
  bench.write_ok(kRegLosOn, bench.lanes * kLosWindow / 4);
  bench.write_ok(kRegLosOff, bench.lanes * kLosWindow / 2);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 53);
  (void)level;
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  StepWatch watch;
  watch.attach(bench);

  std::vector<int> steps = {regs::kOffset, regs::kTiming, regs::kFfe};
  if (bench.dfe) steps.push_back(regs::kDfe);
  steps.push_back(regs::kTrack);
  for (int step : steps) {
    // The OFFSET entered by SEQ_START must start its own calibration, so the
    // previous one is left to end first
    int waits = 0;
    while ((bench.read_ok(kRegStatus) & kStatusCalBusy) && waits++ < 100) bench.run(4);
    bench.run(16);
    bench.write_ok(kRegCmd, regs::kCmdSeqStart);
    uint64_t entered = wait_step(bench, step, 4000);
    bench.expect(entered != 0, "step %d not reached", step);
    if (!entered) continue;
    bench.run(40);

    bench.stop_channel();
    bench.signal = LqSignal::kQuiet;
    int polls = 0;
    uint32_t state = 0;
    while (!((state = bench.read_ok(regs::kSeqState)) & regs::kSeqFrozen) && polls++ < 200) {
    }
    bench.expect(state & regs::kSeqFrozen, "step %d: FROZEN never read 1", step);
    bench.expect(bench.harness.los(), "step %d: frozen without los", step);
    bench.expect(step_of(state) == step, "step %d: frozen in step %d", step, step_of(state));
    bench.run(400);
    state = bench.read_ok(regs::kSeqState);
    bench.expect(step_of(state) == step && (state & regs::kSeqFrozen),
                 "step %d: SEQ_STATE 0x%X after 400 quiet words", step, state);
    bool offset_done = (state >> regs::kSeqDoneLsb) & 1;

    bench.use_channel("500m", 4, 1.0, 60 + step);
    polls = 0;
    while (bench.harness.los() && polls++ < 200) bench.run(1);
    bench.run(3);
    state = bench.read_ok(regs::kSeqState);
    int restart = offset_done ? regs::kTiming : regs::kOffset;
    bench.expect(step_of(state) == restart && !(state & regs::kSeqFrozen),
                 "step %d: SEQ_STATE 0x%X after los fell, restart step %d expected", step, state,
                 restart);
    lq_result("seq %s los in step %d: frozen, restarted in step %d", config(bench), step,
              step_of(state));
  }
  bench.expect_exact(1000, "los_each_step");
  drain(bench);
}

// ============================================================================
// Resets
// ============================================================================
// A soft reset in TRACK with gating reruns bring-up from cold; no tap may be
// gated before the first tracking commit after a new acquisition commit
LQ_TEST(seq_soft_reset_track, kBoth | kNarrow) {
  start(bench);
  Lengths lengths = {100, 600, 1500, 600};  // OFFSET well past calibration
  set_lengths(bench, lengths);
  bench.write_ok(kRegGateThresh, 6);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn | regs::kSeqAuto);

  // lq_eq_dfe runs on 3 km, which needs two pre-cursor taps. On 500m h1 takes
  // the first post-cursor from the FFE step on, and at the reset STEP_ACQ the
  // FFE post-cursor tap ends near -5, so only the pre-cursor tap stays above
  // the gate threshold.
  const char* channel = bench.dfe ? "3km" : "500m";
  open_link(bench, channel, 4, 1.0, 54);
  bench.expect(wait_step(bench, regs::kTrack, 6000) != 0, "TRACK not reached");
  bench.run(64 * 4 * 8);
  uint32_t gated = bench.read_ok(kRegActiveGated);
  bench.expect(gated != 0, "no tap gated in tracking");

  bench.write_ok(kRegCtrl, 1);
  bench.run(3);
  bench.write_ok(kRegCtrl, 0);
  bench.run(3);
  bench.expect(step_of(bench.read_ok(regs::kSeqState)) == regs::kOffset,
               "soft reset in TRACK did not restart at OFFSET");
  bench.expect(!(bench.read_ok(regs::kAdaptStatus) & regs::kAcqDone), "ACQ_DONE kept by the reset");
  bench.expect(bench.read_ok(kRegActiveGated) == 0, "gate flags kept by the reset");

  // Gate flags stay clear until tracking
  int violations = 0;
  const uint64_t limit = bench.cycle() + 8000;
  while (bench.cycle() < limit) {
    int step = step_of(bench.read_ok(regs::kSeqState));
    if (step == regs::kTrack) break;
    if (bench.read_ok(kRegActiveGated) != 0) ++violations;
    bench.run(50);
  }
  bench.expect(violations == 0, "taps gated %d times before TRACK", violations);
  bench.expect(bench.read_ok(regs::kAdaptStatus) & regs::kAcqDone, "no acquisition commit");
  bench.run(64 * 4 * 8);
  SetRead active = read_set(bench, true);
  int ungated = 0;
  for (int i = 0; i < kTaps; ++i)
    if (!((active.gated >> i) & 1) && std::abs(active.coef[i]) >= 6) ++ungated;
  bench.expect(ungated >= 3, "only %d taps in use after reconvergence: %s", ungated,
               set_text(active).c_str());
  bench.link.measure = true;
  bench.run(words_for(bench, 3000));
  double ser = take_ser(bench);
  bench.expect(ser < 2e-2, "SER %.2e after reconvergence", ser);
  lq_result("seq %s soft reset in TRACK on %s: gated 0x%04X before, 0x%04X after, SER %.2e",
            config(bench), channel, gated, active.gated, ser);
  bench.expect_exact(5000, "soft_reset_track");
  drain(bench);
}

// Soft reset and hard reset, each alone, with the loops running and non-zero
// accumulators. An access in the first cycle after each release must see the
// cold state: LEVELs read 0 in that cycle only.
LQ_TEST(seq_resets_mid_traffic, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 55);
  (void)level;
  auto run_loops = [&]() {
    bench.write_ok(regs::kMonWindow, 50);
    bench.write_ok(regs::kMonCtrl, 1);
    bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);
    bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
    bench.run(1500);
    int levels[kLevels];
    read_levels(bench, levels);
    bench.expect(levels[0] != regs::kLevelInitReset[0] || levels[3] != regs::kLevelInitReset[3],
                 "levels did not move before the reset");
    bench.expect(bench.read_ok(regs::kUpdateCount) > 1000, "too few updates before the reset");
  };

  // Soft reset: released at the end of c + 2 for a write of 0 in c
  run_loops();
  bench.write_ok(kRegCtrl, 1);
  bench.run(5);
  bench.write_ok(kRegCtrl, 0);
  uint64_t first = bench.harness.last_access_cycle() + 3;
  bench.run_until(first - 1);
  bool err = false;
  uint32_t value = bench.read(regs::kLevel0, &err);
  bench.expect(bench.harness.last_access_cycle() == first, "soft: access not in the first cycle");
  bench.expect(!err && value == 0, "soft: LEVEL0 reads 0x%08X in the first cycle", value);
  value = bench.read(regs::kLevel0, &err);
  bench.expect(!err && value == static_cast<uint32_t>(regs::kLevelInitReset[0]),
               "soft: LEVEL0 reads 0x%08X after the first cycle", value);
  bench.expect(bench.read_ok(regs::kPhaseCode) == 64, "soft: code not 64");
  bench.expect(bench.read_ok(regs::kMonCount) == 0, "soft: MON_COUNT not 0");

  // Hard reset: the access waits on pready
  run_loops();
  bench.harness.hold_reset(4);
  uint64_t asserted = bench.cycle();
  value = bench.read(regs::kLevel0 + 12, &err);
  bench.expect(bench.harness.last_access_cycle() == asserted + 4 + 2,
               "hard: access in cycle %llu, first cycle after release %llu",
               static_cast<unsigned long long>(bench.harness.last_access_cycle()),
               static_cast<unsigned long long>(asserted + 6));
  bench.expect(!err && value == 0, "hard: LEVEL3 reads 0x%08X in the first cycle", value);
  bench.expect(bench.read_ok(regs::kLevel0 + 12) == static_cast<uint32_t>(regs::kLevelInitReset[3]),
               "hard: LEVEL3 not at LEVEL_INIT3");
  bench.expect(bench.read_ok(regs::kUpdateCount) == 0, "hard: UPDATE_COUNT not 0");
  bench.expect(bench.read_ok(regs::kAdaptCtrl) == regs::kAdaptCtrlReset, "hard: ADAPT_CTRL kept");
  bench.expect(bench.read_ok(regs::kTimingCtrl) == 0, "hard: TIMING_CTRL kept");

  // Once more with a write in the first cycle: a shadow write is accepted and
  // wins over the cold load of its accumulator
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.run(200);
  bench.write_ok(kRegCtrl, 1);
  bench.run(2);
  bench.write_ok(kRegCtrl, 0);
  first = bench.harness.last_access_cycle() + 3;
  bench.run_until(first - 1);
  bench.write_shadow_coef(1, 37);
  bench.expect(bench.harness.last_access_cycle() == first, "write not in the first cycle");
  bench.write_ok(regs::kCommitIntvl, 1);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptLevel);
  bench.run(200);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.run(10);
  bench.expect(read_signed(bench, kRegActiveC0 + 4, 9) == 37,
               "tap 1 not at the value written in the first cycle");
  bench.expect_exact(2500, "resets_mid_traffic");
  drain(bench);
}
