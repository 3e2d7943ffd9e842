// ============================================================================
// lq_model_monitor.cpp : monitor and PRBS checker model
// ============================================================================
#include "lq_model.h"

using namespace lq;

// ============================================================================
// Error power and histogram
// ============================================================================
void LqMonitor::reset() {
  running_ = LqMonitorSums();
  finished_ = LqMonitorSums();
  words_ = 0;
}

void LqMonitor::disable() {
  running_ = LqMonitorSums();
  words_ = 0;
}

bool LqMonitor::take(int yhat, int level, const int levels[kLevels], uint32_t window) {
  const int64_t e = error(yhat, level, levels);
  running_.power[level] += static_cast<uint64_t>(e * e);
  ++running_.count[level];
  uint16_t& bin = running_.hist[hist_bin(yhat)];
  if (bin != 0xFFFF) ++bin;

  if (++words_ < window) return false;
  finished_ = running_;
  running_ = LqMonitorSums();
  words_ = 0;
  return true;
}

// ============================================================================
// PRBS31 checker
// ============================================================================
// c_m = b_m ^ b_(m-28) ^ b_(m-31); bit 2n+1 of a lane goes first
int LqMonitor::prbs_checks(uint32_t& history, const uint8_t* levels, int lanes) {
  static const uint8_t gray[4] = {0, 1, 3, 2};
  int checks = 0;
  for (int n = 0; n < lanes; ++n) {
    const unsigned code = gray[levels[n] & 3];
    for (int b = 1; b >= 0; --b) {
      const uint32_t bit = (code >> b) & 1;
      checks += bit ^ ((history >> 27) & 1) ^ ((history >> 30) & 1);
      history = ((history << 1) | bit) & 0x7FFFFFFFu;
    }
  }
  return checks;
}

bool LqMonitor::prbs_word(LqPrbsState& state, int checks, int lanes, bool enable) {
  if (!enable) {
    state.run = 0;
    state.lock = false;
    return false;
  }
  const bool counted = state.lock;
  if (counted) {
    const uint64_t room = ~uint64_t(0) - state.count;
    state.count += static_cast<uint64_t>(checks) > room ? room : static_cast<uint64_t>(checks);
  }
  if (state.lock) {
    if (checks >= lanes / 2) {
      state.lock = false;
      state.run = 0;
    }
  } else {
    state.run = checks == 0 ? state.run + 1 : 0;
    if (state.run >= kPrbsLockRun) state.lock = true;
  }
  return counted && checks > 0;
}
