// ============================================================================
// tic_with_eq.cpp : lq_tic and lq_eq_dfe on one ADC stream
// ============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vlq_eq_dfe.h"
#include "Vlq_tic.h"
#include "lq_eq_regs.h"
#include "lq_harness.h"
#include "lq_model.h"
#include "lq_serial_eq.h"
#include "lq_tic_harness.h"
#include "lq_tic_regs.h"
#include "tic_measure.h"

#ifndef TIC_EQ_LANES
#define TIC_EQ_LANES 80
#endif

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int      kLanes         = TIC_EQ_LANES;
constexpr int      kSubAdcs       = 16;
constexpr int64_t  kTicLimit      = int64_t(1) << 28;  // samples allowed to reach TRACK
constexpr int64_t  kEqBudget      = int64_t(1) << 21;  // symbols from the equalizer's bring-up
constexpr int64_t  kEqMeasure     = int64_t(1) << 22;
constexpr int      kSettleWords   = 2;
constexpr int      kTailWords     = 2;
constexpr int      kFreezeWords   = 8;
constexpr int      kIdleCycles    = 32;
constexpr int      kResetCycles   = 4;
constexpr int      kPhaseDelay    = channel_model::kPhyDelayWords;
constexpr uint32_t kCalWords      = 1024;  // measures the amplitude, closes no trim block
constexpr double   kSnrMargin     = 0.5;
constexpr double   kSerFactor     = 2.0;
constexpr uint64_t kMismatchSeed  = 1;
constexpr uint64_t kWaveSeed      = 21;
constexpr int      kTicPhaseTrack = 4;
const char* const  kChannel       = "2km";

const char* verdict(bool pass) { return pass ? "PASS" : "FAIL"; }

// Engine register writes ahead of the start, for exploring other reset values
bool add_write(const std::string& assignment, std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  static const std::map<std::string, uint32_t> registers = {
      {"window", LQ_TIC_REG_WINDOW},       {"decimate", LQ_TIC_REG_DECIMATE},
      {"settle", LQ_TIC_REG_SETTLE},       {"phase_windows", LQ_TIC_REG_PHASE_WINDOWS},
      {"step_acq", LQ_TIC_REG_STEP_ACQ},   {"step_trk", LQ_TIC_REG_STEP_TRK},
      {"max_step", LQ_TIC_REG_MAX_STEP},   {"los_level", LQ_TIC_REG_LOS_LEVEL},
      {"lock_windows", LQ_TIC_REG_LOCK_WINDOWS}};
  size_t equals = assignment.find('=');
  if (equals == std::string::npos) return false;
  auto found = registers.find(assignment.substr(0, equals));
  if (found == registers.end()) return false;
  writes.emplace_back(found->second, static_cast<uint32_t>(std::strtoul(assignment.c_str() + equals + 1, nullptr, 0)));
  return true;
}

int64_t words_for(int64_t symbols) { return (symbols + kLanes - 1) / kLanes; }

// ----------------------------------------------------------------------------
// Bench: the equalizer's harness steps the engine with every word
// ----------------------------------------------------------------------------
// The engine's harness hands its source the trims of the previous cycle, so
// the PHY delay is one cycle short of the delay seen from the trim ports.
class Bench {
 public:
  Bench(const tic::Stimulus& stimulus, const channel_model::NoiseLevel& level)
      : level_(level),
        waveform_(tic::make_waveform(stimulus, kWaveSeed)),
        mismatch_(tic::draw_mismatch(kMismatchSeed, kSubAdcs)),
        phy_(waveform_, mismatch_, 0.0, kWaveSeed, tic::kDefaultDelay - 1),
        eq_(kLanes, true, static_cast<uint32_t>(kMismatchSeed)),
        tic_(kLanes, kSubAdcs, static_cast<uint32_t>(kMismatchSeed)),
        datapath_(kLanes, true) {
    phases_.assign(kPhaseDelay, lq::kPhaseMid);
    tic_.set_source([this](std::vector<int>& samples, bool& hold) {
      hold = false;
      if (!word_valid_) return false;
      samples = word_;
      return true;
    });
    eq_.set_source([this](std::vector<int>& samples) { return source(samples); });
    eq_.set_sink([this](const std::vector<uint8_t>& levels) { sink(levels); });
  }

