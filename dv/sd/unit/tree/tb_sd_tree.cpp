// ============================================================================
// tb_sd_tree.cpp : span tree unit testbench against a min-plus reference
// ============================================================================
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlq_sd_tree.h"
#include "verilated.h"

#ifndef SD_LANES
#error "SD_LANES must be defined by the build"
#endif
#ifndef SD_BLOCK
#error "SD_BLOCK must be defined by the build"
#endif

namespace {

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
constexpr int kLanes = SD_LANES;
constexpr int kBlock = SD_BLOCK;
constexpr int kHalf = kBlock / 2;
constexpr int kHalves = 2 * kLanes / kBlock;
constexpr int kEntries = 16;
constexpr int kBmW = 7;
constexpr int kBmMax = (1 << kBmW) - 1;
constexpr int kSymW = 2;

constexpr int log2_exact(int value) { return value <= 1 ? 0 : 1 + log2_exact(value / 2); }

constexpr int kLevels = log2_exact(kHalf);
constexpr int kMetricW = kBmW + kLevels;
constexpr int kSurvW = kSymW * (kHalf - 1);
constexpr int kMaxReported = 10;

static_assert((1 << kLevels) == kHalf, "BLOCK must be a power of two");

// ----------------------------------------------------------------------------
// Port bit access
// ----------------------------------------------------------------------------
template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      port[bit / 32] |= mask;
    else
      port[bit / 32] &= ~mask;
  }
}

