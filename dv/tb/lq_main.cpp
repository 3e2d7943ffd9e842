// ============================================================================
// lq_main.cpp : test runner for one verilated configuration
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "lq_bench.h"

static const char* config_name() {
  static std::string name = std::string(LQ_DFE ? "dfe" : "ffe") + std::to_string(LQ_LANES);
  return name.c_str();
}

// Runs in the child, so a crash or a hang of one test cannot hide the others
static int run_one(const LqTest& test, uint32_t seed) {
  std::vector<std::string> lines;
  bool ok = false;
  try {
    LqBench bench(seed);
    test.body(bench);
    ok = bench.passed();
    bench.summary(lines);
  } catch (const std::exception& error) {
    lines.push_back(std::string("exception: ") + error.what());
  }
  for (const std::string& line : lines) std::printf("  %s\n", line.c_str());
  std::fflush(stdout);
  return ok ? 0 : 1;
}

int main(int argc, char** argv) {
  uint32_t seed = 1;
  const char* only = nullptr;
  int timeout = 600;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    else if (!std::strcmp(argv[i], "--test") && i + 1 < argc)
      only = argv[++i];
    else if (!std::strcmp(argv[i], "--timeout") && i + 1 < argc)
      timeout = std::atoi(argv[++i]);
    else if (!std::strcmp(argv[i], "--list")) {
      for (const LqTest& test : lq_tests())
        if (test.scope & (LQ_DFE ? kDfe : kFfe)) std::printf("%s\n", test.name);
      return 0;
    } else {
      std::fprintf(stderr, "usage: %s [--seed N] [--test NAME] [--timeout S] [--list]\n", argv[0]);
      return 2;
    }
  }

  int passed = 0;
  int failed = 0;
  bool found = false;
  for (const LqTest& test : lq_tests()) {
    if (!(test.scope & (LQ_DFE ? kDfe : kFfe))) continue;
    if (only && std::strcmp(only, test.name)) continue;
    found = true;

    auto start = std::chrono::steady_clock::now();
    std::fflush(stdout);
    pid_t child = fork();
    if (child == 0) {
      alarm(static_cast<unsigned>(timeout));
      std::_Exit(run_one(test, seed));
    }
    int status = 0;
    waitpid(child, &status, 0);
    double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

    bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
    if (ok)
      ++passed;
    else
      ++failed;
    std::string how;
    if (WIFSIGNALED(status)) how = " (signal " + std::to_string(WTERMSIG(status)) + ")";
    std::printf("%s %s %s seed %u %.1f s%s\n", ok ? "PASS" : "FAIL", config_name(), test.name,
                seed, seconds, how.c_str());
    std::fflush(stdout);
  }
  if (only && !found) {
    std::printf("FAIL %s %s: no such test for this configuration\n", config_name(), only);
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
