// ============================================================================
// lq_sd_tests_regs.cpp : register reset values, access rules and pslverr
// ============================================================================
#include <cstdint>
#include <vector>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

// ----------------------------------------------------------------------------
// Register map as the interface gives it
// ----------------------------------------------------------------------------
enum class Access { kRo, kRw, kWo };

struct Register {
  uint32_t addr;
  Access access;
  const char* name;
};

std::vector<Register> register_map() {
  std::vector<Register> map = {
      {kRegId, Access::kRo, "ID"},
      {kRegVersion, Access::kRo, "VERSION"},
      {kRegConfig, Access::kRo, "CONFIG"},
      {kRegCtrl, Access::kRw, "CTRL"},
      {kRegCmd, Access::kWo, "CMD"},
      {kRegStatus, Access::kRo, "STATUS"},
      {kRegAdapt, Access::kRw, "ADAPT"},
      {kRegCommitIntvl, Access::kRw, "COMMIT_INTVL"},
      {kRegRefUnit, Access::kRw, "REF_UNIT"},
      {kRegCommitCount, Access::kRo, "COMMIT_COUNT"},
      {kRegUpdateCount, Access::kRo, "UPDATE_COUNT"},
      {kRegErrWindow, Access::kRw, "ERR_WINDOW"},
      {kRegErrPowerLo, Access::kRo, "ERR_POWER_LO"},
      {kRegErrPowerHi, Access::kRo, "ERR_POWER_HI"},
      {kRegErrWindows, Access::kRo, "ERR_WINDOWS"},
      {kRegPrbsCtrl, Access::kRw, "PRBS_CTRL"},
      {kRegPrbsStatus, Access::kRo, "PRBS_STATUS"},
      {kRegPrbsErrLo, Access::kRo, "PRBS_ERR_LO"},
      {kRegPrbsErrHi, Access::kRo, "PRBS_ERR_HI"},
  };
  for (int i = 0; i < kRefs; ++i) {
    map.push_back({kRegShadowRef0 + 4u * i, Access::kRw, "SHADOW_REF"});
    map.push_back({kRegActiveRef0 + 4u * i, Access::kRo, "ACTIVE_REF"});
  }
  return map;
}

const Register* find_register(const std::vector<Register>& map, uint32_t addr) {
  for (const Register& reg : map)
    if (reg.addr == addr) return &reg;
  return nullptr;
}

uint32_t sign8(int value) {
  return static_cast<uint32_t>(static_cast<int32_t>(static_cast<int8_t>(value)));
}

// Reset value of every register after rst_n, from the interface tables
uint32_t reset_value(uint32_t addr) {
  if (addr >= kRegShadowRef0 && addr < kRegShadowRef0 + 4 * kRefs)
    return sign8(SdBench::grid(16, (addr - kRegShadowRef0) / 4));
  if (addr >= kRegActiveRef0 && addr < kRegActiveRef0 + 4 * kRefs)
    return sign8(SdBench::grid(16, (addr - kRegActiveRef0) / 4));
  switch (addr) {
    case kRegId:
      return 0x4C515344u;
    case kRegVersion:
      return 0x00000100u;
    case kRegConfig:
      return SD_BLOCK | (SD_ADAPT_LANES << 8) | (static_cast<uint32_t>(SD_LANES) << 16);
    case kRegStatus:
      return kStatusBusy;  // RUN is 1 from reset
    case kRegAdapt:
      return 0x471u;
    case kRegCommitIntvl:
      return 16;
    case kRegRefUnit:
      return 16;
    case kRegErrWindow:
      return 10;
    default:
      return 0;
  }
}

void check_reset_values(SdBench& bench, const std::vector<Register>& map, const char* when) {
  for (const Register& reg : map) {
    uint32_t seen = bench.read_ok(reg.addr);
    uint32_t expected = reset_value(reg.addr);
    bench.expect(seen == expected, "%s: %s at 0x%03X reads 0x%08X, reset value 0x%08X", when,
                 reg.name, reg.addr, seen, expected);
  }
}

}  // namespace

// ============================================================================
// Reset values
// ============================================================================
SD_TEST(regs_reset_values, kSdSmall) {
  std::vector<Register> map = register_map();
  start(bench);
  check_reset_values(bench, map, "power-on");

  // Writable fields scrambled, then rst_n again
  bench.write_ok(kRegCtrl, kCtrlPrecode);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, true, 3, 9));
  bench.write_ok(kRegCommitIntvl, 0xBEEF);
  bench.write_ok(kRegRefUnit, 5);
  bench.write_ok(kRegErrWindow, 3);
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.traffic = true;
  bench.run(100);
  bench.wait_idle();
  bench.write_ok(kRegShadowRef0 + 4 * 5, 0x55);
  bench.hard_reset(bench.random_int(1, 5));
  bench.traffic = false;
  check_reset_values(bench, map, "second rst_n");

  // Under the datapath reset STATUS reads DP_RESET alone
  bench.write_ok(kRegCtrl, kCtrlDpReset);
  bench.run(2);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(status == kStatusDpReset, "STATUS 0x%08X during the datapath reset", status);
  for (const Register& reg : map) bench.read_ok(reg.addr);
  bench.write_ok(kRegCtrl, 0);
  bench.run(3);
  for (const Register& reg : map) bench.read_ok(reg.addr);
}

