// ============================================================================
// lq_sd_tests_probe.cpp : exact-cycle and corner tests of the lq_sd top
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <utility>
#include <vector>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

// ----------------------------------------------------------------------------
// Placed transfers
// ----------------------------------------------------------------------------
unsigned long long wide(uint64_t value) { return static_cast<unsigned long long>(value); }

struct Transfer {
  bool error = false;
  uint32_t data = 0;
  uint64_t cycle = 0;
};

// Setup in cycle when - 1 and access in cycle when, unless pready holds it
Transfer access_at(SdBench& bench, uint64_t when, bool write, uint32_t addr, uint32_t data) {
  auto& harness = bench.harness;
  if (bench.cycle() + 1 > when) {
    bench.expect(false, "access for cycle %llu asked in cycle %llu", wide(when),
                 wide(bench.cycle()));
    when = bench.cycle() + 1;
  }
  bench.run_until(when - 1);
  harness.apb_setup(write, addr, data);
  harness.step();
  harness.apb_access();
  int waited = 0;
  do {
    harness.step();
  } while (!harness.access() && ++waited < 1000);
  harness.apb_idle();
  return {harness.pslverr(), harness.prdata(), harness.last_access_cycle()};
}

Transfer read_at(SdBench& bench, uint64_t when, uint32_t addr) {
  return access_at(bench, when, false, addr, 0);
}

Transfer write_at(SdBench& bench, uint64_t when, uint32_t addr, uint32_t data) {
  return access_at(bench, when, true, addr, data);
}

int read_signed(SdBench& bench, uint32_t addr) {
  return static_cast<int32_t>(bench.read_ok(addr));
}

// Single cycles of hold, kept by the test
void hold_on_cycles(SdBench& bench, std::set<uint64_t>& cycles) {
  bench.hold_rule = [&cycles](uint64_t cycle) { return cycles.count(cycle) != 0; };
}

// Words at the given cycles only, ahead of any traffic setting
void quiet(SdBench& bench) {
  bench.traffic = false;
  bench.valid_rule = nullptr;
}

// Output words counted by the cycle they leave in
struct OutputLog {
  std::vector<uint64_t> cycles;
  size_t between(uint64_t first, uint64_t last) const {
    size_t count = 0;
    for (uint64_t cycle : cycles) count += cycle >= first && cycle <= last;
    return count;
  }
};

// ----------------------------------------------------------------------------
// PRBS31 checker from the interface text
// ----------------------------------------------------------------------------
// Checks over the port symbols in line order. A word on the port in cycle u
// acts from cycle u + 4. Valid while PRBS_CTRL.EN stays 1 and no reset comes.
class PrbsTrack {
 public:
  explicit PrbsTrack(int lanes) : lanes_(lanes) {}

  int add(uint64_t cycle, const std::vector<uint8_t>& symbols) {
    int checks = word_checks(history_, symbols);
    words_.push_back({cycle, checks});
    seen_.push_back(checks);
    return checks;
  }

  static int word_checks(uint32_t& history, const std::vector<uint8_t>& symbols) {
    int checks = 0;
    for (uint8_t symbol : symbols)
      for (int k = 1; k >= 0; --k) {
        uint32_t bit = (symbol >> k) & 1u;
        checks += static_cast<int>(bit ^ ((history >> 27) & 1u) ^ ((history >> 30) & 1u));
        history = ((history << 1) | bit) & 0x7FFFFFFFu;
      }
    return checks;
  }

  void settle(uint64_t now) {
    while (!words_.empty() && words_.front().first + kPrbsDelay <= now) {
      int checks = words_.front().second;
      words_.pop_front();
      if (lock_) count_ += static_cast<uint64_t>(checks);
      if (checks >= lanes_ / 2) {
        lock_ = false;
        run_ = 0;
      } else if (checks == 0) {
        if (++run_ >= kPrbsLockRun) lock_ = true;
      } else {
        run_ = 0;
      }
    }
  }

  uint64_t count(uint64_t now) {
    settle(now);
    return count_;
  }
  bool lock(uint64_t now) {
    settle(now);
    return lock_;
  }
  void clear(uint64_t now) {
    settle(now);
    count_ = 0;
  }
  const std::vector<int>& seen() const { return seen_; }

 private:
  int lanes_;
  uint32_t history_ = 0;
  std::deque<std::pair<uint64_t, int>> words_;
  std::vector<int> seen_;
  bool lock_ = false;
  int run_ = 0;
  uint64_t count_ = 0;
};

// Compares every PRBS_STATUS and PRBS_ERR_LO read with the track, and
// follows PRBS_CLEAR. Reads of the word count come from the same observer.
void watch_prbs(SdBench& bench, PrbsTrack& track, int& compared) {
  bench.observer = [&bench, &track, &compared](const SdPortCycle& port) {
    if (port.dec_valid) track.add(port.cycle, *port.symbols);
    if (!(port.psel && port.penable && port.pready) || port.pslverr) return;
    if (port.pwrite) {
      if (port.paddr == kRegCmd && (port.pwdata & kCmdPrbsClear)) track.clear(port.cycle);
      return;
    }
    if (port.paddr == kRegPrbsErrLo) {
      uint32_t expected = static_cast<uint32_t>(track.count(port.cycle));
      bench.expect(port.prdata == expected, "cycle %llu: PRBS_ERR_LO %u, checker from the text %u",
                   wide(port.cycle), port.prdata, expected);
      ++compared;
    } else if (port.paddr == kRegPrbsStatus) {
      uint32_t expected = track.lock(port.cycle) ? 1u : 0u;
      bench.expect(port.prdata == expected, "cycle %llu: PRBS_STATUS %u, checker from the text %u",
                   wide(port.cycle), port.prdata, expected);
      ++compared;
    }
  };
}

// ----------------------------------------------------------------------------
// Planned line
// ----------------------------------------------------------------------------
// Output word W, lane n decides stream index LANES x W + n - H. A plan holds
// the level of every output lane, and the input words are built from it on a
// clean 1+D line. Level 0 (-96) is the quiet background, whose bits are 0.
// Only the all-0 path has zero cost on a quiet stretch, so it is decided
// exactly at every BLOCK.
struct LinePlan {
  int lanes;
  int half;
  std::vector<std::vector<int>> out;

  LinePlan(int lane_count, int half_block) : lanes(lane_count), half(half_block) {}

  void add_quiet(int words) {
    for (int k = 0; k < words; ++k) out.emplace_back(lanes, 0);
  }

  int level_at(int64_t index) const {
    if (index < 0) return 0;
    int64_t position = index + half;
    size_t word = static_cast<size_t>(position / lanes);
    if (word >= out.size()) return 0;
    return out[word][static_cast<int>(position % lanes)];
  }

  // Samples of input word `word`
  void fill(size_t word, std::vector<int>& samples) const {
    for (int n = 0; n < lanes; ++n) {
      int64_t index = static_cast<int64_t>(word) * lanes + n;
      int level = level_at(index);
      int previous = level_at(index - 1);
      samples[n] = 16 * (kSdAmplitude[level] + kSdAmplitude[previous]);
    }
  }

  // Checks of each planned output word, from a cleared history
  std::vector<int> checks() const {
    std::vector<int> result;
    uint32_t history = 0;
    std::vector<uint8_t> symbols(lanes);
    for (const auto& word : out) {
      for (int n = 0; n < lanes; ++n) symbols[n] = static_cast<uint8_t>(sd_level_to_gray(word[n]));
      result.push_back(PrbsTrack::word_checks(history, symbols));
    }
    return result;
  }
};

// Appends one word with isolated non-zero levels whose checks sum to goal,
// followed by quiet words. The spill of late bits into the next words stays
// below LANES / 2 when keep_lock is set. Returns false when no placement was
// found, in which case the last try is kept.
bool add_checked_word(SdBench& bench, LinePlan& plan, int goal, bool keep_lock, int quiet_after) {
  const int lanes = plan.lanes;
  const size_t at = plan.out.size();
  plan.add_quiet(1 + quiet_after);
  uint32_t start_history = 0;
  {
    std::vector<uint8_t> symbols(lanes);
    for (size_t w = 0; w < at; ++w) {
      for (int n = 0; n < lanes; ++n)
        symbols[n] = static_cast<uint8_t>(sd_level_to_gray(plan.out[w][n]));
      PrbsTrack::word_checks(start_history, symbols);
    }
  }
  std::vector<uint8_t> symbols(lanes);
  for (int attempt = 0; attempt < 20000; ++attempt) {
    std::vector<int>& word = plan.out[at];
    std::fill(word.begin(), word.end(), 0);
    int marks = bench.random_int(1, std::max(1, std::min(goal, lanes / 2)));
    for (int k = 0; k < marks; ++k) {
      int lane = bench.random_int(1, lanes - 2);
      if (word[lane - 1] || word[lane + 1]) continue;
      word[lane] = bench.random_int(1, 3);
    }
    uint32_t history = start_history;
    bool fits = true;
    for (size_t w = at; w < plan.out.size() && fits; ++w) {
      for (int n = 0; n < lanes; ++n)
        symbols[n] = static_cast<uint8_t>(sd_level_to_gray(plan.out[w][n]));
      int checks = PrbsTrack::word_checks(history, symbols);
      if (w == at)
        fits = checks == goal;
      else if (keep_lock)
        fits = checks < lanes / 2;
    }
    if (fits) return true;
  }
  return false;
}

// ----------------------------------------------------------------------------
// Sets
// ----------------------------------------------------------------------------
void write_grid_spread(SdBench& bench, int unit, int spread, int* values) {
  for (int i = 0; i < kRefs; ++i)
    values[i] = std::min(127, std::max(-128, SdBench::grid(unit, i) +
                                                 bench.random_int(-spread, spread)));
  bench.write_set(values);
}

}  // namespace

