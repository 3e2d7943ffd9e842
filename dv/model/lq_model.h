// ============================================================================
// lq_model.h : transaction-level reference model of the equalizer
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

// ----------------------------------------------------------------------------
// Formats and register map
// ----------------------------------------------------------------------------
namespace lq {

constexpr int kSubAdc = 16;
constexpr int kTaps = 15;
constexpr int kHist = 14;
constexpr int kThr = 3;
constexpr int kLatFfe = 5;
constexpr int kLatDfe = 8;
constexpr int kLosDelay = 5;
constexpr int kPhaseMid = 64;
constexpr int kUnity = 128;
constexpr int kErrFfe = 4;
constexpr int kErrDfe = 7;
constexpr int kLevels = 4;
constexpr int kAdaptLanes = 10;
constexpr int kTrackDiv = 64;
constexpr int kAccW = 22;
constexpr int kH1Frac = 2;
constexpr int kH1W = 9 + kH1Frac;
constexpr int kH1Scale = 1 << kH1Frac;
constexpr int kPhaseFrac = 12;
constexpr int kPhaseAccMax = (1 << 19) - 1;
constexpr int kHistBins = 64;
constexpr int kPrbsLockRun = 4;
constexpr int kPrbsDelay = 4;
constexpr int kCalBack = 3;        // a run takes words from its start cycle - 3
constexpr int kCalTrimDelay = 4;   // a correction applies from the block's last word + 4
constexpr int kCalBusyDelay = 5;   // CAL_BUSY reads 0 from the run's last word + 5
constexpr int kCalAmplWords = 1024;
constexpr int kCalAmplLanes = 16;
constexpr int kCalAmplShift = 12;
constexpr int kLosJudgeDelay = 3;  // LOS_ON and LOS_OFF as held in last word + 3

// clang-format off
constexpr uint32_t kRegId          = 0x000;
constexpr uint32_t kRegConfig      = 0x004;
constexpr uint32_t kRegCtrl        = 0x008;
constexpr uint32_t kRegCmd         = 0x00C;
constexpr uint32_t kRegIrqStatus   = 0x010;
constexpr uint32_t kRegIrqEnable   = 0x014;
constexpr uint32_t kRegStatus      = 0x018;
constexpr uint32_t kRegTrim0       = 0x040;
constexpr uint32_t kRegSatCount    = 0x050;
constexpr uint32_t kRegLosLevel    = 0x054;
constexpr uint32_t kRegLosWindow   = 0x058;
constexpr uint32_t kRegLosOn       = 0x05C;
constexpr uint32_t kRegLosOff      = 0x060;
constexpr uint32_t kRegCalWords    = 0x064;
constexpr uint32_t kRegCalShift    = 0x068;
constexpr uint32_t kRegCalAmpl     = 0x06C;
constexpr uint32_t kRegShadowC0    = 0x100;
constexpr uint32_t kRegShadowH1    = 0x140;
constexpr uint32_t kRegShadowT0    = 0x144;
constexpr uint32_t kRegMainPos     = 0x150;
constexpr uint32_t kRegGateThresh  = 0x154;
constexpr uint32_t kRegGateCtrl    = 0x158;
constexpr uint32_t kRegThreshInit0 = 0x15C;
constexpr uint32_t kRegActiveC0    = 0x180;
constexpr uint32_t kRegActiveH1    = 0x1C0;
constexpr uint32_t kRegActiveT0    = 0x1C4;
constexpr uint32_t kRegActiveGated = 0x1D0;
constexpr uint32_t kRegShadowGated = 0x1D4;
constexpr uint32_t kRegCommitCount = 0x1D8;
constexpr uint32_t kRegAdaptCtrl   = 0x200;
constexpr uint32_t kRegStepAcq     = 0x204;
constexpr uint32_t kRegStepTrk     = 0x208;
constexpr uint32_t kRegCommitIntvl = 0x20C;
constexpr uint32_t kRegLevelInit0  = 0x210;
constexpr uint32_t kRegLevel0      = 0x220;
constexpr uint32_t kRegGatePeriod  = 0x230;
constexpr uint32_t kRegGateLength  = 0x234;
constexpr uint32_t kRegUpdateCount = 0x238;
constexpr uint32_t kRegAdaptStatus = 0x23C;
constexpr uint32_t kRegTimingCtrl  = 0x280;
constexpr uint32_t kRegTimingGain  = 0x284;
constexpr uint32_t kRegPhaseStep   = 0x288;
constexpr uint32_t kRegPhaseCode   = 0x28C;
constexpr uint32_t kRegTimingStatus = 0x290;
constexpr uint32_t kRegTimingInteg = 0x294;
constexpr uint32_t kRegTimingBias  = 0x298;
constexpr uint32_t kRegMonCtrl     = 0x300;
constexpr uint32_t kRegMonWindow   = 0x304;
constexpr uint32_t kRegErrPow0Lo   = 0x308;
constexpr uint32_t kRegErrCnt0     = 0x328;
constexpr uint32_t kRegMonCount    = 0x338;
constexpr uint32_t kRegPrbsCtrl    = 0x340;
constexpr uint32_t kRegPrbsStatus  = 0x344;
constexpr uint32_t kRegPrbsErrLo   = 0x348;
constexpr uint32_t kRegPrbsErrHi   = 0x34C;
constexpr uint32_t kRegSeqCtrl     = 0x380;
constexpr uint32_t kRegSeqState    = 0x384;
constexpr uint32_t kRegSeqLen0     = 0x388;
constexpr uint32_t kRegHist0       = 0x400;

constexpr uint32_t kIdValue        = 0x4C514551;
constexpr int      kVersionMajor   = 1;
constexpr int      kVersionMinor   = 1;

constexpr uint32_t kCmdCommit      = 1u << 0;
constexpr uint32_t kCmdSatClear    = 1u << 1;
constexpr uint32_t kCmdCalStart    = 1u << 2;
constexpr uint32_t kCmdGateClear   = 1u << 3;
constexpr uint32_t kCmdPrbsClear   = 1u << 4;
constexpr uint32_t kCmdSeqStart    = 1u << 5;
constexpr uint32_t kCmdBuiltMask   = 0x3F;

constexpr int      kIrqLosSet      = 0;
constexpr int      kIrqLosClear    = 1;
constexpr int      kIrqSat         = 2;
constexpr int      kIrqCalDone     = 3;
constexpr int      kIrqPhaseRail   = 4;
constexpr int      kIrqSeqDone     = 5;
constexpr int      kIrqPrbsErr     = 6;
constexpr int      kIrqCount       = 7;
constexpr uint32_t kIrqBuiltMask   = 0x7F;

constexpr uint32_t kStatusLos      = 1u << 0;
constexpr uint32_t kStatusCalBusy  = 1u << 1;
constexpr uint32_t kStatusDpReset  = 1u << 2;
constexpr uint32_t kStatusPending  = 1u << 3;
constexpr int      kStatusTagLsb   = 4;
constexpr uint32_t kStatusAdaptRun = 1u << 6;
constexpr uint32_t kStatusTimingRun = 1u << 7;

constexpr uint32_t kAdaptRun       = 1u << 0;
constexpr uint32_t kAdaptTrack     = 1u << 1;
constexpr uint32_t kAdaptFreeze    = 1u << 2;
constexpr uint32_t kAdaptFfe       = 1u << 4;
constexpr uint32_t kAdaptH1        = 1u << 5;
constexpr uint32_t kAdaptLevel     = 1u << 6;
constexpr uint32_t kAdaptSeed      = 1u << 7;
constexpr uint32_t kAdaptCtrlMask  = 0xF7;
constexpr uint32_t kAcqDone        = 1u << 0;
constexpr uint32_t kRelease        = 1u << 1;
constexpr uint32_t kTimingRun      = 1u << 0;
constexpr uint32_t kTimingHold     = 1u << 1;
constexpr uint32_t kRailLow        = 1u << 0;
constexpr uint32_t kRailHigh       = 1u << 1;
constexpr uint32_t kSeqEnable      = 1u << 0;
constexpr uint32_t kSeqAuto        = 1u << 1;
constexpr int      kSeqDoneLsb     = 8;
constexpr uint32_t kSeqFrozen      = 1u << 16;
constexpr uint32_t kCalAmplValid   = 1u << 16;
constexpr uint32_t kCalAmplMask    = 0x1FF;
constexpr int      kTimingBiasWidth = 12;

constexpr int      kMainPosReset   = 2;
constexpr int      kGateThreshReset = 2;
constexpr bool     kGateCtrlReset  = true;
constexpr int      kThreshInitReset[3] = {-200, 0, 200};
constexpr int      kLosLevelReset  = 8;
constexpr int      kLosWindowReset = 64;
constexpr int      kLosOnPerLane   = 4;
constexpr int      kLosOffPerLane  = 16;
constexpr int      kCalWordsReset  = 2048;
constexpr int      kCalShiftReset  = 14;
constexpr int      kCalShiftMax    = 14;
constexpr uint32_t kAdaptCtrlReset = 0xF0;
constexpr uint32_t kStepAcqReset   = 0x8872;
constexpr uint32_t kStepTrkReset   = 0x6651;
constexpr uint32_t kCommitIntvlReset = 4;
constexpr int      kLevelInitReset[4] = {-300, -100, 100, 300};
constexpr uint32_t kGatePeriodReset = 256;
constexpr uint32_t kGateLengthReset = 256;
constexpr uint32_t kReleaseCountMax = 65535;
constexpr uint32_t kTimingGainReset = 0xE3C2;
constexpr int      kPhaseStepReset = 1;
constexpr uint32_t kMonWindowReset = 4096;
constexpr uint32_t kSeqLenReset[4] = {256, 256, 8192, 2048};

// TIMING_BIAS_RESET of lq_eq_ffe and lq_eq_dfe
constexpr int      kTimingBiasReset[2] = {60, -75};

enum SeqStep { kSeqIdle = 0, kSeqOffset = 1, kSeqTiming = 2, kSeqFfe = 3, kSeqDfe = 4, kSeqTrack = 5 };
// clang-format on

inline int sign_extend(uint32_t value, int width) {
  uint32_t mask = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1);
  value &= mask;
  if (width < 32 && (value >> (width - 1)) & 1) value |= ~mask;
  return static_cast<int>(value);
}

