// ============================================================================
// perf_toggle.h : flip-flop bit toggles of chosen units
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

class VerilatedContext;

class ToggleCounter {
 public:
  // The list holds one line per variable: instance path, variable, array
  // index or "-", and bit ranges "lo:hi,..." of its element. Every line must
  // resolve in the model's scopes under root.
  bool load(const std::string& list_path, VerilatedContext& context, const std::string& root, std::string& error);

  // Next sample is the reference; counts go to zero
  void restart();

  // Bit changes since the previous sample
  void sample();

  uint64_t toggles() const { return toggles_; }
  uint64_t bits() const { return bits_; }

  // Counts by the first n path components (for example u_core.u_ffe)
  std::vector<std::pair<std::string, uint64_t>> by_unit() const;

 private:
  struct Segment {
    const uint8_t* data;
    size_t offset;  // into mask_ and previous_
    size_t bytes;
    size_t unit;
  };

  std::vector<Segment> segments_;
  std::vector<uint8_t> mask_;
  std::vector<uint8_t> previous_;
  std::vector<std::string> unit_names_;
  std::vector<uint64_t> unit_toggles_;
  uint64_t toggles_ = 0;
  uint64_t bits_ = 0;
  bool primed_ = false;
};
