// ============================================================================
// lq_tests_bringup.cpp : calibration, seed, bias and LOS write tests
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <memory>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

// Sub-ADC offsets of -4 to +4 LSB, each value at least once
constexpr int kOffsets[kSubAdc] = {-4, 3, -1, 2, 0, -3, 4, 1, -2, 0, 3, -4, 1, -1, 2, 4};

// Words that hold one block of 2^shift samples per sub-ADC, with a margin
// Words of a run after which CAL_AMPL holds an estimate
constexpr int kAmplWords = 1024;

int block_words(const LqBench& bench, int shift) {
  const int per_word = bench.lanes / kSubAdc;
  const int rest = bench.lanes % kSubAdc;
  const int samples = 1 << shift;
  const int words = samples * kSubAdc / bench.lanes + 1;
  return words + (rest || per_word == 0 ? 64 : 8);
}

void read_trims(LqBench& bench, int trims[kSubAdc]) {
  for (int r = 0; r < 4; ++r) {
    const uint32_t value = bench.read_ok(kRegTrim0 + 4 * r);
    for (int b = 0; b < 4; ++b) trims[4 * r + b] = sign_extend(value >> (8 * b), 7);
  }
}

std::string trim_text(const int trims[kSubAdc]) {
  std::string text;
  for (int k = 0; k < kSubAdc; ++k) text += (k ? " " : "") + std::to_string(trims[k]);
  return text;
}

// Polls STATUS until CAL_BUSY reads 0 or the limit passes
bool wait_calibration(LqBench& bench, uint64_t limit) {
  const uint64_t end = bench.cycle() + limit;
  while (bench.cycle() < end) {
    if (!(bench.read_ok(kRegStatus) & kStatusCalBusy)) return true;
    bench.run(30);
  }
  return false;
}

// Polls SEQ_STATE until the step is reached or the limit passes
bool wait_step(LqBench& bench, int step, uint64_t limit) {
  const uint64_t end = bench.cycle() + limit;
  while (bench.cycle() < end) {
    if (static_cast<int>(bench.read_ok(regs::kSeqState) & 7) == step) return true;
    bench.run(20);
  }
  return false;
}

// Verdict of a local bench, folded into the test
void fold(LqBench& bench, LqBench& local, const std::string& what) {
  std::vector<std::string> lines;
  local.summary(lines);
  bench.expect(local.passed(), "%s: %s", what.c_str(), lines.empty() ? "" : lines.front().c_str());
}

}  // namespace

