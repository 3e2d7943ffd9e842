// ============================================================================
// lq_bench.h : top-level test bench and test registry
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
#include "lq_checker.h"
#include "lq_harness.h"
#include "lq_model.h"

#ifndef LQ_LANES
#error "LQ_LANES must be defined by the build"
#endif
#ifndef LQ_DFE
#error "LQ_DFE must be defined by the build"
#endif

using LqTop = Vtop;

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
enum class LqSignal {
  kRandom,     // uniform over every code
  kPam4,       // four levels with noise
  kQuiet,      // small noise, below the loss-of-signal level
  kFullScale,  // -64 and +63 only
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class LqBench {
 public:
  LqBench(uint32_t seed);

  const int lanes = LQ_LANES;
  const bool dfe = LQ_DFE;
  LqModel model;
  LqChecker checker;
  LqHarness<LqTop> harness;
  std::mt19937_64 rng;

  // Stimulus settings
  LqSignal signal = LqSignal::kPam4;
  double valid_ratio = 1.0;
  bool traffic = false;
  int offset[lq::kSubAdc] = {};  // added to raw codes per sub-ADC
  std::set<uint64_t> valid_cycles;  // extra valid cycles, used while traffic is off
  std::function<void(std::vector<int>&)> custom;  // replaces the signal when set

  // Words sent since the last datapath reset, as the bench sees them
  uint64_t words_sent = 0;
  std::vector<int> sent_stream;  // raw codes, kept when keep_stream is set
  bool keep_stream = false;

  // Control
  void hard_reset(int cycles = 3);
  void run(int cycles) { harness.run(cycles); }
  bool write(uint32_t addr, uint32_t data) { return harness.apb_write(addr, data); }
  uint32_t read(uint32_t addr, bool* err = nullptr) { return harness.apb_read(addr, err); }
  void write_ok(uint32_t addr, uint32_t data);
  uint32_t read_ok(uint32_t addr);
  void soft_reset();
  void run_until(uint64_t cycle);
  uint64_t cycle() const { return harness.cycle(); }

  // Coefficient helpers
  void write_shadow_coef(int tap, int value) { write_ok(lq::kRegShadowC0 + 4 * tap, value & 0x1FF); }
  void write_shadow_thr(int j, int value) { write_ok(lq::kRegShadowT0 + 4 * j, value & 0x3FF); }
  void write_shadow_h1(int value) { write_ok(lq::kRegShadowH1, value & 0x1FF); }
  void commit();
  void random_set(int main_pos, bool extreme = false);

  // Checks
  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool passed() const;
  int assertions_in_first_reset() const { return reset_assertions_; }
  void summary(std::vector<std::string>& lines) const;

  int random_int(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(rng);
  }

 private:
  bool source(std::vector<int>& samples);
  void fill(std::vector<int>& samples);

  int failures_ = 0;
  std::vector<std::string> messages_;
  bool first_reset_done_ = false;
  int reset_assertions_ = 0;
};

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
enum LqScope : unsigned {
  kFfe = 1,
  kDfe = 2,
  kBoth = 3,
};

struct LqTest {
  const char* name;
  unsigned scope;
  std::function<void(LqBench&)> body;
};

std::vector<LqTest>& lq_tests();

struct LqTestRegistration {
  LqTestRegistration(const char* name, unsigned scope, std::function<void(LqBench&)> body) {
    lq_tests().push_back({name, scope, std::move(body)});
  }
};

#define LQ_TEST(name, scope)                                           \
  static void test_##name(LqBench& bench);                             \
  static LqTestRegistration registration_##name(#name, scope, test_##name); \
  static void test_##name(LqBench& bench)

// Result lines printed by a test after its verdict
void lq_result(const char* format, ...) __attribute__((format(printf, 1, 2)));