// ============================================================================
// Register reads placed on every cycle around an update
// ============================================================================
// One update word is accepted in cycle t and a second word follows the
// commit that it requests. A single read is placed in one cycle of t + L - 1
// to t + L + 8, which covers the shadow, count and pending changes of
// t + L + 3 and t + L + 4, the snapshot of t + L + 4 and the commit.
SD_TEST(probe_read_timing, kSdSmall) {
  start(bench);
  bench.stimulus = "single 1+D words sigma 8, STEP_ACQ 11, COMMIT_INTVL 1, ERR_WINDOW 0, "
                   "one read per cycle offset";
  const int latency = bench.model.latency();
  bench.write_ok(kRegCommitIntvl, 1);
  bench.write_ok(kRegErrWindow, 0);
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 4));
  bench.sigma = 8.0;
  quiet(bench);

  const uint32_t targets[] = {kRegShadowRef0, kRegActiveRef0, kRegUpdateCount, kRegCommitCount,
                              kRegStatus,     kRegErrPowerLo, kRegErrWindows};
  int round = 0;
  for (uint32_t base : targets)
    for (int offset = latency - 1; offset <= latency + 8; ++offset, ++round) {
      uint32_t addr = base;
      if (base == kRegShadowRef0 || base == kRegActiveRef0) addr += 4 * (round % kRefs);
      uint64_t t = bench.cycle() + 2;
      uint64_t second = t + latency + 4 + round % 2;
      bench.send_at(t);
      bench.send_at(second);
      read_at(bench, t + offset, addr);
      bench.run_until(second + latency + 6);
    }
  drain(bench);
  bench.expect_words(2 * round, "read timing");
}

// ============================================================================
// Write timing against words
// ============================================================================
// CTRL.PRECODE written around the output of a three-word burst with gaps
SD_TEST(probe_precode_timing, kSdSmall) {
  start(bench);
  bench.stimulus = "precoded 1+D PAM4 sigma 3, bursts of three words, PRECODE toggled at "
                   "u - 4 to u + 2 of the first output";
  const int latency = bench.model.latency();
  bench.precode = true;
  bench.sigma = 3.0;
  quiet(bench);
  bool precode = false;
  int words = 0;
  for (int offset = -4; offset <= 2; ++offset)
    for (int gap : {0, 1, 3}) {
      uint64_t t = bench.cycle() + 3;
      for (int k = 0; k < 3; ++k) bench.send_at(t + k * (1 + gap));
      words += 3;
      precode = !precode;
      write_at(bench, t + latency + offset, kRegCtrl, precode ? kCtrlPrecode : 0);
      bench.run_until(t + 2 * (1 + gap) + latency + 3);
    }
  drain(bench);
  bench.expect_words(words, "precode timing");
}

// ADAPT written in cycles t - 2 to t + 1 around a single word accepted in t.
// The word uses the value held in t, so RUN takes effect from offset -1.
SD_TEST(probe_adapt_timing, kSdSmall) {
  start(bench);
  bench.stimulus = "single 1+D words sigma 8, ADAPT RUN and steps written at t - 2 to t + 1";
  const int latency = bench.model.latency();
  bench.write_ok(kRegCommitIntvl, 0);
  bench.write_ok(kRegErrWindow, 0);
  bench.sigma = 8.0;
  quiet(bench);
  bench.stop_adapt();

  for (int variant = 0; variant < 3; ++variant)
    for (int offset = -2; offset <= 1; ++offset) {
      uint32_t before = variant == 0   ? SdBench::adapt_value(false, false, 11, 4)
                        : variant == 1 ? SdBench::adapt_value(true, false, 11, 4)
                                       : SdBench::adapt_value(true, false, 2, 4);
      uint32_t after = variant == 0   ? SdBench::adapt_value(true, false, 11, 4)
                       : variant == 1 ? SdBench::adapt_value(false, false, 11, 4)
                                      : SdBench::adapt_value(true, false, 11, 4);
      bench.write_ok(kRegAdapt, before);
      bench.run(4);
      uint32_t updates = bench.read_ok(kRegUpdateCount);
      uint64_t t = bench.cycle() + 4;
      bench.send_at(t);
      write_at(bench, t + offset, kRegAdapt, after);
      bench.run_until(t + latency + 6);
      uint32_t used = offset <= -1 ? after : before;
      uint32_t expected = updates + ((used & kAdaptRun) ? 1u : 0u);
      uint32_t seen = bench.read_ok(kRegUpdateCount);
      bench.expect(seen == expected, "variant %d offset %d: UPDATE_COUNT %u, expected %u", variant,
                   offset, seen, expected);
      for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
      bench.read_ok(kRegErrPowerLo);
    }
  bench.stop_adapt();
  drain(bench);
}

// COMMIT_INTVL and ERR_WINDOW are taken as held in t + L + 2. Each is
// written in t + L to t + L + 3 with a value that ends the interval or
// window only if it is already held then.
SD_TEST(probe_limit_timing, kSdSmall) {
  start(bench);
  bench.stimulus = "single 1+D words sigma 6, COMMIT_INTVL 5 to 2 and ERR_WINDOW 3 to 1 "
                   "written at t + L to t + L + 3";
  const int latency = bench.model.latency();
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 4, 4));
  bench.sigma = 6.0;
  quiet(bench);
  std::set<uint64_t> holds;
  hold_on_cycles(bench, holds);

  // Interval count brought to 2, then the third update meets the write
  for (int offset = 0; offset <= 3; ++offset) {
    bench.write_ok(kRegCommitIntvl, 1);
    uint64_t t = bench.cycle() + 2;
    bench.send_at(t);
    holds.insert(t + latency + 6);
    bench.run_until(t + latency + 8);
    uint32_t status = bench.read_ok(kRegStatus);
    bench.expect((status & kStatusPending) == 0, "offset %d: STATUS 0x%08X, hold left a commit",
                 offset, status);
    bench.write_ok(kRegCommitIntvl, 5);
    for (int k = 0; k < 2; ++k) bench.send_at(bench.cycle() + 1 + 3 * k);
    bench.run(latency + 12);
    t = bench.cycle() + 2;
    bench.send_at(t);
    write_at(bench, t + latency + offset, kRegCommitIntvl, 2);
    status = read_at(bench, t + latency + 5, kRegStatus).data;
    bool expected = offset <= 1;
    bench.expect(((status & kStatusPending) != 0) == expected,
                 "COMMIT_INTVL 2 written at t + L + %d: STATUS 0x%08X, PENDING expected %d",
                 offset, status, expected);
    holds.insert(bench.cycle() + 1);
    bench.run(4);
  }
  bench.write_ok(kRegCommitIntvl, 0);

  // Window count brought to 2 under ERR_WINDOW 3, then the third word
  for (int offset = 0; offset <= 3; ++offset) {
    bench.write_ok(kRegErrWindow, 0);
    bench.send_at(bench.cycle() + 1);
    bench.run(latency + 6);
    bench.write_ok(kRegErrWindow, 3);
    for (int k = 0; k < 2; ++k) bench.send_at(bench.cycle() + 1 + 3 * k);
    bench.run(latency + 12);
    uint32_t windows = bench.read_ok(kRegErrWindows);
    uint64_t t = bench.cycle() + 2;
    bench.send_at(t);
    write_at(bench, t + latency + offset, kRegErrWindow, 1);
    uint32_t seen = read_at(bench, t + latency + 6, kRegErrWindows).data;
    uint32_t expected = (windows + (offset <= 1 ? 1u : 0u)) & 0xFFFF;
    bench.expect(seen == expected,
                 "ERR_WINDOW 1 written at t + L + %d: ERR_WINDOWS %u, expected %u", offset, seen,
                 expected);
    bench.read_ok(kRegErrPowerLo);
  }
  bench.hold_rule = nullptr;
  drain(bench);
}

// CMD.COMMIT in cycles t - 2 to t + 1 around a word in t and one in t + 3
SD_TEST(probe_commit_timing, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 10, shadow moved from the grid, CMD.COMMIT at t - 2 to t + 1";
  const int latency = bench.model.latency();
  bench.sigma = 10.0;
  quiet(bench);
  bench.stop_adapt();
  bench.write_ok(kRegErrWindow, 0);

  for (int round = 0; round < 8; ++round) {
    int offset = -2 + round % 4;
    int set[kRefs];
    write_grid_spread(bench, round % 2 ? 12 : 18, 6, set);
    uint32_t status = bench.read_ok(kRegStatus);
    uint32_t commits = bench.read_ok(kRegCommitCount);
    int tag = static_cast<int>((status >> kStatusTagLsb) & 3);
    uint64_t t = bench.cycle() + 4;
    bench.send_at(t);
    bench.send_at(t + 3);
    write_at(bench, t + offset, kRegCmd, kCmdCommit);

    // Applied to the word in t when the access is in t - 1 or earlier
    bool early = offset <= -1;
    status = read_at(bench, t + offset + 2, kRegStatus).data;
    bool applied = early && offset + 2 > 0;
    int tag_seen = static_cast<int>((status >> kStatusTagLsb) & 3);
    bench.expect(tag_seen == (applied ? (tag + 1) & 3 : tag) &&
                     ((status & kStatusPending) != 0) == !applied,
                 "commit at t%+d: STATUS 0x%08X in cycle t%+d", offset, status, offset + 2);
    bench.run_until(t + 3 + latency + 6);
    uint32_t seen = bench.read_ok(kRegCommitCount);
    bench.expect(seen == commits + 1, "commit at t%+d: COMMIT_COUNT %u, expected %u", offset, seen,
                 commits + 1);
    for (int i = 0; i < kRefs; ++i) {
      int value = read_signed(bench, kRegActiveRef0 + 4 * i);
      bench.expect(value == set[i], "commit at t%+d: ACTIVE_REF%d %d, written %d", offset, i, value,
                   set[i]);
    }
    bench.read_ok(kRegErrPowerLo);
  }
  drain(bench);
  bench.expect_words(16, "commit timing");
}