// ============================================================================
// Bring-up with sub-ADC offsets
// ============================================================================
// The sequencer runs OFFSET to TRACK on the closed-loop channel with every
// sub-ADC off by -4 to +4 LSB. Two blocks of 2^12 samples make the trims move
// during OFFSET, in a run of at least 1,024 words so that CAL_AMPL is
// written, and a second run started in TRACK moves them again while
// adaptation and timing run. Every word and every read is compared. A block
// of 2^12 samples estimates a mean to about 0.6 LSB rms, so the trims are
// held to 2 LSB here; the bound of 1 LSB is for the reset CAL_SHIFT.
void bringup_offsets(LqBench& bench, const char* channel) {
  start(bench);
  const int shift = 12;
  bench.write_ok(kRegCalShift, shift);
  bench.write_ok(kRegCalWords, std::max(2 * block_words(bench, shift), kAmplWords));
  bench.write_ok(kRegIrqEnable, (1u << kIrqSeqDone) | (1u << kIrqCalDone));
  std::copy(kOffsets, kOffsets + kSubAdc, bench.offset);
  const channel_model::NoiseLevel& level = open_link(bench, channel, 4, 1.0, 61);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  bench.write_ok(kRegCmd, regs::kCmdSeqStart);

  // OFFSET: trims, CAL_AMPL and levels read while they move
  int reads = 0;
  while (static_cast<int>(bench.read_ok(regs::kSeqState) & 7) == regs::kOffset && reads < 1000) {
    bench.read_ok(kRegTrim0 + 4 * (reads % 4));
    bench.read_ok(kRegCalAmpl);
    bench.read_ok(regs::kLevel0 + 4 * (reads % 4));
    bench.run(20);
    ++reads;
  }
  int trims[kSubAdc];
  read_trims(bench, trims);
  int worst = 0;
  for (int k = 0; k < kSubAdc; ++k) worst = std::max(worst, std::abs(trims[k] - kOffsets[k]));
  bench.expect(worst <= 2, "%s: trims %s after OFFSET, offsets off by up to %d", channel,
               trim_text(trims).c_str(), worst);
  bench.expect(bench.read_ok(kRegCalAmpl) & kCalAmplValid, "%s: CAL_AMPL not valid after OFFSET",
               channel);

  bench.expect(wait_step(bench, regs::kTrack, 40000), "%s: TRACK never entered", channel);
  bench.run(words_for(bench, 2000));

  // A second run in TRACK after the offsets drift by one LSB
  for (int k = 0; k < kSubAdc; k += 3) bench.offset[k] += k % 2 ? 1 : -1;
  bench.write_ok(kRegCalWords, block_words(bench, shift));
  bench.write_ok(kRegCmd, kCmdCalStart);
  bench.expect(wait_calibration(bench, 20000), "%s: run in TRACK never ended", channel);
  read_trims(bench, trims);
  worst = 0;
  for (int k = 0; k < kSubAdc; ++k) worst = std::max(worst, std::abs(trims[k] - bench.offset[k]));
  bench.expect(worst <= 2, "%s: trims %s after the run in TRACK, off by up to %d", channel,
               trim_text(trims).c_str(), worst);
  bench.link.measure = true;
  bench.run(words_for(bench, 2000));
  const double ser = take_ser(bench);
  const int code = bench.harness.phase_code();
  bench.expect(ser < 2e-2, "%s: SER %.2e in TRACK", channel, ser);
  lq_result("bring-up offsets %s %s: trims %s, code %d (best %d), SER %.2e", config(bench),
            channel, trim_text(trims).c_str(), code, level.phase_code, ser);
  bench.expect_exact(static_cast<uint64_t>(3 * block_words(bench, shift)), channel);
  drain(bench);
}

LQ_TEST(bringup_offsets_b2b, kBoth | kEarly) { bringup_offsets(bench, "b2b"); }
LQ_TEST(bringup_offsets_2km, kBoth | kNarrow | kEarly) { bringup_offsets(bench, "2km"); }

// ============================================================================
// Calibration on PAM4 traffic at the reset CAL_SHIFT
// ============================================================================
// One block of 2^14 samples per sub-ADC on the full-swing channel at its best
// code. Without offsets every trim must stay 0; with -4 to +4 LSB every trim
// must end within 1 LSB of its offset.
void calibration_pam4(LqBench& bench, bool offsets, int runs) {
  for (int run = 0; run < runs; ++run) {
    const uint32_t seed = 700 + 13 * run;
    auto local = std::make_unique<LqBench>(seed);
    start(*local);
    for (int k = 0; k < kSubAdc; ++k) local->offset[k] = offsets ? kOffsets[(k + run) % kSubAdc] : 0;
    const channel_model::NoiseLevel& level = open_link(*local, "b2b", 4, 1.0, seed);
    local->write_ok(regs::kPhaseCode, level.phase_code);
    const int words = block_words(*local, kCalShiftReset);
    local->write_ok(kRegCalWords, words);
    local->run(40);
    local->write_ok(kRegCmd, kCmdCalStart);
    bench.expect(wait_calibration(*local, words + 2000), "seed %u: calibration never ended", seed);
    int trims[kSubAdc];
    read_trims(*local, trims);
    int worst = 0;
    for (int k = 0; k < kSubAdc; ++k) worst = std::max(worst, std::abs(trims[k] - local->offset[k]));
    bench.expect(offsets ? worst <= 1 : worst == 0, "seed %u: trims %s, off by up to %d", seed,
                 trim_text(trims).c_str(), worst);
    const uint32_t ampl = local->read_ok(kRegCalAmpl);
    lq_result("calibration pam4 %s seed %u, %d words: trims %s, CAL_AMPL %u", config(bench), seed,
              words, trim_text(trims).c_str(), ampl & kCalAmplMask);
    local->expect_exact(static_cast<uint64_t>(words), "calibration");
    drain(*local);
    fold(bench, *local, "seed " + std::to_string(seed));
  }
}

