// ============================================================================
// tb_lq_dfe_main.cpp : simulation loop of the DFE unit testbench
// ============================================================================
#include <cstdio>
#include <memory>

#include "Vtb_lq_dfe.h"
#include "verilated.h"

namespace {
int tb_passed = 0;
int tb_failed = -1;
}  // namespace

// Called by the testbench at the end of its last phase
extern "C" void tb_report(int passed, int failed) {
  tb_passed = passed;
  tb_failed = failed;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // Keep running after a failed assertion so that the run still reports
  context->fatalOnError(false);
  context->errorLimit(1000000);
  auto top = std::make_unique<Vtb_lq_dfe>(context.get());

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) {
      break;
    }
    context->time(top->nextTimeSlot());
  }
  top->final();

  // A run that stops before its report counts as one failure
  if (tb_failed < 0) {
    tb_failed = 1;
  }
  if (context->errorCount() != 0) {
    std::printf("%d assertion failures\n", context->errorCount());
    tb_failed += context->errorCount();
  }
  // The run is one test; its word comparisons are reported apart
  std::printf("checks: %d words compared, %d mismatches or failures\n", tb_passed, tb_failed);
  bool ok = (tb_failed == 0);
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}
