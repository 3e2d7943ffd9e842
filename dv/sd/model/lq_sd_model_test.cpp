// ============================================================================
// lq_sd_model_test.cpp : self-checks of the lq_sd reference model
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "lq_sd_model.h"

using namespace sd;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string text(long long value) { return std::to_string(value); }

const int kAmplitude[4] = {-3, -1, 1, 3};

// ----------------------------------------------------------------------------
// Cycle driver
// ----------------------------------------------------------------------------
struct OutputWord {
  uint64_t cycle;
  std::vector<uint8_t> symbols;
};

struct Bench {
  SdModel model;
  SdPins pins;
  SdPorts ports;
  std::deque<std::vector<int8_t>> queue;
  bool stream = true;
  std::vector<OutputWord> outputs;
  std::vector<uint64_t> sent;

  Bench(int lanes, int block, int adapt_lanes) : model(lanes, block, adapt_lanes) {
    pins.in_data.assign(lanes, 0);
    pins.rst_n = true;
  }

  const SdPorts& step() {
    pins.in_valid = stream && !queue.empty();
    if (pins.in_valid) {
      pins.in_data = queue.front();
      queue.pop_front();
      sent.push_back(model.cycle());
    }
    model.eval(pins, ports);
    if (ports.dec_valid) outputs.push_back({model.cycle(), ports.dec_sym});
    model.clock(pins);
    pins.in_valid = false;
    return ports;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }
  void idle_until(uint64_t cycle) {
    while (model.cycle() < cycle) step();
  }
  void drain() {
    while (!queue.empty()) step();
    idle(model.latency() + 8);
  }

  // Setup in the current cycle, access when pready allows; returns pslverr
  bool access(bool write, uint32_t address, uint32_t& data, uint64_t* access_cycle = nullptr) {
    pins.psel = true;
    pins.penable = false;
    pins.pwrite = write;
    pins.paddr = address;
    pins.pwdata = data;
    step();
    pins.penable = true;
    for (;;) {
      const uint64_t cycle = model.cycle();
      const SdPorts& out = step();
      if (out.pready) {
        if (access_cycle) *access_cycle = cycle;
        if (!write) data = out.prdata;
        pins.psel = false;
        pins.penable = false;
        return out.pslverr;
      }
    }
  }
  bool write(uint32_t address, uint32_t data) { return access(true, address, data); }
  uint32_t read(uint32_t address) {
    uint32_t data = 0;
    access(false, address, data);
    return data;
  }
  bool write_at(uint64_t cycle, uint32_t address, uint32_t data) {
    idle_until(cycle - 1);
    return access(true, address, data);
  }
  uint32_t read_at(uint64_t cycle, uint32_t address) {
    idle_until(cycle - 1);
    uint32_t data = 0;
    access(false, address, data);
    return data;
  }

  void reset() {
    pins.rst_n = false;
    step();
    pins.rst_n = true;
    step();
    step();
    outputs.clear();
    sent.clear();
  }
};

// Serial 1+D samples of a level sequence, previous level 0 before the first
std::vector<int8_t> ideal_samples(const std::vector<int>& levels, int unit) {
  std::vector<int8_t> samples(levels.size());
  int previous = 0;
  for (size_t n = 0; n < levels.size(); ++n) {
    samples[n] = static_cast<int8_t>(unit * (kAmplitude[levels[n]] + kAmplitude[previous]));
    previous = levels[n];
  }
  return samples;
}

void queue_stream(Bench& bench, const std::vector<int8_t>& samples) {
  const int lanes = bench.model.lanes();
  for (size_t w = 0; w + lanes <= samples.size(); w += lanes)
    bench.queue.emplace_back(samples.begin() + w, samples.begin() + w + lanes);
}

int level_of_symbol(int symbol) { return symbol == 0 ? 0 : symbol == 1 ? 1 : symbol == 3 ? 2 : 3; }

// ----------------------------------------------------------------------------
// Branch metrics, grid and products
// ----------------------------------------------------------------------------
void test_metrics() {
  check(branch_metric(0, 0) == 0, "bm zero");
  check(branch_metric(3, 0) == 0, "bm 9/16 floors to 0");
  check(branch_metric(-4, 0) == 1, "bm 16/16");
  check(branch_metric(45, 0) == 126, "bm 2025/16");
  check(branch_metric(0, 46) == 127, "bm clip 132");
  check(branch_metric(127, -128) == 127, "bm full scale");

  const RefSet grid = grid_set(16);
  check(grid.ref[0] == -96 && grid.ref[15] == 96 && grid.ref[3] == 0 && grid.ref[12] == 0, "grid 16 corners");
  check(grid.ref[4 * 1 + 2] == 0 && grid.ref[4 * 2 + 2] == 32 && grid.ref[4 * 1 + 0] == -64, "grid 16 inner");
  const RefSet grid21 = grid_set(21);
  check(grid21.ref[0] == -126 && grid21.ref[15] == 126, "grid 21 outer");
  check(gray_symbol(0) == 0 && gray_symbol(1) == 1 && gray_symbol(2) == 3 && gray_symbol(3) == 2, "gray map");
}

void test_min_plus() {
  Span a, b;
  a.metric.fill(10);
  b.metric.fill(10);
  a.metric[1] = 1;
  a.metric[2] = 1;
  b.metric[4 * 1 + 3] = 0;
  b.metric[4 * 2 + 3] = 0;
  Span c = min_plus(a, b);
  check(c.steps == 2, "product steps");
  check(c.metric[3] == 1 && survivor_symbol(c, 3, 0) == 1, "product tie takes lowest middle",
        text(c.metric[3]) + " m " + text(survivor_symbol(c, 3, 0)));
  check(c.metric[0] == 11 && survivor_symbol(c, 0, 0) == 1, "product [0][0] first of equal sums");
  check(c.metric[4 * 3 + 0] == 20 && survivor_symbol(c, 12, 0) == 0, "product all equal takes 0");

  // Survivor concatenation of two 2-step spans
  Span a2, b2;
  a2.steps = 2;
  b2.steps = 2;
  a2.metric.fill(50);
  b2.metric.fill(50);
  a2.metric[4 * 0 + 1] = 5;
  a2.survivor[4 * 0 + 1] = 2;
  b2.metric[4 * 1 + 3] = 7;
  b2.survivor[4 * 1 + 3] = 3;
  Span c2 = min_plus(a2, b2);
  check(c2.steps == 4 && c2.metric[3] == 12, "product of 2-step spans metric");
  check(c2.survivor[3] == (2u | (1u << 2) | (3u << 4)), "survivor is earlier, middle, later",
        text(static_cast<long long>(c2.survivor[3])));
}

