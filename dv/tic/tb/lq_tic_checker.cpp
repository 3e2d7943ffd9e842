// ============================================================================
// lq_tic_checker.cpp : cycle compare of the lq_tic ports against the model
// ============================================================================
#include "lq_tic_checker.h"

#include <cstdio>

namespace {

const char* const kTrimNames[3] = {"trim_offset", "trim_gain", "trim_skew"};

}  // namespace

TicChecker::TicChecker(tic::TicModel& model) : model_(model) {
  pins_.adc_data.assign(model.size().lanes, 0);
}

void TicChecker::report(uint64_t cycle, const std::string& text) {
  ++errors_;
  if (static_cast<int>(messages_.size()) < kMaxMessages)
    messages_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void TicChecker::check(const TicPortCycle& port) {
  pins_.rst_n = port.rst_n;
  pins_.adc_valid = port.adc_valid;
  pins_.hold = port.hold;
  pins_.psel = port.psel;
  pins_.penable = port.penable;
  pins_.pwrite = port.pwrite;
  pins_.paddr = port.paddr;
  pins_.pwdata = port.pwdata;
  const std::vector<int>& samples = *port.samples;
  for (size_t n = 0; n < pins_.adc_data.size(); ++n)
    pins_.adc_data[n] = static_cast<int8_t>(samples[n]);
  model_.eval(pins_, out_);
  const tic::Ports& out = out_;
  char text[240];
  ++cycles_;

  if (port.cycle >= trace_first && port.cycle <= trace_last)
    std::printf("trace %llu: rst_n %d valid %d hold %d apb %d%d%d 0x%03X w 0x%08X "
                "r 0x%08X/0x%08X ready %d/%d err %d/%d irq %d/%d state %d phase %d\n",
                static_cast<unsigned long long>(port.cycle), port.rst_n, port.adc_valid,
                port.hold, port.psel, port.penable, port.pwrite, port.paddr, port.pwdata,
                port.prdata, out.prdata, port.pready, out.pready, port.pslverr, out.pslverr,
                port.irq, out.irq, model_.state(), model_.phase());

  // APB, every cycle
  const bool access = port.psel && port.penable && port.pready;
  if (access) ++accesses_;
  if (port.pready != out.pready) {
    std::snprintf(text, sizeof text, "pready expected %d seen %d", out.pready, port.pready);
    report(port.cycle, text);
  }
  if (port.pslverr != out.pslverr) {
    std::snprintf(text, sizeof text, "%s 0x%03X data 0x%08X%s: pslverr expected %d seen %d",
                  port.pwrite ? "write" : "read", port.paddr, port.pwdata,
                  access ? "" : " outside the access cycle", out.pslverr, port.pslverr);
    report(port.cycle, text);
  }
  if (port.prdata != out.prdata) {
    std::snprintf(text, sizeof text, "%s 0x%03X%s: prdata expected 0x%08X seen 0x%08X",
                  port.pwrite ? "write" : "read", port.paddr,
                  access ? "" : " outside the access cycle", out.prdata, port.prdata);
    report(port.cycle, text);
  }
  if (port.irq != out.irq) {
    std::snprintf(text, sizeof text, "irq expected %d seen %d (INT_STATUS 0x%02X in the model)",
                  out.irq, port.irq, model_.int_status());
    report(port.cycle, text);
  }

  // Trim buses, every cycle
  for (int trim = 0; trim < 3; ++trim) {
    const std::vector<int>& seen = (*port.trims)[trim];
    const std::vector<int>& expected = out.trim[trim];
    int wrong = 0;
    int first = -1;
    for (size_t k = 0; k < seen.size(); ++k)
      if (seen[k] != expected[k]) {
        if (first < 0) first = static_cast<int>(k);
        ++wrong;
      }
    if (wrong) {
      std::snprintf(text, sizeof text, "%s: %d codes differ, sub-ADC %d expected %d seen %d",
                    kTrimNames[trim], wrong, first, expected[first], seen[first]);
      report(port.cycle, text);
    }
  }

  model_.clock(pins_);
}
