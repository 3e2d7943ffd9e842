// ============================================================================
// lq_loops.h : helpers of the adaptation, timing and sequencer tests
// ============================================================================
#pragma once

#include <cstdlib>
#include <string>

#include "lq_bench.h"
#include "lq_tb_regs.h"

namespace loops {

// start and drain come from lq_bench.h
using ::drain;
using ::start;

// Words of a run, a quarter at 160 lanes, where a cycle costs about eight times more
inline int words_for(const LqBench& bench, int narrow) {
  return bench.lanes >= 160 ? narrow / 4 : narrow;
}

// Cold start at the channel's main position, then the channel from the
// first word after the reset
inline const channel_model::NoiseLevel& open_link(LqBench& bench, const std::string& channel,
                                                  int delay = channel_model::kPhyDelayWords,
                                                  double noise_scale = 1.0, uint64_t seed = 0) {
  bench.traffic = false;
  bench.run(bench.model.latency() + 2);
  const channel_model::NoiseLevel& level =
      *channel_model::find_noise_level(lq_noise_levels(), channel,
                                       bench.dfe ? "lq_eq_dfe" : "lq_eq_ffe");
  bench.write_ok(lq::kRegMainPos, level.main_pos);
  bench.soft_reset();
  bench.use_channel(channel, delay, noise_scale, seed);
  bench.traffic = true;
  return bench.link.level;
}

inline int read_signed(LqBench& bench, uint32_t addr, int width) {
  return lq::sign_extend(bench.read_ok(addr), width);
}

// Set as software reads it
struct SetRead {
  int coef[lq::kTaps] = {};
  int h1 = 0;
  int thr[lq::kThr] = {};
  uint32_t gated = 0;
};

inline SetRead read_set(LqBench& bench, bool active) {
  SetRead set;
  uint32_t base_coef = active ? lq::kRegActiveC0 : lq::kRegShadowC0;
  uint32_t base_thr = active ? lq::kRegActiveT0 : lq::kRegShadowT0;
  for (int i = 0; i < lq::kTaps; ++i) set.coef[i] = read_signed(bench, base_coef + 4 * i, 9);
  for (int j = 0; j < lq::kThr; ++j) set.thr[j] = read_signed(bench, base_thr + 4 * j, 10);
  if (bench.dfe) set.h1 = read_signed(bench, active ? lq::kRegActiveH1 : lq::kRegShadowH1, lq::kH1W);
  set.gated = bench.read_ok(active ? lq::kRegActiveGated : lq::kRegShadowGated);
  return set;
}

inline void read_levels(LqBench& bench, int levels[lq::kLevels]) {
  for (int s = 0; s < lq::kLevels; ++s) levels[s] = read_signed(bench, regs::kLevel0 + 4 * s, 10);
}

inline std::string set_text(const SetRead& set) {
  std::string text = "c";
  for (int i = 0; i < lq::kTaps; ++i) text += " " + std::to_string(set.coef[i]);
  text += " h1 " + std::to_string(set.h1) + " T";
  for (int j = 0; j < lq::kThr; ++j) text += " " + std::to_string(set.thr[j]);
  return text;
}

// Symbol error ratio of the link since the last call
inline double take_ser(LqBench& bench) {
  double ser = bench.link.symbols ? static_cast<double>(bench.link.errors) / bench.link.symbols : 1.0;
  bench.link.errors = 0;
  bench.link.symbols = 0;
  return ser;
}

inline const char* config(const LqBench& bench) {
  static std::string name;
  name = std::string(bench.dfe ? "dfe" : "ffe") + std::to_string(bench.lanes);
  return name.c_str();
}

}  // namespace loops
