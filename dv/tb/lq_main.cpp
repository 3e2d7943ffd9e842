// ============================================================================
// lq_main.cpp : test runner for one verilated configuration
// ============================================================================
#include <string>
#include <vector>

#include "../common/lq_runner.h"
#include "lq_bench.h"

namespace {

bool run_test(const LqTest& test, uint32_t seed, std::vector<std::string>& lines) {
  LqBench bench(seed);
  test.body(bench);
  bench.summary(lines);
  return bench.passed();
}

}  // namespace

int main(int argc, char** argv) {
  static const std::string config = std::string(LQ_DFE ? "dfe" : "ffe") + std::to_string(LQ_LANES);

  lq_runner::Suite<LqTest> suite;
  suite.config = config.c_str();
  suite.tests = lq_tests;
  suite.in_scope = lq_in_scope;
  suite.run = run_test;
  suite.early_scope = kEarly;
  suite.timeout = 600;
  suite.stop_on_fail_option = true;
  return lq_runner::run(suite, argc, argv);
}
