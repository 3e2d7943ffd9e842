// ============================================================================
// lq_tic_main.cpp : test runner for one verilated lq_tic configuration
// ============================================================================
#include <exception>
#include <string>
#include <vector>

#include "../../common/lq_runner.h"
#include "lq_tic_bench.h"

namespace {

// An exception inside the body fails the test with the cycle it stopped at
bool run_test(const TicTest& test, uint32_t seed, std::vector<std::string>& lines) {
  TicBench bench(seed, test.name);
  try {
    test.body(bench);
  } catch (const std::exception& error) {
    bench.expect(false, "exception at cycle %llu: %s",
                 static_cast<unsigned long long>(bench.cycle()), error.what());
  }
  bench.summary(lines);
  return bench.passed();
}

}  // namespace

int main(int argc, char** argv) {
  lq_runner::Suite<TicTest> suite;
  suite.config = tic_config_name();
  suite.tests = tic_tests;
  suite.in_scope = tic_in_scope;
  suite.run = run_test;
  suite.early_scope = kTicEarly;
  suite.timeout = 600;
  suite.shortest_timeout = 1;
  suite.name_time_out = true;
  return lq_runner::run(suite, argc, argv);
}
