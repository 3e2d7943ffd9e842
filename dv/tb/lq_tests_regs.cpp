// ============================================================================
// lq_tests_regs.cpp : control register and interrupt tests
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <memory>

#include "lq_bench.h"
#include "lq_tb_regs.h"

using namespace lq;

// ============================================================================
// Access types
// ============================================================================
// Read-back masks of every new read-write register, read-only registers,
// value rules and the registers of one variant only
LQ_TEST(control_register_access, kBoth) {
  start(bench);
  std::vector<Field> fields = {
      {regs::kAdaptCtrl,     0xF6,     0},
      {regs::kStepAcq,       0xFFFF,   0},
      {regs::kStepTrk,       0xFFFF,   0},
      {regs::kCommitIntvl,   0xFFFF,   0},
      {regs::kGatePeriod,    0xFFFF,   0},
      {regs::kGateLength,    0xFFFF,   0},
      {regs::kTimingCtrl,    0x2,      0},
      {regs::kTimingGain,    0xFFFF,   0},
      {regs::kPhaseStep,     0xF,      0},
      {regs::kPhaseCode,     0x7F,     0},
      {regs::kTimingBias,    0xFFF,    12},
      {regs::kMonCtrl,       0x1,      0},
      {regs::kMonWindow,     0xFFFFF,  0},
      {regs::kPrbsCtrl,      0x1,      0},
      {regs::kSeqCtrl,       0x2,      0},
      {regs::kSeqLenOffset,  0xFFFFFF, 0},
      {regs::kSeqLenTiming,  0xFFFFFF, 0},
      {regs::kSeqLenFfe,     0xFFFFFF, 0},
  };
  for (int s = 0; s < 4; ++s) fields.push_back({regs::kLevelInit0 + 4u * s, 0x3FF, 10});
  if (bench.dfe) fields.push_back({regs::kSeqLenDfe, 0xFFFFFF, 0});

  // RUN bits are left at 0 here, so no unit starts and PHASE_CODE stays writable
  for (const Field& field : fields) {
    for (int round = 0; round < 3; ++round) {
      uint32_t data = round == 0 ? 0xFFFFFFFFu : static_cast<uint32_t>(bench.rng());
      data &= field.addr == regs::kAdaptCtrl || field.addr == regs::kTimingCtrl ||
                      field.addr == regs::kSeqCtrl
                  ? ~1u
                  : ~0u;
      if (field.addr == regs::kMonWindow && (data & 0xFFFFF) == 0) data |= 1;
      bench.write_ok(field.addr, data);
      uint32_t expected = data & field.writable;
      if (field.width) expected = static_cast<uint32_t>(sign_extend(expected, field.width));
      uint32_t seen = bench.read_ok(field.addr);
      bench.expect(seen == expected, "0x%03X wrote 0x%08X expected 0x%08X seen 0x%08X",
                   field.addr, data, expected, seen);
    }
  }

  // Value rules
  bench.write_ok(regs::kMonWindow, 77);
  bench.expect(bench.write(regs::kMonWindow, 0), "MON_WINDOW 0 accepted");
  bench.expect(bench.write(regs::kMonWindow, 0x00100000), "MON_WINDOW with [19:0] at 0 accepted");
  bench.expect(bench.read_ok(regs::kMonWindow) == 77, "refused MON_WINDOW write took effect");
  bench.write_ok(regs::kMonWindow, 0xFFF00001);
  bench.expect(bench.read_ok(regs::kMonWindow) == 1, "MON_WINDOW reserved bits kept");

  // Read-only registers answer pslverr and keep their values
  std::vector<uint32_t> read_only = {regs::kUpdateCount, regs::kAdaptStatus, regs::kTimingInteg,
                                     regs::kMonCount,    regs::kPrbsStatus,  regs::kPrbsErrHi,
                                     regs::kSeqState};
  for (int s = 0; s < 4; ++s) {
    read_only.push_back(regs::kLevel0 + 4u * s);
    read_only.push_back(regs::kErrPow0Lo + 8u * s);
    read_only.push_back(regs::kErrPow0Lo + 8u * s + 4);
    read_only.push_back(regs::kErrCnt0 + 4u * s);
  }
  for (int b = 0; b < regs::kHistBins; b += 9) read_only.push_back(regs::kHist0 + 4u * b);
  read_only.push_back(regs::kHist0 + 4u * (regs::kHistBins - 1));
  read_only.push_back(regs::kPrbsErrLo);
  for (uint32_t addr : read_only) {
    uint32_t before = bench.read_ok(addr);
    bench.expect(bench.write(addr, ~before), "write to read-only 0x%03X accepted", addr);
    bench.expect(bench.read_ok(addr) == before, "write to read-only 0x%03X took effect", addr);
  }

  // Unmapped words inside the new blocks
  for (uint32_t addr : {0x240u, 0x27Cu, 0x29Cu, 0x2FCu, 0x350u, 0x37Cu, 0x398u, 0x3FCu, 0x500u}) {
    bool err = false;
    bench.read(addr, &err);
    bench.expect(err, "unmapped 0x%03X read without pslverr", addr);
    bench.expect(bench.write(addr, 0x5A5A5A5A), "write to unmapped 0x%03X accepted", addr);
  }
  if (!bench.dfe) {
    bool err = false;
    bench.read(regs::kSeqLenDfe, &err);
    bench.expect(err, "SEQ_LEN_DFE readable in lq_eq_ffe");
    bench.expect(bench.write(regs::kSeqLenDfe, 5), "SEQ_LEN_DFE writable in lq_eq_ffe");
  }

  // CMD: bits 0 to 5 only, and SEQ_START needs SEQ_CTRL.EN
  bench.expect(bench.write(kRegCmd, 0x40), "CMD bit 6 accepted");
  bench.expect(bench.write(kRegCmd, regs::kCmdPrbsClear | 0x100), "CMD bit 8 with PRBS_CLEAR accepted");
  bench.write_ok(kRegCmd, regs::kCmdPrbsClear);
  bench.expect(bench.write(kRegCmd, regs::kCmdSeqStart), "SEQ_START accepted with SEQ_CTRL.EN 0");
  bench.expect(bench.write(kRegCmd, regs::kCmdSeqStart | kCmdCalStart),
               "SEQ_START with CAL_START accepted with SEQ_CTRL.EN 0");
  bench.run(4);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusCalBusy),
               "refused CMD write started calibration");
  bench.expect((bench.read_ok(regs::kSeqState) & 7) == regs::kIdle, "refused SEQ_START left IDLE");
}

