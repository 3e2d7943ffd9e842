// ============================================================================
// lq_sd_serial.cpp : double-precision serial Viterbi detector
// ============================================================================
#include "lq_sd_serial.h"

#include <cstddef>

namespace sd_detect {

SerialViterbi::SerialViterbi(const double* references) {
  for (int t = 0; t < kStates * kStates; ++t) references_[t] = references[t];
}

double SerialViterbi::decide(const int8_t* samples, int64_t count, std::vector<uint8_t>& line, int* initial) {
  line.assign(count, 0);
  if (count == 0) {
    if (initial) *initial = 0;
    return 0.0;
  }
  survivors_.assign(count, 0);

  // Add, compare, select; survivors packed two bits per state
  double metric[kStates] = {0.0, 0.0, 0.0, 0.0};
  for (int64_t n = 0; n < count; ++n) {
    double y = samples[n];
    double next[kStates];
    uint8_t packed = 0;
    for (int c = 0; c < kStates; ++c) {
      int best_previous = 0;
      double best = 0.0;
      for (int p = 0; p < kStates; ++p) {
        double error = y - references_[kStates * p + c];
        double candidate = metric[p] + error * error;
        if (p == 0 || candidate < best) {
          best = candidate;
          best_previous = p;
        }
      }
      next[c] = best;
      packed |= static_cast<uint8_t>(best_previous << (2 * c));
    }
    survivors_[n] = packed;
    for (int c = 0; c < kStates; ++c) metric[c] = next[c];
  }

  // Best final state
  int state = 0;
  for (int c = 1; c < kStates; ++c)
    if (metric[c] < metric[state]) state = c;
  double final_metric = metric[state];

  // Traceback
  for (int64_t n = count - 1; n >= 0; --n) {
    line[n] = static_cast<uint8_t>(state);
    state = (survivors_[n] >> (2 * state)) & 3;
  }
  if (initial) *initial = state;
  return final_metric;
}

void decode(const std::vector<uint8_t>& line, int initial, bool precode, std::vector<uint8_t>& data) {
  data.resize(line.size());
  int previous = initial;
  for (std::size_t n = 0; n < line.size(); ++n) {
    data[n] = precode ? static_cast<uint8_t>((line[n] + previous) & 3) : line[n];
    previous = line[n];
  }
}

int64_t count_errors(const uint8_t* decided, const uint8_t* sent, int64_t count) {
  int64_t errors = 0;
  for (int64_t n = 0; n < count; ++n) errors += decided[n] != sent[n];
  return errors;
}

}  // namespace sd_detect
