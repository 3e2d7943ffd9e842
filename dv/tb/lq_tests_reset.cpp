// ============================================================================
// lq_tests_reset.cpp : reset timing of the datapath and the pin
// ============================================================================
#include <cstdint>
#include <vector>

#include "lq_bench.h"

using namespace lq;

namespace {

unsigned long long number(uint64_t cycle) { return static_cast<unsigned long long>(cycle); }

// ============================================================================
// Reset trace
// ============================================================================
// Records the ports of every cycle from attach on and derives the reset
// windows from the inputs alone, so that dec_valid, pready, STATUS.DP_RESET
// and CTRL are checked without the model. CTRL must be 0 at attach.
class ResetTrace {
 public:
  void attach(LqBench& bench) {
    first_ = bench.cycle();
    bench.observer = [this](const LqPortCycle& port) { record(port); };
  }

  bool dec_valid(uint64_t cycle) const { return at(cycle).dec_valid; }
  bool pready(uint64_t cycle) const { return at(cycle).pready; }

  // Every cycle against the reset windows of the inputs
  void verify(LqBench& bench, int latency, const char* what) const {
    const size_t count = cycles_.size();
    std::vector<bool> ctrl(count, false);
    std::vector<bool> hard(count, false);
    std::vector<bool> active(count, false);

    // Pin reset until the second edge after rst_n rises
    for (size_t k = 0; k < count; ++k)
      for (size_t back = 0; back <= 2 && back <= k; ++back)
        if (!cycles_[k - back].rst_n) hard[k] = true;

    // CTRL.DP_RESET as held in each cycle, cleared by the pin reset
    for (size_t k = 1; k < count; ++k) {
      const Cycle& last = cycles_[k - 1];
      bool value = ctrl[k - 1];
      if (last.access && last.write && last.addr == kRegCtrl && !last.pslverr)
        value = last.wdata & 1;
      ctrl[k] = hard[k] ? false : value;
    }

    // Datapath reset from c + 1 after a 1 to the end of c + 2 after a 0
    for (size_t k = 0; k < count; ++k) {
      bool soft = false;
      for (size_t back = 0; back <= 2 && back <= k; ++back) soft = soft || ctrl[k - back];
      active[k] = hard[k] || soft;
    }

    uint64_t outputs = 0;
    uint64_t status_reads = 0;
    for (size_t k = 0; k < count; ++k) {
      const Cycle& now = cycles_[k];
      const unsigned long long cycle = first_ + k;
      bench.expect(now.pready == !hard[k], "%s: pready %d in cycle %llu, pin reset %s", what,
                   now.pready, cycle, hard[k] ? "active" : "released");

      // Output of the word accepted latency cycles before
      if (k >= static_cast<size_t>(latency)) {
        const size_t input = k - latency;
        bool expected = cycles_[input].adc_valid && !active[input];
        for (size_t later = input + 1; later <= k; ++later) expected = expected && !active[later];
        bench.expect(now.dec_valid == expected,
                     "%s: dec_valid %d in cycle %llu, expected %d for the word of cycle %llu", what,
                     now.dec_valid, cycle, expected, number(first_ + input));
        outputs += expected;
      }

      // Reads of STATUS and CTRL
      if (now.access && !now.write && !now.pslverr) {
        if (now.addr == kRegStatus) {
          ++status_reads;
          const bool seen = (now.rdata & kStatusDpReset) != 0;
          bench.expect(seen == active[k], "%s: STATUS.DP_RESET %d in cycle %llu, reset %s", what,
                       seen, cycle, active[k] ? "active" : "released");
        } else if (now.addr == kRegCtrl) {
          const bool seen = (now.rdata & 1) != 0;
          bench.expect(seen == ctrl[k], "%s: CTRL reads %d in cycle %llu, expected %d", what, seen,
                       cycle, static_cast<int>(ctrl[k]));
        }
      }
    }
    bench.expect(outputs > 0, "%s: no output word expected in the trace", what);
    bench.expect(status_reads > 0, "%s: no STATUS read in the trace", what);
  }