// Datapath reset: datapath-state registers read 0, PHASE_CODE reads 64, and
// the new datapath-owned writes and commands are refused
LQ_TEST(control_dp_reset, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.write_ok(kRegLosWindow, 4);
  bench.write_ok(kRegLosOff, 1);
  bench.write_ok(regs::kMonWindow, 3);
  bench.write_ok(regs::kMonCtrl, 1);
  bench.write_ok(regs::kPrbsCtrl, 1);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.run(300);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  bench.write_ok(kRegCmd, regs::kCmdSeqStart);
  bench.run(50);

  bench.write_ok(kRegCtrl, 1);
  bench.run(3);
  const std::vector<uint32_t> zero = {
      kRegSatCount,        kRegCommitCount,     regs::kUpdateCount, regs::kAdaptStatus,
      regs::kTimingStatus, regs::kTimingInteg,  regs::kErrPow0Lo,   regs::kErrPow0Lo + 4,
      regs::kErrCnt0 + 8,  regs::kMonCount,     regs::kPrbsStatus,  regs::kPrbsErrLo,
      regs::kPrbsErrHi,    regs::kSeqState,     regs::kHist0 + 128, regs::kLevel0,
      regs::kLevel0 + 12,  kRegTrim0};
  for (uint32_t addr : zero) {
    uint32_t value = bench.read_ok(addr);
    bench.expect(value == 0, "0x%03X reads 0x%08X in the datapath reset", addr, value);
  }
  bench.expect(bench.read_ok(regs::kPhaseCode) == 64, "PHASE_CODE not 64 in the datapath reset");
  bench.expect(bench.harness.phase_code() == 64, "phase_code port not 64 in the datapath reset");

  // Refused writes; run bits are cleared first so that only the reset refuses
  bench.write_ok(regs::kTimingCtrl, 0);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.expect(bench.write(regs::kPhaseCode, 10), "PHASE_CODE write accepted in reset");
  bench.expect(bench.write(regs::kTimingStatus, 3), "TIMING_STATUS write accepted in reset");
  for (uint32_t command : {regs::kCmdPrbsClear, regs::kCmdSeqStart})
    bench.expect(bench.write(kRegCmd, command), "CMD 0x%X accepted in reset", command);

  // The register file stays writable
  bench.write_ok(regs::kStepAcq, 0x1234);
  bench.write_ok(regs::kLevelInit0 + 4, static_cast<uint32_t>(-100) & 0x3FF);
  bench.write_ok(regs::kSeqCtrl, 0);
  bench.write_ok(kRegCtrl, 0);
  bench.run(4);
  bench.expect(bench.read_ok(regs::kStepAcq) == 0x1234, "soft reset changed STEP_ACQ");
  bench.expect(bench.read_ok(regs::kLevel0 + 4) == static_cast<uint32_t>(-100),
               "LEVEL1 not loaded from LEVEL_INIT1 at the cold start");
  bench.expect(bench.read_ok(regs::kPhaseCode) == 64, "PHASE_CODE not 64 after the reset");
  bench.write_ok(regs::kPhaseCode, 99);
  bench.expect(bench.read_ok(regs::kPhaseCode) == 99, "PHASE_CODE write lost");
  bench.run(4);
  bench.expect(bench.harness.phase_code() == 99, "phase_code port does not follow the write");
  drain(bench);
}

