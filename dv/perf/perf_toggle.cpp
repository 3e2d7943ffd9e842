// ============================================================================
// perf_toggle.cpp : flip-flop bit toggles of chosen units
// ============================================================================
#include "perf_toggle.h"

#include <cstring>
#include <fstream>
#include <sstream>

#include "verilated.h"
#include "verilated_syms.h"

namespace {

// Instance path up to and including the unit, e.g. u_core.u_adapt
std::string unit_of(const std::string& scope) {
  size_t first = scope.find('.');
  if (first == std::string::npos) return scope;
  size_t second = scope.find('.', first + 1);
  return second == std::string::npos ? scope : scope.substr(0, second);
}

}  // namespace

bool ToggleCounter::load(const std::string& list_path, VerilatedContext& context, const std::string& root,
                         std::string& error) {
  std::ifstream file(list_path);
  if (!file) {
    error = "cannot open " + list_path;
    return false;
  }

  std::string line;
  int line_number = 0;
  while (std::getline(file, line)) {
    ++line_number;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string scope_name, var_name, index_text, range_text;
    if (!(fields >> scope_name >> var_name >> index_text >> range_text)) {
      error = list_path + ":" + std::to_string(line_number) + ": bad line";
      return false;
    }

    // Variable
    std::string full_scope = root + "." + scope_name;
    const VerilatedScope* scope = context.scopeFind(full_scope.c_str());
    const VerilatedVar* var = scope ? scope->varFind(var_name.c_str()) : nullptr;
    if (!var) {
      error = "flip-flop not found in the model: " + full_scope + "." + var_name;
      return false;
    }

    // Element of an unpacked array
    void* data = var->datap();
    if (index_text != "-") {
      std::istringstream indices(index_text);
      std::string index;
      int dim = 1;
      while (std::getline(indices, index, ',')) {
        if (dim > var->udims()) {
          error = "too many indices for " + full_scope + "." + var_name;
          return false;
        }
        data = var->datapAdjustIndex(data, dim++, std::stoi(index));
        if (!data) {
          error = "index out of range: " + full_scope + "." + var_name + "[" + index_text + "]";
          return false;
        }
      }
      if (dim != var->udims() + 1) {
        error = "too few indices for " + full_scope + "." + var_name;
        return false;
      }
    } else if (var->udims() != 0) {
      error = "array without index: " + full_scope + "." + var_name;
      return false;
    }

    // Bits of the element
    Segment segment;
    segment.data = static_cast<const uint8_t*>(data);
    segment.offset = mask_.size();
    segment.bytes = var->entSize();
    std::string unit = unit_of(scope_name);
    segment.unit = unit_names_.size();
    for (size_t u = 0; u < unit_names_.size(); ++u)
      if (unit_names_[u] == unit) segment.unit = u;
    if (segment.unit == unit_names_.size()) {
      unit_names_.push_back(unit);
      unit_toggles_.push_back(0);
    }
    mask_.resize(mask_.size() + segment.bytes, 0);
    previous_.resize(mask_.size(), 0);

    std::istringstream ranges(range_text);
    std::string range;
    while (std::getline(ranges, range, ',')) {
      size_t colon = range.find(':');
      int low = std::stoi(range.substr(0, colon));
      int high = std::stoi(range.substr(colon + 1));
      if (low < 0 || high < low || high >= static_cast<int>(var->entBits())) {
        error = "bits " + range + " outside " + full_scope + "." + var_name;
        return false;
      }
      for (int bit = low; bit <= high; ++bit) {
        uint8_t& byte = mask_[segment.offset + bit / 8];
        if (byte & (1u << (bit % 8))) continue;
        byte |= static_cast<uint8_t>(1u << (bit % 8));
        ++bits_;
      }
    }
    segments_.push_back(segment);
  }
  if (segments_.empty()) {
    error = list_path + " lists no flip-flops";
    return false;
  }
  return true;
}

void ToggleCounter::restart() {
  primed_ = false;
  toggles_ = 0;
  for (uint64_t& count : unit_toggles_) count = 0;
}

void ToggleCounter::sample() {
  for (const Segment& segment : segments_) {
    uint8_t* previous = &previous_[segment.offset];
    const uint8_t* mask = &mask_[segment.offset];
    uint64_t changed = 0;
    for (size_t b = 0; b < segment.bytes; ++b) {
      uint8_t now = segment.data[b];
      changed += __builtin_popcount(static_cast<unsigned>((now ^ previous[b]) & mask[b]));
      previous[b] = now;
    }
    if (primed_) {
      toggles_ += changed;
      unit_toggles_[segment.unit] += changed;
    }
  }
  primed_ = true;
}

std::vector<std::pair<std::string, uint64_t>> ToggleCounter::by_unit() const {
  std::vector<std::pair<std::string, uint64_t>> out;
  for (size_t u = 0; u < unit_names_.size(); ++u) out.emplace_back(unit_names_[u], unit_toggles_[u]);
  return out;
}