// ============================================================================
// Datapath reset against words in flight
// ============================================================================
// CTRL.DP_RESET written 1 in cycle c = t + d and 0 in c + 2, so the datapath
// is in reset from c + 1 to c + 4. A word accepted in t_k gives an output
// only when no reset cycle falls in t_k + 1 to t_k + L.
SD_TEST(probe_dp_reset_flight, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 4, three words in t to t + 2 and two after the release, "
                   "CTRL.DP_RESET at t - 1 to t + L + 3";
  const int latency = bench.model.latency();
  bench.sigma = 4.0;
  quiet(bench);
  OutputLog log;
  bench.observer = [&log](const SdPortCycle& port) {
    if (port.dec_valid) log.cycles.push_back(port.cycle);
  };

  for (int d = -1; d <= latency + 3; ++d) {
    uint64_t t = bench.cycle() + 4;
    std::vector<uint64_t> sends = {t, t + 1, t + 2};
    uint64_t c = t + d;
    sends.push_back(c + 4);
    sends.push_back(c + 5);
    for (uint64_t cycle : sends) bench.send_at(cycle);
    write_at(bench, c, kRegCtrl, kCtrlDpReset);
    write_at(bench, c + 2, kRegCtrl, 0);
    uint64_t last = c + 5 + latency + 4;
    bench.run_until(last);

    size_t expected = 0;
    for (uint64_t sent : sends) {
      bool accepted = sent < c + 1 || sent > c + 4;
      bool flushed = sent <= c && c + 1 <= sent + latency;
      expected += accepted && !flushed;
    }
    size_t seen = log.between(t, last);
    bench.expect(seen == expected, "DP_RESET at t%+d: %zu output words, expected %zu", d, seen,
                 expected);
    bench.read_ok(kRegStatus);
  }
  drain(bench);
}

// ============================================================================
// hold against an adaptation request
// ============================================================================
// COMMIT_INTVL 1: the update of a word in t requests in t + L + 3, pending
// from t + L + 4, and the next word comes in t + L + 8. hold in one cycle
// t + L + k: up to k = 2 the commit stands, k = 3 drops the request and k = 4
// to 8 cancel the pending commit.
SD_TEST(probe_hold_request, kSdSmall) {
  start(bench);
  bench.stimulus = "single 1+D words sigma 6, COMMIT_INTVL 1 and 2, one hold cycle around "
                   "the request";
  const int latency = bench.model.latency();
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 6, 4));
  bench.write_ok(kRegCommitIntvl, 1);
  bench.sigma = 6.0;
  quiet(bench);
  std::set<uint64_t> holds;
  hold_on_cycles(bench, holds);

  for (int round = 0; round < 16; ++round) {
    int k = 1 + round % 8;
    uint64_t base = bench.cycle();
    holds.insert(base + 1);
    uint32_t commits = read_at(bench, base + 3, kRegCommitCount).data;
    uint64_t t = base + 5;
    bench.send_at(t);
    holds.insert(t + latency + k);
    uint64_t apply = t + latency + 8;
    bench.send_at(apply);
    uint32_t seen = read_at(bench, apply + 2, kRegCommitCount).data;
    uint32_t expected = commits + (k <= 2 ? 1u : 0u);
    bench.expect(seen == expected, "hold at t + L + %d: COMMIT_COUNT %u, expected %u", k, seen,
                 expected);
    bench.run(latency + 8);
  }

  // A dropped request restarts the interval count as an applied one would
  bench.write_ok(kRegCommitIntvl, 2);
  for (int round = 0; round < 4; ++round) {
    uint64_t base = bench.cycle();
    holds.insert(base + 1);
    uint64_t t = base + 3;
    bench.send_at(t);
    bench.send_at(t + 1);
    holds.insert(t + 1 + latency + 3);
    bench.run_until(t + latency + 10);
    uint64_t third = bench.cycle() + 1;
    bench.send_at(third);
    uint32_t status = read_at(bench, third + latency + 5, kRegStatus).data;
    bench.expect((status & kStatusPending) == 0,
                 "round %d: STATUS 0x%08X after one update past a dropped request", round, status);
    uint64_t fourth = bench.cycle() + 1;
    bench.send_at(fourth);
    status = read_at(bench, fourth + latency + 5, kRegStatus).data;
    bench.expect((status & kStatusPending) != 0,
                 "round %d: STATUS 0x%08X after the second update, PENDING expected", round,
                 status);
    holds.insert(bench.cycle() + 1);
    bench.run(4);
  }
  bench.hold_rule = nullptr;
  drain(bench);
}

// An adaptation commit still pending when BUSY has drained refuses software,
// and hold alone cancels it without any word
SD_TEST(probe_pending_idle, kSdSmall) {
  start(bench);
  bench.stimulus = "one update word with COMMIT_INTVL 1, RUN cleared, no further words, then hold";
  const int latency = bench.model.latency();
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 9, 4));
  bench.write_ok(kRegCommitIntvl, 1);
  bench.sigma = 6.0;
  quiet(bench);
  std::set<uint64_t> holds;
  hold_on_cycles(bench, holds);

  for (int round = 0; round < 4; ++round) {
    uint64_t t = bench.cycle() + 2;
    bench.send_at(t);
    write_at(bench, t + round % 2, kRegAdapt, SdBench::adapt_value(false, false, 9, 4));
    bench.run_until(t + latency + 24);
    uint32_t status = bench.read_ok(kRegStatus);
    uint32_t tag = (status >> kStatusTagLsb) & 3;
    bench.expect(status == (kStatusPending | (tag << kStatusTagLsb)),
                 "round %d: STATUS 0x%08X after the drain, PENDING alone expected", round, status);
    uint32_t commits = bench.read_ok(kRegCommitCount);
    int entry = bench.random_int(0, kRefs - 1);
    int before = read_signed(bench, kRegShadowRef0 + 4 * entry);
    int value = before > 0 ? before - 40 : before + 40;
    bench.write_refused(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value) & 0xFF,
                        "adaptation commit pending");
    bench.write_refused(kRegCmd, kCmdCommit, "adaptation commit pending");
    int after = read_signed(bench, kRegShadowRef0 + 4 * entry);
    bench.expect(after == before, "SHADOW_REF%d %d after a refused write, was %d", entry, after,
                 before);

    holds.insert(bench.cycle() + 1);
    bench.run(3);
    status = bench.read_ok(kRegStatus);
    bench.expect(status == (tag << kStatusTagLsb), "round %d: STATUS 0x%08X after hold", round,
                 status);
    bench.write_ok(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value) & 0xFF);
    int written = read_signed(bench, kRegShadowRef0 + 4 * entry);
    bench.expect(written == value, "SHADOW_REF%d %d, written %d", entry, written, value);
    uint32_t seen = bench.read_ok(kRegCommitCount);
    bench.expect(seen == commits, "COMMIT_COUNT %u after a cancelled commit, was %u", seen,
                 commits);
    bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 9, 4));
  }
  bench.hold_rule = nullptr;
  drain(bench);
}

// ============================================================================
// Refused accesses leave no trace
// ============================================================================
SD_TEST(probe_refused_writes, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet line with PRBS errors, refused writes of every kind, each read back";
  const int latency = bench.model.latency();
  quiet(bench);
  bench.write_ok(kRegCommitIntvl, 0);
  PrbsTrack track(bench.lanes);
  int compared = 0;
  watch_prbs(bench, track, compared);

  // PRBS count above 0: lock on quiet words, then a word with checks
  bench.write_ok(kRegPrbsCtrl, 1);
  LinePlan plan(bench.lanes, bench.half);
  plan.add_quiet(8);
  add_checked_word(bench, plan, 3, true, 3);
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  for (size_t w = 0; w < plan.out.size(); ++w) bench.send_at(bench.cycle() + 1 + 3 * w);
  bench.run(static_cast<int>(3 * plan.out.size()) + latency + 8);
  uint32_t count = bench.read_ok(kRegPrbsErrLo);
  bench.expect(count > 0 || SD_BLOCK < 16, "PRBS_ERR_LO %u after a word with checks", count);

  // CMD refused as a whole while BUSY, or for a bit outside 0 and 1
  bench.write_refused(kRegCmd, kCmdCommit | kCmdPrbsClear, "COMMIT while BUSY");
  uint32_t seen = bench.read_ok(kRegPrbsErrLo);
  bench.expect(seen == count, "PRBS_ERR_LO %u after a refused PRBS_CLEAR, was %u", seen, count);
  bench.write_refused(kRegCmd, 0x4u | kCmdPrbsClear, "bit 2 set");
  bench.write_refused(kRegCmd, 0x80000000u | kCmdPrbsClear, "bit 31 set");
  seen = bench.read_ok(kRegPrbsErrLo);
  bench.expect(seen == count, "PRBS_ERR_LO %u after refused CMD writes, was %u", seen, count);
  bench.write_refused(kRegPrbsErrLo, 0, "read-only");
  bench.write_refused(kRegPrbsStatus, 0, "read-only");
  seen = bench.read_ok(kRegPrbsErrLo);
  bench.expect(seen == count, "PRBS_ERR_LO %u after writes to read-only registers", seen);

  // Shadow write while BUSY
  int entry = bench.random_int(0, kRefs - 1);
  int before = read_signed(bench, kRegShadowRef0 + 4 * entry);
  bench.write_refused(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(before + 17) & 0xFF,
                      "BUSY");
  int after = read_signed(bench, kRegShadowRef0 + 4 * entry);
  bench.expect(after == before, "SHADOW_REF%d %d after a refused write, was %d", entry, after,
               before);

  // Field limits: nothing of the write is kept
  uint32_t adapt = bench.read_ok(kRegAdapt);
  bench.write_refused(kRegAdapt, SdBench::adapt_value(false, true, 12, 3), "STEP_ACQ 12");
  bench.write_refused(kRegAdapt, SdBench::adapt_value(false, true, 3, 15), "STEP_TRK 15");
  seen = bench.read_ok(kRegAdapt);
  bench.expect(seen == adapt, "ADAPT 0x%08X after refused writes, was 0x%08X", seen, adapt);
  bench.write_ok(kRegRefUnit, 9);
  for (uint32_t unit : {22u, 31u, 0x3Fu})
    bench.write_refused(kRegRefUnit, unit, "REF_UNIT above 21");
  seen = bench.read_ok(kRegRefUnit);
  bench.expect(seen == 9, "REF_UNIT %u after refused writes, was 9", seen);
  bench.write_ok(kRegErrWindow, 5);
  for (uint32_t window : {25u, 31u, 0x39u})
    bench.write_refused(kRegErrWindow, window, "ERR_WINDOW above 24");
  seen = bench.read_ok(kRegErrWindow);
  bench.expect(seen == 5, "ERR_WINDOW %u after refused writes, was 5", seen);
  bench.write_ok(kRegRefUnit, 0x20u | 7u);
  seen = bench.read_ok(kRegRefUnit);
  bench.expect(seen == 7, "REF_UNIT %u after a write of 0x27, reserved bit kept", seen);

  // Shadow write while a software commit is pending
  bench.stop_adapt();
  int value = before > 0 ? before - 33 : before + 33;
  bench.write_ok(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value) & 0xFF);
  bench.commit();
  bench.write_refused(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value + 5) & 0xFF,
                      "commit pending");
  seen = bench.read_ok(kRegShadowRef0 + 4 * entry);
  bench.expect(static_cast<int32_t>(seen) == value, "SHADOW_REF%d %d while pending, written %d",
               entry, static_cast<int32_t>(seen), value);
  bench.send_at(bench.cycle() + 1);
  bench.run(3);
  after = read_signed(bench, kRegActiveRef0 + 4 * entry);
  bench.expect(after == value, "ACTIVE_REF%d %d after the commit, written %d", entry, after, value);

  // The datapath reset takes the last accepted REF_UNIT
  bench.write_ok(kRegCtrl, kCtrlDpReset);
  bench.write_refused(kRegRefUnit, 30, "REF_UNIT above 21 in reset");
  bench.write_ok(kRegCtrl, 0);
  bench.run(3);
  for (int i = 0; i < kRefs; ++i) {
    after = read_signed(bench, kRegActiveRef0 + 4 * i);
    bench.expect(after == SdBench::grid(7, i), "ACTIVE_REF%d %d after the reset, grid of 7 is %d",
                 i, after, SdBench::grid(7, i));
  }
  bench.observer = nullptr;
  drain(bench);
  bench.expect(compared >= 4, "%d PRBS reads compared", compared);
}

