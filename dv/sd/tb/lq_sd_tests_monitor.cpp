// ============================================================================
// lq_sd_tests_monitor.cpp : error power window and PRBS31 checker tests
// ============================================================================
#include <cstdint>
#include <deque>
#include <set>
#include <utility>

#include "lq_sd_bench.h"

using namespace sd;

// ============================================================================
// Error power
// ============================================================================
SD_TEST(monitor_err_power, kSdSmall | kSdEarly) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 8, gaps, ERR_WINDOW 0 to 4, then -128 against references 127";
  bench.stop_adapt();
  bench.sigma = 8.0;
  bench.traffic = true;
  bench.valid_ratio = 0.75;

  // Small windows, snapshot reads in every order
  for (int round = 0; round < 16; ++round) {
    bench.write_ok(kRegErrWindow, static_cast<uint32_t>(bench.random_int(0, 4)));
    for (int k = 0; k < 6; ++k) {
      switch (bench.random_int(0, 3)) {
        case 0:
          bench.read_ok(kRegErrPowerLo);
          bench.read_ok(kRegErrPowerHi);
          break;
        case 1:
          bench.read_ok(kRegErrPowerHi);
          break;
        case 2:
          bench.read_ok(kRegErrWindows);
          break;
        default:
          bench.run(bench.random_int(1, 12));
          break;
      }
    }
  }

  // ERR_WINDOW written below the running count ends the window
  bench.write_ok(kRegErrWindow, 6);
  bench.run(40);
  bench.write_ok(kRegErrWindow, 1);
  bench.run(10);
  bench.read_ok(kRegErrWindows);
  bench.read_ok(kRegErrPowerLo);
  bench.write_ok(kRegErrWindow, 24);
  bench.run(50);
  bench.read_ok(kRegErrPowerLo);
  bench.read_ok(kRegErrWindows);

  // Every error -255: samples -128, every reference 127, so a window of
  // 2^14 words sums 2^14 x ADAPT_LANES x 65025, above 2^32
  bench.traffic = false;
  bench.run(bench.model.latency() + 4);
  int set[kRefs];
  std::fill(set, set + kRefs, 127);
  bench.write_set(set);
  bench.commit();
  bench.write_ok(kRegErrWindow, 0);
  bench.signal = SdSignal::kConstant;
  bench.constant = -128;
  bench.traffic = true;
  bench.valid_ratio = 1.0;
  bench.run(20);
  bench.write_ok(kRegErrWindow, 14);
  uint32_t windows = bench.read_ok(kRegErrWindows);
  bench.run((1 << 14) + 20);
  drain(bench);
  uint32_t ended = (bench.read_ok(kRegErrWindows) - windows) & 0xFFFF;
  uint32_t low = bench.read_ok(kRegErrPowerLo);
  uint32_t high = bench.read_ok(kRegErrPowerHi);
  uint64_t expected = (1ull << 14) * bench.adapt_lanes * 65025ull;
  uint64_t seen = (static_cast<uint64_t>(high) << 32) | low;
  bench.expect(ended == 1, "%u windows of 2^14 words ended", ended);
  bench.expect(seen == expected, "snapshot %llu, expected %llu",
               static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));

  // The copy of the high bits stays until the next low read or a reset
  bench.read_ok(kRegErrPowerHi);
  bench.soft_reset();
  uint32_t copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(copy == 0, "ERR_POWER_HI reads 0x%08X after the datapath reset", copy);
}

// ERR_WINDOWS wraps after 2^16 windows of one word
SD_TEST(monitor_windows_wrap, kSd8) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 4 on every cycle, ERR_WINDOW 0 for 65,556 words";
  bench.write_ok(kRegErrWindow, 0);
  bench.words_sent = 0;
  bench.traffic = true;
  bench.run(65556 - 4);
  drain(bench);
  uint32_t windows = bench.read_ok(kRegErrWindows);
  bench.expect(windows == (bench.words_sent & 0xFFFF), "ERR_WINDOWS %u after %llu words", windows,
               static_cast<unsigned long long>(bench.words_sent));
}

// ============================================================================
// PRBS31 checker
// ============================================================================
namespace {

// Checker written from the interface text: checks over the port symbols in
// line order, a word of the port in cycle u acting from cycle u + 4. Valid
// while PRBS_CTRL.EN stays 1.
class PrbsReference {
 public:
  explicit PrbsReference(int lanes) : lanes_(lanes) {}

  void add(uint64_t cycle, const std::vector<uint8_t>& symbols) {
    int checks = 0;
    for (uint8_t symbol : symbols)
      for (int k = 1; k >= 0; --k) {
        uint32_t bit = (symbol >> k) & 1u;
        checks += static_cast<int>(bit ^ ((history_ >> 27) & 1u) ^ ((history_ >> 30) & 1u));
        history_ = ((history_ << 1) | bit) & 0x7FFFFFFFu;
      }
    words_.push_back({cycle, checks});
  }

  // State as read in cycle x
  void settle(uint64_t x) {
    while (!words_.empty() && words_.front().first + 4 <= x) {
      int checks = words_.front().second;
      words_.pop_front();
      if (lock_) count_ += static_cast<uint64_t>(checks);
      if (checks >= lanes_ / 2) {
        lock_ = false;
        run_ = 0;
      } else if (checks == 0) {
        if (++run_ >= 4) lock_ = true;
      } else {
        run_ = 0;
      }
    }
  }
  uint64_t count(uint64_t x) {
    settle(x);
    return count_;
  }
  bool lock(uint64_t x) {
    settle(x);
    return lock_;
  }
  void clear(uint64_t x) {
    settle(x);
    count_ = 0;
  }

