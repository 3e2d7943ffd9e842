// ============================================================================
// lq_tests_monitor.cpp : error monitor and PRBS checker tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <memory>

#include "lq_loops.h"

using namespace lq;
using namespace loops;

namespace {

// ----------------------------------------------------------------------------
// PRBS31 line stimulus
// ----------------------------------------------------------------------------
// Bits follow b_m = b_(m-28) XOR b_(m-31), paired first bit as MSB into Gray
// symbols. With the cold set (unity main tap, thresholds -256, 0 and 256 on
// z = 8 x) the codes below slice to their own level. A line error moves one
// sample to the neighbouring level, which flips exactly one Gray bit.
class PrbsLine {
 public:
  explicit PrbsLine(uint32_t seed) {
    for (int m = 0; m < 31; ++m) bits_.push_back(static_cast<uint8_t>((seed >> m) & 1));
  }

  void fill(std::vector<int>& samples) {
    static const int kCode[4] = {-48, -16, 16, 48};
    for (int& sample : samples) {
      int msb = next();
      int lsb = next();
      sample = kCode[lq_gray_to_level(static_cast<unsigned>(msb << 1 | lsb))];
    }
  }

  static void line_error(int& sample) { sample += sample > 0 ? -32 : 32; }

 private:
  int next() {
    size_t m = bits_.size();
    uint8_t bit = bits_[m - 28] ^ bits_[m - 31];
    bits_.push_back(bit);
    if (bits_.size() > 4096) bits_.erase(bits_.begin(), bits_.end() - 64);
    return bit;
  }
  std::vector<uint8_t> bits_;
};

struct Injection {
  uint64_t word;
  int lane;
};

}  // namespace

// ============================================================================
// PRBS checker
// ============================================================================
// Isolated line errors, 40 bits or more apart, while locked: each must count
// three. Positions cover the first and last lanes and the lanes whose later
// checks fall in the next word.
LQ_TEST(monitor_prbs_count, kBoth) {
  start(bench);
  const int lanes = bench.lanes;
  PrbsLine line(0x2B7E1516);
  std::vector<Injection> errors;
  uint64_t word = 0;
  bench.custom = [&](std::vector<int>& samples) {
    line.fill(samples);
    for (const Injection& error : errors)
      if (error.word == word) PrbsLine::line_error(samples[error.lane]);
    ++word;
  };
  bench.write_ok(kRegIrqEnable, 1u << regs::kIrqPrbsErr);
  bench.write_ok(regs::kPrbsCtrl, 1);
  bench.traffic = true;
  bench.run(30);
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 1, "PRBS_STATUS.LOCK not set on clean traffic");
  bench.expect(bench.read_ok(regs::kPrbsErrLo) == 0, "errors counted on clean traffic");
  bench.expect(!(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPrbsErr)), "PRBS_ERR set");

  // Isolated errors, three words apart
  auto inject = [&](const std::vector<int>& positions, uint64_t first) {
    for (size_t k = 0; k < positions.size(); ++k)
      errors.push_back({first + 3 * k, positions[k]});
  };
  std::vector<int> lanes_hit = {0, lanes - 1, 1, lanes - 2, lanes / 2, lanes - 14, lanes - 16, 3};
  uint64_t first = word + 4;
  inject(lanes_hit, first);
  bench.run(static_cast<int>(3 * lanes_hit.size()) + 20);
  uint32_t count = bench.read_ok(regs::kPrbsErrLo);
  bench.expect(count == 3 * lanes_hit.size(), "%u errors counted for %zu line errors", count,
               lanes_hit.size());
  bench.expect(bench.read_ok(regs::kPrbsErrHi) == 0, "PRBS_ERR_HI not the copy of bits 63:32");
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 1, "lock lost on isolated errors");
  bench.expect(bench.read_ok(kRegIrqStatus) & (1u << regs::kIrqPrbsErr), "PRBS_ERR not set");
  bench.expect(bench.harness.irq(), "irq low with PRBS_ERR enabled");

  // Two errors in one word and errors in consecutive words
  bench.write_ok(kRegCmd, regs::kCmdPrbsClear);
  bench.write_ok(kRegIrqStatus, 1u << regs::kIrqPrbsErr);
  bench.expect(bench.read_ok(regs::kPrbsErrLo) == 0, "PRBS_CLEAR left the count");
  first = word + 4;
  errors.push_back({first, 0});
  errors.push_back({first, lanes - 1});
  errors.push_back({first + 1, lanes / 2});
  errors.push_back({first + 2, 2});
  bench.run(30);
  count = bench.read_ok(regs::kPrbsErrLo);
  bench.expect(count == 12, "%u errors counted for 4 line errors 40 bits or more apart", count);

  // A burst breaks the lock; the word that breaks it is counted
  uint64_t burst = word + 4;
  auto saved = bench.custom;
  bench.custom = [&](std::vector<int>& samples) {
    saved(samples);
    if (word - 1 >= burst && word - 1 < burst + 3)
      for (int& sample : samples) sample = bench.random_int(-60, 60);
  };
  bool lost = false;
  for (int poll = 0; poll < 20; ++poll)
    if (bench.read_ok(regs::kPrbsStatus) == 0) lost = true;
  bench.expect(lost, "lock kept through a burst");
  bench.run(30);
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 1, "no relock after the burst");
  uint32_t after_burst = bench.read_ok(regs::kPrbsErrLo);
  bench.expect(after_burst > 12, "burst not counted");

  // Disabled: no lock, nothing counted, run starts again
  bench.write_ok(regs::kPrbsCtrl, 0);
  errors.push_back({word + 2, 5});
  bench.run(20);
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 0, "LOCK set while disabled");
  bench.expect(bench.read_ok(regs::kPrbsErrLo) == after_burst, "errors counted while disabled");
  bench.write_ok(regs::kPrbsCtrl, 1);
  bench.run(3);
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 0, "LOCK within four words of enabling");
  bench.run(20);
  bench.expect(bench.read_ok(regs::kPrbsStatus) == 1, "no lock after enabling");

  // Clears around errors in flight, decided by the model
  for (int round = 0; round < 12; ++round) {
    errors.push_back({word + static_cast<uint64_t>(bench.random_int(1, 8)),
                      bench.random_int(0, lanes - 1)});
    bench.run(bench.random_int(0, 12));
    bench.write_ok(kRegCmd, regs::kCmdPrbsClear);
    bench.read_ok(regs::kPrbsErrLo);
    bench.read_ok(regs::kPrbsErrHi);
    bench.run(bench.random_int(0, 4));
    bench.read_ok(regs::kPrbsErrLo);
  }
  drain(bench);
  bench.expect(bench.model.prbs_exact(), "PRBS state of the model not exact");
  bench.expect_exact(150, "prbs_count");
}

