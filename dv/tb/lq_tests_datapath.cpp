// ============================================================================
// lq_tests_datapath.cpp : traffic, coefficient and decision tests
// ============================================================================
#include <algorithm>
#include <cstdlib>

#include "lq_bench.h"

using namespace lq;

// ============================================================================
// Helpers
// ============================================================================
namespace {

// Traffic length in cycles, shorter at full size
int cycles_for(const LqBench& bench, int small) { return bench.lanes >= 160 ? small / 2 : small; }

void set_main_pos(LqBench& bench, int main_pos) {
  bench.write_ok(kRegMainPos, main_pos);
  bench.soft_reset();
}

void random_trims(LqBench& bench, int span) {
  for (int r = 0; r < 4; ++r) {
    uint32_t value = 0;
    for (int b = 0; b < 4; ++b)
      value |= (static_cast<uint32_t>(bench.random_int(-span, span)) & 0x7F) << (8 * b);
    bench.write_ok(kRegTrim0 + 4 * r, value);
  }
}

// Serial equalizer written apart from the model: plain loops over the
// stream of trimmed samples, compared at the scale of h1. Returns the
// decision of sample m.
struct SerialReference {
  std::vector<int> x;
  int coef[15] = {};
  int thr[3] = {};
  int h1 = 0;
  int main_pos = 2;
  bool dfe = false;

  int sample(long k) const { return k < 0 || k >= static_cast<long>(x.size()) ? 0 : x[k]; }

  std::vector<int> decide(long count) const {
    std::vector<int> levels;
    int previous = 0;
    for (long m = -main_pos; m < count - main_pos; ++m) {
      long sum = 0;
      for (int i = 0; i < 15; ++i) sum += static_cast<long>(coef[i]) * sample(m + main_pos - i);
      long z = (sum + 8) >> 4;
      if (z > 511) z = 511;
      if (z < -512) z = -512;
      int level = 0;
      for (int j = 0; j < 3; ++j) {
        static const int amplitude[4] = {-3, -1, 1, 3};
        long threshold = long(lq::kH1Scale) * thr[j] + (dfe ? h1 * amplitude[previous] : 0);
        if (long(lq::kH1Scale) * z >= threshold) ++level;
      }
      levels.push_back(level);
      previous = level;
    }
    return levels;
  }
};

}  // namespace

// ============================================================================
// Random traffic against the model
// ============================================================================
LQ_TEST(traffic_random, kBoth) {
  start(bench);
  int main_pos = bench.random_int(1, 4);
  set_main_pos(bench, main_pos);
  random_trims(bench, 6);
  bench.random_set(main_pos);

  bench.signal = LqSignal::kRandom;
  bench.valid_ratio = 0.7;
  bench.traffic = true;
  int total = cycles_for(bench, 24000);
  for (int block = 0; block < 6; ++block) {
    bench.run(total / 6);
    bench.random_set(main_pos);
  }
  drain(bench);
  bench.expect(bench.checker.words_compared() > static_cast<uint64_t>(total / 2),
               "only %llu words compared",
               static_cast<unsigned long long>(bench.checker.words_compared()));
}

// Cold start at every main tap position, loaded by a soft reset
LQ_TEST(main_pos_all, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  for (int main_pos = 1; main_pos <= 4; ++main_pos) {
    set_main_pos(bench, main_pos);
    bench.expect(bench.read_ok(kRegActiveC0 + 4 * main_pos) == kUnity,
                 "P=%d: active main tap is not unity after cold start", main_pos);
    bench.valid_ratio = 0.8;
    bench.traffic = true;
    bench.run(cycles_for(bench, 2000));
    bench.random_set(main_pos);
    bench.run(cycles_for(bench, 2000));
    drain(bench);
  }
}