  LqHarness<Vlq_eq_dfe>& eq() { return eq_; }
  TicHarness<Vlq_tic>& tic() { return tic_; }
  tic::Phy& phy() { return phy_; }
  const tic::Mismatch& mismatch() const { return mismatch_; }
  bool tic_tracking() const { return tic_tracking_; }
  int64_t track_sample() const { return track_sample_; }

  void stream(int64_t words) {
    words_left_ = words;
    while (words_left_ > 0) eq_.step();
  }

  void stream_until_track(int64_t limit) {
    words_left_ = limit;
    while (!tic_tracking_ && phy_.samples_sent() < limit) eq_.step();
    words_left_ = 0;
  }

  void idle(int cycles) { eq_.run(cycles); }

  // Serial samples from here on, mismatch-free at the equalizer's own phase
  void record() {
    record_first_ = phy_.samples_sent();
    recording_ = true;
  }

  void restart_counts(int main_pos) {
    main_pos_ = main_pos;
    words_in_ = 0;
    words_out_ = 0;
    const int thresh_init[lq::kThr] = {LQ_THRESH_INIT0_RESET, LQ_THRESH_INIT1_RESET, LQ_THRESH_INIT2_RESET};
    datapath_.cold_start(main_pos, thresh_init);
  }

  // The model takes the block's set from the next word. Output words from
  // settle words later are counted for count words.
  void measure(const LqCoefSet& set, const int* trims, int64_t settle, int64_t count, int shift) {
    datapath_.set_active(set);
    for (int k = 0; k < lq::kSubAdc; ++k) datapath_.set_trim(k, trims[k]);
    expected_.clear();
    arm_word_ = words_in_;
    count_first_ = words_in_ + settle;
    count_end_ = count_first_ + count;
    shift_ = shift;
  }

  int64_t first_symbol() const { return record_first_ + count_first_ * kLanes - main_pos_ + shift_; }
  int64_t end_symbol() const { return record_first_ + count_end_ * kLanes - main_pos_ + shift_; }
  const std::vector<double>& serial_samples() const { return serial_x_; }
  int64_t record_first() const { return record_first_; }
  uint8_t level(int64_t symbol) { return waveform_->level(symbol); }

  int64_t errors = 0;
  int64_t measured = 0;
  int64_t mismatched_words = 0;
  int64_t compared_words = 0;
  channel_model::SnrMeter meter;

 private:
  bool source(std::vector<int>& samples) {
    word_valid_ = words_left_ > 0;
    if (word_valid_) {
      int code = phases_.front();
      phases_.pop_front();
      phases_.push_back(eq_.phase_code());
      phy_.set_common_delay((code - lq::kPhaseMid) / double(channel_model::kOversample));

      tic::Codes codes;
      const auto& trims = tic_.trims();
      for (int k = 0; k < kSubAdcs; ++k) {
        codes.offset[k] = trims[0][k];
        codes.gain[k] = trims[1][k];
        codes.skew[k] = trims[2][k];
      }
      int64_t first = phy_.samples_sent();
      phy_.word(kLanes, codes, word_);
      samples = word_;
      if (recording_) {
        double delay = (level_.phase_code - lq::kPhaseMid) / double(channel_model::kOversample);
        for (int n = 0; n < kLanes; ++n) serial_x_.push_back(waveform_->value(first + n, delay));
      }

      LqWord word;
      datapath_.process(samples, word);
      if (arm_word_ >= 0 && words_in_ >= arm_word_) expected_.push_back(std::move(word));
      ++words_in_;
      --words_left_;
    }

    tic_.step();
    if (!tic_tracking_ && tic_.irq()) {
      tic_tracking_ = true;
      track_sample_ = phy_.samples_sent();
    }
    return word_valid_;
  }