// Shadow writes and commits are refused while adaptation runs, even halted;
// GATE_CLEAR is accepted. PHASE_CODE is refused while timing runs unheld.
LQ_TEST(control_run_refusals, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptFreeze | regs::kAdaptGroups);
  bench.run(3);
  bench.expect(bench.read_ok(kRegStatus) & regs::kStatusAdaptRun, "STATUS.ADAPT_RUN is 0");
  bench.expect(bench.write(kRegShadowC0 + 4, 7), "shadow write accepted while adaptation runs");
  bench.expect(bench.write(kRegShadowT0, 7), "threshold write accepted while adaptation runs");
  if (bench.dfe)
    bench.expect(bench.write(kRegShadowH1, 7), "h1 write accepted while adaptation runs");
  bench.expect(bench.write(kRegCmd, kCmdCommit), "commit accepted while adaptation runs");
  bench.expect(bench.write(kRegCmd, kCmdCommit | kCmdSatClear),
               "commit with SAT_CLEAR accepted while adaptation runs");
  bench.write_ok(kRegCmd, kCmdGateClear);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.run(2);
  bench.expect(!(bench.read_ok(kRegStatus) & regs::kStatusAdaptRun), "STATUS.ADAPT_RUN stuck");
  bench.write_ok(kRegShadowC0 + 4, 7);

  // Timing run, hold and code writes
  bench.write_ok(regs::kPhaseCode, 70);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.run(2);
  bench.expect(bench.read_ok(kRegStatus) & regs::kStatusTimingRun, "STATUS.TIMING_RUN is 0");
  bench.expect(bench.write(regs::kPhaseCode, 20), "PHASE_CODE write accepted while timing runs");
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun | regs::kTimingHold);
  bench.write_ok(regs::kPhaseCode, 20);
  bench.run(20);
  bench.expect(bench.read_ok(regs::kPhaseCode) == 20, "held code moved after a write");
  bench.write_ok(regs::kTimingCtrl, 0);
  bench.write_ok(regs::kPhaseCode, 30);

  // The sequencer supplies run_a and run_t; in IDLE both are 0
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);
  bench.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  bench.write_ok(regs::kSeqCtrl, regs::kSeqEn);
  bench.run(2);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(!(status & (regs::kStatusAdaptRun | regs::kStatusTimingRun)),
               "run bits set with the sequencer in IDLE (STATUS 0x%X)", status);
  bench.write_ok(kRegShadowC0 + 4, 9);
  bench.write_ok(regs::kPhaseCode, 40);
  bench.write_ok(regs::kSeqCtrl, 0);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptGroups);
  bench.write_ok(regs::kTimingCtrl, 0);

  // A write with several commands, one refused, changes nothing
  bench.traffic = false;
  bench.run(bench.model.latency() + 2);
  bench.write_ok(kRegShadowC0 + 8, 60);
  bench.commit();
  bench.run(4);
  bench.expect(bench.write(kRegCmd, kCmdCommit | regs::kCmdPrbsClear),
               "COMMIT with PRBS_CLEAR accepted while pending");
  bench.traffic = true;
  drain(bench);
}

