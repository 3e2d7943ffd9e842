// ============================================================================
// lq_tests_cover.cpp : directed tests for lines the other tests miss
// ============================================================================
#include <algorithm>

#include "lq_bench.h"
#include "lq_tb_regs.h"

using namespace lq;

// ----------------------------------------------------------------------------
// Loss of signal at LOS_LEVEL 0
// ----------------------------------------------------------------------------
// Every sample reaches a level of 0, also a negative one, so the first full
// window clears los and no later window sets it.
LQ_TEST(los_level_zero, kBoth) {
  start(bench);
  const int window = 4;
  bench.write_ok(kRegLosLevel, 0);
  bench.write_ok(kRegLosWindow, window);
  bench.write_ok(kRegLosOn, bench.lanes * window / 4);
  bench.write_ok(kRegLosOff, bench.lanes * window / 2);
  bench.soft_reset();

  bench.signal = LqSignal::kQuiet;
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  bench.run(8 * window + 20);
  bench.expect(!bench.harness.los(), "los still 1 with every sample at LOS_LEVEL 0");

  bool raised = false;
  for (int cycle = 0; cycle < 40 * window; ++cycle) {
    bench.run(1);
    raised |= bench.harness.los();
  }
  bench.expect(!raised, "los set again on quiet words at LOS_LEVEL 0");
  bench.expect_exact(20 * window, "los_level_zero");
  drain(bench);
}

// ----------------------------------------------------------------------------
// Histogram bin at its top value
// ----------------------------------------------------------------------------
// A constant stream puts every word of a window in one bin. The window is
// longer than a 16-bit bin can count, so that bin must stop at 0xFFFF. The
// monitor starts after the FFE history has filled, because the first word
// after reset still sees zeros in its low lanes.
LQ_TEST(monitor_hist_saturation, kBoth | kNarrow) {
  start(bench);
  const uint32_t window = 0x12000;
  bench.custom = [](std::vector<int>& samples) { std::fill(samples.begin(), samples.end(), 20); };
  bench.traffic = true;
  bench.run(20);
  bench.write_ok(regs::kMonWindow, window);
  bench.write_ok(regs::kMonCtrl, 1);
  uint32_t windows = bench.read_ok(regs::kMonCount);
  bench.run(static_cast<int>(window) + 64);
  bench.expect(bench.read_ok(regs::kMonCount) == windows + 1, "no window ended after %u words",
               window);

  uint32_t full = 0;
  uint32_t rest = 0;
  for (int bin = 0; bin < regs::kHistBins; ++bin) {
    uint32_t count = bench.read_ok(regs::kHist0 + 4 * bin);
    if (count == 0xFFFF)
      ++full;
    else
      rest += count;
  }
  bench.expect(full == 1 && rest == 0, "%u bins at 0xFFFF and %u words in the others", full,
               rest);
  bench.expect_exact(window, "monitor_hist_saturation");
  drain(bench);
}
