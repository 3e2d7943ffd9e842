// ============================================================================
// lq_tic_tests_corner.cpp : corner cases of windows, rails, codes and W1C
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "lq_tic_bench.h"

using namespace tic;

namespace {

void prepare(TicBench& bench, int window, int settle, uint32_t phase_windows) {
  bench.stop();
  bench.setup(window, settle, phase_windows);
}

// Write whose access cycle is the given cycle; returns pslverr
bool write_at(TicBench& bench, uint64_t access, uint32_t addr, uint32_t data) {
  bench.run_until(access - 1);
  const bool err = bench.write(addr, data);
  bench.expect(bench.harness.last_access_cycle() == access,
               "write 0x%03X placed in cycle %llu instead of %llu", addr,
               static_cast<unsigned long long>(bench.harness.last_access_cycle()),
               static_cast<unsigned long long>(access));
  return err;
}

// Windows seen in the model: first cycle and cycle of the last word
struct WindowSpan {
  uint64_t first;
  uint64_t last;
};

void record_windows(TicBench& bench, std::vector<WindowSpan>& spans) {
  bench.observer = [&bench, &spans](const TicPortCycle&) {
    if (bench.model.state() == kEstimate && bench.model.timer() == 1)
      spans.push_back({bench.model.window_start_cycle(), bench.model.last_word_cycle()});
  };
}

}  // namespace

// ----------------------------------------------------------------------------
// Statistics corners
// ----------------------------------------------------------------------------
TIC_TEST(corner_full_scale, kTicEvery) {
  begin(bench);
  bench.stimulus = "-64 and +63 at random on every lane, offset and gain loops";
  bench.signal = TicSignal::kFullScale;
  bench.traffic = true;
  prepare(bench, 4, 4, 0);
  bench.start(TicBench::manual(3, false));
  bench.expect(bench.wait_updates(3, 4 * window_cycles(4, 4)), "three updates not reached");
  const uint32_t words = 16u * TicBench::per_sub;
  for (int k = 0; k < TicBench::subadcs; ++k) {
    const uint32_t full = bench.read_ok(kRegStatFs0 + 4u * k);
    const uint32_t magnitude = bench.read_ok(kRegStatS20 + 4u * k);
    bench.expect(full == words, "STAT_FS%d reads %u, expected %u", k, full, words);
    bench.expect(magnitude >= 63 * words && magnitude <= 64 * words, "STAT_S2%d reads %u", k,
                 magnitude);
  }
}

TIC_TEST(corner_valid_gap, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, a valid gap after the 5th sampled word of every window and "
                   "on the word after the last word of every other window";
  bench.traffic = true;
  std::vector<WindowSpan> spans;
  record_windows(bench, spans);
  uint64_t gapped_window = ~0ull;
  int windows_after = 0;
  bench.valid_rule = [&](uint64_t) {
    const TicModel& model = bench.model;
    if (model.state() == kCollect && model.window_words() == 5 &&
        model.window_start_cycle() != gapped_window) {
      gapped_window = model.window_start_cycle();
      return false;
    }
    if (model.state() == kEstimate && model.timer() == 1 && (windows_after++ % 2) == 0)
      return false;
    return true;
  };
  prepare(bench, 4, 6, 0);
  bench.start(TicBench::manual(7, false));
  bench.expect(bench.wait_updates(6, 8 * window_cycles(4, 6)), "six updates not reached");

  // The gap and the word after it cost two cycles of the window
  for (const WindowSpan& span : spans)
    bench.expect(span.last - span.first + 1 == 18, "window from cycle %llu lasted %llu cycles",
                 static_cast<unsigned long long>(span.first),
                 static_cast<unsigned long long>(span.last - span.first + 1));
  bench.expect(spans.size() >= 6, "only %zu windows", spans.size());
}

