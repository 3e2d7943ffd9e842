// ============================================================================
// lq_tests_control.cpp : registers, interrupts, resets and ingress tests
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <memory>

#include "lq_bench.h"
#include "lq_tb_regs.h"

using namespace lq;

// ============================================================================
// Register map
// ============================================================================
LQ_TEST(register_reset_values, kBoth) {
  start(bench);
  const uint32_t lanes = static_cast<uint32_t>(bench.lanes);
  struct Expected {
    uint32_t addr;
    uint32_t value;
  };
  std::vector<Expected> table = {
      {kRegId, kIdValue},
      {kRegConfig, (bench.dfe ? 1u : 0u) | (lanes << 8) | (1u << 16) | (1u << 24)},
      {kRegCtrl, 0},
      {kRegCmd, 0},
      {kRegIrqStatus, 0},
      {kRegIrqEnable, 0},
      {kRegStatus, kStatusLos},
      {kRegSatCount, 0},
      {kRegLosLevel, 8},
      {kRegLosWindow, 64},
      {kRegLosOn, lanes * 4},
      {kRegLosOff, lanes * 16},
      {kRegCalWords, static_cast<uint32_t>(kCalWordsReset)},
      {kRegCalShift, static_cast<uint32_t>(kCalShiftReset)},
      {kRegCalAmpl, 0},
      {kRegMainPos, static_cast<uint32_t>(kMainPosReset)},
      {kRegGateThresh, static_cast<uint32_t>(kGateThreshReset)},
      {kRegGateCtrl, kGateCtrlReset ? 1u : 0u},
      {kRegThreshInit0, static_cast<uint32_t>(kThreshInitReset[0])},
      {kRegThreshInit0 + 4, static_cast<uint32_t>(kThreshInitReset[1])},
      {kRegThreshInit0 + 8, static_cast<uint32_t>(kThreshInitReset[2])},
      {kRegActiveGated, 0},
      {kRegShadowGated, 0},
      {kRegCommitCount, 0},
  };
  for (int r = 0; r < 4; ++r) table.push_back({kRegTrim0 + 4u * r, 0});
  for (int i = 0; i < kTaps; ++i) {
    table.push_back({kRegShadowC0 + 4u * i, i == kMainPosReset ? 128u : 0u});
    table.push_back({kRegActiveC0 + 4u * i, i == kMainPosReset ? 128u : 0u});
  }
  for (int j = 0; j < kThr; ++j) {
    uint32_t value = static_cast<uint32_t>(kThreshInitReset[j]);
    table.push_back({kRegShadowT0 + 4u * j, value});
    table.push_back({kRegActiveT0 + 4u * j, value});
  }
  if (bench.dfe) {
    table.push_back({kRegShadowH1, 0});
    table.push_back({kRegActiveH1, 0});
  }

  // Adaptation, timing, monitor and sequencer
  const std::vector<Expected> control = {
      {regs::kAdaptCtrl, regs::kAdaptCtrlReset},
      {regs::kStepAcq, regs::kStepAcqReset},
      {regs::kStepTrk, regs::kStepTrkReset},
      {regs::kCommitIntvl, regs::kCommitIntvlReset},
      {regs::kGatePeriod, regs::kGatePeriodReset},
      {regs::kGateLength, regs::kGateLengthReset},
      {regs::kUpdateCount, 0},
      {regs::kAdaptStatus, 0},
      {regs::kTimingCtrl, 0},
      {regs::kTimingGain, regs::kTimingGainReset},
      {regs::kPhaseStep, regs::kPhaseStepReset},
      {regs::kPhaseCode, 64},
      {regs::kTimingStatus, 0},
      {regs::kTimingInteg, 0},
      {regs::kTimingBias, static_cast<uint32_t>(timing_bias_reset(bench.dfe))},
      {regs::kMonCtrl, 0},
      {regs::kMonWindow, regs::kMonWindowReset},
      {regs::kMonCount, 0},
      {regs::kPrbsCtrl, 0},
      {regs::kPrbsStatus, 0},
      {regs::kPrbsErrLo, 0},
      {regs::kPrbsErrHi, 0},
      {regs::kSeqCtrl, 0},
      {regs::kSeqState, 0},
      {regs::kSeqLenOffset, regs::kSeqLenReset[0]},
      {regs::kSeqLenTiming, regs::kSeqLenReset[1]},
      {regs::kSeqLenFfe, regs::kSeqLenReset[2]},
  };
  table.insert(table.end(), control.begin(), control.end());
  if (bench.dfe) table.push_back({regs::kSeqLenDfe, regs::kSeqLenReset[3]});
  for (int s = 0; s < 4; ++s) {
    uint32_t level = static_cast<uint32_t>(regs::kLevelInitReset[s]);
    table.push_back({regs::kLevelInit0 + 4u * s, level});
    table.push_back({regs::kLevel0 + 4u * s, level});
    table.push_back({regs::kErrPow0Lo + 8u * s, 0});
    table.push_back({regs::kErrPow0Lo + 8u * s + 4, 0});
    table.push_back({regs::kErrCnt0 + 4u * s, 0});
  }
  for (int b = 0; b < regs::kHistBins; ++b) table.push_back({regs::kHist0 + 4u * b, 0});

  for (const Expected& entry : table) {
    bool err = false;
    uint32_t value = bench.read(entry.addr, &err);
    bench.expect(!err && value == entry.value, "reset value of 0x%03X: expected 0x%08X seen 0x%08X%s",
                 entry.addr, entry.value, value, err ? " with pslverr" : "");
  }
}