inline int saturate(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

inline int sat7(int value) { return saturate(value, -64, 63); }
inline int sat10(int value) { return saturate(value, -512, 511); }

// PAM4 symbol amplitude of level index
constexpr int kAmplitude[4] = {-3, -1, 1, 3};

// ceil(h1 x A) in z LSB, with kH1Frac fractional bits in h1
inline int h1_offset(int h1, int amplitude) {
  const int product = h1 * amplitude;
  return product >= 0 ? (product + kH1Scale - 1) / kH1Scale : -((-product) / kH1Scale);
}

inline int timing_bias_reset(bool dfe) { return kTimingBiasReset[dfe ? 1 : 0]; }

}  // namespace lq

// ----------------------------------------------------------------------------
// Coefficient set
// ----------------------------------------------------------------------------
struct LqCoefSet {
  int coef[lq::kTaps] = {};
  bool gated[lq::kTaps] = {};
  int h1 = 0;
  int thr[lq::kThr] = {};
};

// Cold start: unity at the main position, thresholds at their initial values
LqCoefSet lq_cold_set(int main_pos, const int thresh_init[lq::kThr]);

// ----------------------------------------------------------------------------
// One equalized word
// ----------------------------------------------------------------------------
struct LqWord {
  uint64_t port_cycle = 0;
  uint64_t index = 0;  // valid words since the datapath reset
  std::vector<int> trimmed;
  std::vector<int> z;
  std::vector<int> yhat;
  std::vector<uint8_t> levels;
  std::vector<int> extended;  // history then trimmed lanes, as the FFE read them
  int carry_in = 0;
  int previous_level = 0;  // last level of the previous valid word
  int tag = 0;
  int main_pos = 0;
  bool known = true;  // false while trims or loops are not exactly known
};

