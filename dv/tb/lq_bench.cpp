// ============================================================================
// lq_bench.cpp : top-level test bench and test registry
// ============================================================================
#include "lq_bench.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

using namespace lq;

std::vector<LqTest>& lq_tests() {
  static std::vector<LqTest> tests;
  return tests;
}

bool lq_in_scope(const LqTest& test) {
  if (!(test.scope & (LQ_DFE ? kDfe : kFfe))) return false;
  return !(test.scope & kNarrow) || LQ_LANES <= 20;
}

const std::vector<channel_model::NoiseLevel>& lq_noise_levels() {
  static const std::vector<channel_model::NoiseLevel> levels = [] {
    const char* path = std::getenv("LQ_NOISE_LEVELS");
    return channel_model::read_noise_levels(path ? path : "dv/tests/cases/noise_levels.txt");
  }();
  return levels;
}

void lq_result(const char* format, ...) {
  std::va_list args;
  va_start(args, format);
  std::printf("RESULT ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

LqBench::LqBench(uint32_t seed)
    : model(LQ_LANES, LQ_DFE), checker(model), harness(LQ_LANES, LQ_DFE, seed), rng(seed) {
  harness.set_monitor([this](const LqPortCycle& port) {
    checker.check(port);
    if (observer) observer(port);
  });
  if (const char* trace = std::getenv("LQ_TRACE")) {
    checker.trace_first = std::strtoull(trace, nullptr, 10);
    const char* colon = std::strchr(trace, ':');
    checker.trace_last = colon ? std::strtoull(colon + 1, nullptr, 10) : checker.trace_first;
  }
  harness.set_source([this](std::vector<int>& samples) { return source(samples); });
  harness.set_sink([this](const std::vector<uint8_t>& levels) { count_link_errors(levels); });
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
void LqBench::fill(std::vector<int>& samples) {
  if (link_open()) {
    link.codes.push_back(harness.top().phase_code);
    link.applied = link.codes.front();
    link.codes.pop_front();
    link.starts.push_back({harness.cycle(), link.symbol});
    while (link.starts.size() > 64) link.starts.pop_front();
    const int code = link.applied + link.phase_offset;
    for (int n = 0; n < lanes; ++n) {
      const int64_t symbol = link.symbol + n;
      samples[n] = channel_model::quantize_adc(link.phy ? link.phy->analogue(symbol, code)
                                                        : link.line->analogue(symbol, code));
    }
    link.symbol += lanes;
  } else if (custom) {
    custom(samples);
  } else {
    static const int kLevels[4] = {-24, -8, 8, 24};
    for (int n = 0; n < lanes; ++n) {
      int value = 0;
      switch (signal) {
        case LqSignal::kRandom:
          value = random_int(-64, 63);
          break;
        case LqSignal::kPam4:
          value = kLevels[random_int(0, 3)] + random_int(-3, 3);
          break;
        case LqSignal::kQuiet:
          value = random_int(-3, 3);
          break;
        case LqSignal::kFullScale:
          value = random_int(0, 1) ? 63 : -64;
          break;
      }
      samples[n] = value;
    }
  }
  for (int n = 0; n < lanes; ++n) {
    int sub = static_cast<int>((words_sent * lanes + n) % kSubAdc);
    samples[n] = sat7(samples[n] + offset[sub]);
  }
}

bool LqBench::source(std::vector<int>& samples) {
  const uint64_t now = harness.cycle();
  bool valid = false;
  if (traffic)
    valid = valid_ratio >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < valid_ratio;
  if (valid_cycles.count(now)) {
    valid = true;
    valid_cycles.erase(now);
  }
  if (!valid) return false;

  // Offsets and the kept stream assume every word is accepted, so tests that
  // use them keep traffic off across resets.
  fill(samples);
  if (edit) edit(samples);
  ++words_sent;
  if (keep_stream) sent_stream.insert(sent_stream.end(), samples.begin(), samples.end());
  return true;
}

// ----------------------------------------------------------------------------
// Channel stimulus
// ----------------------------------------------------------------------------
const channel_model::NoiseLevel& LqBench::use_channel(const std::string& name, int delay_words,
                                                      double noise_scale, uint64_t seed) {
  const channel_model::ChannelParams* params = channel_model::find_channel(name);
  const channel_model::NoiseLevel* level =
      channel_model::find_noise_level(lq_noise_levels(), name, dfe ? "lq_eq_dfe" : "lq_eq_ffe");
  if (!params || !level) throw std::runtime_error("no channel or noise level named " + name);
  link.level = *level;
  link.line.reset();
  link.phy = std::make_unique<channel_model::Phy>(
      *params, level->noise_lsb * noise_scale, seed ? seed : rng());
  link.symbol = 0;
  link.codes.clear();
  link.starts.clear();
  set_phy_delay(delay_words);
  return link.level;
}

void LqBench::use_line(std::unique_ptr<LqLine> line, int delay_words) {
  link.phy.reset();
  link.line = std::move(line);
  link.symbol = 0;
  link.codes.clear();
  link.starts.clear();
  set_phy_delay(delay_words);
}

void LqBench::set_phy_delay(int words) {
  if (words < 0 || words > 8) throw std::runtime_error("PHY delay outside 0 to 8 words");
  link.delay = words;
  while (static_cast<int>(link.codes.size()) > words) link.codes.pop_front();
  while (static_cast<int>(link.codes.size()) < words)
    link.codes.push_front(link.codes.empty() ? link.applied : link.codes.front());
}

// An output word leaves a fixed latency after its input word, and lane n >= P
// decides sample n - P of that word
void LqBench::count_link_errors(const std::vector<uint8_t>& levels) {
  if (!link_open() || !link.measure) return;
  const uint64_t input_cycle = harness.cycle() - static_cast<uint64_t>(model.latency());
  while (!link.starts.empty() && link.starts.front().first < input_cycle) link.starts.pop_front();
  if (link.starts.empty() || link.starts.front().first != input_cycle) return;
  const int64_t start = link.starts.front().second;
  const int main_pos = model.datapath().main_pos();
  for (int n = main_pos; n < lanes; ++n) {
    const int64_t symbol = start + n - main_pos;
    link.errors += levels[n] != (link.phy ? link.phy->level(symbol) : link.line->level(symbol));
    ++link.symbols;
  }
}

// ----------------------------------------------------------------------------
// Control
// ----------------------------------------------------------------------------
void LqBench::hard_reset(int cycles) {
  harness.hard_reset(cycles);
  words_sent = 0;
  sent_stream.clear();
}

void LqBench::write_ok(uint32_t addr, uint32_t data) {
  bool err = write(addr, data);
  expect(!err, "write 0x%03X data 0x%08X answered pslverr", addr, data);
}

uint32_t LqBench::read_ok(uint32_t addr) {
  bool err = false;
  uint32_t data = read(addr, &err);
  expect(!err, "read 0x%03X answered pslverr", addr);
  return data;
}

void LqBench::soft_reset() {
  write_ok(kRegCtrl, 1);
  run(2);
  write_ok(kRegCtrl, 0);
  run(3);
  words_sent = 0;
  sent_stream.clear();
}

void LqBench::run_until(uint64_t target) {
  while (harness.cycle() < target) harness.step();
}

void LqBench::commit() {
  bool err = write(kRegCmd, kCmdCommit);
  expect(!err, "commit refused at cycle %llu",
         static_cast<unsigned long long>(harness.last_access_cycle()));
}

// Random shadow set around a unit main tap, then committed
void LqBench::random_set(int main_pos, bool extreme) {
  for (int i = 0; i < kTaps; ++i) {
    int value;
    if (extreme)
      value = random_int(0, 1) ? 255 : -256;
    else if (i == main_pos)
      value = random_int(96, 160);
    else
      value = random_int(-24, 24);
    write_shadow_coef(i, value);
  }
  int t1 = random_int(-40, 40);
  write_shadow_thr(0, t1 - random_int(150, 300));
  write_shadow_thr(1, t1);
  write_shadow_thr(2, t1 + random_int(150, 300));
  if (dfe) write_shadow_h1(random_int(-60 * lq::kH1Scale, 60 * lq::kH1Scale));
  commit();
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void LqBench::expect(bool condition, const char* format, ...) {
  if (condition) return;
  ++failures_;
  if (messages_.size() >= 12) return;
  char text[300];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  messages_.push_back(text);
}

void LqBench::note(const char* format, ...) {
  char text[300];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  %s\n", text);
}

void LqBench::expect_exact(uint64_t words, const char* what) {
  expect(model.loops_exact(), "%s: the model lost the exact state, ports not compared", what);
  expect(checker.phase_unknown_cycles() == 0, "%s: phase code not compared in %llu cycles", what,
         static_cast<unsigned long long>(checker.phase_unknown_cycles()));
  expect(checker.words_compared() >= words, "%s: %llu words compared, fewer than %llu", what,
         static_cast<unsigned long long>(checker.words_compared()),
         static_cast<unsigned long long>(words));
}

bool LqBench::passed() const {
  return failures_ == 0 && checker.errors() == 0 && harness.assertion_errors() == 0;
}

void LqBench::summary(std::vector<std::string>& lines) const {
  for (const std::string& text : messages_) lines.push_back("check: " + text);
  if (failures_ > static_cast<int>(messages_.size()))
    lines.push_back("check: " + std::to_string(failures_) + " failures in all");
  for (const std::string& text : checker.messages()) lines.push_back("model: " + text);
  if (checker.errors() > static_cast<int>(checker.messages().size()))
    lines.push_back("model: " + std::to_string(checker.errors()) + " mismatches in all");
  if (harness.assertion_errors() > 0)
    lines.push_back("assertions: " + std::to_string(harness.assertion_errors()) + " failed");
}