// Access types: read back of writable fields, read-only and unmapped
// addresses answering PSLVERR without effect
LQ_TEST(register_access, kBoth) {
  start(bench);
  const std::vector<Field> fields = {
      {kRegIrqEnable,        0x7F,       0},
      {kRegLosLevel,         0x3F,       0},
      {kRegLosWindow,        0xFFFF,     0},
      {kRegLosOn,            0xFFFFFF,   0},
      {kRegLosOff,           0xFFFFFF,   0},
      {kRegCalWords,         0xFFFFFF,   0},
      {kRegGateThresh,       0xFF,       0},
      {kRegGateCtrl,         0x1,        0},
      {kRegThreshInit0,      0x3FF,      10},
      {kRegThreshInit0 + 4,  0x3FF,      10},
      {kRegThreshInit0 + 8,  0x3FF,      10},
      {kRegTrim0,            0x7F7F7F7F, 0},
      {kRegTrim0 + 12,       0x7F7F7F7F, 0},
      {kRegShadowC0 + 4 * 7, 0x1FF,      9},
      {kRegShadowT0 + 4,     0x3FF,      10},
  };
  for (const Field& field : fields) {
    for (int round = 0; round < 3; ++round) {
      uint32_t data = round == 0 ? 0xFFFFFFFFu : static_cast<uint32_t>(bench.rng());
      if (field.addr == kRegLosWindow && (data & 0xFFFF) == 0) data |= 1;
      bench.write_ok(field.addr, data);
      uint32_t expected = data & field.writable;
      if (field.width) expected = static_cast<uint32_t>(sign_extend(expected, field.width));
      uint32_t seen = bench.read_ok(field.addr);
      bench.expect(seen == expected, "0x%03X wrote 0x%08X expected 0x%08X seen 0x%08X",
                   field.addr, data, expected, seen);
    }
  }
  if (bench.dfe) {
    bench.write_ok(kRegShadowH1, 1u << (kH1W - 1));
    bench.expect(bench.read_ok(kRegShadowH1) == ~((1u << (kH1W - 1)) - 1), "SHADOW_H1 not sign-extended");
  }

  // Value rules
  bench.write_ok(kRegMainPos, 3);
  for (uint32_t bad : {0u, 5u, 6u, 7u})
    bench.expect(bench.write(kRegMainPos, bad), "MAIN_POS %u accepted", bad);
  bench.expect(bench.read_ok(kRegMainPos) == 3, "refused MAIN_POS write took effect");
  bench.write_ok(kRegLosWindow, 9);
  bench.expect(bench.write(kRegLosWindow, 0), "LOS_WINDOW 0 accepted");
  bench.expect(bench.read_ok(kRegLosWindow) == 9, "refused LOS_WINDOW write took effect");
  bench.write_ok(kRegCalShift, 14);
  bench.expect(bench.write(kRegCalShift, 15), "CAL_SHIFT 15 accepted");
  bench.expect(bench.read_ok(kRegCalShift) == 14, "refused CAL_SHIFT write took effect");
  bench.expect(bench.write(kRegCmd, 0x40), "CMD bit 6 accepted");
  bench.expect(bench.write(kRegCmd, 0x80000001u), "CMD bit 31 with COMMIT accepted");
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "refused CMD write committed");

  // Read-only registers keep their values
  const uint32_t read_only[] = {kRegId,          kRegConfig,         kRegStatus,
                                kRegSatCount,    kRegCalAmpl,        kRegActiveC0,
                                kRegActiveT0,    kRegActiveGated,    kRegShadowGated,
                                kRegCommitCount, regs::kLevel0,      regs::kUpdateCount,
                                regs::kAdaptStatus, regs::kTimingInteg, regs::kErrPow0Lo,
                                regs::kErrCnt0,  regs::kMonCount,    regs::kPrbsStatus,
                                regs::kPrbsErrHi, regs::kSeqState,   regs::kHist0};
  for (uint32_t addr : read_only) {
    uint32_t before = bench.read_ok(addr);
    bench.expect(bench.write(addr, ~before), "write to read-only 0x%03X accepted", addr);
    bench.expect(bench.read_ok(addr) == before, "write to read-only 0x%03X took effect", addr);
  }

  // Every word address: the model decides which are mapped
  int mapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    bool err = false;
    bench.read(addr, &err);
    if (!err) ++mapped;
    if (err && addr != kRegCmd) {
      bench.expect(bench.write(addr, 0), "write to unmapped 0x%03X accepted", addr);
    }
  }
  // Adaptation 16, timing 7, monitor 19, sequencer 5, histogram 64
  int expected_mapped = 4 + 3 + 4 + 8 + 15 + 3 + 6 + 15 + 3 + 3 + (bench.dfe ? 2 : 0) + 16 + 7 +
                        19 + 5 + 64 + (bench.dfe ? 1 : 0);
  bench.expect(mapped == expected_mapped, "%d mapped addresses, expected %d", mapped,
               expected_mapped);
  if (!bench.dfe) {
    bool err = false;
    bench.read(regs::kSeqLenDfe, &err);
    bench.expect(err, "SEQ_LEN_DFE readable in lq_eq_ffe");
  }
  if (!bench.dfe) {
    bool err = false;
    bench.read(kRegShadowH1, &err);
    bench.expect(err, "SHADOW_H1 readable in lq_eq_ffe");
    bench.read(kRegActiveH1, &err);
    bench.expect(err, "ACTIVE_H1 readable in lq_eq_ffe");
    bench.expect(bench.write(kRegShadowH1, 1), "SHADOW_H1 writable in lq_eq_ffe");
  }
}