// Full-scale codes on every tap with extreme coefficients
LQ_TEST(full_scale_extreme, kBoth) {
  start(bench);
  int rails[2] = {0, 0};
  bench.model.set_word_hook([&](const LqWord& word) {
    for (int z : word.z) {
      if (z == 511) ++rails[1];
      if (z == -512) ++rails[0];
    }
  });

  // All taps at the same extreme, same-sign blocks of samples
  for (int pattern = 0; pattern < 4; ++pattern) {
    int coef = (pattern & 1) ? 255 : -256;
    for (int i = 0; i < kTaps; ++i) bench.write_shadow_coef(i, coef);
    bench.commit();
    bench.custom = [&](std::vector<int>& samples) {
      int value = bench.random_int(0, 1) ? 63 : -64;
      for (int& sample : samples) sample = value;
      if (bench.random_int(0, 3) == 0)
        for (int& sample : samples) sample = bench.random_int(0, 1) ? 63 : -64;
    };
    bench.traffic = true;
    bench.valid_ratio = 0.9;
    bench.run(cycles_for(bench, 1500));
    drain(bench);
  }

  // Alternating signs against alternating coefficients
  bench.custom = nullptr;
  bench.signal = LqSignal::kFullScale;
  for (int round = 0; round < 4; ++round) {
    bench.random_set(2, true);
    bench.traffic = true;
    bench.run(cycles_for(bench, 1000));
  }
  drain(bench);
  bench.expect(rails[0] > 0 && rails[1] > 0, "z never reached both rails (%d low, %d high)",
               rails[0], rails[1]);
}

// Sparse valid words; the last P decisions of a word wait for the next one
LQ_TEST(valid_gaps_tail, kBoth) {
  start(bench);
  int main_pos = bench.random_int(3, 4);
  set_main_pos(bench, main_pos);
  bench.random_set(main_pos);
  bench.signal = LqSignal::kPam4;
  bench.valid_ratio = 0.15;
  bench.traffic = true;
  bench.run(cycles_for(bench, 12000));

  // Single words far apart
  bench.traffic = false;
  for (int word = 0; word < 20; ++word) {
    bench.valid_cycles.insert(bench.cycle() + 1);
    bench.run(bench.random_int(1, 3 * bench.model.latency()));
  }
  drain(bench);
}

// ============================================================================
// Commits
// ============================================================================
// Every valid word carries its own set; then a back-to-back stream
LQ_TEST(commit_consecutive, kBoth) {
  start(bench);
  bench.signal = LqSignal::kPam4;
  bench.traffic = false;
  for (int word = 0; word < 40; ++word) {
    bench.write_shadow_coef(bench.random_int(0, 14), bench.random_int(-40, 40));
    int t1 = bench.random_int(-30, 30);
    bench.write_shadow_thr(bench.random_int(0, 2), t1 + 200 * bench.random_int(-1, 1));
    if (bench.dfe) bench.write_shadow_h1(bench.random_int(-80 * kH1Scale, 80 * kH1Scale));
    bench.valid_cycles.insert(bench.cycle() + 1);
    bench.commit();
  }
  bench.run(12);

  bench.traffic = true;
  bench.valid_ratio = 1.0;
  for (int word = 0; word < 40; ++word) {
    if (bench.dfe)
      bench.write_shadow_h1(bench.random_int(-80 * kH1Scale, 80 * kH1Scale));
    else
      bench.write_shadow_thr(1, bench.random_int(-30, 30));
    bench.commit();
  }
  drain(bench);
  bench.expect(bench.read_ok(kRegCommitCount) == 80, "COMMIT_COUNT is not 80");
}

// Shadow writes and a second commit are refused while a commit waits for
// its word
LQ_TEST(commit_pending_refusal, kBoth) {
  start(bench);
  bench.write_shadow_coef(0, 17);
  bench.commit();
  bench.run(3);
  bench.expect(bench.read_ok(kRegStatus) & kStatusPending, "STATUS.PENDING is 0 while pending");
  bench.expect(bench.write(kRegShadowC0 + 4, 5), "shadow write accepted while pending");
  bench.expect(bench.write(kRegShadowT0, 5), "threshold write accepted while pending");
  bench.expect(bench.write(kRegCmd, kCmdCommit), "second commit accepted while pending");
  bench.expect(bench.write(kRegCmd, kCmdCommit | kCmdSatClear),
               "commit with SAT_CLEAR accepted while pending");
  bench.expect(bench.read_ok(kRegShadowC0 + 4) == 0, "refused shadow write took effect");

  bench.valid_cycles.insert(bench.cycle());
  bench.run(3);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusPending), "STATUS.PENDING stuck after word");
  bench.expect(bench.read_ok(kRegCommitCount) == 1, "COMMIT_COUNT is not 1");
  bench.expect(bench.read_ok(kRegActiveC0) == 17, "ACTIVE_C0 is not the committed 17");
  bench.write_ok(kRegShadowC0 + 4, 5);
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.run(40);
  drain(bench);
}

