// ============================================================================
// lq_sd_main.cpp : test runner for one verilated lq_sd configuration
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <csignal>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <stdexcept>
#include <string>
#include <vector>

#include "lq_sd_bench.h"

namespace {

// Runs in the child, so a crash or a hang of one test cannot hide the others
int run_one(const SdTest& test, uint32_t seed) {
  std::vector<std::string> lines;
  bool ok = false;
  try {
    SdBench bench(seed, test.name);
    try {
      test.body(bench);
    } catch (const std::exception& error) {
      bench.expect(false, "exception at cycle %llu: %s",
                   static_cast<unsigned long long>(bench.cycle()), error.what());
    }
    ok = bench.passed();
    bench.summary(lines);
  } catch (const std::exception& error) {
    lines.push_back(std::string("exception: ") + error.what());
  }
  for (const std::string& line : lines) std::printf("  %s\n", line.c_str());
  std::fflush(stdout);
  return ok ? 0 : 1;
}

struct Job {
  const SdTest* test = nullptr;
  pid_t pid = 0;
  std::FILE* output = nullptr;
  std::chrono::steady_clock::time_point start;
  double seconds = 0.0;
  int status = 0;
  bool running = false;
  bool done = false;
};

// The child writes into a file of its own, so parallel tests print in order
void launch(Job& job, uint32_t seed, int timeout) {
  job.output = std::tmpfile();
  if (!job.output) throw std::runtime_error("no temporary file for a test");
  std::fflush(stdout);
  job.start = std::chrono::steady_clock::now();
  pid_t child = fork();
  if (child == 0) {
    dup2(fileno(job.output), STDOUT_FILENO);
    alarm(static_cast<unsigned>(timeout));
    std::_Exit(run_one(*job.test, seed));
  }
  job.pid = child;
  job.running = true;
}

bool report(Job& job, uint32_t seed) {
  std::rewind(job.output);
  char buffer[4096];
  size_t got;
  while ((got = std::fread(buffer, 1, sizeof buffer, job.output)) > 0)
    std::fwrite(buffer, 1, got, stdout);
  std::fclose(job.output);
  bool ok = WIFEXITED(job.status) && WEXITSTATUS(job.status) == 0;
  std::string how;
  if (WIFSIGNALED(job.status)) {
    int number = WTERMSIG(job.status);
    how = number == SIGALRM ? " (time-out)" : " (signal " + std::to_string(number) + ")";
  }
  std::printf("%s %s %s seed %u %.1f s%s\n", ok ? "PASS" : "FAIL", sd_config_name(),
              job.test->name, seed, job.seconds, how.c_str());
  std::fflush(stdout);
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  const char* only = nullptr;
  int timeout = 900;
  int jobs = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    else if (!std::strcmp(argv[i], "--test") && i + 1 < argc)
      only = argv[++i];
    else if (!std::strcmp(argv[i], "--timeout") && i + 1 < argc)
      timeout = std::max(1, std::atoi(argv[++i]));
    else if (!std::strcmp(argv[i], "--jobs") && i + 1 < argc)
      jobs = std::max(1, std::atoi(argv[++i]));
    else if (!std::strcmp(argv[i], "--list")) {
      for (const SdTest& test : sd_tests())
        if (sd_in_scope(test)) std::printf("%s\n", test.name);
      return 0;
    } else {
      std::fprintf(stderr, "usage: %s [--seed N] [--test NAME] [--timeout S] [--jobs N] [--list]\n",
                   argv[0]);
      return 2;
    }
  }

  std::vector<Job> queue;
  for (const SdTest& test : sd_tests()) {
    if (!sd_in_scope(test) || (only && std::strcmp(only, test.name))) continue;
    Job job;
    job.test = &test;
    queue.push_back(job);
  }

  // Long tests start first, and results still print in test order
  std::vector<size_t> order;
  for (size_t k = 0; k < queue.size(); ++k)
    if (queue[k].test->scope & kSdEarly) order.push_back(k);
  for (size_t k = 0; k < queue.size(); ++k)
    if (!(queue[k].test->scope & kSdEarly)) order.push_back(k);

  int passed = 0;
  int failed = 0;
  size_t next = 0;
  size_t printed = 0;
  int running = 0;
  while (printed < queue.size()) {
    while (running < jobs && next < order.size()) {
      launch(queue[order[next++]], seed, timeout);
      ++running;
    }
    int status = 0;
    pid_t child = waitpid(-1, &status, 0);
    if (child < 0) break;
    for (Job& job : queue)
      if (job.running && job.pid == child) {
        job.running = false;
        job.done = true;
        job.status = status;
        job.seconds =
            std::chrono::duration<double>(std::chrono::steady_clock::now() - job.start).count();
        --running;
      }
    while (printed < queue.size() && queue[printed].done) {
      if (report(queue[printed], seed))
        ++passed;
      else
        ++failed;
      ++printed;
    }
  }
  if (only && queue.empty()) {
    std::printf("FAIL %s %s: no such test for this configuration\n", sd_config_name(), only);
    ++failed;
  }
  failed += static_cast<int>(queue.size() - printed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
