// ============================================================================
// lq_sd_detect.cpp : detection targets of lq_sd against the serial detector
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vlq_sd.h"
#include "lq_channel.h"
#include "lq_sd_regs.h"
#include "lq_sd_serial.h"
#include "lq_sd_stimulus.h"
#include "verilated.h"

using namespace sd_detect;

#ifndef LQ_SD_LANES
#define LQ_SD_LANES 32
#endif
#ifndef LQ_SD_BLOCK
#define LQ_SD_BLOCK 32
#endif
#ifndef LQ_SD_ADAPT_LANES
#define LQ_SD_ADAPT_LANES 8
#endif

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int      kLanes        = LQ_SD_LANES;
constexpr int      kBlock        = LQ_SD_BLOCK;
constexpr int      kAdaptLanes   = LQ_SD_ADAPT_LANES;
constexpr int      kHalf         = kBlock / 2;
constexpr int64_t  kSettle       = 1 << 20;
constexpr int64_t  kMeasure      = 1 << 22;
constexpr int64_t  kSymbols      = kSettle + kMeasure + kLanes;
constexpr int64_t  kWords        = kSymbols / kLanes;
constexpr uint64_t kSeed         = 1;
constexpr double   kFrozenLimit  = 1.25;
constexpr double   kAdaptLimit   = 1.5;
constexpr double   kTargetSer    = 1e-4;
constexpr int      kResetCycles  = 4;
constexpr int      kDrainCycles  = 24;
constexpr int      kApbTimeout   = 64;
constexpr int      kBusyTimeout  = 256;

static_assert(kSymbols % kLanes == 0, "run must fill whole words");
static_assert(kSettle >= kHalf, "measured window must follow the cleared carry");

int latency() {
  int bits = 0;
  while ((1 << bits) < kHalf) ++bits;
  return 6 + bits;
}

// ----------------------------------------------------------------------------
// Port packing for every width Verilator may choose
// ----------------------------------------------------------------------------
void put_samples(IData& port, const int8_t* samples) {
  IData value = 0;
  for (int n = 0; n < kLanes; ++n) value |= static_cast<IData>(static_cast<uint8_t>(samples[n])) << (8 * n);
  port = value;
}

void put_samples(QData& port, const int8_t* samples) {
  QData value = 0;
  for (int n = 0; n < kLanes; ++n) value |= static_cast<QData>(static_cast<uint8_t>(samples[n])) << (8 * n);
  port = value;
}

template <std::size_t Words>
void put_samples(VlWide<Words>& port, const int8_t* samples) {
  for (std::size_t w = 0; w < Words; ++w) port[w] = 0;
  for (int n = 0; n < kLanes; ++n) port[n / 4] |= static_cast<EData>(static_cast<uint8_t>(samples[n])) << (8 * (n % 4));
}

int get_symbol(IData port, int lane) { return (port >> (2 * lane)) & 3; }
int get_symbol(QData port, int lane) { return static_cast<int>((port >> (2 * lane)) & 3); }

template <std::size_t Words>
int get_symbol(const VlWide<Words>& port, int lane) {
  return (port[lane / 16] >> (2 * (lane % 16))) & 3;
}