TIC_TEST(corner_hold_last_word, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, hold rising in the cycle of the last word of the second "
                   "window for one cycle";
  bench.traffic = true;
  int windows = 0;
  bool held = false;
  uint64_t hold_cycle = 0;
  bench.hold_rule = [&](uint64_t now) {
    const TicModel& model = bench.model;
    if (model.state() == kCollect && model.window_words() == 15 && !held && windows == 1) {
      held = true;
      hold_cycle = now;
      return true;
    }
    return false;
  };
  bench.observer = [&](const TicPortCycle&) {
    if (bench.model.state() == kEstimate && bench.model.timer() == 1) ++windows;
  };
  prepare(bench, 4, 6, 0);
  bench.start(TicBench::manual(1, false));
  bench.expect(bench.wait_updates(1, 2 * window_cycles(4, 6)), "first update");
  const uint32_t snapshots = bench.model.snapshots();
  while (!held && bench.cycle() < 100000) bench.run(1);
  bench.run(8);
  bench.expect(bench.read_ok(kRegSnapshots) == snapshots, "snapshot of a discarded window");
  bench.expect(bench.model.updates() == 1, "update of a discarded window");
  bench.expect(bench.wait_updates(2, 2 * window_cycles(4, 6)), "next window after the hold");
  bench.note("hold in cycle %llu", static_cast<unsigned long long>(hold_cycle));
}

TIC_TEST(corner_low_signal, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic of amplitude 48, then 4 for one window, then 48";
  bench.traffic = true;
  prepare(bench, 4, 6, 3);
  bench.write_ok(kRegIntEnable, kIntLowSignal);
  bench.start();
  bench.expect(bench.wait_updates(1, 2 * window_cycles(4, 6)), "first update");
  bench.amplitude = 4;
  const uint64_t limit = bench.cycle() + 2 * window_cycles(4, 6);
  while (!bench.model.low_signal() && bench.cycle() < limit) bench.run(1);
  bench.amplitude = 48;
  bench.run(2);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect((status & kStatusLowSignal) != 0, "STATUS 0x%08X without LOW_SIGNAL", status);
  bench.expect(((status >> kStatusPhaseLsb) & 7) == kPhaseOffset, "STATUS 0x%08X left OFFSET",
               status);
  bench.expect(bench.read_ok(kRegUpdates) == 1, "low-signal window counted as an update");
  bench.expect(bench.harness.irq(), "irq for LOW_SIGNAL");
  bench.expect(bench.wait_updates(2, 2 * window_cycles(4, 6)), "window after the low one");
  bench.run(2);
  status = bench.read_ok(kRegStatus);
  bench.expect((status & kStatusLowSignal) == 0, "STATUS 0x%08X keeps LOW_SIGNAL", status);
  bench.expect((bench.read_ok(kRegIntStatus) & kIntLowSignal) != 0, "INT_STATUS.LOW_SIGNAL");
}

// ----------------------------------------------------------------------------
// Rails, one trim each, from a code written next to the rail
// ----------------------------------------------------------------------------
namespace {

void rail_test(TicBench& bench, int trim, int code, double error) {
  begin(bench);
  const int k = TicBench::subadcs / 2;
  bench.signal = TicSignal::kSine;
  bench.amplitude = 36;
  bench.sigma = 0.2;
  bench.impair(trim, k, error);
  bench.traffic = true;
  prepare(bench, 6, 6, 0);
  bench.write_ok(kRegStepAcq, 0 | (0 << 4) | (0 << 8));
  bench.write_ok(kRegIntEnable, kIntMask);
  const uint32_t base = trim == kOffset ? kRegCodeOffset0 : trim == kGain ? kRegCodeGain0 : kRegCodeSkew0;
  bench.write_ok(base + 4u * k, static_cast<uint32_t>(code) & 0x7F);
  bench.run(2);
  bench.expect(bench.read_ok(kRegIntStatus) == 0, "a code write at the rail set a rail bit");
  bench.expect(std::abs(bench.acc(trim, k)) == kAccLimit, "accumulator %d after writing %d",
               bench.acc(trim, k), code);
  bench.start(TicBench::manual(1u << trim, false));
  const uint32_t bit = kIntRailOffset << trim;
  const uint64_t limit = bench.cycle() + 6 * window_cycles(6, 6);
  while (!(bench.model.int_status() & bit) && bench.cycle() < limit) bench.run(1);
  bench.run(2);
  bench.expect((bench.read_ok(kRegIntStatus) & bit) != 0, "rail bit 0x%02X not set", bit);
  bench.expect(bench.harness.irq(), "irq for the rail");
  bench.expect(bench.harness.trims()[trim][k] == code, "code %d left the rail",
               bench.harness.trims()[trim][k]);
}

}  // namespace