// ERR_POWER_HI copies only on an accepted read of ERR_POWER_LO
SD_TEST(probe_power_copy, kSdSmall) {
  start(bench);
  bench.stimulus = "-128 on every lane against references 127, ERR_WINDOW 14 then 0, "
                   "errored and refused accesses to ERR_POWER_LO";
  const int latency = bench.model.latency();
  quiet(bench);
  bench.stop_adapt();
  int set[kRefs];
  std::fill(set, set + kRefs, 127);
  bench.write_set(set);
  bench.commit();
  bench.signal = SdSignal::kConstant;
  bench.constant = -128;
  bench.write_ok(kRegErrWindow, 0);
  bench.send_at(bench.cycle() + 1);
  bench.run(latency + 8);

  // One window of 2^14 words, every error -255
  bench.write_ok(kRegErrWindow, 14);
  const uint64_t first = bench.cycle() + 1;
  const uint64_t words = 1u << 14;
  bench.valid_rule = [first, words](uint64_t cycle) {
    return cycle >= first && cycle < first + words;
  };
  bench.run_until(first + words + latency + 6);
  bench.valid_rule = nullptr;
  const uint64_t power = words * static_cast<uint64_t>(bench.adapt_lanes) * 65025u;
  const uint32_t high = static_cast<uint32_t>(power >> 32);

  uint32_t copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(copy == 0, "ERR_POWER_HI 0x%08X before any low read", copy);
  bool err = false;
  bench.read(kRegErrPowerLo + 1, &err);
  bench.expect(err, "misaligned read of 0x%03X not refused", kRegErrPowerLo + 1);
  bench.read(kRegErrPowerLo + 2, &err);
  bench.write_refused(kRegErrPowerLo, 0xFFFFFFFFu, "read-only");
  copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(copy == 0, "ERR_POWER_HI 0x%08X after errored accesses to ERR_POWER_LO", copy);
  uint32_t low = bench.read_ok(kRegErrPowerLo);
  copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(low == static_cast<uint32_t>(power) && copy == high,
               "snapshot 0x%08X_%08X, expected 0x%08X_%08X", copy, low, high,
               static_cast<uint32_t>(power));

  // A small window, then the copy follows only an accepted low read
  bench.write_ok(kRegErrWindow, 0);
  bench.send_at(bench.cycle() + 1);
  bench.run(latency + 6);
  bench.read(kRegErrPowerLo + 3, &err);
  bench.write_refused(kRegErrPowerLo, 0, "read-only");
  copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(copy == high, "ERR_POWER_HI 0x%08X, copy of the last low read 0x%08X", copy, high);
  low = bench.read_ok(kRegErrPowerLo);
  copy = bench.read_ok(kRegErrPowerHi);
  uint32_t small = static_cast<uint32_t>(bench.adapt_lanes) * 65025u;
  bench.expect(low == small && copy == 0, "snapshot 0x%08X_%08X after one word, expected %u", copy,
               low, small);
  bench.soft_reset(2);
  copy = bench.read_ok(kRegErrPowerHi);
  bench.expect(copy == 0, "ERR_POWER_HI 0x%08X after the datapath reset", copy);
  drain(bench);
}

// ============================================================================
// Release edges
// ============================================================================
// The cycles around the end of the datapath reset: REF_UNIT written in the
// last reset cycle, a shadow write or a commit in the first cycle after, and
// a word in each.
SD_TEST(probe_release_edges, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 5, RUN 0, accesses and words in the last reset cycle and "
                   "the first cycle after";
  const int latency = bench.model.latency();
  bench.sigma = 5.0;
  quiet(bench);
  bench.stop_adapt();
  OutputLog log;
  bench.observer = [&log](const SdPortCycle& port) {
    if (port.dec_valid) log.cycles.push_back(port.cycle);
  };

  for (int round = 0; round < 6; ++round) {
    int old_unit = 4 + 3 * round;
    int new_unit = 21 - round;
    bench.write_ok(kRegRefUnit, static_cast<uint32_t>(old_unit));
    bench.write_ok(kRegCtrl, kCtrlDpReset);
    bench.run(2);
    uint64_t c = write_at(bench, bench.cycle() + 1, kRegCtrl, 0).cycle;
    bench.send_at(c + 2);
    bench.send_at(c + 3);

    // The grid at release is that of the last reset cycle, c + 2
    switch (round % 3) {
      case 0: {
        Transfer write = write_at(bench, c + 2, kRegRefUnit, static_cast<uint32_t>(new_unit));
        bench.expect(!write.error, "REF_UNIT write in the last reset cycle refused");
        break;
      }
      case 1: {
        int entry = bench.random_int(0, kRefs - 1);
        int value = bench.random_int(-128, 127);
        Transfer write = write_at(bench, c + 3, kRegShadowRef0 + 4 * entry,
                                  static_cast<uint32_t>(value) & 0xFF);
        bench.expect(!write.error, "shadow write in the first cycle after the release refused");
        int seen = read_signed(bench, kRegShadowRef0 + 4 * entry);
        bench.expect(seen == value, "SHADOW_REF%d %d, written %d in the first cycle", entry, seen,
                     value);
        break;
      }
      default: {
        Transfer write = write_at(bench, c + 3, kRegCmd, kCmdCommit);
        bench.expect(!write.error, "CMD.COMMIT in the first cycle after the release refused");
        bench.send_at(c + 6);
        uint32_t status = read_at(bench, c + 8, kRegStatus).data;
        bench.expect(status == (1u << kStatusTagLsb), "STATUS 0x%08X after the first commit",
                     status);
        break;
      }
    }
    bench.run_until(c + 3 + latency + 6);
    size_t outputs = log.between(c, c + 3 + latency + 2);
    bench.expect(outputs == 1, "round %d: %zu output words from words in c + 2 and c + 3", round,
                 outputs);
    for (int i : {0, 5, 15}) {
      int seen = read_signed(bench, kRegActiveRef0 + 4 * i);
      bench.expect(seen == SdBench::grid(old_unit, i),
                   "round %d: ACTIVE_REF%d %d, grid of %d is %d", round, i, seen, old_unit,
                   SdBench::grid(old_unit, i));
    }
    bench.read_ok(kRegCommitCount);
    bench.run(latency + 4);
  }
  bench.observer = nullptr;
  drain(bench);
}

// A transfer whose access cycle meets rst_n waits and completes after the
// release with the register file at reset
SD_TEST(probe_rst_n_access, kSdSmall) {
  start(bench);
  bench.stimulus = "APB transfers set up one cycle before rst_n falls, 1+D PAM4 traffic";
  bench.sigma = 4.0;
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  auto& harness = bench.harness;
  for (int round = 0; round < 8; ++round) {
    bench.run(bench.random_int(5, 20));
    int length = 1 + round % 3;
    bool write = round % 2 == 0;
    uint32_t addr = write ? kRegCtrl : kRegAdapt;
    if (round == 4) addr = kRegShadowRef0 + 8;
    harness.apb_setup(write, addr, write ? kCtrlPrecode : 0);
    harness.step();
    uint64_t low = bench.cycle();
    harness.hold_reset(length);
    harness.apb_access();
    int waited = 0;
    do {
      harness.step();
    } while (!harness.access() && ++waited < 100);
    harness.apb_idle();
    uint64_t release = low + length + 2;
    bench.expect(harness.last_access_cycle() == release,
                 "round %d: access in cycle %llu, first cycle after the release %llu", round,
                 wide(harness.last_access_cycle()), wide(release));
    if (addr == kRegShadowRef0 + 8)
      bench.expect(harness.pslverr(), "shadow write with RUN 1 from reset not refused");
    uint32_t ctrl = bench.read_ok(kRegCtrl);
    bench.expect(ctrl == (write && addr == kRegCtrl ? kCtrlPrecode : 0u),
                 "round %d: CTRL 0x%08X after the transfer", round, ctrl);
    bench.run(bench.random_int(10, 30));
  }
  drain(bench);
  bench.expect_words(60, "rst_n against an access");
}