LQ_TEST(calibration_pam4_zero, kBoth | kEarly) { calibration_pam4(bench, false, 8); }
LQ_TEST(calibration_pam4_offsets, kBoth) { calibration_pam4(bench, true, 4); }

// ============================================================================
// LOS_ON and LOS_OFF written around a window end
// ============================================================================
// Windows of 8 words on continuous traffic. The write lands with the last
// word of window 4 on the port from 4 cycles before the access to 1 cycle
// after it. The window uses the new value when its last word is on the port
// in the access cycle - 2 or later, so los changes 5 cycles after that word,
// and one window later otherwise.
LQ_TEST(los_write_window_end, kBoth) {
  constexpr int kWindow = 8;
  for (int on = 0; on < 2; ++on) {
    for (int relative = -4; relative <= 1; ++relative) {
      LqBench local(800 + 10 * on + relative);
      start(local);
      local.write_ok(kRegLosWindow, kWindow);
      local.write_ok(kRegLosOn, 0);
      local.write_ok(kRegLosOff, on ? 1 : 0xFFFFFF);
      local.write_ok(kRegIrqEnable, (1u << kIrqLosSet) | (1u << kIrqLosClear));
      std::vector<uint8_t> los;
      const uint64_t first = local.cycle();
      local.observer = [&](const LqPortCycle& port) { los.push_back(port.los); };
      local.signal = LqSignal::kPam4;
      local.traffic = true;

      // Window 4 ends with word 31; los falls in window 0 for the LOS_ON case
      const uint64_t last = first + 4 * kWindow - 1;
      const uint64_t access = last - relative;
      local.run_until(access - 1);
      local.write_ok(on ? kRegLosOn : kRegLosOff, on ? 0xFFFFFF : 1);
      local.run_until(last + kWindow + 12);
      const bool applies = relative >= -2;
      const uint64_t change = last + 5 + (applies ? 0 : kWindow);
      const bool before = los[change - 1 - first];
      const bool after = los[change - first];
      const bool expected_before = !on;
      bench.expect(before == expected_before && after != expected_before,
                   "%s written with the window's last word at access %+d: los %d in cycle %llu "
                   "and %d after it",
                   on ? "LOS_ON" : "LOS_OFF", relative, before,
                   static_cast<unsigned long long>(change - 1), after);
      drain(local);
      fold(bench, local, std::string(on ? "LOS_ON" : "LOS_OFF") + " at " + std::to_string(relative));
    }
  }
}

// ============================================================================
// Amplitude and seed
// ============================================================================
// PAM4 words whose swing doubles after the first 1,024 words of the run. The
// amplitude is computed here from the raw stream, because the trims stay 0 at
// CAL_SHIFT 14, and the seed must follow the second value.
struct SeedRun {
  uint32_t ampl = 0;         // CAL_AMPL read after the run
  int expected_ampl = 0;     // from the stream
  int levels[kLevels] = {};  // LEVELs read after the seed cycle
  int level_at_seed = 0;     // LEVEL0 read in the seed cycle
  int shadow_t[kThr] = {};   // SHADOW_Tj after the first adaptation commit
  bool passed = true;
  std::vector<std::string> lines;
};

