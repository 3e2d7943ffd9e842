// ============================================================================
// lq_tic_model_test.cpp : self-checks of the lq_tic reference model
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "lq_tic_model.h"

using namespace tic;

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

template <class A, class B>
void check_equal(const A& seen, const B& expected, const std::string& name) {
  check(static_cast<long long>(seen) == static_cast<long long>(expected), name,
        "seen " + std::to_string(static_cast<long long>(seen)) + " expected " +
            std::to_string(static_cast<long long>(expected)));
}

template <class V>
void check_vector(const V& seen, const std::vector<long long>& expected, const std::string& name) {
  bool same = seen.size() == expected.size();
  std::string text = "seen";
  for (size_t i = 0; i < seen.size(); ++i) {
    text += " " + std::to_string(static_cast<long long>(seen[i]));
    if (same && static_cast<long long>(seen[i]) != expected[i]) same = false;
  }
  text += " expected";
  for (long long value : expected) text += " " + std::to_string(value);
  check(same, name, text);
}

Size size_of(int lanes, int subadcs) {
  Size size;
  size.lanes = lanes;
  size.subadcs = subadcs;
  return size;
}

Errors errors_of(const std::vector<long long>& offset, const std::vector<long long>& gain,
                 const std::vector<long long>& skew) {
  Errors errors;
  errors.offset.assign(offset.begin(), offset.end());
  errors.gain.assign(gain.begin(), gain.end());
  errors.skew.assign(skew.begin(), skew.end());
  errors.pair.assign(offset.size(), 0);
  return errors;
}

// ----------------------------------------------------------------------------
// Arithmetic, worked by hand
// ----------------------------------------------------------------------------
void test_sizes() {
  const Size shipped = size_of(160, 16);
  const Size small = size_of(32, 16);
  const Size proof = size_of(8, 4);
  check_equal(shipped.g(), 3, "size shipped G");
  check_equal(shipped.q(), 4, "size shipped Q");
  check_equal(shipped.update_latency(), 80, "size shipped T_U");
  check_equal(small.g(), 1, "size tic32 G");
  check_equal(proof.q(), 2, "size tic8 Q");
  check_equal(proof.update_latency(), 32, "size tic8 T_U");
  check_equal(size_of(48, 16).g(), 1, "size N 3 G");
  check_equal(size_of(16, 16).g(), 0, "size N 1 G");
}

void test_sums() {
  const Size size = size_of(8, 4);
  const int8_t word[8] = {10, -20, 63, -64, 0, 5, -5, 1};
  Sums sums;
  sums.clear(4);
  add_word(size, word, 3, sums);
  check_vector(sums.s1, {10, -15, 58, -63}, "sums S1");
  check_vector(sums.s2, {10, 25, 68, 65}, "sums S2");
  check_vector(sums.s3, {71, 35, 93, 133}, "sums S3");
  check_vector(sums.fs, {0, 0, 1, 1}, "sums FS");

  // Second word: lane 0 pairs with lane 7 of the first
  const int8_t next[8] = {-64, 0, 0, 0, 0, 0, 0, 63};
  add_word(size, next, word[7], sums);
  check_vector(sums.s1, {-54, -15, 58, 0}, "sums S1 two words");
  check_vector(sums.s3, {71 + 65 + 0, 35 + 64, 93, 133 + 63}, "sums S3 two words");
  check_vector(sums.fs, {1, 0, 1, 2}, "sums FS two words");
}

void test_means() {
  const Size size = size_of(8, 4);
  Sums sums;
  sums.clear(4);
  sums.s1 = {10, -15, 58, -63};
  sums.s2 = {10, 25, 68, 65};
  sums.s3 = {71, 35, 93, 133};
  // WL 4 and G 1: m = S x 256 / 32
  const Means means = window_means(size, sums, 4);
  check_vector(means.m1, {80, -120, 464, -504}, "means m1");
  check_vector(means.m2, {80, 200, 544, 520}, "means m2");
  check_vector(means.m3, {568, 280, 744, 1064}, "means m3");
  check_equal(means.mean2, 336, "means mean2");
  check_equal(means.mean3, 664, "means mean3");

  // Floor of negative sums: WL 10 and G 3 give S x 256 / 8192
  const Size shipped = size_of(160, 16);
  Sums floors;
  floors.clear(16);
  floors.s1[0] = -1;
  floors.s1[1] = 31;
  floors.s1[2] = 32;
  floors.s1[3] = -33;
  floors.s2[0] = 95;
  floors.s2[1] = 1;
  const Means shifted = window_means(shipped, floors, 10);
  check_equal(shifted.m1[0], -1, "means floor of -1/32");
  check_equal(shifted.m1[1], 0, "means floor of 31/32");
  check_equal(shifted.m1[2], 1, "means 32/32");
  check_equal(shifted.m1[3], -2, "means floor of -33/32");
  check_equal(shifted.m2[0], 2, "means m2 95/32");
  // mean2 = floor((2 + 0) / 16)
  check_equal(shifted.mean2, 0, "means mean2 floor");
}

