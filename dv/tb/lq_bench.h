// ============================================================================
// lq_bench.h : top-level test bench and test registry
// ============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtop.h"
#include "lq_channel.h"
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
// Channel and PHY in closed loop
// ----------------------------------------------------------------------------
// A line other than the channel model, used by the link when no PHY is set
class LqLine {
 public:
  virtual ~LqLine() = default;
  virtual double analogue(int64_t symbol, int phase_code) = 0;
  virtual uint8_t level(int64_t symbol) = 0;
};

// The phase code on the port in the cycle of word w sets the sampling phase
// of word w + delay. phase_offset is added to the applied code, so the best
// code can be moved off the middle or beyond either end of the range.
struct LqLink {
  std::unique_ptr<channel_model::Phy> phy;
  std::unique_ptr<LqLine> line;     // in place of the PHY
  channel_model::NoiseLevel level;  // noise, main position and best phase
  int delay = channel_model::kPhyDelayWords;
  int phase_offset = 0;
  std::deque<int> codes;    // codes on their way to the PHY
  int64_t symbol = 0;       // next symbol to sample
  int applied = channel_model::kPhaseMid;  // code of the last word sampled

  // Symbol errors of the output lanes P and up, counted while measure is set
  bool measure = false;
  uint64_t errors = 0;
  uint64_t symbols = 0;
  std::deque<std::pair<uint64_t, int64_t>> starts;  // port cycle, first symbol
};

// Noise levels written by the channel generator
const std::vector<channel_model::NoiseLevel>& lq_noise_levels();
const char* const kLqChannels[4] = {"b2b", "500m", "2km", "3km"};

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
  LqLink link;                                     // replaces both when its PHY is set
  std::function<void(const LqPortCycle&)> observer;  // every cycle, after the model
  std::function<void(std::vector<int>&)> edit;       // changes a word after the signal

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
  void write_shadow_h1(int value) { write_ok(lq::kRegShadowH1, value & ((1 << lq::kH1W) - 1)); }
  void commit();
  void random_set(int main_pos, bool extreme = false);

  // Channel stimulus. The noise is the level of this variant in the noise
  // levels file times noise_scale. Returns that file entry.
  const channel_model::NoiseLevel& use_channel(const std::string& name, int delay_words,
                                               double noise_scale = 1.0, uint64_t seed = 0);
  void use_line(std::unique_ptr<LqLine> line, int delay_words);
  void set_phy_delay(int words);
  void stop_channel() {
    link.phy.reset();
    link.line.reset();
  }

  // Checks
  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool passed() const;
  // Fails unless the model still predicts every port value and at least
  // the given number of output words were compared
  void expect_exact(uint64_t words, const char* what);
  void summary(std::vector<std::string>& lines) const;

  int random_int(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(rng);
  }

 private:
  bool source(std::vector<int>& samples);
  void fill(std::vector<int>& samples);
  void count_link_errors(const std::vector<uint8_t>& levels);
  bool link_open() const { return link.phy || link.line; }

  int failures_ = 0;
  std::vector<std::string> messages_;
};

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
// kNarrow tests run only at 20 lanes. kEarly tests are started ahead of the
// others, because they are the longest.
enum LqScope : unsigned {
  kFfe = 1,
  kDfe = 2,
  kBoth = 3,
  kNarrow = 4,
  kEarly = 8,
};

struct LqTest {
  const char* name;
  unsigned scope;
  std::function<void(LqBench&)> body;
};

std::vector<LqTest>& lq_tests();
bool lq_in_scope(const LqTest& test);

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

// ----------------------------------------------------------------------------
// Steps shared by every test file
// ----------------------------------------------------------------------------
inline void start(LqBench& bench) {
  bench.hard_reset();
  bench.read_ok(lq::kRegId);
}

inline void drain(LqBench& bench) {
  bench.traffic = false;
  bench.run(bench.model.latency() + 4);
}

// A register with the bits that read back what was written and its
// sign-extended width (0 for unsigned)
struct Field {
  uint32_t addr;
  uint32_t writable;
  int width;
};