// ----------------------------------------------------------------------------
// Datapath, one valid word at a time
// ----------------------------------------------------------------------------
class LqDatapath {
 public:
  LqDatapath(int lanes, bool dfe);

  void cold_start(int main_pos, const int thresh_init[lq::kThr]);
  void set_active(const LqCoefSet& set) { active_ = set; }
  void process(const std::vector<int>& raw, LqWord& word);

  int lanes() const { return lanes_; }
  bool dfe() const { return dfe_; }
  int main_pos() const { return main_pos_; }
  const LqCoefSet& active() const { return active_; }
  int trim(int sub) const { return trim_[sub]; }
  void set_trim(int sub, int value) { trim_[sub] = value; }
  int phase() const { return phase_; }
  int sub_adc_of_lane(int lane) const { return (phase_ + lane) % lq::kSubAdc; }

  // Pure arithmetic, shared with the unit tests of the model
  static int ffe_z(const int* window, const LqCoefSet& set);
  static int slice(int z, const int thr[lq::kThr]);
  static int dfe_level(int z, int previous, const LqCoefSet& set);

 private:
  int lanes_;
  bool dfe_;
  int main_pos_ = lq::kMainPosReset;
  int trim_[lq::kSubAdc] = {};
  int phase_ = 0;
  int carry_ = 0;
  int last_level_ = 0;
  std::vector<int> extended_;
  LqCoefSet active_;
};

// ----------------------------------------------------------------------------
// Loop units
// ----------------------------------------------------------------------------
// The classes below are cycle models of lq_adapt, lq_timing, lq_monitor and
// lq_seq. LqModel owns one of each and feeds them from its words. A unit
// testbench can drive one alone through its In struct.
//
// Each cycle: outputs(in, out) gives the unit's outputs in that cycle, from
// the state held and the inputs of the cycle; clock(in, ...) is the edge that
// ends the cycle. In.rst_n false holds the unit in the datapath reset, and the
// first cycle with rst_n true is the cold start.
//
// Accessors for tests, all of the state held in the next cycle:
//   LqModel::adapt()      accumulators(), level(s), threshold(j), rotation(),
//                         update_count(), acq_done(), release(),
//                         interval_count(), release_count(), release_tokens()
//   LqModel::timing()     phase_accumulator() (PA), integral() (I), rails(),
//                         phase_code()
//   LqModel::monitor()    running(), finished(), window_words()
//   LqModel::monitor_copy(), monitor_windows()  ERRPOW, ERRCNT, HIST, MON_COUNT
//   LqModel::prbs(), prbs_exact()  lock and count of the PRBS checker
//   LqModel::sequencer()  step(), done(), frozen(), word_count()
//   LqModel::controls()   effective controls of section 7.1 in the last cycle
//   LqModel::loops_exact()  false once sequencing or adaptation left what the
//                         specification fixes; Out.phase_known and the loop
//                         register masks follow it
// Pure arithmetic: LqAdapt::round_param, saturate_acc, sign, update;
// LqTiming::detector, loop; LqMonitor::hist_bin, prbs_checks, prbs_word;
// LqAdapt::seed; LqModel::calibration_step, calibration_trim, amplitude.