// ============================================================================
// First word after either reset
// ============================================================================
// Lanes below H of the first output word have no sample (y = 0) and a(-1) is
// 0. Large samples and idle junk ahead of the reset must leave no trace on
// the error power of that word or on its precoded symbols.
SD_TEST(probe_first_word, kSdSmall) {
  start(bench);
  bench.stimulus = "random bytes then a reset, first 1+D word with ERR_WINDOW 0 and PRECODE 1";
  const int latency = bench.model.latency();
  quiet(bench);
  bench.sigma = 5.0;
  for (int round = 0; round < 12; ++round) {
    bench.signal = SdSignal::kRandom;
    bench.traffic = true;
    bench.run(bench.random_int(3, 12));
    bench.traffic = false;
    if (round % 2 == 0) {
      bench.hard_reset(bench.random_int(1, 3));
    } else {
      bench.write_ok(kRegCtrl, kCtrlDpReset | kCtrlPrecode);
      bench.write_ok(kRegCtrl, kCtrlPrecode);
    }
    bench.write_ok(kRegErrWindow, 0);
    bench.write_ok(kRegCtrl, kCtrlPrecode);
    if (round % 4 < 2)
      bench.write_ok(kRegAdapt, SdBench::adapt_value(round % 3 != 0, false, 11, 4));
    bench.signal = SdSignal::kPam4;
    for (int word = 0; word < 3; ++word) {
      uint64_t t = bench.cycle() + 1 + word % 2;
      bench.send_at(t);
      read_at(bench, t + latency + 4, kRegErrPowerLo);
    }
    for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
  }
  drain(bench);
  bench.expect_words(36, "first words");
}

// ============================================================================
// PRBS checker
// ============================================================================
// Words with a planned number of checks E on a quiet clean line: LANES / 2 - 1
// keeps the lock, LANES / 2 breaks it, a small E restarts the run while
// unlocked, and the reads of LOCK and the count are placed in u + 3 to u + 6
// of each word. CMD.PRBS_CLEAR then lands in
// u + 2 to u + 5 of a word with checks.
SD_TEST(probe_prbs_threshold, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet clean line with isolated levels, E planned at LANES/2 - 1, LANES/2, "
                   "LANES/2 + 1 and 3, reads at u + 3 to u + 6, PRBS_CLEAR at u + 2 to u + 5";
  const int latency = bench.model.latency();
  const int lanes = bench.lanes;
  const int threshold = lanes / 2;
  quiet(bench);
  bench.stop_adapt();
  bench.write_ok(kRegPrbsCtrl, 1);
  PrbsTrack track(lanes);
  int compared = 0;
  watch_prbs(bench, track, compared);

  LinePlan plan(lanes, bench.half);
  std::vector<size_t> targets;
  std::vector<int> goals;
  plan.add_quiet(8);
  // E of each planned word and the quiet words after it. The last three
  // words leave the checker unlocked with runs of 3 quiet words broken by a
  // small E, which must restart the run.
  const int script[][2] = {{threshold - 1, 7}, {threshold, 7}, {threshold + 1, 7},
                           {threshold - 1, 7}, {3, 7},         {threshold, 7},
                           {threshold, 3},     {3, 3},         {3, 7}};
  for (const auto& step : script) {
    int goal = step[0];
    targets.push_back(plan.out.size());
    goals.push_back(goal);
    if (!add_checked_word(bench, plan, goal, goal < threshold, step[1]))
      bench.note("no placement with E = %d and a quiet spill", goal);
  }
  const size_t clear_first = plan.out.size();
  for (int k = 0; k < 8; ++k) {
    targets.push_back(plan.out.size());
    goals.push_back(3);
    add_checked_word(bench, plan, 3, true, 6);
  }
  const std::vector<int> planned = plan.checks();

  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  const int period = 10;
  const uint64_t base = bench.cycle() + 2;
  for (size_t w = 0; w < plan.out.size(); ++w) bench.send_at(base + period * w);

  int clears = 0;
  for (size_t w = 0; w < plan.out.size(); ++w) {
    uint64_t u = base + period * w + latency;
    bool target = std::find(targets.begin(), targets.end(), w) != targets.end();
    if (w >= clear_first && target) {
      int offset = 2 + clears++ % 4;
      write_at(bench, u + offset, kRegCmd, kCmdPrbsClear);
      read_at(bench, u + offset + 2, kRegPrbsErrLo);
    } else {
      int shift = static_cast<int>(w % 2);
      read_at(bench, u + 3 + shift, kRegPrbsStatus);
      read_at(bench, u + 5 + shift, kRegPrbsErrLo);
    }
  }
  bench.run(latency + 8);
  bench.read_ok(kRegPrbsStatus);
  bench.read_ok(kRegPrbsErrLo);
  bench.read_ok(kRegPrbsErrHi);

  // The planned E is met wherever the clean line decides exactly
  const std::vector<int>& seen = track.seen();
  int hit = 0;
  for (size_t k = 0; k < targets.size(); ++k) {
    size_t w = targets[k];
    if (w < seen.size() && seen[w] == goals[k] && planned[w] == goals[k]) ++hit;
  }
  bench.expect(SD_BLOCK < 16 || hit == static_cast<int>(targets.size()),
               "%d of %zu planned words reached their E", hit, targets.size());
  bench.observer = nullptr;
  drain(bench);
  bench.expect(compared >= 40, "%d PRBS reads compared", compared);
}

// PRBS_CTRL.EN cleared for two cycles from u - 1 to u + 4 of the fourth of
// quiet words 8 cycles apart, then a datapath reset with EN kept at 1
SD_TEST(probe_prbs_enable, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet clean line, PRBS_CTRL.EN off for two cycles around a word's output";
  const int latency = bench.model.latency();
  quiet(bench);
  bench.stop_adapt();
  LinePlan plan(bench.lanes, bench.half);
  plan.add_quiet(200);
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  const int period = 8;

  bench.write_ok(kRegPrbsCtrl, 1);
  for (int offset = -1; offset <= 4; ++offset) {
    uint64_t base = bench.cycle() + 2;
    for (int w = 0; w < 8; ++w) bench.send_at(base + period * w);
    uint64_t u = base + 3 * period + latency;
    write_at(bench, u + offset, kRegPrbsCtrl, 0);
    write_at(bench, u + offset + 2, kRegPrbsCtrl, 1);
    for (int w = 4; w < 8; ++w) {
      uint64_t v = base + period * w + latency;
      read_at(bench, v + 4, kRegPrbsStatus);
    }
    bench.run(latency + 4);
    bench.read_ok(kRegPrbsStatus);
  }

  // The datapath reset clears the lock and the bit history, EN stays
  bench.soft_reset(1);
  uint64_t base = bench.cycle() + 2;
  for (int w = 0; w < 8; ++w) bench.send_at(base + period * w);
  for (int w = 2; w < 8; ++w) read_at(bench, base + period * w + latency + 4, kRegPrbsStatus);
  bench.read_ok(kRegPrbsCtrl);
  drain(bench);
}

// ============================================================================
// Detection corners
// ============================================================================
// References near 0 and samples 37 to 50 away make every branch metric 85
// to 127, so half-block metrics, u and v run near the top of their widths
// with small differences between paths.
SD_TEST(probe_far_metrics, kSdSmall) {
  start(bench);
  bench.stimulus = "references -3 to 3 and samples +-40 to +-47, grid 21 with full-scale and "
                   "near-clip samples, random sets with random bytes, gaps";
  quiet(bench);
  bench.stop_adapt();
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  for (int round = 0; round < 6; ++round) {
    int set[kRefs];
    for (int i = 0; i < kRefs; ++i) set[i] = bench.random_int(-3, 3);
    bench.write_set(set);
    bench.commit();
    bench.custom = [&bench](std::vector<int>& samples) {
      for (int& value : samples)
        value = (bench.random_int(0, 1) ? 1 : -1) * bench.random_int(40, 47);
    };
    bench.run(60);
  }

  // Grid 21 is +-126 outside, and samples on the clip edge of each reference
  int grid[kRefs];
  for (int i = 0; i < kRefs; ++i) grid[i] = SdBench::grid(21, i);
  bench.write_set(grid);
  bench.commit();
  bench.custom = [&bench, &grid](std::vector<int>& samples) {
    for (int& value : samples) {
      int reference = grid[bench.random_int(0, kRefs - 1)];
      int distance = bench.random_int(44, 47) * (bench.random_int(0, 1) ? 1 : -1);
      value = std::min(127, std::max(-128, reference + distance));
    }
  };
  bench.run(150);
  bench.signal = SdSignal::kFullScale;
  bench.custom = nullptr;
  bench.run(100);

  // Random sets over the whole range against random bytes, so matrix
  // entries of one window spread from 0 to the top of their width
  bench.signal = SdSignal::kRandom;
  for (int round = 0; round < 6; ++round) {
    int set[kRefs];
    for (int i = 0; i < kRefs; ++i) set[i] = bench.random_int(-128, 127);
    bench.write_set(set);
    bench.commit();
    bench.run(50);
  }
  drain(bench);
  bench.expect_words(600, "far metrics");
}

