// Top-level testbench entry: --test NAME --seed N [--jobs N] [--port-trace FILE]
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "port_trace.h"
#include "tests.h"

int main(int argc, char **argv) {
  std::string name;
  uint64_t seed = 1;
  int job_count = 0;
  std::string trace_path;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--jobs") && i + 1 < argc) {
      job_count = std::atoi(argv[++i]);
    } else if (!std::strcmp(argv[i], "--port-trace") && i + 1 < argc) {
      trace_path = argv[++i];
    } else if (argv[i][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[i]);
      return 2;
    }
  }

  const TestCase *test = nullptr;
  for (int i = 0; i < kTestCount; ++i)
    if (name == kTests[i].name) test = &kTests[i];
  if (!test) {
    std::fprintf(stderr, "no test named '%s'; known:", name.c_str());
    for (int i = 0; i < kTestCount; ++i) std::fprintf(stderr, " %s", kTests[i].name);
    std::fprintf(stderr, "\n");
    return 2;
  }

  std::printf("test %s seed %llu\n", test->name, static_cast<unsigned long long>(seed));
  Env env(test->name, seed);
  env.bench.set_cycle_limit(test->cycle_limit);
  env.job_count = job_count;
  std::unique_ptr<PortTrace> trace;
  if (!trace_path.empty()) {
    trace.reset(new PortTrace(trace_path));
    if (!trace->ok()) {
      std::fprintf(stderr, "cannot write %s\n", trace_path.c_str());
      return 2;
    }
    env.bench.add(trace.get());
  }
  try {
    test->run(env);
  } catch (const std::exception &error) {
    env.bench.fail(std::string("exception: ") + error.what());
  }
  print_cycles(env);
  std::printf("TEST PASSED %s\n", test->name);
  return 0;
}