// Gapped output words: the checker follows the output words, not cycles
LQ_TEST(monitor_prbs_gaps, kBoth) {
  start(bench);
  PrbsLine line(0x6A09E667);
  uint64_t word = 0;
  int injected = 0;
  bench.custom = [&](std::vector<int>& samples) {
    line.fill(samples);
    if (word > 20 && word % 7 == 0 && injected < 10) {
      PrbsLine::line_error(samples[static_cast<int>(word % bench.lanes)]);
      ++injected;
    }
    ++word;
  };
  bench.write_ok(regs::kPrbsCtrl, 1);
  bench.traffic = true;
  bench.valid_ratio = 0.4;
  bench.run(500);
  drain(bench);
  uint32_t count = bench.read_ok(regs::kPrbsErrLo);
  bench.expect(count == 3u * injected, "%u errors counted for %d line errors", count, injected);
  bench.expect_exact(150, "prbs_gaps");
}

// EN at 0 for two cycles while words are in flight. Word A leaves the port in
// c with EN at 1 and lands after EN is back, so it starts the run again. Word
// B leaves while EN is 0 and is skipped, so A and three later clean words lock
// the checker, 4 cycles after the last of them is on the port.
LQ_TEST(monitor_prbs_enable_gap, kBoth) {
  start(bench);
  PrbsLine line(0x3C6EF372);
  bench.custom = [&line](std::vector<int>& samples) { line.fill(samples); };
  uint64_t last_output = 0;
  bench.observer = [&last_output](const LqPortCycle& port) {
    if (port.dec_valid) last_output = port.cycle;
  };

  auto write_at = [&bench](uint64_t access, uint32_t data) {
    bench.run_until(access - 1);
    bench.write_ok(regs::kPrbsCtrl, data);
    bench.expect(bench.harness.last_access_cycle() == access, "PRBS_CTRL write not in cycle %llu",
                 static_cast<unsigned long long>(access));
  };
  auto read_at = [&bench](uint64_t access) {
    bench.run_until(access - 1);
    uint32_t value = bench.read_ok(regs::kPrbsStatus);
    bench.expect(bench.harness.last_access_cycle() == access, "PRBS_STATUS read not in cycle %llu",
                 static_cast<unsigned long long>(access));
    return value;
  };

  // Port latency of a lone word
  bench.write_ok(regs::kPrbsCtrl, 1);
  uint64_t lone = bench.cycle() + 2;
  bench.valid_cycles.insert(lone);
  bench.run_until(lone + 40);
  const uint64_t latency = last_output - lone;

  for (int round = 0; round < 6; ++round) {
    // Lock on words 8 cycles apart
    uint64_t base = bench.cycle() + 2;
    for (int w = 0; w < 8; ++w) bench.valid_cycles.insert(base + 8 * w);
    bench.run_until(base + 56 + latency + 6);
    bench.expect(bench.read_ok(regs::kPrbsStatus) == 1, "round %d: no lock before EN falls", round);

    // A in c on the port, B in c + 1 or c + 2, C1 to C3 from c + 10
    uint64_t a = bench.cycle() + 4;
    uint64_t c = a + latency;
    bool with_b = round % 3 != 2;
    bench.valid_cycles.insert(a);
    if (with_b) bench.valid_cycles.insert(a + 1 + round % 2);
    uint64_t tail[3];
    for (int k = 0; k < 3; ++k) {
      tail[k] = a + 10 + 8 * k;
      bench.valid_cycles.insert(tail[k]);
    }
    write_at(c, 0);
    write_at(c + 2, 1);

    uint64_t locked = tail[2] + latency + 4;
    uint32_t early = read_at(locked - 1);
    uint32_t lock = read_at(locked + 1);
    bench.expect(early == 0 && lock == 1,
                 "round %d, word B %s: PRBS_STATUS %u before and %u after the last word lands", round,
                 with_b ? (round % 2 ? "in c + 2" : "in c + 1") : "absent", early, lock);
    bench.run(10);
  }
  bench.custom = nullptr;
  bench.observer = nullptr;
  drain(bench);
  bench.expect_exact(40, "prbs_enable_gap");
}

