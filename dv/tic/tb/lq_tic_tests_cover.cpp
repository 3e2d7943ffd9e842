// ============================================================================
// lq_tic_tests_cover.cpp : cover point runs and their coverage data
// ============================================================================
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "lq_tic_bench.h"

#ifdef TIC_COVERAGE
#include "Vtop__Dpi.h"
#include "verilated_cov.h"

// Called from the final block of the top cover checker. Every test runs in a
// process of its own, so the process id keeps the files apart.
void lq_tic_coverage_write() {
  static int written = 0;
  const char* folder = std::getenv("LQ_COVERAGE_DIR");
  if (!folder) return;
  std::string path = std::string(folder) + "/" + std::to_string(getpid()) + "_" +
                     std::to_string(written++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
}
#endif