void test_errors() {
  Means means;
  means.m1 = {80, -120, 464, -504};
  means.m2 = {80, 200, 544, 520};
  means.m3 = {568, 280, 744, 1064};
  means.mean2 = 336;
  means.mean3 = 664;
  const Errors errors = window_errors(means);
  check_vector(errors.offset, {-80, 120, -464, 504}, "errors eO");
  check_vector(errors.gain, {256, 136, -208, -184}, "errors eG");
  check_vector(errors.pair, {-16704, 2240, 5952, 8512}, "errors P");
  check_vector(errors.skew, {18944, 3712, 2560, -25216}, "errors eT");
}

void test_updates() {
  const Size size = size_of(8, 4);
  Loops loops;

  // Acquisition with sO 6, sG 5, sT 1 from zero
  loops.clear(4);
  Errors errors = errors_of({-80, 120, -464, 504}, {256, 136, -208, -184},
                            {18944, 3712, 2560, -25216});
  Steps steps{6, 5, 1};
  UpdateResult result = apply_update(size, errors, steps, 7, false, 8, loops);
  check_vector(loops.acc[kOffset], {-5120, 7680, -29696, 32256}, "update offset acc");
  check_vector(loops.acc[kGain], {32768, 17408, -26624, -23552}, "update gain acc");
  check_vector(loops.acc[kSkew], {1024, 1024, 1024, -3072}, "update skew acc, cT 1024");
  check_vector(loops.code[kOffset], {-1, 2, -7, 8}, "update offset codes");
  check_vector(loops.code[kGain], {8, 4, -6, -6}, "update gain codes");
  check_vector(loops.code[kSkew], {0, 0, 0, -1}, "update skew codes");
  check(result.moved_more, "update moved more than one");
  check_equal(result.rails, 0, "update no rail");

  // Floors of small errors, gain rounded to 2^Q, common parts
  loops.clear(4);
  errors = errors_of({-1, 1, -9, 7}, {3, -3, 1, -1}, {0, 0, 0, 0});
  steps = Steps{15, 13, 8};
  apply_update(size, errors, steps, 7, false, 8, loops);
  check_vector(loops.acc[kOffset], {-1, 0, -2, 0}, "update offset floor");
  check_vector(loops.acc[kGain], {2, -2, 2, -2}, "update gain 2^Q and cG -2");
  check_vector(loops.acc[kSkew], {0, 0, 0, 0}, "update skew sign 0");

  // Skew step 2^(12 - 8) = 16, common part 8
  loops.clear(4);
  errors = errors_of({0, 0, 0, 0}, {0, 0, 0, 0}, {5, 1, -3, 0});
  apply_update(size, errors, steps, 4, false, 8, loops);
  check_vector(loops.acc[kSkew], {12, 12, -20, -4}, "update skew steps, cT 4");
  check_vector(loops.acc[kOffset], {0, 0, 0, 0}, "update offset loop off");

  // Saturation of the update and limit of the accumulator
  loops.clear(4);
  loops.acc[kOffset][2] = 258000;
  errors = errors_of({65535, -65536, 12, 0}, {0, 0, 0, 0}, {0, 0, 0, 0});
  result = apply_update(size, errors, Steps{0, 0, 0}, 1, false, 8, loops);
  check_vector(loops.acc[kOffset], {258048, -258048, 258048, 0}, "update limits");
  check_equal(result.rails, kIntRailOffset, "update offset rail");
  check_equal(saturate_update(int64_t(65535) * 4096), kUpdateMax, "update saturation high");
  check_equal(saturate_update(int64_t(-65536) * 4096), kUpdateMin, "update saturation low");

  // Rate limit: MAX_STEP for offset and gain, 1 for skew
  loops.clear(4);
  for (int trim = 0; trim < kTrims; ++trim) loops.acc[trim] = {40 * 4096, -40 * 4096, 3 * 4096, 0};
  errors = errors_of({0, 0, 0, 0}, {0, 0, 0, 0}, {0, 0, 0, 0});
  apply_update(size, errors, Steps{0, 0, 8}, 7, false, 5, loops);
  check_vector(loops.code[kOffset], {5, -5, 3, 0}, "update offset rate limit");
  check_vector(loops.code[kGain], {5, -5, 3, 0}, "update gain rate limit");
  check_vector(loops.code[kSkew], {1, -1, 1, 0}, "update skew rate limit");

  // Tracking hysteresis: a code moves only half a code past the rounding point
  loops.clear(4);
  loops.code[kOffset] = {2, 2, -2, 0};
  loops.acc[kOffset] = {2 * 4096 + 4095, 2 * 4096 + 4096, -2 * 4096 - 4096, 2047};
  apply_update(size, errors, Steps{0, 0, 8}, 1, true, 8, loops);
  check_vector(loops.code[kOffset], {2, 3, -3, 0}, "update tracking hysteresis");
  loops.code[kOffset] = {2, 2, -2, 0};
  loops.acc[kOffset] = {2 * 4096 + 4095, 2 * 4096 + 4096, -2 * 4096 - 4096, 2048};
  apply_update(size, errors, Steps{0, 0, 8}, 1, false, 8, loops);
  check_vector(loops.code[kOffset], {3, 3, -3, 1}, "update acquisition rounding");

  // Rounding: r = floor((a + 2048) / 4096)
  check_equal(round_code(2047), 0, "round 2047");
  check_equal(round_code(2048), 1, "round 2048");
  check_equal(round_code(-2048), 0, "round -2048");
  check_equal(round_code(-2049), -1, "round -2049");
  check_equal(round_code(kAccLimit), 63, "round rail");
}

