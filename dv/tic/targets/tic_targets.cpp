// ============================================================================
// tic_targets.cpp : acquisition, tracking and toggle runs of lq_tic
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vlq_tic.h"
#include "lq_tic_harness.h"
#include "lq_tic_regs.h"
#include "perf_toggle.h"
#include "tic_measure.h"

#ifndef TIC_LANES
#define TIC_LANES 160
#endif
#ifndef TIC_SUBADCS
#define TIC_SUBADCS 16
#endif

namespace {

using tic::Codes;
using tic::Figure;
using tic::Stimulus;

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int      kLanes          = TIC_LANES;
constexpr int      kSubAdcs        = TIC_SUBADCS;
constexpr int64_t  kBudget         = int64_t(1) << 26;  // samples per interval
constexpr int      kResetCycles    = 4;
constexpr double   kSineLimit      = 0.5;                // dB below the best codes
constexpr double   kSerialLimit    = 0.2;
constexpr double   kToggleLimit    = 0.05;
constexpr uint64_t kWaveSeed       = 11;
constexpr uint64_t kMeasureSeed    = 901;
constexpr int      kPhaseTrack     = 4;

using Harness = TicHarness<Vlq_tic>;

struct Options {
  std::string mode;
  std::string levels_path;
  std::string flops_path;
  std::vector<std::string> names;
  std::vector<uint64_t> seeds;
  int delay = tic::kDefaultDelay;
  std::vector<std::pair<uint32_t, uint32_t>> writes;  // ahead of the start, for exploring other reset values
  std::string writes_text;
};

bool add_write(const std::string& assignment, Options& options) {
  static const std::map<std::string, uint32_t> registers = {
      {"window", LQ_TIC_REG_WINDOW},       {"decimate", LQ_TIC_REG_DECIMATE},
      {"settle", LQ_TIC_REG_SETTLE},       {"phase_windows", LQ_TIC_REG_PHASE_WINDOWS},
      {"step_acq", LQ_TIC_REG_STEP_ACQ},   {"step_trk", LQ_TIC_REG_STEP_TRK},
      {"max_step", LQ_TIC_REG_MAX_STEP},   {"los_level", LQ_TIC_REG_LOS_LEVEL},
      {"lock_windows", LQ_TIC_REG_LOCK_WINDOWS}};
  size_t equals = assignment.find('=');
  if (equals == std::string::npos) return false;
  auto found = registers.find(assignment.substr(0, equals));
  if (found == registers.end()) return false;
  options.writes.emplace_back(found->second, static_cast<uint32_t>(std::strtoul(assignment.c_str() + equals + 1, nullptr, 0)));
  options.writes_text += ", " + assignment;
  return true;
}

struct Tally {
  int passed = 0;
  int failed = 0;
  void check(bool pass) { pass ? ++passed : ++failed; }
};

const char* verdict(bool pass) { return pass ? "PASS" : "FAIL"; }

// ----------------------------------------------------------------------------
// One engine on the PHY
// ----------------------------------------------------------------------------
// The harness hands the source the trims of the previous cycle, so the PHY
// delay is one cycle short of the delay seen from the trim ports.
struct Run {
  uint64_t seed = 0;
  tic::Mismatch mismatch;
  std::unique_ptr<Harness> harness;
  std::unique_ptr<tic::Phy> phy;
  bool streaming = false;
  bool tracking = false;
  int64_t track_sample = -1;
  std::string problem;

  Run(const Stimulus& stimulus, uint64_t mismatch_seed, std::shared_ptr<tic::Waveform> waveform, int delay)
      : seed(mismatch_seed), mismatch(tic::draw_mismatch(mismatch_seed, kSubAdcs)) {
    harness = std::make_unique<Harness>(kLanes, kSubAdcs, static_cast<uint32_t>(mismatch_seed));
    double adc_noise = stimulus.source == tic::Source::kSine ? stimulus.noise_lsb : 0.0;
    phy = std::make_unique<tic::Phy>(waveform, mismatch, adc_noise, kWaveSeed + mismatch_seed, delay - 1);
    harness->set_source([this](std::vector<int>& samples, bool& hold) {
      hold = false;
      if (!streaming) return false;
      phy->word(kLanes, codes(), samples);
      return true;
    });
  }