 private:
  struct Cycle {
    bool rst_n;
    bool adc_valid;
    bool pready;
    bool dec_valid;
    bool access;
    bool write;
    bool pslverr;
    uint32_t addr;
    uint32_t wdata;
    uint32_t rdata;
  };

  void record(const LqPortCycle& port) {
    Cycle cycle;
    cycle.rst_n = port.rst_n;
    cycle.adc_valid = port.adc_valid;
    cycle.pready = port.pready;
    cycle.dec_valid = port.dec_valid;
    cycle.access = port.psel && port.penable && port.pready;
    cycle.write = port.pwrite;
    cycle.pslverr = port.pslverr;
    cycle.addr = port.paddr;
    cycle.wdata = port.pwdata;
    cycle.rdata = port.prdata;
    cycles_.push_back(cycle);
  }

  const Cycle& at(uint64_t cycle) const {
    static const Cycle none = {};
    if (cycle < first_ || cycle - first_ >= cycles_.size()) return none;
    return cycles_[cycle - first_];
  }

  uint64_t first_ = 0;
  std::vector<Cycle> cycles_;
};

// ============================================================================
// Shared steps
// ============================================================================
// Drain the stream, check every cycle against the reset windows and require
// enough compared words
void finish(LqBench& bench, const ResetTrace& trace, int latency, const char* what,
            uint64_t words) {
  drain(bench);
  trace.verify(bench, latency, what);
  bench.expect(bench.checker.words_compared() >= words, "%llu words compared",
               number(bench.checker.words_compared()));
}

void expect_dec_window(LqBench& bench, const ResetTrace& trace, uint64_t from, uint64_t to,
                       bool value, const char* what) {
  for (uint64_t cycle = from; cycle <= to; ++cycle)
    bench.expect(trace.dec_valid(cycle) == value, "%s: dec_valid %d in cycle %llu", what,
                 !value, number(cycle));
}

// Cold start with MAIN_POS at its reset value 2, read after the first cycle
void expect_cold_start(LqBench& bench, const char* what) {
  const int main_pos = 2;
  for (int tap = 0; tap < kTaps; ++tap) {
    uint32_t value = bench.read_ok(kRegActiveC0 + 4 * tap);
    uint32_t cold = tap == main_pos ? kUnity : 0;
    bench.expect(value == cold, "%s: ACTIVE_C%d reads 0x%03X after the reset", what, tap, value);
  }
  bench.expect(bench.read_ok(kRegCommitCount) == 0, "%s: COMMIT_COUNT not 0", what);
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusPending), "%s: commit pending", what);
  bench.expect(bench.harness.phase_code() == 64, "%s: phase_code %d", what,
               bench.harness.phase_code());
}

// One read, checked against the specification and its access cycle
void expect_read(LqBench& bench, uint32_t addr, int value, uint64_t cycle, const char* what) {
  const uint32_t seen = bench.read_ok(addr);
  const uint64_t access = bench.harness.last_access_cycle();
  bench.expect(seen == static_cast<uint32_t>(value) && access == cycle,
               "%s: 0x%03X reads 0x%X in cycle %llu, expected 0x%X in cycle %llu", what, addr,
               seen, number(access), static_cast<uint32_t>(value), number(cycle));
}

