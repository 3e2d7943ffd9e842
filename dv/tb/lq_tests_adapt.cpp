// ============================================================================
// lq_tests_adapt.cpp : adaptation tests on the channel model
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

constexpr uint32_t kAcquire = regs::kAdaptRun | regs::kAdaptGroups;
constexpr uint32_t kTrack = kAcquire | regs::kAdaptTrack;

// Cycles of accepted commits seen in the model, with continuous traffic the
// cycle of the request
struct CommitWatch {
  uint32_t last = 0;
  std::vector<uint64_t> cycles;
  void attach(LqBench& bench) {
    last = bench.model.commit_count();
    bench.observer = [this, &bench](const LqPortCycle& port) {
      uint32_t count = bench.model.commit_count();
      if (count != last) cycles.push_back(port.cycle);
      last = count;
    };
  }
};

// ----------------------------------------------------------------------------
// Cold start on each channel
// ----------------------------------------------------------------------------
// The phase is written to the channel's best code and timing stays stopped.
// The bound on the final symbol error ratio is loose on purpose: it checks
// that the adapted equalizer works, while the model checks every word. An
// update takes ten lanes at any width, so the run has the same number of
// words at 160 lanes.
void adapt_cold(LqBench& bench, const char* channel) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, channel, 4, 1.0, 11);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);

  const int words = 8000;
  const int blocks = 8;
  const uint64_t run_from = bench.cycle();
  int levels[kLevels];
  uint32_t commits = 0;
  for (int block = 0; block < blocks; ++block) {
    if (block == blocks - 2) bench.link.measure = true;
    bench.run(words / blocks);
    read_levels(bench, levels);
    uint32_t count = bench.read_ok(kRegCommitCount);
    bench.expect(count >= commits, "COMMIT_COUNT went back from %u to %u", commits, count);
    commits = count;
    if (block >= 2)
      bench.expect(levels[0] < levels[1] && levels[1] < levels[2] && levels[2] < levels[3],
                   "levels out of order: %d %d %d %d", levels[0], levels[1], levels[2], levels[3]);
  }
  double ser = take_ser(bench);

  // Stop and read both sets; the checker compares every read with the model
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  const uint32_t span = static_cast<uint32_t>(bench.cycle() - run_from);
  bench.run(20);
  SetRead shadow = read_set(bench, false);
  SetRead active = read_set(bench, true);
  uint32_t updates = bench.read_ok(regs::kUpdateCount);
  commits = bench.read_ok(kRegCommitCount);
  bench.expect(updates + 100 >= span && updates <= span, "%u updates in %u acquisition words",
               updates, span);
  bench.expect(commits == updates / regs::kCommitIntvlReset ||
                   commits + 1 == updates / regs::kCommitIntvlReset,
               "%u commits for %u updates at interval 16", commits, updates);
  bench.expect(std::memcmp(shadow.coef, active.coef, sizeof shadow.coef) == 0 &&
                   shadow.h1 == active.h1 && std::memcmp(shadow.thr, active.thr, sizeof shadow.thr) == 0,
               "last adaptation commit not applied: shadow %s active %s", set_text(shadow).c_str(),
               set_text(active).c_str());
  bench.expect(ser < 2e-2, "symbol error ratio %.2e after %d words", ser, words);
  bench.expect_exact(static_cast<uint64_t>(words) * 9 / 10, channel);
  lq_result("adapt %s %s: %u updates, %u commits, SER %.2e, levels %d %d %d %d, %s", config(bench),
            channel, updates, commits, ser, levels[0], levels[1], levels[2], levels[3],
            set_text(active).c_str());
  drain(bench);
}

}  // namespace

LQ_TEST(adapt_cold_b2b, kBoth) { adapt_cold(bench, "b2b"); }
LQ_TEST(adapt_cold_500m, kBoth | kNarrow) { adapt_cold(bench, "500m"); }
LQ_TEST(adapt_cold_2km, kBoth) { adapt_cold(bench, "2km"); }
LQ_TEST(adapt_cold_3km, kBoth | kNarrow) { adapt_cold(bench, "3km"); }