// Effective controls of one cycle
struct LqControls {
  bool run_a = false;
  bool run_t = false;
  bool track = false;
  bool en_ffe = false;
  bool en_h1 = false;
  bool en_level = false;
  bool halt_a = true;
  bool halt_t = true;
  bool bias_en = false;
};

// Adaptation settings as lq_adapt receives them
struct LqAdaptConfig {
  uint32_t step_acq = lq::kStepAcqReset;
  uint32_t step_trk = lq::kStepTrkReset;
  uint32_t commit_intvl = lq::kCommitIntvlReset;
  int level_init[lq::kLevels] = {lq::kLevelInitReset[0], lq::kLevelInitReset[1],
                                 lq::kLevelInitReset[2], lq::kLevelInitReset[3]};
  int thresh_init[lq::kThr] = {lq::kThreshInitReset[0], lq::kThreshInitReset[1],
                               lq::kThreshInitReset[2]};
  bool gate_en = lq::kGateCtrlReset;
  uint32_t gate_period = lq::kGatePeriodReset;
  uint32_t gate_length = lq::kGateLengthReset;
  int main_pos = lq::kMainPosReset;  // MAIN_POS register, read at the cold start
};

// 22-bit adaptation accumulators
struct LqAccumulators {
  int32_t coef[lq::kTaps] = {};
  int32_t h1 = 0;
  int32_t level[lq::kLevels] = {};
  int32_t thr[lq::kThr] = {};
};

// One selected lane of a token
struct LqSlot {
  int window[lq::kTaps] = {};  // w[i] = x[n + 14 - i]
  int level = 0;               // a_n
  int previous = 0;            // a_(n-1)
  int yhat = 0;                // y_n
};

// ----------------------------------------------------------------------------
// Adaptation (lq_adapt)
// ----------------------------------------------------------------------------
class LqAdapt {
 public:
  struct In {
    bool rst_n = false;
    LqControls ctl;
    LqAdaptConfig cfg;
    int main_pos = lq::kMainPosReset;  // coef_main_pos, latched P
    uint32_t shadow_gated = 0;         // coef_shadow_gated
    bool shadow_write = false;         // reg_shadow_wr
    int shadow_index = 0;              // 0..14 taps, 15 h1, 16..18 T0..T2
    uint32_t shadow_data = 0;
    bool seed = false;                 // seed levels and thresholds at this edge
    int seed_ampl = 0;                 // CAL_AMPL.AMPL of the seed
    bool valid_i2 = false;
    const int* extended = nullptr;  // lanes + 14 trimmed samples of the word at I2
    bool known_i2 = true;           // false: the word is not exactly known
    bool dec_valid = false;
    const uint8_t* dec_level = nullptr;  // level of every lane
    const int* dec_yhat = nullptr;       // slots 0..9, then the monitor lane
    int dec_previous = 0;
  };

  struct Out {
    int sel_f1 = 0;
    bool shadow_write = false;
    int shadow_coef[lq::kTaps] = {};
    int shadow_h1 = 0;
    int shadow_thr[lq::kThr] = {};
    bool commit = false;
    bool gate_enable = false;
    bool gate_clear = false;
    int levels[lq::kLevels] = {};
    uint32_t update_count = 0;
    bool acq_done = false;
    bool release = false;
    bool tim_valid = false;
    bool tim_track = false;
    int tim_x[lq::kAdaptLanes][2] = {};    // w_j[P], w_j[P + 1]
    int tim_dec[lq::kAdaptLanes][2] = {};  // a_(n_j), a_(n_j - 1)
  };

  LqAdapt(int lanes, bool dfe);

  void outputs(const In& in, Out& out) const;
  void clock(const In& in, bool accept);

  // Pure arithmetic
  static int32_t saturate_acc(int64_t value);
  static int round_param(int32_t acc, int width);
  static int sign(int value) { return value >= 0 ? 1 : -1; }
  static void update(LqAccumulators& acc, const LqSlot* slots, const int levels[lq::kLevels],
                     const int thr[lq::kThr], uint32_t steps, bool en_ffe, bool en_h1,
                     bool en_level, int main_pos, uint32_t gated, bool dfe);
  static LqAccumulators cold(const LqAdaptConfig& cfg);
  static void seed(LqAccumulators& acc, int ampl);