// Coefficient registers while the datapath is in reset, with MAIN_POS at 2
// and THRESH_INITj at their reset values
void expect_reset_set(LqBench& bench, const char* what) {
  const int thresh_init[kThr] = {-200, 0, 200};
  for (int tap = 0; tap < kTaps; ++tap) {
    const uint32_t shadow = bench.read_ok(kRegShadowC0 + 4 * tap);
    const uint32_t active = bench.read_ok(kRegActiveC0 + 4 * tap);
    bench.expect(shadow == (tap == 2 ? kUnity : 0u) && active == 0,
                 "%s: SHADOW_C%d 0x%03X, ACTIVE_C%d 0x%03X", what, tap, shadow, tap, active);
  }
  for (int j = 0; j < kThr; ++j) {
    const uint32_t shadow = bench.read_ok(kRegShadowT0 + 4 * j);
    const uint32_t active = bench.read_ok(kRegActiveT0 + 4 * j);
    bench.expect(shadow == static_cast<uint32_t>(thresh_init[j]) && active == 0,
                 "%s: SHADOW_T%d 0x%X, ACTIVE_T%d 0x%X", what, j, shadow, j, active);
  }
  if (bench.dfe) {
    const uint32_t shadow = bench.read_ok(kRegShadowH1);
    const uint32_t active = bench.read_ok(kRegActiveH1);
    bench.expect(shadow == 0 && active == 0, "%s: SHADOW_H1 0x%X, ACTIVE_H1 0x%X", what, shadow,
                 active);
  }
  const uint32_t shadow_gated = bench.read_ok(kRegShadowGated);
  const uint32_t active_gated = bench.read_ok(kRegActiveGated);
  const uint32_t commits = bench.read_ok(kRegCommitCount);
  bench.expect(shadow_gated == 0 && active_gated == 0 && commits == 0,
               "%s: SHADOW_GATED 0x%X, ACTIVE_GATED 0x%X, COMMIT_COUNT %u", what, shadow_gated,
               active_gated, commits);
  bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "%s: reset released during the reads",
               what);
}

void start_traffic(LqBench& bench, double ratio) {
  bench.signal = LqSignal::kPam4;
  bench.valid_ratio = ratio;
  bench.traffic = true;
}

}  // namespace