// ============================================================================
// Interrupts
// ============================================================================
namespace {

// One run of an interrupt scenario. With clear_cycle set, IRQ_STATUS is
// written 1 at that access cycle and read back afterwards.
struct IrqRun {
  uint64_t irq_cycle = 0;
  uint32_t status_after = 0;
  bool passed = true;
  std::vector<std::string> lines;
};

using Scenario = std::function<void(LqBench&)>;

IrqRun irq_run(const Scenario& scenario, int bit, uint64_t clear_cycle, int limit) {
  IrqRun result;
  LqBench local(4321);
  local.hard_reset();
  local.read_ok(kRegId);
  local.write_ok(kRegIrqEnable, 1u << bit);
  scenario(local);
  if (clear_cycle == 0) {
    uint64_t end = local.cycle() + limit;
    while (!local.harness.irq() && local.cycle() < end) local.run(1);
    result.irq_cycle = local.harness.irq() ? local.cycle() - 1 : 0;
  } else {
    local.run_until(clear_cycle - 1);
    local.write_ok(kRegIrqStatus, 1u << bit);
    result.status_after = local.read_ok(kRegIrqStatus);
  }
  local.run(12);
  result.passed = local.passed();
  local.summary(result.lines);
  return result;
}

}  // namespace

// Each new interrupt, and LOS_SET and CAL_DONE, with a clear written in the
// cycle of its event (the set must win) and in the cycle after
LQ_TEST(control_irq_set_against_clear, kBoth) {
  struct Case {
    const char* name;
    int bit;
    int limit;
    Scenario scenario;
  };
  std::vector<Case> cases;

  cases.push_back({"LOS_SET", kIrqLosSet, 400, [](LqBench& local) {
                     local.write_ok(kRegLosWindow, 3);
                     local.write_ok(kRegLosOn, local.lanes);
                     local.write_ok(kRegLosOff, 2 * local.lanes);
                     local.signal = LqSignal::kPam4;
                     local.traffic = true;
                     local.run(30);
                     local.signal = LqSignal::kQuiet;
                   }});
  cases.push_back({"CAL_DONE", kIrqCalDone, 400, [](LqBench& local) {
                     local.write_ok(kRegCalWords, 37);
                     local.signal = LqSignal::kPam4;
                     local.traffic = true;
                     local.valid_ratio = 0.7;
                     local.write_ok(kRegCmd, kCmdCalStart);
                   }});

  // The offset moves a lock point 5 codes below code 0, and the code starts
  // at 0. Tracking cadence keeps rail updates 64 words apart.
  cases.push_back({"PHASE_RAIL", regs::kIrqPhaseRail, 4000, [](LqBench& local) {
                     local.use_channel("b2b", 4, 1.0, 77);
                     local.link.phase_offset = 68;
                     local.traffic = true;
                     local.write_ok(regs::kPhaseStep, 8);
                     local.write_ok(regs::kTimingGain, regs::gains(0, 4, 0, 4));
                     local.write_ok(regs::kPhaseCode, 0);
                     local.write_ok(regs::kAdaptCtrl, regs::kAdaptTrack | regs::kAdaptGroups);
                     local.write_ok(regs::kTimingCtrl, regs::kTimingRun);
                   }});
  cases.push_back({"SEQ_DONE", regs::kIrqSeqDone, 3000, [](LqBench& local) {
                     local.signal = LqSignal::kPam4;
                     local.traffic = true;
                     local.write_ok(kRegCalWords, 20);
                     local.write_ok(regs::kSeqLenOffset, 10);
                     local.write_ok(regs::kSeqLenTiming, 12);
                     local.write_ok(regs::kSeqLenFfe, 14);
                     if (local.dfe) local.write_ok(regs::kSeqLenDfe, 9);
                     local.write_ok(regs::kSeqCtrl, regs::kSeqEn);
                     local.write_ok(kRegCmd, regs::kCmdSeqStart);
                   }});

  // A single line error early in a word, so its three checks fall in one word
  cases.push_back({"PRBS_ERR", regs::kIrqPrbsErr, 400, [](LqBench& local) {
                     auto bits = std::make_shared<std::vector<uint8_t>>();
                     auto words = std::make_shared<int>(0);
                     local.write_ok(regs::kPrbsCtrl, 1);
                     local.custom = [bits, words, &local](std::vector<int>& samples) {
                       static const int kCode[4] = {-48, -16, 16, 48};
                       for (int& sample : samples) {
                         for (int b = 0; b < 2; ++b) {
                           size_t m = bits->size();
                           uint8_t bit = m < 31 ? static_cast<uint8_t>((0x5A3C96E1u >> m) & 1)
                                                : (*bits)[m - 28] ^ (*bits)[m - 31];
                           bits->push_back(bit);
                         }
                         size_t m = bits->size();
                         sample = kCode[lq_gray_to_level((*bits)[m - 2] << 1 | (*bits)[m - 1])];
                       }
                       if (++*words == 30) samples[0] += samples[0] > 0 ? -32 : 32;
                     };
                     local.traffic = true;
                   }});

  for (const Case& entry : cases) {
    IrqRun probe = irq_run(entry.scenario, entry.bit, 0, entry.limit);
    bench.expect(probe.passed, "%s probe run failed: %s", entry.name,
                 probe.lines.empty() ? "" : probe.lines.front().c_str());
    bench.expect(probe.irq_cycle != 0, "%s: irq never rose", entry.name);
    if (!probe.irq_cycle) continue;

    IrqRun same = irq_run(entry.scenario, entry.bit, probe.irq_cycle - 1, entry.limit);
    bench.expect(same.passed, "%s race run failed: %s", entry.name,
                 same.lines.empty() ? "" : same.lines.front().c_str());
    bench.expect(same.status_after & (1u << entry.bit),
                 "%s: clear in the set cycle %llu won", entry.name,
                 static_cast<unsigned long long>(probe.irq_cycle - 1));
    IrqRun after = irq_run(entry.scenario, entry.bit, probe.irq_cycle, entry.limit);
    bench.expect(after.passed, "%s clear run failed: %s", entry.name,
                 after.lines.empty() ? "" : after.lines.front().c_str());
    lq_result("irq %s %s%d set in cycle %llu, clear one cycle later %s", entry.name,
              bench.dfe ? "dfe" : "ffe", bench.lanes,
              static_cast<unsigned long long>(probe.irq_cycle - 1),
              after.status_after & (1u << entry.bit) ? "left it set (event again)" : "cleared it");
  }
}