 private:
  int lanes_;
  uint32_t history_ = 0;
  std::deque<std::pair<uint64_t, int>> words_;
  bool lock_ = false;
  int run_ = 0;
  uint64_t count_ = 0;
};

}  // namespace

// A precoded PRBS31 line decoded with CTRL.PRECODE locks and counts nothing,
// and a data bit inverted ahead of the precoder counts three checks. Below
// BLOCK 16 the short windows tie often enough to give real symbol errors, so
// there only the model is compared.
SD_TEST(monitor_prbs, kSdSmall | kSdEarly) {
  start(bench);
  bench.stimulus = "precoded PRBS31 1+D PAM4 sigma 2, data bits inverted, EN toggled";
  bench.write_ok(kRegCtrl, kCtrlPrecode);
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.signal = SdSignal::kPam4;
  bench.precode = true;
  bench.prbs = true;
  bench.sigma = 2.0;

  // Every read of the count and the lock against the reference, until EN falls
  PrbsReference reference(bench.lanes);
  bool compare = true;
  int compared = 0;
  bench.observer = [&](const SdPortCycle& port) {
    if (port.dec_valid) reference.add(port.cycle, *port.symbols);
    if (!compare || !(port.psel && port.penable && port.pready) || port.pslverr) return;
    if (port.pwrite && port.paddr == kRegCmd && (port.pwdata & kCmdPrbsClear))
      reference.clear(port.cycle);
    if (port.pwrite) return;
    if (port.paddr == kRegPrbsErrLo) {
      uint32_t expected = static_cast<uint32_t>(reference.count(port.cycle));
      bench.expect(port.prdata == expected, "cycle %llu: PRBS_ERR_LO %u, reference %u",
                   static_cast<unsigned long long>(port.cycle), port.prdata, expected);
      ++compared;
    } else if (port.paddr == kRegPrbsStatus) {
      uint32_t expected = reference.lock(port.cycle) ? 1u : 0u;
      bench.expect(port.prdata == expected, "cycle %llu: PRBS_STATUS %u, reference %u",
                   static_cast<unsigned long long>(port.cycle), port.prdata, expected);
      ++compared;
    }
  };
  bench.traffic = true;
  bench.run(40);
  const bool exact = SD_BLOCK >= 16;
  uint32_t lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 1 || !exact, "PRBS_STATUS 0x%08X after 40 clean words", lock);
  uint32_t errors = bench.read_ok(kRegPrbsErrLo);
  bench.expect(errors == 0 || !exact, "PRBS_ERR_LO %u on a clean line", errors);

  // Data bits sent inverted are line bit errors, each counted three times.
  // They are six words apart, so every one finds the checker locked.
  const uint64_t spacing = 2ull * bench.lanes * 6 + 64;
  uint64_t first = bench.prbs_bits() + spacing;
  const int flips = 6;
  for (int k = 0; k < flips; ++k)
    bench.flip_bits.insert(first + k * spacing + bench.random_int(0, 31));
  bench.run(static_cast<int>((flips + 2) * spacing / (2 * bench.lanes)) + 20);
  drain(bench);
  errors = bench.read_ok(kRegPrbsErrLo);
  bench.expect(errors == 3u * flips || !exact,
               "PRBS_ERR_LO %u after %d line bit errors, expected %d", errors, flips, 3 * flips);
  bench.read_ok(kRegPrbsErrHi);

  // Samples moved by 32 under traffic, which the detector may or may not undo
  std::set<uint64_t> hit;
  for (int k = 0; k < 6; ++k) hit.insert(bench.words_sent + 5 + 9 * k);
  bench.edit = [&bench, &hit](std::vector<int>& samples) {
    if (hit.count(bench.words_sent) == 0) return;
    int lane = bench.random_int(0, bench.lanes - 1);
    samples[lane] += samples[lane] > 0 ? -32 : 32;
  };
  bench.traffic = true;
  bench.run(70);
  bench.edit = nullptr;
  bench.read_ok(kRegPrbsErrLo);
  bench.read_ok(kRegPrbsErrHi);

  // PRBS_CLEAR under traffic, then EN off and on
  bench.write_ok(kRegCmd, kCmdPrbsClear);
  bench.read_ok(kRegPrbsErrLo);
  bench.read_ok(kRegPrbsStatus);
  compare = false;
  bench.expect(compared >= 6, "%d reads compared with the reference", compared);
  bench.write_ok(kRegPrbsCtrl, 0);
  lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 0, "PRBS_STATUS 0x%08X with EN 0", lock);
  bench.run(20);
  bench.write_ok(kRegPrbsCtrl, 1);
  for (int k = 0; k < 8; ++k) bench.read_ok(kRegPrbsStatus);
  bench.run(20);

  // Random words break the lock, and the breaking word is counted
  bench.signal = SdSignal::kRandom;
  bench.run(2);
  bench.traffic = false;
  bench.run(bench.model.latency() + 6);
  lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 0, "PRBS_STATUS 0x%08X after random words", lock);
  bench.read_ok(kRegPrbsErrLo);
  bench.read_ok(kRegPrbsErrHi);
  bench.signal = SdSignal::kPam4;
  bench.traffic = true;
  bench.valid_ratio = 0.6;
  bench.run(200);
  bench.write_ok(kRegCtrl, 0);
  bench.run(20);
  bench.read_ok(kRegPrbsStatus);
  drain(bench);
  bench.read_ok(kRegPrbsErrLo);
  bench.expect_words(250, "PRBS");
}