// ============================================================================
// Shortest datapath reset
// ============================================================================
// CTRL written 1 and 0 in back-to-back transfers, so c0 = c1 + 2. STATUS is
// polled in every cycle the bus allows, over three pulses.
LQ_TEST(dp_reset_shortest, kBoth | kNarrow) {
  start(bench);
  const int latency = bench.model.latency();
  ResetTrace trace;
  trace.attach(bench);
  bench.random_set(2);
  start_traffic(bench, 1.0);
  bench.run(60);

  // Reads at c1 - 2, c0 + 2 and c0 + 4
  bench.read_ok(kRegStatus);
  bench.write_ok(kRegCtrl, 1);
  const uint64_t c1 = bench.harness.last_access_cycle();
  bench.write_ok(kRegCtrl, 0);
  const uint64_t c0 = bench.harness.last_access_cycle();
  bench.expect(c0 == c1 + 2, "writes in cycles %llu and %llu are not back to back", number(c1),
               number(c0));
  bool in_reset = bench.read_ok(kRegStatus) & kStatusDpReset;
  bench.expect(in_reset, "STATUS.DP_RESET 0 in cycle %llu = c0 + 2",
               number(bench.harness.last_access_cycle()));
  in_reset = bench.read_ok(kRegStatus) & kStatusDpReset;
  bench.expect(!in_reset, "STATUS.DP_RESET 1 in cycle %llu = c0 + 4",
               number(bench.harness.last_access_cycle()));
  bench.run(40);
  expect_dec_window(bench, trace, c1 - 4, c1, true, "first pulse, before");
  expect_dec_window(bench, trace, c1 + 1, c0 + 2 + latency, false, "first pulse, in reset");
  expect_dec_window(bench, trace, c0 + 3 + latency, c0 + 8 + latency, true, "first pulse, after");
  expect_cold_start(bench, "first pulse");

  // Read at c0 + 3, the first cycle out of reset, where ACTIVE still reads 0
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  bench.write_ok(kRegCtrl, 0);
  const uint64_t second = bench.harness.last_access_cycle();
  bench.run(1);
  in_reset = bench.read_ok(kRegStatus) & kStatusDpReset;
  bench.expect(!in_reset && bench.harness.last_access_cycle() == second + 3,
               "STATUS.DP_RESET %d in cycle %llu, c0 + 3 is %llu", in_reset,
               number(bench.harness.last_access_cycle()), number(second + 3));
  bench.run(20);
  expect_cold_start(bench, "second pulse");

  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  bench.write_ok(kRegCtrl, 0);
  const uint64_t third = bench.harness.last_access_cycle();
  bench.run(1);
  uint32_t active = bench.read_ok(kRegActiveC0 + 8);
  bench.expect(active == 0 && bench.harness.last_access_cycle() == third + 3,
               "ACTIVE_C2 reads 0x%03X in cycle %llu, c0 + 3 is %llu", active,
               number(bench.harness.last_access_cycle()), number(third + 3));
  bench.run(20);
  expect_cold_start(bench, "third pulse");

  // Coefficient reads in c0 + 2, the last reset cycle, and in c0 + 3 and c0 + 4
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  bench.write_ok(kRegCtrl, 0);
  const uint64_t fourth = bench.harness.last_access_cycle();
  expect_read(bench, kRegShadowC0 + 8, kUnity, fourth + 2, "fourth pulse");
  expect_read(bench, kRegActiveT0, -200, fourth + 4, "fourth pulse");
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  bench.write_ok(kRegCtrl, 0);
  const uint64_t fifth = bench.harness.last_access_cycle();
  bench.run(1);
  expect_read(bench, kRegActiveT0 + 8, 0, fifth + 3, "fifth pulse");
  expect_read(bench, kRegShadowT0 + 8, 200, fifth + 5, "fifth pulse");
  bench.run(20);
  expect_cold_start(bench, "fifth pulse");

  // Every coefficient register through a longer reset, from c1 + 2
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  const uint64_t held = bench.harness.last_access_cycle();
  expect_read(bench, kRegShadowC0 + 8, kUnity, held + 2, "held reset");
  expect_read(bench, kRegActiveT0, 0, held + 4, "held reset");
  expect_reset_set(bench, "held reset");
  bench.write_ok(kRegCtrl, 0);
  bench.run(20);
  expect_cold_start(bench, "held reset");

  // Gapped traffic, pulses at random distances
  start_traffic(bench, 0.7);
  for (int pulse = 0; pulse < 12; ++pulse) {
    bench.random_set(2);
    bench.run(bench.random_int(1, 30));
    bench.write_ok(kRegCtrl, 1);
    bench.write_ok(kRegCtrl, 0);
    bench.read_ok(kRegStatus);
    bench.read_ok(kRegStatus);
  }
  finish(bench, trace, latency, "dp_reset_shortest", 300);
}