// A pending commit meets the next word after gaps of 0 to L + 3 cycles, with
// words in flight whose blocks straddle the two sets. ERR_WINDOW 0 shows the
// error of every word, which must use the set carried with it.
SD_TEST(probe_commit_gaps, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 10, grid 12 and 20 sets committed in turn, bursts and "
                   "gaps of 0 to L + 3 cycles around each commit";
  const int latency = bench.model.latency();
  bench.sigma = 10.0;
  quiet(bench);
  bench.stop_adapt();
  bench.write_ok(kRegErrWindow, 0);
  int words = 0;
  for (int gap = 0; gap <= latency + 3; ++gap) {
    int set[kRefs];
    write_grid_spread(bench, gap % 2 ? 12 : 20, 4, set);
    int burst = 1 + gap % 4;
    uint64_t t = bench.cycle() + 2;
    for (int k = 0; k < burst; ++k) bench.send_at(t + k);
    uint64_t c = write_at(bench, t + burst - 1, kRegCmd, kCmdCommit).cycle;
    uint64_t a = c + 1 + gap;
    for (int k = 0; k < 3; ++k) bench.send_at(a + k);
    words += burst + 3;
    read_at(bench, t + burst - 1 + latency + 4, kRegErrPowerLo);
    bench.run_until(a + 2 + latency + 3);
    for (int k = 0; k < 2; ++k) read_at(bench, bench.cycle() + 1, kRegErrPowerLo);
    uint32_t status = bench.read_ok(kRegStatus);
    bench.expect((status & kStatusPending) == 0, "gap %d: STATUS 0x%08X after the words", gap,
                 status);
  }
  drain(bench);
  bench.expect_words(words, "commit gaps");
}

// Rotation and tracking count under hold and single words, with the error
// power of every word read as its window ends
SD_TEST(probe_rotation_hold, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 6, ERR_WINDOW 0, acquisition then tracking, hold on one "
                   "word in three, error power of each word";
  const int latency = bench.model.latency();
  bench.sigma = 6.0;
  bench.write_ok(kRegCommitIntvl, 0);
  bench.write_ok(kRegErrWindow, 0);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 0, 0));
  quiet(bench);
  std::set<uint64_t> holds;
  hold_on_cycles(bench, holds);
  for (int word = 0; word < 3 * bench.stride + 8; ++word) {
    uint64_t t = bench.cycle() + 1;
    bench.send_at(t);
    if (bench.random_int(0, 2) == 0) holds.insert(t);
    read_at(bench, t + latency + 4, kRegErrPowerLo);
  }

  // Tracking: the words around the 64th carry the update
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 0, 0));
  holds.clear();
  bench.valid_rule = [](uint64_t cycle) { return cycle % 3 != 0; };
  bench.hold_rule = [](uint64_t cycle) { return cycle % 7 == 0; };
  bench.run(200);
  quiet(bench);
  hold_on_cycles(bench, holds);
  for (int word = 0; word < 12; ++word) {
    uint64_t t = bench.cycle() + 1;
    bench.send_at(t);
    read_at(bench, t + latency + 4, kRegErrPowerLo);
  }
  bench.read_ok(kRegUpdateCount);
  bench.hold_rule = nullptr;
  drain(bench);
}

// ============================================================================
// BUSY drain
// ============================================================================
// RUN written 0 in access cycle c holds BUSY through c + 16. Reads, shadow
// writes and commits are placed in c + 15 to c + 18, and a datapath reset
// inside the drain ends it.
SD_TEST(probe_busy_drain, kSdSmall) {
  start(bench);
  bench.stimulus = "no traffic, RUN cleared in c, STATUS, shadow write and CMD.COMMIT at "
                   "c + 15 to c + 18, datapath reset inside the drain";
  quiet(bench);
  bench.write_ok(kRegCommitIntvl, 0);
  const uint32_t run = SdBench::adapt_value(true, false, 7, 4);
  const uint32_t stop = SdBench::adapt_value(false, false, 7, 4);

  for (int kind = 0; kind < 3; ++kind)
    for (int offset = 15; offset <= 18; ++offset) {
      bench.write_ok(kRegAdapt, run);
      bench.run(2);
      uint64_t c = write_at(bench, bench.cycle() + 1, kRegAdapt, stop).cycle;
      bool busy = offset <= 16;
      if (kind == 0) {
        uint32_t status = read_at(bench, c + offset, kRegStatus).data;
        bench.expect(((status & kStatusBusy) != 0) == busy,
                     "STATUS 0x%08X in c + %d after RUN cleared in c", status, offset);
      } else if (kind == 1) {
        int entry = bench.random_int(0, kRefs - 1);
        Transfer write = write_at(bench, c + offset, kRegShadowRef0 + 4 * entry,
                                  static_cast<uint32_t>(bench.random_int(-100, 100)) & 0xFF);
        bench.expect(write.error == busy, "shadow write in c + %d: pslverr %d", offset,
                     write.error);
      } else {
        Transfer write = write_at(bench, c + offset, kRegCmd, kCmdCommit);
        bench.expect(write.error == busy, "CMD.COMMIT in c + %d: pslverr %d", offset, write.error);
        bench.send_at(bench.cycle() + 1);
        bench.run(2);
      }
      bench.run(4);
    }

  // The datapath reset clears the drain, and RUN alone sets BUSY after it
  for (int round = 0; round < 4; ++round) {
    bool keep_run = round % 2 == 1;
    bench.write_ok(kRegAdapt, run);
    bench.run(2);
    uint64_t c = write_at(bench, bench.cycle() + 1, kRegAdapt, keep_run ? run : stop).cycle;
    write_at(bench, c + 2 + round / 2, kRegCtrl, kCtrlDpReset);
    uint32_t status = read_at(bench, c + 4 + round / 2, kRegStatus).data;
    bench.expect(status == kStatusDpReset, "STATUS 0x%08X in the datapath reset", status);
    uint64_t released = write_at(bench, c + 6 + round / 2, kRegCtrl, 0).cycle + 3;
    status = read_at(bench, released, kRegStatus).data;
    bench.expect(status == (keep_run ? kStatusBusy : 0u),
                 "STATUS 0x%08X in the first cycle after the release, RUN %d", status, keep_run);
  }
  bench.write_ok(kRegAdapt, stop);
  bench.wait_idle();
}

// ============================================================================
// Step of the word's own mode
// ============================================================================
// The update of a word takes the step of the mode it was accepted in. The
// 64th tracking word updates with STEP_TRK 11 while TRACK is cleared in the
// next cycle, and an acquisition word with STEP_ACQ 11 meets TRACK set.
SD_TEST(probe_step_mode, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 8, TRACK flipped in the cycle after an update word, steps "
                   "11 and 1";
  const int latency = bench.model.latency();
  bench.sigma = 8.0;
  bench.write_ok(kRegCommitIntvl, 0);
  quiet(bench);
  bench.stop_adapt();

  for (int round = 0; round < 4; ++round) {
    bool tracking = round % 2 == 0;
    bench.write_ok(kRegAdapt, SdBench::adapt_value(true, tracking, tracking ? 1 : 11,
                                                   tracking ? 11 : 1));
    if (tracking) {
      uint64_t first = bench.cycle() + 1;
      bench.valid_rule = [first](uint64_t cycle) { return cycle >= first && cycle < first + 63; };
      bench.run_until(first + 63);
      bench.valid_rule = nullptr;
    }
    uint32_t updates = bench.read_ok(kRegUpdateCount);
    uint64_t t = bench.cycle() + 2;
    bench.send_at(t);
    write_at(bench, t + 1, kRegAdapt,
             SdBench::adapt_value(true, !tracking, tracking ? 1 : 11, tracking ? 11 : 1));
    bench.run_until(t + latency + 6);
    uint32_t seen = bench.read_ok(kRegUpdateCount);
    bench.expect(seen == updates + 1, "round %d: UPDATE_COUNT %u, expected %u", round, seen,
                 updates + 1);
    for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
    bench.stop_adapt();
  }
  drain(bench);
}

// ============================================================================
// Mixed traffic and control
// ============================================================================
// Phases with adaptation on short intervals and phases of software sets,
// under bursts, hold runs, precoded PRBS31 data, small error windows, short
// datapath resets and the odd rst_n. Every port is compared with the model.
SD_TEST(probe_storm, kSdSmall | kSdEarly) {
  start(bench);
  bench.stimulus = "precoded PRBS31 1+D PAM4 with bursts and hold runs, random control of "
                   "every kind weighted toward short intervals, windows and resets";
  const int latency = bench.model.latency();
  bench.prbs = true;
  bench.precode = true;
  bench.sigma = 2.0;

  // Bursts and gaps of 1 to L cycles, hold in runs
  int valid_left = 0;
  bool valid_now = false;
  bench.valid_rule = [&](uint64_t) {
    if (valid_left == 0) {
      valid_now = !valid_now;
      valid_left = valid_now ? bench.random_int(1, 12) : bench.random_int(1, latency);
    }
    --valid_left;
    return valid_now;
  };
  int hold_left = 0;
  bool hold_now = false;
  bench.hold_rule = [&](uint64_t) {
    if (hold_left == 0) {
      hold_now = bench.random_int(0, 5) == 0;
      hold_left = bench.random_int(1, 8);
    }
    --hold_left;
    return hold_now;
  };

  auto setup = [&bench]() {
    bench.write(kRegCtrl, kCtrlPrecode);
    bench.write(kRegPrbsCtrl, 1);
    bench.write(kRegErrWindow, 1);
  };
  setup();

  const int actions = SD_LANES >= 32 ? 2500 : 4000;
  for (int action = 0; action < actions; ++action) {
    bool software = (action / 250) % 2 == 1;
    if (action % 250 == 0)
      bench.write(kRegAdapt, software ? SdBench::adapt_value(false, false, 7, 4)
                                      : SdBench::adapt_value(true, bench.random_int(0, 3) == 0,
                                                             bench.random_int(6, 11),
                                                             bench.random_int(6, 11)));
    int pick = bench.random_int(0, 99);
    if (pick < 25) {
      bench.run(bench.random_int(0, 6));
    } else if (pick < 45) {
      static const uint32_t reads[] = {kRegStatus,     kRegCommitCount, kRegUpdateCount,
                                       kRegErrPowerLo, kRegErrPowerHi,  kRegErrWindows,
                                       kRegPrbsStatus, kRegPrbsErrLo,   kRegPrbsErrHi,
                                       kRegCtrl,       kRegAdapt};
      if (bench.random_int(0, 3) == 0)
        bench.read(kRegActiveRef0 + 4 * bench.random_int(0, kRefs - 1));
      else if (bench.random_int(0, 2) == 0)
        bench.read(kRegShadowRef0 + 4 * bench.random_int(0, kRefs - 1));
      else
        bench.read(reads[bench.random_int(0, 10)]);
    } else if (pick < 55) {
      int entry = bench.random_int(0, kRefs - 1);
      int value = SdBench::grid(bench.random_int(12, 20), entry) + bench.random_int(-6, 6);
      bench.write(kRegShadowRef0 + 4 * entry,
                  static_cast<uint32_t>(std::min(127, std::max(-128, value))) & 0xFF);
    } else if (pick < 63) {
      static const uint32_t commands[] = {kCmdCommit, kCmdCommit, kCmdPrbsClear,
                                          kCmdCommit | kCmdPrbsClear, 0};
      bench.write(kRegCmd, commands[bench.random_int(0, 4)]);
    } else if (pick < 68) {
      bench.write(kRegCommitIntvl, static_cast<uint32_t>(bench.random_int(0, 3)));
    } else if (pick < 73) {
      bench.write(kRegErrWindow, static_cast<uint32_t>(bench.random_int(0, 3)));
    } else if (pick < 78) {
      if (!software)
        bench.write(kRegAdapt,
                    SdBench::adapt_value(bench.random_int(0, 4) != 0, bench.random_int(0, 3) == 0,
                                         bench.random_int(0, 11), bench.random_int(0, 11)));
    } else if (pick < 83) {
      uint32_t ctrl = bench.random_int(0, 3) == 0 ? 0 : kCtrlPrecode;
      bench.write(kRegCtrl, ctrl);
    } else if (pick < 86) {
      bench.write(kRegCtrl, kCtrlPrecode | kCtrlDpReset);
      if (bench.random_int(0, 1))
        bench.write(kRegRefUnit, static_cast<uint32_t>(bench.random_int(10, 21)));
      bench.run(bench.random_int(0, 3));
      bench.write(kRegCtrl, kCtrlPrecode);
    } else if (pick < 89) {
      bench.write(kRegPrbsCtrl, static_cast<uint32_t>(bench.random_int(0, 4) != 0));
    } else if (pick < 92) {
      bench.sigma = bench.random_int(0, 2) == 0 ? 6.0 : 2.0;
      bench.signal = bench.random_int(0, 9) == 0 ? SdSignal::kRandom : SdSignal::kPam4;
    } else if (pick < 93) {
      bench.harness.hold_reset(bench.random_int(1, 3));
      bench.run(4);
      setup();
    } else {
      hold_now = false;
      hold_left = bench.random_int(1, 3);
      bench.run(hold_left);
    }
  }
  bench.hold_rule = nullptr;
  drain(bench);
  bench.expect(bench.checker.accesses_compared() >= static_cast<uint64_t>(actions / 2),
               "%llu accesses compared", wide(bench.checker.accesses_compared()));
}