// Datapath-owned writes are refused while the datapath is in reset
LQ_TEST(dp_reset_refusals, kBoth) {
  start(bench);
  bench.write_ok(kRegCtrl, 1);
  bench.run(2);
  bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "STATUS.DP_RESET is 0");
  bench.expect(bench.write(kRegTrim0, 1), "TRIM write accepted in reset");
  bench.expect(bench.write(kRegShadowC0, 1), "shadow write accepted in reset");
  for (uint32_t command : {kCmdCommit, kCmdSatClear, kCmdCalStart, kCmdGateClear})
    bench.expect(bench.write(kRegCmd, command), "CMD 0x%X accepted in reset", command);
  bench.write_ok(kRegMainPos, 4);
  bench.write_ok(kRegLosLevel, 12);
  bench.expect(bench.read_ok(kRegCtrl) == 1, "CTRL reads 0");
  bench.write_ok(kRegCtrl, 0);
  bench.run(4);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusDpReset), "STATUS.DP_RESET stuck");
  bench.expect(bench.read_ok(kRegActiveC0 + 16) == kUnity, "cold start ignored MAIN_POS 4");
  bench.expect(bench.read_ok(kRegLosLevel) == 12, "soft reset changed LOS_LEVEL");
}

// ============================================================================
// Interrupts
// ============================================================================
// Finds the first cycle the irq pin shows an event, then clears in the
// cycle before (the set must win) and in that cycle (the clear must win)
LQ_TEST(irq_set_against_clear, kBoth) {
  struct Run {
    uint64_t event_cycle = 0;
    uint64_t irq_cycle = 0;
    uint32_t status_after = 0;
    bool passed = true;
    std::vector<std::string> lines;
  };
  auto run_case = [&](int source, int64_t clear_offset, bool read_instead) {
    Run result;
    LqBench local(1234);
    local.hard_reset();
    local.read_ok(kRegId);
    int bit = source == 0 ? kIrqSat : kIrqLosClear;
    if (source == 1) {
      local.write_ok(kRegLosWindow, 1);
      local.write_ok(kRegLosOff, 1);
    }
    local.write_ok(kRegIrqEnable, 1u << bit);
    local.run(3);
    result.event_cycle = local.cycle();
    local.custom = [](std::vector<int>& samples) {
      std::fill(samples.begin(), samples.end(), 20);
      samples[0] = 63;
    };
    local.valid_cycles.insert(local.cycle());
    if (clear_offset < 0) {
      while (!local.harness.irq() && local.cycle() < result.event_cycle + 40) local.run(1);
      result.irq_cycle = local.harness.irq() ? local.cycle() - 1 : 0;
    } else {
      local.run_until(result.event_cycle + clear_offset - 1);
      if (read_instead) {
        result.status_after = local.read_ok(kRegIrqStatus);
      } else {
        local.write_ok(kRegIrqStatus, 1u << bit);
        local.run(12);
        result.status_after = local.read_ok(kRegIrqStatus);
      }
    }
    local.run(12);
    result.passed = local.passed();
    local.summary(result.lines);
    return result;
  };

  for (int source = 0; source < 2; ++source) {
    const char* name = source == 0 ? "SAT" : "LOS_CLEAR";
    int bit = source == 0 ? kIrqSat : kIrqLosClear;
    Run probe = run_case(source, -1, false);
    bench.expect(probe.passed, "%s probe run failed: %s", name,
                 probe.lines.empty() ? "" : probe.lines.front().c_str());
    bench.expect(probe.irq_cycle != 0, "%s: irq never rose", name);
    if (!probe.irq_cycle) continue;
    int64_t seen = static_cast<int64_t>(probe.irq_cycle - probe.event_cycle);
    lq_result("irq %s visible %lld cycles after the word on the port", name,
              static_cast<long long>(seen));

    Run early_read = run_case(source, seen - 1, true);
    bench.expect(!(early_read.status_after & (1u << bit)),
                 "%s: IRQ_STATUS set a cycle before the irq pin", name);
    Run same = run_case(source, seen - 1, false);
    bench.expect(same.status_after & (1u << bit),
                 "%s: clear in the set cycle won (stimulus: W1C access at word + %lld)", name,
                 static_cast<long long>(seen - 1));
    Run after = run_case(source, seen, false);
    bench.expect(!(after.status_after & (1u << bit)), "%s: clear after the set did not clear",
                 name);
  }
}

