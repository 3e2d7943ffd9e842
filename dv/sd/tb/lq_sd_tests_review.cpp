// ============================================================================
// lq_sd_tests_review.cpp : tests of the review cases SD1 to SD5
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <functional>
#include <memory>
#include <vector>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

int level_of(const SdBench& bench, int lane) {
  return sd_gray_to_level(bench.harness.symbols()[lane]);
}

// Bursts of 1 to max_burst words and gaps of 1 to max_gap cycles
std::function<bool(uint64_t)> burst_rule(SdBench& bench, int max_burst, int max_gap) {
  auto left = std::make_shared<int>(0);
  auto valid = std::make_shared<bool>(false);
  return [&bench, left, valid, max_burst, max_gap](uint64_t) {
    if (*left == 0) {
      *valid = !*valid;
      *left = *valid ? bench.random_int(1, max_burst) : bench.random_int(1, max_gap);
    }
    --*left;
    return *valid;
  };
}

// Line levels of the stream against the output lanes, lane n of output word
// W deciding stream index LANES x W + n - H
struct AlignCheck {
  uint64_t word = 0;
  uint64_t wrong = 0;
  uint64_t compared = 0;
  void add(const SdBench& bench) {
    for (int n = 0; n < bench.lanes; ++n) {
      int64_t index = static_cast<int64_t>(word) * bench.lanes + n - bench.half;
      if (index < 0 || index >= static_cast<int64_t>(bench.sent_levels.size())) continue;
      ++compared;
      wrong += level_of(bench, n) != bench.sent_levels[index];
    }
    ++word;
  }
};

void read_both_sets(SdBench& bench) {
  for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
  for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegActiveRef0 + 4 * i);
}

}  // namespace

// ============================================================================
// SD1: streams across words and gaps
// ============================================================================
SD_TEST(sd1_back_to_back, kSdEvery | kSdEarly) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 3 on every cycle, then random bytes, adaptation from reset";
  bench.traffic = true;
  int words = words_for(2000);
  bench.run(words);
  bench.signal = SdSignal::kRandom;
  bench.run(words / 4);
  drain(bench);
  bench.expect_words(words + words / 4 - 2, "back-to-back");
}

SD_TEST(sd1_gapped, kSdEvery | kSdEarly) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 3 in bursts of 1 to 4 words with gaps of 1 to L + 4 cycles";
  bench.valid_rule = burst_rule(bench, 4, bench.model.latency() + 4);
  bench.run(words_for(3000));

  // Single words between long gaps, so every tail waits alone
  bench.valid_rule = burst_rule(bench, 1, 2 * bench.model.latency());
  bench.run(words_for(2000));
  bench.signal = SdSignal::kRandom;
  bench.valid_ratio = 0.5;
  bench.valid_rule = nullptr;
  bench.traffic = true;
  bench.run(words_for(1000));
  drain(bench);
  bench.expect_words(words_for(1200), "gapped");
}

// The last two half-blocks of a word are 0, which 1+D reads as either
// alternating chain, and the first sample of the next word picks one. With
// +96 the chain ends in level 3 and with -96 in level 0, so the decisions of
// the carried half-block h(-1) change with the next word.
SD_TEST(sd1_carry_change, kSdEvery) {
  start(bench);
  bench.stop_adapt();
  bench.sigma = 0.0;
  bench.stimulus = "clean 1+D words ending in 2H zeros, next word opening with +96 or -96";
  const int lanes = bench.lanes;
  const int half = bench.half;

  int resolve = 0;
  bool next_resolves = false;
  bench.custom = [&](std::vector<int>& samples) {
    int level = bench.random_int(0, 3);
    int from = 0;
    int to = lanes;
    if (next_resolves) {
      level = resolve > 0 ? 3 : 0;
      samples[0] = bench.line_sample(level, level);
      from = 1;
    } else {
      to = std::max(0, lanes - 2 * half);
      for (int n = to; n < lanes; ++n) samples[n] = 0;
    }
    for (int n = from; n < to; ++n) {
      int next = bench.random_int(0, 3);
      samples[n] = bench.line_sample(next, level);
      level = next;
    }
    next_resolves = !next_resolves;
  };

  int checked = 0;
  int rounds = SD_LANES >= 320 ? 6 : 16;
  for (int round = 0; round < rounds; ++round) {
    resolve = (round & 1) ? -1 : 1;
    int gap = round % 4 == 3 ? bench.random_int(1, 2 * bench.model.latency()) : 0;

    // Ambiguous word, optional gap, then the resolving word
    bench.send_at(bench.cycle());
    bench.run(1 + gap);
    uint64_t resolving = bench.cycle();
    bench.send_at(resolving);
    bench.run_until(resolving + bench.model.latency());
    bench.run(1);
    if (!bench.harness.dec_valid()) {
      bench.expect(false, "no output word in cycle %llu",
                   static_cast<unsigned long long>(resolving + bench.model.latency()));
      continue;
    }

    // The carried half-block alternates and ends in the forced level
    int expected = resolve > 0 ? 3 : 0;
    for (int n = half - 1; n >= 0; --n) {
      bench.expect(level_of(bench, n) == expected,
                   "round %d: output lane %d level %d, the resolved chain has %d", round, n,
                   level_of(bench, n), expected);
      expected = 3 - expected;
    }
    ++checked;
  }
  drain(bench);
  bench.expect(checked == rounds, "only %d resolving words checked", checked);
}