// ----------------------------------------------------------------------------
// Driver of the Verilated top
// ----------------------------------------------------------------------------
// Output words are checked as they leave: lane n of output word W decides
// stream index kLanes * W + n - kHalf.
class Driver {
 public:
  Driver() : context_(new VerilatedContext), top_(new Vlq_sd(context_.get())) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->hold = 0;
    apb_idle();
    top_->eval();
  }

  ~Driver() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    for (int c = 0; c < kResetCycles; ++c) tick();
    top_->rst_n = 1;
    for (int c = 0; c < kResetCycles; ++c) tick();
    words_out_ = 0;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (top_->dec_valid) collect();
  }

  // One APB transfer, setup and access; returns pslverr
  bool apb(bool write, uint32_t address, uint32_t data, uint32_t* read = nullptr) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = address;
    top_->pwdata = data;
    tick();
    top_->penable = 1;
    for (int wait = 0;; ++wait) {
      top_->clk = 0;
      top_->eval();
      if (top_->pready) break;
      if (wait == kApbTimeout) throw std::runtime_error("APB transfer never completes");
      tick();
    }
    uint32_t value = top_->prdata;
    bool error = top_->pslverr;
    tick();
    apb_idle();
    if (read) *read = value;
    return error;
  }

  void write(uint32_t address, uint32_t data) {
    if (apb(true, address, data)) throw std::runtime_error("APB write refused at " + hex(address));
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (apb(false, address, 0, &value)) throw std::runtime_error("APB read refused at " + hex(address));
    return value;
  }

  void wait_idle() {
    for (int c = 0; c < kBusyTimeout; ++c) {
      uint32_t status = read(LQ_SD_REG_STATUS);
      if (!(status & (1u << LQ_SD_STATUS_BUSY)) && !(status & (1u << LQ_SD_STATUS_PENDING))) return;
    }
    throw std::runtime_error("STATUS.BUSY or PENDING never clears");
  }

  // Back-to-back words, then enough idle cycles for the last one to leave
  void stream(const std::vector<int8_t>& samples, int64_t words) {
    first_in_ = cycle_;
    first_out_ = -1;
    for (int64_t w = 0; w < words; ++w) {
      put_samples(top_->in_data, &samples[w * kLanes]);
      top_->in_valid = 1;
      tick();
    }
    top_->in_valid = 0;
    for (int c = 0; c < kDrainCycles; ++c) tick();
  }

  void expect(const std::vector<uint8_t>* data) {
    expected_ = data;
    errors_ = 0;
  }

  int64_t errors() const { return errors_; }
  int64_t words_out() const { return words_out_; }
  int64_t latency_seen() const { return first_out_ < 0 ? -1 : first_out_ - first_in_; }

 private:
  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%03X", value);
    return text;
  }

  void apb_idle() {
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
  }

  void collect() {
    if (first_out_ < 0) first_out_ = cycle_;
    if (expected_) {
      for (int n = 0; n < kLanes; ++n) {
        int64_t index = kLanes * words_out_ + n - kHalf;
        if (index < kSettle || index >= kSettle + kMeasure) continue;
        int symbol = get_symbol(top_->dec_data, n);
        int level = channel_model::gray_to_level(symbol >> 1, symbol & 1);
        errors_ += level != (*expected_)[index];
      }
    }
    ++words_out_;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlq_sd> top_;
  const std::vector<uint8_t>* expected_ = nullptr;
  int64_t cycle_ = 0;
  int64_t first_in_ = 0;
  int64_t first_out_ = -1;
  int64_t words_out_ = 0;
  int64_t errors_ = 0;
};

// ----------------------------------------------------------------------------
// One case in both modes
// ----------------------------------------------------------------------------
struct Outcome {
  const char* mode;
  double limit;
  int64_t block_errors = 0;
  int64_t serial_errors = 0;
  std::string problem;
};

void check_config(Driver& driver) {
  uint32_t config = driver.read(LQ_SD_REG_CONFIG);
  uint32_t expected = kBlock << LQ_SD_CONFIG_BLOCK_LSB | kAdaptLanes << LQ_SD_CONFIG_ADAPT_LSB |
                      static_cast<uint32_t>(kLanes) << LQ_SD_CONFIG_LANES_LSB;
  if (config != expected) throw std::runtime_error("CONFIG does not match the bench size");
}

void check_stream(const Driver& driver, Outcome& outcome) {
  if (driver.words_out() != kWords) outcome.problem += " " + std::to_string(driver.words_out()) + " output words";
  if (driver.latency_seen() != latency())
    outcome.problem += " first output after " + std::to_string(driver.latency_seen()) + " cycles";
}

void set_precode(Driver& driver, bool precode) {
  driver.write(LQ_SD_REG_CTRL, precode ? 1u << LQ_SD_CTRL_PRECODE : 0u);
}

// Adaptation stopped, true means written to the shadow set and committed.
// The commit stays pending until the first word, which then uses the set.
void run_frozen(Driver& driver, const Run& run, const std::vector<int8_t>& samples, Outcome& outcome) {
  int references[16];
  round_references(run.means, references);

  driver.reset();
  check_config(driver);
  set_precode(driver, run.entry.precode);
  driver.write(LQ_SD_REG_ADAPT, LQ_SD_ADAPT_RESET & ~(1u << LQ_SD_ADAPT_RUN));
  driver.wait_idle();
  for (int i = 0; i < 16; ++i) driver.write(LQ_SD_REG_SHADOW_REF(i), static_cast<uint32_t>(references[i]) & 0xFFu);
  driver.write(LQ_SD_REG_CMD, 1u << LQ_SD_CMD_COMMIT);

  driver.expect(&run.data);
  driver.stream(samples, kWords);
  outcome.block_errors = driver.errors();
  check_stream(driver, outcome);

  for (int i = 0; i < 16; ++i) {
    int32_t active = static_cast<int32_t>(driver.read(LQ_SD_REG_ACTIVE_REF(i)));
    if (active != references[i])
      outcome.problem += " ACTIVE_REF" + std::to_string(i) + " reads " + std::to_string(active);
  }
  if (driver.read(LQ_SD_REG_COMMIT_COUNT) != 1) outcome.problem += " COMMIT_COUNT is not 1";
}

