// ============================================================================
// lq_sd_bench.h : lq_sd test bench, stimulus and test registry
// ============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtop.h"
#include "lq_sd_checker.h"
#include "lq_sd_harness.h"
#include "lq_sd_model.h"

#if !defined(SD_LANES) || !defined(SD_BLOCK) || !defined(SD_ADAPT_LANES)
#error "SD_LANES, SD_BLOCK and SD_ADAPT_LANES must be defined by the build"
#endif

using SdTop = Vtop;

const char* sd_config_name();

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
enum class SdSignal {
  kPam4,       // 1+D PAM4 line with Gaussian noise
  kRandom,     // uniform bytes
  kConstant,   // every sample the same value
  kFullScale,  // +127 and -128 only
  kTies,       // multiples of 8, rich in equal branch metrics
};

// A[a] of the line levels
constexpr int kSdAmplitude[4] = {-3, -1, 1, 3};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class SdBench {
 public:
  SdBench(uint32_t seed, const char* test_name);

  static constexpr int lanes = SD_LANES;
  static constexpr int block = SD_BLOCK;
  static constexpr int adapt_lanes = SD_ADAPT_LANES;
  static constexpr int half = SD_BLOCK / 2;
  static constexpr int stride = SD_LANES / SD_ADAPT_LANES;

  const uint32_t seed;
  const std::string test_name;
  sd::SdModel model;
  SdChecker checker;
  SdHarness<SdTop> harness;
  std::mt19937_64 rng;

  // Stimulus settings
  SdSignal signal = SdSignal::kPam4;
  double sigma = 3.0;       // noise of the 1+D line in sample LSBs
  int constant = 0;         // value of kConstant
  bool precode = false;     // line levels through the 1/(1+D) mod 4 precoder
  bool prbs = false;        // data from PRBS31 instead of random symbols
  std::set<uint64_t> flip_bits;  // PRBS bits sent inverted, counted from prbs_bits
  double valid_ratio = 1.0;
  bool traffic = false;
  bool hold = false;
  std::function<bool(uint64_t cycle)> valid_rule;  // replaces traffic and valid_ratio
  std::set<uint64_t> send_cycles;                  // single words, whatever the rule
  std::function<bool(uint64_t cycle)> hold_rule;   // replaces hold
  std::function<void(std::vector<int>&)> custom;   // replaces the signal
  std::function<void(std::vector<int>&)> edit;     // changes a word after the signal
  std::function<void(const SdPortCycle&)> observer;
  std::string stimulus;  // one line for the failure report

  // Words accepted by the bench since the last reset it knows of
  uint64_t words_sent = 0;
  std::vector<uint8_t> sent_levels;  // line levels a(n), kept when keep_levels is set
  bool keep_levels = false;

  // Control
  void hard_reset(int cycles = 3);
  void soft_reset(int cycles = 2);
  void run(int cycles) { harness.run(cycles); }
  void run_until(uint64_t cycle);
  void send_at(uint64_t cycle) { send_cycles.insert(cycle); }
  uint64_t cycle() const { return harness.cycle(); }
  bool write(uint32_t addr, uint32_t data) { return harness.apb_write(addr, data); }
  uint32_t read(uint32_t addr, bool* err = nullptr) { return harness.apb_read(addr, err); }
  void write_ok(uint32_t addr, uint32_t data);
  void write_refused(uint32_t addr, uint32_t data, const char* why);
  uint32_t read_ok(uint32_t addr);

  // Sets and adaptation
  void stop_adapt();
  void wait_idle(int limit = 2000);
  void write_shadow(int entry, int value) {
    write_ok(sd::kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value) & 0xFF);
  }
  void write_set(const int* values);
  void commit();
  void random_set(int spread);
  static int grid(int unit, int entry) {
    return unit * (kSdAmplitude[entry & 3] + kSdAmplitude[entry >> 2]);
  }
  static uint32_t adapt_value(bool run, bool track, int step_acq, int step_trk) {
    return (run ? sd::kAdaptRun : 0u) | (track ? sd::kAdaptTrack : 0u) |
           (static_cast<uint32_t>(step_acq) << sd::kStepAcqLsb) |
           (static_cast<uint32_t>(step_trk) << sd::kStepTrkLsb);
  }

  // Checks
  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void expect_words(uint64_t words, const char* what);
  bool passed() const;
  void summary(std::vector<std::string>& lines) const;

  int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  double random_real() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  // Line state, for tests that build their own words
  int line_level() const { return line_level_; }
  int line_sample(int level, int previous);
  int next_data_level();
  uint64_t prbs_bits() const { return prbs_bits_; }

 private:
  bool source(std::vector<int>& samples, bool& hold_out);
  void fill(std::vector<int>& samples);

  int line_level_ = 0;
  uint32_t prbs_state_ = 0x5A5A5A5Au & 0x7FFFFFFFu;
  uint64_t prbs_bits_ = 0;
  int failures_ = 0;
  std::vector<std::string> messages_;
};

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
// Scope bits name the configurations a test runs in. kSdEarly tests start
// ahead of the others because they are the longest.
enum SdScope : unsigned {
  kSd8 = 1,
  kSd32 = 2,
  kSd320 = 4,
  kSdSmall = kSd8 | kSd32,
  kSdEvery = kSd8 | kSd32 | kSd320,
  kSdEarly = 8,
};

struct SdTest {
  const char* name;
  unsigned scope;
  std::function<void(SdBench&)> body;
};

std::vector<SdTest>& sd_tests();
bool sd_in_scope(const SdTest& test);

struct SdTestRegistration {
  SdTestRegistration(const char* name, unsigned scope, std::function<void(SdBench&)> body) {
    sd_tests().push_back({name, scope, std::move(body)});
  }
};

#define SD_TEST(name, scope)                                                 \
  static void sd_test_##name(SdBench& bench);                                \
  static SdTestRegistration sd_registration_##name(#name, scope, sd_test_##name); \
  static void sd_test_##name(SdBench& bench)

void sd_result(const char* format, ...) __attribute__((format(printf, 1, 2)));

// ----------------------------------------------------------------------------
// Steps shared by the test files
// ----------------------------------------------------------------------------
inline void start(SdBench& bench) {
  bench.hard_reset();
  bench.read_ok(sd::kRegId);
}

inline void drain(SdBench& bench) {
  bench.traffic = false;
  bench.valid_rule = nullptr;
  bench.run(bench.model.latency() + 8);
}

// Words of a run, cut at 320 lanes where a cycle costs about ten times more
inline int words_for(int small) { return SD_LANES >= 320 ? small / 4 : small; }