// ============================================================================
// Read back and reserved bits
// ============================================================================
SD_TEST(regs_read_write, kSdSmall) {
  std::vector<Register> map = register_map();
  start(bench);
  bench.stop_adapt();

  // Every writable field with random data, reserved bits set
  for (int round = 0; round < 40; ++round) {
    bench.write(kRegAdapt, (bench.rng() & 0xFFFFF00Cu) |
                               (static_cast<uint32_t>(bench.random_int(0, 11)) << 4) |
                               (static_cast<uint32_t>(bench.random_int(0, 11)) << 8) |
                               static_cast<uint32_t>(bench.random_int(0, 1) * 2));
    bench.read_ok(kRegAdapt);
    bench.write_ok(kRegCommitIntvl, static_cast<uint32_t>(bench.rng()));
    bench.read_ok(kRegCommitIntvl);
    bench.write_ok(kRegRefUnit, (static_cast<uint32_t>(bench.rng()) & ~0x1Fu) |
                                    static_cast<uint32_t>(bench.random_int(0, 21)));
    bench.read_ok(kRegRefUnit);
    bench.write_ok(kRegErrWindow, (static_cast<uint32_t>(bench.rng()) & ~0x1Fu) |
                                      static_cast<uint32_t>(bench.random_int(0, 24)));
    bench.read_ok(kRegErrWindow);
    bench.write_ok(kRegPrbsCtrl, static_cast<uint32_t>(bench.rng()));
    bench.read_ok(kRegPrbsCtrl);
    bench.write_ok(kRegCtrl, static_cast<uint32_t>(bench.rng()) & ~kCtrlDpReset);
    bench.read_ok(kRegCtrl);
    int entry = bench.random_int(0, kRefs - 1);
    bench.write_ok(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(bench.rng()));
    bench.read_ok(kRegShadowRef0 + 4 * entry);
  }
  bench.write_ok(kRegAdapt, 0);
  bench.wait_idle();

  // CMD reads 0, a write of 0 is accepted and does nothing
  uint32_t cmd = bench.read_ok(kRegCmd);
  bench.expect(cmd == 0, "CMD reads 0x%08X", cmd);
  bench.write_ok(kRegCmd, 0);
  for (const Register& reg : map) bench.read_ok(reg.addr);
}