// ============================================================================
// Repeated writes to CTRL
// ============================================================================
// A 0 written while CTRL is 0 and a 1 written while it is 1 change nothing.
// A 1 written in the last cycle of a reset keeps the datapath in reset, and
// the release counts from the final 0.
LQ_TEST(dp_reset_repeated, kBoth | kNarrow) {
  start(bench);
  const int latency = bench.model.latency();
  ResetTrace trace;
  trace.attach(bench);
  bench.random_set(2);
  start_traffic(bench, 1.0);
  bench.run(60);

  // 0 over 0
  bench.write_ok(kRegCtrl, 0);
  const uint64_t idle = bench.harness.last_access_cycle();
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusDpReset), "STATUS.DP_RESET after a 0 over 0");
  bench.write_ok(kRegCtrl, 0);
  bench.run(20);
  expect_dec_window(bench, trace, idle - 10, idle + 20, true, "0 over 0");

  // 1 over 1
  bench.write_ok(kRegCtrl, 1);
  const uint64_t c1 = bench.harness.last_access_cycle();
  bench.run(3);
  bench.write_ok(kRegCtrl, 1);
  bench.expect(bench.read_ok(kRegCtrl) == 1, "CTRL does not read 1 after a 1 over 1");
  bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "STATUS.DP_RESET 0 after a 1 over 1");
  uint32_t active = bench.read_ok(kRegActiveC0 + 8);
  uint32_t shadow = bench.read_ok(kRegShadowC0 + 8);
  bench.expect(active == 0, "ACTIVE_C2 reads 0x%03X in the reset", active);
  bench.expect(shadow == kUnity, "SHADOW_C2 reads 0x%03X in the reset", shadow);

  // MAIN_POS and THRESH_INIT1 written in the reset move the shadow reads at once
  bench.write_ok(kRegMainPos, 3);
  bench.write_ok(kRegThreshInit0 + 4, 21);
  shadow = bench.read_ok(kRegShadowC0 + 12);
  bench.expect(shadow == kUnity, "SHADOW_C3 reads 0x%03X with MAIN_POS 3", shadow);
  shadow = bench.read_ok(kRegShadowC0 + 8);
  bench.expect(shadow == 0, "SHADOW_C2 reads 0x%03X with MAIN_POS 3", shadow);
  shadow = bench.read_ok(kRegShadowT0 + 4);
  bench.expect(shadow == 21, "SHADOW_T1 reads 0x%X with THRESH_INIT1 21", shadow);
  bench.write_ok(kRegMainPos, 2);
  bench.write_ok(kRegThreshInit0 + 4, 0);
  expect_reset_set(bench, "1 over 1");
  bench.run(2);
  bench.write_ok(kRegCtrl, 0);
  const uint64_t c0 = bench.harness.last_access_cycle();
  bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "STATUS.DP_RESET 0 in c0 + 2");
  bench.expect(!(bench.read_ok(kRegStatus) & kStatusDpReset), "STATUS.DP_RESET 1 in c0 + 4");
  bench.run(30);
  expect_dec_window(bench, trace, c1 + 1, c0 + 2 + latency, false, "1 over 1, in reset");
  expect_dec_window(bench, trace, c0 + 3 + latency, c0 + 20, true, "1 over 1, after");
  expect_cold_start(bench, "1 over 1");

  // 1 in the last reset cycle c0 + 2 of a shortest pulse
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  const uint64_t chain_start = bench.harness.last_access_cycle();
  bench.write_ok(kRegCtrl, 0);
  const uint64_t early_zero = bench.harness.last_access_cycle();
  bench.write_ok(kRegCtrl, 1);
  bench.expect(bench.harness.last_access_cycle() == early_zero + 2, "second 1 not in c0 + 2");
  bench.write_ok(kRegCtrl, 0);
  const uint64_t final_zero = bench.harness.last_access_cycle();
  bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "STATUS.DP_RESET 0 two cycles after "
                                                           "the final 0");
  bench.run(30);
  expect_dec_window(bench, trace, chain_start + 1, final_zero + 2 + latency, false,
                    "second 1, in reset");
  expect_dec_window(bench, trace, final_zero + 3 + latency, final_zero + 20, true,
                    "second 1, after");
  expect_cold_start(bench, "second 1");

  // 1 in c0 + 3, so one word is accepted and then discarded
  bench.random_set(2);
  bench.run(40);
  bench.write_ok(kRegCtrl, 1);
  const uint64_t gap_start = bench.harness.last_access_cycle();
  bench.write_ok(kRegCtrl, 0);
  const uint64_t gap_zero = bench.harness.last_access_cycle();
  bench.run(1);
  bench.write_ok(kRegCtrl, 1);
  bench.expect(bench.harness.last_access_cycle() == gap_zero + 3, "second 1 not in c0 + 3");
  bench.write_ok(kRegCtrl, 0);
  const uint64_t gap_final = bench.harness.last_access_cycle();
  bench.run(30);
  expect_dec_window(bench, trace, gap_start + 1, gap_final + 2 + latency, false,
                    "one cycle out of reset");
  expect_dec_window(bench, trace, gap_final + 3 + latency, gap_final + 20, true,
                    "one cycle out of reset, after");

  // Long reset with a 1 in the middle
  start_traffic(bench, 0.8);
  bench.write_ok(kRegCtrl, 1);
  bench.run(6);
  bench.write_ok(kRegCtrl, 1);
  bench.run(5);
  bench.read_ok(kRegStatus);
  bench.write_ok(kRegCtrl, 0);
  bench.read_ok(kRegStatus);
  bench.read_ok(kRegStatus);
  bench.run(30);
  finish(bench, trace, latency, "dp_reset_repeated", 150);
}