// ============================================================================
// Loss of signal
// ============================================================================
// Windows and counts computed here from the stream; the los port must
// change exactly five cycles after the last word of a deciding window
LQ_TEST(los_timing, kBoth) {
  start(bench);
  const int window = 6;
  const int level = 10;
  const uint32_t on = bench.lanes * window / 4;
  const uint32_t off = bench.lanes * window / 2;
  bench.write_ok(kRegLosWindow, window);
  bench.write_ok(kRegLosLevel, level);
  bench.write_ok(kRegLosOn, on);
  bench.write_ok(kRegLosOff, off);
  bench.write_ok(kRegIrqEnable, (1u << kIrqLosSet) | (1u << kIrqLosClear));
  bench.soft_reset();

  std::vector<uint64_t> word_cycles;
  std::vector<uint32_t> loud;
  bool loud_phase = false;
  bench.custom = [&](std::vector<int>& samples) {
    uint32_t count = 0;
    for (int& sample : samples) {
      sample = loud_phase ? bench.random_int(-30, 30) : bench.random_int(-11, 11);
      if (std::abs(sample) >= level) ++count;
    }
    word_cycles.push_back(bench.harness.cycle());
    loud.push_back(count);
  };
  std::vector<std::pair<uint64_t, bool>> edges;
  bool last_los = true;
  bench.harness.set_sink(nullptr);
  bench.traffic = true;
  bench.valid_ratio = 0.6;
  int set_irqs = 0;
  int clear_irqs = 0;
  for (int phase = 0; phase < 6; ++phase) {
    loud_phase = phase % 2 == 0;
    for (int i = 0; i < 160; ++i) {
      bench.run(1);
      if (bench.harness.los() != last_los) {
        last_los = bench.harness.los();
        edges.push_back({bench.cycle() - 1, last_los});
      }
    }
    uint32_t status = bench.read_ok(kRegIrqStatus);
    if (status & (1u << kIrqLosSet)) ++set_irqs;
    if (status & (1u << kIrqLosClear)) ++clear_irqs;
    bench.expect(bench.harness.irq() == ((status & 3) != 0), "irq pin disagrees with status");
    bench.write_ok(kRegIrqStatus, 3);
  }
  drain(bench);

  // Expected edges from the stream
  std::vector<std::pair<uint64_t, bool>> expected;
  bool los = true;
  uint32_t count = 0;
  for (size_t w = 0; w < loud.size(); ++w) {
    count += loud[w];
    if ((w + 1) % window) continue;
    if (los && count >= off) {
      los = false;
      expected.push_back({word_cycles[w] + 5, false});
    } else if (!los && count < on) {
      los = true;
      expected.push_back({word_cycles[w] + 5, true});
    }
    count = 0;
  }
  while (!expected.empty() && expected.back().first >= bench.cycle()) expected.pop_back();
  bench.expect(edges == expected, "los edges: %zu seen, %zu expected, first differing at %llu",
               edges.size(), expected.size(),
               static_cast<unsigned long long>([&] {
                 for (size_t i = 0; i < std::min(edges.size(), expected.size()); ++i)
                   if (edges[i] != expected[i]) return expected[i].first;
                 return uint64_t{0};
               }()));
  bench.expect(expected.size() >= 4, "only %zu los edges in the run", expected.size());
  bench.expect(set_irqs >= 2 && clear_irqs >= 3, "LOS interrupts: %d set, %d clear", set_irqs,
               clear_irqs);
}