  void sink(const std::vector<uint8_t>& levels) {
    int64_t index = words_out_++;
    if (arm_word_ < 0 || index < arm_word_ || expected_.empty()) return;
    const LqWord& word = expected_.front();
    if (index >= count_first_ && index < count_end_) {
      ++compared_words;
      if (levels != word.levels) ++mismatched_words;
      for (int n = 0; n < kLanes; ++n) {
        errors += levels[n] != waveform_->level(record_first_ + index * kLanes + n - main_pos_ + shift_);
        meter.add(word.yhat[n], word.levels[n]);
      }
      measured += kLanes;
    }
    expected_.pop_front();
  }

  channel_model::NoiseLevel level_;
  std::shared_ptr<tic::Waveform> waveform_;
  tic::Mismatch mismatch_;
  tic::Phy phy_;
  LqHarness<Vlq_eq_dfe> eq_;
  TicHarness<Vlq_tic> tic_;
  LqDatapath datapath_;

  std::deque<int> phases_;
  std::vector<int> word_;
  bool word_valid_ = false;
  int64_t words_left_ = 0;
  bool tic_tracking_ = false;
  int64_t track_sample_ = -1;

  bool recording_ = false;
  int64_t record_first_ = 0;
  std::vector<double> serial_x_;

  int main_pos_ = 2;
  int64_t words_in_ = 0;
  int64_t words_out_ = 0;
  int64_t arm_word_ = -1;
  int64_t count_first_ = 0;
  int64_t count_end_ = 0;
  int shift_ = 0;
  std::deque<LqWord> expected_;
};

// ----------------------------------------------------------------------------
// Equalizer state over APB
// ----------------------------------------------------------------------------
struct EqState {
  LqCoefSet next;
  int trims[lq::kSubAdc] = {};
  int phase_code = lq::kPhaseMid;
  uint32_t step = 0;
  bool pending = false;
};