// ============================================================================
// SD2: ties
// ============================================================================
SD_TEST(sd2_all_equal, kSdSmall) {
  start(bench);
  bench.stimulus = "every sample of a word equal, grid, random and all-equal references";
  bench.signal = SdSignal::kConstant;
  bench.traffic = true;
  const int values[] = {0, 16, -16, 32, -32, 8, 96, -96, 127, -128, 64, -64, 48, 1, -1};
  for (int value : values) {
    bench.constant = value;
    bench.run(12);
  }
  for (int k = 0; k < 6; ++k) {
    bench.constant = bench.random_int(-128, 127);
    bench.run(bench.random_int(3, 12));
  }

  // Every branch metric equal, so every compare is a tie
  bench.stop_adapt();
  const int flat[] = {0, 96, -128, 127};
  for (int value : flat) {
    int set[kRefs];
    std::fill(set, set + kRefs, value);
    bench.write_set(set);
    bench.commit();
    for (int k = 0; k < 4; ++k) {
      bench.constant = bench.random_int(-128, 127);
      bench.run(10);
    }
    bench.constant = value;
    bench.run(10);
  }

  // References symmetric in p and c
  int symmetric[kRefs];
  for (int i = 0; i < kRefs; ++i) symmetric[i] = 8 * (kSdAmplitude[i & 3] * kSdAmplitude[i >> 2]);
  bench.write_set(symmetric);
  bench.commit();
  for (int value : values) {
    bench.constant = value;
    bench.run(8);
  }
  drain(bench);
  bench.expect_words(200, "all equal");
}

SD_TEST(sd2_tie_rich, kSdSmall) {
  start(bench);
  bench.stimulus = "samples on multiples of 8 against grid and multiple-of-8 references, gaps";
  bench.stop_adapt();

  // At BLOCK 4 the window of block 1 is the whole word. This one holds two
  // paths of cost 512 on the grid, where the fold and a serial detector part.
  if (SD_BLOCK == 4) {
    const int window[8] = {0, 0, 16, 32, 32, 64, 0, -80};
    bool directed = false;
    bench.custom = [&](std::vector<int>& samples) {
      directed = !directed;
      for (int n = 0; n < bench.lanes; ++n)
        samples[n] = directed ? window[n % 8] : 16 * bench.random_int(-6, 6);
    };
    bench.traffic = true;
    bench.run(40);
    bench.traffic = false;
    bench.custom = nullptr;
  }

  bench.signal = SdSignal::kTies;
  bench.valid_ratio = 0.8;
  bench.traffic = true;
  bench.run(300);
  for (int round = 0; round < 12; ++round) {
    int set[kRefs];
    for (int i = 0; i < kRefs; ++i) set[i] = 8 * bench.random_int(-16, 15);
    if (round & 1)
      for (int i = 0; i < kRefs; ++i) set[i] = SdBench::grid(8 * bench.random_int(1, 2), i);
    bench.write_set(set);
    bench.commit();
    bench.signal = round % 3 == 2 ? SdSignal::kPam4 : SdSignal::kTies;
    bench.sigma = 0.0;
    bench.run(150);
  }
  drain(bench);
  bench.expect_words(1200, "tie rich");
}

