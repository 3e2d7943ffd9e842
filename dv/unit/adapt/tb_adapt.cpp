// ============================================================================
// tb_adapt.cpp : lq_adapt unit testbench against the adaptation model
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlq_adapt.h"
#include "lq_model.h"
#include "verilated.h"

#ifndef LQ_LANES
#error "LQ_LANES must be defined by the build"
#endif
#ifndef LQ_DFE
#error "LQ_DFE must be defined by the build"
#endif

using namespace lq;

namespace {

constexpr int kLanes = LQ_LANES;
constexpr bool kDfe = LQ_DFE != 0;
constexpr int kDelay = kDfe ? kErrDfe : kErrFfe;
constexpr int kExtended = kLanes + kHist;
constexpr int kMaxReported = 12;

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

int get_signed(uint64_t value, int width) { return sign_extend(static_cast<uint32_t>(value), width); }

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
struct Check {
  std::string name;
  uint64_t compared = 0;
  uint64_t failed = 0;
};

struct Results {
  std::vector<Check> checks;
  int reported = 0;

  Check& add(const std::string& name) {
    checks.push_back({name, 0, 0});
    return checks.back();
  }

  void compare(Check& check, uint64_t cycle, bool ok, const std::string& detail) {
    ++check.compared;
    if (ok) return;
    ++check.failed;
    if (reported++ < kMaxReported)
      std::printf("  cycle %llu: %s %s\n", static_cast<unsigned long long>(cycle),
                  check.name.c_str(), detail.c_str());
  }
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
struct Word {
  uint64_t port_cycle = 0;
  uint64_t index = 0;
  std::vector<int> extended;
  std::vector<uint8_t> level;
  std::vector<int> yhat;
  int previous = 0;
  int sel = 0;
};

// Settings of one run between two resets
struct Segment {
  double valid = 1.0;
  int churn = 400;
  double software_write = 0.05;
  double full_scale = 0.0;
  uint32_t gate_period = 2;
  uint32_t gate_length = 3;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    const std::string seed_arg = "+verilator+seed+" + std::to_string(seed ? seed : 1);
    const char* argv[] = {"tb_adapt", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vlq_adapt>(context_.get(), "top");

    // rst_n starts high, so that its fall in the first cycle resets the unit
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    history_.assign(kHist, 0);
    build_checks();
  }

  ~Bench() { top_->final(); }

  void run(uint64_t cycles);
  int report();

 private:
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void build_checks();
  void new_segment();
  void evolve_controls(bool after_reset);
  void make_word(uint64_t cycle);
  void drive(uint64_t cycle, LqAdapt::In& in, int* yhat_slots);
  void compare(uint64_t cycle, const LqAdapt::Out& expected, bool accept);
  int random_step_field();

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlq_adapt> top_;
  LqAdapt model_{kLanes, kDfe};
  Results results_;

  // Reset and stream
  int reset_left_ = 4;
  bool in_reset_ = true;
  bool cold_cycle_ = false;
  Segment segment_;
  std::deque<Word> words_;
  std::vector<int> history_;
  int previous_level_ = 0;
  uint64_t word_index_ = 0;

  // Controls and settings
  LqControls ctl_;
  bool freeze_ = false;
  bool hold_ = false;
  bool los_ = false;
  bool run_a_last_ = false;
  LqAdaptConfig cfg_;
  int latched_pos_ = kMainPosReset;
  uint32_t shadow_gated_ = 0;

  // ADAPT_CTRL.SEED and CAL_AMPL.AMPL as the calibration side drives them
  bool adapt_seed_ = true;
  int cal_ampl_ = 0;

  // Coefficient unit as the commit partner
  bool pending_ = false;
  bool applied_ = false;
  uint64_t applied_cycle_ = 0;