TIC_TEST(corner_rail_offset, kTicEvery) {
  bench.stimulus = "sine, one sub-ADC offset +12 LSB, its offset code written -63";
  rail_test(bench, kOffset, -63, 12.0);
}

TIC_TEST(corner_rail_gain, kTicEvery) {
  bench.stimulus = "sine, one sub-ADC gain -25 percent, its gain code written +63";
  rail_test(bench, kGain, 63, -0.25);
}

TIC_TEST(corner_rail_skew, kTicEvery) {
  bench.stimulus = "sine, one sub-ADC early by 0.2 samples, its skew code written +63";
  rail_test(bench, kSkew, 63, -0.2);
}

// ----------------------------------------------------------------------------
// Software code writes while running and while stopped
// ----------------------------------------------------------------------------
TIC_TEST(corner_code_write, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, code writes refused while the loops run and accepted while "
                   "stopped, then the loops run on from the written codes";
  bench.traffic = true;
  prepare(bench, 4, 6, 0);
  bench.start(TicBench::manual(7, false));
  bench.expect(bench.wait_updates(2, 3 * window_cycles(4, 6)), "two updates");
  const int k = TicBench::subadcs - 1;
  bench.write_refused(kRegCodeOffset0 + 4u * k, 17, "offset code while running");
  bench.write_refused(kRegCodeGain0 + 4u * k, 0x71, "gain code while running");
  bench.write_refused(kRegCodeSkew0 + 4u * k, 5, "skew code while running");

  bench.stop();
  const int values[3] = {17, -15, 9};
  for (int trim = 0; trim < kTrims; ++trim) {
    const uint32_t base = kRegCodeOffset0 + 0x40u * static_cast<uint32_t>(trim);
    bench.write_ok(base + 4u * k, static_cast<uint32_t>(values[trim]) & 0x7F);
    bench.expect(bench.acc(trim, k) == values[trim] * 4096, "accumulator %d after writing %d",
                 bench.acc(trim, k), values[trim]);
    const int32_t read = static_cast<int32_t>(bench.read_ok(base + 4u * k));
    bench.expect(read == values[trim], "code reads %d after writing %d", read, values[trim]);
    bench.expect(bench.harness.trims()[trim][k] == values[trim], "trim port shows %d",
                 bench.harness.trims()[trim][k]);
  }
  bench.start(TicBench::manual(7, false));
  bench.expect(bench.wait_updates(4, 3 * window_cycles(4, 6)), "updates after the writes");
}

