// ============================================================================
// perf_main.cpp : convergence, convergence curve and toggle runs
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "lq_capture.h"
#include "perf_bench.h"
#include "perf_toggle.h"

namespace {

using channel_model::ChannelParams;
using channel_model::NoiseLevel;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int     kFirstPower      = 14;
constexpr int     kLastPower       = 21;
constexpr int64_t kMeasureSymbols  = int64_t(1) << 22;
constexpr int64_t kSettleWords     = 2;
constexpr int64_t kTailWords       = 2;
constexpr int     kFreezeWords     = 8;
constexpr int     kSnapshotIdle    = 32;
constexpr int64_t kEvalSymbols     = int64_t(1) << 16;
constexpr int     kEvalMargin      = 64;
constexpr int     kWarmWords       = 256;
constexpr int     kApplyWords      = 8;
constexpr int     kReplayWords     = 4096;
constexpr int     kReplayTail      = 16;
constexpr double  kSnrMargin       = 0.5;
constexpr double  kSerFactor       = 2.0;
constexpr double  kToggleLimit     = 0.60;
constexpr int     kGateMinimum     = 4;
constexpr uint64_t kBlockSeed      = 201;
constexpr uint64_t kEvalSeed       = 301;

// Fixed sub-ADC offsets in LSB, each value of -4 to +4 at least once
constexpr double kOffsetPattern[lq::kSubAdc] = {-4, 3, 1, -1, -3, 4, 2, 0, -2, -4, 3, 1, -1, -3, 4, 2};

struct Options {
  std::string mode;
  std::string levels_path;
  std::string flops_path;
  std::vector<std::string> channels;
  int64_t budget = int64_t(1) << kLastPower;
  int64_t measure = kMeasureSymbols;
  int replay = kReplayWords;
  int64_t trace = 0;
  uint64_t seed = kBlockSeed;
  double swing_db = 0.0;
  bool offsets = false;
  bool serial_adc = false;
  RegisterWrites extra;
};

struct Tally {
  int passed = 0;
  int failed = 0;
  void check(bool pass) { pass ? ++passed : ++failed; }
};

int64_t words_for(int64_t symbols) { return (symbols + kPerfLanes - 1) / kPerfLanes; }

const char* verdict(bool pass) { return pass ? "PASS" : "FAIL"; }

void print_state(const BlockState& state) {
  std::printf("  state: step %s, phase code %d, %d taps gated, %u updates, %u commits, c =", step_name(state.seq_state),
              state.phase_code, gated_count(state.active_gated), state.update_count, state.commit_count);
  for (int i = 0; i < lq::kTaps; ++i) std::printf(" %d", state.next.coef[i]);
  if (kPerfDfe) std::printf(", h1 = %.2f", state.next.h1 / double(1 << LQ_H1_FIELD_FRAC));
  std::printf(", T = %d %d %d, L = %d %d %d %d, trims", state.next.thr[0], state.next.thr[1], state.next.thr[2],
              state.levels[0], state.levels[1], state.levels[2], state.levels[3]);
  for (int k = 0; k < lq::kSubAdc; ++k) std::printf(" %d", state.trims[k]);
  std::printf("\n");
}

// Swing relative to the channel's nominal swing, and the offsets on request
void configure_phy(PerfBench& bench, const Options& options) {
  bench.phy().set_swing(std::pow(10.0, options.swing_db / 20.0));
  if (options.offsets) bench.phy().set_offsets(std::vector<double>(kOffsetPattern, kOffsetPattern + lq::kSubAdc));
}

void print_run(const ChannelParams& params, const NoiseLevel& level, const Options& options, uint64_t seed) {
  std::printf("%s %s, noise %.4f LSB, P %d, serial phase code %d, seed %llu", params.name.c_str(), kPerfVariant,
              level.noise_lsb * std::pow(10.0, options.swing_db / 20.0), level.main_pos, level.phase_code,
              static_cast<unsigned long long>(seed));
  if (options.swing_db != 0.0) std::printf(", swing %+.0f dB", options.swing_db);
  if (options.offsets) std::printf(", sub-ADC offsets -4 to +4 LSB");
}

// Bring-up in steps of trace words, each followed by a line of state
void stream_traced(PerfBench& bench, int64_t words, int64_t trace) {
  if (trace <= 0) {
    bench.stream(words);
    return;
  }
  while (bench.words_in() < words) {
    bench.stream(std::min(trace, words - bench.words_in()));
    uint32_t step = bench.read(LQ_REG_SEQ_STATE);
    int32_t integral = static_cast<int32_t>(bench.read(LQ_REG_TIMING_INTEG));
    uint32_t amplitude = bench.read(LQ_REG_CAL_AMPL);
    std::printf("  trace word %7lld: %-6s code %3d integral %9d A %3u L", static_cast<long long>(bench.words_in()),
                step_name(step), bench.harness().phase_code(), integral, amplitude & ((1u << LQ_CAL_AMPL_W) - 1));
    for (int s = 0; s < lq::kLevels; ++s) std::printf(" %d", lq::sign_extend(bench.read(LQ_REG_LEVEL(s)), 10));
    std::printf(" c");
    for (int i = 0; i < lq::kTaps; ++i) std::printf(" %d", lq::sign_extend(bench.read(LQ_REG_SHADOW_C(i)), 9));
    std::printf("\n");
  }
}

// Adaptation frozen, the timing loop held on request, then the last pending
// commit applied
BlockState freeze(PerfBench& bench, bool hold_timing) {
  uint32_t adapt = bench.read(LQ_REG_ADAPT_CTRL);
  bench.write(LQ_REG_ADAPT_CTRL, adapt | (1u << LQ_ADAPT_CTRL_FREEZE));
  if (hold_timing) {
    uint32_t timing = bench.read(LQ_REG_TIMING_CTRL);
    bench.write(LQ_REG_TIMING_CTRL, timing | (1u << LQ_TIMING_CTRL_HOLD));
  }
  bench.stream(kFreezeWords);
  bench.idle(kSnapshotIdle);
  return bench.read_state();
}

// ============================================================================
// Convergence
// ============================================================================
struct SerialWindow {
  channel_model::SnrMeter meter;
  int64_t errors = 0;
  int64_t count = 0;
};

// Serial equalizer over every sample, measured on symbols first to end - 1
SerialWindow serial_window(const std::vector<double>& x, const std::vector<uint8_t>& sent, int main_pos, int64_t first,
                           int64_t end) {
  channel_model::SerialSettings settings;
  settings.main_pos = main_pos;
  settings.dfe = kPerfDfe;
  settings.measure = static_cast<int64_t>(x.size());
  SerialWindow window;
  channel_model::run_serial(x.data(), sent.data(), static_cast<int64_t>(x.size()), settings,
                            [&](int64_t k, double y, int decision, const channel_model::SerialState&) {
                              if (k < first || k >= end) return;
                              window.meter.add(y, decision);
                              window.errors += decision != sent[k];
                              ++window.count;
                            });
  return window;
}

void run_converge(const Options& options, const ChannelParams& params, const NoiseLevel& level, uint64_t seed,
                  Tally& tally) {
  PerfBench bench(params, level.noise_lsb, level.main_pos, level.phase_code, seed);
  configure_phy(bench, options);
  bench.bring_up(options.extra);
  stream_traced(bench, words_for(options.budget), options.trace);
  int64_t frozen_at = bench.symbols_in();
  BlockState state = freeze(bench, false);
  if (state.pending) std::printf("  note: commit still pending after the freeze\n");

  // A sample taken whole UIs away from the pulse peak carries an earlier or later symbol
  const int unit = channel_model::kOversample;
  int shift = static_cast<int>(std::floor((state.phase_code - lq::kPhaseMid + unit / 2) / double(unit)));
  int64_t measure_words = words_for(options.measure);
  bench.measure(state, kSettleWords, measure_words, shift);
  bench.stream(kSettleWords + measure_words + kTailWords);
  bench.drain();
  uint32_t timing_status = bench.read(LQ_REG_TIMING_STATUS);
  int last_code = bench.harness().phase_code();

  // Serial equalizer on the same symbols at its own phase
  const std::vector<double>& analogue = bench.serial_samples();
  int64_t total = static_cast<int64_t>(analogue.size());
  std::vector<uint8_t> sent = bench.sent_levels(total);
  int64_t first = bench.first_symbol();
  int64_t end = bench.end_symbol();
  SerialWindow serial = serial_window(analogue, sent, level.main_pos, first, end);

  // At a reduced swing the reference sees the ADC codes of its own samples,
  // so that the comparison leaves out the resolution of the ADC
  SerialWindow unquantized;
  if (options.serial_adc) {
    unquantized = serial;
    std::vector<double> codes(analogue.size());
    for (size_t k = 0; k < codes.size(); ++k) codes[k] = channel_model::quantize_adc(analogue[k]);
    serial = serial_window(codes, sent, level.main_pos, first, end);
  }

  double block_ser = bench.measured() ? static_cast<double>(bench.errors()) / bench.measured() : 1.0;
  double serial_ser = serial.count ? static_cast<double>(serial.errors) / serial.count : 1.0;
  double block_snr = bench.snr_db();
  double serial_snr = serial.meter.snr_db();
  std::string problem = bench.problem();
  bool complete = problem.empty() && serial.count == bench.measured() && bench.measured() > 0;
  bool snr_pass = complete && block_snr >= serial_snr - kSnrMargin;
  bool ser_pass = complete && block_ser <= kSerFactor * serial_ser;
  bool match_pass = complete && bench.words_mismatched() == 0 && bench.words_compared() == measure_words;
  bool rail_pass = problem.empty() && timing_status == 0;
  tally.check(snr_pass);
  tally.check(ser_pass);
  tally.check(match_pass);
  tally.check(rail_pass);

  print_run(params, level, options, seed);
  std::printf(", frozen at %lld symbols\n", static_cast<long long>(frozen_at));
  print_state(state);
  std::printf("  SNR  block %6.2f dB, serial %6.2f dB, limit >= %6.2f dB                      %s\n", block_snr,
              serial_snr, serial_snr - kSnrMargin, verdict(snr_pass));
  std::printf("  SER  block %9.3e (%lld), serial %9.3e (%lld), limit <= %9.3e, %lld symbols  %s\n", block_ser,
              static_cast<long long>(bench.errors()), serial_ser, static_cast<long long>(serial.errors),
              kSerFactor * serial_ser, static_cast<long long>(bench.measured()), verdict(ser_pass));
  std::printf("  decisions equal the datapath model in %lld of %lld words                         %s%s\n",
              static_cast<long long>(bench.words_compared() - bench.words_mismatched()),
              static_cast<long long>(measure_words), verdict(match_pass), bench.mismatch().c_str());
  std::printf("  phase code %d to %d, TIMING_STATUS 0x%X, symbols aligned %+d                       %s\n",
              state.phase_code, last_code, timing_status, shift, verdict(rail_pass));
  if (options.serial_adc)
    std::printf("  serial equalizer on ADC codes, on the unquantized samples SNR %6.2f dB, SER %9.3e\n",
                unquantized.meter.snr_db(),
                unquantized.count ? static_cast<double>(unquantized.errors) / unquantized.count : 1.0);
  if (!problem.empty()) std::printf("  problem: %s\n", problem.c_str());
  std::fflush(stdout);
}

// ============================================================================
// Convergence curve
// ============================================================================
double evaluate_block(const channel_model::Capture& capture, double noise_lsb, const BlockState& state) {
  LqDatapath datapath(kPerfLanes, kPerfDfe);
  int thresh[lq::kThr] = {0, 0, 0};
  datapath.cold_start(state.main_pos, thresh);
  for (int k = 0; k < lq::kSubAdc; ++k) datapath.set_trim(k, state.trims[k]);
  datapath.set_active(state.next);

  std::vector<double> x;
  capture.samples(state.phase_code, noise_lsb, x);
  channel_model::SnrMeter meter;
  std::vector<int> raw(kPerfLanes);
  LqWord word;
  int64_t words = capture.count / kPerfLanes;
  for (int64_t w = 0; w < words; ++w) {
    for (int n = 0; n < kPerfLanes; ++n) raw[n] = channel_model::quantize_adc(x[w * kPerfLanes + n]);
    datapath.process(raw, word);
    if (w < kSettleWords) continue;
    for (int n = 0; n < kPerfLanes; ++n) meter.add(word.yhat[n], word.levels[n]);
  }
  return meter.snr_db();
}

double evaluate_serial(const channel_model::Capture& capture, double noise_lsb, const NoiseLevel& level,
                       const channel_model::SerialState& state) {
  std::vector<double> x;
  capture.samples(level.phase_code, noise_lsb, x);
  channel_model::FrozenResult result = channel_model::run_frozen(
      x.data(), capture.symbols.data(), kEvalMargin, capture.count - kEvalMargin, level.main_pos, kPerfDfe, state);
  return result.snr_db;
}

void run_curve(const ChannelParams& params, const NoiseLevel& level, uint64_t seed, uint64_t eval_seed,
               const Options& options, Tally& tally) {
  PerfBench bench(params, level.noise_lsb, level.main_pos, level.phase_code, seed);
  bench.bring_up(options.extra);

  // Block state at every checkpoint, read while no word is on the port
  std::vector<BlockState> block;
  for (int power = kFirstPower; power <= kLastPower; ++power) {
    bench.stream(words_for(int64_t(1) << power) - bench.words_in());
    bench.idle(kSnapshotIdle);
    block.push_back(bench.read_state());
  }

  // Serial equalizer from cold on the same symbols
  const std::vector<double>& x = bench.serial_samples();
  int64_t total = static_cast<int64_t>(x.size());
  std::vector<uint8_t> sent = bench.sent_levels(total);
  channel_model::SerialSettings serial;
  serial.main_pos = level.main_pos;
  serial.dfe = kPerfDfe;
  serial.measure = total;
  std::vector<channel_model::SerialState> serial_states;
  channel_model::run_serial(x.data(), sent.data(), total, serial,
                            [&](int64_t k, double, int, const channel_model::SerialState& state) {
                              if (((k + 1) & k) == 0 && k + 1 >= (int64_t(1) << kFirstPower) &&
                                  k + 1 <= (int64_t(1) << kLastPower))
                                serial_states.push_back(state);
                            });

  // Both frozen on a separate segment of the channel
  channel_model::Capture capture =
      channel_model::capture_channel(params, eval_seed, kEvalSymbols + 2 * kEvalMargin, 0, channel_model::kPhaseMax + 1);
  std::string problem = bench.problem();
  bool pass = problem.empty() && serial_states.size() == block.size();

  print_run(params, level, options, seed);
  std::printf("\n  %-9s %-7s %5s %11s %11s %8s\n", "symbols", "step", "code", "block dB", "serial dB", "diff dB");
  for (size_t c = 0; c < block.size() && c < serial_states.size(); ++c) {
    double block_snr = evaluate_block(capture, level.noise_lsb, block[c]);
    double serial_snr = evaluate_serial(capture, level.noise_lsb, level, serial_states[c]);
    std::printf("  2^%-7d %-7s %5d %11.2f %11.2f %8.2f\n", kFirstPower + static_cast<int>(c),
                step_name(block[c].seq_state), block[c].phase_code, block_snr, serial_snr, block_snr - serial_snr);
  }
  std::printf("  curve complete                                                    %s\n", verdict(pass));
  if (!problem.empty()) std::printf("  problem: %s\n", problem.c_str());
  tally.check(pass);
  std::fflush(stdout);
}

// ============================================================================
// Toggles
// ============================================================================
struct ToggleCase {
  std::string name;
  bool track = false;
  bool gate = false;
  uint32_t gate_thresh = 0;
  uint32_t exact_mask = 0;  // when set, exactly these taps are gated
};

struct ToggleResult {
  double per_symbol = 0.0;
  std::vector<std::pair<std::string, double>> units;
  int gated_start = 0;
  int gated_end = 0;
  std::string problem;
};

void write_trims(PerfBench& bench, const BlockState& state) {
  for (int r = 0; r < 4; ++r) {
    uint32_t value = 0;
    for (int b = 0; b < 4; ++b) value |= (static_cast<uint32_t>(state.trims[4 * r + b]) & 0x7F) << (8 * b);
    bench.write(LQ_REG_TRIM(r), value);
  }
}

void write_shadow(PerfBench& bench, const BlockState& state, const int* coef) {
  for (int i = 0; i < lq::kTaps; ++i) bench.write(LQ_REG_SHADOW_C(i), static_cast<uint32_t>(coef[i]) & 0x1FF);
  if (kPerfDfe) bench.write(LQ_REG_SHADOW_H1, static_cast<uint32_t>(state.shadow_h1) & ((1u << LQ_H1_FIELD_W) - 1));
  for (int j = 0; j < lq::kThr; ++j) bench.write(LQ_REG_SHADOW_T(j), static_cast<uint32_t>(state.shadow_thr[j]) & 0x3FF);
}

void software_commit(PerfBench& bench, const BlockState& state, const int* coef, uint32_t gate_thresh, bool gate) {
  write_shadow(bench, state, coef);
  bench.write(LQ_REG_GATE_THRESH, gate_thresh);
  bench.write(LQ_REG_GATE_CTRL, gate ? 1u << LQ_GATE_CTRL_EN : 0);
  bench.write(LQ_REG_CMD, 1u << LQ_CMD_COMMIT);
}

// The recorded words are replayed from the converged set and levels, with
// the timing loop held. A first acquisition commit with every group
// disabled sets ACQ_DONE without moving any coefficient, so that tracking
// commits may gate. Two software commits follow. For an exact case the
// first flags the chosen taps, with every other tap kept at a magnitude of
// at least 1, and the second restores the set with GATE_THRESH at 0, so the
// sticky flags alone gate. Other cases commit their set twice, so every case
// replays the same words.
ToggleResult replay_case(PerfBench& bench, const BlockState& state, const std::vector<std::vector<int>>& recording,
                         const ToggleCase& toggle_case, ToggleCounter& counter, bool& counting) {
  ToggleResult result;
  const uint32_t groups = (1u << LQ_ADAPT_CTRL_FFE) | (1u << LQ_ADAPT_CTRL_H1) | (1u << LQ_ADAPT_CTRL_LEVEL);
  const uint32_t run = 1u << LQ_ADAPT_CTRL_RUN;

  // Cold start at the converged levels and thresholds
  bench.idle(kSnapshotIdle);
  bench.write(LQ_REG_SEQ_CTRL, 0);
  bench.write(LQ_REG_ADAPT_CTRL, groups);
  bench.write(LQ_REG_TIMING_CTRL, 0);
  bench.write(LQ_REG_GATE_CTRL, 0);
  for (int s = 0; s < lq::kLevels; ++s) bench.write(LQ_REG_LEVEL_INIT(s), static_cast<uint32_t>(state.levels[s]) & 0x3FF);
  for (int j = 0; j < lq::kThr; ++j) bench.write(LQ_REG_THRESH_INIT(j), static_cast<uint32_t>(state.shadow_thr[j]) & 0x3FF);
  bench.write(LQ_REG_MAIN_POS, static_cast<uint32_t>(state.main_pos));
  bench.write(LQ_REG_CTRL, 1u << LQ_CTRL_DP_RESET);
  bench.idle(8);
  bench.write(LQ_REG_CTRL, 0);
  int waited = 0;
  while (bench.read(LQ_REG_STATUS) & (1u << LQ_STATUS_DP_RESET))
    if (++waited > kSnapshotIdle) {
      result.problem = "datapath reset never released";
      return result;
    }

  // Converged trims, phase and set
  write_trims(bench, state);
  bench.write(LQ_REG_PHASE_CODE, static_cast<uint32_t>(state.phase_code));
  write_shadow(bench, state, state.shadow_coef);

  // Acquisition commit that moves nothing
  bench.write(LQ_REG_TIMING_CTRL, (1u << LQ_TIMING_CTRL_RUN) | (1u << LQ_TIMING_CTRL_HOLD));
  bench.write(LQ_REG_ADAPT_CTRL, run);
  bench.replay(recording, 0, kWarmWords - 2 * kApplyWords);
  bench.write(LQ_REG_ADAPT_CTRL, groups);
  bench.replay(recording, kWarmWords - 2 * kApplyWords, kApplyWords);
  bench.idle(kSnapshotIdle);
  uint32_t status = bench.read(LQ_REG_STATUS);
  if (!(bench.read(LQ_REG_ADAPT_STATUS) & (1u << LQ_ADAPT_STATUS_ACQ_DONE)))
    result.problem = "no acquisition commit in the warm-up";
  if (status & ((1u << LQ_STATUS_PENDING) | (1u << LQ_STATUS_ADAPT_RUN)))
    result.problem = "adaptation still running or a commit pending after the warm-up";

  // Software commits of the case
  int first[lq::kTaps];
  std::copy(state.shadow_coef, state.shadow_coef + lq::kTaps, first);
  uint32_t first_thresh = toggle_case.gate_thresh;
  uint32_t final_thresh = toggle_case.gate_thresh;
  if (toggle_case.exact_mask) {
    for (int i = 0; i < lq::kTaps; ++i) {
      if (i == state.main_pos) continue;
      if ((toggle_case.exact_mask >> i) & 1)
        first[i] = 0;
      else if (first[i] == 0)
        first[i] = 1;
    }
    first_thresh = 1;
    final_thresh = 0;
  }
  software_commit(bench, state, first, first_thresh, toggle_case.gate);
  bench.replay(recording, kWarmWords - kApplyWords, kApplyWords);
  bench.idle(kSnapshotIdle);
  software_commit(bench, state, state.shadow_coef, final_thresh, toggle_case.gate);
  result.gated_start = gated_count(bench.read(LQ_REG_SHADOW_GATED));
  bench.write(LQ_REG_ADAPT_CTRL, run | groups | (toggle_case.track ? 1u << LQ_ADAPT_CTRL_TRACK : 0));

  // Counted replay, the second commit applied to its first word
  counter.restart();
  counting = true;
  bench.replay(recording, kWarmWords, recording.size() - kWarmWords);
  bench.idle(kReplayTail);
  counting = false;

  double symbols = static_cast<double>(recording.size() - kWarmWords) * kPerfLanes;
  result.per_symbol = counter.toggles() / symbols;
  for (const auto& unit : counter.by_unit()) result.units.emplace_back(unit.first, unit.second / symbols);
  result.gated_end = gated_count(bench.read(LQ_REG_ACTIVE_GATED));
  if (result.problem.empty()) result.problem = bench.problem();
  return result;
}

// The four taps of smallest magnitude, the main tap excepted
uint32_t four_smallest(const BlockState& state) {
  std::vector<std::pair<int, int>> taps;
  for (int i = 0; i < lq::kTaps; ++i)
    if (i != state.main_pos) taps.emplace_back(std::abs(state.shadow_coef[i]), i);
  std::sort(taps.begin(), taps.end());
  uint32_t mask = 0;
  for (int t = 0; t < kGateMinimum; ++t) mask |= 1u << taps[t].second;
  return mask;
}

void print_toggles(const ToggleCase& toggle_case, const ToggleResult& result, const ToggleResult* reference,
                   Tally& tally) {
  std::printf("  %-22s %7.3f per symbol (", toggle_case.name.c_str(), result.per_symbol);
  for (size_t u = 0; u < result.units.size(); ++u)
    std::printf("%s%s %.3f", u ? ", " : "", result.units[u].first.c_str(), result.units[u].second);
  std::printf("), gated %d to %d", result.gated_start, result.gated_end);
  if (!reference) {
    std::printf("\n");
    if (!result.problem.empty()) std::printf("  problem: %s\n", result.problem.c_str());
    return;
  }
  double ratio = reference->per_symbol > 0.0 ? result.per_symbol / reference->per_symbol : 1e9;
  bool complete = result.problem.empty() && reference->problem.empty();
  if (std::min(result.gated_start, result.gated_end) >= kGateMinimum || !complete) {
    bool pass = complete && ratio <= kToggleLimit;
    tally.check(pass);
    std::printf(", ratio %.3f, limit <= %.2f  %s\n", ratio, kToggleLimit, verdict(pass));
  } else {
    std::printf(", ratio %.3f, no limit below four gated taps\n", ratio);
  }
  if (!result.problem.empty()) std::printf("  problem: %s\n", result.problem.c_str());
}

void run_toggles(const Options& options, const ChannelParams& params, const NoiseLevel& level, uint64_t seed,
                 Tally& tally) {
  PerfBench bench(params, level.noise_lsb, level.main_pos, level.phase_code, seed);
  ToggleCounter counter;
  std::string error;
  std::string root = std::string("top.") + kPerfTopName;
  if (!counter.load(options.flops_path, bench.harness().context(), root, error)) {
    std::printf("%s %s: %s  FAIL\n", params.name.c_str(), kPerfVariant, error.c_str());
    tally.check(false);
    return;
  }
  bool counting = false;
  bench.harness().set_monitor([&](const LqPortCycle&) {
    if (counting) counter.sample();
  });

  // Converged state, then traffic recorded at its phase
  configure_phy(bench, options);
  bench.bring_up(options.extra);
  uint32_t gate_thresh = bench.read(LQ_REG_GATE_THRESH);
  bench.stream(words_for(options.budget));
  BlockState state = freeze(bench, true);
  std::vector<std::vector<int>> recording(kWarmWords + options.replay);
  for (std::vector<int>& word : recording) bench.phy().word(kPerfLanes, bench.harness().phase_code(), word);

  std::printf("%s %s, noise %.4f LSB, P %d, %llu flip-flop bits in lq_ffe and lq_adapt, %d words replayed\n",
              params.name.c_str(), kPerfVariant, level.noise_lsb, level.main_pos,
              static_cast<unsigned long long>(counter.bits()), options.replay);
  print_state(state);

  ToggleCase acquisition;
  acquisition.name = "acquisition";
  acquisition.gate_thresh = gate_thresh;
  ToggleCase converged = acquisition;
  converged.name = "tracking, converged";
  converged.track = true;
  converged.gate = true;
  ToggleCase four = converged;
  four.name = "tracking, four gated";
  four.exact_mask = four_smallest(state);

  ToggleResult acquired = replay_case(bench, state, recording, acquisition, counter, counting);
  print_toggles(acquisition, acquired, nullptr, tally);
  ToggleResult tracked = replay_case(bench, state, recording, converged, counter, counting);
  print_toggles(converged, tracked, &acquired, tally);
  ToggleResult tracked_four = replay_case(bench, state, recording, four, counter, counting);
  print_toggles(four, tracked_four, &acquired, tally);
  std::fflush(stdout);
}

// ============================================================================
// Command line
// ============================================================================
bool parse(int argc, char** argv, Options& options) {
  if (argc < 3) return false;
  options.mode = argv[1];
  options.levels_path = argv[2];
  for (int a = 3; a < argc; ++a) {
    std::string arg = argv[a];
    std::string error;
    if (arg == "--channel" && a + 1 < argc) {
      options.channels.push_back(argv[++a]);
    } else if (arg == "--flops" && a + 1 < argc) {
      options.flops_path = argv[++a];
    } else if (arg == "--budget" && a + 1 < argc) {
      options.budget = std::atoll(argv[++a]);
    } else if (arg == "--measure" && a + 1 < argc) {
      options.measure = std::atoll(argv[++a]);
    } else if (arg == "--trace" && a + 1 < argc) {
      options.trace = std::atoll(argv[++a]);
    } else if (arg == "--replay" && a + 1 < argc) {
      options.replay = std::atoi(argv[++a]);
    } else if (arg == "--seed" && a + 1 < argc) {
      options.seed = std::strtoull(argv[++a], nullptr, 0);
    } else if (arg == "--swing" && a + 1 < argc) {
      options.swing_db = std::atof(argv[++a]);
    } else if (arg == "--offsets") {
      options.offsets = true;
    } else if (arg == "--serial-adc") {
      options.serial_adc = true;
    } else if (!options.extra.add(arg, error)) {
      std::fprintf(stderr, "%s\n", error.c_str());
      return false;
    }
  }
  // The curve is evaluated on a separate segment at the nominal swing
  if (options.mode == "curve") return options.swing_db == 0.0 && !options.offsets && !options.serial_adc;
  return options.mode == "converge" || (options.mode == "toggles" && !options.flops_path.empty());
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::fprintf(stderr,
                 "usage: %s converge|curve|toggles LEVELS [--channel NAME]... [--flops LIST] [--budget SYMBOLS] "
                 "[--measure SYMBOLS] [--replay WORDS] [--seed N] [--swing DB] [--offsets] [--serial-adc] [register=value]...\n",
                 argv[0]);
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  Tally tally;
  int runs_passed = 0;
  int runs_failed = 0;
  std::vector<NoiseLevel> levels;
  try {
    levels = channel_model::read_noise_levels(options.levels_path);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n0 passed, 1 failed\n", error.what());
    return 1;
  }

  std::printf("%s, %s, LANES = %d\n  %s\n", options.mode.c_str(), kPerfVariant, kPerfLanes,
              options.extra.describe().c_str());
  const std::vector<ChannelParams>& table = channel_model::channel_table();
  for (size_t index = 0; index < table.size(); ++index) {
    const ChannelParams& params = table[index];
    if (!options.channels.empty() &&
        std::find(options.channels.begin(), options.channels.end(), params.name) == options.channels.end())
      continue;
    const NoiseLevel* level = channel_model::find_noise_level(levels, params.name, kPerfVariant);
    if (!level) {
      std::printf("%s %s: no noise level  FAIL\n", params.name.c_str(), kPerfVariant);
      tally.check(false);
      ++runs_failed;
      continue;
    }
    const int failed_before = tally.failed;
    try {
      if (options.mode == "converge")
        run_converge(options, params, *level, options.seed + index, tally);
      else if (options.mode == "curve")
        run_curve(params, *level, options.seed + index, kEvalSeed + index, options, tally);
      else
        run_toggles(options, params, *level, options.seed + index, tally);
    } catch (const std::exception& error) {
      std::printf("%s %s: stopped, %s  FAIL\n", params.name.c_str(), kPerfVariant, error.what());
      tally.check(false);
    }
    tally.failed == failed_before ? ++runs_passed : ++runs_failed;
  }

  // A channel run is one test; its figures are reported apart as checks
  std::printf("checks: %d passed, %d failed\n", tally.passed, tally.failed);
  std::printf("%d passed, %d failed\n", runs_passed, runs_failed);
  return tally.failed ? 1 : 0;
}