// ----------------------------------------------------------------------------
// Acquisition to tracking
// ----------------------------------------------------------------------------
// Updates fall to every 64th word, ACQ_DONE follows the first acquisition
// commit, and gating starts only in tracking
LQ_TEST(adapt_acq_to_track, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "2km", 4, 1.0, 12);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(kRegGateThresh, 6);
  bench.write_ok(kRegGateCtrl, 1);
  bench.write_ok(regs::kCommitIntvl, 8);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  bench.run(3);
  bench.expect(!(bench.read_ok(regs::kAdaptStatus) & regs::kAcqDone), "ACQ_DONE before a commit");

  const int acquire = words_for(bench, 4000);
  bench.run(acquire);
  bench.expect(bench.read_ok(regs::kAdaptStatus) & regs::kAcqDone, "ACQ_DONE not set");
  bench.expect(bench.read_ok(kRegActiveGated) == 0, "taps gated in acquisition");

  // Freeze for a while, then tracking
  bench.write_ok(regs::kAdaptCtrl, kAcquire | regs::kAdaptFreeze);
  uint32_t frozen = bench.read_ok(regs::kUpdateCount);
  bench.run(300);
  bench.expect(bench.read_ok(regs::kUpdateCount) == frozen, "updates while frozen");
  bench.write_ok(regs::kAdaptCtrl, kTrack);
  uint32_t before = bench.read_ok(regs::kUpdateCount);
  uint64_t from = bench.cycle();
  const int track = 64 * 8 * (bench.lanes >= 160 ? 3 : 8);
  bench.run(track);
  uint32_t after = bench.read_ok(regs::kUpdateCount);
  uint64_t span = bench.cycle() - from;
  bench.expect(after - before + 1 >= span / 64 && after - before <= span / 64 + 1,
               "%u tracking updates in %llu words", after - before,
               static_cast<unsigned long long>(span));

  SetRead active = read_set(bench, true);
  SetRead shadow = read_set(bench, false);
  bench.expect(!(active.gated & (1u << level.main_pos)), "main tap gated");
  for (int i = 0; i < kTaps; ++i)
    if ((active.gated >> i) & 1)
      bench.expect(active.coef[i] == 0, "gated tap %d reads %d in ACTIVE", i, active.coef[i]);
  bench.expect(active.gated != 0, "no tap gated in tracking at GATE_THRESH 6: %s",
               set_text(shadow).c_str());
  lq_result("adapt %s acquisition to tracking: gated 0x%04X, %s", config(bench), active.gated,
            set_text(active).c_str());
  bench.expect_exact(static_cast<uint64_t>(acquire + track) * 9 / 10, "acq_to_track");
  drain(bench);
}

// ----------------------------------------------------------------------------
// A commit on every update word
// ----------------------------------------------------------------------------
// COMMIT_INTVL 1 with a large h1 step and random starting h1 and thresholds,
// so the set of nearly every word differs from its neighbour's. The requests
// of the last two tokens meet RUN at 0 and are dropped.
LQ_TEST(adapt_commit_every_update, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 13);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(regs::kCommitIntvl, 1);
  bench.write_ok(regs::kStepAcq, regs::steps(5, 12, 9, 9));
  const int rounds = bench.lanes >= 160 ? 3 : 6;
  for (int round = 0; round < rounds; ++round) {
    bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
    if (bench.dfe) bench.write_shadow_h1(bench.random_int(-90 * kH1Scale, 90 * kH1Scale));
    bench.write_shadow_thr(1, bench.random_int(-40, 40));
    uint32_t commits = bench.read_ok(kRegCommitCount);
    uint32_t updates = bench.read_ok(regs::kUpdateCount);
    bench.write_ok(regs::kAdaptCtrl, kAcquire);
    bench.run(words_for(bench, 600));
    bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
    bench.run(12);
    uint32_t new_commits = bench.read_ok(kRegCommitCount) - commits;
    uint32_t new_updates = bench.read_ok(regs::kUpdateCount) - updates;
    bench.expect(new_commits + 2 == new_updates,
                 "round %d: %u commits for %u updates at interval 1", round, new_commits,
                 new_updates);
  }
  bench.expect_exact(static_cast<uint64_t>(rounds) * words_for(bench, 600) * 8 / 10,
                     "commit_every_update");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Loss of signal against an adaptation commit