SeedRun seed_run(uint32_t seed, uint32_t adapt_ctrl, int words, bool shadow_write) {
  SeedRun result;
  LqBench local(seed);
  start(local);
  local.write_ok(kRegCalWords, words);
  local.write_ok(regs::kAdaptCtrl, adapt_ctrl);
  static const int kLevelsRaw[4] = {-12, -4, 4, 12};
  uint64_t word = 0;
  std::vector<uint64_t> magnitude;
  local.custom = [&](std::vector<int>& samples) {
    const int scale = word < kCalAmplWords ? 1 : 2;
    uint64_t sum = 0;
    for (int n = 0; n < local.lanes; ++n) {
      samples[n] = scale * kLevelsRaw[local.random_int(0, 3)] + local.random_int(-2, 2);
      if (n < kCalAmplLanes) sum += static_cast<uint64_t>(std::abs(samples[n]));
    }
    magnitude.push_back(sum);
    ++word;
  };

  // No words in the three cycles before the start, then continuous traffic
  local.run(6);
  local.write_ok(kRegCmd, kCmdCalStart);
  const uint64_t access = local.harness.last_access_cycle();
  local.traffic = true;
  const uint64_t last = access + static_cast<uint64_t>(words);
  const uint64_t seed_cycle = last + 5;
  if (shadow_write) {
    local.run_until(seed_cycle - 1);
    local.write_ok(kRegShadowT0, 77);
  } else {
    local.run_until(seed_cycle - 1);
    result.level_at_seed = read_signed(local, regs::kLevel0, 10);
  }
  local.traffic = false;
  local.run(10);
  result.ampl = local.read_ok(kRegCalAmpl);
  read_levels(local, result.levels);

  const int blocks = words / kCalAmplWords;
  if (blocks > 0) {
    uint64_t sum = 0;
    for (int w = (blocks - 1) * kCalAmplWords; w < blocks * kCalAmplWords; ++w) sum += magnitude[w];
    result.expected_ampl = static_cast<int>((sum + 2048) >> 12);
  }

  // Adaptation commits the seeded thresholds to the shadow set. Traffic stops
  // after the first commit, so the thresholds move by less than one LSB.
  local.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptLevel);
  local.traffic = true;
  for (int poll = 0; poll < 100 && local.read_ok(kRegCommitCount) == 0; ++poll) local.run(1);
  local.traffic = false;
  local.run(20);
  for (int j = 0; j < kThr; ++j) result.shadow_t[j] = read_signed(local, kRegShadowT0 + 4 * j, 10);
  drain(local);
  result.passed = local.passed();
  local.summary(result.lines);
  return result;
}

