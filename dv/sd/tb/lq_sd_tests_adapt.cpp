// ============================================================================
// lq_sd_tests_adapt.cpp : commits, hold, tracking and accumulator tests
// ============================================================================
#include <algorithm>
#include <cstdint>

#include "lq_sd_bench.h"

using namespace sd;

namespace {

void read_sets(SdBench& bench) {
  for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegShadowRef0 + 4 * i);
  for (int i = 0; i < kRefs; ++i) bench.read_ok(kRegActiveRef0 + 4 * i);
}

int read_ref(SdBench& bench, uint32_t base, int entry) {
  return static_cast<int32_t>(bench.read_ok(base + 4 * entry));
}

}  // namespace

// ============================================================================
// Commit in the cycle hold rises
// ============================================================================
// A software commit is applied whatever hold is. An adaptation request in
// the cycle hold rises is dropped, and with COMMIT_INTVL 1 on a full stream
// of update words a request is made in every cycle.
SD_TEST(adapt_hold_commit, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 6, CMD.COMMIT and adaptation requests as hold rises";
  bench.sigma = 6.0;
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  bench.stop_adapt();

  for (int round = 0; round < 8; ++round) {
    int set[kRefs];
    for (int i = 0; i < kRefs; ++i)
      set[i] = std::min(127, std::max(-128, SdBench::grid(16, i) + bench.random_int(-12, 12)));
    bench.write_set(set);
    uint64_t rise = bench.cycle() + 1;
    int length = bench.random_int(1, 30);
    bench.hold_rule = [rise, length](uint64_t cycle) {
      return cycle >= rise && cycle < rise + length;
    };
    bench.commit();
    bench.expect(bench.harness.last_access_cycle() == rise, "commit access in cycle %llu, not %llu",
                 static_cast<unsigned long long>(bench.harness.last_access_cycle()),
                 static_cast<unsigned long long>(rise));
    bench.wait_idle();
    for (int i = 0; i < kRefs; ++i) {
      int value = read_ref(bench, kRegActiveRef0, i);
      bench.expect(value == set[i], "round %d: ACTIVE_REF%d %d after the commit, written %d",
                   round, i, value, set[i]);
    }
    bench.hold_rule = nullptr;
  }

  // Adaptation requests on every cycle, hold rising at random cycles
  bench.write_ok(kRegCommitIntvl, 1);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 10, 4));
  bench.valid_ratio = 1.0;
  bench.run(bench.model.latency() + 8);
  for (int round = 0; round < 24; ++round) {
    // Even rounds leave L + 3 update words ahead of the rise, so it meets a request
    int ahead = round % 2 ? bench.random_int(1, 6) : bench.model.latency() + bench.random_int(4, 8);
    uint64_t rise = bench.cycle() + ahead;
    int length = bench.random_int(1, 12);
    bench.hold_rule = [rise, length](uint64_t cycle) {
      return cycle >= rise && cycle < rise + length;
    };
    if (round % 4 == 0) {
      bench.read_ok(kRegStatus);
      bench.read_ok(kRegCommitCount);
    }
    bench.run_until(rise + length);
    if (round == 12) {
      bench.write_ok(kRegCommitIntvl, 2);
      bench.valid_ratio = 0.8;
    }
  }
  bench.hold_rule = nullptr;
  read_sets(bench);
  drain(bench);
  bench.expect_words(300, "hold and commit");
}

// ============================================================================
// Software writes against adaptation and pending commits
// ============================================================================
SD_TEST(adapt_shadow_refusal, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 5 with gaps, shadow writes and commits while BUSY and PENDING";
  bench.sigma = 5.0;
  bench.traffic = true;
  bench.valid_ratio = 0.8;
  bench.write_ok(kRegCommitIntvl, 2);
  for (int round = 0; round < 6; ++round) {
    bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 9, 4));
    bench.run(bench.random_int(20, 80));
    bench.write_refused(kRegShadowRef0 + 4 * bench.random_int(0, kRefs - 1), 5, "RUN is 1");
    bench.write_refused(kRegCmd, kCmdCommit, "RUN is 1");

    // Refused for the drain cycles after RUN falls, accepted later
    bench.write_ok(kRegAdapt, SdBench::adapt_value(false, false, 9, 4));
    uint64_t cleared = bench.harness.last_access_cycle();
    uint64_t accepted = 0;
    int value = bench.random_int(-128, 127);
    int entry = bench.random_int(0, kRefs - 1);
    for (int k = 0; k < 40 && !accepted; ++k)
      if (!bench.write(kRegShadowRef0 + 4 * entry, static_cast<uint32_t>(value) & 0xFF))
        accepted = bench.harness.last_access_cycle();
    bench.expect(accepted > cleared + 16, "round %d: shadow write accepted %lld cycles after RUN",
                 round, static_cast<long long>(accepted) - static_cast<long long>(cleared));
    int seen = read_ref(bench, kRegShadowRef0, entry);
    bench.expect(seen == value, "SHADOW_REF%d reads %d after writing %d", entry, seen, value);

    // A pending commit waits for a word and refuses writes meanwhile
    bench.traffic = false;
    bench.commit();
    bench.write_refused(kRegShadowRef0 + 4 * entry, 0, "commit pending");
    bench.write_refused(kRegCmd, kCmdCommit, "commit pending");
    bench.run(bench.random_int(0, 5));
    bench.traffic = true;
    bench.wait_idle();
    seen = read_ref(bench, kRegActiveRef0, entry);
    bench.expect(seen == value, "ACTIVE_REF%d reads %d after the commit of %d", entry, seen,
                 value);
  }
  drain(bench);
  bench.expect_words(300, "shadow refusal");
}

