// ============================================================================
// lq_sd_checker.h : cycle compare of the lq_sd ports against the model
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "lq_sd_harness.h"
#include "lq_sd_model.h"

class SdChecker {
 public:
  explicit SdChecker(sd::SdModel& model);

  // Evaluates the model on the pins of the cycle, compares, then clocks it
  void check(const SdPortCycle& port);

  // Port trace of a cycle window, from SD_TRACE=first:last
  uint64_t trace_first = 1;
  uint64_t trace_last = 0;

  int errors() const { return errors_; }
  uint64_t words_compared() const { return words_; }
  uint64_t accesses_compared() const { return accesses_; }
  const std::vector<std::string>& messages() const { return messages_; }
  const sd::SdPorts& expected() const { return out_; }

  static constexpr int kMaxMessages = 12;

 private:
  void report(uint64_t cycle, const std::string& text);

  sd::SdModel& model_;
  sd::SdPins pins_;
  sd::SdPorts out_;
  int errors_ = 0;
  uint64_t words_ = 0;
  uint64_t accesses_ = 0;
  std::vector<std::string> messages_;
};