// Reset registers, so the block adapts from the grid in acquisition
void run_adaptive(Driver& driver, const Run& run, const std::vector<int8_t>& samples, Outcome& outcome,
                  std::string& detail) {
  driver.reset();
  check_config(driver);
  set_precode(driver, run.entry.precode);

  driver.expect(&run.data);
  driver.stream(samples, kWords);
  outcome.block_errors = driver.errors();
  check_stream(driver, outcome);

  detail = "commits " + std::to_string(driver.read(LQ_SD_REG_COMMIT_COUNT)) + ", updates " +
           std::to_string(driver.read(LQ_SD_REG_UPDATE_COUNT)) + ", active set after the run:";
  for (int i = 0; i < 16; ++i) {
    char text[32];
    std::snprintf(text, sizeof text, " %d/%.1f", static_cast<int32_t>(driver.read(LQ_SD_REG_ACTIVE_REF(i))),
                  run.means[i]);
    detail += text;
  }
}

// Stimuli whose failures are listed in the known issues
std::vector<std::string> known_stimuli;

bool is_known(const Case& entry) {
  return std::find(known_stimuli.begin(), known_stimuli.end(), entry.stimulus) != known_stimuli.end();
}

std::string format_line(const Case& entry, const Outcome& outcome, bool* pass) {
  double block = static_cast<double>(outcome.block_errors) / kMeasure;
  double serial = static_cast<double>(outcome.serial_errors) / kMeasure;
  *pass = outcome.problem.empty() && outcome.block_errors <= outcome.limit * outcome.serial_errors;
  char ratio[16];
  if (outcome.serial_errors > 0)
    std::snprintf(ratio, sizeof ratio, "%.3f", block / serial);
  else
    std::snprintf(ratio, sizeof ratio, "%s", outcome.block_errors ? "inf" : "-");
  char line[400];
  std::snprintf(line, sizeof line, "%-6s %-4s %-9s %10.3e %10.3e %7s %5.2f  %s%s", entry.stimulus.c_str(),
                precode_name(entry.precode), outcome.mode, block, serial, ratio, outcome.limit,
                *pass ? "PASS" : is_known(entry) ? "KNOWN" : "FAIL",
                outcome.problem.c_str());
  return line;
}

// Prints the case's two lines and returns the number of passes
int run_case(const Case& entry, double sigma) {
  auto start = std::chrono::steady_clock::now();
  Run run = make_run(entry, kSymbols, kSeed);
  std::vector<int8_t> samples;
  run.samples(sigma, samples);

  // Serial detector with the unrounded means, on the same samples and window
  SerialViterbi detector(run.means);
  std::vector<uint8_t> line, data;
  int initial = 0;
  detector.decide(samples.data(), run.count, line, &initial);
  decode(line, initial, entry.precode, data);
  int64_t serial_errors = count_errors(&data[kSettle], &run.data[kSettle], kMeasure);

  Outcome frozen{"frozen", kFrozenLimit};
  Outcome adaptive{"adaptive", kAdaptLimit};
  frozen.serial_errors = adaptive.serial_errors = serial_errors;

  // A ratio away from the operating point says nothing about the target
  double serial_ser = static_cast<double>(serial_errors) / kMeasure;
  if (serial_ser < 0.5 * kTargetSer || serial_ser > 2.0 * kTargetSer)
    frozen.problem = adaptive.problem = " serial SER is not near 1e-4 at this noise level";
  std::string detail;
  {
    Driver driver;
    for (Outcome* outcome : {&frozen, &adaptive}) {
      try {
        if (outcome == &frozen)
          run_frozen(driver, run, samples, *outcome);
        else
          run_adaptive(driver, run, samples, *outcome, detail);
      } catch (const std::exception& error) {
        outcome->problem += std::string(" ") + error.what();
      }
    }
  }

  int passes = 0;
  for (const Outcome* outcome : {&frozen, &adaptive}) {
    bool pass = false;
    std::printf("%s\n", format_line(entry, *outcome, &pass).c_str());
    passes += pass;
  }
  if (passes < 2 && is_known(entry)) std::printf("#known %d\n", 2 - passes);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::fprintf(stderr, "%s precode %s: sigma %.4f, %s, %.0f s\n", entry.stimulus.c_str(), precode_name(entry.precode),
               sigma, detail.c_str(), seconds);
  std::fflush(stdout);
  return passes;
}

// ----------------------------------------------------------------------------
// Cases in child processes
// ----------------------------------------------------------------------------
// Each child prints its lines and exits with its number of failures. A child
// that dies or prints nothing counts both of its modes as failed.
struct Child {
  pid_t pid = -1;
  int pipe = -1;
  size_t index = 0;
};