// Software commit while loss of signal is asserted
LQ_TEST(commit_during_los, kBoth) {
  start(bench);
  bench.signal = LqSignal::kQuiet;
  bench.traffic = true;
  bench.run(100);
  bench.expect(bench.harness.los(), "los is 0 on a quiet input");
  bench.random_set(2);
  bench.run(40);
  bench.random_set(2);
  drain(bench);
  bench.expect(bench.read_ok(kRegCommitCount) == 2, "commits during los did not apply");
}

// Software commit accepted in the cycle that los rises. A first run finds
// that cycle on the port, and a second run with the same seed and accesses
// places the commit access in it.
LQ_TEST(commit_los_rising, kBoth) {
  auto run = [&](uint64_t commit_at) {
    LqBench local(4321);
    start(local);
    local.write_ok(kRegLosWindow, 4);
    local.write_ok(kRegLosOn, local.lanes);
    local.write_ok(kRegLosOff, 2 * local.lanes);
    local.soft_reset();
    local.signal = LqSignal::kPam4;
    local.traffic = true;
    local.run(40);
    bench.expect(!local.harness.los(), "los did not fall on a loud input");
    local.write_shadow_coef(1, 30);
    local.write_shadow_thr(1, 12);
    local.signal = LqSignal::kQuiet;

    uint64_t rise = 0;
    if (commit_at) {
      local.run_until(commit_at - 1);
      local.commit();
      bench.expect(local.harness.last_access_cycle() == commit_at, "commit access not aligned");
      bench.expect(local.harness.los(), "los not 1 in the commit access cycle");
    } else {
      for (int i = 0; i < 60 && !rise; ++i) {
        local.run(1);
        if (local.harness.los()) rise = local.cycle() - 1;
      }
    }
    local.run(20);
    drain(local);
    if (commit_at) {
      bench.expect(local.read_ok(kRegCommitCount) == 1, "commit at the los rise did not apply");
      bench.expect(local.read_ok(kRegActiveC0 + 4) == 30, "ACTIVE_C1 is not 30");
    }
    std::vector<std::string> lines;
    local.summary(lines);
    bench.expect(local.passed(), "run with the commit at %llu: %s",
                 static_cast<unsigned long long>(commit_at),
                 lines.empty() ? "" : lines.front().c_str());
    return rise;
  };
  const uint64_t rise = run(0);
  bench.expect(rise != 0, "los never rose on the quiet input");
  if (rise) run(rise);
}