// Sums of gain and skew accumulators are kept by updates off the limits
void test_conservation() {
  const Size size = size_of(32, 16);
  std::mt19937 rng(7);
  Loops loops;
  loops.clear(16);
  bool kept = true;
  for (int round = 0; round < 200; ++round) {
    Errors errors;
    errors.offset.assign(16, 0);
    errors.pair.assign(16, 0);
    errors.gain.resize(16);
    errors.skew.resize(16);
    for (int k = 0; k < 16; ++k) {
      errors.gain[k] = static_cast<int>(rng() % 2001) - 1000;
      errors.skew[k] = static_cast<int>(rng() % 3) - 1;
    }
    apply_update(size, errors, Steps{6, 11, 3}, 6, false, 8, loops);
    long long gain = 0, skew = 0;
    for (int k = 0; k < 16; ++k) {
      gain += loops.acc[kGain][k];
      skew += loops.acc[kSkew][k];
    }
    if (gain != 0 || skew != 0) kept = false;
  }
  check(kept, "conservation of gain and skew sums");
}

// ----------------------------------------------------------------------------
// Port-level timing, worked by hand at 8 lanes
// ----------------------------------------------------------------------------
struct Driver {
  TicModel model;
  Pins pins;
  Ports ports;
  std::function<void(std::vector<int8_t>&)> fill;
  std::mt19937 rng{3};
  bool stream = true;

  Driver() : model(8, 4) {
    pins.adc_data.assign(8, 0);
    pins.rst_n = true;
  }

  const Ports& step() {
    pins.adc_valid = stream;
    if (stream) {
      if (fill)
        fill(pins.adc_data);
      else
        for (auto& value : pins.adc_data) value = static_cast<int8_t>(static_cast<int>(rng() % 128) - 64);
    }
    model.eval(pins, ports);
    model.clock(pins);
    return ports;
  }
  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }
  void run_until(uint64_t cycle) {
    while (model.cycle() < cycle) step();
  }
  // One cycle of rst_n and three cycles out of reset
  void reset() {
    pins.rst_n = false;
    step();
    pins.rst_n = true;
    run(3);
  }
  // Setup now, access in the next cycle; returns the access cycle
  uint64_t access(bool write, uint32_t address, uint32_t data, uint32_t* read = nullptr,
                  bool* error = nullptr) {
    pins.psel = true;
    pins.penable = false;
    pins.pwrite = write;
    pins.paddr = address;
    pins.pwdata = data;
    step();
    pins.penable = true;
    for (;;) {
      const uint64_t cycle = model.cycle();
      const Ports& out = step();
      if (out.pready) {
        if (read) *read = out.prdata;
        if (error) *error = out.pslverr;
        pins.psel = false;
        pins.penable = false;
        return cycle;
      }
    }
  }
  bool write(uint32_t address, uint32_t data) {
    bool error = false;
    access(true, address, data, nullptr, &error);
    return error;
  }
  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    access(false, address, 0, &value);
    return value;
  }
};