  const LqAccumulators& accumulators() const { return acc_; }
  int level(int s) const { return round_param(acc_.level[s], 10); }
  int threshold(int j) const { return round_param(acc_.thr[j], 10); }
  int rotation() const { return rotation_; }
  bool update_f1() const { return update_f1_; }  // word at F1 carries a token
  uint32_t update_count() const { return update_count_; }
  bool acq_done() const { return acq_done_; }
  bool release() const { return release_; }
  uint32_t interval_count() const { return interval_; }
  uint32_t release_count() const { return release_count_; }
  uint32_t release_tokens() const { return release_tokens_; }
  bool unknown() const { return unknown_; }
  int delay() const { return delay_; }

  // Decision-stage input without a word at I2, or the reverse
  int protocol_errors() const { return protocol_errors_; }

 private:
  struct Entry {
    uint64_t selected = 0;  // cycle t + 2
    bool update = false;
    bool adapt = false;
    bool timing = false;
    bool track = false;
    bool known = true;
    bool decided = false;
    int rotation = 0;
    LqSlot slots[lq::kAdaptLanes];
    int levels[lq::kLevels] = {};
    int thr[lq::kThr] = {};
  };

  struct Scheduled {
    uint64_t cycle;
    bool track;
  };

  void reset();
  bool gate_enable(const In& in) const;

  int lanes_;
  bool dfe_;
  int delay_;
  uint64_t cycle_ = 0;
  bool in_reset_ = true;

  LqAccumulators acc_;
  int rotation_ = 0;
  int sel_f1_ = 0;
  bool update_f1_ = false;
  uint64_t words_ = 0;
  uint32_t update_count_ = 0;
  uint32_t interval_ = 0;
  uint32_t release_count_ = 0;
  uint32_t release_tokens_ = 0;
  bool acq_done_ = false;
  bool release_ = false;
  bool unknown_ = false;
  int protocol_errors_ = 0;

  std::deque<Entry> entries_;
  std::deque<Scheduled> shadow_writes_;
  std::deque<Scheduled> commits_;

  bool tim_valid_ = false;
  bool tim_track_ = false;
  int tim_x_[lq::kAdaptLanes][2] = {};
  int tim_dec_[lq::kAdaptLanes][2] = {};
};

// ----------------------------------------------------------------------------
// Timing recovery (lq_timing)
// ----------------------------------------------------------------------------
class LqTiming {
 public:
  struct In {
    bool rst_n = false;
    bool halt_t = true;
    uint32_t gain = lq::kTimingGainReset;
    int phase_step = lq::kPhaseStepReset;
    int bias = 0;              // B_e of the token registered at this edge
    bool phase_write = false;  // accepted PHASE_CODE write
    uint32_t phase_data = 0;
    unsigned rail_clear = 0;  // accepted TIMING_STATUS write, bit k for rail k
    bool tim_valid = false;
    bool tim_track = false;
    int tim_x[lq::kAdaptLanes][2] = {};
    int tim_dec[lq::kAdaptLanes][2] = {};
  };

  struct Out {
    int phase_code = lq::kPhaseMid;
    unsigned rails = 0;
    bool rail_event = false;
    int32_t integral = 0;
  };

  LqTiming() { reset(); }

  void outputs(Out& out) const;
  // Returns true for an update that reached a rail
  bool clock(const In& in);

  // Pure arithmetic
  static int detector(const int x[][2], const int dec[][2]);
  // B_e = floor(B x M / 128), M = CAL_AMPL.AMPL, or 128 while VALID is 0
  static int scaled_bias(int bias, uint32_t cal_ampl);
  // Returns the rail bits reached by the update
  static unsigned loop(int& pa, int32_t& integral, int ted, int kp, int ki, int step);

  int phase_accumulator() const { return pa_; }
  int32_t integral() const { return integral_; }
  unsigned rails() const { return rails_; }
  int phase_code() const { return pa_ >> lq::kPhaseFrac; }

 private:
  void reset();

  int pa_ = 0;
  int32_t integral_ = 0;
  unsigned rails_ = 0;
  bool event_ = false;
  bool token_valid_ = false;
  bool token_track_ = false;
  int ted_ = 0;
};

// ----------------------------------------------------------------------------
// Monitor and PRBS checker (lq_monitor)
// ----------------------------------------------------------------------------
struct LqMonitorSums {
  uint64_t power[lq::kLevels] = {};
  uint32_t count[lq::kLevels] = {};
  uint16_t hist[lq::kHistBins] = {};
};

struct LqPrbsState {
  int run = 0;
  bool lock = false;
  uint64_t count = 0;
};

class LqMonitor {
 public:
  LqMonitor() = default;

  void reset();
  // MON_CTRL.EN at 0 in a cycle
  void disable();
  // One word at the decision stage. Returns true when it ends a window; the
  // finished sums are then in finished().
  bool take(int yhat, int level, const int levels[lq::kLevels], uint32_t window);

  const LqMonitorSums& running() const { return running_; }
  const LqMonitorSums& finished() const { return finished_; }
  uint32_t window_words() const { return words_; }

