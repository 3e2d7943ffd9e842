// ============================================================================
// lq_sd_bench.cpp : lq_sd test bench, stimulus and test registry
// ============================================================================
#include "lq_sd_bench.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

using namespace sd;

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
std::vector<SdTest>& sd_tests() {
  static std::vector<SdTest> tests;
  return tests;
}

const char* sd_config_name() {
  static const std::string name = "sd" + std::to_string(SD_LANES);
  return name.c_str();
}

bool sd_in_scope(const SdTest& test) {
  unsigned size = SD_LANES >= 320 ? kSd320 : SD_LANES >= 32 ? kSd32 : kSd8;
  return (test.scope & size) != 0;
}

void sd_result(const char* format, ...) {
  std::va_list args;
  va_start(args, format);
  std::printf("RESULT ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
SdBench::SdBench(uint32_t seed_value, const char* name)
    : seed(seed_value),
      test_name(name),
      model(SD_LANES, SD_BLOCK, SD_ADAPT_LANES),
      checker(model),
      harness(SD_LANES, seed_value),
      rng(seed_value * 0x9E3779B97F4A7C15ull + std::hash<std::string>()(name)) {
  harness.set_monitor([this](const SdPortCycle& port) {
    checker.check(port);
    if (observer) observer(port);
  });
  harness.set_source([this](std::vector<int>& samples, bool& hold_out) {
    return source(samples, hold_out);
  });
  harness.set_cycle_limit(SD_LANES >= 320 ? 200000 : 1000000);
  if (const char* trace = std::getenv("SD_TRACE")) {
    checker.trace_first = std::strtoull(trace, nullptr, 10);
    const char* colon = std::strchr(trace, ':');
    checker.trace_last = colon ? std::strtoull(colon + 1, nullptr, 10) : checker.trace_first;
  }
  prbs_state_ = static_cast<uint32_t>(rng() & 0x7FFFFFFF) | 1u;
  line_level_ = random_int(0, 3);
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
int SdBench::line_sample(int level, int previous) {
  double value = 16.0 * (kSdAmplitude[level] + kSdAmplitude[previous]);
  if (sigma > 0) value += std::normal_distribution<double>(0.0, sigma)(rng);
  long rounded = std::lround(value);
  return static_cast<int>(std::min(127L, std::max(-128L, rounded)));
}

// Data level of the next symbol, two PRBS31 bits in line order when prbs is set
int SdBench::next_data_level() {
  if (!prbs) return random_int(0, 3);
  int bits[2];
  for (int k = 0; k < 2; ++k) {
    uint32_t bit = ((prbs_state_ >> 27) ^ (prbs_state_ >> 30)) & 1u;
    prbs_state_ = ((prbs_state_ << 1) | bit) & 0x7FFFFFFFu;
    bits[k] = static_cast<int>(bit ^ (flip_bits.count(prbs_bits_++) ? 1u : 0u));
  }
  // Gray pair {o1, o1 ^ o0}, first bit o1
  return 2 * bits[0] + (bits[0] ^ bits[1]);
}

void SdBench::fill(std::vector<int>& samples) {
  if (custom) {
    custom(samples);
    return;
  }
  for (int n = 0; n < lanes; ++n) {
    int value = 0;
    switch (signal) {
      case SdSignal::kPam4: {
        int data = next_data_level();
        int level = precode ? (data - line_level_ + 4) & 3 : data;
        value = line_sample(level, line_level_);
        line_level_ = level;
        if (keep_levels) sent_levels.push_back(static_cast<uint8_t>(level));
        break;
      }
      case SdSignal::kRandom:
        value = random_int(-128, 127);
        break;
      case SdSignal::kConstant:
        value = constant;
        break;
      case SdSignal::kFullScale:
        value = random_int(0, 1) ? 127 : -128;
        break;
      case SdSignal::kTies:
        value = 8 * random_int(-16, 15);
        break;
    }
    samples[n] = value;
  }
}

bool SdBench::source(std::vector<int>& samples, bool& hold_out) {
  const uint64_t now = harness.cycle();
  hold_out = hold_rule ? hold_rule(now) : hold;
  bool valid;
  if (valid_rule)
    valid = valid_rule(now);
  else
    valid = traffic && (valid_ratio >= 1.0 || random_real() < valid_ratio);
  if (send_cycles.erase(now)) valid = true;
  if (!valid) return false;
  fill(samples);
  if (edit) edit(samples);
  for (int& value : samples) value = std::min(127, std::max(-128, value));
  ++words_sent;
  return true;
}

// ----------------------------------------------------------------------------
// Control
// ----------------------------------------------------------------------------
void SdBench::hard_reset(int cycles) {
  harness.hard_reset(cycles);
  words_sent = 0;
}

// Datapath reset held for the given cycles between the two CTRL writes
void SdBench::soft_reset(int cycles) {
  uint32_t ctrl = read_ok(kRegCtrl);
  write_ok(kRegCtrl, ctrl | kCtrlDpReset);
  run(cycles);
  write_ok(kRegCtrl, ctrl & ~kCtrlDpReset);
  run(3);
  words_sent = 0;
}

void SdBench::run_until(uint64_t target) {
  while (harness.cycle() < target) harness.step();
}

void SdBench::write_ok(uint32_t addr, uint32_t data) {
  bool err = write(addr, data);
  expect(!err, "write 0x%03X data 0x%08X in cycle %llu answered pslverr", addr, data,
         static_cast<unsigned long long>(harness.last_access_cycle()));
}

void SdBench::write_refused(uint32_t addr, uint32_t data, const char* why) {
  bool err = write(addr, data);
  expect(err, "write 0x%03X data 0x%08X in cycle %llu (%s) was not refused", addr, data,
         static_cast<unsigned long long>(harness.last_access_cycle()), why);
}

uint32_t SdBench::read_ok(uint32_t addr) {
  bool err = false;
  uint32_t data = read(addr, &err);
  expect(!err, "read 0x%03X in cycle %llu answered pslverr", addr,
         static_cast<unsigned long long>(harness.last_access_cycle()));
  return data;
}

// ----------------------------------------------------------------------------
// Sets and adaptation
// ----------------------------------------------------------------------------
// RUN cleared, then STATUS polled until BUSY and PENDING are 0. A pending
// commit needs a valid word, so the caller keeps traffic on or has none.
void SdBench::stop_adapt() {
  uint32_t adapt = read_ok(kRegAdapt);
  write_ok(kRegAdapt, adapt & ~kAdaptRun);
  wait_idle();
}

void SdBench::wait_idle(int limit) {
  uint64_t begin = cycle();
  while (cycle() - begin < static_cast<uint64_t>(limit)) {
    if ((read_ok(kRegStatus) & (kStatusBusy | kStatusPending)) == 0) return;
  }
  expect(false, "STATUS.BUSY or PENDING still 1 after %d cycles", limit);
}

void SdBench::write_set(const int* values) {
  for (int i = 0; i < kRefs; ++i) write_shadow(i, values[i]);
}

void SdBench::commit() {
  bool err = write(kRegCmd, kCmdCommit);
  expect(!err, "CMD.COMMIT refused in cycle %llu",
         static_cast<unsigned long long>(harness.last_access_cycle()));
}

// Grid of 16 with each entry moved by up to spread, written and committed
void SdBench::random_set(int spread) {
  int values[kRefs];
  for (int i = 0; i < kRefs; ++i)
    values[i] = std::min(127, std::max(-128, grid(16, i) + random_int(-spread, spread)));
  write_set(values);
  commit();
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void SdBench::expect(bool condition, const char* format, ...) {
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

void SdBench::note(const char* format, ...) {
  char text[320];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  %s\n", text);
}

void SdBench::expect_words(uint64_t words, const char* what) {
  expect(checker.words_compared() >= words, "%s: %llu words compared, fewer than %llu", what,
         static_cast<unsigned long long>(checker.words_compared()),
         static_cast<unsigned long long>(words));
}

bool SdBench::passed() const {
  return failures_ == 0 && checker.errors() == 0 && harness.assertion_errors() == 0;
}

void SdBench::summary(std::vector<std::string>& lines) const {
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
