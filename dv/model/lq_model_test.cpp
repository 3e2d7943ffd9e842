// ============================================================================
// lq_model_test.cpp : self-checks of the reference model
// ============================================================================
#include <algorithm>
#include <climits>
#include <cmath>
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

  // Accesses whose access cycle is the given cycle
  void idle_until(uint64_t cycle) {
    while (model.cycle() < cycle) step();
  }
  bool access_at(uint64_t cycle, bool write, uint32_t addr, uint32_t& data) {
    idle_until(cycle - 1);
    return access(write, addr, data);
  }
  uint32_t read_at(uint64_t cycle, uint32_t addr) {
    uint32_t data = 0;
    access_at(cycle, false, addr, data);
    return data;
  }
  bool write_at(uint64_t cycle, uint32_t addr, uint32_t data) {
    return access_at(cycle, true, addr, data);
  }

  // One valid word in the next cycle, returning its port cycle
  uint64_t word(std::mt19937& rng) {
    for (int& x : samples) x = std::uniform_int_distribution<int>(-64, 63)(rng);
    valid = true;
    const uint64_t cycle = model.cycle();
    step();
    valid = false;
    return cycle;
  }

  // los low and kept low: one-word windows that never rise again
  void los_off(std::mt19937& rng) {
    write(kRegLosWindow, 1);
    write(kRegLosOff, 1);
    write(kRegLosOn, 0);
    word(rng);
    for (int i = 0; i < 8; ++i) step();
  }
};

