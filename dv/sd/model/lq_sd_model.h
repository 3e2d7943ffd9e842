// ============================================================================
// lq_sd_model.h : cycle-accurate reference model of lq_sd
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace sd {

// ----------------------------------------------------------------------------
// Formats
// ----------------------------------------------------------------------------
// clang-format off
constexpr int      kStates        = 4;
constexpr int      kRefs          = 16;
constexpr int      kBmShift       = 4;
constexpr int      kBmMax         = 127;
constexpr int      kAccW          = 20;
constexpr int      kAccFrac       = 12;
constexpr int32_t  kAccMin        = -(1 << 19);
constexpr int32_t  kAccMax        = (1 << 19) - 1;
constexpr int      kStepMax       = 11;
constexpr int      kUnitMax       = 21;
constexpr int      kUnitReset     = 16;
constexpr int      kWindowMax     = 24;
constexpr int      kTrackDiv      = 64;
constexpr int      kDrain         = 16;
constexpr int      kPrbsLockRun   = 4;
constexpr int      kPrbsDelay     = 4;

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
constexpr uint32_t kRegId          = 0x000;
constexpr uint32_t kRegVersion     = 0x004;
constexpr uint32_t kRegConfig      = 0x008;
constexpr uint32_t kRegCtrl        = 0x00C;
constexpr uint32_t kRegCmd         = 0x010;
constexpr uint32_t kRegStatus      = 0x014;
constexpr uint32_t kRegAdapt       = 0x020;
constexpr uint32_t kRegCommitIntvl = 0x024;
constexpr uint32_t kRegRefUnit     = 0x028;
constexpr uint32_t kRegCommitCount = 0x02C;
constexpr uint32_t kRegUpdateCount = 0x030;
constexpr uint32_t kRegShadowRef0  = 0x040;
constexpr uint32_t kRegActiveRef0  = 0x080;
constexpr uint32_t kRegErrWindow   = 0x0C0;
constexpr uint32_t kRegErrPowerLo  = 0x0C4;
constexpr uint32_t kRegErrPowerHi  = 0x0C8;
constexpr uint32_t kRegErrWindows  = 0x0CC;
constexpr uint32_t kRegPrbsCtrl    = 0x0D0;
constexpr uint32_t kRegPrbsStatus  = 0x0D4;
constexpr uint32_t kRegPrbsErrLo   = 0x0D8;
constexpr uint32_t kRegPrbsErrHi   = 0x0DC;

constexpr uint32_t kIdValue        = 0x4C515344;
constexpr uint32_t kVersionValue   = 0x00000100;

constexpr uint32_t kCtrlDpReset    = 1u << 0;
constexpr uint32_t kCtrlPrecode    = 1u << 1;
constexpr uint32_t kCmdCommit      = 1u << 0;
constexpr uint32_t kCmdPrbsClear   = 1u << 1;
constexpr uint32_t kCmdMask        = 0x3;
constexpr uint32_t kStatusDpReset  = 1u << 0;
constexpr uint32_t kStatusBusy     = 1u << 1;
constexpr uint32_t kStatusPending  = 1u << 2;
constexpr int      kStatusTagLsb   = 4;
constexpr uint32_t kAdaptRun       = 1u << 0;
constexpr uint32_t kAdaptTrack     = 1u << 1;
constexpr int      kStepAcqLsb     = 4;
constexpr int      kStepTrkLsb     = 8;
constexpr uint32_t kAdaptMask      = 0xFF3;

constexpr uint32_t kAdaptReset       = 0x471;
constexpr uint32_t kCommitIntvlReset = 16;
constexpr uint32_t kErrWindowReset   = 10;
// clang-format on

// ----------------------------------------------------------------------------
// Pins and ports of one cycle
// ----------------------------------------------------------------------------
// in_data holds LANES samples, lane 0 first. rst_n is held for the whole
// cycle, and the model treats a low rst_n as asserted from the start of it.
struct SdPins {
  bool rst_n = false;
  bool in_valid = false;
  std::vector<int8_t> in_data;
  bool hold = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
};

// dec_sym[n] is dec_data[2n+1:2n] (bit 1 is dec_data[2n+1]). prdata and
// pslverr are only defined in an access cycle and are 0 in every other cycle
// of the model, so a harness compares them in access cycles only.
struct SdPorts {
  bool dec_valid = false;
  std::vector<uint8_t> dec_sym;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// ----------------------------------------------------------------------------
// Detection arithmetic
// ----------------------------------------------------------------------------
// Entry i = 4p + c; ref[i] is r[p][c].
struct RefSet {
  std::array<int8_t, kRefs> ref{};
  bool operator==(const RefSet& other) const { return ref == other.ref; }
  bool operator!=(const RefSet& other) const { return ref != other.ref; }
};

RefSet grid_set(int unit);
int branch_metric(int sample, int reference);

// A span of `steps` steps. survivor[i] holds steps - 1 symbols, the state
// after step j in bits [2j+1:2j], so H = 32 (31 symbols) fits 64 bits.
struct Span {
  std::array<int32_t, kRefs> metric{};
  std::array<uint64_t, kRefs> survivor{};
  int steps = 1;
};

Span step_span(int sample, const RefSet& refs);
Span min_plus(const Span& earlier, const Span& later);
// Balanced product of `half` steps (a power of two), pairs taken level by level
Span half_block_span(const int8_t* samples, int half, const RefSet& refs);
int survivor_symbol(const Span& span, int entry, int step);

// h(2K-2) metrics and h(2K-1) metrics and survivors of the last valid word.
// A cleared carry has every metric and survivor symbol 0.
struct Carry {
  Span warm;
  Span last;
};
Carry cleared_carry(int half);

// Fold of one block window, kept for debugging
struct BlockFold {
  std::array<int32_t, kStates> alpha{}, beta{}, u{}, v{};
  std::array<int, kStates> start{}, end{};
  int middle = 0;
  int32_t cost = 0;
};

// Decides the block of halves Y, Z with warm-up X and tail T into 2 * steps
// level indices at `levels`.
BlockFold fold_window(const Span& warm, const Span& first, const Span& second, const Span& tail,
                      uint8_t* levels);

// Stand-alone detection of one word: levels[n] is the raw level index of
// output lane n (stream index LANES * W + n - H). The carry is read and then
// replaced by the carry of this word.
class Detector {
 public:
  Detector(int lanes, int block);
  void decide(const int8_t* samples, const RefSet& refs, Carry& carry, uint8_t* levels,
              std::vector<Span>* halves = nullptr, std::vector<BlockFold>* folds = nullptr) const;
  int lanes() const { return lanes_; }
  int block() const { return block_; }
  int half() const { return block_ / 2; }

 private:
  int lanes_;
  int block_;
};

// Gray symbol of level o: 0, 1, 3, 2
inline uint8_t gray_symbol(int level) { return static_cast<uint8_t>((level & 2) | (((level >> 1) ^ level) & 1)); }

// ----------------------------------------------------------------------------
// Port-level model
// ----------------------------------------------------------------------------
// Per cycle the harness calls eval() with the pins of the cycle, compares the
// ports, then calls clock() with the same pins for the edge ending the cycle.
// eval() does not change state other than the asynchronous rst_n.
class SdModel {
 public:
  SdModel(int lanes, int block, int adapt_lanes);

  void eval(const SdPins& pins, SdPorts& out);
  void clock(const SdPins& pins);

  // Sizes
  int lanes() const { return lanes_; }
  int block() const { return block_; }
  int adapt_lanes() const { return adapt_lanes_; }
  int half() const { return block_ / 2; }
  int stride() const { return lanes_ / adapt_lanes_; }
  int latency() const { return latency_; }
  uint64_t cycle() const { return cycle_; }

  // Views of the state held in the current cycle
  bool in_reset() const { return !sync_[1]; }
  bool dp_reset() const { return in_reset() || dp_ctrl_ || dp_delay_[0] || dp_delay_[1]; }
  const RefSet& active_set() const { return active_; }
  RefSet shadow_set() const;
  const std::array<int32_t, kRefs>& accumulators() const { return acc_; }
  int tag() const { return tag_; }
  bool pending() const { return pending_soft_ || pending_adapt_; }
  bool busy() const;
  int rotation() const { return rotation_; }
  int track_count() const { return track_count_; }
  int interval_count() const { return interval_count_; }
  uint32_t commit_count() const { return commit_count_; }
  uint32_t update_count() const { return update_count_; }
  uint64_t word_count() const { return word_count_; }
  const Carry& carry() const { return carry_; }
  uint64_t err_power_sum() const { return errpow_sum_; }
  uint32_t err_power_words() const { return errpow_words_; }
  uint64_t err_power_snapshot() const { return errpow_snapshot_; }
  uint32_t err_windows() const { return err_windows_; }
  bool prbs_lock() const { return prbs_lock_; }
  uint64_t prbs_errors() const { return prbs_errors_; }
  // Raw level indices of the word in the output register
  const std::vector<uint8_t>& last_levels() const { return last_levels_; }
  // Register value as a read in this cycle would return it, without side effects
  uint32_t peek(uint32_t address) const;
  const Detector& detector() const { return detector_; }

  // Half-block spans and block folds of the last accepted word, kept while tracing is on
  void keep_trace(bool on) { trace_ = on; }
  const std::vector<Span>& traced_halves() const { return traced_halves_; }
  const std::vector<BlockFold>& traced_folds() const { return traced_folds_; }

 private:
  struct Flight {
    uint64_t accept = 0;
    std::vector<uint8_t> levels;
    std::array<int, kRefs> gradient{};
    uint64_t square_sum = 0;
    bool update = false;
    int step = 0;
  };
  struct Snapshot {
    uint64_t due = 0;
    uint64_t value = 0;
  };
  struct PrbsWord {
    uint64_t due = 0;
    bool counted = false;
    uint32_t errors = 0;
  };
  struct Access {
    bool error = false;
    uint32_t read = 0;
  };

  void reset_all();
  void reset_datapath(uint32_t unit);
  Access decide_access(const SdPins& pins) const;
  void apply_access(const SdPins& pins, bool& soft_commit, bool& prbs_clear);
  void accept_word(const SdPins& pins, uint32_t adapt);
  void output_word(const Flight& word, bool precode);
  bool add_word(const Flight& word, uint32_t intvl, uint32_t window);
  uint32_t prbs_word_errors(const std::vector<uint8_t>& symbols);
  void apply_prbs(const PrbsWord& word);

  int lanes_, block_, adapt_lanes_, latency_;
  Detector detector_;
  uint64_t cycle_ = 0;
  bool trace_ = false;
  std::vector<Span> traced_halves_;
  std::vector<BlockFold> traced_folds_;

  // Reset synchronizer and soft reset
  std::array<bool, 2> sync_{};
  bool dp_ctrl_ = false;
  std::array<bool, 2> dp_delay_{};

  // Register file
  bool precode_ = false;
  uint32_t adapt_ = kAdaptReset;
  uint32_t commit_intvl_ = kCommitIntvlReset;
  uint32_t ref_unit_ = kUnitReset;
  uint32_t err_window_ = kErrWindowReset;
  bool prbs_en_ = false;

  // Sets and adaptation
  RefSet active_;
  std::array<int32_t, kRefs> acc_{};
  int tag_ = 0;
  bool pending_soft_ = false;
  bool pending_adapt_ = false;
  bool request_adapt_ = false;
  uint32_t commit_count_ = 0;
  uint32_t update_count_ = 0;
  int rotation_ = 0;
  int track_count_ = 0;
  int interval_count_ = 0;
  int drain_ = 0;

  // Detection and words in flight
  Carry carry_;
  uint64_t word_count_ = 0;
  std::vector<int8_t> previous_samples_;
  int previous_level_ = 0;
  std::deque<Flight> flight_;
  std::deque<Flight> adding_;

  // Output port
  bool dec_valid_ = false;
  std::vector<uint8_t> dec_sym_;
  std::vector<uint8_t> last_levels_;
  int output_level_ = 0;

  // Monitor
  uint64_t errpow_sum_ = 0;
  uint32_t errpow_words_ = 0;
  uint64_t errpow_snapshot_ = 0;
  uint32_t err_windows_ = 0;
  uint32_t err_power_hi_copy_ = 0;
  std::deque<Snapshot> snapshots_;
  uint64_t prbs_history_ = 0;
  std::deque<PrbsWord> prbs_words_;
  bool prbs_lock_ = false;
  int prbs_run_ = 0;
  uint64_t prbs_errors_ = 0;
  uint32_t prbs_err_hi_copy_ = 0;
};

}  // namespace sd
