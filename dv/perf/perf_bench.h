// ============================================================================
// perf_bench.h : channel bench for convergence and power runs
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "lq_channel.h"
#include "lq_eq_regs.h"
#include "lq_harness.h"
#include "lq_model.h"
#include "lq_serial_eq.h"

#if LQ_PERF_DFE
#include "Vlq_eq_dfe.h"
using PerfTop = Vlq_eq_dfe;
constexpr bool kPerfDfe = true;
#else
#include "Vlq_eq_ffe.h"
using PerfTop = Vlq_eq_ffe;
constexpr bool kPerfDfe = false;
#endif

#ifndef LQ_PERF_LANES
#define LQ_PERF_LANES 160
#endif

constexpr int kPerfLanes = LQ_PERF_LANES;
constexpr const char* kPerfVariant = kPerfDfe ? "lq_eq_dfe" : "lq_eq_ffe";
constexpr const char* kPerfTopName = kPerfDfe ? "lq_eq_dfe" : "lq_eq_ffe";

// ----------------------------------------------------------------------------
// Register writes ahead of the cold start, for exploring other reset values
// ----------------------------------------------------------------------------
struct RegisterWrites {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  std::string text;

  // name=value, names as the registers in lower case
  bool add(const std::string& assignment, std::string& error);
  std::string describe() const;
};

// ----------------------------------------------------------------------------
// State read back over APB
// ----------------------------------------------------------------------------
struct BlockState {
  LqCoefSet next;  // set of the next valid word, a pending commit included
  int shadow_coef[lq::kTaps] = {};
  int shadow_h1 = 0;
  int shadow_thr[lq::kThr] = {};
  uint32_t shadow_gated = 0;
  uint32_t active_gated = 0;
  int levels[lq::kLevels] = {};
  int trims[lq::kSubAdc] = {};
  int phase_code = lq::kPhaseMid;
  int main_pos = 2;
  uint32_t seq_state = 0;
  uint32_t adapt_status = 0;
  uint32_t update_count = 0;
  uint32_t commit_count = 0;
  uint32_t timing_status = 0;
  bool pending = false;
};

const char* step_name(uint32_t seq_state);
int gated_count(uint32_t flags);

// ----------------------------------------------------------------------------
// Bench: top, PHY in the timing loop, serial samples and error counts
// ----------------------------------------------------------------------------
class PerfBench {
 public:
  PerfBench(const channel_model::ChannelParams& params, double noise_lsb, int main_pos, int serial_phase,
            uint64_t seed);

  LqHarness<PerfTop>& harness() { return *harness_; }
  channel_model::Phy& phy() { return phy_; }

  // APB. A refused access is recorded as a problem.
  void write(uint32_t addr, uint32_t data);
  uint32_t read(uint32_t addr);

  // Hard reset, MAIN_POS and any extra writes, then the cold start with the
  // sequencer on AUTO. Every other register keeps its reset value.
  void bring_up(const RegisterWrites& extra);

  // PHY words back to back until count more have been accepted
  void stream(int64_t count);

  // Recorded words, replayed back to back and not sampled again
  void replay(const std::vector<std::vector<int>>& words, size_t first, size_t count);

  void idle(int cycles) { harness_->run(cycles); }
  BlockState read_state();

  // From the next word on, the datapath model takes the state's set and
  // trims. Errors and SNR are counted from settle words later for count
  // words, against the symbols shift places after the sample index.
  void measure(const BlockState& state, int64_t settle, int64_t count, int shift);
  void drain();

  int64_t words_in() const { return words_in_; }
  int64_t symbols_in() const { return words_in_ * kPerfLanes; }

  // Samples at the serial equalizer's phase and the sent levels, symbol 0 first
  const std::vector<double>& serial_samples() const { return serial_x_; }
  std::vector<uint8_t> sent_levels(int64_t count);

  // Measurement results
  int64_t errors() const { return errors_; }
  int64_t measured() const { return measured_; }
  int64_t first_symbol() const { return count_first_ * kPerfLanes - main_pos_ + shift_; }
  int64_t end_symbol() const { return count_end_ * kPerfLanes - main_pos_ + shift_; }
  double snr_db() const { return meter_.snr_db(); }
  int64_t words_compared() const { return words_compared_; }
  int64_t words_mismatched() const { return words_mismatched_; }
  const std::string& mismatch() const { return mismatch_; }

  std::string problem() const;

 private:
  bool source(std::vector<int>& samples);
  void sink(const std::vector<uint8_t>& levels);
  void note(const std::string& text);

  channel_model::Phy phy_;
  std::unique_ptr<LqHarness<PerfTop>> harness_;
  int main_pos_;
  int serial_phase_;
  LqDatapath datapath_;

  // Input side
  int64_t words_left_ = 0;
  int64_t words_in_ = 0;
  const std::vector<std::vector<int>>* replay_words_ = nullptr;
  size_t replay_next_ = 0;
  std::vector<double> serial_x_;

  // Output side
  bool armed_ = false;
  int64_t words_out_ = 0;
  int64_t arm_word_ = -1;
  int64_t count_first_ = 0;
  int64_t count_end_ = 0;
  int shift_ = 0;
  std::deque<LqWord> expected_;
  int64_t errors_ = 0;
  int64_t measured_ = 0;
  int64_t words_compared_ = 0;
  int64_t words_mismatched_ = 0;
  std::string mismatch_;
  channel_model::SnrMeter meter_;

  std::string problem_;
};
