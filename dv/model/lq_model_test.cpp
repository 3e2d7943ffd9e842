// ============================================================================
// lq_model_test.cpp : self-checks of the reference model
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "lq_model.h"

using namespace lq;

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

// Drives the cycle model like the harness does
struct Driver {
  LqModel model;
  LqModel::Out out;
  std::vector<int> samples;
  bool valid = false;
  bool rst_n = true;

  Driver(int lanes, bool dfe) : model(lanes, dfe), samples(lanes, 0) {}

  void step(bool psel = false, bool penable = false, bool pwrite = false, uint32_t addr = 0,
            uint32_t data = 0) {
    LqModel::In in;
    in.rst_n = rst_n;
    in.adc_valid = valid;
    in.samples = &samples;
    in.psel = psel;
    in.penable = penable;
    in.pwrite = pwrite;
    in.paddr = addr;
    in.pwdata = data;
    model.eval(in, out);
  }

  // Returns pslverr, or the read data through data
  bool access(bool write, uint32_t addr, uint32_t& data) {
    step(true, false, write, addr, data);
    for (;;) {
      step(true, true, write, addr, data);
      if (out.pready) break;
    }
    if (!write) data = out.prdata;
    return out.pslverr;
  }
  bool write(uint32_t addr, uint32_t data) { return access(true, addr, data); }
  uint32_t read(uint32_t addr) {
    uint32_t data = 0;
    access(false, addr, data);
    return data;
  }

  void reset() {
    rst_n = false;
    step();
    step();
    rst_n = true;
    read(kRegId);
  }
};

// Flat serial equalizer over a trimmed stream
std::vector<int> serial_levels(const std::vector<int>& x, const LqCoefSet& set, int main_pos,
                               bool dfe, size_t count) {
  std::vector<int> levels;
  int previous = 0;
  for (long m = -main_pos; m < static_cast<long>(count) - main_pos; ++m) {
    long sum = 0;
    for (int i = 0; i < kTaps; ++i) {
      long k = m + main_pos - i;
      if (k >= 0 && k < static_cast<long>(x.size())) sum += set.coef[i] * x[k];
    }
    long z = (sum + 8) >> 4;
    z = z > 511 ? 511 : (z < -512 ? -512 : z);
    int level = 0;
    for (int j = 0; j < kThr; ++j)
      if (z >= set.thr[j] + (dfe ? set.h1 * kAmplitude[previous] : 0)) ++level;
    levels.push_back(level);
    previous = level;
  }
  return levels;
}

// ----------------------------------------------------------------------------
// Arithmetic
// ----------------------------------------------------------------------------
void test_arithmetic() {
  LqCoefSet set;
  int window[kTaps] = {};
  set.coef[kTaps - 1] = 1;
  window[0] = 8;
  check(LqDatapath::ffe_z(window, set) == 1, "round half up of +8/16");
  window[0] = -8;
  check(LqDatapath::ffe_z(window, set) == 0, "round half up of -8/16");
  window[0] = -9;
  check(LqDatapath::ffe_z(window, set) == -1, "round of -9/16");
  for (int i = 0; i < kTaps; ++i) {
    set.coef[i] = -256;
    window[i] = -64;
  }
  check(LqDatapath::ffe_z(window, set) == 511, "positive saturation");
  for (int i = 0; i < kTaps; ++i) window[i] = 63;
  check(LqDatapath::ffe_z(window, set) == -512, "negative saturation");
  set.gated[3] = true;
  check(LqDatapath::ffe_z(window, set) == -512, "gated tap keeps saturation");

  int thr[3] = {-10, 0, 10};
  check(LqDatapath::slice(-11, thr) == 0 && LqDatapath::slice(-10, thr) == 1 &&
            LqDatapath::slice(0, thr) == 2 && LqDatapath::slice(10, thr) == 3,
        "slicer boundaries");
}

