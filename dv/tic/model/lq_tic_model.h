// ============================================================================
// lq_tic_model.h : cycle-accurate reference model of lq_tic
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace tic {

// ----------------------------------------------------------------------------
// Formats
// ----------------------------------------------------------------------------
// clang-format off
constexpr int      kTrims         = 3;
constexpr int      kOffset        = 0;
constexpr int      kGain          = 1;
constexpr int      kSkew          = 2;
constexpr int      kCodeMax       = 63;
constexpr int      kFrac          = 12;
constexpr int32_t  kAccLimit      = kCodeMax << kFrac;
constexpr int32_t  kUpdateMin     = -(1 << 20);
constexpr int32_t  kUpdateMax     = (1 << 20) - 1;
constexpr int      kMeanFrac      = 8;
constexpr int      kLosShift      = 4;
constexpr int      kSnapDelay     = 5;
constexpr int      kSettleMax     = 255;
constexpr int      kLockMax       = 255;
constexpr int      kWindowMin     = 4;
constexpr int      kWindowMax     = 16;
constexpr int      kStepSkewMax   = 8;

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
constexpr uint32_t kRegId           = 0x000;
constexpr uint32_t kRegVersion      = 0x004;
constexpr uint32_t kRegConfig       = 0x008;
constexpr uint32_t kRegCtrl         = 0x00C;
constexpr uint32_t kRegStatus       = 0x010;
constexpr uint32_t kRegIntStatus    = 0x014;
constexpr uint32_t kRegIntEnable    = 0x018;
constexpr uint32_t kRegWindow       = 0x020;
constexpr uint32_t kRegDecimate     = 0x024;
constexpr uint32_t kRegSettle       = 0x028;
constexpr uint32_t kRegPhaseWindows = 0x02C;
constexpr uint32_t kRegStepAcq      = 0x030;
constexpr uint32_t kRegStepTrk      = 0x034;
constexpr uint32_t kRegMaxStep      = 0x038;
constexpr uint32_t kRegLosLevel     = 0x03C;
constexpr uint32_t kRegLockWindows  = 0x040;
constexpr uint32_t kRegSnapshots    = 0x044;
constexpr uint32_t kRegUpdates      = 0x048;
constexpr uint32_t kRegCodeOffset0  = 0x100;
constexpr uint32_t kRegCodeGain0    = 0x140;
constexpr uint32_t kRegCodeSkew0    = 0x180;
constexpr uint32_t kRegStatS10      = 0x200;
constexpr uint32_t kRegStatS20      = 0x240;
constexpr uint32_t kRegStatS30      = 0x280;
constexpr uint32_t kRegStatFs0      = 0x2C0;

constexpr uint32_t kIdValue         = 0x4C515443;
constexpr uint32_t kVersionValue    = 0x00000100;

constexpr uint32_t kCtrlSoftReset   = 1u << 0;
constexpr uint32_t kCtrlRun         = 1u << 1;
constexpr uint32_t kCtrlManual      = 1u << 2;
constexpr uint32_t kCtrlLoopOffset  = 1u << 4;
constexpr uint32_t kCtrlLoopGain    = 1u << 5;
constexpr uint32_t kCtrlLoopSkew    = 1u << 6;
constexpr uint32_t kCtrlManualTrack = 1u << 7;
constexpr uint32_t kCtrlMask        = 0xF7;
constexpr uint32_t kCtrlModeMask    = 0xF4;

constexpr uint32_t kStatusSoftReset = 1u << 0;
constexpr uint32_t kStatusLock      = 1u << 1;
constexpr uint32_t kStatusLowSignal = 1u << 2;
constexpr int      kStatusStateLsb  = 4;
constexpr int      kStatusPhaseLsb  = 8;

constexpr uint32_t kIntTrack        = 1u << 0;
constexpr uint32_t kIntLock         = 1u << 1;
constexpr uint32_t kIntLowSignal    = 1u << 2;
constexpr uint32_t kIntRailOffset   = 1u << 3;
constexpr uint32_t kIntRailGain     = 1u << 4;
constexpr uint32_t kIntRailSkew     = 1u << 5;
constexpr uint32_t kIntMask         = 0x3F;

// Register reset values
constexpr uint32_t kCtrlReset         = kCtrlRun;
constexpr uint32_t kWindowReset       = 7;
constexpr uint32_t kDecimateReset     = 64;
constexpr uint32_t kSettleReset       = 64;
constexpr uint32_t kPhaseWindowsReset = 16 | (32 << 8) | (255 << 16);
constexpr uint32_t kStepAcqReset      = 6 | (5 << 4) | (1 << 8);
constexpr uint32_t kStepTrkReset      = 8 | (7 << 4) | (4 << 8);
constexpr uint32_t kMaxStepReset      = 8;
constexpr uint32_t kLosLevelReset     = 64;
constexpr uint32_t kLockWindowsReset  = 4;
// clang-format on

enum WindowState { kIdle = 0, kSettle = 1, kCollect = 2, kEstimate = 3 };
enum Phase { kPhaseIdle = 0, kPhaseOffset = 1, kPhaseGain = 2, kPhaseSkew = 3, kPhaseTrack = 4,
             kPhaseManual = 5 };

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
struct Size {
  int lanes = 160;
  int subadcs = 16;
  int per_sub() const { return lanes / subadcs; }
  int q() const;
  int g() const;
  int update_latency() const { return 4 * subadcs + 16; }
};

// ----------------------------------------------------------------------------
// Window arithmetic
// ----------------------------------------------------------------------------
struct Sums {
  std::vector<int64_t> s1, s2, s3, fs;
  void clear(int subadcs);
};

// Adds one sampled word; previous is lane LANES - 1 of the word before
void add_word(const Size& size, const int8_t* samples, int previous, Sums& sums);

struct Means {
  std::vector<int64_t> m1, m2, m3;
  int64_t mean2 = 0;
  int64_t mean3 = 0;
};

Means window_means(const Size& size, const Sums& sums, int window_log);

struct Errors {
  std::vector<int64_t> offset, gain, pair, skew;
};

Errors window_errors(const Means& means);

// Loop settings of one window
struct Steps {
  int offset = 0;
  int gain = 0;
  int skew = 0;
};

Steps steps_of(uint32_t step_register);

struct Loops {
  std::array<std::vector<int32_t>, kTrims> acc;
  std::array<std::vector<int>, kTrims> code;
  void clear(int subadcs);
};

struct UpdateResult {
  uint32_t rails = 0;        // INT_STATUS rail bits
  bool moved_more = false;   // a code of an enabled loop moved by more than one
  std::array<std::vector<int32_t>, kTrims> delta;  // update after the common part
};

int64_t floor_shift(int64_t value, int shift);
int32_t saturate_update(int64_t value);
int32_t limit_acc(int64_t value);
int round_code(int32_t acc);

// Applies the accumulators and then the codes of one update. enable holds
// the loop bits in trim order (bit 0 offset).
UpdateResult apply_update(const Size& size, const Errors& errors, const Steps& steps,
                          unsigned enable, bool tracking, int max_step, Loops& loops);

// ----------------------------------------------------------------------------
// Pins and ports of one cycle
// ----------------------------------------------------------------------------
struct Pins {
  bool rst_n = false;
  bool adc_valid = false;
  std::vector<int8_t> adc_data;
  bool hold = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
};

struct Ports {
  std::array<std::vector<int>, kTrims> trim;
  bool irq = false;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// ----------------------------------------------------------------------------
// Port-level model
// ----------------------------------------------------------------------------
// Per cycle the harness calls eval() with the pins of the cycle, compares the
// ports, then calls clock() with the same pins for the edge ending the cycle.
// A low rst_n counts as asserted from the start of its cycle.
class TicModel {
 public:
  TicModel(int lanes, int subadcs);

  void eval(const Pins& pins, Ports& out);
  void clock(const Pins& pins);

  const Size& size() const { return size_; }
  uint64_t cycle() const { return cycle_; }

  // Views of the state held in the current cycle
  bool hard_reset() const { return !sync_[1]; }
  bool soft_reset() const { return soft_[0] || soft_[1] || soft_[2]; }
  bool engine_reset() const { return hard_reset() || soft_reset(); }
  bool run() const { return (ctrl_ & kCtrlRun) != 0; }
  uint32_t ctrl() const { return ctrl_; }
  WindowState state() const { return state_; }
  int phase() const { return engine_reset() ? kPhaseIdle : phase_; }
  int phase_count() const { return phase_count_; }
  int lock_count() const { return engine_reset() ? 0 : lock_count_; }
  bool low_signal() const { return low_signal_; }
  uint32_t int_status() const { return int_status_; }
  uint32_t snapshots() const { return snapshots_; }
  uint32_t updates() const { return updates_; }
  int settle_count() const { return settle_count_; }
  int timer() const { return timer_; }
  int window_words() const { return window_words_; }
  const Loops& loops() const { return loops_; }
  const Sums& snapshot() const { return snapshot_; }
  const Sums& window_sums() const { return sums_; }
  // Last applied update, for tests that look at the arithmetic
  const Errors& last_errors() const { return last_errors_; }
  const Means& last_means() const { return last_means_; }
  uint64_t last_apply_cycle() const { return last_apply_cycle_; }
  unsigned last_enable() const { return last_enable_; }
  uint64_t window_start_cycle() const { return window_start_; }
  uint64_t last_word_cycle() const { return last_word_cycle_; }
  // Register value as a read in this cycle would return it
  uint32_t peek(uint32_t address, bool* error = nullptr) const;
  // Whether a write in this cycle would be refused
  bool write_refused(uint32_t address, uint32_t data) const;

 private:
  struct Window {
    int window_log = 0;
    int decimate = 1;
    bool tracking = false;
    unsigned enable = 0;
  };
  struct PendingSnapshot {
    uint64_t due = 0;
    Sums sums;
  };

  void reset_registers();
  void reset_engine();
  void apply_write(const Pins& pins);
  void engine_cycle(const Pins& pins, uint32_t ctrl_now, bool accepted);
  void sample_word(const Pins& pins);
  void start_window();
  int first_phase(int after) const;

  Size size_;
  uint64_t cycle_ = 0;

  // Reset synchronizer and soft reset delay
  std::array<bool, 2> sync_{};
  std::array<bool, 3> soft_{};

  // Register file
  uint32_t ctrl_ = kCtrlReset;
  uint32_t int_status_ = 0;
  uint32_t int_enable_ = 0;
  uint32_t window_ = kWindowReset;
  uint32_t decimate_ = kDecimateReset;
  uint32_t settle_ = kSettleReset;
  uint32_t phase_windows_ = kPhaseWindowsReset;
  uint32_t step_acq_ = kStepAcqReset;
  uint32_t step_trk_ = kStepTrkReset;
  uint32_t max_step_ = kMaxStepReset;
  uint32_t los_level_ = kLosLevelReset;
  uint32_t lock_windows_ = kLockWindowsReset;

  // Codes and accumulators
  Loops loops_;

  // Engine
  bool accepted_last_ = false;
  int previous_sample_ = 0;
  WindowState state_ = kIdle;
  int settle_count_ = 0;
  int timer_ = 0;
  int decimate_count_ = 0;
  int window_words_ = 0;
  Window latched_;
  bool window_fresh_ = false;
  Sums sums_;
  Sums snapshot_;
  std::deque<PendingSnapshot> pending_;
  uint32_t snapshots_ = 0;
  uint32_t updates_ = 0;
  int phase_ = kPhaseIdle;
  int phase_count_ = 0;
  int lock_count_ = 0;
  bool low_signal_ = false;

  // Update between the accumulators (t + T_U - 1) and the codes (t + T_U)
  struct Commit {
    bool valid = false;
    bool low_signal = false;
    UpdateResult result;
    Loops codes;
  } commit_;
  Sums estimate_sums_;

  Errors last_errors_;
  Means last_means_;
  uint64_t last_apply_cycle_ = 0;
  unsigned last_enable_ = 0;
  uint64_t window_start_ = 0;
  uint64_t last_word_cycle_ = 0;
};

}  // namespace tic