// Every path of a half-block against its span, metrics and survivor cost
void test_half_block_paths(std::mt19937& rng) {
  for (int half : {2, 4, 8}) {
    for (int trial = 0; trial < 40; ++trial) {
      RefSet refs;
      int range = trial % 2 ? 128 : 12;
      for (auto& r : refs.ref) r = static_cast<int8_t>(std::uniform_int_distribution<int>(-range, range - 1)(rng));
      std::vector<int8_t> y(half);
      for (auto& v : y) v = static_cast<int8_t>(std::uniform_int_distribution<int>(-range, range - 1)(rng));
      const Span span = half_block_span(y.data(), half, refs);

      bool metric_ok = true;
      bool survivor_ok = true;
      int paths = 1;
      for (int j = 0; j < half - 1; ++j) paths *= 4;
      for (int s = 0; s < 4; ++s) {
        for (int e = 0; e < 4; ++e) {
          int best = 1 << 30;
          for (int path = 0; path < paths; ++path) {
            int state = s, cost = 0, code = path;
            for (int j = 0; j < half; ++j) {
              const int next = j == half - 1 ? e : code & 3;
              code >>= 2;
              cost += branch_metric(y[j], refs.ref[4 * state + next]);
              state = next;
            }
            if (cost < best) best = cost;
          }
          const int entry = 4 * s + e;
          if (span.metric[entry] != best) metric_ok = false;

          int state = s, cost = 0;
          for (int j = 0; j < half; ++j) {
            const int next = j == half - 1 ? e : survivor_symbol(span, entry, j);
            cost += branch_metric(y[j], refs.ref[4 * state + next]);
            state = next;
          }
          if (cost != best) survivor_ok = false;
        }
      }
      check(metric_ok, "half-block metric is the least path sum", "H " + text(half));
      check(survivor_ok, "half-block survivor reaches its metric", "H " + text(half));
    }
  }

  // Bracketing at H = 8: ((01)(23))((45)(67))
  RefSet grid = grid_set(16);
  std::vector<int8_t> y = {0, 0, 16, 16, -16, 0, 0, 32};
  Span step[8];
  for (int j = 0; j < 8; ++j) step[j] = step_span(y[j], grid);
  const Span tree = min_plus(min_plus(min_plus(step[0], step[1]), min_plus(step[2], step[3])),
                             min_plus(min_plus(step[4], step[5]), min_plus(step[6], step[7])));
  const Span span = half_block_span(y.data(), 8, grid);
  check(span.metric == tree.metric && span.survivor == tree.survivor, "half-block follows the balanced bracketing");
}

// ----------------------------------------------------------------------------
// Window fold against every path of a BLOCK 4 window
// ----------------------------------------------------------------------------
struct WindowSearch {
  int best = 0;
  int best_paths = 0;
  std::vector<int> unique;  // states after steps 2 to 5 of the single best path
  int best_with(const std::vector<int>& middle) const { return with_middle.at(code(middle)); }
  static int code(const std::vector<int>& middle) {
    return middle[0] | middle[1] << 2 | middle[2] << 4 | middle[3] << 6;
  }
  std::vector<int> with_middle = std::vector<int>(256, 1 << 30);
};

WindowSearch search_window(const int8_t* y, const RefSet& refs) {
  WindowSearch result;
  result.best = 1 << 30;
  for (int path = 0; path < (1 << 18); ++path) {
    int state = path & 3, cost = 0;
    int states[8];
    for (int j = 0; j < 8; ++j) {
      const int next = (path >> (2 + 2 * j)) & 3;
      cost += branch_metric(y[j], refs.ref[4 * state + next]);
      state = next;
      states[j] = next;
    }
    std::vector<int> middle = {states[2], states[3], states[4], states[5]};
    int& with = result.with_middle[WindowSearch::code(middle)];
    if (cost < with) with = cost;
    if (cost < result.best) {
      result.best = cost;
      result.best_paths = 1;
      result.unique = middle;
    } else if (cost == result.best) {
      ++result.best_paths;
    }
  }
  return result;
}

void test_window_search(std::mt19937& rng) {
  int unique_windows = 0;
  for (int trial = 0; trial < 60; ++trial) {
    RefSet refs = grid_set(16);
    if (trial % 3 == 1)
      for (auto& r : refs.ref) r = static_cast<int8_t>(std::uniform_int_distribution<int>(-100, 100)(rng));
    const int range = trial % 3 == 2 ? 8 : 110;
    int8_t y[8];
    for (auto& v : y) v = static_cast<int8_t>(std::uniform_int_distribution<int>(-range, range)(rng));

    Span halves[4];
    for (int j = 0; j < 4; ++j) halves[j] = half_block_span(y + 2 * j, 2, refs);
    uint8_t levels[4];
    const BlockFold fold = fold_window(halves[0], halves[1], halves[2], halves[3], levels);
    const WindowSearch search = search_window(y, refs);
    const std::vector<int> decided = {levels[0], levels[1], levels[2], levels[3]};

    check(fold.cost == search.best, "fold cost is the least window cost",
          text(fold.cost) + " vs " + text(search.best));
    check(search.best_with(decided) == search.best, "decided path reaches the least window cost");
    if (search.best_paths == 1) {
      ++unique_windows;
      check(decided == search.unique, "decisions equal the single best path");
    }
  }
  check(unique_windows > 10, "window search saw unique windows", text(unique_windows));
}