// ============================================================================
// Offset calibration
// ============================================================================
LQ_TEST(calibration, kBoth) {
  start(bench);
  const int words = bench.lanes >= 160 ? 1000 : 6000;
  bench.write_ok(kRegCalWords, words);
  bench.write_ok(kRegCalShift, 7);
  bench.write_ok(kRegIrqEnable, 1u << kIrqCalDone);
  for (int k = 0; k < kSubAdc; ++k) bench.offset[k] = bench.random_int(-12, 12);
  bench.custom = [&](std::vector<int>& samples) {
    for (int& sample : samples) sample = bench.random_int(-8, 8);
  };
  bench.traffic = true;
  bench.run(10);
  bench.write_ok(kRegCmd, kCmdCalStart);
  bench.run(20);
  bench.expect(bench.read_ok(kRegStatus) & kStatusCalBusy, "STATUS.CAL_BUSY is 0 after start");
  bench.expect(bench.write(kRegTrim0, 0), "TRIM write accepted while calibrating");
  bench.expect(bench.write(kRegCmd, kCmdCalStart), "CAL_START accepted while calibrating");

  int polls = 0;
  while ((bench.read_ok(kRegStatus) & kStatusCalBusy) && polls < words / 20 + 100) {
    bench.run(40);
    ++polls;
  }
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusCalBusy), "calibration never finished");
  bench.run(12);
  bench.expect(bench.read_ok(kRegIrqStatus) & (1u << kIrqCalDone), "IRQ CAL_DONE not set");

  int trims[kSubAdc];
  int worst = 0;
  for (int r = 0; r < 4; ++r) {
    uint32_t value = bench.read_ok(kRegTrim0 + 4 * r);
    for (int b = 0; b < 4; ++b) {
      int k = 4 * r + b;
      trims[k] = sign_extend(value >> (8 * b), 7);
      worst = std::max(worst, std::abs(trims[k] - bench.offset[k]));
    }
  }
  int model_worst = 0;
  for (int k = 0; k < kSubAdc; ++k)
    model_worst = std::max(model_worst, std::abs(bench.model.datapath().trim(k) - bench.offset[k]));
  bench.expect(worst <= 1, "trim off the injected offset by %d (model run: %d)", worst,
               model_worst);
  lq_result("calibration %s%d worst trim error %d LSB over 16 sub-ADCs",
            bench.dfe ? "dfe" : "ffe", bench.lanes, worst);

  // Every word of the run was compared, with the trims moving
  bench.expect_exact(static_cast<uint64_t>(words), "calibration");
  bench.write_ok(kRegTrim0 + 4, 0);
  bench.run(200);

  // Soft reset in the middle of a second run stops it and clears the trims
  bench.write_ok(kRegIrqStatus, 1u << kIrqCalDone);
  bench.write_ok(kRegCmd, kCmdCalStart);
  bench.run(words / 4);
  bench.soft_reset();
  bench.run(20);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusCalBusy), "CAL_BUSY survived a soft reset");
  for (int r = 0; r < 4; ++r)
    bench.expect(bench.read_ok(kRegTrim0 + 4 * r) == 0, "TRIM%d not cleared by soft reset", r);
  bench.write_ok(kRegCmd, kCmdCalStart);
  bench.run(100);
  drain(bench);
}

