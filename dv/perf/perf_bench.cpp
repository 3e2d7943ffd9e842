// ============================================================================
// perf_bench.cpp : channel bench for convergence and power runs
// ============================================================================
#include "perf_bench.h"

#include <cstdio>
#include <cstdlib>
#include <map>

namespace {

constexpr int kResetCycles  = 4;
constexpr int kDrainCycles  = 32;
constexpr int kResetTimeout = 64;

}  // namespace

// ============================================================================
// Register writes
// ============================================================================
bool RegisterWrites::add(const std::string& assignment, std::string& error) {
  size_t equals = assignment.find('=');
  if (equals == std::string::npos) {
    error = "expected name=value: " + assignment;
    return false;
  }
  std::string name = assignment.substr(0, equals);
  char* end = nullptr;
  long value = std::strtol(assignment.c_str() + equals + 1, &end, 0);
  if (!end || *end) {
    error = "bad value: " + assignment;
    return false;
  }

  std::map<std::string, std::pair<uint32_t, int>> registers = {
      {"adapt_ctrl", {LQ_REG_ADAPT_CTRL, 32}},
      {"step_acq", {LQ_REG_STEP_ACQ, 32}},
      {"step_trk", {LQ_REG_STEP_TRK, 32}},
      {"commit_intvl", {LQ_REG_COMMIT_INTVL, 32}},
      {"gate_thresh", {LQ_REG_GATE_THRESH, 32}},
      {"gate_ctrl", {LQ_REG_GATE_CTRL, 32}},
      {"gate_period", {LQ_REG_GATE_PERIOD, 32}},
      {"gate_length", {LQ_REG_GATE_LENGTH, 32}},
      {"timing_gain", {LQ_REG_TIMING_GAIN, 32}},
      {"phase_step", {LQ_REG_PHASE_STEP, 32}},
      {"timing_bias", {LQ_REG_TIMING_BIAS, LQ_TIMING_BIAS_W}},
      {"cal_words", {LQ_REG_CAL_WORDS, 32}},
      {"cal_shift", {LQ_REG_CAL_SHIFT, 32}},
      {"seq_len_offset", {LQ_REG_SEQ_LEN_OFFSET, 32}},
      {"seq_len_timing", {LQ_REG_SEQ_LEN_TIMING, 32}},
      {"seq_len_ffe", {LQ_REG_SEQ_LEN_FFE, 32}},
      {"seq_len_dfe", {LQ_REG_SEQ_LEN_DFE, 32}},
  };
  for (int s = 0; s < lq::kLevels; ++s)
    registers["level_init" + std::to_string(s)] = {static_cast<uint32_t>(LQ_REG_LEVEL_INIT(s)), 10};
  for (int j = 0; j < lq::kThr; ++j)
    registers["thresh_init" + std::to_string(j)] = {static_cast<uint32_t>(LQ_REG_THRESH_INIT(j)), 10};

  auto found = registers.find(name);
  if (found == registers.end()) {
    error = "unknown register: " + name;
    return false;
  }
  int width = found->second.second;
  uint32_t mask = width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1;
  writes.emplace_back(found->second.first, static_cast<uint32_t>(value) & mask);
  text += (text.empty() ? "" : ", ") + assignment;
  return true;
}

std::string RegisterWrites::describe() const {
  return text.empty() ? "registers at reset except MAIN_POS" : "registers at reset except MAIN_POS, " + text;
}

const char* step_name(uint32_t seq_state) {
  static const char* const names[8] = {"IDLE", "OFFSET", "TIMING", "FFE", "DFE", "TRACK", "step6", "step7"};
  return names[(seq_state >> LQ_SEQ_STATE_STEP_LSB) & 7];
}

int gated_count(uint32_t flags) { return __builtin_popcount(flags & 0x7FFF); }

// ============================================================================
// Bench
// ============================================================================
PerfBench::PerfBench(const channel_model::ChannelParams& params, double noise_lsb, int main_pos, int serial_phase,
                     uint64_t seed)
    : phy_(params, noise_lsb, seed),
      harness_(std::make_unique<LqHarness<PerfTop>>(kPerfLanes, kPerfDfe, static_cast<uint32_t>(seed))),
      main_pos_(main_pos),
      serial_phase_(serial_phase),
      datapath_(kPerfLanes, kPerfDfe) {
  harness_->set_source([this](std::vector<int>& samples) { return source(samples); });
  harness_->set_sink([this](const std::vector<uint8_t>& levels) { sink(levels); });
}