  // Pure arithmetic
  static int error(int yhat, int level, const int levels[lq::kLevels]) {
    return yhat - levels[level];
  }
  static int hist_bin(int yhat) { return (lq::sat10(yhat) >> 4) + 32; }
  // Checks of one output word; history holds the last 31 bits, newest in bit 0
  static int prbs_checks(uint32_t& history, const uint8_t* levels, int lanes);
  // Lock and count after one word with the given checks. Returns true for a
  // counted word with errors.
  static bool prbs_word(LqPrbsState& state, int checks, int lanes, bool enable);

 private:
  LqMonitorSums running_;
  LqMonitorSums finished_;
  uint32_t words_ = 0;
};

// ----------------------------------------------------------------------------
// Sequencer (lq_seq)
// ----------------------------------------------------------------------------
class LqSequencer {
 public:
  struct In {
    bool rst_n = false;
    bool enable = false;       // SEQ_CTRL.EN held in the cycle
    bool enable_next = false;  // SEQ_CTRL.EN after a write in the cycle
    bool auto_start = false;
    bool start = false;  // accepted CMD.SEQ_START
    uint32_t length[4] = {};
    bool los = true;
    bool valid_i1 = false;
    bool cal_busy = false;
  };

  struct Out {
    bool cal_start = false;
    int step = lq::kSeqIdle;
    unsigned done = 0;
    bool frozen = false;
  };

  explicit LqSequencer(bool dfe) : dfe_(dfe) {}

  void outputs(const In& in, Out& out) const;
  // Returns true in the cycle whose edge enters TRACK
  bool clock(const In& in);

  // Controls of section 7.1 and the bias enable of section 8.1 from the step,
  // its word count and SEQ_LEN_FFE held in a cycle
  static LqControls controls(bool seq_enable, int step, uint32_t count, uint32_t ffe_length,
                             uint32_t adapt_ctrl, uint32_t timing_ctrl, bool los, bool dfe);
  // The bias acts from floor(SEQ_LEN_FFE / 2^n) words of the FFE step on
  static int bias_start_log(bool dfe) { return dfe ? 3 : 1; }

  int step() const { return step_; }
  unsigned done() const { return done_; }
  bool frozen() const { return frozen_; }
  uint32_t word_count() const { return count_; }
  bool cal_started() const { return cal_started_; }

 private:
  void enter(int step);
  int next_step(int step) const;

  bool dfe_;
  bool in_reset_ = true;
  int step_ = lq::kSeqIdle;
  unsigned done_ = 0;
  bool frozen_ = false;
  uint32_t count_ = 0;
  bool cal_started_ = false;
};

// ----------------------------------------------------------------------------
// Cycle model at the ports
// ----------------------------------------------------------------------------
class LqModel {
 public:
  struct In {
    bool rst_n = true;
    bool adc_valid = false;
    const std::vector<int>* samples = nullptr;
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
  };

  // Expected port values. A field whose known flag or mask is clear is not
  // specified by the interface in that cycle and must not be compared.
  struct Out {
    bool pready = false;
    bool access = false;
    bool pslverr = false;
    bool pslverr_known = true;
    uint32_t prdata = 0;
    uint32_t prdata_mask = 0;
    bool range = false;  // prdata must lie in [range_low, range_high]
    uint32_t range_low = 0;
    uint32_t range_high = 0;
    bool dec_valid = false;
    bool dec_known = true;
    std::vector<uint8_t> levels;
    bool los = true;
    bool los_known = true;
    bool irq = false;
    bool irq_known = true;
    int phase_code = lq::kPhaseMid;
    bool phase_known = true;
  };

  // timing_bias_reset is the TIMING_BIAS_RESET parameter of the top
  LqModel(int lanes, bool dfe) : LqModel(lanes, dfe, lq::timing_bias_reset(dfe)) {}
  LqModel(int lanes, bool dfe, int timing_bias_reset);

  void eval(const In& in, Out& out);

  // Word hook: every accepted word after equalization (z, y_hat, levels)
  void set_word_hook(std::function<void(const LqWord&)> hook) { word_hook_ = std::move(hook); }

  uint64_t cycle() const { return cycle_; }
  int latency() const { return dfe_ ? lq::kLatDfe : lq::kLatFfe; }
  bool dp_reset_active() const { return dp_active_; }
  bool los() const { return los_state_; }
  bool cal_busy() const { return cal_busy_; }
  uint32_t cal_ampl() const { return cal_ampl_; }
  // Trim of a sub-ADC for the word on the port in this cycle
  int trim(int sub) const { return datapath_.trim(sub); }
  const LqDatapath& datapath() const { return datapath_; }
  const LqCoefSet& shadow() const { return shadow_; }
  uint32_t commit_count() const { return commit_count_; }
  bool commit_pending() const { return pending_; }