// A zero sample has sign 0, so an all-zero stream never moves a trim. A
// low CAL_SHIFT makes any bias in the sign step a trim within a few words.
LQ_TEST(calibration_zero_samples, kBoth) {
  start(bench);
  bench.write_ok(kRegCalWords, 400);
  bench.write_ok(kRegCalShift, 1);
  for (int k = 0; k < kSubAdc; ++k) bench.offset[k] = 0;
  bench.custom = [&](std::vector<int>& samples) {
    for (int& sample : samples) sample = 0;
  };
  bench.traffic = true;
  bench.run(10);
  bench.write_ok(kRegCmd, kCmdCalStart);

  int moved = 0;
  for (int poll = 0; poll < 60; ++poll) {
    bench.run(5);
    for (int r = 0; r < 4; ++r)
      if (bench.read_ok(kRegTrim0 + 4 * r) != 0) ++moved;
  }
  bench.expect(moved == 0, "a trim moved %d times on an all-zero stream", moved);
  drain(bench);
}

// ============================================================================
// Resets
// ============================================================================
// Hard reset under traffic; an access started during reset waits on pready
// and completes in the first cycle after the synchronized release
LQ_TEST(hard_reset_traffic, kBoth) {
  start(bench);
  bench.random_set(2);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  for (int round = 0; round < 2; ++round) {
    bench.run(100);
    const int low = 4;
    uint64_t asserted = bench.cycle();
    bench.harness.hold_reset(low);
    bool err = false;
    uint64_t expected_access = asserted + low + 2;
    if (round == 0) {
      uint32_t id = bench.read(kRegId, &err);
      bench.expect(!err && id == kIdValue, "read waiting on pready returned 0x%08X", id);
    } else {
      err = bench.write(kRegTrim0, 0x03FD0102);
      bench.expect(!err, "TRIM write in the first cycle after reset refused");
    }
    bench.expect(bench.harness.last_access_cycle() == expected_access,
                 "round %d: access completed in cycle %llu, expected %llu", round,
                 static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(expected_access));
    bench.run(100);
    bench.random_set(2);
  }

  // A commit still waiting for its word is dropped by the reset
  bench.run(12);
  bench.traffic = false;
  bench.run(12);
  bench.write_shadow_coef(0, 33);
  bench.commit();
  bench.harness.hold_reset(2);
  bench.read_ok(kRegId);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusPending), "pending commit survived reset");
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "COMMIT_COUNT not 0 after reset");
  bench.expect(bench.read_ok(kRegShadowC0) == 0, "shadow C0 not cold after reset");
  drain(bench);
}

// Soft reset under traffic; accesses in the last cycle of reset and in the
// first cycle after it
LQ_TEST(soft_reset_traffic, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  for (int round = 0; round < 4; ++round) {
    bench.random_set(2);
    bench.run(80);
    bench.write_ok(kRegCtrl, 1);
    bench.run(bench.random_int(1, 10));
    bench.write_ok(kRegCtrl, 0);
    uint64_t written = bench.harness.last_access_cycle();
    uint64_t release = written + 3;
    bool last_cycle = round % 2 == 0;
    bench.run_until((last_cycle ? release - 1 : release) - 1);
    if (round < 2) {
      bool err = bench.write(kRegTrim0, 0x01020304);
      bench.expect(err == last_cycle, "TRIM write %s reset end %s", last_cycle ? "before" : "at",
                   err ? "refused" : "accepted");
    } else {
      uint32_t status = bench.read_ok(kRegStatus);
      bench.expect(((status & kStatusDpReset) != 0) == last_cycle,
                   "STATUS.DP_RESET %u in cycle %s the release", (status >> 2) & 1,
                   last_cycle ? "before" : "of");
    }
    bench.run(80);
  }
  drain(bench);
}

