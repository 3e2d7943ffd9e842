// ============================================================================
// lq_tic_bench.cpp : lq_tic testbench, stimulus and test registry
// ============================================================================
#include "lq_tic_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>

using namespace tic;

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
std::vector<TicTest>& tic_tests() {
  static std::vector<TicTest> tests;
  return tests;
}

const char* tic_config_name() {
  static const std::string name = "tic" + std::to_string(TIC_LANES);
  return name.c_str();
}

bool tic_in_scope(const TicTest& test) {
  unsigned size = TIC_LANES >= 160 ? kTic160 : TIC_LANES >= 32 ? kTic32 : kTic8;
  return (test.scope & size) != 0;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
TicBench::TicBench(uint32_t seed_value, const char* name)
    : seed(seed_value),
      test_name(name),
      model(TIC_LANES, TIC_SUBADCS),
      checker(model),
      harness(TIC_LANES, TIC_SUBADCS, seed_value),
      rng(seed_value * 0x9E3779B97F4A7C15ull + std::hash<std::string>()(name)) {
  harness.set_monitor([this](const TicPortCycle& port) {
    checker.check(port);
    if (observer) observer(port);
  });
  harness.set_source([this](std::vector<int>& samples, bool& hold_out) {
    return source(samples, hold_out);
  });
  harness.set_cycle_limit(TIC_LANES >= 160 ? 400000 : 2000000);
  if (const char* trace = std::getenv("TIC_TRACE")) {
    checker.trace_first = std::strtoull(trace, nullptr, 10);
    const char* colon = std::strchr(trace, ':');
    checker.trace_last = colon ? std::strtoull(colon + 1, nullptr, 10) : checker.trace_first;
  }
  phy.offset.assign(subadcs, 0.0);
  phy.gain.assign(subadcs, 0.0);
  phy.delay.assign(subadcs, 0.0);
  start_phase_ = 2.0 * M_PI * random_real();
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
void TicBench::impair(int trim, int k, double value) {
  std::vector<double>& target = trim == kOffset ? phy.offset : trim == kGain ? phy.gain : phy.delay;
  target[k] = value;
}

void TicBench::fill(std::vector<int>& samples) {
  if (custom) {
    custom(samples);
    sample_index_ += lanes;
    return;
  }
  const auto& trims = harness.trims();
  for (int n = 0; n < lanes; ++n, ++sample_index_) {
    const int k = n % subadcs;
    double delay = phy.delay[k];
    double gain = 1.0 + phy.gain[k];
    double offset = phy.offset[k];
    if (phy.closed) {
      delay += trims[kSkew][k] * phy.lsb_skew;
      gain *= 1.0 + trims[kGain][k] * phy.lsb_gain;
      offset += trims[kOffset][k] * phy.lsb_offset;
    }
    double value = 0.0;
    switch (signal) {
      case TicSignal::kRandom:
        value = random_int(-static_cast<int>(amplitude), static_cast<int>(amplitude));
        break;
      case TicSignal::kSine:
        value = amplitude * std::sin(2.0 * M_PI * frequency * (sample_index_ + delay) + start_phase_);
        break;
      case TicSignal::kConstant:
        value = constant;
        break;
      case TicSignal::kFullScale:
        value = random_int(0, 1) ? 63 : -64;
        break;
    }
    if (signal != TicSignal::kConstant && signal != TicSignal::kFullScale) {
      value = value * gain + offset;
      if (sigma > 0) value += sigma * gaussian();
    }
    long rounded = std::lround(value);
    samples[n] = static_cast<int>(std::min(63L, std::max(-64L, rounded)));
  }
}

bool TicBench::source(std::vector<int>& samples, bool& hold_out) {
  const uint64_t now = harness.cycle();
  hold_out = hold_rule ? hold_rule(now) : hold;
  bool valid;
  if (valid_rule)
    valid = valid_rule(now);
  else
    valid = traffic && (valid_ratio >= 1.0 || random_real() < valid_ratio);
  if (!valid) {
    // The ADC runs on while no word is passed
    sample_index_ += lanes;
    return false;
  }
  fill(samples);
  if (edit) edit(samples);
  for (int& value : samples) value = std::min(63, std::max(-64, value));
  ++words_sent;
  return true;
}

// ----------------------------------------------------------------------------
// Control
// ----------------------------------------------------------------------------
void TicBench::hard_reset(int cycles) { harness.hard_reset(cycles); }

// Engine reset held for the given cycles between the two CTRL writes
void TicBench::soft_reset(int cycles) {
  uint32_t ctrl = read_ok(kRegCtrl);
  write_ok(kRegCtrl, ctrl | kCtrlSoftReset);
  run(cycles);
  write_ok(kRegCtrl, ctrl & ~kCtrlSoftReset);
}

void TicBench::run_until(uint64_t target) {
  while (harness.cycle() < target) harness.step();
}

void TicBench::write_ok(uint32_t addr, uint32_t data) {
  bool err = write(addr, data);
  expect(!err, "write 0x%03X data 0x%08X in cycle %llu answered pslverr", addr, data,
         static_cast<unsigned long long>(harness.last_access_cycle()));
}

void TicBench::write_refused(uint32_t addr, uint32_t data, const char* why) {
  bool err = write(addr, data);
  expect(err, "write 0x%03X data 0x%08X in cycle %llu (%s) was not refused", addr, data,
         static_cast<unsigned long long>(harness.last_access_cycle()), why);
}

uint32_t TicBench::read_ok(uint32_t addr) {
  bool err = false;
  uint32_t data = read(addr, &err);
  expect(!err, "read 0x%03X in cycle %llu answered pslverr", addr,
         static_cast<unsigned long long>(harness.last_access_cycle()));
  return data;
}

// ----------------------------------------------------------------------------
// Settings and runs
// ----------------------------------------------------------------------------
void TicBench::stop() {
  uint32_t ctrl = read_ok(kRegCtrl);
  write_ok(kRegCtrl, ctrl & ~kCtrlRun);
}

// Needs RUN at 0
void TicBench::setup(int window, int settle, uint32_t phase_windows) {
  write_ok(kRegWindow, static_cast<uint32_t>(window));
  write_ok(kRegSettle, static_cast<uint32_t>(settle));
  write_ok(kRegPhaseWindows, phase_windows);
}

uint32_t TicBench::manual(unsigned loops, bool tracking) {
  return kCtrlRun | kCtrlManual | ((loops & 7u) << 4) | (tracking ? kCtrlManualTrack : 0u);
}

bool TicBench::wait_updates(uint32_t updates, uint64_t limit) {
  const uint64_t end = cycle() + limit;
  while (model.updates() < updates && cycle() < end) harness.step();
  return model.updates() >= updates;
}

bool TicBench::wait_state(WindowState state, uint64_t limit) {
  const uint64_t end = cycle() + limit;
  while (model.state() != state && cycle() < end) harness.step();
  return model.state() == state;
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void TicBench::expect(bool condition, const char* format, ...) {
  if (condition) return;
  ++failures_;
  if (messages_.size() >= 12) return;
  char text[320];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  messages_.push_back(text);
}

void TicBench::note(const char* format, ...) {
  char text[320];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  %s\n", text);
}

void TicBench::expect_cycles(uint64_t cycles, const char* what) {
  expect(checker.cycles_compared() >= cycles, "%s: %llu cycles compared, fewer than %llu", what,
         static_cast<unsigned long long>(checker.cycles_compared()),
         static_cast<unsigned long long>(cycles));
}

bool TicBench::passed() const {
  return failures_ == 0 && checker.errors() == 0 && harness.assertion_errors() == 0;
}

void TicBench::summary(std::vector<std::string>& lines) const {
  if (!passed() && !stimulus.empty()) lines.push_back("stimulus: " + stimulus);
  for (const std::string& text : messages_) lines.push_back("check: " + text);
  if (failures_ > static_cast<int>(messages_.size()))
    lines.push_back("check: " + std::to_string(failures_) + " failures in all");
  for (const std::string& text : checker.messages()) lines.push_back("model: " + text);
  if (checker.errors() > static_cast<int>(checker.messages().size()))
    lines.push_back("model: " + std::to_string(checker.errors()) + " mismatches in all");
  if (harness.assertion_errors() > 0)
    lines.push_back("assertions: " + std::to_string(harness.assertion_errors()) + " failed");
}