void test_reset_timing() {
  Driver driver;
  driver.pins.rst_n = false;
  check(!driver.step().pready, "reset pready low with rst_n");
  driver.pins.rst_n = true;
  check(!driver.step().pready, "reset pready low in the first cycle after rst_n rises");
  check(!driver.step().pready, "reset pready low in the second cycle");
  check(driver.step().pready, "reset pready high from the third cycle");

  check_equal(driver.model.peek(kRegCtrl), kCtrlRun, "reset CTRL");
  check_equal(driver.model.peek(kRegWindow), 7, "reset WINDOW");
  check_equal(driver.model.peek(kRegPhaseWindows), 0xFF2010, "reset PHASE_WINDOWS");
  check_equal(driver.model.peek(kRegStepAcq), 0x156, "reset STEP_ACQ");
  check_equal(driver.model.peek(kRegStepTrk), 0x478, "reset STEP_TRK");
  check_equal(driver.model.peek(kRegConfig), 4 | (8 << 16), "reset CONFIG");
  bool error = false;
  driver.model.peek(kRegCodeOffset0 + 16, &error);
  check(error, "map CODE_OFFSET4 unmapped at 4 sub-ADCs");
  driver.model.peek(kRegStatFs0 + 12, &error);
  check(!error, "map STAT_FS3 mapped");
  driver.model.peek(kRegId + 1, &error);
  check(error, "map unaligned address");
}

void test_window_timing() {
  Driver driver;
  driver.reset();
  const int latency = 32;

  // Stop, settle 2, window 16 words, one window per acquisition phase
  check(!driver.write(kRegCtrl, 0), "timing stop");
  check(!driver.write(kRegSettle, 2), "timing SETTLE");
  check(!driver.write(kRegWindow, 4), "timing WINDOW");
  check(!driver.write(kRegPhaseWindows, 0x010101), "timing PHASE_WINDOWS");
  check(!driver.write(kRegIntEnable, kIntMask), "timing INT_ENABLE");
  const uint64_t w = driver.access(true, kRegCtrl, kCtrlRun);

  check_equal(driver.model.state(), kIdle, "timing IDLE in w + 1");
  check_equal(driver.model.phase(), kPhaseIdle, "timing PHASE 0 in w + 1");
  driver.step();
  check_equal(driver.model.state(), kSettle, "timing SETTLE in w + 2");
  check_equal(driver.model.phase(), kPhaseOffset, "timing OFFSET in w + 2");
  driver.run(2);
  check_equal(driver.model.state(), kCollect, "timing COLLECT in w + 4");
  check_equal(driver.model.cycle(), w + 4, "timing cycle count");

  // Sixteen words from w + 4, last one in t = w + 19
  Sums expected;
  expected.clear(4);
  std::vector<int8_t> last_word(8, 0);
  int previous = 0;
  for (int i = 0; i < 16; ++i) {
    if (i == 0) previous = driver.pins.adc_data[7];
    driver.step();
    add_word(driver.model.size(), driver.pins.adc_data.data(), previous, expected);
    previous = driver.pins.adc_data[7];
  }
  const uint64_t t = w + 19;
  check_equal(driver.model.state(), kEstimate, "timing ESTIMATE in t + 1");
  check_equal(driver.model.last_word_cycle(), t, "timing last word in t");
  driver.run_until(t + 4);
  check_equal(driver.model.snapshots(), 0, "timing SNAPSHOTS 0 in t + 4");
  driver.step();
  check_equal(driver.model.snapshots(), 1, "timing SNAPSHOTS 1 in t + 5");
  check_vector(driver.model.snapshot().s1,
               std::vector<long long>(expected.s1.begin(), expected.s1.end()), "timing snapshot S1");
  check_vector(driver.model.snapshot().s3,
               std::vector<long long>(expected.s3.begin(), expected.s3.end()), "timing snapshot S3");

  // Codes and counts appear in t + T_U + 1
  const Means means = window_means(driver.model.size(), expected, 4);
  const Errors errors = window_errors(means);
  Loops loops;
  loops.clear(4);
  apply_update(driver.model.size(), errors, Steps{6, 5, 1}, 1, false, 8, loops);
  driver.run_until(t + latency);
  check_equal(driver.model.loops().acc[kOffset][1], loops.acc[kOffset][1], "timing acc in t + T_U");
  check_equal(driver.model.updates(), 0, "timing UPDATES 0 in t + T_U");
  check(driver.model.loops().code[kOffset] == std::vector<int>(4, 0), "timing codes 0 in t + T_U");
  driver.step();
  check(driver.model.loops().code[kOffset] == loops.code[kOffset], "timing codes in t + T_U + 1");
  check_equal(driver.model.updates(), 1, "timing UPDATES 1 in t + T_U + 1");
  check_equal(driver.model.phase(), kPhaseGain, "timing GAIN in t + T_U + 1");
  check_equal(driver.model.state(), kSettle, "timing SETTLE in t + T_U + 1");

  // GAIN, SKEW, then TRACK with its interrupt
  driver.run(2 * (2 + 16 + latency) + 4);
  check_equal(driver.model.phase(), kPhaseTrack, "timing TRACK after three windows");
  check((driver.model.int_status() & kIntTrack) != 0, "timing INT_STATUS.TRACK");
  check(driver.ports.irq, "timing irq");

  // W1C of TRACK while no set is pending clears it
  driver.write(kRegIntStatus, kIntTrack);
  check((driver.model.int_status() & kIntTrack) == 0, "timing TRACK cleared");
}

