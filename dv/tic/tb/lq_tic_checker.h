// ============================================================================
// lq_tic_checker.h : cycle compare of the lq_tic ports against the model
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "lq_tic_harness.h"
#include "lq_tic_model.h"

class TicChecker {
 public:
  explicit TicChecker(tic::TicModel& model);

  // Evaluates the model on the pins of the cycle, compares, then clocks it
  void check(const TicPortCycle& port);

  // Port trace of a cycle window, from TIC_TRACE=first:last
  uint64_t trace_first = 1;
  uint64_t trace_last = 0;

  int errors() const { return errors_; }
  uint64_t cycles_compared() const { return cycles_; }
  uint64_t accesses_compared() const { return accesses_; }
  const std::vector<std::string>& messages() const { return messages_; }
  const tic::Ports& expected() const { return out_; }

  static constexpr int kMaxMessages = 12;

 private:
  void report(uint64_t cycle, const std::string& text);

  tic::TicModel& model_;
  tic::Pins pins_;
  tic::Ports out_;
  int errors_ = 0;
  uint64_t cycles_ = 0;
  uint64_t accesses_ = 0;
  std::vector<std::string> messages_;
};