// ----------------------------------------------------------------------------
// WINDOW and DECIMATE written during a window
// ----------------------------------------------------------------------------
TIC_TEST(corner_window_write, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, SETTLE 0, WINDOW written in the first cycle of a window and "
                   "in its middle, DECIMATE written in a tracking window";
  bench.traffic = true;
  std::vector<WindowSpan> spans;
  record_windows(bench, spans);
  prepare(bench, 4, 0, 0);
  bench.start(TicBench::manual(1, false));
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 0)), "first window");

  // SETTLE 0: the next window starts in t + T_U + 2
  uint64_t t = bench.model.last_word_cycle();
  bench.expect(!write_at(bench, t + TicBench::latency + 2, kRegWindow, 5), "WINDOW 5 refused");
  bench.expect(bench.model.state() == kCollect, "write not in the window's first cycle");
  bench.expect(bench.wait_state(kEstimate, window_cycles(5, 0)), "second window");
  t = bench.model.last_word_cycle();
  bench.run_until(t + TicBench::latency + 10);
  bench.write_ok(kRegWindow, 4);
  bench.expect(bench.wait_state(kEstimate, window_cycles(5, 0)), "third window");
  bench.expect(bench.wait_state(kSettle, window_cycles(5, 0)), "third update");
  bench.expect(bench.wait_state(kEstimate, window_cycles(5, 0)), "fourth window");
  const std::vector<uint64_t> lengths = {16, 16, 32, 16};
  for (size_t i = 0; i < lengths.size() && i < spans.size(); ++i)
    bench.expect(spans[i].last - spans[i].first + 1 == lengths[i],
                 "window %zu lasted %llu cycles, expected %llu", i,
                 static_cast<unsigned long long>(spans[i].last - spans[i].first + 1),
                 static_cast<unsigned long long>(lengths[i]));

  // Tracking, DECIMATE 2 then 3 written inside a window
  bench.stop();
  bench.write_ok(kRegDecimate, 2);
  spans.clear();
  bench.start(TicBench::manual(1, true));
  bench.expect(bench.wait_state(kCollect, 100), "tracking window");
  bench.run(5);
  bench.write_ok(kRegDecimate, 3);
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 0, 3)), "tracking window end");
  bench.expect(bench.wait_state(kCollect, window_cycles(4, 0, 3)), "next tracking window");
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 0, 3)), "next tracking window end");
  if (spans.size() >= 2) {
    bench.expect(spans[0].last - spans[0].first + 1 == 32, "decimated window of %llu cycles",
                 static_cast<unsigned long long>(spans[0].last - spans[0].first + 1));
    bench.expect(spans[1].last - spans[1].first + 1 == 48, "decimated window of %llu cycles",
                 static_cast<unsigned long long>(spans[1].last - spans[1].first + 1));
  } else {
    bench.expect(false, "only %zu tracking windows", spans.size());
  }
}

// ----------------------------------------------------------------------------
// W1C clear against a hardware set in the same cycle
// ----------------------------------------------------------------------------
TIC_TEST(corner_w1c_set, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, one OFFSET window then TRACK; INT_STATUS cleared in the "
                   "cycle that sets TRACK, then in the cycle that sets LOW_SIGNAL";
  bench.traffic = true;
  prepare(bench, 4, 6, 1);
  bench.write_ok(kRegIntEnable, kIntMask);
  bench.start();
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 6)), "first window");
  uint64_t t = bench.model.last_word_cycle();
  bench.expect(!write_at(bench, t + TicBench::latency, kRegIntStatus, kIntMask), "W1C refused");
  bench.expect((bench.read_ok(kRegIntStatus) & kIntTrack) != 0, "TRACK lost to a W1C");
  bench.expect(bench.harness.irq(), "irq with TRACK set");
  bench.write_ok(kRegIntStatus, kIntMask);
  bench.run(1);
  bench.expect(!bench.harness.irq(), "irq after clearing");

  bench.amplitude = 5;
  bench.expect(bench.wait_state(kSettle, window_cycles(4, 6, 64)), "settle");
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 6, 64)), "low window");
  t = bench.model.last_word_cycle();
  bench.expect(!write_at(bench, t + TicBench::latency, kRegIntStatus, kIntLowSignal), "W1C");
  bench.expect((bench.read_ok(kRegIntStatus) & kIntLowSignal) != 0, "LOW_SIGNAL lost to a W1C");
}

// ----------------------------------------------------------------------------
// Requests that meet an update in ESTIMATE
// ----------------------------------------------------------------------------
namespace {

// Offset loop alone on a stream with offsets of alternate sign, so every
// update moves the codes
void estimate_setup(TicBench& bench, double offset, uint32_t step) {
  begin(bench);
  bench.traffic = true;
  bench.amplitude = 30;
  for (int k = 0; k < TicBench::subadcs; ++k) bench.impair(kOffset, k, k % 2 ? offset : -offset);
  prepare(bench, 4, 4, 0);
  bench.write_ok(kRegStepAcq, step);
  bench.write_ok(kRegIntEnable, kIntMask);
  bench.start(TicBench::manual(1, false));
}

std::vector<int> offset_codes(TicBench& bench) { return bench.harness.trims()[kOffset]; }

}  // namespace