// ----------------------------------------------------------------------------
// Windows of one word let a single quiet word raise los exactly five cycles
// later. A probe run finds the cycle R of an adaptation commit; the quiet
// word then sits at R - 5 + shift, so los rises in R + shift.
namespace {

struct LosRun {
  std::vector<uint64_t> commits;
  uint32_t count = 0;
  SetRead shadow;
  SetRead active;
  bool passed = true;
  std::string line;
  bool los_at_target = false;
};

// Three quiet words hold los for three cycles, so the shadow write and the
// request of one interval both see it when los rises in R - 1
LosRun los_commit_run(uint64_t quiet_cycle, uint64_t target, uint64_t stop) {
  LosRun result;
  LqBench local(2468);
  start(local);
  local.write_ok(kRegLosWindow, 1);
  local.write_ok(kRegLosOn, local.lanes / 4);
  local.write_ok(kRegLosOff, local.lanes / 2);
  local.write_ok(kRegLosLevel, 8);
  const channel_model::NoiseLevel& level = open_link(local, "b2b", 4, 1.0, 14);
  local.write_ok(regs::kPhaseCode, level.phase_code);
  local.write_ok(regs::kCommitIntvl, 5);
  local.write_ok(regs::kAdaptCtrl, kAcquire);
  local.edit = [&local, quiet_cycle](std::vector<int>& samples) {
    uint64_t now = local.harness.cycle();
    if (quiet_cycle && now >= quiet_cycle && now < quiet_cycle + 3)
      std::fill(samples.begin(), samples.end(), 0);
  };
  CommitWatch watch;
  watch.attach(local);
  auto observe = local.observer;
  local.observer = [&](const LqPortCycle& port) {
    observe(port);
    if (port.cycle == target) result.los_at_target = port.los;
  };
  local.run_until(stop);
  local.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  local.run(10);
  result.count = local.read_ok(kRegCommitCount);
  result.shadow = read_set(local, false);
  result.active = read_set(local, true);
  result.commits = watch.cycles;
  drain(local);
  local.expect_exact(200, "los_commit");
  result.passed = local.passed();
  std::vector<std::string> lines;
  local.summary(lines);
  result.line = lines.empty() ? "" : lines.front();
  return result;
}

bool same_set(const SetRead& a, const SetRead& b) {
  return std::memcmp(a.coef, b.coef, sizeof a.coef) == 0 && a.h1 == b.h1 &&
         std::memcmp(a.thr, b.thr, sizeof a.thr) == 0;
}

}  // namespace

LQ_TEST(adapt_los_commit, kBoth) {
  LosRun probe = los_commit_run(0, 0, 900);
  bench.expect(probe.passed, "probe run failed: %s", probe.line.c_str());
  uint64_t request = 0;
  for (uint64_t cycle : probe.commits)
    if (cycle > 600) {
      request = cycle;
      break;
    }
  bench.expect(request != 0, "no adaptation commit after cycle 600 in the probe");
  if (!request) return;

  // The commit survives los one cycle later, and is dropped by los in its own
  // cycle or earlier
  for (int shift = -1; shift <= 1; ++shift) {
    uint64_t target = request + shift;
    LosRun run = los_commit_run(target - 5, target, request + 2);
    bench.expect(run.passed, "shift %d: run failed: %s", shift, run.line.c_str());
    bench.expect(run.los_at_target, "shift %d: los not 1 in cycle %llu", shift,
                 static_cast<unsigned long long>(target));
    bool applied = std::find(run.commits.begin(), run.commits.end(), request) != run.commits.end();
    bench.expect(applied == (shift > 0), "shift %d: commit of cycle %llu %s", shift,
                 static_cast<unsigned long long>(request), applied ? "applied" : "dropped");
    if (shift == 0)
      bench.expect(!same_set(run.shadow, run.active),
                   "shadow written before the freeze equals the active set");
    else
      bench.expect(same_set(run.shadow, run.active), "shift %d: shadow differs from the active set",
                   shift);
  }
  lq_result("adapt %s los against the commit of cycle %llu: dropped at los in R and R - 1, "
            "applied at R + 1",
            config(bench), static_cast<unsigned long long>(request));
}