// ============================================================================
// Error power and histogram
// ============================================================================
// Windows of the adapted link; each set of copies is read right after the
// window ends, so it is consistent, and the checker compares every read.
LQ_TEST(monitor_errpow_hist, kBoth) {
  start(bench);
  const channel_model::NoiseLevel& level = open_link(bench, "500m", 4, 1.0, 41);
  bench.write_ok(regs::kPhaseCode, level.phase_code);
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptGroups);
  bench.run(words_for(bench, 3000));
  bench.write_ok(regs::kAdaptCtrl, regs::kAdaptRun | regs::kAdaptTrack | regs::kAdaptGroups);

  const uint32_t window = 400;
  bench.write_ok(regs::kMonWindow, window);
  bench.write_ok(regs::kMonCtrl, 1);
  uint32_t windows = bench.read_ok(regs::kMonCount);
  const int rounds = bench.lanes >= 160 ? 3 : 6;
  double snr_sum = 0.0;
  int snr_count = 0;
  for (int round = 0; round < rounds; ++round) {
    int polls = 0;
    while (bench.read_ok(regs::kMonCount) == windows && polls++ < 400) {
    }
    bench.expect(polls < 400, "round %d: MON_COUNT stuck at %u", round, windows);
    uint32_t now = bench.read_ok(regs::kMonCount);
    bench.expect(now == windows + 1, "round %d: MON_COUNT from %u to %u", round, windows, now);
    windows = now;

    uint64_t power[kLevels];
    uint32_t count[kLevels];
    uint32_t total = 0;
    for (int s = 0; s < kLevels; ++s) {
      uint32_t low = bench.read_ok(regs::kErrPow0Lo + 8 * s);
      uint32_t high = bench.read_ok(regs::kErrPow0Lo + 8 * s + 4);
      power[s] = (static_cast<uint64_t>(high) << 32) | low;
      count[s] = bench.read_ok(regs::kErrCnt0 + 4 * s);
      total += count[s];
    }
    uint32_t bins = 0;
    for (int b = 0; b < regs::kHistBins; ++b) bins += bench.read_ok(regs::kHist0 + 4 * b);
    bench.expect(bench.read_ok(regs::kMonCount) == windows, "round %d: window ended while reading",
                 round);
    bench.expect(total == window, "round %d: ERRCNT sum %u for a window of %u", round, total,
                 window);
    bench.expect(bins == window, "round %d: histogram sum %u for a window of %u", round, bins,
                 window);

    // SNR of the inner levels against the level spacing
    int levels[kLevels];
    read_levels(bench, levels);
    for (int s = 1; s <= 2; ++s)
      if (count[s]) {
        double spacing = (levels[3] - levels[0]) / 3.0;
        double mse = static_cast<double>(power[s]) / count[s];
        if (mse > 0) {
          snr_sum += 10 * std::log10(spacing * spacing / mse);
          ++snr_count;
        }
      }
  }

  // Disabled: copies and MON_COUNT keep their values
  bench.write_ok(regs::kMonCtrl, 0);
  uint32_t copy = bench.read_ok(regs::kErrCnt0 + 4);
  bench.run(2 * window);
  bench.expect(bench.read_ok(regs::kMonCount) == windows, "MON_COUNT moved while disabled");
  bench.expect(bench.read_ok(regs::kErrCnt0 + 4) == copy, "copy changed while disabled");

  // A window shortened below its running count ends at the next word
  bench.write_ok(regs::kMonCtrl, 1);
  bench.run(100);
  bench.write_ok(regs::kMonWindow, 20);
  bench.run(8);
  bench.expect(bench.read_ok(regs::kMonCount) == windows + 1, "shortened window did not end");
  bench.run(30);
  for (int s = 0; s < kLevels; ++s) bench.read_ok(regs::kErrPow0Lo + 8 * s);
  lq_result("monitor %s: %d windows of %u words, inner-level SNR %.2f dB (serial reference %.2f "
            "dB)",
            config(bench), rounds, window, snr_count ? snr_sum / snr_count : 0.0, level.snr_db);
  bench.expect_exact(static_cast<uint64_t>(words_for(bench, 3000)), "errpow_hist");
  drain(bench);
}