// The sticky rail bits of TIMING_STATUS: a write of 1 in the cycle a rail is
// reached again loses against the set
LQ_TEST(timing_status_set_against_clear, kBoth) {
  auto scenario = [](LqBench& local) {
    local.use_channel("b2b", 4, 1.0, 78);
    local.link.phase_offset = -68;
    local.traffic = true;
    // The offset assumes the lock point of an unbiased detector
    local.write_ok(regs::kTimingBias, 0);
    local.write_ok(regs::kPhaseStep, 8);
    local.write_ok(regs::kTimingGain, regs::gains(0, 4, 0, 4));
    local.write_ok(regs::kPhaseCode, 127);
    local.write_ok(regs::kAdaptCtrl, regs::kAdaptTrack | regs::kAdaptGroups);
    local.write_ok(regs::kTimingCtrl, regs::kTimingRun);
  };

  // The rail bit reads 1 two cycles before the interrupt does
  auto run = [&](uint64_t clear_cycle, uint32_t& status, std::vector<uint64_t>& events) {
    LqBench local(8765);
    local.hard_reset();
    local.read_ok(kRegId);
    local.write_ok(kRegIrqEnable, 1u << regs::kIrqPhaseRail);
    scenario(local);
    uint64_t end = local.cycle() + 3000;
    while (events.size() < 2 && local.cycle() < end) {
      local.run(1);
      if (local.harness.irq()) {
        events.push_back(local.cycle() - 1);
        local.write_ok(kRegIrqStatus, 1u << regs::kIrqPhaseRail);
        if (events.size() == 1) local.write_ok(regs::kTimingStatus, regs::kRailHigh);
      }
      if (clear_cycle && local.cycle() + 1 == clear_cycle) {
        local.write_ok(regs::kTimingStatus, regs::kRailHigh);
        status = local.read_ok(regs::kTimingStatus);
        break;
      }
    }
    local.run(12);
    std::vector<std::string> lines;
    local.summary(lines);
    return std::make_pair(local.passed(), lines.empty() ? std::string() : lines.front());
  };

  uint32_t status = 0;
  std::vector<uint64_t> events;
  auto probe = run(0, status, events);
  bench.expect(probe.first, "probe run failed: %s", probe.second.c_str());
  bench.expect(events.size() == 2, "the high rail was reached %zu times", events.size());
  if (events.size() != 2) return;
  std::vector<uint64_t> replay;
  auto race = run(events[1] - 2, status, replay);
  bench.expect(race.first, "race run failed: %s", race.second.c_str());
  bench.expect(status & regs::kRailHigh, "RAIL_HIGH cleared by a write in the cycle it was set");
}