void test_tracking_decimation() {
  Driver driver;
  driver.reset();
  driver.write(kRegCtrl, 0);
  driver.write(kRegSettle, 0);
  driver.write(kRegWindow, 4);
  driver.write(kRegDecimate, 3);
  driver.write(kRegPhaseWindows, 0);
  const uint64_t w = driver.access(true, kRegCtrl, kCtrlRun);
  driver.step();
  check_equal(driver.model.phase(), kPhaseTrack, "decimate TRACK from w + 2");
  driver.step();
  check_equal(driver.model.state(), kCollect, "decimate COLLECT from w + 3 with SETTLE 0");
  // One word in three: the 16th sampled word is the 48th eligible one
  driver.run(47);
  check_equal(driver.model.state(), kCollect, "decimate COLLECT after 47 words");
  driver.step();
  check_equal(driver.model.state(), kEstimate, "decimate ESTIMATE after 48 words");
  check_equal(driver.model.last_word_cycle(), w + 50, "decimate last word");

  // A valid gap makes the next word ineligible
  driver.run_until(w + 51 + 32);
  check_equal(driver.model.state(), kSettle, "gap SETTLE after ESTIMATE");
  driver.step();
  check_equal(driver.model.state(), kCollect, "gap COLLECT");
  driver.run(10);
  driver.stream = false;
  driver.step();
  driver.stream = true;
  driver.run(38);
  check_equal(driver.model.state(), kCollect, "gap word after the gap not eligible");
  driver.step();
  check_equal(driver.model.state(), kEstimate, "gap ESTIMATE one word later");
}