  Codes codes() const {
    Codes out;
    const auto& trims = harness->trims();
    for (int k = 0; k < kSubAdcs; ++k) {
      out.offset[k] = trims[0][k];
      out.gain[k] = trims[1][k];
      out.skew[k] = trims[2][k];
    }
    return out;
  }

  // Reset, TRACK onto irq, any register writes with RUN at 0, then the
  // stream from codes 0
  void start(const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
    harness->hard_reset(kResetCycles);
    bool refused = harness->apb_write(LQ_TIC_REG_INT_ENABLE, 1u << LQ_TIC_INT_TRACK);
    if (!writes.empty()) {
      refused |= harness->apb_write(LQ_TIC_REG_CTRL, 0);
      for (const auto& write : writes) refused |= harness->apb_write(write.first, write.second);
      refused |= harness->apb_write(LQ_TIC_REG_CTRL, 1u << LQ_TIC_CTRL_RUN);
    }
    if (refused) problem = "register write refused";
    streaming = true;
  }

  void step() {
    harness->step();
    if (!tracking && harness->irq()) {
      tracking = true;
      track_sample = phy->samples_sent();
    }
  }

  int phase() { return static_cast<int>((harness->apb_read(LQ_TIC_REG_STATUS) >> LQ_TIC_STATUS_PHASE_LSB) & 7); }
};

// Runs in step on one waveform until every PHY has sent the samples
void stream_until(std::vector<std::unique_ptr<Run>>& runs, int64_t samples) {
  for (;;) {
    bool more = false;
    for (auto& run : runs)
      if (run->phy->samples_sent() < samples) {
        run->step();
        more = true;
      }
    if (!more) return;
  }
}

void print_header(const Stimulus& stimulus) {
  if (stimulus.source == tic::Source::kSine)
    std::printf("%s: sine at %.7f fs, -1 dBFS, sub-ADC noise %.2f LSB, LANES = %d, SUBADCS = %d\n",
                stimulus.name.c_str(), stimulus.frequency, stimulus.noise_lsb, kLanes, kSubAdcs);
  else
    std::printf("%s: channel, noise %.4f LSB, phase code %d, serial DFE at P %d, LANES = %d, SUBADCS = %d\n",
                stimulus.name.c_str(), stimulus.noise_lsb, stimulus.phase_code, stimulus.main_pos, kLanes,
                kSubAdcs);
}

// ============================================================================
// Acquisition and tracking
// ============================================================================
void run_acquire(const Options& options, const Stimulus& stimulus, bool track, Tally& tally) {
  print_header(stimulus);
  std::shared_ptr<tic::Waveform> waveform = tic::make_waveform(stimulus, kWaveSeed);
  std::vector<std::unique_ptr<Run>> runs;
  for (uint64_t seed : options.seeds) runs.push_back(std::make_unique<Run>(stimulus, seed, waveform, options.delay));
  for (auto& run : runs) run->start(options.writes);

  std::vector<Codes> acquired;
  std::vector<int> acquired_phase;
  stream_until(runs, kBudget);
  for (auto& run : runs) {
    acquired.push_back(run->codes());
    acquired_phase.push_back(run->phase());
  }

  std::vector<Codes> tracked;
  std::vector<bool> stayed;
  if (track) {
    stream_until(runs, 2 * kBudget);
    for (auto& run : runs) {
      tracked.push_back(run->codes());
      stayed.push_back(run->phase() == kPhaseTrack);
    }
  }

  const bool sine = stimulus.source == tic::Source::kSine;
  const double limit = sine ? kSineLimit : kSerialLimit;
  const char* figure = sine ? "SNDR" : "equalized SNR";
  for (size_t r = 0; r < runs.size(); ++r) {
    Run& run = *runs[r];
    Codes best = tic::best_codes(run.mismatch);
    std::vector<Codes> sets = {best, acquired[r]};
    if (track) sets.push_back(tracked[r]);
    std::vector<Figure> figures = tic::measure(stimulus, run.mismatch, sets, kMeasureSeed);
    int errors = run.harness->assertion_errors();
    if (errors && run.problem.empty()) run.problem = std::to_string(errors) + " assertion errors";

    std::printf("  %s seed %llu, %s, TRACK from sample %lld\n", stimulus.name.c_str(),
                static_cast<unsigned long long>(run.seed), tic::describe(run.mismatch).c_str(),
                static_cast<long long>(run.track_sample));
    std::printf("    best codes     %s\n", tic::describe(best, kSubAdcs).c_str());
    std::printf("    after 2^26     %s\n", tic::describe(acquired[r], kSubAdcs).c_str());
    bool pass = run.problem.empty() && acquired_phase[r] == kPhaseTrack && figures[1].db >= figures[0].db - limit;
    tally.check(pass);
    std::printf("    acquisition: %s %6.2f dB, best codes %6.2f dB, difference %+5.2f dB, limit %.1f dB, phase %d  %s\n",
                figure, figures[1].db, figures[0].db, figures[1].db - figures[0].db, limit, acquired_phase[r],
                verdict(pass));
    if (track) {
      std::printf("    after 2^27     %s\n", tic::describe(tracked[r], kSubAdcs).c_str());
      bool kept = run.problem.empty() && stayed[r] && figures[2].db >= figures[0].db - limit;
      tally.check(kept);
      std::printf("    tracking:    %s %6.2f dB, best codes %6.2f dB, difference %+5.2f dB, limit %.1f dB, in TRACK %s  %s\n",
                  figure, figures[2].db, figures[0].db, figures[2].db - figures[0].db, limit,
                  stayed[r] ? "yes" : "no", verdict(kept));
    }
    if (!run.problem.empty()) std::printf("    problem: %s\n", run.problem.c_str());
    std::fflush(stdout);
  }
}

// ============================================================================
// Toggles
// ============================================================================
// Flip-flop toggles of the counted units per sample, from the first word to
// the entry of TRACK, and over the next 2^26 samples in TRACK
void run_toggles(const Options& options, const Stimulus& stimulus, Tally& tally) {
  print_header(stimulus);
  std::shared_ptr<tic::Waveform> waveform = tic::make_waveform(stimulus, kWaveSeed);
  Run run(stimulus, options.seeds.front(), waveform, options.delay);

  ToggleCounter counter;
  std::string error;
  if (!counter.load(options.flops_path, *run.harness->top().contextp(), "top.lq_tic", error)) {
    std::printf("  %s: %s  FAIL\n", stimulus.name.c_str(), error.c_str());
    tally.check(false);
    return;
  }
  bool counting = false;
  run.harness->set_monitor([&](const TicPortCycle&) {
    if (counting) counter.sample();
  });

  run.start(options.writes);
  counter.restart();
  counting = true;
  int64_t limit = 4 * kBudget;
  while (!run.tracking && run.phy->samples_sent() < limit) run.step();
  double acquisition = counter.toggles() / static_cast<double>(std::max<int64_t>(run.phy->samples_sent(), 1));
  auto acquisition_units = counter.by_unit();
  int64_t acquisition_samples = run.phy->samples_sent();

  counter.restart();
  int64_t first = run.phy->samples_sent();
  while (run.phy->samples_sent() < first + kBudget) run.step();
  double tracking = counter.toggles() / static_cast<double>(run.phy->samples_sent() - first);
  auto tracking_units = counter.by_unit();
  counting = false;

  bool complete = run.tracking && run.problem.empty() && run.harness->assertion_errors() == 0;
  double ratio = acquisition > 0.0 ? tracking / acquisition : 1.0;
  bool pass = complete && ratio <= kToggleLimit;
  tally.check(pass);
  std::printf("  %s seed %llu, %llu flip-flop bits in lq_tic_stats, lq_tic_estimate and lq_tic_loop\n",
              stimulus.name.c_str(), static_cast<unsigned long long>(run.seed),
              static_cast<unsigned long long>(counter.bits()));
  std::printf("    acquisition %10.5f per sample over %lld samples (", acquisition,
              static_cast<long long>(acquisition_samples));
  for (size_t u = 0; u < acquisition_units.size(); ++u)
    std::printf("%s%s %.5f", u ? ", " : "", acquisition_units[u].first.c_str(),
                acquisition_units[u].second / static_cast<double>(acquisition_samples));
  std::printf(")\n    tracking    %10.5f per sample over %lld samples (", tracking, static_cast<long long>(kBudget));
  for (size_t u = 0; u < tracking_units.size(); ++u)
    std::printf("%s%s %.5f", u ? ", " : "", tracking_units[u].first.c_str(),
                tracking_units[u].second / static_cast<double>(kBudget));
  std::printf(")\n    ratio %.4f, limit <= %.2f  %s\n", ratio, kToggleLimit, verdict(pass));
  if (!complete) std::printf("    problem: TRACK %s, %s\n", run.tracking ? "entered" : "never entered", run.problem.c_str());
  std::fflush(stdout);
}

// ============================================================================
// Command line
// ============================================================================
bool parse(int argc, char** argv, Options& options) {
  if (argc < 3) return false;
  options.mode = argv[1];
  options.levels_path = argv[2];
  for (int a = 3; a < argc; ++a) {
    std::string arg = argv[a];
    if (arg == "--flops" && a + 1 < argc)
      options.flops_path = argv[++a];
    else if (arg == "--seed" && a + 1 < argc)
      options.seeds.push_back(std::strtoull(argv[++a], nullptr, 0));
    else if (arg == "--delay" && a + 1 < argc)
      options.delay = std::atoi(argv[++a]);
    else if (arg.find('=') != std::string::npos) {
      if (!add_write(arg, options)) return false;
    } else
      options.names.push_back(arg);
  }
  if (options.seeds.empty()) options.seeds = {1, 2, 3, 4};
  if (options.delay < 2 || options.delay > tic::kMaxDelay + 1) return false;
  return options.mode == "acquire" || options.mode == "track" ||
         (options.mode == "toggles" && !options.flops_path.empty());
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::fprintf(stderr, "usage: %s acquire|track|toggles LEVELS [--flops LIST] [--seed N]... [--delay CYCLES] "
                 "[register=value]... [STIMULUS]...\n", argv[0]);
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  Tally tally;
  std::vector<Stimulus> list;
  try {
    list = tic::stimuli(options.levels_path);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n0 passed, 1 failed\n", error.what());
    return 1;
  }
  std::printf("%s, LANES = %d, SUBADCS = %d, PHY delay %d cycles, register reset values%s\n", options.mode.c_str(),
              kLanes, kSubAdcs, options.delay, options.writes.empty() ? "" : (" except" + options.writes_text.substr(1)).c_str());

  for (const std::string& name : options.names.empty() ? std::vector<std::string>{"sine011", "sine041", "b2b", "2km"}
                                                        : options.names) {
    const Stimulus* stimulus = tic::find_stimulus(list, name);
    if (!stimulus) {
      std::printf("%s: no such stimulus  FAIL\n", name.c_str());
      tally.check(false);
      continue;
    }
    try {
      if (options.mode == "toggles")
        run_toggles(options, *stimulus, tally);
      else
        run_acquire(options, *stimulus, options.mode == "track", tally);
    } catch (const std::exception& error) {
      std::printf("%s: stopped, %s  FAIL\n", name.c_str(), error.what());
      tally.check(false);
    }
  }
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed ? 1 : 0;
}