// ============================================================================
// Pin reset over the datapath reset
// ============================================================================
// rst_n asserted while CTRL.DP_RESET is 1, or in the release cycles after the
// 0. CTRL is cleared, so the datapath leaves reset with the register file on
// the second edge after rst_n rises. The access started in the reset waits.
LQ_TEST(hard_reset_in_dp_reset, kBoth | kNarrow) {
  start(bench);
  const int latency = bench.model.latency();
  ResetTrace trace;
  trace.attach(bench);
  start_traffic(bench, 1.0);

  struct Round {
    int delay;  // cycles from the access of the last CTRL write to the rst_n low cycle
    int low;    // rst_n low cycles
    bool zero;  // CTRL written 0 before rst_n
  };
  const Round rounds[] = {{1, 1, false}, {1, 3, false}, {2, 1, false}, {5, 2, false},
                          {12, 1, false}, {1, 1, true}, {2, 2, true}};
  int index = 0;
  for (const Round& round : rounds) {
    bench.random_set(2);
    bench.write_ok(kRegLosLevel, 12);
    bench.run(40);
    bench.write_ok(kRegCtrl, 1);
    if (round.zero) {
      bench.run(3);
      bench.write_ok(kRegCtrl, 0);
    }
    bench.run(round.delay - 1);
    const uint64_t asserted = bench.cycle();
    bench.harness.hold_reset(round.low);
    const uint64_t release = asserted + round.low + 2;

    // The first access waits on pready
    bool err = false;
    const bool read_ctrl = index % 2 == 0;
    uint32_t value = bench.read(read_ctrl ? kRegCtrl : kRegStatus, &err);
    bench.expect(bench.harness.last_access_cycle() == release,
                 "round %d: access in cycle %llu, release %llu", index,
                 number(bench.harness.last_access_cycle()), number(release));
    if (read_ctrl)
      bench.expect(!err && value == 0, "round %d: CTRL reads 0x%X after rst_n", index, value);
    else
      bench.expect(!err && !(value & kStatusDpReset),
                   "round %d: STATUS 0x%02X in the first cycle after rst_n", index, value);
    bench.expect(bench.read_ok(kRegLosLevel) == 8, "round %d: LOS_LEVEL not reset by rst_n",
                 index);
    bench.expect(!(bench.read_ok(kRegStatus) & kStatusDpReset), "round %d: STATUS.DP_RESET 1",
                 index);
    bench.expect(bench.read_ok(kRegCtrl) == 0, "round %d: CTRL not 0", index);
    bench.run(20);
    for (uint64_t cycle = asserted; cycle < release; ++cycle)
      bench.expect(!trace.pready(cycle), "round %d: pready 1 in cycle %llu of the reset", index,
                   number(cycle));
    bench.expect(trace.pready(release), "round %d: pready 0 in the release cycle", index);
    expect_dec_window(bench, trace, asserted, release - 1 + latency, false, "pin reset");
    expect_dec_window(bench, trace, release + latency, release + latency + 8, true,
                      "first words after the pin reset");
    expect_cold_start(bench, "pin reset");
    ++index;
  }
  finish(bench, trace, latency, "hard_reset_in_dp_reset", 300);
}