  // Checks
  Check* c_levels_ = nullptr;
  Check* c_count_ = nullptr;
  Check* c_acq_ = nullptr;
  Check* c_release_ = nullptr;
  Check* c_shadow_wr_ = nullptr;
  Check* c_shadow_value_ = nullptr;
  Check* c_commit_ = nullptr;
  Check* c_gate_en_ = nullptr;
  Check* c_gate_clear_ = nullptr;
  Check* c_sel_ = nullptr;
  Check* c_tim_valid_ = nullptr;
  Check* c_tim_token_ = nullptr;
  Check* c_protocol_ = nullptr;

  // Cover counts
  uint64_t cover_tokens_ = 0;
  uint64_t cover_shadow_ = 0;
  uint64_t cover_accepted_ = 0;
  uint64_t cover_dropped_ = 0;
  uint64_t cover_gated_commits_ = 0;
  uint64_t cover_releases_ = 0;
  uint64_t cover_release_ends_ = 0;
  uint64_t cover_saturated_ = 0;
  uint64_t cover_software_ = 0;
  uint64_t cover_cold_write_ = 0;
  uint64_t cover_timing_ = 0;
  uint64_t cover_resets_ = 0;
  uint64_t cover_seeds_ = 0;
  uint64_t cover_seed_saturated_ = 0;
  uint64_t cover_seed_write_ = 0;
  uint64_t cover_seed_refused_ = 0;
  bool last_release_ = false;
};

void Bench::build_checks() {
  results_.checks.reserve(16);
  c_levels_ = &results_.add("adp_levels");
  c_count_ = &results_.add("adp_update_count");
  c_acq_ = &results_.add("adp_acq_done");
  c_release_ = &results_.add("adp_release");
  c_shadow_wr_ = &results_.add("adp_shadow_wr");
  c_shadow_value_ = &results_.add("adp_shadow_coefs/h1/thr");
  c_commit_ = &results_.add("adp_commit");
  c_gate_en_ = &results_.add("adp_gate_en");
  c_gate_clear_ = &results_.add("adp_gate_clear");
  c_sel_ = &results_.add("adp_sel_f1");
  c_tim_valid_ = &results_.add("adp_tim_valid_e1");
  c_tim_token_ = &results_.add("adp_tim_track/x/dec_e1");
  c_protocol_ = &results_.add("stimulus alignment");
}

int Bench::random_step_field() {
  static const int table[] = {0, 1, 2, 3, 4, 6, 8, 8, 8, 10, 12, 15};
  return table[uniform(0, static_cast<int>(sizeof table / sizeof table[0]) - 1)];
}

// ----------------------------------------------------------------------------
// Stimulus generation
// ----------------------------------------------------------------------------
void Bench::new_segment() {
  static const double valid[] = {1.0, 1.0, 0.8, 0.4};
  segment_.valid = valid[uniform(0, 3)];
  segment_.churn = uniform(0, 2) == 0 ? 60 : 600;
  segment_.software_write = chance(0.5) ? 0.02 : 0.2;
  segment_.full_scale = chance(0.3) ? 0.3 : 0.0;
  segment_.gate_period = static_cast<uint32_t>(uniform(0, 4));
  segment_.gate_length = static_cast<uint32_t>(uniform(0, 6));
  cfg_.gate_period = segment_.gate_period;
  cfg_.gate_length = segment_.gate_length;
  for (int s = 0; s < kLevels; ++s) cfg_.level_init[s] = kLevelInitReset[s] + uniform(-60, 60);
  for (int j = 0; j < kThr; ++j) cfg_.thresh_init[j] = kThreshInitReset[j] + uniform(-60, 60);
  if (chance(0.1)) cfg_.level_init[uniform(0, 3)] = chance(0.5) ? 511 : -512;
}

void Bench::evolve_controls(bool after_reset) {
  const double p = 1.0 / segment_.churn;
  if (chance(p)) ctl_.run_a = !ctl_.run_a;
  if (chance(p)) ctl_.run_t = !ctl_.run_t;
  if (chance(p / 3)) ctl_.track = !ctl_.track;
  if (chance(p)) ctl_.en_ffe = !ctl_.en_ffe;
  if (chance(p)) ctl_.en_level = !ctl_.en_level;
  if (kDfe && chance(p)) ctl_.en_h1 = !ctl_.en_h1;
  if (!kDfe) ctl_.en_h1 = false;

  // Halts come in bursts
  if (freeze_ ? chance(0.2) : chance(p / 2)) freeze_ = !freeze_;
  if (hold_ ? chance(0.2) : chance(p / 2)) hold_ = !hold_;
  if (los_ ? chance(0.05) : chance(p / 4)) los_ = !los_;
  ctl_.halt_a = !ctl_.run_a || freeze_ || los_;
  ctl_.halt_t = !ctl_.run_t || hold_ || los_;

  // Settings; the commit interval moves only after a cycle without run_a,
  // which clears its counter
  if (chance(p / 4)) cfg_.step_acq = random_step_field() | random_step_field() << 4 |
                                     random_step_field() << 8 | random_step_field() << 12;
  if (chance(p / 4)) cfg_.step_trk = random_step_field() | random_step_field() << 4 |
                                     random_step_field() << 8 | random_step_field() << 12;
  if (!run_a_last_ && chance(0.05)) {
    static const uint32_t intervals[] = {0, 1, 1, 1, 2, 3, 5, 16};
    cfg_.commit_intvl = intervals[uniform(0, 7)];
  }
  if (chance(p)) cfg_.gate_en = !cfg_.gate_en;
  if (chance(0.01) || after_reset) cfg_.main_pos = uniform(1, 4);
  if (chance(0.005)) cfg_.thresh_init[uniform(0, 2)] = uniform(-512, 511);
  if (chance(p)) adapt_seed_ = !adapt_seed_;
  if (chance(0.002)) cal_ampl_ = chance(0.3) ? uniform(160, 511) : uniform(0, 160);
  if (chance(p)) {
    shadow_gated_ = static_cast<uint32_t>(uniform(0, 0x7FFF));
    shadow_gated_ &= ~(1u << latched_pos_);
  }
}

void Bench::make_word(uint64_t cycle) {
  Word word;
  word.port_cycle = cycle;
  word.index = word_index_++;
  word.extended = history_;
  const bool full = chance(segment_.full_scale);
  for (int n = 0; n < kLanes; ++n)
    word.extended.push_back(full ? (chance(0.5) ? 63 : -64) : uniform(-64, 63));
  std::copy(word.extended.end() - kHist, word.extended.end(), history_.begin());

  // Decisions and corrected samples of any value the decision stage can give
  const int y_limit = kDfe ? 1280 : 512;
  word.level.resize(kLanes);
  word.yhat.resize(kLanes);
  for (int n = 0; n < kLanes; ++n) {
    word.level[n] = static_cast<uint8_t>(uniform(0, 3));
    if (chance(0.6))
      word.yhat[n] = saturate(kLevelInitReset[word.level[n]] + uniform(-120, 120), -y_limit,
                              y_limit - 1);
    else
      word.yhat[n] = uniform(-y_limit, y_limit - 1);
  }
  word.previous = previous_level_;
  previous_level_ = word.level[kLanes - 1];
  words_.push_back(std::move(word));
}

// Inputs of the cycle, except coef_adp_accept
void Bench::drive(uint64_t cycle, LqAdapt::In& in, int* yhat_slots) {
  Vlq_adapt& top = *top_;
  const Word* at_i2 = nullptr;
  Word* at_dec = nullptr;
  for (Word& word : words_) {
    if (word.port_cycle + 2 == cycle) at_i2 = &word;
    if (word.port_cycle + kDelay == cycle) at_dec = &word;
  }

  top.rst_n = !in_reset_;
  top.ctl_halt_a = ctl_.halt_a;
  top.ctl_halt_t = ctl_.halt_t;
  top.ctl_track = ctl_.track;
  top.ctl_en_ffe = ctl_.en_ffe;
  top.ctl_en_h1 = ctl_.en_h1;
  top.ctl_en_level = ctl_.en_level;
  top.ctl_run_a = ctl_.run_a;
  top.cfg_step_acq = cfg_.step_acq;
  top.cfg_step_trk = cfg_.step_trk;
  top.cfg_commit_intvl = cfg_.commit_intvl;
  for (int s = 0; s < kLevels; ++s) put(top.cfg_level_init, 10 * s, 10, cfg_.level_init[s] & 0x3FF);
  for (int j = 0; j < kThr; ++j) put(top.cfg_thresh_init, 10 * j, 10, cfg_.thresh_init[j] & 0x3FF);
  top.cfg_gate_en = cfg_.gate_en;
  top.cfg_gate_period = cfg_.gate_period;
  top.cfg_gate_length = cfg_.gate_length;
  top.cfg_main_pos = cfg_.main_pos;
  top.coef_main_pos = latched_pos_;
  top.coef_shadow_gated = shadow_gated_;
  top.coef_adp_accept = 0;

  // Software shadow write, refused by the registers while adaptation runs
  in.shadow_write = false;
  const double write = cold_cycle_ ? 0.5 : segment_.software_write;
  if (!in_reset_ && !ctl_.run_a && chance(write)) {
    in.shadow_write = true;
    do {
      in.shadow_index = uniform(0, kTaps + kThr);
    } while (in.shadow_index == kTaps && !kDfe);
    in.shadow_data = static_cast<uint32_t>(rng_());
  }
  top.reg_shadow_wr = in.shadow_write;
  top.reg_shadow_idx = in.shadow_index;
  top.reg_wdata = in.shadow_data;

  // Seed strobe of the first idle cycle after a calibration run, which can
  // fall neither in the reset nor in the cold start cycle
  const bool strobe = !in_reset_ && !cold_cycle_ && chance(ctl_.run_a ? 0.002 : 0.01);
  top.cfg_adapt_seed = adapt_seed_;
  top.ing_cal_ampl = static_cast<uint32_t>(cal_ampl_);
  top.ing_cal_seed = strobe;
  in.seed = strobe && adapt_seed_ && !ctl_.run_a;
  in.seed_ampl = cal_ampl_;

  // Word at I2; data is random when no word is there
  top.ing_valid_i2 = at_i2 != nullptr;
  for (int q = 0; q < kExtended; ++q)
    put(top.ffe_ext, 7 * q, 7, (at_i2 ? at_i2->extended[q] : uniform(-64, 63)) & 0x7F);

  // Decision stage, slots from the rotation the unit gave at F1
  top.dec_valid_e = at_dec != nullptr;
  for (int n = 0; n < kLanes; ++n) put(top.dec_level_e, 2 * n, 2, at_dec ? at_dec->level[n] : uniform(0, 3));
  for (int j = 0; j <= kAdaptLanes; ++j) {
    int value = uniform(-2048, 2047);
    if (at_dec && j < kAdaptLanes) value = at_dec->yhat[at_dec->sel + j * kLanes / kAdaptLanes];
    if (at_dec && j == kAdaptLanes) value = at_dec->yhat[at_dec->index % kLanes];
    yhat_slots[j] = value;
    put(top.dec_yhat_e, 12 * j, 12, static_cast<uint32_t>(value) & 0xFFF);
  }
  top.dec_prev_e = at_dec ? at_dec->previous : uniform(0, 3);

  // Same inputs to the model
  in.rst_n = !in_reset_;
  in.ctl = ctl_;
  in.cfg = cfg_;
  in.main_pos = latched_pos_;
  in.shadow_gated = shadow_gated_;
  in.valid_i2 = at_i2 != nullptr;
  in.extended = at_i2 ? at_i2->extended.data() : nullptr;
  in.dec_valid = at_dec != nullptr;
  in.dec_level = at_dec ? at_dec->level.data() : nullptr;
  in.dec_yhat = yhat_slots;
  in.dec_previous = at_dec ? at_dec->previous : 0;
}

// ----------------------------------------------------------------------------
// Compare
// ----------------------------------------------------------------------------
void Bench::compare(uint64_t cycle, const LqAdapt::Out& expected, bool accept) {
  Vlq_adapt& top = *top_;
  char text[256];

  bool levels_ok = true;
  int seen_levels[kLevels];
  for (int s = 0; s < kLevels; ++s) {
    seen_levels[s] = get_signed(get(top.adp_levels, 10 * s, 10), 10);
    levels_ok &= seen_levels[s] == expected.levels[s];
  }
  std::snprintf(text, sizeof text, "expected %d %d %d %d seen %d %d %d %d", expected.levels[0],
                expected.levels[1], expected.levels[2], expected.levels[3], seen_levels[0],
                seen_levels[1], seen_levels[2], seen_levels[3]);
  results_.compare(*c_levels_, cycle, levels_ok, text);

  std::snprintf(text, sizeof text, "expected %u seen %u", expected.update_count,
                static_cast<unsigned>(top.adp_update_count));
  results_.compare(*c_count_, cycle, top.adp_update_count == expected.update_count, text);
  std::snprintf(text, sizeof text, "expected %d seen %d", expected.acq_done, top.adp_acq_done);
  results_.compare(*c_acq_, cycle, top.adp_acq_done == expected.acq_done, text);
  std::snprintf(text, sizeof text, "expected %d seen %d", expected.release, top.adp_release);
  results_.compare(*c_release_, cycle, top.adp_release == expected.release, text);

  // Shadow write and its values
  std::snprintf(text, sizeof text, "expected %d seen %d", expected.shadow_write, top.adp_shadow_wr);
  results_.compare(*c_shadow_wr_, cycle, top.adp_shadow_wr == expected.shadow_write, text);
  if (top.adp_shadow_wr && expected.shadow_write) {
    std::string detail;
    for (int i = 0; i < kTaps; ++i) {
      const int seen = get_signed(get(top.adp_shadow_coefs, 9 * i, 9), 9);
      if (seen != expected.shadow_coef[i])
        detail += " c" + std::to_string(i) + " expected " + std::to_string(expected.shadow_coef[i]) +
                  " seen " + std::to_string(seen);
    }
    const int h1 = get_signed(top.adp_shadow_h1, lq::kH1W);
    if (h1 != expected.shadow_h1)
      detail += " h1 expected " + std::to_string(expected.shadow_h1) + " seen " + std::to_string(h1);
    for (int j = 0; j < kThr; ++j) {
      const int seen = get_signed(get(top.adp_shadow_thr, 10 * j, 10), 10);
      if (seen != expected.shadow_thr[j])
        detail += " T" + std::to_string(j) + " expected " + std::to_string(expected.shadow_thr[j]) +
                  " seen " + std::to_string(seen);
    }
    results_.compare(*c_shadow_value_, cycle, detail.empty(), detail);
  }

  // Commit request, gate enable, and the release clear of an accepted commit
  std::snprintf(text, sizeof text, "expected %d seen %d", expected.commit, top.adp_commit);
  results_.compare(*c_commit_, cycle, top.adp_commit == expected.commit, text);
  if (top.adp_commit && expected.commit) {
    std::snprintf(text, sizeof text, "expected %d seen %d", expected.gate_enable, top.adp_gate_en);
    results_.compare(*c_gate_en_, cycle, top.adp_gate_en == expected.gate_enable, text);
    if (accept) {
      std::snprintf(text, sizeof text, "expected %d seen %d", expected.gate_clear,
                    top.adp_gate_clear);
      results_.compare(*c_gate_clear_, cycle, top.adp_gate_clear == expected.gate_clear, text);
    }
  }

  // Timing token
  std::snprintf(text, sizeof text, "expected %d seen %d", expected.tim_valid, top.adp_tim_valid_e1);
  results_.compare(*c_tim_valid_, cycle, top.adp_tim_valid_e1 == expected.tim_valid, text);
  if (top.adp_tim_valid_e1 && expected.tim_valid) {
    std::string detail;
    if (top.adp_tim_track_e1 != expected.tim_track) detail += " track";
    for (int j = 0; j < kAdaptLanes; ++j) {
      const int x0 = get_signed(get(top.adp_tim_x_e1, 14 * j, 7), 7);
      const int x1 = get_signed(get(top.adp_tim_x_e1, 14 * j + 7, 7), 7);
      const int d0 = static_cast<int>(get(top.adp_tim_dec_e1, 4 * j, 2));
      const int d1 = static_cast<int>(get(top.adp_tim_dec_e1, 4 * j + 2, 2));
      if (x0 != expected.tim_x[j][0] || x1 != expected.tim_x[j][1] || d0 != expected.tim_dec[j][0] ||
          d1 != expected.tim_dec[j][1]) {
        char slot[120];
        std::snprintf(slot, sizeof slot, " slot %d expected x %d %d dec %d %d seen x %d %d dec %d %d",
                      j, expected.tim_x[j][0], expected.tim_x[j][1], expected.tim_dec[j][0],
                      expected.tim_dec[j][1], x0, x1, d0, d1);
        detail += slot;
        break;
      }
    }
    results_.compare(*c_tim_token_, cycle, detail.empty(), detail);
  }
}

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------
void Bench::run(uint64_t cycles) {
  Vlq_adapt& top = *top_;
  new_segment();
  int yhat_slots[kAdaptLanes + 1] = {};

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    // Datapath reset now and then, under traffic
    const bool was_reset = in_reset_;
    if (reset_left_ > 0) {
      --reset_left_;
      in_reset_ = true;
    } else if (chance(1.0 / 8000)) {
      reset_left_ = uniform(0, 3);
      in_reset_ = true;
      ++cover_resets_;
    } else {
      in_reset_ = false;
    }
    const bool cold_cycle = was_reset && !in_reset_;
    cold_cycle_ = cold_cycle;
    if (in_reset_) {
      words_.clear();
      std::fill(history_.begin(), history_.end(), 0);
      previous_level_ = 0;
      word_index_ = 0;
      pending_ = false;
      if (!was_reset) new_segment();
    }

    evolve_controls(cold_cycle);
    if (in_reset_ || cold_cycle) latched_pos_ = cfg_.main_pos;

    // Word on the port in this cycle, and words that have left the unit
    if (!in_reset_ && chance(segment_.valid)) make_word(cycle);
    while (!words_.empty() && words_.front().port_cycle + kDelay < cycle) words_.pop_front();

    LqAdapt::In in;
    drive(cycle, in, yhat_slots);
    if (cold_cycle && in.shadow_write) ++cover_cold_write_;
    if (in.shadow_write) ++cover_software_;
    if (in.seed) ++cover_seeds_;
    if (in.seed && 3 * in.seed_ampl > 511) ++cover_seed_saturated_;
    if (in.seed && in.shadow_write && in.shadow_index > kTaps) ++cover_seed_write_;
    if (top.ing_cal_seed && !in.seed) ++cover_seed_refused_;

    // Low phase, then the commit answer of the coefficient unit
    top.clk = 0;
    top.eval();
    if (pending_ && applied_ && cycle >= applied_cycle_ + 1) pending_ = false;
    const bool accept =
        !in_reset_ && top.adp_commit && (!pending_ || (applied_ && applied_cycle_ == cycle));
    top.coef_adp_accept = accept;
    top.eval();

    LqAdapt::Out expected;
    model_.outputs(in, expected);
    compare(cycle, expected, accept);

    // Rotation of the word at F1 drives the slots of the decision stage
    for (Word& word : words_)
      if (word.port_cycle + 3 == cycle) {
        word.sel = static_cast<int>(top.adp_sel_f1);
        if (model_.update_f1()) {
          char text[80];
          std::snprintf(text, sizeof text, "expected %d seen %d", expected.sel_f1, word.sel);
          results_.compare(*c_sel_, cycle, word.sel == expected.sel_f1, text);
        }
        if (word.sel < 0 || word.sel >= kLanes / kAdaptLanes) word.sel = 0;
      }

    // Cover
    if (expected.shadow_write) ++cover_shadow_;
    if (expected.commit && accept) ++cover_accepted_;
    if (expected.commit && !accept) ++cover_dropped_;
    if (expected.commit && accept && expected.gate_enable) ++cover_gated_commits_;
    if (expected.tim_valid) ++cover_timing_;
    if (expected.release && !last_release_) ++cover_releases_;
    if (!expected.release && last_release_ && !in_reset_) ++cover_release_ends_;
    last_release_ = expected.release;
    const uint64_t before = model_.update_count();

    // Coefficient unit: pending set, software commits while adaptation stops
    if (accept) {
      pending_ = true;
      applied_ = false;
      if (top.adp_gate_en) shadow_gated_ = static_cast<uint32_t>(uniform(0, 0x7FFF)) & ~(1u << latched_pos_);
      if (top.adp_gate_clear) shadow_gated_ = 0;
    } else if (!in_reset_ && !ctl_.run_a && !pending_ && chance(0.01)) {
      pending_ = true;
      applied_ = false;
    }
    if (pending_ && !applied_ && !words_.empty() && words_.back().port_cycle == cycle) {
      applied_ = true;
      applied_cycle_ = cycle + 1;
    }

    model_.clock(in, accept);
    run_a_last_ = ctl_.run_a;
    if (model_.update_count() != before) {
      ++cover_tokens_;
      const LqAccumulators& acc = model_.accumulators();
      for (int i = 0; i < kTaps; ++i)
        if (acc.coef[i] == (1 << 21) - 1 || acc.coef[i] == -(1 << 21)) ++cover_saturated_;
    }

    top.clk = 1;
    top.eval();
    context_->timeInc(1);
  }
  results_.compare(*c_protocol_, cycles, model_.protocol_errors() == 0,
                   std::to_string(model_.protocol_errors()) + " words out of step");
}

int Bench::report() {
  int passed = 0;
  int failed = 0;
  for (const Check& check : results_.checks) {
    const bool ok = check.failed == 0 && check.compared > 0;
    std::printf("%s %s: %llu compared, %llu failed\n", ok ? "PASS" : "FAIL", check.name.c_str(),
                static_cast<unsigned long long>(check.compared),
                static_cast<unsigned long long>(check.failed));
    ok ? ++passed : ++failed;
  }

  // Every case must have been reached
  const struct {
    const char* name;
    uint64_t count;
  } covers[] = {
      {"applied tokens", cover_tokens_},
      {"adaptation shadow writes", cover_shadow_},
      {"accepted commits", cover_accepted_},
      {"dropped commits", cover_dropped_},
      {"commits with the gate enable", cover_gated_commits_},
      {"releases", cover_releases_},
      {"release ends", cover_release_ends_},
      {"saturated tap accumulators", cover_saturated_},
      {"software shadow writes", cover_software_},
      {"software writes in the cold start cycle", cover_cold_write_},
      {"timing tokens", cover_timing_},
      {"resets under traffic", cover_resets_},
      {"seeds", cover_seeds_},
      {"seeds with saturated values", cover_seed_saturated_},
      {"seeds with a threshold write", cover_seed_write_},
      {"seed strobes without a seed", cover_seed_refused_},
  };
  for (const auto& cover : covers) {
    const bool ok = cover.count > 0;
    std::printf("%s cover %s: %llu\n", ok ? "PASS" : "FAIL", cover.name,
                static_cast<unsigned long long>(cover.count));
    ok ? ++passed : ++failed;
  }
  // One run is one test; its output checks and covers are reported apart
  std::printf("checks: %d passed, %d failed\n", passed, failed);
  std::printf("%d passed, %d failed\n", failed ? 0 : 1, failed ? 1 : 0);
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  uint64_t cycles = kLanes > 40 ? 150000 : 400000;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = static_cast<uint32_t>(std::atoi(argv[i] + 6));
    if (!std::strncmp(argv[i], "+cycles=", 8)) cycles = std::strtoull(argv[i] + 8, nullptr, 10);
  }
  std::printf("lq_adapt LANES=%d DFE=%d seed %u, %llu cycles\n", kLanes, kDfe ? 1 : 0, seed,
              static_cast<unsigned long long>(cycles));
  Bench bench(seed);
  bench.run(cycles);
  return bench.report();
}