  // Loop units and the controls held in the last cycle
  const LqAdapt& adapt() const { return adapt_; }
  const LqTiming& timing() const { return timing_; }
  const LqMonitor& monitor() const { return monitor_; }
  const LqSequencer& sequencer() const { return seq_; }
  const LqControls& controls() const { return ctl_; }
  bool loops_exact() const { return !loop_unknown_; }
  // Monitor copies as registers read them, and MON_COUNT
  const LqMonitorSums& monitor_copy() const { return mon_copy_; }
  uint32_t monitor_windows() const { return mon_count_; }
  // PRBS state as read in this cycle
  const LqPrbsState& prbs() const { return prbs_; }
  bool prbs_exact() const { return !prbs_unknown_; }

  // Correction d_k of a calibration block with sample sum a, and the new trim
  static int calibration_step(int64_t sum, int shift);
  static int calibration_trim(int trim, int64_t sum, int shift);
  // CAL_AMPL.AMPL from the magnitude sum of 1,024 words
  static int amplitude(uint64_t sum);

  // Next scheduled change of the los port, if any
  bool next_los_change(uint64_t& cycle, bool& value) const {
    if (los_changes_.empty()) return false;
    cycle = los_changes_.front().first;
    value = los_changes_.front().second;
    return true;
  }

 private:
  struct Registers {
    bool ctrl_dp_reset = false;
    uint32_t irq_enable = 0;
    int los_level = lq::kLosLevelReset;
    int los_window = lq::kLosWindowReset;
    uint32_t los_on = 0;
    uint32_t los_off = 0;
    uint32_t cal_words = lq::kCalWordsReset;
    int cal_shift = lq::kCalShiftReset;
    int main_pos = lq::kMainPosReset;
    int gate_thresh = lq::kGateThreshReset;
    bool gate_en = lq::kGateCtrlReset;
    int thresh_init[lq::kThr] = {lq::kThreshInitReset[0], lq::kThreshInitReset[1],
                                 lq::kThreshInitReset[2]};
    uint32_t adapt_ctrl = lq::kAdaptCtrlReset;
    uint32_t step_acq = lq::kStepAcqReset;
    uint32_t step_trk = lq::kStepTrkReset;
    uint32_t commit_intvl = lq::kCommitIntvlReset;
    int level_init[lq::kLevels] = {lq::kLevelInitReset[0], lq::kLevelInitReset[1],
                                   lq::kLevelInitReset[2], lq::kLevelInitReset[3]};
    uint32_t gate_period = lq::kGatePeriodReset;
    uint32_t gate_length = lq::kGateLengthReset;
    uint32_t timing_ctrl = 0;
    uint32_t timing_gain = lq::kTimingGainReset;
    int phase_step = lq::kPhaseStepReset;
    int timing_bias = 0;
    bool mon_en = false;
    uint32_t mon_window = lq::kMonWindowReset;
    bool prbs_en = false;
    uint32_t seq_ctrl = 0;
    uint32_t seq_len[4] = {lq::kSeqLenReset[0], lq::kSeqLenReset[1], lq::kSeqLenReset[2],
                           lq::kSeqLenReset[3]};
  };

  // Writes of the access cycle that act on the loop units at its edge
  struct LoopWrites {
    bool shadow_write = false;
    int shadow_index = 0;
    uint32_t shadow_data = 0;
    bool gate_clear = false;
    bool phase_write = false;
    uint32_t phase_data = 0;
    unsigned rail_clear = 0;
    bool prbs_clear = false;
    bool seq_start = false;
  };

  struct Flight {
    LqWord word;
    int sel = 0;
  };

  struct PrbsWord {
    uint64_t cycle;  // output port cycle u
    int checks;
    bool known;
  };

  struct MonitorCopy {
    uint64_t cycle;  // first cycle it is read
    LqMonitorSums sums;
  };

  struct IrqEvent {
    int bit;
    uint64_t earliest;  // first cycle a read may see it
    uint64_t latest;    // first cycle a read must see it
  };

  struct Scheduled {
    uint64_t cycle;
    bool valid;
    bool known;
    std::vector<uint8_t> levels;
  };

  // What one word gives the calibration engine
  struct CalWord {
    uint64_t cycle = 0;
    int64_t sum[lq::kSubAdc] = {};
    uint32_t count[lq::kSubAdc] = {};
    uint32_t magnitude = 0;  // lanes 0 to 15
  };

  struct TrimChange {
    uint64_t cycle;  // first port cycle whose word uses it
    int sub;
    int value;
  };

  struct LosWindow {
    uint64_t cycle;  // port cycle of the last word
    uint32_t count;
  };