TIC_TEST(corner_hold_estimate, kTicEvery) {
  bench.stimulus = "random traffic with offsets of 20 LSB and offset step 0, hold for one cycle in t + T_U - 1 "
                   "of one window and in t + T_U of the next";
  estimate_setup(bench, 20.0, 0);
  for (int round = 0; round < 2; ++round) {
    bench.expect(bench.wait_state(kEstimate, window_cycles(4, 4)), "round %d: window", round);
    const uint64_t t = bench.model.last_word_cycle();
    const uint32_t updates = bench.model.updates();
    const std::vector<int> codes = offset_codes(bench);
    const uint64_t at = t + TicBench::latency - (round == 0 ? 1 : 0);
    bench.hold_rule = [at](uint64_t now) { return now == at; };
    bench.run_until(t + TicBench::latency + 2);
    bench.hold_rule = nullptr;
    const uint32_t seen = bench.read_ok(kRegUpdates);
    if (round == 0) {
      bench.expect(seen == updates, "hold in t + T_U - 1: UPDATES %u, expected %u", seen, updates);
      bench.expect(offset_codes(bench) == codes, "hold in t + T_U - 1: codes moved");
    } else {
      bench.expect(seen == updates + 1, "hold in t + T_U: UPDATES %u, expected %u", seen,
                   updates + 1);
      bench.expect(offset_codes(bench) != codes, "hold in t + T_U: codes did not move");
    }
    bench.expect(bench.read_ok(kRegSnapshots) == bench.model.snapshots(), "SNAPSHOTS");
  }
}

TIC_TEST(corner_run_clear_update, kTicEvery) {
  bench.stimulus = "random traffic with offsets of 20 LSB and offset step 0, RUN cleared with its access in "
                   "t + T_U - 2, then in t + T_U - 1";
  estimate_setup(bench, 20.0, 0);
  for (int round = 0; round < 2; ++round) {
    bench.expect(bench.wait_state(kEstimate, window_cycles(4, 4)), "round %d: window", round);
    const uint64_t t = bench.model.last_word_cycle();
    const uint32_t updates = bench.model.updates();
    const std::vector<int> codes = offset_codes(bench);
    const uint32_t ctrl = bench.model.ctrl();
    bench.expect(!write_at(bench, t + TicBench::latency - 2 + round, kRegCtrl, ctrl & ~kCtrlRun),
                 "round %d: stop refused", round);
    bench.run(4);
    const uint32_t seen = bench.read_ok(kRegUpdates);
    bench.expect(seen == updates + static_cast<uint32_t>(round), "round %d: UPDATES %u from %u",
                 round, seen, updates);
    bench.expect((offset_codes(bench) != codes) == (round == 1), "round %d: codes", round);
    bench.expect(((bench.read_ok(kRegStatus) >> kStatusStateLsb) & 3) == kIdle,
                 "round %d: state not IDLE", round);

    // A code write is accepted from the cycle after RUN is cleared
    bench.write_ok(kRegCodeSkew0, 7);
    bench.start(ctrl);
  }
}

