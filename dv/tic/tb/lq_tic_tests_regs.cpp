// ============================================================================
// lq_tic_tests_regs.cpp : register reset values, access rules and pslverr
// ============================================================================
#include <cstdint>
#include <vector>

#include "lq_tic_bench.h"

using namespace tic;

namespace {

// ----------------------------------------------------------------------------
// Register map as the interface gives it
// ----------------------------------------------------------------------------
enum class Access { kRo, kRw, kW1c };

struct Register {
  uint32_t addr;
  Access access;
  const char* name;
  uint32_t reset;
  uint32_t mask;  // bits that read back after a write
};

std::vector<Register> register_map() {
  const uint32_t config = TIC_SUBADCS | (static_cast<uint32_t>(TIC_LANES) << 16);
  std::vector<Register> map = {
      {kRegId, Access::kRo, "ID", 0x4C515443, 0},
      {kRegVersion, Access::kRo, "VERSION", 0x00000100, 0},
      {kRegConfig, Access::kRo, "CONFIG", config, 0},
      {kRegCtrl, Access::kRw, "CTRL", 0x00000002, 0xF7},
      {kRegStatus, Access::kRo, "STATUS", 0, 0},
      {kRegIntStatus, Access::kW1c, "INT_STATUS", 0, 0},
      {kRegIntEnable, Access::kRw, "INT_ENABLE", 0, 0x3F},
      {kRegWindow, Access::kRw, "WINDOW", 7, 0x1F},
      {kRegDecimate, Access::kRw, "DECIMATE", 64, 0x3FF},
      {kRegSettle, Access::kRw, "SETTLE", 64, 0xFF},
      {kRegPhaseWindows, Access::kRw, "PHASE_WINDOWS", 16 | (32 << 8) | (255 << 16), 0xFFFFFF},
      {kRegStepAcq, Access::kRw, "STEP_ACQ", 6 | (5 << 4) | (1 << 8), 0xFFF},
      {kRegStepTrk, Access::kRw, "STEP_TRK", 8 | (7 << 4) | (4 << 8), 0xFFF},
      {kRegMaxStep, Access::kRw, "MAX_STEP", 8, 0x3F},
      {kRegLosLevel, Access::kRw, "LOS_LEVEL", 64, 0x3FF},
      {kRegLockWindows, Access::kRw, "LOCK_WINDOWS", 4, 0xFF},
      {kRegSnapshots, Access::kRo, "SNAPSHOTS", 0, 0},
      {kRegUpdates, Access::kRo, "UPDATES", 0, 0},
  };
  for (int k = 0; k < TIC_SUBADCS; ++k) {
    const uint32_t step = 4u * static_cast<uint32_t>(k);
    map.push_back({kRegCodeOffset0 + step, Access::kRw, "CODE_OFFSET", 0, 0x7F});
    map.push_back({kRegCodeGain0 + step, Access::kRw, "CODE_GAIN", 0, 0x7F});
    map.push_back({kRegCodeSkew0 + step, Access::kRw, "CODE_SKEW", 0, 0x7F});
    map.push_back({kRegStatS10 + step, Access::kRo, "STAT_S1", 0, 0});
    map.push_back({kRegStatS20 + step, Access::kRo, "STAT_S2", 0, 0});
    map.push_back({kRegStatS30 + step, Access::kRo, "STAT_S3", 0, 0});
    map.push_back({kRegStatFs0 + step, Access::kRo, "STAT_FS", 0, 0});
  }
  return map;
}

bool mapped(const std::vector<Register>& map, uint32_t addr) {
  for (const Register& reg : map)
    if (reg.addr == addr) return true;
  return false;
}

// A write value that passes the value rules of the register
uint32_t legal_value(uint32_t addr, uint32_t raw) {
  switch (addr) {
    case kRegWindow: return 4 + raw % 13;
    case kRegDecimate: return 1 + raw % 1023;
    case kRegStepAcq:
    case kRegStepTrk: return (raw & 0x0FF) | ((raw >> 8) % 9) << 8;
    case kRegMaxStep: return 1 + raw % 63;
    case kRegLockWindows: return 1 + raw % 255;
    case kRegCtrl: return raw & ~(kCtrlSoftReset | kCtrlRun);
    default:
      if (addr >= kRegCodeOffset0 && addr < kRegStatS10) {
        const int code = static_cast<int>(raw % 127) - 63;
        return static_cast<uint32_t>(code) & 0x7F;
      }
      return raw;
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Reset values, typed from the interface
// ----------------------------------------------------------------------------
TIC_TEST(regs_reset_values, kTicEvery) {
  begin(bench);
  bench.stimulus = "no traffic, every register read after rst_n";
  for (const Register& reg : register_map()) {
    const uint32_t value = bench.read_ok(reg.addr);
    if (reg.addr == kRegStatus) {
      // The engine leaves IDLE in its first cycle, with RUN at 1
      bench.expect((value & 0x7) == 0, "STATUS 0x%08X after reset", value);
      continue;
    }
    bench.expect(value == reg.reset, "%s at 0x%03X reads 0x%08X after reset, expected 0x%08X",
                 reg.name, reg.addr, value, reg.reset);
  }
  bench.expect(!bench.harness.irq(), "irq after reset");
}

// ----------------------------------------------------------------------------
// Access rules: RW read-back, RO and W1C, refusals, unmapped addresses
// ----------------------------------------------------------------------------
TIC_TEST(regs_access_rules, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, every register written and read while stopped and running";
  bench.traffic = true;
  const std::vector<Register> map = register_map();
  bench.stop();

  // Read-back while stopped
  for (const Register& reg : map) {
    const uint32_t raw = static_cast<uint32_t>(bench.rng());
    if (reg.access == Access::kRw) {
      const uint32_t value = legal_value(reg.addr, raw);
      bench.write_ok(reg.addr, value);
      const uint32_t back = bench.read_ok(reg.addr);
      uint32_t expected = value & reg.mask;
      if (reg.mask == 0x7F && (expected & 0x40)) expected |= 0xFFFFFF80u;
      bench.expect(back == expected, "%s at 0x%03X wrote 0x%08X read 0x%08X", reg.name, reg.addr,
                   value, back);
    } else if (reg.access == Access::kRo) {
      bench.write_refused(reg.addr, raw, "read-only");
    }
  }

  // Value rules, each in its field's bits
  bench.write_refused(kRegWindow, 3, "WINDOW 3");
  bench.write_refused(kRegWindow, 17, "WINDOW 17");
  bench.write_refused(kRegWindow, 0xFFFFFFE0u | 2, "WINDOW 2 with high bits");
  bench.write_ok(kRegWindow, 0x20 | 4);
  bench.write_ok(kRegWindow, 16);
  bench.write_refused(kRegDecimate, 0, "DECIMATE 0");
  bench.write_refused(kRegDecimate, 0x400, "DECIMATE 0 in bits 9:0");
  bench.write_ok(kRegDecimate, 1023);
  bench.write_refused(kRegStepAcq, 9 << 8, "STEP_ACQ skew 9");
  bench.write_refused(kRegStepTrk, 0xF << 8, "STEP_TRK skew 15");
  bench.write_ok(kRegStepAcq, 0xFF | (8 << 8));
  bench.write_refused(kRegMaxStep, 0x40, "MAX_STEP 0 in bits 5:0");
  bench.write_refused(kRegLockWindows, 0x100, "LOCK_WINDOWS 0 in bits 7:0");
  for (int k = 0; k < TIC_SUBADCS; k += std::max(1, TIC_SUBADCS / 4)) {
    bench.write_refused(kRegCodeOffset0 + 4u * k, 0x40, "code -64");
    bench.write_refused(kRegCodeGain0 + 4u * k, 0xFFFFFFC0u, "code -64, high bits set");
    bench.write_refused(kRegCodeSkew0 + 4u * k, 0x1C0, "code -64 in bits 6:0");
  }

  // W1C: a write of 0 changes nothing, INT_ENABLE stays as written
  bench.write_ok(kRegIntStatus, 0);
  bench.write_ok(kRegIntStatus, kIntMask);
  bench.expect(bench.read_ok(kRegIntStatus) == 0, "INT_STATUS after clearing");

  // Refusals while running
  bench.write_ok(kRegWindow, 4);
  bench.write_ok(kRegSettle, 4);
  bench.start();
  const uint32_t refused[] = {kRegSettle, kRegPhaseWindows, kRegStepAcq, kRegStepTrk,
                              kRegMaxStep, kRegLosLevel, kRegLockWindows};
  for (uint32_t addr : refused) {
    const uint32_t before = bench.read_ok(addr);
    bench.write_refused(addr, legal_value(addr, before + 1), "while RUN is 1");
    bench.expect(bench.read_ok(addr) == before, "register 0x%03X changed by a refused write", addr);
  }
  for (int k = 0; k < TIC_SUBADCS; ++k) {
    bench.write_refused(kRegCodeOffset0 + 4u * k, 1, "code while RUN is 1");
    bench.write_refused(kRegCodeGain0 + 4u * k, 2, "code while RUN is 1");
    bench.write_refused(kRegCodeSkew0 + 4u * k, 3, "code while RUN is 1");
  }
  const uint32_t ctrl = bench.read_ok(kRegCtrl);
  const uint32_t mode_bits[] = {kCtrlManual, kCtrlLoopOffset, kCtrlLoopGain, kCtrlLoopSkew,
                                kCtrlManualTrack};
  for (uint32_t bit : mode_bits) {
    bench.write_refused(kRegCtrl, ctrl ^ bit, "CTRL mode bit while RUN is 1");
    bench.write_refused(kRegCtrl, (ctrl ^ bit) & ~kCtrlRun, "CTRL clearing RUN and a mode bit");
  }
  bench.expect(bench.read_ok(kRegCtrl) == ctrl, "CTRL changed by refused writes");
  bench.write_ok(kRegCtrl, ctrl | 0x08);
  bench.write_ok(kRegWindow, 5);
  bench.write_ok(kRegDecimate, 3);
  bench.write_ok(kRegIntEnable, 0x15);
  bench.write_ok(kRegIntStatus, kIntMask);
  bench.write_refused(kRegWindow, 20, "WINDOW 20 while running");

  // Unmapped: holes, unaligned, entries at or above SUBADCS, beyond the map
  std::vector<uint32_t> holes = {0x01C, 0x04C, 0x050, 0x0FC, 0x300, 0x3FC, 0x400, 0xFFC,
                                 0x001, 0x002, 0x003, 0x00D, 0x10E, 0x203};
  for (uint32_t base : {kRegCodeOffset0, kRegCodeGain0, kRegCodeSkew0, kRegStatS10, kRegStatS20,
                        kRegStatS30, kRegStatFs0})
    for (int k = TIC_SUBADCS; k < 16; ++k) holes.push_back(base + 4u * k);
  for (int i = 0; i < 24; ++i) {
    const uint32_t addr = static_cast<uint32_t>(bench.rng()) & 0xFFF;
    if (!mapped(map, addr)) holes.push_back(addr);
  }
  for (uint32_t addr : holes) {
    bool err = false;
    const uint32_t value = bench.read(addr, &err);
    bench.expect(err && value == 0, "read of unmapped 0x%03X: pslverr %d data 0x%08X", addr, err,
                 value);
    bench.write_refused(addr, 0xFFFFFFFFu, "unmapped");
  }
  bench.stop();
  for (uint32_t addr : holes) bench.write_refused(addr, 1, "unmapped while stopped");
  bench.expect_cycles(500, "access rules");
}