void PerfBench::note(const std::string& text) {
  if (problem_.empty()) problem_ = text;
}

std::string PerfBench::problem() const {
  if (!problem_.empty()) return problem_;
  if (harness_->assertion_errors()) return std::to_string(harness_->assertion_errors()) + " assertion errors";
  return "";
}

void PerfBench::write(uint32_t addr, uint32_t data) {
  if (harness_->apb_write(addr, data)) {
    char text[80];
    std::snprintf(text, sizeof text, "PSLVERR on write of 0x%X to 0x%03X", data, addr);
    note(text);
  }
}

uint32_t PerfBench::read(uint32_t addr) {
  bool error = false;
  uint32_t data = harness_->apb_read(addr, &error);
  if (error) {
    char text[80];
    std::snprintf(text, sizeof text, "PSLVERR on read of 0x%03X", addr);
    note(text);
  }
  return data;
}

// ----------------------------------------------------------------------------
// Stream
// ----------------------------------------------------------------------------
bool PerfBench::source(std::vector<int>& samples) {
  if (words_left_ <= 0) return false;
  if (replay_words_) {
    samples = (*replay_words_)[replay_next_++];
  } else {
    int64_t first = phy_.symbols_sent();
    phy_.word(kPerfLanes, harness_->phase_code(), samples);
    for (int n = 0; n < kPerfLanes; ++n) serial_x_.push_back(phy_.analogue(first + n, serial_phase_));
  }

  LqWord word;
  datapath_.process(samples, word);
  if (arm_word_ >= 0 && words_in_ >= arm_word_) expected_.push_back(std::move(word));
  ++words_in_;
  --words_left_;
  return true;
}

void PerfBench::sink(const std::vector<uint8_t>& levels) {
  if (!armed_) return;
  int64_t index = words_out_++;
  if (arm_word_ < 0 || index < arm_word_) return;
  if (expected_.empty()) {
    note("output word " + std::to_string(index) + " without a model word");
    return;
  }
  const LqWord& word = expected_.front();

  if (index >= count_first_ && index < count_end_) {
    ++words_compared_;
    if (levels != word.levels && words_mismatched_++ == 0) {
      for (int n = 0; n < kPerfLanes && mismatch_.size() < 200; ++n)
        if (levels[n] != word.levels[n])
          mismatch_ += " word " + std::to_string(index) + " lane " + std::to_string(n) + " expected " +
                       std::to_string(word.levels[n]) + " seen " + std::to_string(levels[n]);
    }
    for (int n = 0; n < kPerfLanes; ++n) {
      errors_ += levels[n] != phy_.level(index * kPerfLanes + n - main_pos_ + shift_);
      meter_.add(word.yhat[n], word.levels[n]);
    }
    measured_ += kPerfLanes;
  }
  expected_.pop_front();
}

void PerfBench::stream(int64_t count) {
  replay_words_ = nullptr;
  words_left_ = count;
  while (words_left_ > 0) harness_->step();
}

void PerfBench::replay(const std::vector<std::vector<int>>& words, size_t first, size_t count) {
  replay_words_ = &words;
  replay_next_ = first;
  words_left_ = static_cast<int64_t>(count);
  while (words_left_ > 0) harness_->step();
  replay_words_ = nullptr;
}

void PerfBench::drain() { harness_->run(kDrainCycles); }

std::vector<uint8_t> PerfBench::sent_levels(int64_t count) {
  std::vector<uint8_t> levels(count);
  for (int64_t k = 0; k < count; ++k) levels[k] = phy_.level(k);
  return levels;
}