// ============================================================================
// Random register traffic
// ============================================================================
// Random accesses from software while words flow; the checker compares every
// response, every decision and every status pin with the model
LQ_TEST(apb_random, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.valid_ratio = 0.6;
  const uint32_t readable[] = {kRegStatus,      kRegIrqStatus,  kRegIrqEnable,  kRegSatCount,
                               kRegActiveC0,    kRegActiveT0,   kRegShadowC0,   kRegShadowT0,
                               kRegActiveGated, kRegShadowGated, kRegCommitCount, kRegMainPos,
                               kRegTrim0,       kRegCtrl,       kRegCmd,        kRegGateThresh};
  const int operations = bench.lanes >= 160 ? 1500 : 3000;
  for (int op = 0; op < operations; ++op) {
    int pick = bench.random_int(0, 99);
    if (pick < 25) {
      uint32_t addr = readable[bench.random_int(0, 15)];
      if (addr == kRegActiveC0 || addr == kRegShadowC0) addr += 4 * bench.random_int(0, 14);
      if (addr == kRegActiveT0 || addr == kRegShadowT0) addr += 4 * bench.random_int(0, 2);
      bench.read(addr);
    } else if (pick < 45) {
      int target = bench.random_int(0, bench.dfe ? 18 : 17);
      if (target < 15)
        bench.write(kRegShadowC0 + 4 * target, bench.random_int(-256, 255) & 0x1FF);
      else if (target < 18)
        bench.write(kRegShadowT0 + 4 * (target - 15), bench.rng() & 0x3FF);
      else
        bench.write(kRegShadowH1, bench.random_int(-100 * kH1Scale, 100 * kH1Scale) & ((1u << kH1W) - 1));
    } else if (pick < 58) {
      bench.write(kRegCmd, kCmdCommit);
    } else if (pick < 63) {
      bench.write(kRegGateCtrl, bench.random_int(0, 1));
      bench.write(kRegGateThresh, bench.random_int(0, 40));
    } else if (pick < 66) {
      if (!bench.model.commit_pending()) bench.write(kRegCmd, kCmdGateClear);
    } else if (pick < 70) {
      bench.write(kRegCmd, kCmdSatClear);
    } else if (pick < 76) {
      bench.write(kRegIrqEnable, bench.rng());
      bench.write(kRegIrqStatus, bench.rng());
    } else if (pick < 80) {
      bench.write(kRegThreshInit0 + 4 * bench.random_int(0, 2), bench.rng());
      bench.write(kRegMainPos, bench.random_int(0, 7));
    } else if (pick < 82) {
      bench.write(kRegCtrl, 1);
      bench.run(bench.random_int(0, 6));
      bench.write(kRegCtrl, 0);
    } else if (pick < 86) {
      uint32_t addr = static_cast<uint32_t>(bench.random_int(0x070, 0x0FC)) & ~3u;
      if (bench.random_int(0, 1))
        bench.write(addr, bench.rng());
      else
        bench.read(addr);
    } else if (pick < 90) {
      bench.signal = static_cast<LqSignal>(bench.random_int(0, 3));
      bench.valid_ratio = bench.random_int(1, 10) / 10.0;
    } else {
      bench.run(bench.random_int(1, 20));
    }
  }
  drain(bench);
}

// Random initial state on several seeds with a one-cycle reset
LQ_TEST(random_init, kBoth) {
  for (uint32_t seed : {101u, 202u, 303u}) {
    auto local = std::make_unique<LqBench>(seed);
    local->hard_reset(1);
    local->read_ok(kRegStatus);
    local->random_set(2);
    local->signal = LqSignal::kRandom;
    local->traffic = true;
    local->valid_ratio = 0.8;
    local->run(300);
    drain(*local);
    std::vector<std::string> lines;
    local->summary(lines);
    bench.expect(local->passed(), "seed %u: %s", seed, lines.empty() ? "" : lines.front().c_str());
  }
}

// LOS_WINDOW lowered below the count of the running window ends it at the
// next word, because the count is compared with the register every word
LQ_TEST(los_window_change, kBoth) {
  start(bench);
  bench.write_ok(kRegLosWindow, 64);
  bench.soft_reset();
  bench.signal = LqSignal::kPam4;
  bench.traffic = false;
  for (int word = 0; word < 30; ++word) bench.valid_cycles.insert(bench.cycle() + word);
  bench.run(40);
  bench.write_ok(kRegLosWindow, 10);
  bench.write_ok(kRegLosOff, 1);
  bench.valid_cycles.insert(bench.cycle());
  bench.run(20);
  bench.expect(!bench.harness.los(), "los still 1 after the shortened window ended");
  drain(bench);
}