// ============================================================================
// Counters at the top of their fields
// ============================================================================
// COMMIT_INTVL 0xFFFF requests with the 65,535th update, and ERR_WINDOW 16
// ends its first window with the 65,536th word, so both counts carry into
// bit 16.
SD_TEST(probe_long_counters, kSd8) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 4 on every cycle, COMMIT_INTVL 0xFFFF, ERR_WINDOW 16, "
                   "65,536 words";
  const int latency = bench.model.latency();
  bench.sigma = 4.0;
  quiet(bench);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 0, 0));
  bench.write_ok(kRegCommitIntvl, 0xFFFF);
  bench.write_ok(kRegErrWindow, 16);
  bench.soft_reset(1);

  const uint64_t words = 0xFFFE;
  const uint64_t first = bench.cycle() + 1;
  bench.valid_rule = [first, words](uint64_t cycle) {
    return cycle >= first && cycle < first + words;
  };
  bench.run_until(first + words + latency + 6);
  bench.valid_rule = nullptr;
  uint32_t status = bench.read_ok(kRegStatus);
  uint32_t windows = bench.read_ok(kRegErrWindows);
  uint32_t updates = bench.read_ok(kRegUpdateCount);
  bench.expect((status & kStatusPending) == 0 && windows == 0 && updates == words,
               "after %llu words: STATUS 0x%08X, ERR_WINDOWS %u, UPDATE_COUNT %u", wide(words),
               status, windows, updates);

  bench.send_at(bench.cycle() + 1);
  bench.run(latency + 6);
  status = bench.read_ok(kRegStatus);
  windows = bench.read_ok(kRegErrWindows);
  bench.expect((status & kStatusPending) != 0 && windows == 0,
               "after 65,535 words: STATUS 0x%08X, ERR_WINDOWS %u", status, windows);

  bench.send_at(bench.cycle() + 1);
  bench.run(latency + 6);
  uint32_t commits = bench.read_ok(kRegCommitCount);
  windows = bench.read_ok(kRegErrWindows);
  updates = bench.read_ok(kRegUpdateCount);
  bench.expect(commits == 1 && windows == 1 && updates == 0x10000,
               "after 65,536 words: COMMIT_COUNT %u, ERR_WINDOWS %u, UPDATE_COUNT %u", commits,
               windows, updates);
  bench.read_ok(kRegErrPowerLo);
  bench.read_ok(kRegErrPowerHi);
}

// ============================================================================
// Counts restarted by the datapath reset
// ============================================================================
// Each count is brought short of its event, the datapath is reset, and the
// event must then take a full count: 64 tracking words, 3 updates of
// COMMIT_INTVL 3, 4 words of ERR_WINDOW 2 and 4 quiet words to PRBS lock.
SD_TEST(probe_reset_counts, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 3 and quiet words, counts interrupted by CTRL.DP_RESET";
  bench.sigma = 3.0;
  quiet(bench);
  bench.write_ok(kRegCommitIntvl, 0);
  auto burst = [&bench](int words) {
    uint64_t first = bench.cycle() + 1;
    bench.valid_rule = [first, words](uint64_t cycle) {
      return cycle >= first && cycle < first + static_cast<uint64_t>(words);
    };
    bench.run_until(first + words + bench.model.latency() + 6);
    bench.valid_rule = nullptr;
  };

  // Tracking count
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 4, 4));
  burst(40);
  bench.soft_reset(1);
  burst(63);
  uint32_t updates = bench.read_ok(kRegUpdateCount);
  bench.expect(updates == 0, "UPDATE_COUNT %u after 63 tracking words from the reset", updates);
  burst(1);
  updates = bench.read_ok(kRegUpdateCount);
  bench.expect(updates == 1, "UPDATE_COUNT %u after the 64th tracking word", updates);

  // Interval count
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 4, 4));
  bench.write_ok(kRegCommitIntvl, 3);
  burst(2);
  bench.soft_reset(1);
  burst(2);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect((status & kStatusPending) == 0, "STATUS 0x%08X after 2 updates from the reset",
               status);
  burst(1);
  status = bench.read_ok(kRegStatus);
  bench.expect((status & kStatusPending) != 0, "STATUS 0x%08X after the third update", status);
  bench.write_ok(kRegCommitIntvl, 0);
  bench.soft_reset(1);

  // Error window count
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, false, 4, 4));
  bench.write_ok(kRegErrWindow, 2);
  burst(3);
  bench.soft_reset(1);
  burst(3);
  uint32_t windows = bench.read_ok(kRegErrWindows);
  bench.expect(windows == 0, "ERR_WINDOWS %u after 3 words from the reset", windows);
  burst(1);
  windows = bench.read_ok(kRegErrWindows);
  bench.expect(windows == 1, "ERR_WINDOWS %u after the fourth word", windows);

  // PRBS run: the fourth quiet word locks, and the second after a reset
  // does not. The first output word after the reset carries the cleared
  // carry and may hold a level in lane H - 1, so one more word is allowed.
  bench.wait_idle();
  LinePlan plan(bench.lanes, bench.half);
  plan.add_quiet(40);
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.soft_reset(1);
  burst(6);
  uint32_t lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 1 || SD_BLOCK < 16, "PRBS_STATUS %u after 6 quiet words", lock);
  bench.soft_reset(1);
  burst(2);
  lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 0, "PRBS_STATUS %u after 2 quiet words from the reset", lock);
  burst(1);
  bench.read_ok(kRegPrbsStatus);
  bench.custom = nullptr;
  drain(bench);
}

// EN written 0 in cycle c and 1 in c + 1 + gap, so EN is 0 in c + 1 to
// c + gap, under quiet words on every cycle. Words on the port in those
// cycles do not count. With a gap of 2 the word of cycle c lands in c + 3
// with EN 1 and counts, and with the words of c + 3 to c + 5 the lock is back
// from c + 9 at the latest. With a gap of 3 the words of c + 4 to c + 7 lock
// it from c + 11. Earlier than c + 8 and c + 10 it can not be back, whatever
// a word that lands in a cycle with EN 0 does.
SD_TEST(probe_prbs_enable_stream, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet clean line on every cycle, PRBS_CTRL.EN off for two or three cycles, "
                   "PRBS_STATUS read at c + 6 to c + 13";
  quiet(bench);
  bench.stop_adapt();
  LinePlan plan(bench.lanes, bench.half);
  plan.add_quiet(4000);
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.traffic = true;
  bench.run(20);
  uint32_t lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 1, "PRBS_STATUS %u on a quiet line", lock);

  for (int gap = 2; gap <= 3; ++gap)
    for (int read = gap + 4; read <= 13; ++read) {
      uint64_t c = bench.cycle() + 2;
      write_at(bench, c, kRegPrbsCtrl, 0);
      write_at(bench, c + gap, kRegPrbsCtrl, 1);
      lock = read_at(bench, c + read, kRegPrbsStatus).data;
      const int back = gap == 2 ? 9 : 11;
      const int not_back = gap == 2 ? 7 : 9;
      bool certain = read <= not_back || read >= back;
      bench.expect(!certain || lock == (read >= back ? 1u : 0u),
                   "EN 0 in c + 1 to c + %d: PRBS_STATUS %u in c + %d", gap, lock, read);
      bench.run(20);
    }
  bench.custom = nullptr;
  drain(bench);
}