// Flat serial equalizer over a trimmed stream, compared at the scale of h1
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
      if (kH1Scale * z >= kH1Scale * set.thr[j] + (dfe ? set.h1 * kAmplitude[previous] : 0)) ++level;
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
  set.h1 = dfe ? uniform(-60 * kH1Scale, 60 * kH1Scale) : 0;
  datapath.set_active(set);
  int trims[kSubAdc];
  for (int k = 0; k < kSubAdc; ++k) {
    trims[k] = uniform(-5, 5);
    datapath.set_trim(k, trims[k]);
  }

  std::vector<int> stream;
  std::vector<int> levels;
  std::vector<int> raw(lanes);
  int yhat_wrong = 0;
  for (int w = 0; w < 50; ++w) {
    for (int n = 0; n < lanes; ++n) raw[n] = uniform(-64, 63);
    LqWord word;
    datapath.process(raw, word);

    // y_hat = floor(z - h1 x A[previous])
    for (int n = 0; n < lanes; ++n) {
      const int previous = n == 0 ? word.carry_in : word.levels[n - 1];
      const double exact = word.z[n] - (dfe ? set.h1 * kAmplitude[previous] / double(kH1Scale) : 0.0);
      if (word.yhat[n] != static_cast<int>(std::floor(exact))) ++yhat_wrong;
    }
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
  check(yhat_wrong == 0, "y_hat " + std::string(dfe ? "dfe" : "ffe") + std::to_string(lanes),
        std::to_string(yhat_wrong) + " corrected samples differ");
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
// Coefficient reads in and right after the datapath reset
// ----------------------------------------------------------------------------
void test_reset_reads(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  std::mt19937 rng(dfe ? 23 : 19);
  Driver d(20, dfe);
  d.reset();

  // Reads a register, in the given access cycle unless it is 0
  auto expect_read = [&](uint64_t cycle, uint32_t addr, int value, const std::string& name) {
    const uint32_t data = cycle ? d.read_at(cycle, addr) : d.read(addr);
    const bool in_cycle = cycle == 0 || d.model.cycle() - 1 == cycle;
    char detail[96];
    std::snprintf(detail, sizeof detail, "0x%03X reads 0x%X mask 0x%X in cycle %llu", addr, data,
                  d.out.prdata_mask, static_cast<unsigned long long>(d.model.cycle() - 1));
    check(data == static_cast<uint32_t>(value) && d.out.prdata_mask == 0xFFFFFFFFu &&
              !d.out.pslverr && in_cycle,
          name + tag, detail);
  };
  auto pulse = [&]() {
    d.write(kRegCtrl, 1);
    d.write(kRegCtrl, 0);
    return d.model.cycle() - 1;
  };

  // Committed set away from the cold start
  d.write(kRegShadowC0 + 4, 40);
  d.write(kRegShadowT0, static_cast<uint32_t>(-150));
  if (dfe) d.write(kRegShadowH1, 5);
  d.write(kRegCmd, kCmdCommit);
  d.word(rng);
  d.idle_until(d.model.cycle() + 4);
  expect_read(0, kRegActiveC0 + 4, 40, "committed ACTIVE_C1");
  expect_read(0, kRegCommitCount, 1, "committed COMMIT_COUNT");
  check(d.read(kRegShadowGated) != 0 && d.read(kRegActiveGated) != 0,
        "committed set has gated taps" + tag);
  check((d.read(kRegShadowGated) >> 3) & 1, "software commit gates P + 1" + tag);

  // In the reset, from MAIN_POS and THRESH_INITj as held
  d.write(kRegMainPos, 3);
  d.write(kRegThreshInit0 + 4, 17);
  d.write(kRegCtrl, 1);
  const uint64_t set = d.model.cycle() - 1;
  expect_read(set + 2, kRegShadowC0 + 12, kUnity, "SHADOW_C3 in set + 2");
  expect_read(0, kRegShadowC0 + 8, 0, "SHADOW_C2 in the reset");
  expect_read(0, kRegShadowC0 + 4, 0, "SHADOW_C1 in the reset");
  expect_read(0, kRegShadowT0, -200, "SHADOW_T0 in the reset");
  expect_read(0, kRegShadowT0 + 4, 17, "SHADOW_T1 in the reset");
  expect_read(0, kRegShadowT0 + 8, 200, "SHADOW_T2 in the reset");
  expect_read(0, kRegShadowGated, 0, "SHADOW_GATED in the reset");
  expect_read(0, kRegActiveC0 + 4, 0, "ACTIVE_C1 in the reset");
  expect_read(0, kRegActiveC0 + 12, 0, "ACTIVE_C3 in the reset");
  expect_read(0, kRegActiveT0, 0, "ACTIVE_T0 in the reset");
  expect_read(0, kRegActiveT0 + 8, 0, "ACTIVE_T2 in the reset");
  expect_read(0, kRegActiveGated, 0, "ACTIVE_GATED in the reset");
  expect_read(0, kRegCommitCount, 0, "COMMIT_COUNT in the reset");
  if (dfe) {
    expect_read(0, kRegShadowH1, 0, "SHADOW_H1 in the reset");
    expect_read(0, kRegActiveH1, 0, "ACTIVE_H1 in the reset");
  }

  // Writes in the reset: MAIN_POS and THRESH_INITj act at once, SHADOW_* is refused
  check(!d.write(kRegMainPos, 4) && !d.write(kRegThreshInit0 + 8, static_cast<uint32_t>(-7)),
        "MAIN_POS and THRESH_INIT2 written in the reset" + tag);
  check(d.write(kRegShadowC0, 9), "SHADOW_C0 refused in the reset" + tag);
  expect_read(0, kRegShadowC0 + 16, kUnity, "SHADOW_C4 after MAIN_POS 4");
  expect_read(0, kRegShadowC0 + 12, 0, "SHADOW_C3 after MAIN_POS 4");
  expect_read(0, kRegShadowC0, 0, "SHADOW_C0 after a refused write");
  expect_read(0, kRegShadowT0 + 8, -7, "SHADOW_T2 after THRESH_INIT2 -7");
  d.write(kRegCtrl, 0);

  // First cycle after the release, one read per pulse
  struct FirstRead {
    uint32_t addr;
    int value;
    const char* name;
  };
  std::vector<FirstRead> first = {
      {kRegActiveC0 + 16, 0, "ACTIVE_C4"},     {kRegActiveC0 + 4, 0, "ACTIVE_C1"},
      {kRegActiveT0, 0, "ACTIVE_T0"},          {kRegActiveT0 + 8, 0, "ACTIVE_T2"},
      {kRegActiveGated, 0, "ACTIVE_GATED"},    {kRegCommitCount, 0, "COMMIT_COUNT"},
      {kRegShadowC0 + 16, kUnity, "SHADOW_C4"}, {kRegShadowC0 + 4, 0, "SHADOW_C1"},
      {kRegShadowT0, -200, "SHADOW_T0"},       {kRegShadowT0 + 8, -7, "SHADOW_T2"},
      {kRegShadowGated, 0, "SHADOW_GATED"}};
  if (dfe) {
    first.push_back({kRegActiveH1, 0, "ACTIVE_H1"});
    first.push_back({kRegShadowH1, 0, "SHADOW_H1"});
  }
  for (const FirstRead& read : first) {
    const uint64_t c0 = pulse();
    expect_read(c0 + 3, read.addr, read.value, std::string(read.name) + " in c0 + 3");
  }

  // Second cycle after the release
  uint64_t c0 = pulse();
  expect_read(c0 + 4, kRegActiveC0 + 16, kUnity, "ACTIVE_C4 in c0 + 4");
  c0 = pulse();
  expect_read(c0 + 4, kRegActiveT0 + 8, -7, "ACTIVE_T2 in c0 + 4");
  c0 = pulse();
  expect_read(c0 + 4, kRegShadowC0 + 16, kUnity, "SHADOW_C4 in c0 + 4");

  // Writes in the first cycle: SHADOW_C0 is taken, MAIN_POS waits for the next cold start
  c0 = pulse();
  check(!d.write_at(c0 + 3, kRegShadowC0, 9), "SHADOW_C0 written in c0 + 3" + tag);
  expect_read(0, kRegShadowC0, 9, "SHADOW_C0 after the write in c0 + 3");
  expect_read(0, kRegActiveC0, 0, "ACTIVE_C0 after the write in c0 + 3");
  c0 = pulse();
  check(!d.write_at(c0 + 3, kRegMainPos, 1), "MAIN_POS written in c0 + 3" + tag);
  expect_read(0, kRegShadowC0 + 16, kUnity, "SHADOW_C4 held after MAIN_POS 1");
  expect_read(0, kRegActiveC0 + 16, kUnity, "ACTIVE_C4 held after MAIN_POS 1");
  expect_read(0, kRegShadowC0 + 4, 0, "SHADOW_C1 before the next cold start");
  d.write(kRegCtrl, 1);
  expect_read(0, kRegShadowC0 + 4, kUnity, "SHADOW_C1 in the next reset");
  expect_read(0, kRegShadowC0 + 16, 0, "SHADOW_C4 in the next reset");
  d.write(kRegCtrl, 0);

  // Pin reset: the waiting read lands in the first cycle, with register reset values
  struct PinRead {
    uint32_t addr;
    int value;
    const char* name;
  };
  const PinRead pin[] = {{kRegActiveC0 + 8, 0, "ACTIVE_C2"},
                         {kRegActiveT0 + 8, 0, "ACTIVE_T2"},
                         {kRegCommitCount, 0, "COMMIT_COUNT"},
                         {kRegShadowC0 + 8, kUnity, "SHADOW_C2"},
                         {kRegShadowC0 + 4, 0, "SHADOW_C1"},
                         {kRegShadowT0 + 8, 200, "SHADOW_T2"}};
  for (const PinRead& read : pin) {
    d.idle_until(d.model.cycle() + 10);
    const uint64_t asserted = d.model.cycle();
    d.rst_n = false;
    d.step();
    d.rst_n = true;
    expect_read(0, read.addr, read.value, std::string(read.name) + " after rst_n");
    check(d.model.cycle() - 1 == asserted + 3, std::string(read.name) + " read in release" + tag);
  }
  expect_read(0, kRegActiveC0 + 8, kUnity, "ACTIVE_C2 from the second cycle after rst_n");
}

// ----------------------------------------------------------------------------
// Calibration converges on the injected offsets
// ----------------------------------------------------------------------------
// Words and shift of 0 keep the reset values
void test_calibration(int lanes, int words, int shift, uint32_t seed) {
  Driver d(lanes, false);
  d.reset();
  std::mt19937 rng(seed);
  auto uniform = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  int offset[kSubAdc];
  for (int k = 0; k < kSubAdc; ++k) offset[k] = uniform(-12, 12);
  if (words) d.write(kRegCalWords, words);
  if (shift) d.write(kRegCalShift, shift);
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

// ----------------------------------------------------------------------------
// Calibration blocks, computed by hand
// ----------------------------------------------------------------------------
void test_calibration_arithmetic() {
  // Dead band of 3/4 LSB: edges at +-3 x 2^(S-2), and +-2^S and
  // +-(2^S - 1) outside it
  for (int shift : {2, 12, 14}) {
    const int64_t block = int64_t(1) << shift;
    const int64_t edge = 3 * block / 4;
    const std::string tag = " at CAL_SHIFT " + std::to_string(shift);
    check(LqModel::calibration_step(edge - 1, shift) == 0 &&
              LqModel::calibration_step(-(edge - 1), shift) == 0,
          "dead band keeps +-(3 x 2^(S-2) - 1)" + tag);
    check(LqModel::calibration_step(edge, shift) == 1 &&
              LqModel::calibration_step(-edge, shift) == -1,
          "dead band ends at +-3 x 2^(S-2)" + tag);
    check(LqModel::calibration_step(block - 1, shift) == 1 &&
              LqModel::calibration_step(-(block - 1), shift) == -1 &&
              LqModel::calibration_step(block, shift) == 1 &&
              LqModel::calibration_step(-block, shift) == -1,
          "+-2^S and +-(2^S - 1) correct by one" + tag);
  }
  check(LqModel::calibration_trim(0, 6143, 12) == 1 && LqModel::calibration_trim(0, 6144, 12) == 2,
        "block mean rounds half up");
  check(LqModel::calibration_trim(0, -6144, 12) == -1 &&
            LqModel::calibration_trim(0, -6145, 12) == -2,
        "block mean of negative halves");
  check(LqModel::calibration_trim(5, 4096 * 7 + 100, 12) == 12, "trim moves by the mean");
  check(LqModel::calibration_trim(0, -3, 0) == -3 && LqModel::calibration_trim(2, 0, 0) == 2 &&
            LqModel::calibration_trim(2, 1, 1) == 2 && LqModel::calibration_trim(2, 2, 1) == 3,
        "shifts 0 and 1");

  // Amplitude: floor((sum + 2^11) / 2^12)
  check(LqModel::amplitude(2047) == 0 && LqModel::amplitude(2048) == 1 &&
            LqModel::amplitude(6143) == 1 && LqModel::amplitude(6144) == 2,
        "amplitude rounds half up");
  check(LqModel::amplitude(uint64_t(kCalAmplWords) * kCalAmplLanes * 64) == 256,
        "amplitude of full scale");
  check(LqModel::calibration_trim(60, 10 << 4, 4) == 63 &&
            LqModel::calibration_trim(-60, -(10 << 4), 4) == -64,
        "trim saturates at -64 and 63");
}

// Raw sample m of a stream (sub-ADC m mod 16, its sample m / 16)
int block_sample(int m) {
  static const int values[16][4] = {
      {1, 2, 3, 0},     {-1, -1, -1, -1}, {-1, -1, 0, 0},   {-1, -1, -1, 0},
      {1, 1, 1, 0},     {1, 1, 0, 0},     {7, 7, 7, 7},     {0, 0, 0, 0},
      {-64, -64, -64, -64}, {63, 63, 63, 63}, {-2, -2, -2, -1}, {2, 2, 2, 1},
      {20, 20, 20, 20}, {20, 20, 20, 20}, {20, 20, 20, 20}, {20, 20, 20, 20}};
  return values[m % kSubAdc][m / kSubAdc];
}

void test_calibration_blocks() {
  // Three words of 20 lanes: sub-ADCs 0 to 11 reach n = 4 = 2^2 with the last
  // word, 12 to 15 hold 3 samples. Trims 6 and 7 start at 5 and -3.
  Driver d(20, false);
  d.reset();
  d.write(kRegTrim0 + 4, (5u << 16) | (0x7Du << 24));
  d.write(kRegCalWords, 3);
  d.write(kRegCalShift, 2);
  d.write(kRegCmd, kCmdCalStart);
  d.valid = true;
  for (int w = 0; w < 3; ++w) {
    for (int n = 0; n < 20; ++n) d.samples[n] = block_sample(20 * w + n);
    d.step();
  }
  d.valid = false;
  const uint64_t last = d.model.cycle() - 1;
  d.idle_until(last + kCalTrimDelay);
  check(d.model.trim(0) == 0, "trim unchanged up to t + 3");
  d.step();
  check(d.model.trim(0) == 2, "trim applies from t + 4");
  check(d.model.cal_busy(), "CAL_BUSY still 1 in t + 4");
  d.step();
  const int expected[kSubAdc] = {2, -1, 0, -1, 1, 0, 7, 0, -64, 63, -2, 2, 0, 0, 0, 0};
  std::string seen;
  bool match = !d.model.cal_busy();
  for (int k = 0; k < kSubAdc; ++k) {
    match &= d.model.datapath().trim(k) == expected[k];
    seen += " " + std::to_string(d.model.datapath().trim(k));
  }
  check(match, "calibration blocks of 2^2 samples", seen);

  // CAL_SHIFT 0: every word ends a block; two samples of sub-ADCs 0 to 3
  Driver z(20, false);
  z.reset();
  z.write(kRegTrim0, 60u | (0x44u << 8));
  z.write(kRegCalWords, 1);
  z.write(kRegCalShift, 0);
  z.write(kRegCmd, kCmdCalStart);
  for (int& x : z.samples) x = 0;
  z.samples[0] = z.samples[16] = 63;
  z.samples[1] = z.samples[17] = -64;
  z.samples[2] = 5;
  z.samples[18] = -2;
  z.samples[4] = -7;
  z.valid = true;
  z.step();
  z.valid = false;
  z.idle_until(z.model.cycle() + kCalBusyDelay);
  check(z.model.datapath().trim(0) == 63 && z.model.datapath().trim(1) == -64 &&
            z.model.datapath().trim(2) == 3 && z.model.datapath().trim(3) == 0 &&
            z.model.datapath().trim(4) == -7 && z.model.datapath().trim(5) == 0,
        "CAL_SHIFT 0 adds the block sum, saturating");

  // An all-zero stream keeps the trims exact through blocks
  Driver q(20, false);
  q.reset();
  q.write(kRegCalWords, 400);
  q.write(kRegCalShift, 1);
  q.write(kRegCmd, kCmdCalStart);
  for (int& x : q.samples) x = 0;
  q.valid = true;
  for (int w = 0; w < 420; ++w) q.step();
  q.valid = false;
  uint32_t trims = q.read(kRegTrim0 + 8);
  check(!q.model.cal_busy() && trims == 0 && q.out.prdata_mask == 0xFFFFFFFFu,
        "all-zero stream leaves the trims exact");

  // Reset values at 20 lanes: 2048 words give 2560 samples, below one block
  Driver r(20, false);
  r.reset();
  std::mt19937 rng(3);
  r.write(kRegCmd, kCmdCalStart);
  while (r.model.cal_busy()) r.word(rng);
  trims = r.read(kRegTrim0);
  check(trims == 0 && r.out.prdata_mask == 0xFFFFFFFFu, "no block at 20 lanes with reset values");

  // Trims that moved during a run stay exactly known
  Driver u(20, false);
  u.reset();
  u.write(kRegCalWords, 40);
  u.write(kRegCalShift, 4);
  u.write(kRegCmd, kCmdCalStart);
  while (u.model.cal_busy()) u.word(rng);
  uint32_t moved = 0;
  for (int k = 0; k < 4; ++k) moved |= (static_cast<uint32_t>(u.model.trim(k)) & 0x7F) << (8 * k);
  trims = u.read(kRegTrim0);
  check(u.out.prdata_mask == 0xFFFFFFFFu && trims == moved && moved != 0,
        "trims compared after blocks");
}

// ----------------------------------------------------------------------------
// Calibration run words, CAL_BUSY, amplitude and seed
// ----------------------------------------------------------------------------
void test_calibration_cycles(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  std::mt19937 rng(dfe ? 53 : 51);
  Driver d(20, dfe);
  d.reset();
  d.write(kRegCalWords, kCalAmplWords);

  // Words from c - 3 belong to the run; the word at c - 4 does not
  uint32_t start = kCmdCalStart;
  d.valid = true;
  for (int& x : d.samples) x = 30;
  d.step();
  for (int& x : d.samples) x = 0;
  d.step();
  d.step();
  d.step(true, false, true, kRegCmd, start);
  d.valid = false;
  d.step(true, true, true, kRegCmd, start);
  const uint64_t c = d.model.cycle() - 1;
  check(!d.out.pslverr, "CAL_START accepted" + tag);
  check(d.read_at(c + 2, kRegStatus) & kStatusCalBusy, "CAL_BUSY 1 after the start" + tag);

  // The other words of the run have magnitude 5
  for (int& x : d.samples) x = 5;
  d.valid = true;
  uint64_t last = 0;
  for (int w = 0; w < kCalAmplWords - 3; ++w) last = d.model.cycle(), d.step();
  d.valid = false;
  d.idle_until(last + kCalBusyDelay);
  check(d.model.cal_busy() && d.model.cal_ampl() == 0, "CAL_BUSY and CAL_AMPL held in t + 4" + tag);
  d.step();
  const uint32_t ampl = LqModel::amplitude(uint64_t(kCalAmplWords - 3) * 16 * 5);
  check(!d.model.cal_busy() && d.model.cal_ampl() == (ampl | kCalAmplValid),
        "CAL_BUSY and CAL_AMPL in t + 5" + tag,
        std::to_string(d.model.cal_ampl()) + " expected " + std::to_string(ampl | kCalAmplValid));
  check(ampl == 20 && d.read(kRegCalAmpl) == (ampl | kCalAmplValid),
        "CAL_AMPL of words of magnitude 5" + tag);

  // Seed at the end of t + 5, with ADAPT_CTRL.SEED at its reset value 1
  check(d.read(kRegLevel0) == static_cast<uint32_t>(-60) && d.read(kRegLevel0 + 8) == 20 &&
            d.model.adapt().threshold(2) == 40,
        "levels and thresholds seeded" + tag);
  check(d.read(kRegShadowT0 + 8) == static_cast<uint32_t>(kThreshInitReset[2]),
        "seed leaves the shadow set" + tag);

  // SEED at 0, run_a at 1 or a short run: no seed
  auto seeded = [&](uint32_t adapt_ctrl, uint32_t words) {
    Driver e(20, dfe);
    e.reset();
    e.write(kRegCalWords, words);
    e.write(kRegAdaptCtrl, adapt_ctrl);
    e.write(kRegCmd, kCmdCalStart);
    for (int& x : e.samples) x = 5;
    e.valid = true;
    while (e.model.cal_busy()) e.step();
    e.valid = false;
    e.step();
    return e.model.adapt().level(0) != kLevelInitReset[0];
  };
  check(seeded(kAdaptCtrlReset, kCalAmplWords), "seed with the reset ADAPT_CTRL" + tag);
  check(!seeded(kAdaptCtrlReset & ~kAdaptSeed, kCalAmplWords), "no seed with SEED at 0" + tag);
  check(!seeded(kAdaptCtrlReset | kAdaptRun | kAdaptFreeze, kCalAmplWords),
        "no seed with run_a at 1" + tag);
  check(!seeded(kAdaptCtrlReset, kCalAmplWords - 1), "no seed after a run of 1,023 words" + tag);

  // CAL_WORDS 0: CAL_BUSY reads 1 in c + 1 only, and CAL_DONE from c + 3
  Driver z(20, dfe);
  z.reset();
  z.write(kRegCalWords, 0);
  z.write(kRegIrqEnable, 1u << kIrqCalDone);
  z.write(kRegCmd, kCmdCalStart);
  z.step();
  const bool busy_c1 = z.model.cal_busy();
  z.step();
  const bool busy_c2 = z.model.cal_busy();
  const bool irq_c2 = z.out.irq;
  z.step();
  check(busy_c1 && !busy_c2 && !irq_c2 && z.out.irq && z.out.irq_known,
        "CAL_WORDS 0 run" + tag);
}

// LOS_ON written in cycle c applies to windows whose last word is on the
// port in c - 2 or later
void test_los_write_cycle() {
  for (int back = 1; back <= 3; ++back) {
    std::mt19937 rng(61);
    Driver d(20, false);
    d.reset();
    d.los_off(rng);
    for (int& x : d.samples) x = 30;
    d.valid = true;
    const uint64_t t = d.model.cycle();
    d.step();
    d.valid = false;
    d.write_at(t + back, kRegLosOn, 1000);
    d.idle_until(t + 8);
    check(d.model.los() == (back <= 2), "LOS_ON write at t + " + std::to_string(back));
  }
}

// LOS_WINDOW written with v in access cycle c, k words into a window of 64 on
// continuous traffic, ends the window with the word of cycle c - 1 when k >= v,
// and with the word of c + v - k - 1 otherwise. los falls 5 cycles after that
// word and LOS_CLEAR reads 1 one cycle later.
void test_los_window_write() {
  for (int count : {1, 6, 30}) {
    for (int value : {1, count - 1, count, count + 1, count + 2, count + 5}) {
      if (value < 1) continue;
      const std::string tag = " count " + std::to_string(count) + " value " + std::to_string(value);
      Driver d(20, false);
      d.reset();
      d.write(kRegLosOn, 1);
      d.write(kRegLosOff, 1);
      d.write(kRegIrqEnable, 1u << kIrqLosClear);
      for (int& x : d.samples) x = 30;
      d.valid = true;
      const uint64_t first = d.model.cycle();
      const uint64_t access = first + static_cast<uint64_t>(count);
      d.write_at(access, kRegLosWindow, static_cast<uint32_t>(value));
      const uint64_t end = value <= count ? access - 1
                                          : access + static_cast<uint64_t>(value - count - 1);

      // los and irq of every cycle up to the change
      bool held = true;
      while (d.model.cycle() <= end + 4) {
        d.step();
        held &= d.out.los && !d.out.irq;
      }
      d.step();
      const bool fell = !d.out.los && !d.out.irq;
      d.step();
      check(held && fell && d.out.irq, "LOS_WINDOW below the count" + tag,
            std::to_string(held) + std::to_string(fell) + std::to_string(d.out.irq));
    }
  }
}

// ----------------------------------------------------------------------------
// Adaptation arithmetic
// ----------------------------------------------------------------------------
void test_adapt_arithmetic() {
  check(LqAdapt::round_param(1 << 20, 9) == 128, "R9 of unity");
  check(LqAdapt::round_param(4095, 9) == 0 && LqAdapt::round_param(4096, 9) == 1,
        "R9 rounds half up");
  check(LqAdapt::round_param(-4096, 9) == 0 && LqAdapt::round_param(-4097, 9) == -1,
        "R9 of negative halves");
  check(LqAdapt::round_param((1 << 21) - 1, 9) == 255, "R9 saturates high");
  check(LqAdapt::round_param(-(1 << 21), 9) == -256, "R9 at the low end");
  const int h1_half = 1 << (kAccW - kH1W - 1);
  const int h1_top = (1 << (kH1W - 1)) - 1;
  check(LqAdapt::round_param(1 << 13, kH1W) == kH1Scale && LqAdapt::round_param(h1_half - 1, kH1W) == 0 &&
            LqAdapt::round_param(h1_half, kH1W) == 1 && LqAdapt::round_param((1 << 21) - 1, kH1W) == h1_top &&
            LqAdapt::round_param(-(1 << 21), kH1W) == -h1_top - 1,
        "R of h1, one z LSB at 2^13");
  int offsets_wrong = 0;
  for (int h1 = -h1_top - 1; h1 <= h1_top; ++h1)
    for (int amplitude : kAmplitude)
      if (h1_offset(h1, amplitude) != static_cast<int>(std::ceil(h1 * amplitude / double(kH1Scale))))
        ++offsets_wrong;
  check(offsets_wrong == 0, "ceil(h1 x A) over the h1 range", std::to_string(offsets_wrong) + " wrong");
  check(LqAdapt::round_param(-(1 << 21), 10) == -512 && LqAdapt::round_param(2047, 10) == 0 &&
            LqAdapt::round_param(2048, 10) == 1,
        "R10");
  check(LqAdapt::saturate_acc(1 << 21) == (1 << 21) - 1 &&
            LqAdapt::saturate_acc(-(1 << 21) - 1) == -(1 << 21),
        "22-bit saturation");

  LqAdaptConfig cfg;
  cfg.main_pos = 3;
  LqAccumulators cold = LqAdapt::cold(cfg);
  check(cold.coef[3] == 128 * 8192 && cold.coef[2] == 0 && cold.thr[0] == -200 * 4096 &&
            cold.level[3] == 300 * 4096 && cold.h1 == 0,
        "cold start");

  // Seed, saturating from A = 171
  LqAccumulators seeded;
  LqAdapt::seed(seeded, 170);
  check(seeded.level[3] == 510 * 4096 && seeded.level[0] == -510 * 4096 &&
            seeded.level[1] == -170 * 4096 && seeded.level[2] == 170 * 4096 &&
            seeded.thr[0] == -340 * 4096 && seeded.thr[1] == 0 && seeded.thr[2] == 340 * 4096,
        "seed at A = 170");
  LqAdapt::seed(seeded, 171);
  check(seeded.level[3] == 511 * 4096 && seeded.level[0] == -512 * 4096 &&
            seeded.thr[2] == 342 * 4096,
        "seed saturates at A = 171");
  LqAdapt::seed(seeded, 256);
  check(seeded.level[3] == 511 * 4096 && seeded.level[0] == -512 * 4096 &&
            seeded.level[1] == -256 * 4096 && seeded.thr[0] == -512 * 4096 &&
            seeded.thr[2] == 511 * 4096,
        "seed at A = 256");

  // Ten slots at level 2 with y = 10: e = 10 - 128 < 0 on every lane
  LqSlot slots[kAdaptLanes];
  for (int j = 0; j < kAdaptLanes; ++j) {
    for (int i = 0; i < kTaps; ++i) slots[j].window[i] = i + 1;
    slots[j].level = 2;
    slots[j].previous = 0;
    slots[j].yhat = 10;
  }
  const int levels[4] = {-384, -128, 128, 384};
  const int thr[3] = {-256, 5, 256};
  LqAccumulators acc;
  LqAdapt::update(acc, slots, levels, thr, 0x4523, true, true, true, 2, 1u << 7, true);
  check(acc.coef[0] == 10 * 1 * 8 && acc.coef[14] == 10 * 15 * 8, "tap update -(sum) x 2^s_c");
  check(acc.coef[2] == 0, "main tap never updated");
  check(acc.coef[7] == 0, "gated tap not updated");
  check(acc.h1 == 30 * 4, "h1 update sum of sgn x A[a_(n-1)] x 2^s_h");
  check(acc.level[2] == -10 * 32 && acc.level[0] == 0, "level update");
  check(acc.thr[0] == 16 && acc.thr[1] == -16 && acc.thr[2] == 16,
        "threshold update toward the level middle, sgn(0) = +1");

  LqAccumulators no_dfe;
  LqAdapt::update(no_dfe, slots, levels, thr, 0x4523, true, true, false, 2, 0, false);
  check(no_dfe.h1 == 0 && no_dfe.coef[0] == 80 && no_dfe.level[2] == 0 && no_dfe.thr[0] == 0,
        "h1 only in the DFE, groups by their enables");

  // Middle of an odd negative sum rounds down: floor(-513 / 2) = -257
  const int odd[4] = {-385, -128, 128, 384};
  const int at_middle[3] = {-256, 0, 256};
  LqAccumulators middle;
  LqAdapt::update(middle, slots, odd, at_middle, 0, false, false, true, 2, 0, false);
  check(middle.thr[0] == -1, "floor of the level middle");

  // Saturation in one update: 630 x 2^15 is above 2^21
  for (int j = 0; j < kAdaptLanes; ++j)
    for (int i = 0; i < kTaps; ++i) slots[j].window[i] = 63;
  LqAccumulators full;
  LqAdapt::update(full, slots, levels, thr, 0x000F, true, false, false, 2, 0, false);
  check(full.coef[0] == (1 << 21) - 1, "tap accumulator saturates");
  for (int j = 0; j < kAdaptLanes; ++j) slots[j].yhat = 200;
  full.coef[0] = -(1 << 21) + 5;
  LqAdapt::update(full, slots, levels, thr, 0x0000, true, false, false, 2, 0, false);
  check(full.coef[0] == -(1 << 21), "tap accumulator saturates low");
}

// ----------------------------------------------------------------------------
// Timing loop arithmetic
// ----------------------------------------------------------------------------
void test_timing_arithmetic() {
  int x[kAdaptLanes][2];
  int dec[kAdaptLanes][2];
  for (int j = 0; j < kAdaptLanes; ++j) {
    x[j][0] = 10;
    x[j][1] = -5;
    dec[j][0] = 3;
    dec[j][1] = 0;
  }
  check(LqTiming::detector(x, dec) == -150, "Mueller-Muller sum");

  // I' = I + ted, d = (ted >>> KP) + (I' >>> KI): -10 + floor(-150 / 1024) = -11
  int pa = 64 << 12;
  int32_t integral = 0;
  unsigned rail = LqTiming::loop(pa, integral, -150, 4, 10, 1);
  check(rail == 0 && integral == -150 && pa == (64 << 12) - 11, "loop step, shifts floor");

  // Reset acquisition gains: 1000 / 4 + 6000 / 4096 = 250 + 1
  pa = 64 << 12;
  integral = 5000;
  LqTiming::loop(pa, integral, 1000, 2, 12, 1);
  check(integral == 6000 && pa == (64 << 12) + 251, "reset acquisition gains");
  pa = 64 << 12;
  integral = 0;
  LqTiming::loop(pa, integral, -1, 3, 14, 1);
  check(integral == -1 && pa == (64 << 12) - 2, "both shifts of -1 give -1");

  // Step limit in the direction of ted holds I
  pa = 64 << 12;
  integral = 2000;
  rail = LqTiming::loop(pa, integral, 3000, 0, 0, 1);
  check(rail == 0 && pa == (64 << 12) + 4096 && integral == 2000, "step limit holds the integral");
  pa = 64 << 12;
  integral = -2000;
  LqTiming::loop(pa, integral, -3000, 0, 0, 2);
  check(pa == (64 << 12) - 8000 && integral == -5000, "no limit met, integral moves");
  pa = 64 << 12;
  integral = 10000;
  LqTiming::loop(pa, integral, -100, 0, 0, 1);
  check(pa == (64 << 12) + 4096 && integral == 9900, "limit against ted, integral moves");
  pa = 64 << 12;
  integral = 0;
  LqTiming::loop(pa, integral, 4096, 0, 15, 1);
  check(pa == (64 << 12) + 4096 && integral == 4096, "d exactly at the limit is not limited");

  // Rails
  pa = 5;
  integral = 0;
  rail = LqTiming::loop(pa, integral, -3840, 0, 0, 15);
  check(rail == kRailLow && pa == 0 && integral == 0, "low rail holds the integral");
  pa = 5;
  integral = 1000;
  rail = LqTiming::loop(pa, integral, -40, 8, 0, 15);
  check(rail == 0 && pa == 964 && integral == 960, "floor of a small negative ted");
  pa = 5;
  integral = -1000;
  rail = LqTiming::loop(pa, integral, 40, 0, 0, 15);
  check(rail == kRailLow && pa == 0 && integral == -960, "low rail, ted away from it");
  pa = kPhaseAccMax - 10;
  integral = 0;
  rail = LqTiming::loop(pa, integral, 3000, 0, 15, 1);
  check(rail == kRailHigh && pa == kPhaseAccMax && integral == 0, "high rail holds the integral");
  pa = kPhaseAccMax - 10;
  integral = 100000;
  rail = LqTiming::loop(pa, integral, -5, 0, 0, 15);
  check(rail == kRailHigh && pa == kPhaseAccMax && integral == 99995,
        "high rail, ted below zero, integral moves");

  // 32-bit integral, no wrap
  pa = 64 << 12;
  integral = INT32_MAX - 10;
  LqTiming::loop(pa, integral, 100, 15, 15, 15);
  check(integral == INT32_MAX - 10 && pa == (64 << 12) + 15 * 4096, "integral at the top held");
  pa = 64 << 12;
  integral = INT32_MIN + 10;
  LqTiming::loop(pa, integral, 3000, 15, 15, 15);
  check(integral == INT32_MIN + 3010 && pa == (64 << 12) - 15 * 4096,
        "integral at the bottom moves up");
  pa = 64 << 12;
  integral = (1 << 20) - 100;
  LqTiming::loop(pa, integral, 200, 15, 14, 15);
  check(integral == (1 << 20) + 100 && pa == (64 << 12) + 64, "integral beyond 20 bits");

  // Step 0 holds the phase, and ted < 0 meets the limit 0
  pa = 64 << 12;
  integral = 0;
  LqTiming::loop(pa, integral, -3000, 0, 15, 0);
  check(pa == 64 << 12 && integral == 0, "step 0 holds the phase and the integral");

  // B_e = floor(B x M / 128)
  check(LqTiming::scaled_bias(100, 64) == 100 && LqTiming::scaled_bias(-100, 0x1FF) == -100,
        "bias unscaled while CAL_AMPL.VALID is 0");
  check(LqTiming::scaled_bias(100, kCalAmplValid | 64) == 50 &&
            LqTiming::scaled_bias(-100, kCalAmplValid | 3) == -3 &&
            LqTiming::scaled_bias(-1, kCalAmplValid | 1) == -1 &&
            LqTiming::scaled_bias(2047, kCalAmplValid | 256) == 4094,
        "bias scaled by CAL_AMPL, rounding down");

  // The bias adds to the detector sum, so a positive bias raises the code on
  // a zero sum
  for (int bias : {40, -40}) {
    LqTiming timing;
    LqTiming::In in;
    in.rst_n = true;
    in.halt_t = false;
    in.gain = 0x00F0;
    in.tim_valid = true;
    in.bias = bias;
    timing.clock(in);
    in.tim_valid = false;
    in.bias = 0;
    timing.clock(in);
    check(timing.phase_accumulator() == (kPhaseMid << kPhaseFrac) + bias + (bias >> 15) &&
              timing.integral() == bias,
          "bias sign " + std::to_string(bias));
  }
}

// ----------------------------------------------------------------------------
// Monitor and PRBS arithmetic
// ----------------------------------------------------------------------------
// Levels of a PRBS31 stream, bit pairs sent first-high, from x^31 + x^28 + 1
std::vector<uint8_t> prbs_levels(uint64_t& state, int lanes) {
  static const uint8_t level_of_gray[4] = {0, 1, 3, 2};
  std::vector<uint8_t> levels(lanes);
  for (int n = 0; n < lanes; ++n) {
    unsigned pair = 0;
    for (int b = 0; b < 2; ++b) {
      const unsigned bit = ((state >> 27) ^ (state >> 30)) & 1;
      state = ((state << 1) | bit) & 0x7FFFFFFFu;
      pair = (pair << 1) | bit;
    }
    levels[n] = level_of_gray[pair];
  }
  return levels;
}

void test_monitor_arithmetic() {
  check(LqMonitor::hist_bin(-600) == 0 && LqMonitor::hist_bin(511) == 63 &&
            LqMonitor::hist_bin(-1) == 31 && LqMonitor::hist_bin(15) == 32 &&
            LqMonitor::hist_bin(16) == 33,
        "histogram bins");

  LqMonitor monitor;
  const int levels[4] = {-384, -128, 128, 384};
  check(!monitor.take(130, 2, levels, 2), "window open after one word");
  check(monitor.take(-400, 0, levels, 2), "window ends at its count");
  check(monitor.finished().power[2] == 4 && monitor.finished().power[0] == 256 &&
            monitor.finished().count[2] == 1 && monitor.finished().hist[LqMonitor::hist_bin(130)] == 1,
        "error power and counts of a window");
  check(monitor.running().count[2] == 0 && monitor.window_words() == 0, "running sums cleared");

  // A clean stream locks after four words; one flipped bit counts three times
  const int lanes = 20;
  uint64_t lfsr = 0x5A5A5A5Au & 0x7FFFFFFF;
  uint32_t history = 0;
  LqPrbsState state;
  std::vector<int> checks;
  for (int w = 0; w < 8; ++w) {
    std::vector<uint8_t> word = prbs_levels(lfsr, lanes);
    checks.push_back(LqMonitor::prbs_checks(history, word.data(), lanes));
    LqMonitor::prbs_word(state, checks.back(), lanes, true);
    if (w == 1) check(checks.back() == 0, "no checks after 31 bits");
  }
  check(checks[0] > 0, "first word checks against a cleared history");
  check(state.lock && state.count == 0, "lock after clean words");
  std::vector<uint8_t> word = prbs_levels(lfsr, lanes);
  word[2] ^= 1;  // Gray 01 <-> 11 differs in the first bit of lane 2
  int errors = LqMonitor::prbs_checks(history, word.data(), lanes);
  std::vector<uint8_t> next = prbs_levels(lfsr, lanes);
  errors += LqMonitor::prbs_checks(history, next.data(), lanes);
  check(errors == 3, "one line error gives three checks", std::to_string(errors));

  LqPrbsState lock_test;
  for (int w = 0; w < 3; ++w) LqMonitor::prbs_word(lock_test, 0, lanes, true);
  check(!lock_test.lock, "no lock after three words");
  LqMonitor::prbs_word(lock_test, 0, lanes, true);
  check(lock_test.lock, "lock after four words");
  check(LqMonitor::prbs_word(lock_test, 9, lanes, true) && lock_test.lock && lock_test.count == 9,
        "errors below LANES / 2 keep lock and count");
  LqMonitor::prbs_word(lock_test, 10, lanes, true);
  check(!lock_test.lock && lock_test.count == 19, "the word that breaks lock is counted");
  LqMonitor::prbs_word(lock_test, 50, lanes, true);
  check(lock_test.count == 19, "no count without lock");
  lock_test.count = ~uint64_t(0) - 2;
  lock_test.lock = true;
  LqMonitor::prbs_word(lock_test, 5, lanes, true);
  check(lock_test.count == ~uint64_t(0), "count saturates");
  LqMonitor::prbs_word(lock_test, 0, lanes, false);
  check(!lock_test.lock && lock_test.run == 0, "disable drops lock");
}

// ----------------------------------------------------------------------------
// Sequencer controls
// ----------------------------------------------------------------------------
void test_sequencer_controls() {
  const uint32_t all = kAdaptFfe | kAdaptH1 | kAdaptLevel;
  LqControls c = LqSequencer::controls(true, kSeqTiming, 0, 0, all, 0, false, true);
  check(c.run_a && c.run_t && !c.track && c.en_level && !c.en_ffe && !c.en_h1 && !c.halt_a,
        "TIMING step controls");
  c = LqSequencer::controls(true, kSeqFfe, 0, 0, all, 0, false, true);
  check(c.en_ffe && c.en_level && c.en_h1, "FFE step adapts h1");
  c = LqSequencer::controls(true, kSeqFfe, 0, 0, all, 0, false, false);
  check(c.en_ffe && c.en_level && !c.en_h1, "FFE step without h1 in lq_eq_ffe");
  c = LqSequencer::controls(true, kSeqTrack, 0, 0, kAdaptLevel, 0, false, true);
  check(c.track && !c.en_ffe && c.en_level, "group enable is step AND ADAPT_CTRL");
  c = LqSequencer::controls(true, kSeqOffset, 0, 0, all | kAdaptRun, kTimingRun, false, true);
  check(!c.run_a && !c.run_t && c.halt_a && c.halt_t, "OFFSET runs nothing");
  c = LqSequencer::controls(false, kSeqIdle, 0, 0, kAdaptRun | kAdaptTrack | kAdaptH1,
                            kTimingRun, false, false);
  check(c.run_a && c.track && !c.en_h1 && c.run_t, "software mode, no h1 in lq_eq_ffe");
  c = LqSequencer::controls(false, kSeqIdle, 0, 0, kAdaptRun | kAdaptFreeze,
                            kTimingRun | kTimingHold, false, true);
  check(c.halt_a && c.halt_t && c.run_a, "FREEZE and HOLD halt");
  c = LqSequencer::controls(false, kSeqIdle, 0, 0, kAdaptRun, kTimingRun, true, true);
  check(c.halt_a && c.halt_t, "los halts");

  // Bias enable against the step, the word count and SEQ_LEN_FFE
  bool off = true;
  for (int step : {kSeqIdle, kSeqOffset, kSeqTiming})
    off &= !LqSequencer::controls(true, step, 100000, 0, all, 0, false, true).bias_en;
  check(off, "no bias in IDLE, OFFSET and TIMING");
  check(LqSequencer::controls(true, kSeqDfe, 0, 8192, all, 0, false, true).bias_en &&
            LqSequencer::controls(true, kSeqTrack, 0, 8192, all, 0, true, true).bias_en,
        "bias in DFE and TRACK");
  bool software = true;
  for (int step = kSeqIdle; step <= kSeqTrack; ++step)
    software &= LqSequencer::controls(false, step, 0, 8192, 0, 0, true, true).bias_en;
  check(software, "bias in software mode");
  struct Half {
    uint32_t length;
    uint32_t count;
    bool bias;
  };
  const Half halves[] = {
      {8192, 4095, false}, {8192, 4096, true}, {7, 2, false},
      {7, 3, true},        {2, 0, false},      {2, 1, true},
      {1, 0, true},        {0, 0, true},       {0xFFFFFF, 0x7FFFFE, false},
      {0xFFFFFF, 0x7FFFFF, true}};
  for (const Half& h : halves)
    check(LqSequencer::controls(true, kSeqFfe, h.count, h.length, all, 0, false, false).bias_en ==
              h.bias,
          "FFE bias at count " + std::to_string(h.count) + " of " + std::to_string(h.length));
  const Half eighths[] = {{8192, 1023, false}, {8192, 1024, true}, {31, 2, false},
                          {31, 3, true},       {8, 0, false},      {8, 1, true},
                          {7, 0, true},        {0, 0, true}};
  for (const Half& h : eighths)
    check(LqSequencer::controls(true, kSeqFfe, h.count, h.length, all, 0, false, true).bias_en ==
              h.bias,
          "DFE bias at count " + std::to_string(h.count) + " of " + std::to_string(h.length));
}

// ----------------------------------------------------------------------------
// Adaptation at the registers
// ----------------------------------------------------------------------------
void test_adapt_cycles(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  const uint64_t delay = dfe ? kErrDfe : kErrFfe;
  std::mt19937 rng(dfe ? 7 : 5);
  Driver d(20, dfe);
  d.reset();
  d.los_off(rng);
  check(!d.model.los(), "los low for adaptation" + tag);

  // Cold start
  check(d.read(kRegLevel0 + 12) == 300 && d.read(kRegLevel0) == static_cast<uint32_t>(-300),
        "LEVELs after the cold start" + tag);
  check(d.read(kRegAdaptCtrl) == 0xF0 && d.read(kRegStepAcq) == 0x8872 &&
            d.read(kRegStepTrk) == 0x6651 &&
            d.read(kRegCommitIntvl) == 4 && d.read(kRegGatePeriod) == 256 &&
            d.read(kRegGateLength) == 256 && d.read(kRegLevelInit0 + 4) == static_cast<uint32_t>(-100),
        "adaptation reset values" + tag);

  // Software write loads the accumulator
  d.write(kRegShadowC0 + 4 * 5, 0x1F0);
  check(d.model.adapt().accumulators().coef[5] == -16 * 8192, "shadow write loads tap accumulator" + tag);
  d.write(kRegShadowT0 + 4, 7);
  check(d.model.adapt().accumulators().thr[1] == 7 * 4096, "shadow write loads threshold" + tag);

  // Running: refusals
  d.write(kRegStepAcq, 0xC8F3);
  d.write(kRegCommitIntvl, 1);
  d.write(kRegAdaptCtrl, kAdaptRun | kAdaptLevel | kAdaptFfe);
  check(d.read(kRegStatus) & kStatusAdaptRun, "STATUS.ADAPT_RUN" + tag);
  check(d.write(kRegShadowC0, 3), "shadow write refused while adaptation runs" + tag);
  check(d.write(kRegCmd, kCmdCommit), "commit refused while adaptation runs" + tag);
  check(!d.write(kRegCmd, kCmdGateClear), "GATE_CLEAR accepted while adaptation runs" + tag);

  // Update visible in t + D + 3
  uint64_t t = d.word(rng);
  check(d.read_at(t + delay + 2, kRegUpdateCount) == 0, "UPDATE_COUNT before t + D + 3" + tag);
  t = d.word(rng);
  check(d.read_at(t + delay + 3, kRegUpdateCount) == 2, "UPDATE_COUNT from t + D + 3" + tag);

  // Shadow write in t + D + 3, commit in t + D + 4
  d.idle_until(d.model.cycle() + 20);
  t = d.word(rng);
  d.idle_until(t + delay + 3);
  const int expected_t0 = d.model.adapt().threshold(0);
  const int expected_c0 = LqAdapt::round_param(d.model.adapt().accumulators().coef[0], 9);
  const uint32_t before = d.read_at(t + delay + 3, kRegShadowT0);
  check(d.read_at(t + delay + 5, kRegShadowT0) == static_cast<uint32_t>(expected_t0) &&
            d.read(kRegShadowC0) == (static_cast<uint32_t>(expected_c0) & 0xFFFFFFFFu),
        "shadow set written in t + D + 3" + tag,
        std::to_string(before) + " " + std::to_string(expected_t0));

  d.idle_until(d.model.cycle() + 20);
  t = d.word(rng);
  check((d.read_at(t + delay + 4, kRegStatus) & kStatusPending) == 0,
        "no pending before the commit" + tag);
  d.idle_until(d.model.cycle() + 20);
  t = d.word(rng);
  check((d.read_at(t + delay + 5, kRegStatus) & kStatusPending) != 0,
        "pending from t + D + 5" + tag);
  check(d.read(kRegAdaptStatus) & kAcqDone, "ACQ_DONE after an acquisition commit" + tag);

  // A halt in t + D + 2 discards; one in t + D + 3 keeps the update only
  d.idle_until(d.model.cycle() + 20);
  d.word(rng);
  d.idle_until(d.model.cycle() + 20);
  uint32_t count = d.read(kRegUpdateCount);
  t = d.word(rng);
  d.write_at(t + delay + 1, kRegAdaptCtrl, kAdaptRun | kAdaptLevel | kAdaptFfe | kAdaptFreeze);
  d.write(kRegAdaptCtrl, kAdaptRun | kAdaptLevel | kAdaptFfe);
  check(d.read(kRegUpdateCount) == count, "FREEZE in t + D + 2 discards the token" + tag);

  d.idle_until(d.model.cycle() + 20);
  count = d.read(kRegUpdateCount);
  t = d.word(rng);
  const uint32_t shadow_before = d.read_at(t + delay, kRegShadowT0 + 4);
  d.write_at(t + delay + 2, kRegAdaptCtrl, kAdaptRun | kAdaptLevel | kAdaptFfe | kAdaptFreeze);
  d.idle_until(d.model.cycle() + 4);
  check(d.read(kRegUpdateCount) == count + 1, "FREEZE from t + D + 3 keeps the update" + tag);
  const uint32_t shadow_after = d.read(kRegShadowT0 + 4);
  check(shadow_after == shadow_before && !d.model.commit_pending(),
        "FREEZE from t + D + 3 drops shadow write and commit" + tag,
        std::to_string(shadow_before) + " " + std::to_string(shadow_after) + " " +
            std::to_string(d.model.commit_pending()));
  d.write(kRegAdaptCtrl, kAdaptLevel);
  check(!d.write(kRegShadowC0, 3), "shadow write accepted when adaptation stops" + tag);

  // Tracking commits gate every small tap but P, and lq_eq_dfe keeps P + 1
  d.write(kRegGateThresh, 255);
  d.write(kRegAdaptCtrl, kAdaptRun | kAdaptTrack | kAdaptLevel | kAdaptFfe);
  for (int w = 0; w < 4 * kTrackDiv; ++w) d.word(rng);
  d.idle_until(d.model.cycle() + 20);
  const uint32_t main_pos = d.read(kRegMainPos);
  uint32_t expected_gated = 0x7FFFu & ~(1u << main_pos);
  if (dfe) expected_gated &= ~(1u << (main_pos + 1));
  const uint32_t shadow_gated = d.read(kRegShadowGated);
  const uint32_t active_gated = d.read(kRegActiveGated);
  check(shadow_gated == expected_gated && active_gated == expected_gated,
        "tracking commit gates all but P" + std::string(dfe ? " and P + 1" : "") + tag,
        std::to_string(shadow_gated) + " " + std::to_string(active_gated));
  d.write(kRegAdaptCtrl, kAdaptLevel);
  d.write(kRegGateThresh, 2);

  // Datapath reset: LEVELs 0 during it and in the first cycle after
  d.write(kRegCtrl, 1);
  check(d.read(kRegLevel0 + 8) == 0 && d.read(kRegUpdateCount) == 0 && d.read(kRegPhaseCode) == 64,
        "loop registers during the datapath reset" + tag);
  d.write(kRegCtrl, 0);
  const uint64_t released = d.model.cycle() + 2;
  check(d.read_at(released, kRegLevel0 + 8) == 0, "LEVELs 0 in the first cycle after release" + tag);
  check(d.read_at(released + 2, kRegLevel0 + 8) == 100, "LEVELs cold from the second cycle" + tag);
}

// ----------------------------------------------------------------------------
// Timing recovery at the port
// ----------------------------------------------------------------------------
void test_timing_cycles(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  const int delay = dfe ? kErrDfe : kErrFfe;
  std::mt19937 rng(dfe ? 17 : 15);
  Driver d(20, dfe);
  d.reset();
  d.los_off(rng);
  check(d.read(kRegTimingGain) == 0xE3C2 && d.read(kRegPhaseStep) == 1 &&
            d.read(kRegPhaseCode) == 64 && d.read(kRegTimingInteg) == 0 &&
            d.read(kRegTimingBias) == static_cast<uint32_t>(timing_bias_reset(dfe)),
        "timing reset values" + tag);
  check(!d.write(kRegTimingBias, 0xF800) && d.read(kRegTimingBias) == 0xFFFFF800u,
        "TIMING_BIAS sign-extended" + tag);
  d.write(kRegTimingBias, 0);

  d.write(kRegTimingGain, 0x00F0);
  d.write(kRegPhaseStep, 15);
  d.write(kRegTimingCtrl, kTimingRun);
  check(d.read(kRegStatus) & kStatusTimingRun, "STATUS.TIMING_RUN" + tag);
  check(d.write(kRegPhaseCode, 10), "PHASE_CODE refused while timing runs" + tag);

  // Independent detector over the word the model equalized
  LqWord seen;
  d.model.set_word_hook([&](const LqWord& word) { seen = word; });
  const int rotation = d.model.adapt().rotation();
  const int main_pos = d.model.datapath().main_pos();
  uint64_t t = d.word(rng);
  d.model.set_word_hook(nullptr);
  int ted = 0;
  for (int j = 0; j < kAdaptLanes; ++j) {
    const int n = rotation + j * 2;
    const int previous = n ? seen.levels[n - 1] : seen.previous_level;
    ted += seen.extended[n + kHist - main_pos] * kAmplitude[previous] -
           seen.extended[n + kHist - main_pos - 1] * kAmplitude[seen.levels[n]];
  }
  const int pa = (64 << 12) + saturate(ted + (ted >> 15), -15 * 4096, 15 * 4096);
  d.idle_until(t + delay + 2);
  d.step();
  check(d.out.phase_code == 64, "phase_code held in t + D + 2" + tag);
  d.step();
  check(d.out.phase_code == pa >> 12 && d.model.timing().phase_accumulator() == pa,
        "phase_code in t + D + 3" + tag,
        std::to_string(d.out.phase_code) + " expected " + std::to_string(pa >> 12));
  check(d.read(kRegTimingInteg) == static_cast<uint32_t>(ted), "TIMING_INTEG" + tag);

  // HOLD discards and admits a code write
  d.write(kRegTimingCtrl, kTimingRun | kTimingHold);
  check(!d.write(kRegPhaseCode, 0x85) && d.read(kRegPhaseCode) == 5 && d.read(kRegTimingInteg) == 0,
        "PHASE_CODE write while held" + tag);
  t = d.word(rng);
  d.idle_until(t + delay + 6);
  check(d.model.timing().phase_accumulator() == 5 << 12, "HOLD discards tokens" + tag);
  check(!d.write(kRegTimingStatus, 3) && d.read(kRegTimingStatus) == 0, "TIMING_STATUS" + tag);
}

// ----------------------------------------------------------------------------
// Sequencer steps and loss of signal
// ----------------------------------------------------------------------------
void test_sequencer_cycles(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  std::mt19937 rng(dfe ? 23 : 21);
  Driver d(20, dfe);
  d.reset();
  check(d.read(kRegSeqState) == 0 && d.read(kRegSeqCtrl) == 0 && d.read(kRegSeqLen0) == 256 &&
            d.read(kRegSeqLen0 + 4) == 256 && d.read(kRegSeqLen0 + 8) == 8192,
        "sequencer reset values" + tag);
  uint32_t dfe_len = 0;
  const bool dfe_len_error = d.access(false, kRegSeqLen0 + 12, dfe_len);
  check(dfe ? (!dfe_len_error && dfe_len == 2048) : dfe_len_error,
        "SEQ_LEN_DFE only in lq_eq_dfe" + tag);
  check(d.write(kRegCmd, kCmdSeqStart), "SEQ_START refused while SEQ_CTRL.EN is 0" + tag);

  d.los_off(rng);
  d.write(kRegCalWords, 2);
  d.write(kRegCalShift, 14);
  d.write(kRegSeqLen0, 20);
  d.write(kRegSeqLen0 + 4, 3);
  d.write(kRegSeqLen0 + 8, 2);
  if (dfe) d.write(kRegSeqLen0 + 12, 2);
  d.write(kRegSeqCtrl, kSeqEnable);
  d.write(kRegIrqEnable, 1u << kIrqSeqDone);

  // Continuous loud words from the cycle before the start
  d.valid = true;
  for (int& x : d.samples) x = std::uniform_int_distribution<int>(0, 1)(rng) ? 40 : -40;
  d.step();
  uint32_t start = kCmdSeqStart;
  d.access(true, kRegCmd, start);
  const uint64_t c = d.model.cycle() - 1;
  check(!d.out.pslverr, "SEQ_START accepted" + tag);
  check(d.read_at(c + 2, kRegStatus) & kStatusCalBusy, "OFFSET starts calibration" + tag);
  check((d.read_at(c + 20, kRegSeqState) & 7) == kSeqOffset, "OFFSET until its count" + tag);
  check(d.read_at(c + 22, kRegSeqState) == (kSeqTiming | 1u << kSeqDoneLsb),
        "TIMING entered in t + 2 of the last counted word" + tag);
  check(d.read(kRegStatus) & kStatusAdaptRun, "adaptation runs in TIMING" + tag);
  const uint64_t track = dfe ? c + 28 : c + 26;
  d.idle_until(track - 1);
  check(d.model.sequencer().step() != kSeqTrack, "TRACK not before its cycle" + tag);
  d.step();
  check(d.model.sequencer().step() == kSeqTrack, "TRACK entered" + tag);
  d.step();
  check(!d.out.irq, "SEQ_DONE not in the cycle TRACK is entered" + tag);
  d.step();
  check(d.out.irq, "SEQ_DONE from the cycle after TRACK" + tag);
  check(d.read(kRegSeqState) == (kSeqTrack | (dfe ? 15u : 7u) << kSeqDoneLsb), "DONE bits" + tag);
  check(d.model.loops_exact(), "sequencing exact" + tag);

  // Loss of signal freezes, and the restart step is TIMING. Two windows meet
  // the high LOS_ON, so los rises and falls again.
  d.write(kRegLosOn, 1000000);
  d.write(kRegLosOn, 0);
  uint64_t rise = 0;
  bool value = false;
  for (int i = 0; i < 20 && !d.model.next_los_change(rise, value); ++i) d.step();
  check(value, "los rises" + tag);
  d.idle_until(rise);
  check(!d.model.sequencer().frozen(), "not frozen in the cycle los rises" + tag);
  d.step();
  check(d.model.sequencer().frozen(), "frozen from the cycle after" + tag);
  uint64_t fall = 0;
  for (int i = 0; i < 20 && !d.model.next_los_change(fall, value); ++i) d.step();
  d.idle_until(fall);
  check(d.model.sequencer().step() == kSeqTrack && d.model.sequencer().frozen(), "held while los" + tag);
  d.step();
  check(d.model.sequencer().step() == kSeqTiming && !d.model.sequencer().frozen(),
        "restart at TIMING in y + 1" + tag);
  d.write(kRegSeqCtrl, 0);
  d.step();
  check(d.model.sequencer().step() == kSeqIdle && (d.model.sequencer().done() & 1),
        "EN 0 returns to IDLE and keeps DONE" + tag);
  d.valid = false;
}

// A start while los is 1 enters OFFSET frozen and starts no calibration
void test_sequencer_los_start() {
  std::mt19937 rng(41);
  Driver d(20, false);
  d.reset();
  d.write(kRegSeqCtrl, kSeqEnable);
  d.write(kRegCmd, kCmdSeqStart);
  d.step();
  check(d.model.sequencer().step() == kSeqOffset && d.model.sequencer().frozen() &&
            !d.model.cal_busy(),
        "start with los at 1 enters OFFSET frozen");
  d.los_off(rng);
  check(d.model.sequencer().step() == kSeqOffset && !d.model.sequencer().frozen() &&
            d.model.cal_busy(),
        "OFFSET restarts and calibrates once los falls");
}

// OFFSET that ends with the calibration keeps SEQ_DONE in compare
void test_sequencer_calibration_end() {
  std::mt19937 rng(43);
  Driver d(20, false);
  d.reset();
  d.los_off(rng);
  d.write(kRegCalWords, 20);
  d.write(kRegSeqLen0, 10);
  d.write(kRegSeqLen0 + 4, 2);
  d.write(kRegSeqLen0 + 8, 2);
  d.write(kRegIrqEnable, 1u << kIrqSeqDone);
  d.write(kRegSeqCtrl, kSeqEnable);
  d.valid = true;
  d.write(kRegCmd, kCmdSeqStart);
  for (int i = 0; i < 60 && d.model.sequencer().step() != kSeqTrack; ++i) d.step();
  d.step();
  d.step();
  d.valid = false;
  check(d.model.sequencer().step() == kSeqTrack && d.model.loops_exact() && d.out.irq_known &&
            d.out.irq,
        "SEQ_DONE compared after an OFFSET that ends with its calibration");
}

// ----------------------------------------------------------------------------
// Timing bias during bring-up
// ----------------------------------------------------------------------------
// Two models take the same words, one of them with TIMING_BIAS at 0. The bias
// enable of every cycle is compared with one formed from the words driven, and
// the difference of the two integrals may step only by B_e, and only for a
// token whose bias was formed in a cycle with that enable or with a code
// toward which the bias points.

// B_e = floor(B x M / 128), M = CAL_AMPL.AMPL or 128 while VALID is 0
int expected_bias(int bias, uint32_t cal_ampl) {
  const int scale =
      (cal_ampl & kCalAmplValid) ? static_cast<int>(cal_ampl & kCalAmplMask) : kUnity;
  const int product = bias * scale;
  return product >= 0 ? product / kUnity : -((-product + kUnity - 1) / kUnity);
}

// B > 0 below code 64, or B < 0 above it
bool points_toward_mid(int bias, int code) {
  return (bias > 0 && code < kPhaseMid) || (bias < 0 && code > kPhaseMid);
}

struct BiasBench {
  // Expectation of one cycle
  struct Held {
    bool valid = false;
    int step = kSeqIdle;
    bool start = false;  // bias enable from the step and its count
    int code = kPhaseMid;
    bool bias = false;  // a token formed in this cycle takes B_e
    int scaled = 0;
  };

  Driver biased;
  Driver plain;
  std::mt19937 rng;
  std::vector<uint64_t> words;
  std::vector<Held> held;  // by cycle
  int previous_step = kSeqIdle;
  uint64_t ffe_entry = 0;
  uint32_t ffe_length = kSeqLenReset[2];
  bool enable = false;
  bool dfe;
  int bias_value;  // TIMING_BIAS of the biased model
  int sample = 0;  // every lane takes it, or +-40 at random while 0
  bool exact = false;  // predict each token, for a sequencer run with los low
  bool bias_last = false;
  int scaled_last = 0;
  int64_t difference_last = 0;

  // Since the last clear
  int cycles[kSeqTrack + 1] = {};
  int acting[kSeqTrack + 1] = {};
  uint64_t first_ffe_bias = 0;
  bool moved = false;
  int errors = 0;
  std::string first_error;

  // Predicted tokens since the last clear, by the step in which each was formed
  int early_tokens[kSeqTrack + 1] = {};  // before the start point
  int64_t early_change = 0;
  int early_code_low = INT_MAX;
  int early_code_high = INT_MIN;
  int late_tokens = 0;
  int64_t late_change = 0;

  BiasBench(bool dfe, uint32_t seed)
      : biased(20, dfe), plain(20, dfe), rng(seed), dfe(dfe), bias_value(timing_bias_reset(dfe)) {}

  void clear() {
    for (int s = kSeqIdle; s <= kSeqTrack; ++s) cycles[s] = acting[s] = early_tokens[s] = 0;
    first_ffe_bias = 0;
    moved = false;
    errors = 0;
    first_error.clear();
    early_change = late_change = 0;
    late_tokens = 0;
    early_code_low = INT_MAX;
    early_code_high = INT_MIN;
  }

  void error(const std::string& what) {
    if (errors++ == 0) first_error = what;
  }

  // Whether a token is applied at the end of cycle now, from the word on the
  // port in cycle now - D - 2 and the steps since its selection. Returns false
  // for a word selected in TRACK, whose cadence the bench does not follow.
  bool token_applied(uint64_t now, bool& token) const {
    const uint64_t delay = (dfe ? kErrDfe : kErrFfe) + 2;
    token = false;
    if (now < delay || !held[now - delay].valid) return true;
    const uint64_t selected = now - delay + 2;
    for (uint64_t c = selected; c <= now; ++c)
      if (held[c].step < kSeqTiming) return true;
    if (held[selected].step == kSeqTrack) return false;
    token = true;
    return true;
  }

  // One cycle, with a write access while psel is 1
  void cycle(bool psel = false, bool penable = false, uint32_t addr = 0, uint32_t data = 0,
             uint32_t plain_data = 0) {
    const uint64_t now = biased.model.cycle();
    const int step = biased.model.sequencer().step();
    const int code = biased.model.timing().phase_code();
    if (step == kSeqFfe && previous_step != kSeqFfe) ffe_entry = now;
    previous_step = step;

    // Words in two of every three cycles
    const bool valid = now % 3 != 0;
    if (valid) {
      for (int& x : biased.samples)
        x = sample ? sample : (std::uniform_int_distribution<int>(0, 1)(rng) ? 40 : -40);
      words.push_back(now);
    }
    plain.samples = biased.samples;
    biased.valid = plain.valid = valid;
    biased.step(psel, penable, psel, addr, data);
    plain.step(psel, penable, psel, addr, plain_data);

    // Count of the step: words on the port from cycle s - 1 to cycle now - 2
    const long count = std::count_if(words.begin(), words.end(), [&](uint64_t t) {
      return t + 1 >= ffe_entry && t + 2 <= now;
    });
    bool expected = !enable || step == kSeqDfe || step == kSeqTrack;
    if (enable && step == kSeqFfe)
      expected = count >= static_cast<long>(ffe_length >> LqSequencer::bias_start_log(dfe));
    const bool bias = biased.model.controls().bias_en;
    if (bias != expected)
      error("cycle " + std::to_string(now) + " step " + std::to_string(step) + " count " +
            std::to_string(count) + ": bias " + std::to_string(bias));
    ++cycles[step];
    if (bias) ++acting[step];
    if (step == kSeqFfe && bias && !first_ffe_bias) first_ffe_bias = now;

    // Expectation of the cycle
    if (held.size() <= now) held.resize(now + 1);
    Held& entry = held[now];
    entry.valid = valid;
    entry.step = step;
    entry.start = expected;
    entry.code = code;
    entry.bias = expected || points_toward_mid(bias_value, code);
    entry.scaled = entry.bias ? expected_bias(bias_value, biased.model.cal_ampl()) : 0;

    // A code write clears both integrals at the end of its access cycle
    const int64_t difference = static_cast<int64_t>(biased.model.timing().integral()) -
                               plain.model.timing().integral();
    if (psel && penable && addr == kRegPhaseCode) {
      if (biased.model.timing().integral() != 0 || plain.model.timing().integral() != 0)
        error("cycle " + std::to_string(now) + ": integral kept over a code write");
      difference_last = 0;
      bias_last = entry.bias;
      scaled_last = entry.scaled;
      return;
    }

    // A token registered in cycle now - 1 is applied at the end of this one
    const int64_t change = difference - difference_last;
    if (change != 0 && (!bias_last || change != scaled_last))
      error("cycle " + std::to_string(now) + ": integral moved by " + std::to_string(change));
    if (change != 0) moved = true;
    difference_last = difference;
    bias_last = entry.bias;
    scaled_last = entry.scaled;

    // Every token predicted
    bool token = false;
    if (!exact || !token_applied(now, token)) return;
    const int64_t want = token ? held[now - 1].scaled : 0;
    if (change != want)
      error("cycle " + std::to_string(now) + ": integral moved by " + std::to_string(change) +
            ", expected " + std::to_string(want));
    if (!token) return;
    const Held& formed = held[now - 1];
    if (formed.start) {
      ++late_tokens;
      late_change += change;
    } else {
      ++early_tokens[formed.step];
      early_change += change;
      early_code_low = std::min(early_code_low, formed.code);
      early_code_high = std::max(early_code_high, formed.code);
    }
  }

  // Writes both models, each with its own data
  void write(uint32_t addr, uint32_t data, uint32_t plain_data) {
    cycle(true, false, addr, data, plain_data);
    cycle(true, true, addr, data, plain_data);
    if (biased.out.pslverr || plain.out.pslverr)
      error("write of " + std::to_string(addr) + " refused");
    if (addr == kRegSeqCtrl) enable = data & kSeqEnable;
    if (addr == kRegSeqLen0 + 8) ffe_length = data;
  }
  void write(uint32_t addr, uint32_t data) { write(addr, data, data); }

  void run(int count) {
    for (int i = 0; i < count; ++i) cycle();
  }

  // Runs until the step is held, at most limit cycles
  bool run_to(int step, int limit = 400) {
    for (int i = 0; i < limit && biased.model.sequencer().step() != step; ++i) cycle();
    return biased.model.sequencer().step() == step;
  }

  // Both models out of reset with signal, short steps, and slow gains that
  // keep the phase off the rails, where the integral can hold
  void prepare(uint32_t seed, uint32_t timing_length, uint32_t ffe_length) {
    std::mt19937 rng(seed);
    std::mt19937 rng_plain = rng;
    biased.reset();
    plain.reset();
    biased.los_off(rng);
    plain.los_off(rng_plain);
    write(kRegCalWords, 2);
    write(kRegCalShift, 14);
    write(kRegSeqLen0, 20);
    write(kRegSeqLen0 + 4, timing_length);
    write(kRegSeqLen0 + 8, ffe_length);
    if (dfe) write(kRegSeqLen0 + 12, 4);
    write(kRegTimingGain, 0xFFFF);
    write(kRegTimingBias, static_cast<uint32_t>(bias_value) & 0xFFF, 0);
  }

  // A short loss of signal: true when the sequencer restarts at TIMING
  bool lose_signal(bool& frozen) {
    write(kRegLosOn, 1000000);
    write(kRegLosOn, 0);
    for (int i = 0; i < 100 && !biased.model.sequencer().frozen(); ++i) cycle();
    frozen = biased.model.sequencer().frozen();
    for (int i = 0; i < 100 && biased.model.sequencer().frozen(); ++i) cycle();
    return biased.model.sequencer().step() == kSeqTiming;
  }

  // Cycle of the port word that completes count words from cycle first on
  uint64_t word_at(uint64_t first, uint32_t count) const {
    for (uint64_t t : words)
      if (t >= first && --count == 0) return t;
    return 0;
  }
};

void test_sequencer_bias(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  BiasBench b(dfe, dfe ? 53 : 51);
  // Three words before the bias in both variants
  b.prepare(dfe ? 55 : 54, 3, dfe ? 31 : 7);

  // Software mode, with timing recovery running
  b.write(kRegAdaptCtrl, kAdaptRun | kAdaptLevel);
  b.write(kRegTimingCtrl, kTimingRun);
  b.clear();
  b.run(60);
  check(b.errors == 0 && b.acting[kSeqIdle] == b.cycles[kSeqIdle] && b.moved,
        "bias acts in every cycle in software mode" + tag, b.first_error);
  b.write(kRegTimingCtrl, 0);
  b.write(kRegAdaptCtrl, kAdaptCtrlReset);

  // Bring-up with an odd SEQ_LEN_FFE
  b.write(kRegSeqCtrl, kSeqEnable);
  b.run(4);
  b.clear();
  b.write(kRegCmd, kCmdSeqStart);
  bool reached = b.run_to(kSeqTrack);
  const uint64_t ffe_entry = b.ffe_entry;
  b.run(30);
  check(reached && b.errors == 0, "bias enable in every cycle of a bring-up" + tag, b.first_error);
  check(b.cycles[kSeqIdle] > 0 && b.cycles[kSeqOffset] > 0 && b.cycles[kSeqTiming] > 0 &&
            b.acting[kSeqIdle] + b.acting[kSeqOffset] + b.acting[kSeqTiming] == 0,
        "no bias in IDLE, OFFSET and TIMING" + tag);
  check(b.first_ffe_bias == b.word_at(ffe_entry - 1, 3) + 2 && b.first_ffe_bias > ffe_entry,
        "bias from the cycle after the third FFE word is counted" + tag,
        std::to_string(b.first_ffe_bias) + " entry " + std::to_string(ffe_entry));
  check(b.acting[kSeqTrack] == b.cycles[kSeqTrack] && b.cycles[kSeqTrack] > 0 &&
            (!dfe || (b.cycles[kSeqDfe] > 0 && b.acting[kSeqDfe] == b.cycles[kSeqDfe])),
        "bias in DFE and TRACK" + tag);
  check(b.moved, "bias reaches the integral" + tag);

  // Loss of signal from TRACK restarts at TIMING with a new count
  b.clear();
  bool frozen = false;
  const bool restarted = b.lose_signal(frozen);
  const int track_cycles = b.cycles[kSeqTrack];
  reached = b.run_to(kSeqTrack);
  const uint64_t restart_entry = b.ffe_entry;
  b.run(10);
  check(frozen && restarted && reached && b.errors == 0 && track_cycles > 0,
        "bias after a restart from TRACK" + tag, b.first_error);
  check(b.cycles[kSeqTiming] > 0 && b.acting[kSeqTiming] == 0 &&
            b.first_ffe_bias == b.word_at(restart_entry - 1, 3) + 2 &&
            b.first_ffe_bias > restart_entry,
        "restart holds the bias off in TIMING and the start of FFE" + tag);

  // SEQ_LEN_FFE of 0 and 1: the bias acts in the whole step
  for (uint32_t length : {0u, 1u}) {
    const std::string name = " with SEQ_LEN_FFE " + std::to_string(length) + tag;
    b.write(kRegSeqLen0 + 8, length);
    b.clear();
    b.write(kRegCmd, kCmdSeqStart);
    reached = b.run_to(kSeqOffset) && b.run_to(kSeqTrack);
    b.run(4);
    check(reached && b.errors == 0 && b.cycles[kSeqFfe] > 0 &&
              b.acting[kSeqFfe] == b.cycles[kSeqFfe] && b.first_ffe_bias == b.ffe_entry,
          "bias from the first FFE cycle" + name, b.first_error);
  }

  // A lower SEQ_LEN_FFE acts from the cycle after its access cycle
  b.write(kRegSeqLen0 + 8, dfe ? 240 : 60);
  b.clear();
  b.write(kRegCmd, kCmdSeqStart);
  reached = b.run_to(kSeqOffset) && b.run_to(kSeqFfe);
  b.run(15);
  const bool early = b.first_ffe_bias != 0;
  b.write(kRegSeqLen0 + 8, 16);
  const uint64_t access = b.biased.model.cycle() - 1;
  b.run(4);
  check(reached && !early && b.errors == 0 && b.first_ffe_bias == access + 1,
        "bias from the cycle after a SEQ_LEN_FFE write" + tag, b.first_error);

  // EN at 0 returns to software mode
  b.write(kRegSeqCtrl, 0);
  b.clear();
  b.run(10);
  check(b.errors == 0 && b.cycles[kSeqIdle] == 10 && b.acting[kSeqIdle] == 10,
        "bias acts once SEQ_CTRL.EN is 0" + tag, b.first_error);
  check(b.biased.model.loops_exact() && b.biased.model.timing().rails() == 0,
        "bias bench exact and off the rails" + tag);
}

// Bias before the start point, from a code written on either side of 64 and
// at 64
void test_sequencer_bias_toward_mid(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  for (int code : {40, 90, kPhaseMid}) {
    const std::string name = " at code " + std::to_string(code) + tag;
    BiasBench b(dfe, (dfe ? 71 : 70) + code);
    b.prepare(dfe ? 59 : 58, 24, 64);
    // Equal samples give a detector sum of 0, so the code stays at 64 unless a bias acts
    if (code == kPhaseMid) b.sample = 40;

    // Code written in IDLE, where timing does not run
    b.write(kRegSeqCtrl, kSeqEnable);
    b.write(kRegPhaseCode, static_cast<uint32_t>(code));
    check(b.errors == 0 && b.biased.model.timing().phase_code() == code &&
              b.plain.model.timing().phase_code() == code,
          "PHASE_CODE written before the start" + name, b.first_error);

    // Bring-up
    b.clear();
    b.exact = true;
    b.write(kRegCmd, kCmdSeqStart);
    bool reached = b.run_to(kSeqTrack, 1000);
    b.run(30);
    b.exact = false;
    const bool toward = points_toward_mid(b.bias_value, code);
    auto on_side = [&]() {
      if (code < kPhaseMid) return b.early_code_high < kPhaseMid;
      if (code > kPhaseMid) return b.early_code_low > kPhaseMid;
      return b.early_code_low == code && b.early_code_high == code;
    };
    int scaled = expected_bias(b.bias_value, b.biased.model.cal_ampl());
    int tokens = b.early_tokens[kSeqTiming] + b.early_tokens[kSeqFfe];
    int64_t want = toward ? static_cast<int64_t>(tokens) * scaled : 0;
    check(reached && b.errors == 0, "integral of every token of a bring-up" + name,
          b.first_error);
    check(b.early_tokens[kSeqTiming] > 0 && b.early_tokens[kSeqFfe] > 0 && on_side() &&
              b.early_tokens[kSeqIdle] + b.early_tokens[kSeqOffset] == 0,
          "tokens in TIMING and the early FFE step" + name,
          std::to_string(b.early_tokens[kSeqTiming]) + " " +
              std::to_string(b.early_tokens[kSeqFfe]) + " codes " +
              std::to_string(b.early_code_low) + " to " + std::to_string(b.early_code_high));
    check(b.early_change == want,
          (toward ? "bias before the start point" : "no bias before the start point") + name,
          std::to_string(tokens) + " tokens, difference " + std::to_string(b.early_change) +
              ", expected " + std::to_string(want));
    check(b.late_tokens > 0 && b.late_change != 0, "bias from the start point on" + name);
    check(b.biased.model.loops_exact() && b.biased.model.timing().rails() == 0,
          "bias bench exact and off the rails" + name);

    // Loss of signal restarts at TIMING with the code where it was
    if (code == kPhaseMid) continue;
    bool frozen = false;
    const bool restarted = b.lose_signal(frozen);
    b.clear();
    b.exact = true;
    reached = b.run_to(kSeqTrack, 1000);
    b.run(10);
    b.exact = false;
    scaled = expected_bias(b.bias_value, b.biased.model.cal_ampl());
    tokens = b.early_tokens[kSeqTiming] + b.early_tokens[kSeqFfe];
    want = toward ? static_cast<int64_t>(tokens) * scaled : 0;
    check(frozen && restarted && reached && b.errors == 0 && b.early_tokens[kSeqTiming] > 0 &&
              b.early_tokens[kSeqFfe] > 0 && on_side() && b.early_change == want,
          (toward ? "bias after a restart" : "no bias after a restart") + name,
          b.first_error + " " + std::to_string(tokens) + " tokens, difference " +
              std::to_string(b.early_change) + ", expected " + std::to_string(want) +
              ", codes " + std::to_string(b.early_code_low) + " to " +
              std::to_string(b.early_code_high));
    check(b.biased.model.loops_exact() && b.biased.model.timing().rails() == 0,
          "bias bench exact and off the rails after a restart" + name);
  }
}

// ----------------------------------------------------------------------------
// Monitor window and PRBS checker at the registers
// ----------------------------------------------------------------------------
void test_monitor_cycles(bool dfe) {
  const std::string tag = dfe ? " dfe" : " ffe";
  const uint64_t delay = dfe ? kErrDfe : kErrFfe;
  std::mt19937 rng(dfe ? 33 : 31);
  Driver d(20, dfe);
  d.reset();
  check(d.read(kRegMonWindow) == 4096 && d.read(kRegMonCtrl) == 0, "monitor reset values" + tag);
  check(d.write(kRegMonWindow, 0), "MON_WINDOW 0 refused" + tag);
  d.write(kRegMonWindow, 3);
  d.write(kRegMonCtrl, 1);

  // Three words make one window, with cold levels
  uint64_t power[4] = {};
  uint32_t count[4] = {};
  d.model.set_word_hook([&](const LqWord& word) {
    const int lane = static_cast<int>(word.index % 20);
    const int level = word.levels[lane];
    const int64_t e = word.yhat[lane] - kLevelInitReset[level];
    power[level] += static_cast<uint64_t>(e * e);
    ++count[level];
  });
  d.word(rng);
  d.word(rng);
  const uint64_t t = d.word(rng);
  d.model.set_word_hook(nullptr);
  check(d.read_at(t + delay + 2, kRegMonCount) == 0, "MON_COUNT before t + D + 3" + tag);
  check(d.read_at(t + delay + 4, kRegMonCount) == 1, "MON_COUNT from t + D + 3" + tag);
  bool match = true;
  for (int s = 0; s < 4; ++s)
    match &= d.read(kRegErrPow0Lo + 8 * s) == static_cast<uint32_t>(power[s]) &&
             d.read(kRegErrCnt0 + 4 * s) == count[s];
  check(match, "ERRPOW and ERRCNT of the window" + tag);

  // PRBS31 levels on the input come out P symbols later
  static const int sample_of_level[4] = {-60, -20, 20, 60};
  uint64_t lfsr = 0x1234567;
  d.write(kRegPrbsCtrl, 1);
  d.write(kRegIrqEnable, 1u << kIrqPrbsErr);
  auto send = [&](bool flip) {
    std::vector<uint8_t> levels = prbs_levels(lfsr, 20);
    if (flip) levels[7] ^= 1;
    for (int n = 0; n < 20; ++n) d.samples[n] = sample_of_level[levels[n]];
    d.valid = true;
    const uint64_t cycle = d.model.cycle();
    d.step();
    d.valid = false;
    return cycle;
  };
  for (int w = 0; w < 12; ++w) send(false);
  d.idle_until(d.model.cycle() + 12);
  check(d.read(kRegPrbsStatus) == 1 && d.read(kRegPrbsErrLo) == 0, "PRBS lock on a clean stream" + tag);
  const uint64_t u = send(true) + d.model.latency();
  for (int w = 0; w < 3; ++w) send(false);
  d.idle_until(u + 4);
  d.step();
  check(!d.out.irq, "PRBS_ERR not before u + 5" + tag);
  d.step();
  check(d.out.irq, "PRBS_ERR from u + 5" + tag);
  check(d.read(kRegPrbsErrLo) == 3 && d.read(kRegPrbsErrHi) == 0, "one bit error counts three" + tag);
  check(!d.write(kRegCmd, kCmdPrbsClear) && d.read(kRegPrbsErrLo) == 0, "PRBS_CLEAR" + tag);
  check(d.model.prbs_exact(), "PRBS state exact" + tag);

  // Lock falls while the checker is off, without words
  d.idle_until(d.model.cycle() + 12);
  check(d.read(kRegPrbsStatus) == 1, "lock held without words" + tag);
  d.write(kRegPrbsCtrl, 0);
  d.idle_until(d.model.cycle() + 4);
  check(d.read(kRegPrbsStatus) == 0 && d.model.prbs_exact(), "lock falls with PRBS_CTRL.EN 0" + tag);

  // The bit history runs while EN is 0, so the checker locks on the next four words
  for (int w = 0; w < 6; ++w) send(false);
  d.write(kRegPrbsCtrl, 1);
  for (int w = 0; w < 4; ++w) send(false);
  d.idle_until(d.model.cycle() + 12);
  check(d.read(kRegPrbsStatus) == 1 && d.read(kRegPrbsErrLo) == 0,
        "history advances while EN is 0" + tag);

  // EN falling in the output cycle u of the word or one cycle later. Input
  // lane 0 leaves as output lane 2 and keeps its three checks in one word.
  // Lock and run start again in the first cycle with EN at 0, so the word
  // lands unlocked and is not counted in either case.
  auto send_error = [&]() {
    std::vector<uint8_t> levels = prbs_levels(lfsr, 20);
    levels[0] ^= 1;
    for (int n = 0; n < 20; ++n) d.samples[n] = sample_of_level[levels[n]];
    d.valid = true;
    const uint64_t cycle = d.model.cycle();
    d.step();
    d.valid = false;
    return cycle + d.model.latency();
  };
  for (bool held : {false, true}) {
    const std::string when = held ? " EN 1 in u" : " EN 0 in u";
    d.write(kRegPrbsCtrl, 1);
    for (int w = 0; w < 8; ++w) send(false);
    d.idle_until(d.model.cycle() + 12);
    d.write(kRegCmd, kCmdPrbsClear);
    const uint64_t word_u = send_error();
    d.write_at(held ? word_u : word_u - 1, kRegPrbsCtrl, 0);
    d.idle_until(word_u + 3);
    const bool before = !d.model.prbs().lock && d.model.prbs().count == 0;
    d.step();
    const bool at_u4 = !d.model.prbs().lock && d.model.prbs().count == 0;
    d.step();
    const bool at_u5 = !d.model.prbs().lock;
    check(before && at_u4 && at_u5, "PRBS word of cycle u" + when + tag,
          std::to_string(before) + std::to_string(at_u4) + std::to_string(at_u5));
    check(d.read(kRegPrbsErrLo) == 0, "PRBS_ERR_LO" + when + tag);
  }
}

}  // namespace

int main() {
  test_arithmetic();
  test_adapt_arithmetic();
  test_timing_arithmetic();
  test_calibration_arithmetic();
  test_monitor_arithmetic();
  test_sequencer_controls();
  for (bool dfe : {false, true})
    for (int lanes : {20, 30, 160}) test_datapath(lanes, dfe, 11 + lanes);
  test_timing(false);
  test_timing(true);
  test_reset_reads(false);
  test_reset_reads(true);
  for (bool dfe : {false, true}) {
    test_adapt_cycles(dfe);
    test_timing_cycles(dfe);
    test_sequencer_cycles(dfe);
    test_monitor_cycles(dfe);
  }
  test_calibration_blocks();
  test_sequencer_los_start();
  test_sequencer_calibration_end();
  test_sequencer_bias(false);
  test_sequencer_bias(true);
  test_sequencer_bias_toward_mid(false);
  test_sequencer_bias_toward_mid(true);
  test_calibration_cycles(false);
  test_calibration_cycles(true);
  test_los_write_cycle();
  test_los_window_write();
  for (uint32_t seed = 1; seed <= 20; ++seed) {
    test_calibration(20, 6000, 10, seed);
    test_calibration(160, 1000, 10, seed);
  }
  for (uint32_t seed = 1; seed <= 4; ++seed) test_calibration(160, 0, 0, seed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
