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

constexpr uint32_t kIdValue        = 0x4C514551;
constexpr int      kVersionMajor   = 1;
constexpr int      kVersionMinor   = 0;

constexpr uint32_t kCmdCommit      = 1u << 0;
constexpr uint32_t kCmdSatClear    = 1u << 1;
constexpr uint32_t kCmdCalStart    = 1u << 2;
constexpr uint32_t kCmdGateClear   = 1u << 3;
constexpr uint32_t kCmdBuiltMask   = 0x0F;

constexpr int      kIrqLosSet      = 0;
constexpr int      kIrqLosClear    = 1;
constexpr int      kIrqSat         = 2;
constexpr int      kIrqCalDone     = 3;
constexpr uint32_t kIrqBuiltMask   = 0x0F;

constexpr uint32_t kStatusLos      = 1u << 0;
constexpr uint32_t kStatusCalBusy  = 1u << 1;
constexpr uint32_t kStatusDpReset  = 1u << 2;
constexpr uint32_t kStatusPending  = 1u << 3;
constexpr int      kStatusTagLsb   = 4;

constexpr int      kMainPosReset   = 2;
constexpr int      kGateThreshReset = 4;
constexpr int      kThreshInitReset[3] = {-256, 0, 256};
constexpr int      kLosLevelReset  = 8;
constexpr int      kLosWindowReset = 64;
constexpr int      kLosOnPerLane   = 4;
constexpr int      kLosOffPerLane  = 16;
constexpr int      kCalWordsReset  = 4096;
constexpr int      kCalShiftReset  = 6;
constexpr int      kCalShiftMax    = 14;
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
  int carry_in = 0;
  int tag = 0;
  int main_pos = 0;
  bool known = true;  // false while trims are uncertain (calibration)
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
  std::vector<int> extended_;
  LqCoefSet active_;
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
  };

  LqModel(int lanes, bool dfe);

  void eval(const In& in, Out& out);

  // Word hook: every accepted word after equalization (z, y_hat, levels)
  void set_word_hook(std::function<void(const LqWord&)> hook) { word_hook_ = std::move(hook); }

  // Trims taken over after calibration. Words from the next valid word on
  // are compared again.
  void resync_trims(const int trims[lq::kSubAdc]);

  uint64_t cycle() const { return cycle_; }
  int latency() const { return dfe_ ? lq::kLatDfe : lq::kLatFfe; }
  bool dp_reset_active() const { return dp_active_; }
  bool los() const { return los_state_; }
  bool cal_busy() const { return cal_busy_; }
  const LqDatapath& datapath() const { return datapath_; }
  const LqCoefSet& shadow() const { return shadow_; }
  uint32_t commit_count() const { return commit_count_; }
  bool commit_pending() const { return pending_; }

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
    bool gate_en = false;
    int thresh_init[lq::kThr] = {lq::kThreshInitReset[0], lq::kThreshInitReset[1],
                                 lq::kThreshInitReset[2]};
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

  void hard_reset_registers();
  void datapath_reset();
  void cold_start();
  void apb_access(const In& in, Out& out);
  bool apb_write(uint32_t addr, uint32_t data, bool& known);
  void apb_read(uint32_t addr, Out& out);
  void accept_word(const std::vector<int>& raw);
  void raise_irq(int bit, uint64_t earliest, uint64_t latest);
  void update_irq(uint64_t now);
  bool pending_now() const;
  bool cal_uncertain() const;
  void sat_range(uint64_t access, uint32_t& low, uint32_t& high) const;

  int lanes_;
  bool dfe_;
  uint64_t cycle_ = 0;
  LqDatapath datapath_;
  Registers regs_;
  std::function<void(const LqWord&)> word_hook_;

  // Reset synchronizers
  bool sync1_ = false, sync2_ = false;
  bool dp_sync1_ = false, dp_sync2_ = false;
  bool dp_active_ = true;
  bool dp_was_active_ = true;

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
  bool visible_update_ = false;
  uint64_t visible_update_cycle_ = 0;

  // Words in flight and port outputs
  std::deque<Scheduled> outputs_;
  uint64_t word_index_ = 0;
  bool dp_unknown_ = false;

  // Loss of signal
  bool los_state_ = true;
  bool los_pin_ = true;
  std::deque<std::pair<uint64_t, bool>> los_changes_;
  uint32_t los_words_ = 0;
  uint32_t los_count_ = 0;

  // Saturation count
  uint64_t sat_base_ = 0;       // words clearly counted
  std::vector<std::pair<uint64_t, uint32_t>> sat_ambiguous_;  // words next to a clear
  uint64_t sat_clear_cycle_ = 0;
  bool sat_cleared_ = false;
  std::deque<std::pair<uint64_t, uint32_t>> sat_recent_;

  // Calibration
  bool cal_busy_ = false;
  uint32_t cal_left_ = 0;
  int cal_acc_[lq::kSubAdc] = {};
  uint64_t cal_end_cycle_ = 0;
  bool cal_ended_ = false;
  bool trims_unknown_ = false;
};