LQ_TEST(cal_ampl_seed, kBoth) {
  auto check_run = [&](const char* what, const SeedRun& run) {
    bench.expect(run.passed, "%s: %s", what, run.lines.empty() ? "" : run.lines.front().c_str());
  };
  const int words = 2 * kCalAmplWords;

  // Seed with the reset ADAPT_CTRL, from the second amplitude of the run
  SeedRun seeded = seed_run(901, regs::kAdaptCtrlReset, words, false);
  check_run("seed", seeded);
  const int a = seeded.expected_ampl;
  bench.expect(seeded.ampl == (static_cast<uint32_t>(a) | kCalAmplValid),
               "CAL_AMPL 0x%X, expected AMPL %d with VALID", seeded.ampl, a);
  const int expected[kLevels] = {sat10(-3 * a), sat10(-a), a, sat10(3 * a)};
  bench.expect(std::equal(expected, expected + kLevels, seeded.levels),
               "seeded LEVELs %d %d %d %d, expected %d %d %d %d", seeded.levels[0],
               seeded.levels[1], seeded.levels[2], seeded.levels[3], expected[0], expected[1],
               expected[2], expected[3]);
  bench.expect(seeded.level_at_seed == regs::kLevelInitReset[0],
               "LEVEL0 %d in the seed cycle, expected the cold %d", seeded.level_at_seed,
               regs::kLevelInitReset[0]);
  bench.expect(std::abs(seeded.shadow_t[0] - sat10(-2 * a)) <= 1 &&
                   std::abs(seeded.shadow_t[2] - sat10(2 * a)) <= 1,
               "committed thresholds %d %d %d, seeded %d 0 %d", seeded.shadow_t[0],
               seeded.shadow_t[1], seeded.shadow_t[2], sat10(-2 * a), sat10(2 * a));
  lq_result("seed %s: CAL_AMPL %d, LEVELs %d %d %d %d", config(bench), a, seeded.levels[0],
            seeded.levels[1], seeded.levels[2], seeded.levels[3]);

  // No seed: SEED at 0, run_a at 1, or a run of fewer than 1,024 words
  const struct {
    const char* name;
    uint32_t adapt_ctrl;
    int words;
  } cases[3] = {
      {"SEED 0", regs::kAdaptCtrlReset & ~regs::kAdaptSeed, words},
      {"run_a 1", regs::kAdaptCtrlReset | regs::kAdaptRun | regs::kAdaptFreeze, words},
      {"1,000 words", regs::kAdaptCtrlReset, 1000},
  };
  for (const auto& entry : cases) {
    SeedRun run = seed_run(902, entry.adapt_ctrl, entry.words, false);
    check_run(entry.name, run);
    bench.expect(std::equal(regs::kLevelInitReset, regs::kLevelInitReset + kLevels, run.levels),
                 "%s: LEVELs %d %d %d %d, expected the cold values", entry.name, run.levels[0],
                 run.levels[1], run.levels[2], run.levels[3]);
    const uint32_t ampl = entry.words < kCalAmplWords
                              ? 0u
                              : static_cast<uint32_t>(run.expected_ampl) | kCalAmplValid;
    bench.expect(run.ampl == ampl, "%s: CAL_AMPL 0x%X, expected 0x%X", entry.name, run.ampl, ampl);
  }

  // A SHADOW_T0 write in the seed cycle wins for its own accumulator only
  SeedRun written = seed_run(903, regs::kAdaptCtrlReset, words, true);
  check_run("SHADOW_T0 write in the seed cycle", written);
  const int b = written.expected_ampl;
  bench.expect(std::abs(written.shadow_t[0] - 77) <= 1 &&
                   std::abs(written.shadow_t[2] - sat10(2 * b)) <= 1 &&
                   written.levels[0] == sat10(-3 * b),
               "write in the seed cycle: thresholds %d %d %d, LEVEL0 %d, expected 77 0 %d and %d",
               written.shadow_t[0], written.shadow_t[1], written.shadow_t[2], written.levels[0],
               sat10(2 * b), sat10(-3 * b));
}

// ============================================================================
// Timing bias
// ============================================================================
namespace {

// Lock code of the last quarter of an acquisition with the given bias
int bias_lock(LqBench& bench, const char* channel, int bias, bool measure_ampl, uint32_t* ampl) {
  LqBench local(930);
  start(local);
  open_link(local, channel, 4, 1.0, 31);
  if (measure_ampl) {
    local.write_ok(kRegCalWords, kCalAmplWords);
    local.write_ok(kRegCmd, kCmdCalStart);
    wait_calibration(local, 4000);
  }
  if (ampl) *ampl = local.read_ok(kRegCalAmpl);
  local.write_ok(regs::kTimingBias, static_cast<uint32_t>(bias) & 0xFFF);
  local.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptLevel);
  local.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  local.run(regs::kSeqLenReset[1]);
  local.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);
  const int words = words_for(local, 8000);
  local.run(words * 3 / 4);
  int64_t sum = 0;
  for (int w = 0; w < words / 4; ++w) {
    local.run(1);
    sum += local.harness.phase_code();
  }
  local.expect_exact(static_cast<uint64_t>(words), channel);
  drain(local);
  fold(bench, local, std::string(channel) + " bias " + std::to_string(bias));
  return static_cast<int>((sum + words / 8) / (words / 4));
}

}  // namespace

// The lock code with a bias against the one without, on two channels. The
// checker compares the code of every cycle with the model, so the shift is
// the model's. A negative bias moves the code lower by B_e over a detector
// gain of 25 to 66 per code, and this one keeps the shift inside the pull-in
// range of the decisions.
LQ_TEST(timing_bias_lock, kBoth | kNarrow | kEarly) {
  const int bias = -150;
  for (const char* channel : {"b2b", "2km"}) {
    const bool scaled = std::string(channel) == "2km";
    uint32_t ampl = 0;
    const int plain = bias_lock(bench, channel, 0, scaled, nullptr);
    const int biased = bias_lock(bench, channel, bias, scaled, &ampl);
    const int effective = scaled && (ampl & kCalAmplValid)
                              ? LqTiming::scaled_bias(bias, ampl)
                              : bias;
    const int shift = biased - plain;
    bench.expect(shift < 0 && -shift >= -effective / 66 - 1 && -shift <= -effective / 25 + 1,
                 "%s: bias %d (B_e %d) moved the lock code from %d to %d", channel, bias,
                 effective, plain, biased);
    lq_result("timing bias %s %s: B %d, B_e %d, lock code %d without bias, %d with it", config(bench),
              channel, bias, effective, plain, biased);
  }
}

