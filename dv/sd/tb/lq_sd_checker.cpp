// ============================================================================
// lq_sd_checker.cpp : cycle compare of the lq_sd ports against the model
// ============================================================================
#include "lq_sd_checker.h"

#include <cstdio>

SdChecker::SdChecker(sd::SdModel& model) : model_(model) {
  pins_.in_data.assign(model.lanes(), 0);
}

void SdChecker::report(uint64_t cycle, const std::string& text) {
  ++errors_;
  if (static_cast<int>(messages_.size()) < kMaxMessages)
    messages_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void SdChecker::check(const SdPortCycle& port) {
  pins_.rst_n = port.rst_n;
  pins_.in_valid = port.in_valid;
  pins_.hold = port.hold;
  pins_.psel = port.psel;
  pins_.penable = port.penable;
  pins_.pwrite = port.pwrite;
  pins_.paddr = port.paddr;
  pins_.pwdata = port.pwdata;
  const std::vector<int>& samples = *port.samples;
  for (size_t n = 0; n < pins_.in_data.size(); ++n)
    pins_.in_data[n] = static_cast<int8_t>(samples[n]);
  model_.eval(pins_, out_);
  const sd::SdPorts& out = out_;
  char text[240];

  if (port.cycle >= trace_first && port.cycle <= trace_last)
    std::printf("trace %llu: rst_n %d valid %d hold %d apb %d%d%d 0x%03X w 0x%08X "
                "r 0x%08X/0x%08X ready %d/%d err %d/%d dec %d/%d\n",
                static_cast<unsigned long long>(port.cycle), port.rst_n, port.in_valid, port.hold,
                port.psel, port.penable, port.pwrite, port.paddr, port.pwdata, port.prdata,
                out.prdata, port.pready, out.pready, port.pslverr, out.pslverr, port.dec_valid,
                out.dec_valid);

  // APB, every cycle. prdata and pslverr are 0 outside the access cycle.
  bool access = port.psel && port.penable && port.pready;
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

  // Decisions, dec_data also while dec_valid is 0
  if (port.dec_valid != out.dec_valid) {
    std::snprintf(text, sizeof text, "dec_valid expected %d seen %d", out.dec_valid,
                  port.dec_valid);
    report(port.cycle, text);
  }
  const std::vector<uint8_t>& seen = *port.symbols;
  int wrong = 0;
  int first = -1;
  for (size_t n = 0; n < seen.size(); ++n) {
    uint8_t expected = n < out.dec_sym.size() ? out.dec_sym[n] : 0;
    if (seen[n] != expected) {
      if (first < 0) first = static_cast<int>(n);
      ++wrong;
    }
  }
  if (out.dec_valid && port.dec_valid) ++words_;
  if (wrong) {
    uint8_t expected = first < static_cast<int>(out.dec_sym.size()) ? out.dec_sym[first] : 0;
    std::snprintf(text, sizeof text,
                  "dec_data (valid %d, word accepted in cycle %lld): %d lanes differ, lane %d "
                  "expected symbol %d seen %d",
                  out.dec_valid, static_cast<long long>(port.cycle) - model_.latency(), wrong,
                  first, expected, seen[first]);
    report(port.cycle, text);
  }

  model_.clock(pins_);
}