// ============================================================================
// pslverr
// ============================================================================
SD_TEST(regs_pslverr, kSdSmall) {
  std::vector<Register> map = register_map();
  start(bench);

  // Unmapped and misaligned addresses, read and write
  int unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (find_register(map, addr)) continue;
    bool err = false;
    uint32_t data = bench.read(addr, &err);
    bench.expect(err && data == 0, "unmapped read 0x%03X: pslverr %d data 0x%08X", addr, err,
                 data);
    if (addr < 0x100 || bench.random_int(0, 15) == 0) {
      bench.write_refused(addr, static_cast<uint32_t>(bench.rng()), "unmapped");
      ++unmapped;
    }
  }
  for (const Register& reg : map)
    for (uint32_t low = 1; low < 4; ++low) {
      if (reg.addr >= 0x40 && reg.addr < 0xC0 && bench.random_int(0, 3) != 0) continue;
      bench.write_refused(reg.addr + low, 0x1, "misaligned");
      bool err = false;
      uint32_t data = bench.read(reg.addr + low, &err);
      bench.expect(err && data == 0, "misaligned read 0x%03X: pslverr %d data 0x%08X",
                   reg.addr + low, err, data);
    }

  // Read-only registers
  for (const Register& reg : map)
    if (reg.access == Access::kRo)
      bench.write_refused(reg.addr, static_cast<uint32_t>(bench.rng()), "read-only");

  // Field limits
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 11));
  for (int step = 12; step < 16; ++step) {
    bench.write_refused(kRegAdapt, SdBench::adapt_value(true, false, step, 4),
                        "STEP_ACQ above 11");
    bench.write_refused(kRegAdapt, SdBench::adapt_value(true, false, 4, step),
                        "STEP_TRK above 11");
  }
  for (uint32_t unit = 22; unit < 32; ++unit)
    bench.write_refused(kRegRefUnit, unit | (bench.rng() & 0xFFFFFFE0u), "REF_UNIT above 21");
  bench.write_ok(kRegRefUnit, 21 | 0xFFFFFFE0u);
  for (uint32_t window = 25; window < 32; ++window)
    bench.write_refused(kRegErrWindow, window, "ERR_WINDOW above 24");
  bench.write_ok(kRegErrWindow, 24);
  for (int bit = 2; bit < 32; ++bit)
    bench.write_refused(kRegCmd, (1u << bit) | (bench.rng() & 3u), "CMD bit outside 0 and 1");
  for (const Register& reg : map) bench.read_ok(reg.addr);

  // Shadow and COMMIT while BUSY: RUN is 1, then the 16 drain cycles
  bench.write_refused(kRegShadowRef0 + 12, 7, "shadow write while BUSY");
  bench.write_refused(kRegCmd, kCmdCommit, "commit while BUSY");
  bench.write_refused(kRegCmd, kCmdCommit | kCmdPrbsClear, "both commands while BUSY");
  bench.write_ok(kRegCmd, kCmdPrbsClear);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, false, 7, 4));
  uint64_t cleared = bench.harness.last_access_cycle();
  uint64_t accepted_at = 0;
  for (int k = 0; k < 20 && !accepted_at; ++k)
    if (!bench.write(kRegShadowRef0 + 4 * 3, static_cast<uint32_t>(k)))
      accepted_at = bench.harness.last_access_cycle();
  bench.expect(accepted_at == cleared + 17 || accepted_at == cleared + 18,
               "shadow write accepted %lld cycles after RUN cleared, BUSY ends after 16",
               static_cast<long long>(accepted_at) - static_cast<long long>(cleared));

  // Shadow and COMMIT while a commit is pending, which lasts until a word
  bench.commit();
  bench.write_refused(kRegShadowRef0, 9, "shadow write while PENDING");
  bench.write_refused(kRegCmd, kCmdCommit, "commit while PENDING");
  bench.write_refused(kRegCmd, kCmdCommit | kCmdPrbsClear, "both commands while PENDING");
  bench.write_ok(kRegCmd, kCmdPrbsClear);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(status & kStatusPending, "STATUS 0x%08X without PENDING", status);
  bench.send_at(bench.cycle());
  bench.run(2);
  bench.write_ok(kRegShadowRef0, 9);
  bench.read_ok(kRegActiveRef0 + 12);

  // Datapath reset: shadow and every command refused, other registers usable
  bench.write_ok(kRegCtrl, kCtrlDpReset);
  bench.write_refused(kRegShadowRef0, 1, "shadow write in the datapath reset");
  bench.write_refused(kRegCmd, kCmdCommit, "commit in the datapath reset");
  bench.write_refused(kRegCmd, kCmdPrbsClear, "PRBS_CLEAR in the datapath reset");
  bench.write_ok(kRegCmd, 0);
  bench.write_ok(kRegRefUnit, 9);
  bench.write_ok(kRegErrWindow, 2);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, false, 5, 5));
  for (const Register& reg : map) bench.read_ok(reg.addr);
  bench.write_ok(kRegCtrl, 0);
  bench.run(1);
  bench.write_ok(kRegShadowRef0 + 8, 0x80);
  bench.commit();
  bench.send_at(bench.cycle() + 1);
  bench.run(4);
  for (const Register& reg : map) bench.read_ok(reg.addr);
  bench.expect(unmapped > 8, "only %d unmapped writes", unmapped);
}

// ============================================================================
// Random access under traffic
// ============================================================================
SD_TEST(regs_random, kSdSmall | kSdEarly) {
  std::vector<Register> map = register_map();
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 4 with gaps and hold, random APB accesses of every kind";
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  bench.hold_rule = [&bench](uint64_t) { return bench.random_int(0, 15) == 0; };
  for (int k = 0; k < 4000; ++k) {
    const Register& reg = map[bench.random_int(0, static_cast<int>(map.size()) - 1)];
    uint32_t data = static_cast<uint32_t>(bench.rng());
    switch (bench.random_int(0, 9)) {
      case 0:
        bench.write(reg.addr, data);
        break;
      case 1:
        if (reg.addr == kRegCtrl) data &= ~kCtrlDpReset;
        if (reg.addr == kRegAdapt || reg.addr == kRegRefUnit || reg.addr == kRegErrWindow)
          data &= reg.addr == kRegAdapt ? 0xBB3u : 0x0Fu;
        if (reg.addr == kRegCmd) data &= kCmdMask;
        bench.write(reg.addr, data);
        break;
      case 2:
        bench.write(kRegCtrl, bench.random_int(0, 7) == 0 ? kCtrlDpReset : data & kCtrlPrecode);
        break;
      case 3:
        bench.write(kRegCmd, data & kCmdMask);
        break;
      case 4:
        bench.write(reg.addr | (data & 3), data);
        break;
      default:
        bench.read(reg.addr);
        break;
    }
    if (bench.random_int(0, 3) == 0) bench.run(bench.random_int(1, 8));
  }
  bench.write(kRegCtrl, 0);
  bench.hold_rule = nullptr;
  drain(bench);
  bench.expect(bench.checker.accesses_compared() >= 4000, "%llu accesses compared",
               static_cast<unsigned long long>(bench.checker.accesses_compared()));
}
