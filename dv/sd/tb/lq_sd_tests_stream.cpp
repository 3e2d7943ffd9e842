// ============================================================================
// lq_sd_tests_stream.cpp : stream, hold, full-scale and precoding tests
// ============================================================================
#include <algorithm>
#include <memory>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

// hold in runs of 1 to max_run cycles, high for about ratio of the time
std::function<bool(uint64_t)> hold_runs(SdBench& bench, double ratio, int max_run) {
  auto left = std::make_shared<int>(0);
  auto high = std::make_shared<bool>(false);
  return [&bench, left, high, ratio, max_run](uint64_t) {
    if (*left == 0) {
      *high = bench.random_real() < ratio;
      *left = bench.random_int(1, max_run);
    }
    --*left;
    return *high;
  };
}

}  // namespace

// ============================================================================
// Random traffic
// ============================================================================
SD_TEST(stream_random, kSdSmall | kSdEarly) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 2 to 12 and random bytes, valid ratio 0.3 to 1";
  bench.traffic = true;
  for (int round = 0; round < 24; ++round) {
    bench.signal = round % 4 == 3 ? SdSignal::kRandom : SdSignal::kPam4;
    bench.sigma = 2.0 + bench.random_int(0, 10);
    bench.valid_ratio = round % 3 == 0 ? 1.0 : 0.3 + 0.1 * bench.random_int(0, 6);
    bench.run(500);
  }
  drain(bench);
  bench.expect_words(6000, "random traffic");
}

// ============================================================================
// Hold
// ============================================================================
SD_TEST(stream_hold_toggle, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 5, hold in random runs, COMMIT_INTVL 2, gaps";
  bench.write_ok(kRegCommitIntvl, 2);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 9, 4));
  bench.sigma = 5.0;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  bench.hold_rule = hold_runs(bench, 0.4, 6);
  bench.run(600);

  // hold toggling every cycle, then long runs, with register reads in between
  bench.hold_rule = [](uint64_t cycle) { return (cycle & 1) != 0; };
  bench.run(200);
  bench.hold_rule = hold_runs(bench, 0.5, 40);
  for (int round = 0; round < 30; ++round) {
    bench.read_ok(kRegStatus);
    bench.read_ok(kRegUpdateCount);
    bench.read_ok(kRegCommitCount);
    bench.read_ok(kRegActiveRef0 + 4 * bench.random_int(0, kRefs - 1));
    bench.run(bench.random_int(1, 20));
  }
  bench.hold_rule = nullptr;
  drain(bench);
  bench.expect_words(700, "hold");
}

// ============================================================================
// Full scale
// ============================================================================
SD_TEST(corner_full_scale, kSdSmall) {
  start(bench);
  bench.stimulus = "+127 and -128 on every lane, grid, extreme and random references";
  bench.traffic = true;
  bench.signal = SdSignal::kConstant;
  for (int value : {127, -128, 127, -128}) {
    bench.constant = value;
    bench.run(20);
  }
  bench.signal = SdSignal::kFullScale;
  bench.run(100);
  bench.custom = [&bench](std::vector<int>& samples) {
    for (size_t n = 0; n < samples.size(); ++n) samples[n] = n & 1 ? 127 : -128;
  };
  bench.run(20);
  bench.custom = nullptr;

  // Extreme references saturate the branch metric at 127
  bench.stop_adapt();
  for (int round = 0; round < 6; ++round) {
    int set[kRefs];
    for (int i = 0; i < kRefs; ++i) {
      if (round < 2)
        set[i] = round == 0 ? 127 : -128;
      else
        set[i] = bench.random_int(0, 1) ? 127 : -128;
    }
    bench.write_set(set);
    bench.commit();
    bench.signal = round % 2 ? SdSignal::kFullScale : SdSignal::kConstant;
    bench.constant = round % 4 < 2 ? 127 : -128;
    bench.run(60);
  }
  drain(bench);
  bench.expect_words(300, "full scale");
}

// ============================================================================
// Precoding
// ============================================================================
// PRECODE written between words under traffic, on a precoded line and on a
// plain one. The first symbol after a switch uses the raw a(n - 1).
SD_TEST(precode_switch, kSdSmall) {
  start(bench);
  bench.stimulus = "precoded 1+D PAM4 sigma 3, CTRL.PRECODE toggled under traffic and gaps";
  bench.precode = true;
  bench.traffic = true;
  for (int round = 0; round < 24; ++round) {
    bench.valid_ratio = round < 12 ? 1.0 : 0.6;
    bench.run(bench.random_int(1, 30));
    bench.write_ok(kRegCtrl, (round & 1) ? 0 : kCtrlPrecode);
    bench.read_ok(kRegCtrl);
  }

  // Switch on in the cycle between two words of a burst
  bench.traffic = false;
  bench.write_ok(kRegCtrl, 0);
  for (int round = 0; round < 8; ++round) {
    uint64_t now = bench.cycle();
    for (int k = 0; k < 6; ++k) bench.send_at(now + k);
    bench.run(2 + round % 3);
    bench.write_ok(kRegCtrl, (round & 1) ? 0 : kCtrlPrecode);
    bench.run(bench.model.latency() + 4);
  }
  drain(bench);
  bench.expect_words(200, "precode switch");
}