// ----------------------------------------------------------------------------
// Datapath against the flat serial equalizer
// ----------------------------------------------------------------------------
void test_datapath(int lanes, bool dfe, uint32_t seed) {
  std::mt19937 rng(seed);
  auto uniform = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  LqDatapath datapath(lanes, dfe);
  int main_pos = uniform(1, 4);
  int init[3] = {-200, 0, 200};
  datapath.cold_start(main_pos, init);
  LqCoefSet set;
  for (int i = 0; i < kTaps; ++i) set.coef[i] = i == main_pos ? 128 : uniform(-30, 30);
  for (int j = 0; j < kThr; ++j) set.thr[j] = init[j] + uniform(-20, 20);
  set.h1 = dfe ? uniform(-60, 60) : 0;
  datapath.set_active(set);
  int trims[kSubAdc];
  for (int k = 0; k < kSubAdc; ++k) {
    trims[k] = uniform(-5, 5);
    datapath.set_trim(k, trims[k]);
  }

  std::vector<int> stream;
  std::vector<int> levels;
  std::vector<int> raw(lanes);
  for (int w = 0; w < 50; ++w) {
    for (int n = 0; n < lanes; ++n) raw[n] = uniform(-64, 63);
    LqWord word;
    datapath.process(raw, word);
    for (int n = 0; n < lanes; ++n) {
      size_t k = stream.size();
      stream.push_back(sat7(raw[n] - trims[k % kSubAdc]));
    }
    levels.insert(levels.end(), word.levels.begin(), word.levels.end());
  }
  std::vector<int> expected = serial_levels(stream, set, main_pos, dfe, levels.size());
  int wrong = 0;
  for (size_t m = 0; m < levels.size(); ++m)
    if (levels[m] != expected[m]) ++wrong;
  check(wrong == 0, "datapath " + std::string(dfe ? "dfe" : "ffe") + std::to_string(lanes),
        std::to_string(wrong) + " decisions differ");
}

// ----------------------------------------------------------------------------
// Cycle model timing
// ----------------------------------------------------------------------------
void test_timing(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  Driver d(20, dfe);
  d.rst_n = false;
  d.step();
  d.step();
  d.rst_n = true;
  uint64_t released = d.model.cycle();
  d.step();
  d.step();
  check(!d.out.pready, "pready low in release + 1" + tag);
  d.step();
  check(d.out.pready && d.model.cycle() - 1 == released + 2, "pready in release + 2" + tag);

  // Latency of one word
  d.valid = true;
  uint64_t sent = d.model.cycle();
  d.step();
  d.valid = false;
  uint64_t seen = 0;
  for (int i = 0; i < 20; ++i) {
    d.step();
    if (d.out.dec_valid) seen = d.model.cycle() - 1;
  }
  check(seen - sent == static_cast<uint64_t>(dfe ? kLatDfe : kLatFfe), "word latency" + tag);

  // Commit waits for a word, then pending clears two cycles after it
  d.write(kRegShadowC0, 7);
  d.write(kRegCmd, kCmdCommit);
  check(d.read(kRegStatus) & kStatusPending, "pending without word" + tag);
  check(d.write(kRegShadowC0, 9), "shadow refused while pending" + tag);
  d.valid = true;
  d.step();
  d.valid = false;
  d.step();
  check(d.read(kRegActiveC0) == 7 && d.read(kRegCommitCount) == 1, "commit applied" + tag);

  // Soft reset releases three cycles after the CTRL write
  d.write(kRegCtrl, 1);
  d.step();
  d.write(kRegCtrl, 0);
  uint64_t written = d.model.cycle() - 1;
  check(d.model.dp_reset_active(), "reset after CTRL write" + tag);
  d.step();
  check(d.model.dp_reset_active(), "reset in write + 1" + tag);
  d.step();
  check(d.model.dp_reset_active() && d.model.cycle() - 1 == written + 2, "reset in write + 2" + tag);
  d.step();
  check(!d.model.dp_reset_active(), "released in write + 3" + tag);
}

// ----------------------------------------------------------------------------
// Calibration converges on the injected offsets
// ----------------------------------------------------------------------------
void test_calibration(int lanes, int words, int shift, uint32_t seed) {
  Driver d(lanes, false);
  d.reset();
  std::mt19937 rng(seed);
  auto uniform = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  int offset[kSubAdc];
  for (int k = 0; k < kSubAdc; ++k) offset[k] = uniform(-12, 12);
  d.write(kRegCalWords, words);
  d.write(kRegCalShift, shift);
  d.write(kRegCmd, kCmdCalStart);
  uint64_t index = 0;
  while (d.model.cal_busy()) {
    d.valid = true;
    for (int n = 0; n < lanes; ++n) d.samples[n] = sat7(uniform(-8, 8) + offset[(index + n) % kSubAdc]);
    index += lanes;
    d.step();
  }
  int worst = 0;
  for (int k = 0; k < kSubAdc; ++k)
    worst = std::max(worst, std::abs(d.model.datapath().trim(k) - offset[k]));
  check(worst <= 1, "calibration " + std::to_string(lanes) + " lanes seed " + std::to_string(seed),
        "worst error " + std::to_string(worst));
}

}  // namespace

int main() {
  test_arithmetic();
  for (bool dfe : {false, true})
    for (int lanes : {20, 30, 160}) test_datapath(lanes, dfe, 11 + lanes);
  test_timing(false);
  test_timing(true);
  for (uint32_t seed = 1; seed <= 20; ++seed) {
    test_calibration(20, 6000, 7, seed);
    test_calibration(160, 1000, 7, seed);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