// ============================================================================
// Random initial state
// ============================================================================
// Every unit running from a one-cycle reset on a random initial state
LQ_TEST(control_random_init, kBoth) {
  for (uint32_t seed : {404u, 505u, 606u}) {
    auto local = std::make_unique<LqBench>(seed);
    local->hard_reset(1);
    local->write_ok(regs::kSeqCtrl, regs::kSeqEn | regs::kSeqAuto);
    local->write_ok(regs::kMonCtrl, 1);
    local->write_ok(regs::kMonWindow, 7);
    local->write_ok(regs::kPrbsCtrl, 1);
    local->write_ok(kRegCalWords, 16);
    local->write_ok(regs::kSeqLenOffset, 8);
    local->write_ok(regs::kSeqLenTiming, 40);
    local->write_ok(regs::kSeqLenFfe, 40);
    local->write_ok(regs::kCommitIntvl, 2);
    if (local->dfe) local->write_ok(regs::kSeqLenDfe, 40);
    local->use_channel(kLqChannels[seed % 4], 4, 1.0, seed);
    local->traffic = true;
    local->valid_ratio = 0.9;
    local->soft_reset();
    local->run(600);
    local->write_ok(kRegCtrl, 1);
    local->run(2);
    local->write_ok(kRegCtrl, 0);
    local->run(300);
    drain(*local);
    std::vector<std::string> lines;
    local->summary(lines);
    bench.expect(local->passed(), "seed %u: %s", seed, lines.empty() ? "" : lines.front().c_str());
  }
}