  void hard_reset_registers();
  void datapath_reset();
  void cold_start();
  void apb_access(const In& in, Out& out);
  bool apb_write(uint32_t addr, uint32_t data, bool& known);
  void apb_read(uint32_t addr, Out& out);
  void count_los_word();
  void accept_word(const std::vector<int>& raw);
  void raise_irq(int bit, uint64_t earliest, uint64_t latest);
  void raise_loop_irq(int bit, uint64_t cycle);
  void update_irq(uint64_t now);
  bool pending_now() const;
  void sat_range(uint64_t access, uint32_t& low, uint32_t& high) const;
  void commit_shadow(bool gate_enable, int gate_thresh, bool adaptation);
  void start_calibration();
  void calibration_word(const CalWord& word);
  void judge_los(const Registers& held);
  void run_loops(const Registers& held, uint32_t held_gated);
  void run_prbs(const Registers& held);
  bool read_loop_register(uint32_t addr, uint32_t& value, Out& out);
  int write_loop_register(uint32_t addr, uint32_t data);
  int decision_delay() const { return dfe_ ? lq::kErrDfe : lq::kErrFfe; }

  int lanes_;
  bool dfe_;
  int timing_bias_reset_;
  uint64_t cycle_ = 0;
  LqDatapath datapath_;
  Registers regs_;
  std::function<void(const LqWord&)> word_hook_;

  // Reset synchronizers
  bool sync1_ = false, sync2_ = false;
  bool dp_sync1_ = false, dp_sync2_ = false;
  bool dp_active_ = true;
  bool dp_was_active_ = true;
  bool dp_first_ = false;  // first cycle after the datapath reset

  // Interrupts
  uint32_t irq_status_ = 0;
  uint32_t irq_unknown_ = 0;
  std::vector<IrqEvent> irq_events_;

  // Coefficient sets
  LqCoefSet shadow_;
  bool pending_ = false;
  bool pending_applied_ = false;
  uint64_t pending_apply_cycle_ = 0;
  LqCoefSet pending_set_;
  LqCoefSet visible_active_;
  uint32_t commit_count_ = 0;
  uint32_t visible_count_ = 0;
  struct VisibleSet {
    uint64_t cycle;
    LqCoefSet set;
    uint32_t count;
  };
  std::deque<VisibleSet> visible_updates_;

  // Loop units
  LqAdapt adapt_;
  LqTiming timing_;
  LqMonitor monitor_;
  LqSequencer seq_;
  LqControls ctl_;
  LoopWrites loop_writes_;
  std::deque<Flight> flight_;
  bool valid_i1_ = false;
  bool loop_unknown_ = false;

  // Monitor copies and PRBS checker
  LqMonitorSums mon_copy_;
  uint32_t mon_count_ = 0;
  std::deque<MonitorCopy> mon_copies_;
  uint32_t prbs_history_ = 0;
  std::deque<PrbsWord> prbs_words_;
  bool prbs_en_held_[lq::kPrbsDelay] = {};  // PRBS_CTRL.EN of this and the last three cycles
  LqPrbsState prbs_;
  uint64_t prbs_hi_copy_ = 0;
  bool prbs_unknown_ = false;
  bool mon_unknown_ = false;
  bool held_cal_busy_ = false;

  // Words in flight and port outputs
  std::deque<Scheduled> outputs_;
  uint64_t word_index_ = 0;

  // Loss of signal
  bool los_state_ = true;
  bool los_pin_ = true;
  std::deque<std::pair<uint64_t, bool>> los_changes_;
  std::deque<LosWindow> los_windows_;  // ended, not judged yet
  uint32_t los_words_ = 0;
  uint32_t los_count_ = 0;
  bool los_word_pending_ = false;  // counted in the cycle after its port cycle
  uint64_t los_word_cycle_ = 0;
  uint32_t los_word_loud_ = 0;

  // Saturation count
  uint64_t sat_base_ = 0;       // words clearly counted
  std::vector<std::pair<uint64_t, uint32_t>> sat_ambiguous_;  // words next to a clear
  uint64_t sat_clear_cycle_ = 0;
  bool sat_cleared_ = false;
  std::deque<std::pair<uint64_t, uint32_t>> sat_recent_;

  // Calibration
  bool cal_busy_ = false;                 // as STATUS.CAL_BUSY reads
  bool cal_taking_ = false;               // the run still takes words
  uint64_t cal_busy_until_ = 0;           // first cycle CAL_BUSY reads 0
  uint32_t cal_left_ = 0;
  int cal_shift_ = lq::kCalShiftReset;    // CAL_SHIFT at the start
  int64_t cal_sum_[lq::kSubAdc] = {};     // a_k
  uint32_t cal_count_[lq::kSubAdc] = {};  // n_k
  uint32_t cal_taken_ = 0;                // words of the run so far
  uint64_t cal_ampl_sum_ = 0;
  bool cal_ampl_written_ = false;         // by the running or last run
  int cal_ampl_last_ = 0;
  uint32_t cal_ampl_ = 0;                 // CAL_AMPL as read
  std::deque<std::pair<uint64_t, uint32_t>> cal_ampl_updates_;
  std::deque<CalWord> cal_recent_;        // words of the last cycles, for a start
  std::deque<TrimChange> trim_changes_;
  int trim_next_[lq::kSubAdc] = {};       // trims after every scheduled change
  bool seed_now_ = false;                 // first cycle with CAL_BUSY at 0 after a run
  bool trims_unknown_ = false;
};