void test_cancel_and_soft_reset() {
  Driver driver;
  driver.reset();
  driver.write(kRegCtrl, 0);
  driver.write(kRegSettle, 0);
  driver.write(kRegWindow, 4);
  driver.write(kRegCodeOffset0 + 4, 0x7F);
  check_equal(driver.model.loops().acc[kOffset][1], -4096, "code write acc -1 x 4096");
  check(driver.write(kRegCodeOffset0 + 4, 0x40), "code write -64 refused");
  check(driver.write(kRegCodeGain0, 0xFFFFFFC0), "code write -64 in bits 6:0 refused");
  driver.write(kRegCtrl, kCtrlRun);
  check(driver.write(kRegCodeOffset0, 1), "code write refused while running");
  check(driver.write(kRegCtrl, kCtrlManual), "CTRL clearing RUN and setting MANUAL refused");
  check(!driver.write(kRegCtrl, kCtrlRun | kCtrlSoftReset), "CTRL soft reset accepted");

  // Hold in t + T_U - 1 cancels, in t + T_U it does not
  driver.write(kRegCtrl, kCtrlRun);
  while (driver.model.state() != kEstimate) driver.step();
  const uint64_t t = driver.model.last_word_cycle();
  driver.run_until(t + 31);
  driver.pins.hold = true;
  driver.step();
  driver.pins.hold = false;
  driver.run(2);
  check_equal(driver.model.updates(), 0, "cancel hold in t + T_U - 1");
  check_equal(driver.model.snapshots(), 1, "cancel snapshot still taken");
  while (driver.model.state() != kEstimate) driver.step();
  const uint64_t t2 = driver.model.last_word_cycle();
  driver.run_until(t2 + 32);
  driver.pins.hold = true;
  driver.step();
  driver.pins.hold = false;
  check_equal(driver.model.updates(), 1, "cancel hold in t + T_U too late");

  // Soft reset: in reset from c + 1, out from c2 + 3
  const int code_before = driver.model.loops().code[kOffset][1];
  const int32_t acc_before = driver.model.loops().acc[kOffset][1];
  const uint64_t c = driver.access(true, kRegCtrl, kCtrlRun | kCtrlSoftReset);
  check(driver.model.engine_reset(), "soft reset from c + 1");
  check_equal(driver.model.peek(kRegStatus), kStatusSoftReset, "soft reset STATUS");
  check_equal(driver.model.peek(kRegUpdates), 0, "soft reset UPDATES reads 0");
  check_equal(static_cast<int32_t>(driver.model.peek(kRegCodeOffset0 + 4)), code_before,
              "soft reset code kept");
  const uint64_t c2 = driver.access(true, kRegCtrl, kCtrlRun);
  check(c2 > c, "soft reset order");
  driver.run_until(c2 + 2);
  check(driver.model.engine_reset(), "soft reset still in c2 + 2");
  driver.step();
  check(!driver.model.engine_reset(), "soft reset released in c2 + 3");
  check_equal(driver.model.state(), kIdle, "soft reset IDLE after release");
  check_equal(driver.model.loops().acc[kOffset][1], acc_before, "soft reset acc kept");
}

void test_w1c_against_set() {
  Driver driver;
  driver.reset();
  driver.write(kRegCtrl, 0);
  driver.write(kRegSettle, 0);
  driver.write(kRegWindow, 4);
  driver.write(kRegPhaseWindows, 1);
  driver.write(kRegCtrl, kCtrlRun);
  while (driver.model.state() != kEstimate) driver.step();
  const uint64_t t = driver.model.last_word_cycle();

  // TRACK is set at the edge ending t + T_U, where the clear is accepted too
  driver.run_until(t + 31);
  const uint64_t access = driver.access(true, kRegIntStatus, kIntMask);
  check_equal(access, t + 32, "w1c access in t + T_U");
  check_equal(driver.model.phase(), kPhaseTrack, "w1c TRACK entered");
  check((driver.model.int_status() & kIntTrack) != 0, "w1c against set keeps the bit");
}

// Soft reset asserting in t + T_U: accumulators updated, codes and counts not
void test_soft_reset_in_update() {
  Driver driver;
  driver.reset();
  driver.write(kRegCtrl, 0);
  driver.write(kRegSettle, 0);
  driver.write(kRegWindow, 4);
  driver.write(kRegIntEnable, kIntMask);
  driver.fill = [](std::vector<int8_t>& samples) {
    for (size_t n = 0; n < samples.size(); ++n) samples[n] = static_cast<int8_t>(n % 4 == 1 ? 20 : -3);
  };
  driver.write(kRegCtrl, kCtrlRun);
  while (driver.model.state() != kEstimate) driver.step();
  const uint64_t t = driver.model.last_word_cycle();
  driver.run_until(t + 30);
  const uint64_t access = driver.access(true, kRegCtrl, kCtrlRun | kCtrlSoftReset);
  check_equal(access, t + 31, "soft reset write in t + T_U - 1");
  check(driver.model.loops().acc[kOffset][1] != 0, "soft reset in update: accumulator applied");
  driver.run(2);
  check(driver.model.loops().code[kOffset] == std::vector<int>(4, 0),
        "soft reset in update: codes unchanged");
  check_equal(driver.model.int_status(), 0, "soft reset in update: no interrupt bit");
}

}  // namespace

int main() {
  test_sizes();
  test_sums();
  test_means();
  test_errors();
  test_updates();
  test_conservation();
  test_reset_timing();
  test_window_timing();
  test_tracking_decimation();
  test_cancel_and_soft_reset();
  test_w1c_against_set();
  test_soft_reset_in_update();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