// A bias that puts the lock point beyond the low rail: the code must stop at
// 0 with RAIL_LOW and PHASE_RAIL, hold with HOLD, accept a code write while
// held, and come back from the rail once the bias is cleared
LQ_TEST(timing_bias_rail_hold, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "b2b", 4, 1.0, 32);
  const int words = words_for(bench, 4000);
  bench.link.phase_offset = level.phase_code - 16;
  bench.write_ok(regs::kPhaseCode, 16);
  bench.write_ok(kRegIrqEnable, 1u << regs::kIrqPhaseRail);
  bench.write_ok(regs::kTimingBias, 0x800);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptLevel);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.run(words);
  bench.expect(bench.harness.phase_code() == 0, "code %d with TIMING_BIAS -2048, not at the rail",
               bench.harness.phase_code());
  bench.expect(bench.read_ok(regs::kTimingStatus) == regs::kRailLow, "RAIL_LOW not set");
  bench.expect(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPhaseRail), "PHASE_RAIL not set");
  const int integral = read_signed(bench, regs::kTimingInteg, 32);

  // Held: the code stays where it was written
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun | regs::kTimingHold);
  bench.write_ok(regs::kPhaseCode, 40);
  bench.run(words / 4);
  bench.expect(bench.harness.phase_code() == 40, "code %d while held at 40",
               bench.harness.phase_code());

  // Bias cleared: from 4 codes below the lock point, inside the pull-in range
  bench.write_ok(regs::kTimingBias, 0);
  bench.write_ok(regs::kPhaseCode, 12);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.run(words);
  const int code = bench.harness.phase_code();
  bench.expect(std::abs(code - 16) <= 8, "code %d after the bias was cleared, lock point 16", code);
  lq_result("timing bias rail %s: integral %d at the rail, code %d after the bias was cleared",
            config(bench), integral, code);
  bench.expect_exact(static_cast<uint64_t>(words) * 2, "bias rail");
  drain(bench);
}

// ============================================================================
// h1 in the FFE step
// ============================================================================
// h1 adapts from the FFE step on, so SHADOW_H1 must move before DFE is
// entered, with UPDATE_COUNT rising
LQ_TEST(seq_h1_in_ffe, kDfe) {
  start(bench);
  open_link(bench, "2km", 4, 1.0, 41);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  bench.write_ok(kRegCmd, regs::kCmdSeqStart);
  bench.expect(wait_step(bench, regs::kFfe, 20000), "FFE step never entered");
  int moved = 0;
  uint32_t updates = bench.read_ok(regs::kUpdateCount);
  int reads = 0;
  int h1 = 0;
  while (static_cast<int>(bench.read_ok(regs::kSeqState) & 7) == regs::kFfe && reads < 200) {
    h1 = read_signed(bench, kRegShadowH1, kH1W);
    if (h1 != 0) ++moved;
    const uint32_t now = bench.read_ok(regs::kUpdateCount);
    bench.expect(now >= updates, "UPDATE_COUNT fell from %u to %u", updates, now);
    updates = now;
    bench.run(40);
    ++reads;
  }
  bench.expect(moved > 0, "SHADOW_H1 stayed 0 through %d reads in the FFE step", reads);
  lq_result("h1 in the FFE step %s: SHADOW_H1 %d after %d reads, %u updates", config(bench), h1,
            reads, updates);
  bench.expect_exact(1000, "h1 in FFE");
  drain(bench);
}