TIC_TEST(corner_soft_reset_update, kTicEvery) {
  bench.stimulus = "random traffic with offsets of 6 LSB and offset step 8, soft reset written "
                   "with its access in t + T_U - 1, held 3 cycles, then the loop runs on from the "
                   "accumulators that update gave";
  estimate_setup(bench, 6.0, 8);
  bench.expect(bench.wait_updates(1, 2 * window_cycles(4, 4)), "first update");
  bench.write_ok(kRegIntStatus, kIntMask);
  bench.expect(bench.wait_state(kEstimate, window_cycles(4, 4)), "second window");
  const uint64_t t = bench.model.last_word_cycle();
  const std::vector<int> codes = offset_codes(bench);
  const int32_t acc_before = bench.acc(kOffset, 1);
  const uint32_t ctrl = bench.model.ctrl();
  bench.expect(!write_at(bench, t + TicBench::latency - 1, kRegCtrl, ctrl | kCtrlSoftReset),
               "soft reset refused");
  bench.run(3);
  bench.expect(offset_codes(bench) == codes, "codes moved under the soft reset");
  bench.expect(bench.read_ok(kRegIntStatus) == 0, "interrupt bit of a dropped update");
  bench.note("offset accumulator of sub-ADC 1 moved from %d to %d", acc_before,
             bench.acc(kOffset, 1));
  bench.write_ok(kRegCtrl, ctrl);
  bench.expect(bench.wait_updates(2, 3 * window_cycles(4, 4)), "updates after the soft reset");
  bench.run(4);
}

// ----------------------------------------------------------------------------
// Snapshot and count timing, read in the cycles around each change
// ----------------------------------------------------------------------------
TIC_TEST(corner_snapshot_timing, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, SNAPSHOTS and STAT_S1 read in t + 4 and t + 5, UPDATES "
                   "and a code read in t + T_U and t + T_U + 1";
  bench.traffic = true;
  for (int k = 0; k < TicBench::subadcs; ++k) bench.impair(kOffset, k, 4.0);
  prepare(bench, 4, 4, 0);
  bench.start(TicBench::manual(1, false));
  for (int round = 0; round < 4; ++round) {
    bench.expect(bench.wait_state(kEstimate, window_cycles(4, 4)), "round %d: window", round);
    const uint64_t t = bench.model.last_word_cycle();
    const uint64_t read_cycle = round % 2 ? t + 5 : t + 4;
    bench.run_until(read_cycle - 1);
    const uint32_t snapshots = bench.read_ok(kRegSnapshots);
    bench.expect(snapshots == static_cast<uint32_t>(round + (round % 2)),
                 "round %d: SNAPSHOTS %u in t + %d", round, snapshots, round % 2 ? 5 : 4);
    bench.read_ok(kRegStatS10 + 4u * (round % TicBench::subadcs));
    const uint64_t count_cycle = t + TicBench::latency + (round % 2);
    bench.run_until(count_cycle - 1);
    const uint32_t updates = bench.read_ok(kRegUpdates);
    bench.expect(updates == static_cast<uint32_t>(round + (round % 2)),
                 "round %d: UPDATES %u in t + T_U + %d", round, updates, round % 2);
    bench.read_ok(kRegCodeOffset0);
  }
}

// ----------------------------------------------------------------------------
// Largest settings: window, decimation, lock count
// ----------------------------------------------------------------------------
TIC_TEST(corner_window_max, kTicEvery) {
  begin(bench);
  bench.stimulus = "-64 and +63 at random on every lane, WINDOW 16, then WINDOW 4, offset and "
                   "gain loops";
  bench.signal = TicSignal::kFullScale;
  bench.traffic = true;
  prepare(bench, 16, 0, 0);
  bench.start(TicBench::manual(3, false));
  bench.expect(bench.wait_state(kCollect, 20), "window start");
  bench.write_ok(kRegWindow, 4);
  bench.expect(bench.wait_updates(1, window_cycles(16, 0)), "window of 2^16 words");
  bench.stop();
  const uint32_t words = 65536u * TicBench::per_sub;
  for (int k = 0; k < TicBench::subadcs; ++k) {
    const uint32_t full = bench.read_ok(kRegStatFs0 + 4u * k);
    bench.expect(full == words, "STAT_FS%d reads %u, expected %u", k, full, words);
    bench.read_ok(kRegStatS10 + 4u * k);
    bench.read_ok(kRegStatS20 + 4u * k);
    bench.read_ok(kRegStatS30 + 4u * k);
  }
  bench.start(TicBench::manual(3, false));
  bench.expect(bench.wait_updates(2, window_cycles(4, 0)), "window of 16 words after it");
}

