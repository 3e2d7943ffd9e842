// ============================================================================
// lq_checker.cpp : cycle compare of the ports against the model
// ============================================================================
#include "lq_checker.h"

#include <cstdio>

void LqChecker::report(uint64_t cycle, const std::string& text) {
  ++errors_;
  if (static_cast<int>(messages_.size()) < kMaxMessages)
    messages_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void LqChecker::check(const LqPortCycle& port) {
  LqModel::In in;
  in.rst_n = port.rst_n;
  in.adc_valid = port.adc_valid;
  in.samples = port.adc_samples;
  in.psel = port.psel;
  in.penable = port.penable;
  in.pwrite = port.pwrite;
  in.paddr = port.paddr;
  in.pwdata = port.pwdata;
  model_.eval(in, out_);
  const LqModel::Out& out = out_;
  if (port.cycle >= trace_first && port.cycle <= trace_last)
    std::printf("trace %llu: rst_n %d valid %d apb %d%d%d 0x%03X w 0x%08X r 0x%08X err %d/%d "
                "dec %d/%d los %d/%d irq %d/%d code %d/%d\n",
                static_cast<unsigned long long>(port.cycle), port.rst_n, port.adc_valid,
                port.psel, port.penable, port.pwrite, port.paddr, port.pwdata, port.prdata,
                port.pslverr, out.pslverr, port.dec_valid, out.dec_valid, port.los, out.los,
                port.irq, out.irq, port.phase_code, out.phase_code);
  char text[200];

  // APB
  if (compare_apb) {
    if (port.pready != out.pready) {
      std::snprintf(text, sizeof text, "pready expected %d seen %d", out.pready, port.pready);
      report(port.cycle, text);
    }
    if (out.access && port.pready) {
      if (out.pslverr_known && port.pslverr != out.pslverr) {
        std::snprintf(text, sizeof text, "%s 0x%03X data 0x%08X: pslverr expected %d seen %d",
                      port.pwrite ? "write" : "read", port.paddr, port.pwdata, out.pslverr,
                      port.pslverr);
        report(port.cycle, text);
      }
      if (!port.pwrite && !out.pslverr && !port.pslverr) {
        if ((port.prdata ^ out.prdata) & out.prdata_mask) {
          std::snprintf(text, sizeof text, "read 0x%03X expected 0x%08X (mask 0x%08X) seen 0x%08X",
                        port.paddr, out.prdata, out.prdata_mask, port.prdata);
          report(port.cycle, text);
        }
        if (out.range && (port.prdata < out.range_low || port.prdata > out.range_high)) {
          std::snprintf(text, sizeof text, "read 0x%03X expected %u..%u seen %u", port.paddr,
                        out.range_low, out.range_high, port.prdata);
          report(port.cycle, text);
        }
      }
    }
  }

  // Decisions
  if (compare_dec) {
    if (port.dec_valid != out.dec_valid) {
      std::snprintf(text, sizeof text, "dec_valid expected %d seen %d", out.dec_valid,
                    port.dec_valid);
      report(port.cycle, text);
    } else if (out.dec_valid && out.dec_known) {
      ++words_;
      const std::vector<uint8_t>& seen = *port.dec_levels;
      int wrong = 0;
      int first = -1;
      for (size_t n = 0; n < out.levels.size(); ++n)
        if (seen[n] != out.levels[n]) {
          if (first < 0) first = static_cast<int>(n);
          ++wrong;
        }
      if (wrong) {
        std::snprintf(text, sizeof text, "%d lanes differ, lane %d expected level %d seen %d",
                      wrong, first, out.levels[first], seen[first]);
        report(port.cycle, text);
      }
    }
  }

  // Status pins
  if (compare_los && out.los_known && port.los != out.los) {
    std::snprintf(text, sizeof text, "los expected %d seen %d", out.los, port.los);
    report(port.cycle, text);
  }
  if (compare_irq && out.irq_known && port.irq != out.irq) {
    std::snprintf(text, sizeof text, "irq expected %d seen %d", out.irq, port.irq);
    report(port.cycle, text);
  }
  if (!out.phase_known) {
    ++phase_unknown_;
  } else if (port.phase_code != out.phase_code) {
    std::snprintf(text, sizeof text, "phase_code expected %d seen %d", out.phase_code,
                  port.phase_code);
    report(port.cycle, text);
  }
}
