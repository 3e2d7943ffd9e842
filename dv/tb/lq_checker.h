// ============================================================================
// lq_checker.h : cycle compare of the ports against the model
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "lq_harness.h"
#include "lq_model.h"

class LqChecker {
 public:
  explicit LqChecker(LqModel& model) : model_(model) {}

  // Feeds the model with the port inputs of the cycle and compares outputs
  void check(const LqPortCycle& port);

  // Compare switches, all on by default
  bool compare_dec = true;
  bool compare_los = true;
  bool compare_irq = true;
  bool compare_apb = true;

  // Port trace of a cycle window, from LQ_TRACE=first:last
  uint64_t trace_first = 1;
  uint64_t trace_last = 0;

  int errors() const { return errors_; }
  uint64_t words_compared() const { return words_; }
  uint64_t phase_unknown_cycles() const { return phase_unknown_; }
  const std::vector<std::string>& messages() const { return messages_; }
  const LqModel::Out& last() const { return out_; }

  static constexpr int kMaxMessages = 12;

 private:
  void report(uint64_t cycle, const std::string& text);

  LqModel& model_;
  LqModel::Out out_;
  int errors_ = 0;
  uint64_t words_ = 0;
  uint64_t phase_unknown_ = 0;
  std::vector<std::string> messages_;
};