// ============================================================================
// Tap gating
// ============================================================================
LQ_TEST(tap_gating, kBoth) {
  start(bench);
  const int main_pos = 2;
  bench.write_ok(kRegGateThresh, 10);
  bench.write_ok(kRegGateCtrl, 1);

  // Shadow values against threshold 10, main tap small on purpose
  const int values[15] = {9, 10, -10, -9, 0, 11, -11, 100, 1, -1, 50, 3, -3, 9, -200};
  int shadow[15];
  for (int i = 0; i < kTaps; ++i) shadow[i] = i == main_pos ? 5 : values[i];
  for (int i = 0; i < kTaps; ++i) bench.write_shadow_coef(i, shadow[i]);
  bench.commit();
  uint32_t expected = 0;
  for (int i = 0; i < kTaps; ++i)
    if (i != main_pos && std::abs(shadow[i]) < 10) expected |= 1u << i;
  bench.signal = LqSignal::kRandom;
  bench.traffic = true;
  bench.run(50);
  bench.expect(bench.read_ok(kRegShadowGated) == expected, "SHADOW_GATED wrong after commit");
  bench.expect(bench.read_ok(kRegActiveGated) == expected, "ACTIVE_GATED wrong after commit");
  bench.expect(bench.read_ok(kRegActiveC0) == 0, "gated ACTIVE_C0 reads non-zero");
  bench.expect(bench.read_ok(kRegActiveC0 + 4 * main_pos) == 5, "main tap gated");
  bench.run(50);

  // Gated taps stay gated when their shadow grows
  bench.write_shadow_coef(0, 120);
  bench.commit();
  bench.run(30);
  bench.expect(bench.read_ok(kRegActiveGated) & 1, "tap 0 left gating without a clear");

  // Clear, then the next commit evaluates again
  bench.write_ok(kRegCmd, kCmdGateClear);
  bench.expect(bench.read_ok(kRegShadowGated) == 0, "GATE_CLEAR left shadow flags");
  bench.expect(bench.read_ok(kRegActiveGated) == expected, "GATE_CLEAR changed active flags");
  bench.commit();
  bench.run(30);
  bench.expect(!(bench.read_ok(kRegActiveGated) & 1), "tap 0 still gated after clear");

  // Boundary at the top of the threshold range, -256 has magnitude 256
  bench.write_ok(kRegGateThresh, 255);
  bench.write_ok(kRegCmd, kCmdGateClear);
  bench.write_shadow_coef(3, -256);
  bench.write_shadow_coef(4, 254);
  bench.write_shadow_coef(5, 255);
  bench.commit();
  bench.run(30);
  uint32_t gated = bench.read_ok(kRegActiveGated);
  bench.expect(!(gated & (1u << 3)), "-256 gated under threshold 255");
  bench.expect(gated & (1u << 4), "254 not gated under threshold 255");
  bench.expect(!(gated & (1u << 5)), "255 gated under threshold 255");
  bench.expect(!(gated & (1u << main_pos)), "main tap gated");

  // MAIN_POS written without a cold start: the latched P stays ungated
  bench.write_ok(kRegMainPos, 4);
  bench.write_ok(kRegCmd, kCmdGateClear);
  bench.write_shadow_coef(main_pos, 1);
  bench.write_shadow_coef(4, 1);
  bench.commit();
  bench.run(30);
  gated = bench.read_ok(kRegActiveGated);
  bench.expect(!(gated & (1u << main_pos)), "latched main tap gated after MAIN_POS write");
  bench.expect(gated & (1u << 4), "tap 4 spared by a MAIN_POS not yet loaded");

  // Disabled gating commits every tap
  bench.write_ok(kRegGateCtrl, 0);
  bench.commit();
  bench.run(30);
  bench.expect(bench.read_ok(kRegActiveGated) == 0, "gating disabled but taps gated");
  bench.expect(bench.read_ok(kRegShadowGated) == 0, "gating disabled but shadow flags set");
  drain(bench);
}

// ============================================================================
// Trims and full-scale codes
// ============================================================================
LQ_TEST(trim_full_scale, kBoth) {
  start(bench);
  bench.write_ok(kRegIrqEnable, 1u << kIrqSat);

  // Extreme trims on some sub-ADCs, random on the others
  bench.write_ok(kRegTrim0, 0x3F | (0x40 << 8) | (0x01 << 16) | (0x7F << 24));
  random_trims(bench, 64);
  bench.write_ok(kRegTrim0 + 4, 0x3F | (0x40 << 8));
  bench.signal = LqSignal::kRandom;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  bench.run(cycles_for(bench, 800));
  bench.signal = LqSignal::kFullScale;
  bench.run(cycles_for(bench, 200));
  drain(bench);
  bench.run(10);
  bench.expect(bench.read_ok(kRegIrqStatus) & (1u << kIrqSat), "IRQ SAT not set");
  bench.expect(bench.harness.irq(), "irq pin low with SAT enabled and set");

  // Count of a known number of full-scale samples
  bench.write_ok(kRegCmd, kCmdSatClear);
  bench.write_ok(kRegIrqStatus, 1u << kIrqSat);
  bench.run(10);
  bench.expect(bench.read_ok(kRegSatCount) == 0, "SAT_COUNT not 0 after clear");
  bench.expect(!(bench.read_ok(kRegIrqStatus) & (1u << kIrqSat)), "IRQ SAT not cleared");
  int expected = 0;
  bench.custom = [&](std::vector<int>& samples) {
    for (int& sample : samples) {
      int pick = bench.random_int(0, 9);
      sample = pick == 0 ? 63 : (pick == 1 ? -64 : bench.random_int(-63, 62));
      if (sample == 63 || sample == -64) ++expected;
    }
  };
  for (int word = 0; word < 25; ++word) bench.valid_cycles.insert(bench.cycle() + 2 * word);
  bench.run(60);
  bench.expect(static_cast<int>(bench.read_ok(kRegSatCount)) == expected,
               "SAT_COUNT differs from %d full-scale samples sent", expected);

  // Clears and reads under traffic, bounds from the model
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  for (int round = 0; round < 20; ++round) {
    bench.run(bench.random_int(0, 12));
    bench.write_ok(kRegCmd, kCmdSatClear);
    for (int read = 0; read < 4; ++read) bench.read_ok(kRegSatCount);
  }
  bench.custom = nullptr;
  drain(bench);
}