// Word detection with its carry: every block of a noisy 8-lane stream against its window
void test_stream_windows(std::mt19937& rng) {
  const Detector detector(8, 4);
  for (int trial = 0; trial < 4; ++trial) {
    RefSet refs = grid_set(16);
    if (trial & 1)
      for (auto& r : refs.ref) r = static_cast<int8_t>(std::uniform_int_distribution<int>(-100, 100)(rng));
    const int words = 24;
    std::vector<int> levels(8 * words);
    for (auto& l : levels) l = std::uniform_int_distribution<int>(0, 3)(rng);
    std::vector<int8_t> samples = ideal_samples(levels, 16);
    std::normal_distribution<double> noise(0.0, trial < 2 ? 6.0 : 14.0);
    for (auto& y : samples) y = static_cast<int8_t>(std::max(-128.0, std::min(127.0, y + std::round(noise(rng)))));

    Carry carry = cleared_carry(2);
    int cost_errors = 0, unique_errors = 0, unique = 0;
    for (int w = 0; w < words; ++w) {
      uint8_t decided[8];
      detector.decide(samples.data() + 8 * w, refs, carry, decided);
      if (w == 0) continue;
      for (int b = 0; b < 2; ++b) {
        const int8_t* window = samples.data() + 8 * w + 4 * b - 4;
        const WindowSearch search = search_window(window, refs);
        const std::vector<int> middle = {decided[4 * b], decided[4 * b + 1], decided[4 * b + 2], decided[4 * b + 3]};
        if (search.best_with(middle) != search.best) ++cost_errors;
        if (search.best_paths == 1) {
          ++unique;
          if (middle != search.unique) ++unique_errors;
        }
      }
    }
    check(cost_errors == 0, "every block of the stream reaches its least window cost", text(cost_errors));
    check(unique_errors == 0 && unique > 0, "unique windows decide the best path", text(unique_errors));
  }
}

// Four half-blocks 0,0 / 16,32 / 32,64 / 0,-80 on the grid of 16
void test_tie_example() {
  const int8_t y[8] = {0, 0, 16, 32, 32, 64, 0, -80};
  const RefSet grid = grid_set(16);
  Span halves[4];
  for (int j = 0; j < 4; ++j) halves[j] = half_block_span(y + 2 * j, 2, grid);
  uint8_t levels[4];
  const BlockFold fold = fold_window(halves[0], halves[1], halves[2], halves[3], levels);
  const WindowSearch search = search_window(y, grid);
  check(search.best_paths > 1, "tie example has several best paths", text(search.best_paths));
  check(fold.cost == search.best, "tie example cost", text(fold.cost) + " vs " + text(search.best));
  check(search.best_with({levels[0], levels[1], levels[2], levels[3]}) == search.best, "tie example path cost");

  // Every start state is reached at cost 0 through the warm-up 0, 0
  check(fold.alpha == std::array<int32_t, 4>{0, 0, 0, 0}, "tie example alpha");
  check(fold.cost == 32 && search.best_paths == 6, "tie example least cost 32 on six paths");
  check(levels[0] == 3 && levels[1] == 1 && levels[2] == 3 && levels[3] == 2, "tie example fold decides 3, 1, 3, 2");

  // A serial recursion with lowest-index ties takes another path of the same cost
  int metric[4] = {0, 0, 0, 0};
  int back[8][4];
  for (int j = 0; j < 8; ++j) {
    int next[4];
    for (int c = 0; c < 4; ++c) {
      next[c] = 1 << 30;
      for (int p = 0; p < 4; ++p) {
        const int sum = metric[p] + branch_metric(y[j], grid.ref[4 * p + c]);
        if (sum < next[c]) {
          next[c] = sum;
          back[j][c] = p;
        }
      }
    }
    for (int c = 0; c < 4; ++c) metric[c] = next[c];
  }
  int state = 0;
  for (int c = 1; c < 4; ++c)
    if (metric[c] < metric[state]) state = c;
  int serial[8];
  for (int j = 7; j >= 0; --j) {
    serial[j] = state;
    state = back[j][state];
  }
  check(metric[0] >= 32 && serial[2] == 2 && serial[3] == 2 && serial[4] == 2 && serial[5] == 3,
        "tie example serial decides 2, 2, 2, 3");
  check(search.best_with({serial[2], serial[3], serial[4], serial[5]}) == 32, "serial path has the same cost");
}

// Every sample 0 on the grid of 16: the zero-cost paths alternate p, 3 - p,
// every window ties and the lowest indices give 3, 0, 3, 0 after the first H
void test_all_equal(int lanes, int block, int adapt_lanes) {
  Bench bench(lanes, block, adapt_lanes);
  bench.reset();
  bench.write(kRegAdapt, kAdaptReset & ~kAdaptRun);
  for (int w = 0; w < 4; ++w) bench.queue.emplace_back(lanes, 0);
  bench.drain();
  const int half = block / 2;
  check(bench.outputs.size() == 4, "all-equal output words", text(bench.outputs.size()));
  bool ok = true;
  for (size_t w = 0; w < bench.outputs.size(); ++w) {
    for (int n = 0; n < lanes; ++n) {
      int level = n % 2 ? 0 : 3;
      if (w == 0 && n < half) level = 0;
      if (bench.outputs[w].symbols[n] != gray_symbol(level)) ok = false;
    }
  }
  check(ok, "all-equal decisions 0 then 3, 0, 3, 0", "BLOCK " + text(block));
}