// ============================================================================
// SD3: commits on consecutive update words
// ============================================================================
SD_TEST(sd3_commit_consecutive, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 6, ADAPT acquisition STEP_ACQ 11, COMMIT_INTVL 1";
  bench.write_ok(kRegCommitIntvl, 1);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 4));
  bench.sigma = 6.0;
  bench.traffic = true;

  // Every update word requests a commit, so the counts rise together
  uint32_t commits_before = bench.read_ok(kRegCommitCount);
  uint64_t began = bench.cycle();
  bench.run(200);
  for (int round = 0; round < 20; ++round) {
    read_both_sets(bench);
    bench.read_ok(kRegStatus);
    bench.read_ok(kRegUpdateCount);
  }
  uint32_t commits = bench.read_ok(kRegCommitCount) - commits_before;
  uint64_t cycles = bench.cycle() - began;
  bench.expect(commits + bench.model.latency() + 8 >= cycles,
               "%u commits in %llu cycles of update words", commits,
               static_cast<unsigned long long>(cycles));

  // Bursts of consecutive update words, each committing for the next, with
  // both sets read whole between bursts. STEP_ACQ 11 leaves only bit 11 of
  // the accumulators below the bits that SHADOW_REFi shows.
  bench.traffic = false;
  bench.run(bench.model.latency() + 4);
  for (int burst = 0; burst < 12; ++burst) {
    uint64_t now = bench.cycle();
    int length = bench.random_int(2, 8);
    for (int k = 0; k < length; ++k) bench.send_at(now + k);
    bench.run(length + bench.model.latency() + 4);
    read_both_sets(bench);
  }
  bench.traffic = true;

  // Gapped words with steps changed under traffic
  bench.valid_ratio = 0.6;
  for (int round = 0; round < 8; ++round) {
    bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, bench.random_int(6, 11), 4));
    bench.run(40);
    for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
  }
  drain(bench);
  read_both_sets(bench);
  bench.expect_words(500, "consecutive commits");
}

// ============================================================================
// SD4: latency
// ============================================================================
// Accept to output cycle is L. The last H samples of a word leave with the
// next word, which adds the tail cycle on a continuous stream.
SD_TEST(sd4_latency, kSd32 | kSd320) {
  start(bench);
  bench.stimulus = "clean 1+D PAM4, gaps then every cycle, line levels against output lanes";
  bench.stop_adapt();
  bench.sigma = 0.0;
  bench.keep_levels = true;

  std::vector<uint64_t> accepted;
  std::vector<uint64_t> delivered;
  AlignCheck align;
  bench.observer = [&](const SdPortCycle& port) {
    if (port.in_valid && port.rst_n) accepted.push_back(port.cycle);
    if (port.dec_valid) {
      delivered.push_back(port.cycle);
      align.add(bench);
    }
  };
  // The observer sees the ports before the edge, and the harness keeps the
  // symbols of the cycle, so the check reads them inside the observer.
  bench.soft_reset();
  accepted.clear();
  delivered.clear();
  bench.sent_levels.clear();
  align.word = 0;
  bench.valid_rule = burst_rule(bench, 3, 2 * bench.model.latency());
  bench.run(words_for(400));
  bench.valid_rule = nullptr;
  bench.traffic = true;
  bench.run(words_for(200));
  drain(bench);

  int latency = -1;
  bool steady = accepted.size() == delivered.size() && !accepted.empty();
  for (size_t k = 0; steady && k < accepted.size(); ++k) {
    int seen = static_cast<int>(delivered[k] - accepted[k]);
    if (latency < 0) latency = seen;
    steady = seen == latency;
  }
  bench.expect(steady, "%zu words accepted, %zu delivered, latency not constant",
               accepted.size(), delivered.size());
  int half_levels = 0;
  while ((1 << half_levels) < bench.half) ++half_levels;
  bench.expect(latency == 6 + half_levels, "latency %d cycles, 6 + log2(H) is %d", latency,
               6 + half_levels);
  bench.expect(latency + 1 <= 12, "latency with the tail cycle %d is above 12", latency + 1);
  // Windows shorter than 64 symbols can hold two clean paths of equal cost,
  // so the clean line is compared only at the shipped BLOCK.
  bench.expect(SD_BLOCK < 32 || (align.compared > 0 && align.wrong == 0),
               "%llu of %llu output lanes differ from the clean line",
               static_cast<unsigned long long>(align.wrong),
               static_cast<unsigned long long>(align.compared));
  if (bench.passed()) sd_result("latency %s %d", sd_config_name(), latency + 1);
}