// Random accesses to the new registers while every unit runs
LQ_TEST(control_apb_random, kBoth) {
  start(bench);
  bench.use_channel("500m", 4, 1.0, 99);
  bench.traffic = true;
  bench.write_ok(regs::kCommitIntvl, 3);
  bench.write_ok(regs::kMonWindow, 5);
  bench.write_ok(regs::kMonCtrl, 1);
  bench.write_ok(regs::kPrbsCtrl, 1);
  const uint32_t writable[] = {regs::kAdaptCtrl,   regs::kStepAcq,     regs::kStepTrk,
                               regs::kCommitIntvl, regs::kLevelInit0,  regs::kGatePeriod,
                               regs::kGateLength,  regs::kTimingCtrl,  regs::kTimingGain,
                               regs::kPhaseStep,   regs::kPhaseCode,   regs::kTimingStatus,
                               regs::kMonCtrl,     regs::kMonWindow,   regs::kPrbsCtrl,
                               regs::kSeqCtrl,     regs::kSeqLenTiming, kRegGateCtrl};
  const uint32_t readable[] = {regs::kLevel0,    regs::kUpdateCount, regs::kAdaptStatus,
                               regs::kPhaseCode, regs::kTimingInteg, regs::kTimingStatus,
                               regs::kErrPow0Lo, regs::kErrCnt0,     regs::kMonCount,
                               regs::kPrbsStatus, regs::kPrbsErrLo,  regs::kPrbsErrHi,
                               regs::kSeqState,  regs::kHist0,       kRegStatus,
                               kRegShadowC0,     kRegActiveC0,       kRegIrqStatus};
  const int operations = bench.lanes >= 160 ? 1000 : 2500;
  for (int op = 0; op < operations; ++op) {
    int pick = bench.random_int(0, 99);
    if (pick < 35) {
      uint32_t addr = readable[bench.random_int(0, 17)];
      if (addr == regs::kLevel0 || addr == regs::kErrCnt0) addr += 4 * bench.random_int(0, 3);
      if (addr == regs::kErrPow0Lo) addr += 4 * bench.random_int(0, 7);
      if (addr == regs::kHist0) addr += 4 * bench.random_int(0, 63);
      if (addr == kRegShadowC0 || addr == kRegActiveC0) addr += 4 * bench.random_int(0, 14);
      bench.read(addr);
    } else if (pick < 60) {
      uint32_t addr = writable[bench.random_int(0, 17)];
      uint32_t data = static_cast<uint32_t>(bench.rng());
      if (addr == regs::kLevelInit0) addr += 4 * bench.random_int(0, 3);
      if (addr == regs::kCommitIntvl) data &= 7;
      if (addr == regs::kMonWindow) data &= 15;
      if (addr == regs::kSeqLenTiming) data &= 63;
      if (addr == regs::kSeqCtrl && bench.random_int(0, 2)) data &= ~1u;
      bench.write(addr, data);
    } else if (pick < 70) {
      bench.write(kRegShadowC0 + 4 * bench.random_int(0, 14), bench.random_int(-40, 40) & 0x1FF);
    } else if (pick < 78) {
      static const uint32_t commands[] = {kCmdCommit, kCmdGateClear, regs::kCmdPrbsClear,
                                          regs::kCmdSeqStart, kCmdCalStart};
      bench.write(kRegCmd, commands[bench.random_int(0, 4)]);
    } else if (pick < 82) {
      bench.write(kRegIrqEnable, bench.rng());
      bench.write(kRegIrqStatus, bench.rng());
    } else if (pick < 84) {
      bench.write(kRegCtrl, 1);
      bench.run(bench.random_int(0, 6));
      bench.write(kRegCtrl, 0);
    } else if (pick < 87) {
      bench.link.phase_offset = bench.random_int(-20, 20);
    } else {
      bench.run(bench.random_int(1, 30));
    }
  }
  drain(bench);
}