template <class T>
typename std::enable_if<std::is_integral<T>::value>::type put(T& port, int lsb, int width,
                                                              uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << lsb;
  port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

template <class T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& port, int lsb,
                                                                        int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

// ----------------------------------------------------------------------------
// Min-plus reference
// ----------------------------------------------------------------------------
struct Span {
  int metric[kEntries];
  std::vector<int> survivor[kEntries];
};

Span step_span(const int* bm) {
  Span span;
  for (int i = 0; i < kEntries; ++i) span.metric[i] = bm[i];
  return span;
}

// Lowest middle state on equal sums
Span product(const Span& early, const Span& late) {
  Span out;
  for (int s = 0; s < 4; ++s) {
    for (int e = 0; e < 4; ++e) {
      int best = INT_MAX;
      int middle = 0;
      for (int m = 0; m < 4; ++m) {
        const int sum = early.metric[4 * s + m] + late.metric[4 * m + e];
        if (sum < best) {
          best = sum;
          middle = m;
        }
      }
      std::vector<int>& path = out.survivor[4 * s + e];
      path = early.survivor[4 * s + middle];
      path.push_back(middle);
      path.insert(path.end(), late.survivor[4 * middle + e].begin(),
                  late.survivor[4 * middle + e].end());
      out.metric[4 * s + e] = best;
    }
  }
  return out;
}

// Steps paired (0, 1), (2, 3) at every level
Span half_block(const std::vector<int>& bm, int half) {
  std::vector<Span> level;
  for (int q = 0; q < kHalf; ++q) level.push_back(step_span(&bm[(half * kHalf + q) * kEntries]));
  while (level.size() > 1) {
    std::vector<Span> next;
    for (std::size_t q = 0; q + 1 < level.size(); q += 2) next.push_back(product(level[q], level[q + 1]));
    level.swap(next);
  }
  return level[0];
}

// ----------------------------------------------------------------------------
// Words and expected spans
// ----------------------------------------------------------------------------
struct Word {
  bool valid = false;
  int tag = 0;
  std::vector<int> bm;
  uint64_t index = 0;
};

struct Expected {
  bool valid = false;
  int tag = 0;
  uint64_t index = 0;
  std::vector<Span> halves;
};

Expected expect(const Word& word) {
  Expected out;
  out.valid = word.valid;
  out.tag = word.tag;
  out.index = word.index;
  if (word.valid)
    for (int j = 0; j < kHalves; ++j) out.halves.push_back(half_block(word.bm, j));
  return out;
}

uint64_t pack_survivor(const std::vector<int>& path) {
  uint64_t value = 0;
  for (std::size_t q = 0; q < path.size(); ++q) value |= static_cast<uint64_t>(path[q]) << (2 * q);
  return value;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct Bench {
  VerilatedContext* context;
  Vlq_sd_tree* top;
  std::vector<Expected> pipe;
  uint64_t words_in = 0;
  uint64_t words_out = 0;
  uint64_t words_dropped = 0;
  uint64_t cycle = 0;
  uint64_t mismatches = 0;
  int reported = 0;
  std::string test;

  Bench(VerilatedContext* ctx, Vlq_sd_tree* dut) : context(ctx), top(dut), pipe(kLevels - 1) {}

  void report(const char* format, const std::string& detail) {
    ++mismatches;
    if (reported++ < kMaxReported) std::printf(format, test.c_str(), detail.c_str());
  }

  void drive(const Word& word) {
    top->met_valid_m1 = word.valid ? 1 : 0;
    top->met_tag_m1 = static_cast<uint8_t>(word.tag);
    for (int n = 0; n < kLanes; ++n)
      for (int i = 0; i < kEntries; ++i)
        put(top->met_bm_m1, (kEntries * n + i) * kBmW, kBmW,
            word.valid ? static_cast<uint64_t>(word.bm[kEntries * n + i]) : 0);
  }

  void edge() {
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    ++cycle;
  }

  void check(const Expected& want) {
    const bool seen_valid = top->tree_valid_t != 0;
    if (seen_valid != want.valid) {
      report("  %s: %s\n", "cycle " + std::to_string(cycle) + ": tree_valid_t " +
                               std::to_string(seen_valid) + ", expected " +
                               std::to_string(want.valid));
      return;
    }
    if (!want.valid) return;
    ++words_out;
    if (static_cast<int>(top->tree_tag_t) != want.tag) {
      report("  %s: %s\n", "word " + std::to_string(want.index) + ": tag " +
                               std::to_string(top->tree_tag_t) + ", expected " +
                               std::to_string(want.tag));
    }
    for (int j = 0; j < kHalves; ++j) {
      for (int i = 0; i < kEntries; ++i) {
        const uint64_t metric = get(top->tree_metric_t, (16 * j + i) * kMetricW, kMetricW);
        const uint64_t survivor =
            kSurvW > 0 ? get(top->tree_surv_t, (16 * j + i) * kSurvW, kSurvW) : 0;
        const uint64_t want_metric = static_cast<uint64_t>(want.halves[j].metric[i]);
        const uint64_t want_survivor = pack_survivor(want.halves[j].survivor[i]);
        if (metric == want_metric && survivor == want_survivor) continue;
        char detail[200];
        std::snprintf(detail, sizeof(detail),
                      "word %llu half %d entry %d [%d][%d]: metric %llu survivor 0x%llx, "
                      "expected %llu 0x%llx",
                      static_cast<unsigned long long>(want.index), j, i, i / 4, i % 4,
                      static_cast<unsigned long long>(metric),
                      static_cast<unsigned long long>(survivor),
                      static_cast<unsigned long long>(want_metric),
                      static_cast<unsigned long long>(want_survivor));
        report("  %s: %s\n", detail);
      }
    }
  }

  // One cycle: present the word, clock, compare the word that leaves the tree
  void cycle_word(const Word& word) {
    drive(word);
    edge();
    pipe.insert(pipe.begin(), expect(word));
    const Expected out = pipe.back();
    pipe.pop_back();
    check(out);
    if (word.valid) ++words_in;
  }

  // Asynchronous clear with the M1 register idle, as in the datapath reset
  void reset(int cycles) {
    Word idle;
    drive(idle);
    top->dp_rst_n = 0;
    top->eval();
    for (int c = 0; c < cycles; ++c) edge();
    top->dp_rst_n = 1;
    top->eval();
    for (Expected& entry : pipe) {
      if (entry.valid) ++words_dropped;
      entry = Expected();
    }
    if (top->tree_valid_t != 0) report("  %s: %s\n", "tree_valid_t set after reset");
  }
};

// ----------------------------------------------------------------------------
// Stimuli
// ----------------------------------------------------------------------------
using Fill = std::function<void(std::mt19937_64&, std::vector<int>&)>;

struct TestCase {
  std::string name;
  int words;
  double valid;
  Fill fill;
  int reset_at;
};

int uniform(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

void fill_random(std::mt19937_64& rng, std::vector<int>& bm) {
  for (int& value : bm) value = uniform(rng, 0, kBmMax);
}

void fill_equal(std::mt19937_64& rng, std::vector<int>& bm) {
  const int pick = uniform(rng, 0, 3);
  const int value = pick == 0 ? 0 : pick == 1 ? kBmMax : uniform(rng, 0, kBmMax);
  for (int& entry : bm) entry = value;
}

void fill_few(std::mt19937_64& rng, std::vector<int>& bm) {
  const int count = uniform(rng, 2, 3);
  int values[3];
  for (int& value : values) value = uniform(rng, 0, 3) == 0 ? uniform(rng, 0, kBmMax) : uniform(rng, 0, 2);
  for (int& entry : bm) entry = values[uniform(rng, 0, count - 1)];
}

void fill_full_scale(std::mt19937_64& rng, std::vector<int>& bm) {
  const int mode = uniform(rng, 0, 2);
  for (int& entry : bm) {
    if (mode == 0)
      entry = kBmMax;
    else if (mode == 1)
      entry = uniform(rng, 0, 1) ? kBmMax : 0;
    else
      entry = kBmMax - uniform(rng, 0, 1);
  }
}

// Metrics that depend on one state only give equal sums along many paths
void fill_one_state(std::mt19937_64& rng, std::vector<int>& bm) {
  const bool by_current = uniform(rng, 0, 1) != 0;
  for (int n = 0; n < kLanes; ++n) {
    int level_cost[4];
    for (int& cost : level_cost) cost = uniform(rng, 0, 3) * uniform(rng, 0, 40);
    for (int i = 0; i < kEntries; ++i) bm[kEntries * n + i] = level_cost[by_current ? i % 4 : i / 4];
  }
}

// Branch metrics of a noisy 1+D signal on the grid of 16
void fill_channel(std::mt19937_64& rng, std::vector<int>& bm) {
  static const int level_value[4] = {-3, -1, 1, 3};
  std::normal_distribution<double> noise(0.0, 10.0);
  int previous = uniform(rng, 0, 3);
  for (int n = 0; n < kLanes; ++n) {
    const int current = uniform(rng, 0, 3);
    int sample = 16 * (level_value[previous] + level_value[current]) + static_cast<int>(noise(rng));
    sample = sample < -128 ? -128 : sample > 127 ? 127 : sample;
    for (int p = 0; p < 4; ++p) {
      for (int c = 0; c < 4; ++c) {
        const int diff = sample - 16 * (level_value[p] + level_value[c]);
        const int metric = diff * diff / 16;
        bm[kEntries * n + 4 * p + c] = metric > kBmMax ? kBmMax : metric;
      }
    }
    previous = current;
  }
}

// Per word: one of the tie-rich fills, or random
void fill_mixed(std::mt19937_64& rng, std::vector<int>& bm) {
  switch (uniform(rng, 0, 4)) {
    case 0: fill_equal(rng, bm); break;
    case 1: fill_few(rng, bm); break;
    case 2: fill_full_scale(rng, bm); break;
    case 3: fill_one_state(rng, bm); break;
    default: fill_random(rng, bm); break;
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vlq_sd_tree>(context.get());

  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg != nullptr && std::strlen(seed_arg) > 6) seed = std::strtoull(seed_arg + 6, nullptr, 0);
  const int scale = kLanes >= 32 ? 1 : 4;

  const std::vector<TestCase> cases = {
      {"random", 500 * scale, 1.0, fill_random, -1},
      {"random_gaps", 500 * scale, 0.55, fill_random, -1},
      {"all_equal", 300 * scale, 1.0, fill_equal, -1},
      {"few_values", 500 * scale, 0.8, fill_few, -1},
      {"full_scale", 300 * scale, 1.0, fill_full_scale, -1},
      {"one_state", 500 * scale, 0.8, fill_one_state, -1},
      {"channel", 500 * scale, 0.9, fill_channel, -1},
      {"mixed_reset", 600 * scale, 0.7, fill_mixed, 300 * scale},
  };

  std::printf("sd_tree_unit: LANES=%d BLOCK=%d levels=%d seed=%llu\n", kLanes, kBlock, kLevels,
              static_cast<unsigned long long>(seed));

  int passed = 0;
  int failed = 0;
  Bench bench(context.get(), top.get());
  top->clk = 0;
  top->dp_rst_n = 1;
  top->eval();

  for (std::size_t t = 0; t < cases.size(); ++t) {
    const TestCase& test = cases[t];
    std::mt19937_64 rng(seed * 1000003u + t);
    std::bernoulli_distribution valid_draw(test.valid);
    bench.test = test.name;
    bench.mismatches = 0;
    bench.reported = 0;
    bench.words_in = 0;
    bench.words_out = 0;
    bench.reset(2);
    bench.words_dropped = 0;

    int sent = 0;
    uint64_t index = 0;
    bool reset_done = false;
    while (sent < test.words) {
      if (sent == test.reset_at && !reset_done) {
        bench.reset(1 + uniform(rng, 0, 2));
        reset_done = true;
      }
      Word word;
      word.valid = valid_draw(rng);
      if (word.valid) {
        word.tag = uniform(rng, 0, 3);
        word.bm.assign(kLanes * kEntries, 0);
        test.fill(rng, word.bm);
        word.index = index++;
        ++sent;
      }
      bench.cycle_word(word);
    }
    Word idle;
    for (int c = 0; c < kLevels + 2; ++c) bench.cycle_word(idle);

    // Words in flight at the mid-run reset never leave the tree
    const bool ok = bench.mismatches == 0 && bench.words_out > 0 &&
                    bench.words_out + bench.words_dropped == bench.words_in;
    std::printf("%s %s: %llu words out of %llu in, %llu dropped by reset, %llu mismatches\n",
                ok ? "PASS" : "FAIL", test.name.c_str(),
                static_cast<unsigned long long>(bench.words_out),
                static_cast<unsigned long long>(bench.words_in),
                static_cast<unsigned long long>(bench.words_dropped),
                static_cast<unsigned long long>(bench.mismatches));
    if (ok)
      ++passed;
    else
      ++failed;
  }

  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