// ----------------------------------------------------------------------------
// Noiseless 1+D streams
// ----------------------------------------------------------------------------
void test_noiseless(int lanes, int block, int adapt_lanes, bool precode, bool gaps, std::mt19937& rng) {
  Bench bench(lanes, block, adapt_lanes);
  bench.reset();
  if (precode) bench.write(kRegCtrl, kCtrlPrecode);

  const int words = 60;
  std::vector<int> data(lanes * words), levels(lanes * words);
  int previous = 0;
  for (size_t n = 0; n < data.size(); ++n) {
    data[n] = std::uniform_int_distribution<int>(0, 3)(rng);
    levels[n] = precode ? (data[n] - previous + 4) & 3 : data[n];
    previous = levels[n];
  }
  queue_stream(bench, ideal_samples(levels, 16));

  std::bernoulli_distribution skip(0.3);
  while (!bench.queue.empty()) {
    bench.stream = !(gaps && skip(rng));
    bench.step();
  }
  bench.stream = true;
  bench.idle(bench.model.latency() + 4);

  const int half = block / 2;
  check(static_cast<int>(bench.outputs.size()) == words, "noiseless output count");
  bool latency_ok = bench.outputs.size() == bench.sent.size();
  for (size_t w = 0; latency_ok && w < bench.outputs.size(); ++w)
    latency_ok = bench.outputs[w].cycle == bench.sent[w] + static_cast<uint64_t>(bench.model.latency());
  check(latency_ok, "word out L cycles after it is accepted", gaps ? "gapped" : "continuous");

  int errors = 0;
  for (size_t w = 1; w < bench.outputs.size(); ++w) {
    for (int n = 0; n < lanes; ++n) {
      const long index = static_cast<long>(w) * lanes + n - half;
      if (bench.outputs[w].symbols[n] != gray_symbol(data[index])) ++errors;
    }
  }
  check(errors == 0, "noiseless decisions equal the sent symbols",
        "LANES " + text(lanes) + (precode ? " precode" : "") + (gaps ? " gaps" : "") + " errors " + text(errors));
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
void test_reset_values() {
  Bench bench(32, 32, 8);
  bench.reset();
  check(bench.read(kRegId) == 0x4C515344, "ID");
  check(bench.read(kRegVersion) == 0x100, "VERSION");
  check(bench.read(kRegConfig) == (32u | 8u << 8 | 32u << 16), "CONFIG");
  check(bench.read(kRegCtrl) == 0, "CTRL reset");
  check(bench.read(kRegCmd) == 0, "CMD reads 0");
  check(bench.read(kRegStatus) == kStatusBusy, "STATUS reset: BUSY from RUN");
  check(bench.read(kRegAdapt) == 0x471, "ADAPT reset");
  check(bench.read(kRegCommitIntvl) == 16, "COMMIT_INTVL reset");
  check(bench.read(kRegRefUnit) == 16, "REF_UNIT reset");
  check(bench.read(kRegCommitCount) == 0 && bench.read(kRegUpdateCount) == 0, "counts reset");
  check(bench.read(kRegErrWindow) == 10, "ERR_WINDOW reset");
  check(bench.read(kRegPrbsCtrl) == 0 && bench.read(kRegPrbsStatus) == 0, "PRBS reset");
  check(bench.read(kRegErrPowerLo) == 0 && bench.read(kRegErrPowerHi) == 0 && bench.read(kRegErrWindows) == 0,
        "error power reset");
  bool grid_ok = true;
  for (int p = 0; p < 4; ++p)
    for (int c = 0; c < 4; ++c) {
      const uint32_t expect = static_cast<uint32_t>(16 * (kAmplitude[c] + kAmplitude[p]));
      if (bench.read(kRegShadowRef0 + 4 * (4 * p + c)) != expect) grid_ok = false;
      if (bench.read(kRegActiveRef0 + 4 * (4 * p + c)) != expect) grid_ok = false;
    }
  check(grid_ok, "both sets read the grid of 16, sign-extended");
}

void test_pslverr() {
  Bench bench(32, 32, 8);
  bench.reset();
  uint32_t data = 0;
  for (uint32_t address : {0x018u, 0x034u, 0x03Cu, 0x100u, 0x0E0u, 0xFFCu, 0x001u, 0x002u, 0x00Fu, 0x043u}) {
    data = 0x1234;
    check(bench.access(false, address, data) && data == 0, "unmapped read errors and returns 0", text(address));
    check(bench.write(address, 1), "unmapped write errors", text(address));
  }
  for (uint32_t address : {kRegId, kRegVersion, kRegConfig, kRegStatus, kRegCommitCount, kRegUpdateCount,
                           kRegActiveRef0, kRegActiveRef0 + 60, kRegErrPowerLo, kRegErrPowerHi, kRegErrWindows,
                           kRegPrbsStatus, kRegPrbsErrLo, kRegPrbsErrHi})
    check(bench.write(address, 0), "read-only write errors", text(address));
  check(!bench.write(kRegCmd, 0), "CMD write of 0 accepted");
  check(bench.write(kRegCmd, 4), "CMD bit 2 refused");
  check(bench.write(kRegCmd, kCmdCommit), "COMMIT refused while BUSY");
  check(bench.write(kRegCmd, kCmdCommit | kCmdPrbsClear), "both commands refused together");
  check(!bench.write(kRegCmd, kCmdPrbsClear), "PRBS_CLEAR accepted");
  check(bench.write(kRegShadowRef0 + 8, 5), "shadow write refused while BUSY");
  check(bench.read(kRegShadowRef0 + 8) == static_cast<uint32_t>(-32), "refused shadow write has no effect");

  check(bench.write(kRegAdapt, 0x4C1), "STEP_ACQ 12 refused");
  check(bench.write(kRegAdapt, 0xC71), "STEP_TRK 12 refused");
  check(bench.read(kRegAdapt) == 0x471, "refused ADAPT write has no effect");
  check(!bench.write(kRegAdapt, 0xFFFFFBB3), "STEP 11 accepted, reserved bits ignored");
  check(bench.read(kRegAdapt) == 0xBB3, "ADAPT keeps its fields only");
  check(bench.write(kRegRefUnit, 22), "REF_UNIT 22 refused");
  check(!bench.write(kRegRefUnit, 0xE5), "REF_UNIT bits above 4 ignored");
  check(bench.read(kRegRefUnit) == 5, "REF_UNIT field");
  check(bench.write(kRegErrWindow, 25), "ERR_WINDOW 25 refused");
  check(!bench.write(kRegErrWindow, 24) && bench.read(kRegErrWindow) == 24, "ERR_WINDOW 24 accepted");
  check(!bench.write(kRegCommitIntvl, 0x12345) && bench.read(kRegCommitIntvl) == 0x2345, "COMMIT_INTVL 16 bits");

  // Soft datapath reset
  check(!bench.write(kRegCtrl, kCtrlDpReset), "DP_RESET write");
  check(bench.read(kRegStatus) == kStatusDpReset, "STATUS in the soft reset");
  check(bench.write(kRegCmd, kCmdPrbsClear), "PRBS_CLEAR refused in the soft reset");
  check(!bench.write(kRegCmd, 0), "CMD 0 accepted in the soft reset");
  check(bench.write(kRegShadowRef0, 1), "shadow write refused in the soft reset");
  check(!bench.write(kRegPrbsCtrl, 1) && bench.read(kRegPrbsCtrl) == 1, "other writes in the soft reset");
  check(bench.read(kRegShadowRef0) == static_cast<uint32_t>(5 * -6), "shadow reads the grid of REF_UNIT in reset");
  check(!bench.write(kRegCtrl, 0), "DP_RESET release");
  bench.idle(3);

  // Idle with RUN at 0: shadow writes and commits accepted
  check(!bench.write(kRegAdapt, 0xBB2), "RUN cleared");
  bench.idle(20);
  check(bench.read(kRegStatus) == 0, "STATUS idle");
  check(!bench.write(kRegShadowRef0 + 8, 0xFFFFFF85), "shadow write accepted when idle");
  check(bench.read(kRegShadowRef0 + 8) == 0xFFFFFF85, "shadow write reads back sign-extended");
  check(bench.model.accumulators()[2] == -123 * 4096, "shadow write loads the accumulator");
  check(!bench.write(kRegCmd, kCmdCommit), "COMMIT accepted when idle");
  check(bench.write(kRegShadowRef0, 1), "shadow write refused while PENDING");
  check(bench.write(kRegCmd, kCmdCommit), "COMMIT refused while PENDING");
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void test_rst_sync() {
  Bench bench(8, 4, 8);
  bench.pins.rst_n = false;
  bench.step();
  bench.pins.rst_n = true;
  check(!bench.step().pready, "pready 0 in the cycle rst_n rises");
  check(!bench.step().pready, "pready 0 one cycle later");
  check(bench.step().pready, "pready 1 after the second edge");

  // Transfer waiting in the reset
  bench.pins.rst_n = false;
  bench.step();
  bench.pins.rst_n = true;
  uint64_t access_cycle = 0;
  const uint64_t rise = bench.model.cycle();
  uint32_t data = 0;
  bench.access(false, kRegAdapt, data, &access_cycle);
  check(access_cycle == rise + 2 && data == 0x471, "waiting transfer completes after the release",
        text(access_cycle - rise));

  // A word on the port in the first cycle after the release is accepted
  bench.pins.rst_n = false;
  bench.step();
  bench.pins.rst_n = true;
  bench.step();
  bench.step();
  bench.outputs.clear();
  bench.sent.clear();
  bench.queue.emplace_back(8, 0);
  bench.idle(20);
  check(bench.outputs.size() == 1 && bench.outputs[0].cycle == bench.sent[0] + bench.model.latency(),
        "first word after release",
        text(bench.outputs.size()));
}

void test_soft_reset(std::mt19937& rng) {
  Bench bench(32, 32, 8);
  bench.reset();
  const int latency = bench.model.latency();
  check(latency == 10, "latency at BLOCK 32");

  bench.write(kRegRefUnit, 8);
  check(bench.read(kRegShadowRef0) == static_cast<uint32_t>(-96), "REF_UNIT waits for the next reset");

  // Words around the reset write
  std::vector<int8_t> word(32);
  for (auto& v : word) v = static_cast<int8_t>(std::uniform_int_distribution<int>(-96, 96)(rng));
  for (int w = 0; w < 30; ++w) bench.queue.push_back(word);
  bench.idle(15);
  uint32_t data = kCtrlDpReset;
  uint64_t c = 0;
  bench.access(true, kRegCtrl, data, &c);
  bench.stream = false;
  bench.idle(latency + 2);
  bool outputs_ok = true;
  for (const auto& out : bench.outputs) outputs_ok = outputs_ok && out.cycle <= c;
  size_t last = 0;
  for (size_t w = 0; w < bench.sent.size(); ++w)
    if (bench.sent[w] + latency <= c) ++last;
  check(outputs_ok && !bench.outputs.empty() && bench.outputs.size() == last && bench.outputs.back().cycle == c,
        "words whose output falls in the reset are discarded");

  check(bench.read_at(c + 3, kRegStatus) == kStatusDpReset, "STATUS.DP_RESET in the reset");
  check(bench.read_at(c + 5, kRegShadowRef0) == static_cast<uint32_t>(-48), "grid of 8 loaded in the reset");
  check(bench.model.active_set() == grid_set(8), "active set holds the grid in the reset");

  // REF_UNIT written in the reset, seen from the load of the next cycle
  uint64_t d = 0;
  data = 4;
  bench.access(true, kRegRefUnit, data, &d);
  check(bench.model.peek(kRegShadowRef0) == static_cast<uint32_t>(-48), "grid of the unit held in the write cycle");
  bench.step();
  check(bench.model.peek(kRegShadowRef0) == static_cast<uint32_t>(-24), "grid of the new unit one cycle later");

  data = 0;
  uint64_t r = 0;
  bench.access(true, kRegCtrl, data, &r);
  check(bench.model.dp_reset() && bench.model.cycle() == r + 1, "reset held after the release write");
  bench.step();
  check(bench.model.dp_reset(), "reset held in cycle c + 2");
  bench.step();
  check(!bench.model.dp_reset() && bench.model.cycle() == r + 3, "out of reset from c + 3");
  check(bench.model.active_set() == grid_set(4), "active set leaves reset with the grid of 4");
  check(bench.model.peek(kRegStatus) == kStatusBusy, "BUSY from RUN after the release");

  bench.outputs.clear();
  bench.sent.clear();
  bench.stream = true;
  bench.queue.clear();
  bench.queue.push_back(word);
  bench.idle(latency + 2);
  check(bench.outputs.size() == 1 && bench.sent[0] == r + 3 && bench.outputs[0].cycle == r + 3 + latency,
        "first word after the soft release");
}

// ----------------------------------------------------------------------------
// Commits
// ----------------------------------------------------------------------------
void test_soft_commit() {
  Bench bench(8, 4, 8);
  bench.reset();
  bench.stream = false;
  uint64_t c0 = 0;
  uint32_t data = 0x470;
  bench.access(true, kRegAdapt, data, &c0);
  check(bench.read_at(c0 + 16, kRegStatus) == kStatusBusy, "BUSY 16 cycles after RUN falls");
  check(bench.read_at(c0 + 17, kRegStatus) == 0, "BUSY 0 after the drain");

  bench.write(kRegShadowRef0, 16);
  check(bench.read(kRegActiveRef0) == static_cast<uint32_t>(-96), "active set unchanged by a shadow write");
  uint64_t c = 0;
  data = kCmdCommit;
  bench.access(true, kRegCmd, data, &c);
  check(bench.model.pending(), "PENDING from c + 1");
  check(bench.read_at(c + 3, kRegStatus) == kStatusPending, "STATUS.PENDING while no word arrives");

  // The word in cycle a takes the shadow set
  bench.stream = true;
  bench.queue.emplace_back(8, 16);
  const uint64_t a = bench.model.cycle();
  check(bench.model.peek(kRegActiveRef0) == static_cast<uint32_t>(-96), "old set in cycle a");
  bench.step();
  check(bench.sent.size() == 1 && bench.sent[0] == a, "word accepted in a");
  check(bench.model.active_set().ref[0] == 16 && !bench.model.pending(), "new set and PENDING 0 from a + 1");
  check(bench.model.peek(kRegStatus) == (1u << kStatusTagLsb), "TAG 1 from a + 1");
  check(bench.model.peek(kRegCommitCount) == 1, "COMMIT_COUNT 1 from a + 1");

  // Commit written in the same cycle as a word: the word keeps the old set
  bench.write(kRegShadowRef0 + 4, 40);
  bench.queue.emplace_back(8, 0);
  bench.queue.emplace_back(8, 0);
  bench.stream = false;
  bench.pins.psel = true;
  bench.pins.pwrite = true;
  bench.pins.paddr = kRegCmd;
  bench.pins.pwdata = kCmdCommit;
  bench.step();
  bench.pins.penable = true;
  bench.stream = true;
  bench.step();
  bench.pins.psel = false;
  bench.pins.penable = false;
  check(bench.model.active_set().ref[1] == -64 && bench.model.pending(), "word in the access cycle keeps the old set");
  bench.step();
  check(bench.model.active_set().ref[1] == 40 && !bench.model.pending(), "next word takes the commit");
  check(bench.model.tag() == 2 && bench.model.commit_count() == 2, "second commit counted");
}

// Acquisition with COMMIT_INTVL 1: every update requests a commit at t + L + 3
void test_adapt_commit_timing() {
  Bench bench(8, 4, 8);
  bench.reset();
  bench.write(kRegCommitIntvl, 1);
  const int latency = bench.model.latency();

  std::vector<int8_t> word(8, 50);
  bench.queue.push_back(word);
  bench.step();
  const uint64_t t = bench.sent[0];
  bench.idle_until(t + latency + 2);
  check(bench.model.update_count() == 0, "no update before t + L + 3");
  bench.step();
  check(bench.model.update_count() == 1, "UPDATE_COUNT from t + L + 3");
  check(!bench.model.pending(), "request made in t + L + 3 is not yet pending");
  bench.step();
  check(bench.model.pending(), "adaptation commit pending from t + L + 4");

  // hold cancels it
  bench.pins.hold = true;
  bench.step();
  bench.pins.hold = false;
  check(!bench.model.pending(), "hold cancels the pending adaptation commit");

  // hold in the request cycle drops it, and the word under hold is no update
  bench.queue.push_back(word);
  bench.step();
  const uint64_t t2 = bench.sent[1];
  bench.idle_until(t2 + latency + 3);
  bench.pins.hold = true;
  bench.step();
  bench.pins.hold = false;
  bench.step();
  check(!bench.model.pending() && bench.model.interval_count() == 0, "request under hold dropped");
  check(bench.model.commit_count() == 0 && bench.model.tag() == 0, "no commit applied");

  // Consecutive update words: requests from t + L + 3 on, each applied by the next word
  const size_t before = bench.sent.size();
  for (int w = 0; w < 20; ++w) bench.queue.push_back(word);
  bench.step();
  const uint64_t t3 = bench.sent[before];
  bench.idle_until(t3 + latency + 4);
  check(bench.model.pending() && bench.model.commit_count() == 0, "first request pending from t + L + 4");
  bench.step();
  check(bench.model.commit_count() == 1 && bench.model.pending(), "applied and requested again in t + L + 4");
  bench.idle(30);
  check(bench.model.commit_count() == static_cast<uint32_t>(20 - latency - 4), "one commit per word after t + L + 4",
        text(bench.model.commit_count()));
  check(bench.model.pending() && bench.model.tag() == static_cast<int>((20 - latency - 4) % 4),
        "later requests merged");
}

// A commit applied in the cycle of an accumulator add takes the shadow set held before the add
void test_commit_during_add() {
  Bench bench(8, 4, 8);
  bench.reset();
  bench.write(kRegCommitIntvl, 1);
  bench.write(kRegAdapt, 0xB1);
  for (int w = 0; w < 40; ++w) bench.queue.emplace_back(8, static_cast<int8_t>(w % 2 ? 100 : -100));
  int applied = 0, moving = 0, wrong = 0;
  while (!bench.queue.empty()) {
    const RefSet held = bench.model.shadow_set();
    const uint32_t commits = bench.model.commit_count();
    bench.step();
    if (bench.model.commit_count() != commits) {
      ++applied;
      if (bench.model.shadow_set() != held) ++moving;
      if (bench.model.active_set() != held) ++wrong;
    }
  }
  check(applied > 20 && moving > 10, "commits met accumulator adds", text(applied) + " " + text(moving));
  check(wrong == 0, "commit applies the shadow set held in its cycle", text(wrong));
}

// Tracking: every 64th word allowed to adapt is an update
void test_tracking() {
  Bench bench(32, 32, 8);
  bench.reset();
  bench.write(kRegAdapt, kAdaptReset | kAdaptTrack);
  std::vector<int8_t> word(32, 10);
  for (int w = 0; w < 130; ++w) bench.queue.push_back(word);
  bench.pins.hold = false;
  bench.idle(70);
  bench.drain();
  check(bench.model.update_count() == 2, "two of 130 tracking words update", text(bench.model.update_count()));
  check(bench.model.track_count() == 130 % 64, "tracking count modulo 64", text(bench.model.track_count()));
  check(bench.model.rotation() == 2, "rotation advances per update word");
}

// ----------------------------------------------------------------------------
// Accumulators and error power
// ----------------------------------------------------------------------------
// Gradients from the sent levels and sample offsets, lanes R + 4j of words 1 and 2
void test_gradient(std::mt19937& rng) {
  Bench bench(32, 32, 8);
  bench.reset();
  std::vector<int> levels(32 * 3);
  for (auto& l : levels) l = std::uniform_int_distribution<int>(0, 3)(rng);
  std::vector<int8_t> samples = ideal_samples(levels, 16);
  std::vector<int> offset(samples.size());
  for (size_t n = 0; n < samples.size(); ++n) {
    offset[n] = std::uniform_int_distribution<int>(-3, 3)(rng);
    samples[n] = static_cast<int8_t>(samples[n] + offset[n]);
  }
  queue_stream(bench, samples);
  bench.pins.hold = true;
  bench.step();
  bench.pins.hold = false;
  bench.drain();

  std::array<int, 16> gradient{};
  for (int w = 1; w <= 2; ++w)
    for (int j = 0; j < 8; ++j) {
      const int n = 32 * w + (w - 1) + 4 * j - 16;
      const int entry = 4 * levels[n - 1] + levels[n];
      gradient[entry] += offset[n] > 0 ? 1 : (offset[n] < 0 ? -1 : 0);
    }
  bool ok = true;
  for (int i = 0; i < 16; ++i)
    ok = ok && bench.model.accumulators()[i] == grid_set(16).ref[i] * 4096 + gradient[i] * 128;
  check(ok, "accumulators after two update words on rotations 0 and 1");
  check(bench.model.update_count() == 2 && bench.model.rotation() == 2 && bench.model.interval_count() == 2,
        "two updates counted");
}

void test_saturation() {
  Bench bench(8, 4, 8);
  bench.reset();
  bench.write(kRegAdapt, 0xB0);
  bench.idle(20);
  bench.write(kRegShadowRef0, static_cast<uint32_t>(-127));
  bench.write(kRegCmd, kCmdCommit);
  std::vector<int8_t> word(8, -128);
  for (int w = 0; w < 3; ++w) bench.queue.push_back(word);
  bench.drain();
  check(bench.model.active_set().ref[0] == -127, "committed -127");

  // One update word with eight (0, 0) lanes of error -1
  bench.write(kRegAdapt, 0xB1);
  bench.queue.push_back(word);
  bench.step();
  bench.write(kRegAdapt, 0xB0);
  bench.drain();
  check(bench.model.update_count() == 1, "one update");
  check(bench.model.accumulators()[0] == -(1 << 19), "accumulator saturates at -2^19",
        text(bench.model.accumulators()[0]));
  check(bench.model.peek(kRegShadowRef0) == static_cast<uint32_t>(-128), "shadow reads -128");
  bool others = true;
  for (int i = 1; i < 16; ++i) others = others && bench.model.accumulators()[i] == grid_set(16).ref[i] * 4096;
  check(others, "other accumulators unchanged");
}

void test_error_power() {
  Bench bench(32, 32, 8);
  bench.reset();
  bench.write(kRegAdapt, 0x470);
  bench.write(kRegErrWindow, 2);
  bench.write(kRegCtrl, kCtrlDpReset);
  bench.write(kRegCtrl, 0);
  bench.idle(3);
  const int latency = bench.model.latency();

  // -128 everywhere: lanes 0, 4, 8, 12 of word 0 see y = 0 against -96, the rest -128 against -96
  std::vector<int8_t> word(32, -128);
  for (int w = 0; w < 8; ++w) bench.queue.push_back(word);
  bench.step();
  const uint64_t t0 = bench.sent[0];
  const uint64_t t3 = t0 + 3;
  bench.idle_until(t3 + latency + 2);
  check(bench.model.err_windows() == 0 && bench.model.err_power_words() == 3, "three words added by t + L + 2");
  check(bench.read_at(t3 + latency + 3, kRegErrWindows) == 0, "ERR_WINDOWS read in t + L + 3");
  check(bench.model.err_windows() == 1 && bench.model.peek(kRegErrWindows) == 1, "window ended, read in t + L + 4");
  const uint32_t lo = bench.read_at(t3 + latency + 5, kRegErrPowerLo);
  check(lo == 4 * 9216 + 4 * 1024 + 3 * 8 * 1024, "first window sum", text(lo));
  check(bench.model.err_windows() == 1, "one window");
  bench.drain();
  check(bench.read(kRegErrPowerLo) == 4 * 8 * 1024 && bench.read(kRegErrPowerHi) == 0, "second window sum");
  check(bench.read(kRegErrWindows) == 2, "two windows");

  // Window lowered below the running count ends at the next added word
  bench.write(kRegErrWindow, 3);
  bench.queue.push_back(word);
  bench.queue.push_back(word);
  bench.queue.push_back(word);
  bench.drain();
  bench.write(kRegErrWindow, 1);
  bench.queue.push_back(word);
  bench.drain();
  check(bench.read(kRegErrWindows) == 3 && bench.read(kRegErrPowerLo) == 4 * 8 * 1024,
        "lowered window ends with the next word");
}

// Every reference 0: every lane ties and its error is the sample itself
void test_error_power_hi() {
  Bench bench(8, 4, 8);
  bench.reset();
  bench.write(kRegAdapt, 0x470);
  bench.idle(20);
  for (int i = 0; i < 16; ++i) bench.write(kRegShadowRef0 + 4 * i, 0);
  bench.write(kRegCmd, kCmdCommit);
  bench.write(kRegErrWindow, 16);
  std::vector<int8_t> word(8, 127);
  const long words = 1L << 16;
  for (long w = 0; w < words; ++w) bench.queue.push_back(word);
  bench.drain();
  const uint64_t sum = bench.model.err_power_snapshot();
  const uint64_t expect = (8ull * words - 2) * 127 * 127;
  check(bench.model.err_windows() == 1 && sum == expect, "2^16-word window of 127^2 per lane",
        text(static_cast<long long>(sum)));
  check(bench.read(kRegErrPowerHi) == 0, "HI copy 0 before a LO read");
  const uint32_t lo = bench.read(kRegErrPowerLo);
  check(lo == static_cast<uint32_t>(expect) && bench.read(kRegErrPowerHi) == static_cast<uint32_t>(expect >> 32) &&
            (expect >> 32) != 0,
        "LO read copies HI");
  bench.write(kRegCtrl, kCtrlDpReset);
  bench.write(kRegCtrl, 0);
  bench.idle(3);
  check(bench.read(kRegErrPowerHi) == 0, "HI copy cleared by the soft reset");
}

// ----------------------------------------------------------------------------
// Output map and PRBS31 checker
// ----------------------------------------------------------------------------
void test_precode_switch(std::mt19937& rng) {
  Bench bench(32, 32, 8);
  bench.reset();
  std::vector<int> levels(32 * 40);
  for (auto& l : levels) l = std::uniform_int_distribution<int>(0, 3)(rng);
  queue_stream(bench, ideal_samples(levels, 16));
  bench.idle(15);
  uint64_t c = 0;
  uint32_t data = kCtrlPrecode;
  bench.access(true, kRegCtrl, data, &c);
  bench.drain();

  bool ok = true;
  for (size_t w = 1; w < bench.outputs.size(); ++w) {
    const bool precode = bench.outputs[w].cycle >= c + 2;
    for (int n = 0; n < 32; ++n) {
      const long index = static_cast<long>(w) * 32 + n - 16;
      const int level = precode ? (levels[index] + levels[index - 1]) & 3 : levels[index];
      if (bench.outputs[w].symbols[n] != gray_symbol(level)) ok = false;
    }
  }
  check(ok, "PRECODE applies from the output word in c + 2, raw a(n-1) across the switch");
}

std::vector<int> prbs31_levels(size_t symbols, uint32_t seed) {
  std::vector<int> bits(31);
  for (int i = 0; i < 31; ++i) bits[i] = (seed >> i) & 1;
  while (bits.size() < 2 * symbols) bits.push_back(bits[bits.size() - 28] ^ bits[bits.size() - 31]);
  std::vector<int> levels(symbols);
  for (size_t n = 0; n < symbols; ++n) levels[n] = level_of_symbol(bits[2 * n] << 1 | bits[2 * n + 1]);
  return levels;
}

uint32_t prbs_errors_of(const std::vector<uint8_t>& symbols, std::vector<int>& history) {
  uint32_t errors = 0;
  for (uint8_t symbol : symbols) {
    for (int bit = 1; bit >= 0; --bit) {
      const int b = (symbol >> bit) & 1;
      const size_t m = history.size();
      errors += b ^ history[m - 28] ^ history[m - 31];
      history.push_back(b);
    }
  }
  return errors;
}

void test_prbs() {
  Bench bench(32, 32, 8);
  bench.reset();
  bench.write(kRegAdapt, 0x470);
  bench.write(kRegPrbsCtrl, 1);
  const int words = 16;
  std::vector<int> levels = prbs31_levels(32 * words, 0x5A5A1234);
  levels[32 * 10 + 7] = (levels[32 * 10 + 7] + 1) & 3;
  std::vector<int8_t> samples = ideal_samples(levels, 16);
  queue_stream(bench, samples);

  std::vector<int> history(31, 0);
  std::vector<uint32_t> errors;
  std::vector<uint64_t> cycles;
  std::vector<bool> lock_seen;
  while (!bench.queue.empty() || bench.model.cycle() < bench.sent.back() + 20) {
    const size_t before = bench.outputs.size();
    bench.step();
    if (bench.outputs.size() > before) {
      errors.push_back(prbs_errors_of(bench.outputs.back().symbols, history));
      cycles.push_back(bench.outputs.back().cycle);
    }
  }
  check(errors.size() == static_cast<size_t>(words), "PRBS words out");

  // Expected lock and count from the word errors
  int run = 0;
  bool lock = false;
  uint64_t count = 0;
  int lock_word = -1;
  for (size_t w = 0; w < errors.size(); ++w) {
    if (lock) count += errors[w];
    if (errors[w] == 0) {
      if (++run >= 4 && !lock) {
        lock = true;
        lock_word = static_cast<int>(w);
      }
    } else {
      run = 0;
      if (errors[w] >= 16) lock = false;
    }
  }
  check(errors[0] > 0 && lock_word > 0, "checker locks after the start-up words", text(lock_word));
  const int changed = levels[32 * 10 + 7];
  const int bit_errors = __builtin_popcount(gray_symbol(changed) ^ gray_symbol((changed + 3) & 3));
  check(count == 3u * bit_errors, "line error counted three times per bit", text(static_cast<long long>(count)));
  check(bench.model.prbs_lock() == lock, "lock state");
  check(bench.read(kRegPrbsErrLo) == count && bench.read(kRegPrbsErrHi) == 0, "PRBS_ERR count",
        text(static_cast<long long>(count)));
  check(bench.read(kRegPrbsStatus) == 1, "PRBS_STATUS.LOCK");

  // Lock timing in a replay
  Bench replay(32, 32, 8);
  replay.reset();
  replay.write(kRegAdapt, 0x470);
  replay.write(kRegPrbsCtrl, 1);
  queue_stream(replay, samples);
  const uint64_t start = replay.model.cycle();
  const uint64_t lock_cycle = cycles[lock_word] - start + replay.model.cycle() + 4;
  replay.idle_until(lock_cycle - 1);
  check(!replay.model.prbs_lock(), "LOCK 0 in u + 3");
  replay.step();
  check(replay.model.prbs_lock(), "LOCK 1 in u + 4");

  // EN low restarts the lock
  replay.write(kRegPrbsCtrl, 0);
  check(replay.read(kRegPrbsStatus) == 0 && !replay.model.prbs_lock(), "LOCK 0 while EN is 0");

  // PRBS_CLEAR
  check(!bench.write(kRegCmd, kCmdPrbsClear) && bench.read(kRegPrbsErrLo) == 0, "PRBS_CLEAR");

  // EN falling while the erroneous words are in the checker: a word whose
  // result lands in a cycle with EN at 0 is not counted
  size_t first_error = 0;
  while (first_error < errors.size() && (errors[first_error] == 0 || static_cast<int>(first_error) <= lock_word))
    ++first_error;
  check(first_error < errors.size(), "erroneous word after lock");
  for (int offset = 1; offset <= 5 && first_error < errors.size(); ++offset) {
    Bench cut(32, 32, 8);
    cut.reset();
    cut.write(kRegAdapt, 0x470);
    cut.write(kRegPrbsCtrl, 1);
    queue_stream(cut, samples);
    const uint64_t u = cycles[first_error] - start + cut.model.cycle();
    cut.write_at(u + offset, kRegPrbsCtrl, 0);
    cut.drain();
    uint64_t expect = 0;
    for (size_t w = first_error; w < errors.size(); ++w)
      if (cycles[w] - start + 3 < cycles[first_error] - start + offset + 1) expect += errors[w];
    check(cut.model.prbs_errors() == expect, "words landing after EN falls are not counted",
          "offset " + text(offset) + " count " + text(static_cast<long long>(cut.model.prbs_errors())) + " expected " +
              text(static_cast<long long>(expect)));
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main() {
  std::mt19937 rng(7);
  test_metrics();
  test_min_plus();
  test_half_block_paths(rng);
  test_window_search(rng);
  test_stream_windows(rng);
  test_tie_example();
  test_all_equal(8, 4, 8);
  test_all_equal(32, 32, 8);
  test_all_equal(320, 32, 10);
  for (bool precode : {false, true})
    for (bool gaps : {false, true}) {
      test_noiseless(32, 32, 8, precode, gaps, rng);
      test_noiseless(320, 32, 10, precode, gaps, rng);
      test_noiseless(64, 16, 4, precode, gaps, rng);
    }
  test_reset_values();
  test_pslverr();
  test_rst_sync();
  test_soft_reset(rng);
  test_soft_commit();
  test_adapt_commit_timing();
  test_commit_during_add();
  test_tracking();
  test_gradient(rng);
  test_saturation();
  test_error_power();
  test_error_power_hi();
  test_precode_switch(rng);
  test_prbs();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