// ============================================================================
// Tracking
// ============================================================================
// Every 64th word accepted with RUN, TRACK and hold low updates, so the
// update count follows the word count.
SD_TEST(adapt_tracking, kSdSmall | kSdEarly) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 6, TRACK with STEP_TRK 0 to 11, COMMIT_INTVL 1";
  int step = bench.random_int(8, 11);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 7, step));
  bench.write_ok(kRegCommitIntvl, 1);
  bench.sigma = 6.0;
  bench.words_sent = 0;
  bench.traffic = true;
  bench.run(64 * 6 + 17);
  drain(bench);
  uint32_t updates = bench.read_ok(kRegUpdateCount);
  bench.expect(updates == bench.words_sent / 64, "UPDATE_COUNT %u after %llu tracking words",
               updates, static_cast<unsigned long long>(bench.words_sent));

  // Gaps, hold and step changes under traffic
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  bench.hold_rule = [&bench](uint64_t) { return bench.random_int(0, 9) == 0; };
  for (int round = 0; round < 10; ++round) {
    bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 7, bench.random_int(0, 11)));
    bench.run(100);
    read_sets(bench);
  }

  // Acquisition and back, the tracking count kept between
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 6, 4));
  bench.run(60);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(false, true, 6, 4));
  bench.run(60);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 6, 11));
  bench.run(300);
  bench.hold_rule = nullptr;
  drain(bench);
  read_sets(bench);
  bench.read_ok(kRegUpdateCount);
  bench.expect_words(1500, "tracking");
}

// ============================================================================
// COMMIT_INTVL
// ============================================================================
SD_TEST(adapt_intvl_zero, kSdSmall) {
  start(bench);
  bench.stimulus = "1+D PAM4 sigma 6, COMMIT_INTVL 0, then 40 and 5 under traffic";
  bench.write_ok(kRegCommitIntvl, 0);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 9, 4));
  bench.sigma = 6.0;
  bench.words_sent = 0;
  bench.traffic = true;
  bench.valid_ratio = 0.7;
  bench.run(400);
  drain(bench);
  uint32_t commits = bench.read_ok(kRegCommitCount);
  uint32_t updates = bench.read_ok(kRegUpdateCount);
  uint32_t status = bench.read_ok(kRegStatus);
  bench.expect(commits == 0, "COMMIT_COUNT %u with COMMIT_INTVL 0", commits);
  bench.expect(updates == bench.words_sent, "UPDATE_COUNT %u after %llu acquisition words", updates,
               static_cast<unsigned long long>(bench.words_sent));
  bench.expect(((status >> kStatusTagLsb) & 3) == 0, "STATUS 0x%08X, tag moved", status);
  for (int i = 0; i < kRefs; ++i) {
    int value = read_ref(bench, kRegActiveRef0, i);
    bench.expect(value == SdBench::grid(16, i), "ACTIVE_REF%d %d without a commit", i, value);
  }

  // An interval written below the count commits with the next update
  bench.write_ok(kRegCommitIntvl, 40);
  bench.traffic = true;
  bench.run(30);
  bench.write_ok(kRegCommitIntvl, 5);
  bench.run(30);
  bench.write_ok(kRegCommitIntvl, 0);
  bench.run(30);
  drain(bench);
  read_sets(bench);
  bench.read_ok(kRegCommitCount);
  bench.read_ok(kRegStatus);
}

// ============================================================================
// Saturation
// ============================================================================
// Constant +127 decides level 3 throughout with error +31 on r[3][3], and
// -128 level 0 with error -32 on r[0][0]. Without commits the error stays,
// so STEP_ACQ 11 drives the accumulators into both rails.
SD_TEST(adapt_saturation, kSdSmall) {
  start(bench);
  bench.stimulus = "constant +127 and -128 words, STEP_ACQ 11, COMMIT_INTVL 0, then 1";
  bench.write_ok(kRegCommitIntvl, 0);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, false, 11, 11));
  bench.signal = SdSignal::kConstant;
  bench.traffic = true;
  bench.constant = 127;
  bench.run(60);
  int top = read_ref(bench, kRegShadowRef0, 15);
  bench.expect(top == 127, "SHADOW_REF15 %d after +127 words, saturated is 127", top);
  bench.run(30);
  bench.constant = -128;
  bench.run(80);
  int bottom = read_ref(bench, kRegShadowRef0, 0);
  bench.expect(bottom == -128, "SHADOW_REF0 %d after -128 words, saturated is -128", bottom);
  read_sets(bench);

  // Commits follow, with full-scale words and the largest grid
  bench.write_ok(kRegCommitIntvl, 1);
  bench.write_ok(kRegRefUnit, 21);
  bench.soft_reset(3);
  bench.traffic = true;
  bench.signal = SdSignal::kFullScale;
  bench.run(200);
  read_sets(bench);
  bench.write_ok(kRegAdapt, SdBench::adapt_value(true, true, 11, 11));
  bench.run(200);
  drain(bench);
  read_sets(bench);
  bench.expect_words(450, "saturation");
}