EqState read_state(LqHarness<Vlq_eq_dfe>& eq, std::string& problem) {
  auto read = [&](uint32_t addr) {
    bool error = false;
    uint32_t data = eq.apb_read(addr, &error);
    if (error && problem.empty()) problem = "PSLVERR on an equalizer read";
    return data;
  };
  EqState state;
  state.pending = read(LQ_REG_STATUS) & (1u << LQ_STATUS_PENDING);
  uint32_t gated = read(state.pending ? LQ_REG_SHADOW_GATED : LQ_REG_ACTIVE_GATED);
  for (int i = 0; i < lq::kTaps; ++i) {
    state.next.gated[i] = (gated >> i) & 1;
    int coef = lq::sign_extend(read(state.pending ? LQ_REG_SHADOW_C(i) : LQ_REG_ACTIVE_C(i)), 9);
    state.next.coef[i] = state.pending && state.next.gated[i] ? 0 : coef;
  }
  state.next.h1 = lq::sign_extend(read(state.pending ? LQ_REG_SHADOW_H1 : LQ_REG_ACTIVE_H1), LQ_H1_FIELD_W);
  for (int j = 0; j < lq::kThr; ++j)
    state.next.thr[j] = lq::sign_extend(read(state.pending ? LQ_REG_SHADOW_T(j) : LQ_REG_ACTIVE_T(j)), 10);
  for (int r = 0; r < 4; ++r) {
    uint32_t trims = read(LQ_REG_TRIM(r));
    for (int b = 0; b < 4; ++b) state.trims[4 * r + b] = lq::sign_extend(trims >> (8 * b), 7);
  }
  state.phase_code = eq.phase_code();
  state.step = (read(LQ_REG_SEQ_STATE) >> LQ_SEQ_STATE_STEP_LSB) & 7;
  return state;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  bool usage = argc < 2;
  for (int a = 2; a < argc && !usage; ++a) usage = !add_write(argv[a], writes);
  if (usage) {
    std::fprintf(stderr, "usage: %s LEVELS [register=value]...\n", argv[0]);
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  int passed = 0;
  int failed = 0;
  auto check = [&](bool pass) { pass ? ++passed : ++failed; };

  try {
    std::vector<channel_model::NoiseLevel> levels = channel_model::read_noise_levels(argv[1]);
    const channel_model::NoiseLevel* level = channel_model::find_noise_level(levels, kChannel, "lq_eq_dfe");
    std::vector<tic::Stimulus> list = tic::stimuli(argv[1]);
    const tic::Stimulus* found = tic::find_stimulus(list, kChannel);
    if (!level || !found) throw std::runtime_error("no 2 km noise level");
    tic::Stimulus stimulus = *found;
    stimulus.phase_code = lq::kPhaseMid;

    Bench bench(stimulus, *level);
    std::string problem;
    std::printf("lq_tic and lq_eq_dfe at LANES = %d on one stream: %s, noise %.4f LSB, P %d, serial phase code %d, "
                "mismatch seed %llu (%s)\n",
                kLanes, kChannel, level->noise_lsb, level->main_pos, level->phase_code,
                static_cast<unsigned long long>(kMismatchSeed), tic::describe(bench.mismatch()).c_str());

    // Engine to TRACK with the equalizer idle
    bench.tic().hard_reset(kResetCycles);
    bench.eq().hard_reset(kResetCycles);
    bool refused = bench.tic().apb_write(LQ_TIC_REG_INT_ENABLE, 1u << LQ_TIC_INT_TRACK);
    if (!writes.empty()) {
      refused |= bench.tic().apb_write(LQ_TIC_REG_CTRL, 0);
      for (const auto& write : writes) refused |= bench.tic().apb_write(write.first, write.second);
      refused |= bench.tic().apb_write(LQ_TIC_REG_CTRL, 1u << LQ_TIC_CTRL_RUN);
      std::printf("  engine registers at reset except");
      for (int a = 2; a < argc; ++a) std::printf(" %s", argv[a]);
      std::printf("\n");
    }
    if (refused) problem = "engine register write refused";
    bench.stream_until_track(kTicLimit);
    bool reached = bench.tic_tracking();
    check(reached);
    std::printf("  engine TRACK from sample %lld, limit %lld  %s\n", static_cast<long long>(bench.track_sample()),
                static_cast<long long>(kTicLimit), verdict(reached));

    // Equalizer bring-up without its offset correction: the calibration run
    // is kept short of the first 2^CAL_SHIFT samples of a sub-ADC, so it only
    // measures the amplitude for the level seed
    auto write = [&](uint32_t addr, uint32_t data) {
      if (bench.eq().apb_write(addr, data) && problem.empty()) problem = "PSLVERR on an equalizer write";
    };
    write(LQ_REG_MAIN_POS, static_cast<uint32_t>(level->main_pos));
    write(LQ_REG_CAL_WORDS, kCalWords);
    write(LQ_REG_SEQ_CTRL, (1u << LQ_SEQ_CTRL_EN) | (1u << LQ_SEQ_CTRL_AUTO));
    write(LQ_REG_CTRL, 1u << LQ_CTRL_DP_RESET);
    bench.idle(kIdleCycles);
    write(LQ_REG_CTRL, 0);
    for (int waited = 0; bench.eq().apb_read(LQ_REG_STATUS) & (1u << LQ_STATUS_DP_RESET); ++waited)
      if (waited > kIdleCycles) {
        problem = "equalizer datapath reset never released";
        break;
      }
    bench.restart_counts(level->main_pos);
    bench.record();
    bench.stream(words_for(kEqBudget));

    // Frozen set, then the measurement
    write(LQ_REG_ADAPT_CTRL, bench.eq().apb_read(LQ_REG_ADAPT_CTRL) | (1u << LQ_ADAPT_CTRL_FREEZE));
    bench.stream(kFreezeWords);
    bench.idle(kIdleCycles);
    EqState state = read_state(bench.eq(), problem);
    const int unit = channel_model::kOversample;
    int shift = static_cast<int>(std::floor((state.phase_code - lq::kPhaseMid + unit / 2) / double(unit)));
    int64_t measure_words = words_for(kEqMeasure);
    bench.measure(state.next, state.trims, kSettleWords, measure_words, shift);
    bench.stream(kSettleWords + measure_words + kTailWords);
    bench.idle(kIdleCycles);
    int tic_phase = static_cast<int>(
        (bench.tic().apb_read(LQ_TIC_REG_STATUS) >> LQ_TIC_STATUS_PHASE_LSB) & 7);

    // Serial equalizer on the mismatch-free samples of the same symbols
    const std::vector<double>& x = bench.serial_samples();
    int64_t total = static_cast<int64_t>(x.size());
    std::vector<uint8_t> sent(total);
    for (int64_t k = 0; k < total; ++k) sent[k] = bench.level(bench.record_first() + k);
    int64_t first = bench.first_symbol() - bench.record_first();
    int64_t end = bench.end_symbol() - bench.record_first();
    channel_model::SerialSettings settings;
    settings.main_pos = level->main_pos;
    settings.dfe = true;
    settings.measure = total;
    channel_model::SnrMeter serial_meter;
    int64_t serial_errors = 0;
    int64_t serial_count = 0;
    channel_model::run_serial(x.data(), sent.data(), total, settings,
                              [&](int64_t k, double y, int decision, const channel_model::SerialState&) {
                                if (k < first || k >= end) return;
                                serial_meter.add(y, decision);
                                serial_errors += decision != sent[k];
                                ++serial_count;
                              });

    // Checks
    bool trims_zero = true;
    for (int k = 0; k < lq::kSubAdc; ++k) trims_zero &= state.trims[k] == 0;
    int errors = bench.tic().assertion_errors() + bench.eq().assertion_errors();
    if (errors && problem.empty()) problem = std::to_string(errors) + " assertion errors";
    double block_snr = bench.meter.snr_db();
    double serial_snr = serial_meter.snr_db();
    double block_ser = bench.measured ? static_cast<double>(bench.errors) / bench.measured : 1.0;
    double serial_ser = serial_count ? static_cast<double>(serial_errors) / serial_count : 1.0;
    bool complete = problem.empty() && serial_count == bench.measured && bench.measured > 0;
    bool snr_pass = complete && block_snr >= serial_snr - kSnrMargin;
    bool ser_pass = complete && block_ser <= kSerFactor * serial_ser;
    bool match_pass = complete && bench.mismatched_words == 0 && bench.compared_words == measure_words;
    bool tic_pass = problem.empty() && tic_phase == kTicPhaseTrack;
    check(trims_zero);
    check(snr_pass);
    check(ser_pass);
    check(match_pass);
    check(tic_pass);

    std::printf("  equalizer step %u, phase code %d, h1 %.2f, trims", state.step, state.phase_code,
                state.next.h1 / double(1 << lq::kH1Frac));
    for (int k = 0; k < lq::kSubAdc; ++k) std::printf(" %d", state.trims[k]);
    std::printf(", all 0  %s\n", verdict(trims_zero));
    std::printf("  engine codes   %s\n", tic::describe(bench.phy().applied(), kSubAdcs).c_str());
    std::printf("  best codes     %s\n", tic::describe(tic::best_codes(bench.mismatch()), kSubAdcs).c_str());
    std::printf("  SNR  block %6.2f dB, serial %6.2f dB, limit >= %6.2f dB  %s\n", block_snr, serial_snr,
                serial_snr - kSnrMargin, verdict(snr_pass));
    std::printf("  SER  block %9.3e (%lld), serial %9.3e (%lld), limit <= %9.3e, %lld symbols  %s\n", block_ser,
                static_cast<long long>(bench.errors), serial_ser, static_cast<long long>(serial_errors),
                kSerFactor * serial_ser, static_cast<long long>(bench.measured), verdict(ser_pass));
    std::printf("  decisions equal the datapath model in %lld of %lld words  %s\n",
                static_cast<long long>(bench.compared_words - bench.mismatched_words),
                static_cast<long long>(measure_words), verdict(match_pass));
    std::printf("  engine phase %d at the end, TRACK is %d  %s\n", tic_phase, kTicPhaseTrack, verdict(tic_pass));
    if (!problem.empty()) std::printf("  problem: %s\n", problem.c_str());
  } catch (const std::exception& error) {
    std::printf("stopped, %s  FAIL\n", error.what());
    check(false);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