// ============================================================================
// One-cycle pin reset
// ============================================================================
// rst_n low for one clock under traffic with the datapath out of reset. Pin
// and datapath reset assert in that cycle and release together on the second
// edge after rst_n rises. One round sets CTRL.DP_RESET with the access that
// waited through the reset, and one places the low cycle between the setup
// and access phases of a write, which then completes at the release.
LQ_TEST(hard_reset_one_cycle, kBoth | kNarrow) {
  start(bench);
  const int latency = bench.model.latency();
  ResetTrace trace;
  trace.attach(bench);
  start_traffic(bench, 1.0);

  for (int round = 0; round < 6; ++round) {
    if (round == 3) start_traffic(bench, 0.7);
    bench.random_set(2);
    bench.write_ok(kRegLosLevel, 12);
    bench.run(40 + bench.random_int(0, 9));
    bool err = false;
    uint64_t asserted = 0;
    if (round == 5) {
      // rst_n low in the access phase of a LOS_LEVEL write
      bool armed = true;
      const auto previous = bench.observer;
      bench.observer = [&](const LqPortCycle& port) {
        previous(port);
        if (armed && port.psel && !port.penable) {
          bench.harness.hold_reset(1);
          asserted = port.cycle + 1;
          armed = false;
        }
      };
      err = bench.write(kRegLosLevel, 21);
      bench.observer = previous;
      bench.expect(!err && bench.harness.last_access_cycle() == asserted + 3,
                   "write across rst_n: access in cycle %llu, release %llu",
                   number(bench.harness.last_access_cycle()), number(asserted + 3));
      bench.expect(bench.read_ok(kRegLosLevel) == 21, "write across rst_n lost");
    } else if (round == 4) {
      // CTRL.DP_RESET set in the release cycle, which leaves one cycle out of reset
      asserted = bench.cycle();
      bench.harness.hold_reset(1);
      err = bench.write(kRegCtrl, 1);
      bench.expect(!err && bench.harness.last_access_cycle() == asserted + 3,
                   "CTRL write in the reset: access in cycle %llu, release %llu",
                   number(bench.harness.last_access_cycle()), number(asserted + 3));
      bench.write_ok(kRegCtrl, 0);
      bench.expect(bench.read_ok(kRegStatus) & kStatusDpReset, "STATUS.DP_RESET 0 in c0 + 2");
      bench.expect(bench.read_ok(kRegLosLevel) == 8, "LOS_LEVEL not reset by rst_n");
    } else {
      asserted = bench.cycle();
      bench.harness.hold_reset(1);
      uint32_t value = bench.read(kRegLosLevel, &err);
      bench.expect(bench.harness.last_access_cycle() == asserted + 3,
                   "round %d: access in cycle %llu, release %llu", round,
                   number(bench.harness.last_access_cycle()), number(asserted + 3));
      bench.expect(!err && value == 8, "round %d: LOS_LEVEL reads %u in the first cycle", round,
                   value);
    }
    const uint64_t release = asserted + 3;
    bench.run(20);
    for (uint64_t cycle = asserted; cycle < release; ++cycle)
      bench.expect(!trace.pready(cycle), "round %d: pready 1 in cycle %llu of the reset", round,
                   number(cycle));
    bench.expect(trace.pready(release), "round %d: pready 0 in the release cycle", round);
    bench.expect(trace.pready(asserted - 1), "round %d: pready 0 before rst_n", round);
    expect_dec_window(bench, trace, asserted, release - 1 + latency, false, "one-cycle rst_n");
    if (round < 3) {
      expect_dec_window(bench, trace, asserted - 4, asserted - 1, true, "before rst_n");
      expect_dec_window(bench, trace, release + latency, release + latency + 8, true,
                        "after rst_n");
    }
    bench.expect(!(bench.read_ok(kRegStatus) & kStatusDpReset), "round %d: STATUS.DP_RESET 1",
                 round);
    expect_cold_start(bench, "one-cycle rst_n");
  }
  finish(bench, trace, latency, "hard_reset_one_cycle", 300);
}