// ----------------------------------------------------------------------------
// Bring-up
// ----------------------------------------------------------------------------
void PerfBench::bring_up(const RegisterWrites& extra) {
  harness_->hard_reset(kResetCycles);
  armed_ = true;

  write(LQ_REG_MAIN_POS, static_cast<uint32_t>(main_pos_));
  for (const auto& entry : extra.writes) write(entry.first, entry.second);
  write(LQ_REG_SEQ_CTRL, (1u << LQ_SEQ_CTRL_EN) | (1u << LQ_SEQ_CTRL_AUTO));

  // Cold start at the main position; AUTO starts the sequencer with it
  write(LQ_REG_CTRL, 1u << LQ_CTRL_DP_RESET);
  harness_->run(kDrainCycles);
  write(LQ_REG_CTRL, 0);
  int waited = 0;
  while (read(LQ_REG_STATUS) & (1u << LQ_STATUS_DP_RESET))
    if (++waited > kResetTimeout) {
      note("datapath reset never released");
      break;
    }

  // The model is compared only after measure() loads the block's set
  const int thresh_init[lq::kThr] = {LQ_THRESH_INIT0_RESET, LQ_THRESH_INIT1_RESET, LQ_THRESH_INIT2_RESET};
  datapath_.cold_start(main_pos_, thresh_init);
  words_in_ = 0;
  words_out_ = 0;
}

// ----------------------------------------------------------------------------
// State
// ----------------------------------------------------------------------------
BlockState PerfBench::read_state() {
  BlockState state;
  uint32_t status = read(LQ_REG_STATUS);
  state.pending = status & (1u << LQ_STATUS_PENDING);

  for (int i = 0; i < lq::kTaps; ++i) state.shadow_coef[i] = lq::sign_extend(read(LQ_REG_SHADOW_C(i)), 9);
  if (kPerfDfe) state.shadow_h1 = lq::sign_extend(read(LQ_REG_SHADOW_H1), LQ_H1_FIELD_W);
  for (int j = 0; j < lq::kThr; ++j) state.shadow_thr[j] = lq::sign_extend(read(LQ_REG_SHADOW_T(j)), 10);
  state.shadow_gated = read(LQ_REG_SHADOW_GATED);
  state.active_gated = read(LQ_REG_ACTIVE_GATED);

  // A pending set is the shadow set with its gated taps at zero
  LqCoefSet& next = state.next;
  if (state.pending) {
    for (int i = 0; i < lq::kTaps; ++i) {
      next.gated[i] = (state.shadow_gated >> i) & 1;
      next.coef[i] = next.gated[i] ? 0 : state.shadow_coef[i];
    }
    next.h1 = state.shadow_h1;
    for (int j = 0; j < lq::kThr; ++j) next.thr[j] = state.shadow_thr[j];
  } else {
    for (int i = 0; i < lq::kTaps; ++i) {
      next.gated[i] = (state.active_gated >> i) & 1;
      next.coef[i] = lq::sign_extend(read(LQ_REG_ACTIVE_C(i)), 9);
    }
    if (kPerfDfe) next.h1 = lq::sign_extend(read(LQ_REG_ACTIVE_H1), LQ_H1_FIELD_W);
    for (int j = 0; j < lq::kThr; ++j) next.thr[j] = lq::sign_extend(read(LQ_REG_ACTIVE_T(j)), 10);
  }

  for (int s = 0; s < lq::kLevels; ++s) state.levels[s] = lq::sign_extend(read(LQ_REG_LEVEL(s)), 10);
  for (int r = 0; r < 4; ++r) {
    uint32_t trims = read(LQ_REG_TRIM(r));
    for (int b = 0; b < 4; ++b) state.trims[4 * r + b] = lq::sign_extend(trims >> (8 * b), 7);
  }
  state.phase_code = harness_->phase_code();
  state.main_pos = static_cast<int>(read(LQ_REG_MAIN_POS) & 7);
  state.seq_state = read(LQ_REG_SEQ_STATE);
  state.adapt_status = read(LQ_REG_ADAPT_STATUS);
  state.update_count = read(LQ_REG_UPDATE_COUNT);
  state.commit_count = read(LQ_REG_COMMIT_COUNT);
  state.timing_status = read(LQ_REG_TIMING_STATUS);
  return state;
}

// ----------------------------------------------------------------------------
// Measurement
// ----------------------------------------------------------------------------
// The model's history and DFE carry were formed with other trims and sets,
// so the first settle words are equalized but neither compared nor counted.
void PerfBench::measure(const BlockState& state, int64_t settle, int64_t count, int shift) {
  shift_ = shift;
  datapath_.set_active(state.next);
  for (int k = 0; k < lq::kSubAdc; ++k) datapath_.set_trim(k, state.trims[k]);
  expected_.clear();
  arm_word_ = words_in_;
  count_first_ = words_in_ + settle;
  count_end_ = count_first_ + count;
  if (words_out_ != words_in_) note("words in flight when the measurement was armed");
}