// ============================================================================
// SD5: adaptation lanes
// ============================================================================
// Clean words on the grid give zero error, and one sample per output word is
// moved by p. ERR_WINDOW 0 ends a window with every word, so the snapshot is
// p^2 when the moved lane is an adaptation lane of its word and 0 otherwise.
// The rotation of output word W is the number of update words before it, mod
// S. The shadow set at the end is the grid plus 2^11 sgn(p) for each moved
// adaptation lane on its transition.
//
// A window of 4H samples can hold two paths of equal cost that differ by
// alternating offsets, and below BLOCK 16 that happens often. There the line
// has level 3 and level 0 on every other even sample, which leaves the sent
// path as the only one of zero cost.
SD_TEST(sd5_adapt_lanes, kSdEvery | kSdEarly) {
  start(bench);
  bench.stimulus = "clean 1+D on the grid, one sample moved by 1 to 7 per word, STEP_ACQ 11";
  const int lanes = bench.lanes;
  const int half = bench.half;
  const int stride = bench.stride;
  const int latency = bench.model.latency();
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, false, 11, 4));
  bench.write_ok(kRegCommitIntvl, 0);
  bench.write_ok(kRegErrWindow, 0);
  bench.wait_idle();
  bench.sigma = 0.0;

  // Plan: output word W >= 1 is update word W - 1, so its rotation is
  // (W - 1) mod S. The first LANES words take every (rotation, j) pair in
  // turn, and the rest move any lane.
  const int turns = lanes;
  const int total = turns + std::max(16, lanes / 4);
  std::vector<int> moved_lane(total + 1, -1);
  std::vector<int> move(total + 1, 0);
  for (int word = 1; word <= total; ++word) {
    int rotation = (word - 1) % stride;
    int j = ((word - 1) / stride) % bench.adapt_lanes;
    moved_lane[word] = word <= turns ? rotation + stride * j : bench.random_int(0, lanes - 1);
    move[word] = bench.random_int(1, 7) * (bench.random_int(0, 1) ? 1 : -1);
  }

  // Input words, clean, then the moves. Output lane k of word W is input
  // lane k - H of word W, or lane LANES - H + k of word W - 1.
  std::vector<std::vector<int>> words(total + 1, std::vector<int>(lanes));
  std::vector<int> line;
  int level = 0;
  for (int word = 0; word <= total; ++word)
    for (int n = 0; n < lanes; ++n) {
      int next = bench.random_int(0, 3);
      if (SD_BLOCK < 16 && n % 2 == 0) next = n % 4 ? 0 : 3;
      words[word][n] = bench.line_sample(next, level);
      line.push_back(next);
      level = next;
    }
  int64_t gradient[kRefs] = {};
  std::vector<int> hits(lanes, 0);
  std::vector<uint32_t> expected_power(total + 1, 0);
  for (int word = 1; word <= total; ++word) {
    int lane = moved_lane[word];
    int input_word = lane >= half ? word : word - 1;
    int input_lane = lane >= half ? lane - half : lanes - half + lane;
    words[input_word][input_lane] += move[word];
    int64_t index = static_cast<int64_t>(input_word) * lanes + input_lane;
    int current = line[index];
    int previous = index > 0 ? line[index - 1] : 0;
    bool selected = (lane - (word - 1) % stride) % stride == 0;
    if (selected) {
      gradient[4 * previous + current] += move[word] > 0 ? 1 : -1;
      expected_power[word] = static_cast<uint32_t>(move[word] * move[word]);
      ++hits[lane];
    }
  }
  size_t next_word = 0;
  bench.custom = [&](std::vector<int>& samples) { samples = words.at(next_word++); };

  // Word 0 is no update word and meets the cleared carry
  bench.send_at(bench.cycle());
  bench.run(latency + 6);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 4));

  for (int word = 1; word <= total; ++word) {
    uint64_t accept = bench.cycle();
    bench.send_at(accept);
    bench.run_until(accept + latency + 4);
    uint32_t power = bench.read_ok(kRegErrPowerLo);
    bench.expect(power == expected_power[word],
                 "output word %d, moved lane %d by %d, rotation %d: ERR_POWER_LO %u, expected %u",
                 word, moved_lane[word], move[word], (word - 1) % stride, power,
                 expected_power[word]);
  }
  drain(bench);

  int lanes_seen = 0;
  for (int count : hits) lanes_seen += count > 0;
  bench.expect(lanes_seen == lanes, "%d of %d lanes selected with a moved sample", lanes_seen,
               lanes);
  for (int i = 0; i < kRefs; ++i) {
    int64_t acc = static_cast<int64_t>(SdBench::grid(16, i)) * 4096 + gradient[i] * 2048;
    acc = std::min<int64_t>(kAccMax, std::max<int64_t>(kAccMin, acc));
    int expected = static_cast<int>(acc >> kAccFrac);
    int seen = static_cast<int32_t>(bench.read_ok(kRegShadowRef0 + 4 * i));
    bench.expect(seen == expected, "SHADOW_REF%d %d, expected %d after %lld sign steps", i, seen,
                 expected, static_cast<long long>(gradient[i]));
  }
  bench.read_ok(kRegUpdateCount);
}
