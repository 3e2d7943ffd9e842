// ============================================================================
// sd_serial_check.cpp : self-checks of the serial Viterbi detector
// ============================================================================
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "lq_channel.h"
#include "lq_sd_serial.h"
#include "lq_sd_stimulus.h"

using namespace sd_detect;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  condition ? ++passed : ++failed;
  std::printf("%s %s%s%s\n", condition ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
}

void ideal_references(double* references) {
  for (int p = 0; p < 4; ++p)
    for (int c = 0; c < 4; ++c) references[4 * p + c] = kRefUnit * (kPam4[c] + kPam4[p]);
}

// ----------------------------------------------------------------------------
// Noiseless runs
// ----------------------------------------------------------------------------
void check_noiseless() {
  for (const char* stimulus : {"ideal", "eye80"}) {
    for (bool precode : {false, true}) {
      Run run = make_run({stimulus, precode}, 1 << 16, 3);
      std::vector<int8_t> samples;
      run.samples(0.0, samples);
      SerialViterbi detector(run.means);
      std::vector<uint8_t> line, data;
      int initial = -1;
      detector.decide(samples.data(), run.count, line, &initial);
      decode(line, initial, precode, data);
      int64_t line_errors = count_errors(line.data(), run.line.data(), run.count);
      int64_t data_errors = count_errors(data.data(), run.data.data(), run.count);
      check(line_errors == 0 && data_errors == 0 && initial == run.initial,
            std::string("noiseless ") + stimulus + " precode " + precode_name(precode) + " decodes exactly",
            std::to_string(line_errors) + " line and " + std::to_string(data_errors) + " data errors in " +
                std::to_string(run.count));
    }
  }
}

// ----------------------------------------------------------------------------
// Ties
// ----------------------------------------------------------------------------
// Zero samples on the ideal grid: every state has a zero-cost path at every
// step (0 after 3, 1 after 2 and so on), so ties decide everything. The
// lowest final state is 0 and each survivor is the one zero-cost predecessor,
// giving 3, 0, 3, 0 back from the end.
void check_ties() {
  double references[16];
  ideal_references(references);
  SerialViterbi detector(references);

  const int count = 9;
  std::vector<int8_t> samples(count, 0);
  std::vector<uint8_t> line;
  int initial = -1;
  double metric = detector.decide(samples.data(), count, line, &initial);
  bool expected = metric == 0.0 && initial == 3;
  for (int n = 0; n < count; ++n) expected &= line[n] == ((count - 1 - n) % 2 ? 3 : 0);
  std::string text;
  for (uint8_t symbol : line) text += std::to_string(symbol);
  check(expected, "all-zero samples decide the lowest-index zero-cost path", text + " from " + std::to_string(initial));

  // Sample 16 lies halfway between levels 0 and 32. In state 1 the
  // predecessors 2 (level 0) and 3 (level 32) tie, and 2 is kept. A second
  // sample of -64 then favours the paths 1, 0 and 0, 1 equally, and the
  // lowest final state 0 goes back through state 1.
  std::vector<int8_t> half = {16};
  double half_metric = detector.decide(half.data(), 1, line, &initial);
  check(half_metric == 256.0 && line[0] == 0 && initial == 3, "single halfway sample keeps the lowest state",
        std::to_string(line[0]) + " from " + std::to_string(initial));
  std::vector<int8_t> pair = {16, -64};
  detector.decide(pair.data(), 2, line, &initial);
  check(line[0] == 1 && line[1] == 0 && initial == 2, "tie in the middle state resolved toward predecessor 2",
        std::to_string(line[0]) + std::to_string(line[1]) + " from " + std::to_string(initial));
}

// ----------------------------------------------------------------------------
// Exhaustive search on short noisy runs
// ----------------------------------------------------------------------------
void check_exhaustive() {
  channel_model::Gaussian gaussian(17);
  const int count = 7;
  int cost_mismatch = 0;
  int path_mismatch = 0;
  int unique = 0;
  for (int trial = 0; trial < 300; ++trial) {
    double references[16];
    for (int t = 0; t < 16; ++t) references[t] = kRefUnit * (kPam4[t % 4] + kPam4[t / 4]) + 6.0 * gaussian.draw();
    std::vector<int8_t> samples(count);
    for (int8_t& sample : samples)
      sample = static_cast<int8_t>(std::fmax(-128.0, std::fmin(127.0, std::round(48.0 * gaussian.draw()))));

    // Every path of count + 1 states, the first being the initial state
    double best = INFINITY;
    int best_path = -1;
    int best_count = 0;
    for (int path = 0; path < (1 << (2 * (count + 1))); ++path) {
      double cost = 0.0;
      for (int n = 0; n < count; ++n) {
        int previous = (path >> (2 * n)) & 3;
        int current = (path >> (2 * (n + 1))) & 3;
        double error = samples[n] - references[4 * previous + current];
        cost += error * error;
      }
      if (cost < best) {
        best = cost;
        best_path = path;
        best_count = 1;
      } else if (cost == best) {
        ++best_count;
      }
    }

    SerialViterbi detector(references);
    std::vector<uint8_t> line;
    int initial = -1;
    double metric = detector.decide(samples.data(), count, line, &initial);
    double cost = 0.0;
    int previous = initial;
    for (int n = 0; n < count; ++n) {
      double error = samples[n] - references[4 * previous + line[n]];
      cost += error * error;
      previous = line[n];
    }
    cost_mismatch += std::fabs(metric - best) > 1e-9 * best || std::fabs(cost - best) > 1e-9 * best;
    if (best_count == 1) {
      ++unique;
      bool same = initial == (best_path & 3);
      for (int n = 0; n < count; ++n) same &= line[n] == ((best_path >> (2 * (n + 1))) & 3);
      path_mismatch += !same;
    }
  }
  check(cost_mismatch == 0, "path metric equals the exhaustive minimum", std::to_string(cost_mismatch) + " of 300");
  check(path_mismatch == 0, "path equals the unique exhaustive minimum",
        std::to_string(path_mismatch) + " of " + std::to_string(unique));
}

// ----------------------------------------------------------------------------
// Decode
// ----------------------------------------------------------------------------
void check_decode() {
  std::vector<uint8_t> line = {1, 3, 0, 2, 2};
  std::vector<uint8_t> data;
  decode(line, 2, true, data);
  bool precoded = data == std::vector<uint8_t>{3, 0, 3, 2, 0};
  decode(line, 2, false, data);
  check(precoded && data == line, "precoding decode is (a(n) + a(n-1)) mod 4");
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main() {
  check_noiseless();
  check_ties();
  check_exhaustive();
  check_decode();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