// ============================================================================
// Decisions
// ============================================================================
// The decision of the last lane decides the first lane of the next word
LQ_TEST(dfe_carry_flip, kDfe) {
  start(bench);
  const int main_pos = 2;
  const int lanes = bench.lanes;
  bench.write_shadow_h1(100 * kH1Scale + 2);
  bench.commit();
  bench.run(4);

  // Last-lane sample alternates sign, the next word's first symbol is zero
  int flips = 0;
  int previous_carry = -1;
  bench.model.set_word_hook([&](const LqWord& word) {
    if (previous_carry >= 0 && word.carry_in != previous_carry) ++flips;
    previous_carry = word.carry_in;
  });
  uint64_t word_number = 0;
  bench.custom = [&](std::vector<int>& samples) {
    std::fill(samples.begin(), samples.end(), 0);
    int sign = (word_number / 2) % 2 ? 1 : -1;
    samples[lanes - 1 - main_pos] = 20 * sign;
    ++word_number;
  };
  bench.keep_stream = true;
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  std::vector<std::vector<uint8_t>> outputs;
  bench.harness.set_sink([&](const std::vector<uint8_t>& levels) { outputs.push_back(levels); });
  bench.run(cycles_for(bench, 4000));
  drain(bench);
  bench.expect(flips > 10, "carry flipped only %d times", flips);

  SerialReference serial;
  serial.x = bench.sent_stream;
  serial.coef[main_pos] = kUnity;
  serial.thr[0] = -256;
  serial.thr[2] = 256;
  serial.h1 = 100 * kH1Scale + 2;
  serial.main_pos = main_pos;
  serial.dfe = true;
  std::vector<int> expected = serial.decide(static_cast<long>(outputs.size()) * lanes);
  int wrong = 0;
  for (size_t w = 0; w < outputs.size(); ++w)
    for (int n = 0; n < lanes; ++n)
      if (outputs[w][n] != expected[w * lanes + n]) ++wrong;
  bench.expect(wrong == 0, "%d decisions differ from the serial recursion", wrong);
}

// With coefficients frozen, every lane equals the serial convolution
LQ_TEST(serial_invariant, kBoth) {
  start(bench);
  int main_pos = bench.random_int(1, 4);
  set_main_pos(bench, main_pos);
  int trims[16];
  for (int r = 0; r < 4; ++r) {
    uint32_t value = 0;
    for (int b = 0; b < 4; ++b) {
      trims[4 * r + b] = bench.random_int(-5, 5);
      value |= (static_cast<uint32_t>(trims[4 * r + b]) & 0x7F) << (8 * b);
    }
    bench.write_ok(kRegTrim0 + 4 * r, value);
  }

  SerialReference serial;
  serial.main_pos = main_pos;
  serial.dfe = bench.dfe;
  for (int i = 0; i < 15; ++i) {
    serial.coef[i] = i == main_pos ? bench.random_int(100, 150) : bench.random_int(-20, 20);
    bench.write_shadow_coef(i, serial.coef[i]);
  }
  serial.thr[0] = -200 + bench.random_int(-30, 30);
  serial.thr[1] = bench.random_int(-30, 30);
  serial.thr[2] = 200 + bench.random_int(-30, 30);
  for (int j = 0; j < 3; ++j) bench.write_shadow_thr(j, serial.thr[j]);
  if (bench.dfe) {
    serial.h1 = bench.random_int(-40 * kH1Scale, 40 * kH1Scale);
    bench.write_shadow_h1(serial.h1);
  }

  // Gating is on after reset and would zero a tap below GATE_THRESH
  bench.write_ok(kRegGateCtrl, 0);
  bench.commit();
  bench.run(4);

  std::vector<std::vector<uint8_t>> outputs;
  bench.harness.set_sink([&](const std::vector<uint8_t>& levels) { outputs.push_back(levels); });
  bench.keep_stream = true;
  bench.signal = LqSignal::kPam4;
  bench.traffic = true;
  bench.valid_ratio = 0.75;
  bench.run(cycles_for(bench, 12000));
  drain(bench);

  for (size_t k = 0; k < bench.sent_stream.size(); ++k) {
    int x = bench.sent_stream[k] - trims[k % 16];
    serial.x.push_back(x < -64 ? -64 : (x > 63 ? 63 : x));
  }
  std::vector<int> expected = serial.decide(static_cast<long>(outputs.size()) * bench.lanes);
  int wrong = 0;
  for (size_t w = 0; w < outputs.size(); ++w)
    for (int n = 0; n < bench.lanes; ++n)
      if (outputs[w][n] != expected[w * bench.lanes + n]) ++wrong;
  bench.expect(!outputs.empty(), "no output words");
  bench.expect(outputs.size() * bench.lanes == bench.sent_stream.size(),
               "%zu words out for %zu in", outputs.size(),
               bench.sent_stream.size() / bench.lanes);
  bench.expect(wrong == 0, "%d decisions differ from the serial equalizer", wrong);
}

