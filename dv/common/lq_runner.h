// ============================================================================
// lq_runner.h : forked test runner shared by the top-level benches
// ============================================================================
#pragma once

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <csignal>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <functional>
#include <limits>
#include <stdexcept>
#include <string>
#include <vector>

namespace lq_runner {

// ----------------------------------------------------------------------------
// Suite description
// ----------------------------------------------------------------------------
// Test is a record with name, scope and body. The run function builds the
// bench, runs the body, fills the summary lines and returns the verdict.
template <class Test>
struct Suite {
  const char* config = "";
  std::vector<Test>& (*tests)() = nullptr;
  bool (*in_scope)(const Test& test) = nullptr;
  std::function<bool(const Test& test, uint32_t seed, std::vector<std::string>& lines)> run;
  unsigned early_scope = 0;
  int timeout = 600;
  int shortest_timeout = std::numeric_limits<int>::min();
  bool stop_on_fail_option = false;
  bool name_time_out = false;
};

template <class Test>
struct Job {
  const Test* test = nullptr;
  pid_t pid = 0;
  std::FILE* output = nullptr;
  std::chrono::steady_clock::time_point start;
  double seconds = 0.0;
  int status = 0;
  bool running = false;
  bool done = false;
};

inline bool exited_cleanly(int status) { return WIFEXITED(status) && WEXITSTATUS(status) == 0; }

// The mutant stage reads these endings: a time-out decides nothing
template <class Test>
std::string ending(const Suite<Test>& suite, int status) {
  if (!WIFSIGNALED(status)) return "";
  int number = WTERMSIG(status);
  if (suite.name_time_out && number == SIGALRM) return " (time-out)";
  return " (signal " + std::to_string(number) + ")";
}

// Runs in the child, so a crash or a hang of one test cannot hide the others
template <class Test>
int run_in_child(const Suite<Test>& suite, const Test& test, uint32_t seed) {
  std::vector<std::string> lines;
  bool ok = false;
  try {
    ok = suite.run(test, seed, lines);
  } catch (const std::exception& error) {
    lines.push_back(std::string("exception: ") + error.what());
  }
  for (const std::string& line : lines) std::printf("  %s\n", line.c_str());
  std::fflush(stdout);
  return ok ? 0 : 1;
}

// The child writes into a file of its own, so parallel tests print in order
template <class Test>
void launch(const Suite<Test>& suite, Job<Test>& job, uint32_t seed, int timeout) {
  job.output = std::tmpfile();
  if (!job.output) throw std::runtime_error("no temporary file for a test");
  std::fflush(stdout);
  job.start = std::chrono::steady_clock::now();
  pid_t child = fork();
  if (child == 0) {
    dup2(fileno(job.output), STDOUT_FILENO);
    alarm(static_cast<unsigned>(timeout));
    std::_Exit(run_in_child(suite, *job.test, seed));
  }
  job.pid = child;
  job.running = true;
}

template <class Test>
bool report(const Suite<Test>& suite, Job<Test>& job, uint32_t seed) {
  std::rewind(job.output);
  char buffer[4096];
  size_t got;
  while ((got = std::fread(buffer, 1, sizeof buffer, job.output)) > 0)
    std::fwrite(buffer, 1, got, stdout);
  std::fclose(job.output);
  bool ok = exited_cleanly(job.status);
  std::printf("%s %s %s seed %u %.1f s%s\n", ok ? "PASS" : "FAIL", suite.config, job.test->name,
              seed, job.seconds, ending(suite, job.status).c_str());
  std::fflush(stdout);
  return ok;
}

// ----------------------------------------------------------------------------
// Command line and scheduling
// ----------------------------------------------------------------------------
template <class Test>
int run(const Suite<Test>& suite, int argc, char** argv) {
  uint32_t seed = 1;
  const char* only = nullptr;
  int timeout = suite.timeout;
  int jobs = 1;
  bool stop_on_fail = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    else if (!std::strcmp(argv[i], "--test") && i + 1 < argc)
      only = argv[++i];
    else if (!std::strcmp(argv[i], "--timeout") && i + 1 < argc)
      timeout = std::max(suite.shortest_timeout, std::atoi(argv[++i]));
    else if (!std::strcmp(argv[i], "--jobs") && i + 1 < argc)
      jobs = std::max(1, std::atoi(argv[++i]));
    else if (suite.stop_on_fail_option && !std::strcmp(argv[i], "--stop-on-fail"))
      stop_on_fail = true;
    else if (!std::strcmp(argv[i], "--list")) {
      for (const Test& test : suite.tests())
        if (suite.in_scope(test)) std::printf("%s\n", test.name);
      return 0;
    } else {
      std::fprintf(stderr, "usage: %s [--seed N] [--test NAME] [--timeout S] [--jobs N] %s[--list]\n",
                   argv[0], suite.stop_on_fail_option ? "[--stop-on-fail] " : "");
      return 2;
    }
  }

  std::vector<Job<Test>> queue;
  for (const Test& test : suite.tests()) {
    if (!suite.in_scope(test) || (only && std::strcmp(only, test.name))) continue;
    Job<Test> job;
    job.test = &test;
    queue.push_back(job);
  }

  // Long tests start first, and results still print in test order
  std::vector<size_t> order;
  for (size_t k = 0; k < queue.size(); ++k)
    if (queue[k].test->scope & suite.early_scope) order.push_back(k);
  for (size_t k = 0; k < queue.size(); ++k)
    if (!(queue[k].test->scope & suite.early_scope)) order.push_back(k);

  int passed = 0;
  int failed = 0;
  size_t next = 0;
  size_t printed = 0;
  int running = 0;
  while (printed < queue.size()) {
    while (running < jobs && next < order.size()) {
      launch(suite, queue[order[next++]], seed, timeout);
      ++running;
    }
    int status = 0;
    pid_t child = waitpid(-1, &status, 0);
    if (child < 0) break;
    for (Job<Test>& job : queue)
      if (job.running && job.pid == child) {
        job.running = false;
        job.done = true;
        job.status = status;
        job.seconds =
            std::chrono::duration<double>(std::chrono::steady_clock::now() - job.start).count();
        --running;
        if (stop_on_fail && !exited_cleanly(status)) {
          // A fault run only needs one failing test, so the rest are not run
          std::printf("FAIL %s %s: stopped at the first failure%s\n", suite.config, job.test->name,
                      ending(suite, status).c_str());
          for (Job<Test>& other : queue)
            if (other.running) kill(other.pid, SIGKILL);
          while (waitpid(-1, nullptr, 0) > 0) {
          }
          std::printf("%d passed, %d failed\n", passed, failed + 1);
          return 1;
        }
      }
    while (printed < queue.size() && queue[printed].done) {
      if (report(suite, queue[printed], seed))
        ++passed;
      else
        ++failed;
      ++printed;
    }
  }
  if (only && queue.empty()) {
    std::printf("FAIL %s %s: no such test for this configuration\n", suite.config, only);
    ++failed;
  }
  failed += static_cast<int>(queue.size() - printed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace lq_runner