std::string drain(int descriptor) {
  std::string text;
  char buffer[4096];
  ssize_t got;
  while ((got = read(descriptor, buffer, sizeof buffer)) > 0) text.append(buffer, got);
  close(descriptor);
  return text;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  std::string path = "dv/tests/cases/sd_noise_levels.txt";
  int jobs = 1;
  int only = -1;
  for (int a = 1; a < argc; ++a) {
    std::string option = argv[a];
    if (option == "--jobs" && a + 1 < argc)
      jobs = std::max(1, std::atoi(argv[++a]));
    else if (option == "--case" && a + 1 < argc)
      only = std::atoi(argv[++a]);
    else if (option == "--known" && a + 1 < argc)
      known_stimuli.push_back(argv[++a]);
    else
      path = option;
  }

  const std::vector<Case>& cases = case_table();
  std::vector<NoiseLevel> levels;
  try {
    levels = read_noise_levels(path);
  } catch (const std::exception& error) {
    std::printf("FAIL noise levels: %s\n", error.what());
    std::printf("0 passed, %d failed\n", static_cast<int>(2 * cases.size()));
    return 1;
  }

  std::printf("lq_sd LANES=%d BLOCK=%d ADAPT_LANES=%d, SER over 2^22 symbols after 2^20, latency %d\n", kLanes, kBlock,
              kAdaptLanes, latency());
  std::printf("%-6s %-4s %-9s %10s %10s %7s %5s  %s\n", "stim", "pre", "mode", "block", "serial", "ratio", "limit",
              "result");
  std::fflush(stdout);

  // Optical cases take longest, so they start first
  std::vector<size_t> order;
  for (bool optical : {true, false})
    for (size_t index = 0; index < cases.size(); ++index)
      if ((cases[index].stimulus == "500m" || cases[index].stimulus == "2km") == optical) order.push_back(index);

  std::vector<std::string> output(cases.size());
  std::vector<int> passes(cases.size(), 0);
  std::vector<int> knowns(cases.size(), 0);
  std::vector<Child> running;
  size_t next = 0;
  while (next < order.size() || !running.empty()) {
    // Start children up to the job limit
    while (next < order.size() && static_cast<int>(running.size()) < jobs) {
      size_t index = order[next++];
      if (only >= 0 && static_cast<int>(index) != only) continue;
      const NoiseLevel* level = find_noise_level(levels, cases[index]);
      if (!level) {
        output[index] = "FAIL " + cases[index].stimulus + " precode " + precode_name(cases[index].precode) +
                        ": no noise level\n";
        continue;
      }
      int ends[2];
      if (pipe(ends) != 0) throw std::runtime_error("pipe failed");
      pid_t pid = fork();
      if (pid == 0) {
        close(ends[0]);
        dup2(ends[1], STDOUT_FILENO);
        close(ends[1]);
        int passed = 0;
        try {
          passed = run_case(cases[index], level->sigma);
        } catch (const std::exception& error) {
          std::printf("FAIL %s precode %s: %s\n", cases[index].stimulus.c_str(), precode_name(cases[index].precode),
                      error.what());
        }
        std::printf("#passes %d\n", passed);
        std::fflush(stdout);
        _exit(0);
      }
      close(ends[1]);
      running.push_back({pid, ends[0], index});
    }
    if (running.empty()) break;

    // Collect one finished child
    int status = 0;
    pid_t done = wait(&status);
    for (size_t r = 0; r < running.size(); ++r) {
      if (running[r].pid != done) continue;
      std::string text = drain(running[r].pipe);
      size_t index = running[r].index;
      size_t mark = text.find("#passes ");
      bool clean = WIFEXITED(status) && WEXITSTATUS(status) == 0 && mark != std::string::npos;
      if (clean) {
        passes[index] = std::atoi(text.c_str() + mark + 8);
        size_t known = text.find("#known ");
        if (known != std::string::npos) knowns[index] = std::atoi(text.c_str() + known + 7);
        output[index] = text.substr(0, std::min(mark, known));
      } else {
        output[index] = text.substr(0, mark) + "FAIL " + cases[index].stimulus + " precode " +
                        precode_name(cases[index].precode) + ": run stopped without its result\n";
      }
      std::fputs(output[index].c_str(), stderr);
      running.erase(running.begin() + r);
      break;
    }
  }

  // Summary in case order
  int passed = 0;
  int failed = 0;
  int known = 0;
  for (size_t index = 0; index < cases.size(); ++index) {
    if (only >= 0 && static_cast<int>(index) != only) continue;
    std::fputs(output[index].c_str(), stdout);
    passed += passes[index];
    known += knowns[index];
    failed += 2 - passes[index] - knowns[index];
  }
  if (known) std::printf("%d known failures, listed in the known issues, are not counted as failed\n", known);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