// ----------------------------------------------------------------------------
// Software set, commit and resume
// ----------------------------------------------------------------------------
// Each tap is moved 40 away from its adapted value. The next adaptation commit
// must lie within the largest change 16 tokens can make, so it neither
// returns to the adapted set nor to the cold start.
LQ_TEST(adapt_software_resume, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 15);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  bench.run(words_for(bench, 4000));
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.run(20);
  SetRead adapted = read_set(bench, false);

  SetRead written = adapted;
  for (int i = 0; i < kTaps; ++i)
    if (i != level.main_pos) written.coef[i] = saturate(adapted.coef[i] + (i % 2 ? 40 : -40), -256, 255);
  for (int j = 0; j < kThr; ++j) written.thr[j] = adapted.thr[j] + 24;
  written.h1 = bench.dfe ? adapted.h1 + 20 * kH1Scale : 0;
  for (int i = 0; i < kTaps; ++i) bench.write_shadow_coef(i, written.coef[i]);
  for (int j = 0; j < kThr; ++j) bench.write_shadow_thr(j, written.thr[j]);
  if (bench.dfe) bench.write_shadow_h1(written.h1);
  bench.commit();
  bench.run(10);

  // Largest change of 16 tokens, in parameter LSBs, from the acquisition steps
  const int step_c = regs::kStepAcqReset & 15, step_h = (regs::kStepAcqReset >> 4) & 15;
  const int step_t = (regs::kStepAcqReset >> 12) & 15;
  const int tokens = regs::kCommitIntvlReset;
  const int bound_c = (tokens * 10 * 64 << step_c) / 8192 + 1;
  const int bound_h = (tokens * 30 << step_h) / (1 << (kAccW - kH1W)) + 1;
  const int bound_t = (tokens << step_t) / 4096 + 1;

  uint32_t commits = bench.read_ok(kRegCommitCount);
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  int polls = 0;
  while (bench.read_ok(kRegCommitCount) == commits && polls++ < 200) bench.run(2);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.expect(polls < 200, "no adaptation commit after resuming");
  bench.run(10);
  SetRead next = read_set(bench, true);
  int worst_c = 0;
  for (int i = 0; i < kTaps; ++i) worst_c = std::max(worst_c, std::abs(next.coef[i] - written.coef[i]));
  int worst_t = 0;
  for (int j = 0; j < kThr; ++j) worst_t = std::max(worst_t, std::abs(next.thr[j] - written.thr[j]));
  bench.expect(worst_c <= bound_c, "tap moved %d from the written set (bound %d): %s", worst_c,
               bound_c, set_text(next).c_str());
  bench.expect(worst_t <= bound_t, "threshold moved %d from the written set (bound %d)", worst_t,
               bound_t);
  if (bench.dfe)
    bench.expect(std::abs(next.h1 - written.h1) <= bound_h, "h1 moved from %d to %d (bound %d)",
                 written.h1, next.h1, bound_h);
  lq_result("adapt %s software set: next commit within %d of the written taps (bound %d), "
            "thresholds within %d (bound %d)",
            config(bench), worst_c, bound_c, worst_t, bound_t);
  bench.expect_exact(static_cast<uint64_t>(words_for(bench, 4000)) * 9 / 10, "software_resume");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Gated tap released after a channel change
// ----------------------------------------------------------------------------
// Tracking on the back-to-back channel gates the far taps. The channel then
// changes to 3 km sampled 12 codes late, whose longer response and larger
// pre-cursors need them (h1 cannot take over a pre-cursor in lq_eq_dfe), and a
// release must bring at least one back above the gate threshold.
LQ_TEST(adapt_gate_release, kBoth | kNarrow | kEarly) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "b2b", 4, 1.0, 16);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(kRegGateThresh, 8);
  bench.write_ok(kRegGateCtrl, 1);
  bench.write_ok(regs::kCommitIntvl, 4);
  bench.write_ok(regs::kGatePeriod, 8);
  bench.write_ok(regs::kGateLength, 8);
  bench.write_ok(regs::kStepTrk, regs::steps(5, 3, 6, 6));
  bench.write_ok(regs::kAdaptCtrl, kAcquire);
  bench.run(4000);
  bench.write_ok(regs::kAdaptCtrl, kTrack);
  bench.run(64 * 4 * 6);
  int waits = 0;
  while (((bench.read_ok(regs::kAdaptStatus) & regs::kRelease) || !bench.read_ok(kRegActiveGated)) &&
         waits++ < 200)
    bench.run(64);
  SetRead before = read_set(bench, true);
  bench.expect(before.gated != 0, "no tap gated on b2b: %s", set_text(before).c_str());

  // The main position stays that of b2b, and the offset moves the fixed code
  // to 12 codes after the best phase of 3 km
  const channel_model::NoiseLevel* far = channel_model::find_noise_level(
      lq_noise_levels(), "3km", bench.dfe ? "lq_eq_dfe" : "lq_eq_ffe");
  const int code = level.phase_code;
  bench.use_channel("3km", 4, 1.0, 17);
  bench.link.phase_offset = far->phase_code + 12 - code;
  int releases = 0;
  bool released = false;
  uint32_t returned = 0;
  for (int poll = 0; poll < 400 && !returned; ++poll) {
    bench.run(100);
    bool release = bench.read_ok(regs::kAdaptStatus) & regs::kRelease;
    if (release && !released) ++releases;
    released = release;
    SetRead now = read_set(bench, true);
    for (int i = 0; i < kTaps; ++i)
      if (((before.gated >> i) & 1) && !((now.gated >> i) & 1) && std::abs(now.coef[i]) >= 8)
        returned |= 1u << i;
  }
  SetRead after = read_set(bench, true);
  bench.expect(releases > 0, "RELEASE never read 1");
  bench.expect(returned != 0, "no gated tap returned: before 0x%04X after 0x%04X, %s", before.gated,
               after.gated, set_text(after).c_str());
  lq_result("adapt %s gate release: gated 0x%04X on b2b, taps 0x%04X returned on 3 km after %d "
            "releases",
            config(bench), before.gated, returned, releases);
  bench.expect_exact(5000, "gate_release");
  drain(bench);
}
