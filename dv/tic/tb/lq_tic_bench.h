// ============================================================================
// lq_tic_bench.h : lq_tic testbench, stimulus and test registry
// ============================================================================
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtop.h"
#include "lq_tic_checker.h"
#include "lq_tic_harness.h"
#include "lq_tic_model.h"

#if !defined(TIC_LANES) || !defined(TIC_SUBADCS)
#error "TIC_LANES and TIC_SUBADCS must be defined by the build"
#endif

using TicTop = Vtop;

const char* tic_config_name();

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
enum class TicSignal {
  kRandom,     // uniform integers in [-amplitude, amplitude]
  kSine,       // sine of the given frequency and random start phase
  kConstant,   // every sample the same value
  kFullScale,  // -64 and +63 only
};

// Each sub-ADC's own error, and the PHY's answer to the trim codes when
// closed is set: offset adds code x lsb_offset, gain multiplies by
// 1 + code x lsb_gain, skew delays by code x lsb_skew samples.
struct TicPhy {
  std::vector<double> offset;  // LSB
  std::vector<double> gain;    // relative
  std::vector<double> delay;   // samples, positive is late
  bool closed = false;
  double lsb_offset = 0.25;
  double lsb_gain = 0.004;
  double lsb_skew = 0.004;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class TicBench {
 public:
  TicBench(uint32_t seed, const char* test_name);

  static constexpr int lanes = TIC_LANES;
  static constexpr int subadcs = TIC_SUBADCS;
  static constexpr int per_sub = TIC_LANES / TIC_SUBADCS;
  static constexpr int latency = 4 * TIC_SUBADCS + 16;

  const uint32_t seed;
  const std::string test_name;
  tic::TicModel model;
  TicChecker checker;
  TicHarness<TicTop> harness;
  std::mt19937_64 rng;

  // Stimulus settings
  TicSignal signal = TicSignal::kRandom;
  double amplitude = 48.0;
  double frequency = 0.0917;  // cycles per sample, no simple fraction
  double sigma = 0.0;         // Gaussian noise in LSB
  int constant = 0;
  TicPhy phy;
  double valid_ratio = 1.0;
  bool traffic = false;
  bool hold = false;
  std::function<bool(uint64_t cycle)> valid_rule;  // replaces traffic and valid_ratio
  std::function<bool(uint64_t cycle)> hold_rule;   // replaces hold
  std::function<void(std::vector<int>&)> custom;   // replaces the signal
  std::function<void(std::vector<int>&)> edit;     // changes a word after the signal
  std::function<void(const TicPortCycle&)> observer;
  std::string stimulus;  // one line for the failure report

  uint64_t words_sent = 0;

  // Control
  void hard_reset(int cycles = 3);
  void soft_reset(int cycles = 2);
  void run(int cycles) { harness.run(cycles); }
  void run_until(uint64_t cycle);
  uint64_t cycle() const { return harness.cycle(); }
  bool write(uint32_t addr, uint32_t data) { return harness.apb_write(addr, data); }
  uint32_t read(uint32_t addr, bool* err = nullptr) { return harness.apb_read(addr, err); }
  void write_ok(uint32_t addr, uint32_t data);
  void write_refused(uint32_t addr, uint32_t data, const char* why);
  uint32_t read_ok(uint32_t addr);

  // Settings and runs
  void stop();
  void setup(int window, int settle, uint32_t phase_windows);
  void start(uint32_t ctrl = tic::kCtrlRun) { write_ok(tic::kRegCtrl, ctrl); }
  static uint32_t manual(unsigned loops, bool tracking);
  // Runs until the model has counted the given number of updates in all
  bool wait_updates(uint32_t updates, uint64_t limit);
  bool wait_state(tic::WindowState state, uint64_t limit);
  int code(int trim, int k) const { return model.loops().code[trim][k]; }
  int32_t acc(int trim, int k) const { return model.loops().acc[trim][k]; }
  void impair(int trim, int k, double value);

  // Checks
  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void expect_cycles(uint64_t cycles, const char* what);
  bool passed() const;
  void summary(std::vector<std::string>& lines) const;

  int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  double random_real() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  double gaussian() { return std::normal_distribution<double>(0.0, 1.0)(rng); }

 private:
  bool source(std::vector<int>& samples, bool& hold_out);
  void fill(std::vector<int>& samples);

  uint64_t sample_index_ = 0;
  double start_phase_ = 0.0;
  int failures_ = 0;
  std::vector<std::string> messages_;
};

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
// Scope bits name the configurations a test runs in. kTicEarly tests start
// ahead of the others because they are the longest.
enum TicScope : unsigned {
  kTic8 = 1,
  kTic32 = 2,
  kTic160 = 4,
  kTicSmall = kTic8 | kTic32,
  kTicEvery = kTic8 | kTic32 | kTic160,
  kTicEarly = 8,
};

struct TicTest {
  const char* name;
  unsigned scope;
  std::function<void(TicBench&)> body;
};

std::vector<TicTest>& tic_tests();
bool tic_in_scope(const TicTest& test);

struct TicTestRegistration {
  TicTestRegistration(const char* name, unsigned scope, std::function<void(TicBench&)> body) {
    tic_tests().push_back({name, scope, std::move(body)});
  }
};

#define TIC_TEST(name, scope)                                                    \
  static void tic_test_##name(TicBench& bench);                                  \
  static TicTestRegistration tic_registration_##name(#name, scope, tic_test_##name); \
  static void tic_test_##name(TicBench& bench)

// ----------------------------------------------------------------------------
// Steps shared by the test files
// ----------------------------------------------------------------------------
inline void begin(TicBench& bench) {
  bench.hard_reset();
  bench.read_ok(tic::kRegId);
}

// Cycles of one window of 2^window words on every cycle, with its settle
// and update, plus a margin
inline uint64_t window_cycles(int window, int settle, int decimate = 1) {
  return static_cast<uint64_t>((1 << window) * decimate + settle + TicBench::latency + 16);
}