// One quiet word B is on the port while EN is 0 and lands with EN back at 1.
// Word A, on the port in c with EN 1, lands after EN is back and starts the
// run. B is neither counted nor counted toward lock, so A and three more
// quiet words lock the checker, from 4 cycles after the third lands.
SD_TEST(probe_prbs_uncounted_word, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet clean line, EN 0 in c + 1 and c + 2, words in c, one of c + 1 and "
                   "c + 2, and three after, 8 cycles apart";
  quiet(bench);
  bench.stop_adapt();
  LinePlan plan(bench.lanes, bench.half);
  plan.add_quiet(400);
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  bench.write_ok(kRegPrbsCtrl, 1);
  const int latency = bench.model.latency();

  for (int round = 0; round < 6; ++round) {
    // Lock first, on words 8 cycles apart
    uint64_t base = bench.cycle() + 2;
    for (int w = 0; w < 6; ++w) bench.send_at(base + 8 * w);
    bench.run_until(base + 40 + latency + 6);

    // Port cycles: A in c, B in c + 1 or c + 2, C1 to C3 from c + 10
    uint64_t a = bench.cycle() + 2;
    uint64_t c = a + latency;
    bool with_b = round % 3 != 2;
    bench.send_at(a);
    if (with_b) bench.send_at(a + 1 + round % 2);
    uint64_t tail[3];
    for (int k = 0; k < 3; ++k) {
      tail[k] = a + 10 + 8 * k;
      bench.send_at(tail[k]);
    }
    write_at(bench, c, kRegPrbsCtrl, 0);
    write_at(bench, c + 2, kRegPrbsCtrl, 1);
    uint64_t locked = tail[2] + latency + 4;
    uint32_t early = read_at(bench, locked - 1, kRegPrbsStatus).data;
    uint32_t lock = read_at(bench, locked + 1, kRegPrbsStatus).data;
    bench.expect(early == 0 && lock == 1,
                 "round %d, word B %s: PRBS_STATUS %u before and %u after the third word lands",
                 round, with_b ? (round % 2 ? "in c + 2" : "in c + 1") : "absent", early, lock);
    bench.run(10);
  }
  bench.custom = nullptr;
  drain(bench);
}

// Words on every cycle, each with a planned E below LANES / 2 after a locked
// quiet start, so the count grows in every cycle. PRBS_CLEAR is written under the
// stream and the count read 2 to 7 cycles later.
SD_TEST(probe_prbs_clear_stream, kSdSmall) {
  start(bench);
  bench.stimulus = "quiet clean line, then words on every cycle with E of 1 to LANES/2 - 1, "
                   "PRBS_CLEAR under the stream, PRBS_ERR_LO read 2 to 7 cycles after";
  quiet(bench);
  bench.stop_adapt();
  bench.write_ok(kRegPrbsCtrl, 1);
  PrbsTrack track(bench.lanes);
  int compared = 0;
  watch_prbs(bench, track, compared);

  // One mark per word where it keeps E from 1 to LANES / 2 - 1
  const int lanes = bench.lanes;
  LinePlan plan(lanes, bench.half);
  plan.add_quiet(10);
  uint32_t history = 0;
  std::vector<uint8_t> symbols(lanes, 0);
  for (int k = 0; k < 10; ++k) PrbsTrack::word_checks(history, symbols);
  int placed = 0;
  for (int k = 0; k < 120; ++k) {
    plan.add_quiet(1);
    std::vector<int>& word = plan.out.back();
    uint32_t kept = history;
    for (int attempt = 0; attempt < 200; ++attempt) {
      std::fill(word.begin(), word.end(), 0);
      word[bench.random_int(1, lanes - 2)] = bench.random_int(1, 3);
      for (int n = 0; n < lanes; ++n)
        symbols[n] = static_cast<uint8_t>(sd_level_to_gray(word[n]));
      uint32_t trial = history;
      int checks = PrbsTrack::word_checks(trial, symbols);
      if (checks >= 1 && checks < lanes / 2) {
        kept = trial;
        ++placed;
        break;
      }
      std::fill(word.begin(), word.end(), 0);
      for (int n = 0; n < lanes; ++n) symbols[n] = 0;
      kept = history;
      PrbsTrack::word_checks(kept, symbols);
    }
    history = kept;
  }
  size_t next = 0;
  bench.custom = [&plan, &next](std::vector<int>& samples) { plan.fill(next++, samples); };
  const uint64_t first = bench.cycle() + 1;
  const uint64_t words = plan.out.size();
  bench.valid_rule = [first, words](uint64_t cycle) {
    return cycle >= first && cycle < first + words;
  };
  bench.run_until(first + 10 + bench.model.latency() + 2);
  uint32_t lock = bench.read_ok(kRegPrbsStatus);
  bench.expect(lock == 1, "PRBS_STATUS %u after the quiet words", lock);

  for (int round = 0; round < 12; ++round) {
    uint64_t c = bench.cycle() + 1;
    write_at(bench, c, kRegCmd, kCmdPrbsClear);
    read_at(bench, c + 2 + round % 6, kRegPrbsErrLo);
    read_at(bench, bench.cycle() + 1, kRegPrbsStatus);
  }
  bench.run_until(first + words + bench.model.latency() + 8);
  bench.valid_rule = nullptr;
  bench.read_ok(kRegPrbsErrLo);
  bench.read_ok(kRegPrbsErrHi);
  bench.observer = nullptr;
  drain(bench);
  bench.expect(placed >= 100, "%d of 120 words planned with checks", placed);
  bench.expect(compared >= 24, "%d PRBS reads compared", compared);
}

// ============================================================================
// Words that do not update
// ============================================================================
// Single words of four kinds: update words, words with hold, words with RUN
// 0 and tracking words short of the 64th. Only update words advance the
// interval count, a word with hold cancels a pending adaptation commit and
// any other word applies it, and every word counts toward the error window.
// The counts are followed from the interface text after every word.
SD_TEST(probe_non_update_words, kSdSmall) {
  start(bench);
  bench.stimulus = "single 1+D words sigma 6 of random kinds, COMMIT_INTVL 3, ERR_WINDOW 1";
  const int latency = bench.model.latency();
  bench.sigma = 6.0;
  quiet(bench);
  bench.write_ok(kRegCommitIntvl, 3);
  bench.write_ok(kRegErrWindow, 1);
  std::set<uint64_t> holds;
  hold_on_cycles(bench, holds);

  int count = 0;
  int track = 0;
  bool pending = false;
  uint32_t commits = 0;
  uint32_t updates = 0;
  uint32_t words = 0;
  for (int k = 0; k < 80; ++k) {
    int kind = bench.random_int(0, 3);
    bool run = kind != 2;
    bool tracking = kind == 3 && track < 62;
    bool hold = kind == 1;
    bench.write_ok(kRegAdapt, SdBench::adapt_value(run, tracking, 5, 5));
    uint64_t t = bench.cycle() + 1;
    bench.send_at(t);
    if (hold) holds.insert(t);

    if (pending) {
      if (!hold) ++commits;
      pending = false;
    }
    bool update = run && !hold && (!tracking || track == 63);
    if (run && !hold && tracking) track = (track + 1) % 64;
    if (update) {
      ++updates;
      if (count + 1 >= 3) {
        count = 0;
        pending = true;
      } else {
        ++count;
      }
    }
    ++words;

    bench.run_until(t + latency + 6);
    uint32_t status = bench.read_ok(kRegStatus);
    uint32_t seen_commits = bench.read_ok(kRegCommitCount);
    uint32_t seen_updates = bench.read_ok(kRegUpdateCount);
    uint32_t windows = bench.read_ok(kRegErrWindows);
    bench.expect(((status & kStatusPending) != 0) == pending && seen_commits == commits &&
                     seen_updates == updates && windows == words / 2,
                 "word %d of kind %d: STATUS 0x%08X, COMMIT_COUNT %u, UPDATE_COUNT %u, "
                 "ERR_WINDOWS %u, expected PENDING %d, %u, %u, %u",
                 k, kind, status, seen_commits, seen_updates, windows, pending, commits, updates,
                 words / 2);
  }
  bench.hold_rule = nullptr;
  drain(bench);
}

// The bit history runs on while EN is 0. Precoded PRBS31 words pass with EN
// 0, the last one lands 4 cycles before EN returns, and the words after it
// must check clean from the first, locking with the fourth.
SD_TEST(probe_prbs_history, kSdSmall) {
  start(bench);
  bench.stimulus = "clean precoded PRBS31 1+D PAM4, bursts with EN 0, words 4 cycles apart "
                   "after EN returns";
  const int latency = bench.model.latency();
  bench.prbs = true;
  bench.precode = true;
  bench.sigma = 0.0;
  quiet(bench);
  bench.stop_adapt();
  bench.write_ok(kRegCtrl, kCtrlPrecode);
  bench.write_ok(kRegPrbsCtrl, 1);
  bench.traffic = true;
  bench.run(20);
  bench.traffic = false;

  for (int round = 0; round < 6; ++round) {
    bench.write_ok(kRegPrbsCtrl, 0);
    uint64_t first = bench.cycle() + 1;
    int length = 5 + 7 * round;
    bench.valid_rule = [first, length](uint64_t cycle) {
      return cycle >= first && cycle < first + static_cast<uint64_t>(length);
    };
    uint64_t last_port = first + length - 1 + latency;
    write_at(bench, last_port + 4, kRegPrbsCtrl, 1);
    bench.valid_rule = nullptr;
    uint64_t resume = bench.cycle() + 1;
    for (int w = 0; w < 5; ++w) bench.send_at(resume + 4 * w);
    for (int w = 0; w < 5; ++w) {
      uint32_t lock = read_at(bench, resume + 4 * w + latency + 4, kRegPrbsStatus).data;
      bench.expect(lock == (w >= 3 ? 1u : 0u) || SD_BLOCK < 16,
                   "round %d: PRBS_STATUS %u after word %d from EN back at 1", round, lock, w);
    }
    bench.read_ok(kRegPrbsErrLo);
  }
  drain(bench);
}