TIC_TEST(corner_decimate_max, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, tracking windows with DECIMATE 1023 and WINDOW 4";
  bench.traffic = true;
  prepare(bench, 4, 0, 0);
  bench.write_ok(kRegDecimate, 1023);
  bench.start(TicBench::manual(7, true));
  bench.expect(bench.wait_updates(1, window_cycles(4, 0, 1023)), "decimated window");
  bench.expect(bench.model.last_word_cycle() - bench.model.window_start_cycle() + 1 ==
                   16u * 1023u,
               "decimated window of %llu cycles",
               static_cast<unsigned long long>(bench.model.last_word_cycle() -
                                               bench.model.window_start_cycle() + 1));
  bench.read_ok(kRegStatS30);
}

TIC_TEST(seq_lock_saturation, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, manual mode with every loop off, LOCK_WINDOWS 255, 300 "
                   "windows of 16 words";
  bench.traffic = true;
  prepare(bench, 4, 0, 0);
  bench.write_ok(kRegLockWindows, 255);
  bench.write_ok(kRegIntEnable, kIntLock);
  bench.start(TicBench::manual(0, false));
  bench.expect(bench.wait_updates(254, 256 * window_cycles(4, 0)), "254 updates");
  bench.run(2);
  bench.expect((bench.read_ok(kRegStatus) & kStatusLock) == 0, "LOCK before 255 updates");
  bench.expect(bench.wait_updates(255, 2 * window_cycles(4, 0)), "255 updates");
  bench.run(2);
  bench.expect((bench.read_ok(kRegStatus) & kStatusLock) != 0, "LOCK after 255 updates");
  bench.write_ok(kRegIntStatus, kIntLock);
  bench.expect(bench.wait_updates(300, 50 * window_cycles(4, 0)), "300 updates");
  bench.run(2);
  bench.expect((bench.read_ok(kRegStatus) & kStatusLock) != 0, "LOCK lost past 255 updates");
  bench.expect((bench.read_ok(kRegIntStatus) & kIntLock) == 0, "LOCK raised again");
}

// ----------------------------------------------------------------------------
// A window discarded while the last window's snapshot is in flight
// ----------------------------------------------------------------------------
// Hold in t + 1 cancels the update, and with SETTLE 0 the next window starts
// in t + 3. A second hold discards it two to five cycles later, and the
// snapshot of the first window must still appear in t + 5 with its own sums.
TIC_TEST(corner_hold_after_last, kTicEvery) {
  begin(bench);
  bench.stimulus = "random traffic, SETTLE 0, hold in t + 1 after a window's last word and "
                   "again in t + 3 to t + 6, inside the next window";
  bench.traffic = true;
  prepare(bench, 4, 0, 0);
  bench.start(TicBench::manual(1, false));
  for (int round = 0; round < 4; ++round) {
    bench.expect(bench.wait_state(kEstimate, 2 * window_cycles(4, 0)), "round %d: window", round);
    const uint64_t t = bench.model.last_word_cycle();
    const uint64_t second = t + 3 + static_cast<uint64_t>(round);
    bench.hold_rule = [t, second](uint64_t now) { return now == t + 1 || now == second; };
    const uint32_t snapshots = bench.model.snapshots();
    const uint32_t updates = bench.model.updates();
    bench.run_until(t + 4);
    const uint32_t seen = bench.read_ok(kRegSnapshots);
    bench.expect(seen == snapshots + 1, "round %d: SNAPSHOTS %u in t + 5, expected %u", round,
                 seen, snapshots + 1);
    for (int k = 0; k < TicBench::subadcs; k += std::max(1, TicBench::subadcs / 4))
      bench.read_ok(kRegStatS10 + 4u * k);
    bench.run_until(second + 1);
    bench.hold_rule = nullptr;
    bench.expect(bench.model.updates() == updates, "round %d: update not cancelled", round);
  }
  bench.expect(bench.wait_updates(1, 2 * window_cycles(4, 0)), "update after the rounds");
  for (int k = 0; k < TicBench::subadcs; ++k) bench.read_ok(kRegStatS30 + 4u * k);
}