// ============================================================================
// Latency
// ============================================================================
LQ_TEST(latency, kBoth) {
  start(bench);
  const int latency_max = bench.dfe ? 9 : 6;
  const int limit = bench.dfe ? 16 : 10;
  std::vector<uint64_t> in_cycles;
  std::vector<uint64_t> out_cycles;
  bench.custom = [&](std::vector<int>& samples) {
    in_cycles.push_back(bench.harness.cycle());
    for (int& sample : samples) sample = bench.random_int(-30, 30);
  };
  bench.harness.set_sink(
      [&](const std::vector<uint8_t>&) { out_cycles.push_back(bench.harness.cycle()); });

  // Word latency, and the tail that waits for the next word
  auto measure = [&](uint64_t& word_max, uint64_t& tail_max) {
    word_max = 0;
    tail_max = 0;
    for (size_t w = 0; w < out_cycles.size() && w < in_cycles.size(); ++w) {
      word_max = std::max(word_max, out_cycles[w] - in_cycles[w]);
      if (w + 1 < out_cycles.size())
        tail_max = std::max(tail_max, out_cycles[w + 1] - in_cycles[w]);
    }
  };

  bench.traffic = true;
  bench.valid_ratio = 1.0;
  bench.run(200);
  drain(bench);
  uint64_t word_max, tail_max;
  measure(word_max, tail_max);
  bench.expect(out_cycles.size() == in_cycles.size(), "continuous: %zu words out for %zu in",
               out_cycles.size(), in_cycles.size());
  bench.expect(tail_max == static_cast<uint64_t>(latency_max),
               "continuous latency with tail %llu, expected %d",
               static_cast<unsigned long long>(tail_max), latency_max);
  lq_result("latency %s%d continuous %llu cycles with the P-symbol tail (limit %d)",
            bench.dfe ? "dfe" : "ffe", bench.lanes, static_cast<unsigned long long>(tail_max),
            limit);

  in_cycles.clear();
  out_cycles.clear();
  bench.traffic = true;
  bench.valid_ratio = 0.4;
  bench.run(400);
  drain(bench);
  measure(word_max, tail_max);
  bench.expect(word_max == static_cast<uint64_t>(latency_max - 1),
               "gapped word latency %llu, expected %d",
               static_cast<unsigned long long>(word_max), latency_max - 1);
  lq_result("latency %s%d gapped %llu cycles, tail waits for the next valid word",
            bench.dfe ? "dfe" : "ffe", bench.lanes, static_cast<unsigned long long>(word_max));
  bench.expect(tail_max >= static_cast<uint64_t>(latency_max), "gapped stream had no gaps");
}

// Thresholds and h1 over their whole ranges, unsorted, so the adjusted
// thresholds reach both ends of their 12-bit range
LQ_TEST(extreme_thresholds, kBoth) {
  start(bench);
  bench.signal = LqSignal::kRandom;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  for (int round = 0; round < 12; ++round) {
    for (int j = 0; j < kThr; ++j) {
      int pick = bench.random_int(0, 3);
      int value = pick == 0 ? -512 : (pick == 1 ? 511 : bench.random_int(-512, 511));
      bench.write_shadow_thr(j, value);
    }
    if (bench.dfe) {
      int pick = bench.random_int(0, 3);
      const int top = (1 << (kH1W - 1)) - 1;
      bench.write_shadow_h1(pick == 0 ? -top - 1 : (pick == 1 ? top : bench.random_int(-top - 1, top)));
    }
    for (int i = 0; i < kTaps; ++i) bench.write_shadow_coef(i, bench.random_int(-256, 255));
    bench.commit();
    bench.run(cycles_for(bench, 400));
  }
  drain(bench);
}
