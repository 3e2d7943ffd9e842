// ============================================================================
// tb_tic_stats.cpp : statistics unit testbench against direct window sums
// ============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlq_tic_stats.h"
#include "verilated.h"

#if !defined(TIC_LANES) || !defined(TIC_SUBADCS)
#error "TIC_LANES and TIC_SUBADCS must be defined by the build"
#endif

namespace {

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
constexpr int kLanes = TIC_LANES;
constexpr int kSubadcs = TIC_SUBADCS;
constexpr int kPerSub = kLanes / kSubadcs;

constexpr int ceil_log2(int value) { return value <= 1 ? 0 : 1 + ceil_log2((value + 1) / 2); }

constexpr int kStatW = 7 + 1 + ceil_log2(kPerSub) + 16;
constexpr int kSnapDelay = 5;
constexpr int kUpdateLatency = 4 * kSubadcs + 16;
constexpr int kMaxReported = 10;

// ----------------------------------------------------------------------------
// Port bit access
// ----------------------------------------------------------------------------
template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      port[bit / 32] |= mask;
    else
      port[bit / 32] &= ~mask;
  }
}

template <class T>
typename std::enable_if<std::is_integral<T>::value>::type put(T& port, int lsb, int width,
                                                              uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << lsb;
  port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

template <class T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& port, int lsb,
                                                                        int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// ----------------------------------------------------------------------------
// Direct window sums
// ----------------------------------------------------------------------------
struct Sums {
  std::vector<int64_t> s1, s2, s3, fs;
  Sums() { clear(); }
  void clear() {
    s1.assign(kSubadcs, 0);
    s2.assign(kSubadcs, 0);
    s3.assign(kSubadcs, 0);
    fs.assign(kSubadcs, 0);
  }
};

struct Due {
  uint64_t cycle;
  Sums sums;
};

// One cycle of stimulus at the unit boundary
struct Drive {
  bool valid = false;
  std::vector<int> samples = std::vector<int>(kLanes, 0);
  bool sample = false;
  bool last = false;
  bool discard = false;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* context, Vlq_tic_stats* top) : context_(context), top_(top) {}

  std::string test;
  uint64_t mismatches = 0;
  uint64_t snapshots = 0;
  uint64_t words = 0;

  void reset(int cycles) {
    Drive idle;
    top_->eng_rst_n = 0;
    for (int c = 0; c < cycles; ++c) cycle(idle, false);
    top_->eng_rst_n = 1;
    running_.clear();
    snapshot_.clear();
    due_.clear();
    accepted_ = false;
    previous_ = 0;
  }

  // Drives one cycle, checks the outputs held in it, clocks the edge
  void cycle(const Drive& drive, bool out_of_reset = true) {
    top_->adc_valid = drive.valid;
    for (int n = 0; n < kLanes; ++n)
      put(top_->adc_data, 7 * n, 7,
          static_cast<uint64_t>(drive.valid ? drive.samples[n] : junk()) & 0x7F);
    top_->seq_sample = drive.sample;
    top_->seq_last = drive.last;
    top_->seq_discard = drive.discard;
    top_->clk = 0;
    top_->eval();

    // Snapshot held in this cycle
    bool snap = false;
    if (!due_.empty() && due_.front().cycle == now_) {
      snapshot_ = due_.front().sums;
      due_.pop_front();
      snap = true;
      ++snapshots;
    }
    if (out_of_reset) compare(snap);

    // Reference sums of the cycle
    if (out_of_reset) {
      if (drive.discard) running_.clear();
      if (drive.sample) {
        if (!drive.valid || !accepted_) report("stimulus samples an ineligible word");
        for (int n = 0; n < kLanes; ++n) {
          const int k = n % kSubadcs;
          const int x = drive.samples[n];
          const int before = n == 0 ? previous_ : drive.samples[n - 1];
          running_.s1[k] += x;
          running_.s2[k] += std::abs(x);
          running_.s3[k] += std::abs(x - before);
          running_.fs[k] += (x == -64 || x == 63) ? 1 : 0;
        }
        ++words;
        if (drive.last) {
          due_.push_back({now_ + kSnapDelay, running_});
          running_.clear();
        }
      }
      accepted_ = drive.valid;
      if (drive.valid) previous_ = drive.samples[kLanes - 1];
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++now_;
  }

  uint64_t now() const { return now_; }

 private:
  void compare(bool snap) {
    if ((top_->stat_snap != 0) != snap)
      report("stat_snap " + std::to_string(top_->stat_snap) + ", expected " + std::to_string(snap));
    const char* names[4] = {"S1", "S2", "S3", "FS"};
    for (int k = 0; k < kSubadcs; ++k) {
      const int64_t seen[4] = {sign_extend(get(top_->stat_s1, k * kStatW, kStatW), kStatW),
                               static_cast<int64_t>(get(top_->stat_s2, k * kStatW, kStatW)),
                               static_cast<int64_t>(get(top_->stat_s3, k * kStatW, kStatW)),
                               static_cast<int64_t>(get(top_->stat_fs, k * kStatW, kStatW))};
      const int64_t want[4] = {snapshot_.s1[k], snapshot_.s2[k], snapshot_.s3[k], snapshot_.fs[k]};
      for (int i = 0; i < 4; ++i)
        if (seen[i] != want[i]) {
          report(std::string(names[i]) + "[" + std::to_string(k) + "] " +
                 std::to_string(seen[i]) + ", expected " + std::to_string(want[i]));
          return;
        }
    }
  }

  void report(const std::string& text) {
    ++mismatches;
    if (reported_++ < kMaxReported)
      std::printf("  %s cycle %llu: %s\n", test.c_str(), static_cast<unsigned long long>(now_),
                  text.c_str());
  }

  uint32_t junk() {
    junk_ ^= junk_ << 13;
    junk_ ^= junk_ >> 17;
    junk_ ^= junk_ << 5;
    return junk_;
  }

  VerilatedContext* context_;
  Vlq_tic_stats* top_;
  uint64_t now_ = 0;
  Sums running_;
  Sums snapshot_;
  std::deque<Due> due_;
  bool accepted_ = false;
  int previous_ = 0;
  int reported_ = 0;
  uint32_t junk_ = 0x2545F491u;
};

// ----------------------------------------------------------------------------
// Window sequencer of the tests
// ----------------------------------------------------------------------------
// Runs windows of 2^window sampled words as lq_tic_seq would: a sampled word
// is eligible, and a discard falls inside a window only. Windows are T_U + 1
// cycles apart or more, or 1 to 5 cycles apart as after a hold early in
// ESTIMATE with SETTLE 0, where the last window's snapshot is still in flight.
struct Plan {
  int window = 4;
  double valid = 1.0;
  int decimate = 1;
  double discard = 0.0;        // chance per window of a discard inside it
  int reset_window = -1;       // window cut by an engine reset, or -1
  bool reset_in_gap = false;   // the reset falls just after the window's last word
  bool short_gap = false;      // next window within the snapshot delay, as after a hold
  std::function<int(std::mt19937_64&, int, int)> sample;  // sample of lane, word
};

int uniform(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

void run_plan(Bench& bench, std::mt19937_64& rng, const Plan& plan, int windows) {
  std::bernoulli_distribution valid_draw(plan.valid);
  std::bernoulli_distribution discard_draw(plan.discard);
  bool accepted = false;
  int word_index = 0;
  int decimation = 0;
  Drive drive;
  auto step = [&](bool collect, bool& sampled_out, bool last_word, bool discard) {
    drive.valid = valid_draw(rng);
    if (drive.valid)
      for (int n = 0; n < kLanes; ++n) drive.samples[n] = plan.sample(rng, n, word_index);
    drive.discard = discard;
    drive.sample = false;
    drive.last = false;
    sampled_out = false;
    if (collect && !discard && drive.valid && accepted) {
      if (++decimation >= plan.decimate) {
        decimation = 0;
        drive.sample = true;
        drive.last = last_word;
        sampled_out = true;
      }
    }
    bench.cycle(drive);
    accepted = drive.valid;
    if (drive.valid) ++word_index;
  };

  for (int w = 0; w < windows; ++w) {
    const int total = 1 << plan.window;
    const int cut = discard_draw(rng) ? uniform(rng, 0, total - 1) : -1;
    const bool reset = w == plan.reset_window;
    const int reset_at = reset && !plan.reset_in_gap ? uniform(rng, 1, total - 1) : -1;
    int sampled = 0;
    bool sampled_now = false;
    decimation = 0;
    while (sampled < total) {
      if (sampled == reset_at) {
        bench.reset(uniform(rng, 1, 3));
        accepted = false;
        break;
      }
      const bool discard = cut >= 0 && sampled == cut && uniform(rng, 0, 3) == 0;
      step(true, sampled_now, sampled == total - 1, discard);
      if (discard) break;
      if (sampled_now) ++sampled;
    }

    // The engine reset can also meet the snapshot of the window in flight
    int gap = plan.short_gap ? uniform(rng, 1, kSnapDelay) : kUpdateLatency + 1 + uniform(rng, 0, 8);
    if (reset && plan.reset_in_gap) {
      const int before = uniform(rng, 0, kSnapDelay);
      for (int c = 0; c < before; ++c) step(false, sampled_now, false, false);
      bench.reset(uniform(rng, 1, 3));
      accepted = false;
      gap -= before;
    }
    for (int c = 0; c < gap; ++c) step(false, sampled_now, false, false);
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vlq_tic_stats>(context.get());

  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg != nullptr && std::strlen(seed_arg) > 6) seed = std::strtoull(seed_arg + 6, nullptr, 0);

  auto random_sample = [](std::mt19937_64& rng, int, int) { return uniform(rng, -64, 63); };
  auto low_sample = [](std::mt19937_64& rng, int, int) { return uniform(rng, -3, 3); };
  auto rail_sample = [](std::mt19937_64& rng, int, int) { return uniform(rng, 0, 1) ? 63 : -64; };
  auto low_rail = [](std::mt19937_64&, int, int) { return -64; };
  auto high_rail = [](std::mt19937_64&, int, int) { return 63; };
  auto alternate = [](std::mt19937_64&, int lane, int word) {
    return ((lane + word * kLanes) & 1) ? 63 : -64;
  };

  struct Case {
    const char* name;
    Plan plan;
    int windows;
  };
  std::vector<Case> cases;
  auto add = [&](const char* name, int window, double valid, int decimate, double discard,
                 int reset_window, std::function<int(std::mt19937_64&, int, int)> sample,
                 int windows, bool reset_in_gap = false, bool short_gap = false) {
    Plan plan;
    plan.window = window;
    plan.valid = valid;
    plan.decimate = decimate;
    plan.discard = discard;
    plan.reset_window = reset_window;
    plan.reset_in_gap = reset_in_gap;
    plan.short_gap = short_gap;
    plan.sample = sample;
    cases.push_back({name, plan, windows});
  };
  add("random", 4, 1.0, 1, 0.0, -1, random_sample, 12);
  add("random_gaps", 5, 0.7, 1, 0.0, -1, random_sample, 8);
  add("decimated", 4, 0.9, 3, 0.0, -1, random_sample, 6);
  add("small_signal", 6, 1.0, 1, 0.0, -1, low_sample, 4);
  add("full_scale", 5, 0.95, 1, 0.0, -1, rail_sample, 6);
  add("discard", 5, 0.9, 1, 0.7, -1, random_sample, 16);
  add("reset_mid_window", 5, 0.9, 1, 0.3, 3, random_sample, 8);
  add("reset_after_last", 4, 1.0, 1, 0.0, 2, random_sample, 6, true);
  add("discard_after_last", 2, 0.9, 1, 0.8, -1, random_sample, 40, false, true);
  add("widest_low", 16, 1.0, 1, 0.0, -1, low_rail, 1);
  add("widest_high", 16, 1.0, 1, 0.0, -1, high_rail, 1);
  add("widest_steps", 16, 1.0, 1, 0.0, -1, alternate, 1);

  std::printf("tic_stats_unit: LANES=%d SUBADCS=%d STAT_W=%d seed=%llu\n", kLanes, kSubadcs,
              kStatW, static_cast<unsigned long long>(seed));

  int passed = 0;
  int failed = 0;
  Bench bench(context.get(), top.get());
  top->clk = 0;
  top->eng_rst_n = 0;
  top->eval();
  for (std::size_t t = 0; t < cases.size(); ++t) {
    const Case& test = cases[t];
    std::mt19937_64 rng(seed * 1000003u + t);
    bench.test = test.name;
    bench.mismatches = 0;
    bench.snapshots = 0;
    bench.words = 0;
    bench.reset(2);
    run_plan(bench, rng, test.plan, test.windows);
    const bool ok = bench.mismatches == 0 && bench.snapshots > 0;
    std::printf("%s tic_stats_unit %s: %llu sampled words, %llu snapshots, %llu mismatches\n",
                ok ? "PASS" : "FAIL", test.name, static_cast<unsigned long long>(bench.words),
                static_cast<unsigned long long>(bench.snapshots),
                static_cast<unsigned long long>(bench.mismatches));
    ok ? ++passed : ++failed;
  }
  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
