// ============================================================================
// lq_sd_serial.h : double-precision serial Viterbi detector
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

namespace sd_detect {

constexpr int kStates = 4;

// ----------------------------------------------------------------------------
// Serial detector
// ----------------------------------------------------------------------------
// references[4 * p + c] is the expected sample of the transition from
// previous symbol p to current symbol c. Every survivor of a run is kept and
// traced back once from the best final state, so the traceback depth is the
// whole run.
class SerialViterbi {
 public:
  explicit SerialViterbi(const double* references);

  // line[n] is the decided symbol a(n) for samples[n], and initial the state
  // before samples[0] on the decided path. Returns the path metric. Metrics
  // are not rebased, so integer references keep every tie exact.
  double decide(const int8_t* samples, int64_t count, std::vector<uint8_t>& line, int* initial = nullptr);

  double reference(int previous, int current) const { return references_[kStates * previous + current]; }

 private:
  double references_[kStates * kStates];
  std::vector<uint8_t> survivors_;
};

// ----------------------------------------------------------------------------
// Decode and error count
// ----------------------------------------------------------------------------
// With precoding the data symbol is (a(n) + a(n-1)) mod 4, with a(-1) given
void decode(const std::vector<uint8_t>& line, int initial, bool precode, std::vector<uint8_t>& data);

int64_t count_errors(const uint8_t* decided, const uint8_t* sent, int64_t count);

}  // namespace sd_detect
