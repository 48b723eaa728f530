// Top-level harness entry

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "../cover/tb_coverage.h"
#include "tb_report.h"
#include "tb_test.h"
#include "verilated.h"

namespace tb {

std::vector<TestInfo>& test_registry() {
  static std::vector<TestInfo> registry;
  return registry;
}

}  // namespace tb

namespace {

void usage() {
  printf("usage: Vgd_top [--seed N] [--scale X] [--keep-going] [--model-loopback] [--list] TEST[:SCALE]...\n");
}

bool run_test(const tb::TestInfo& test, const tb::TestArgs& base) {
  tb::TestArgs args = base;
  if (args.seed == 0) args.seed = test.seed;
  tb::rep().begin(test.name);
  gd_cover::set_tag(test.name);
  printf("[%s] start, seed %llu, scale %.3g\n", test.name.c_str(),
         static_cast<unsigned long long>(args.seed), args.scale);
  fflush(stdout);
  const auto begin = std::chrono::steady_clock::now();
  uint64_t cycles = 0;
  bool crashed = false;
  try {
    auto env = std::make_unique<tb::Env>(args.seed);
    try {
      test.body(*env, args);
    } catch (const tb::TestFailure&) {
      crashed = true;
    }
    cycles = env->cycle();
    env->summary();
  } catch (const tb::TestFailure&) {
    crashed = true;
  } catch (const std::exception& error) {
    tb::rep().error("exception: %s", error.what());
    crashed = true;
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  const bool pass = !crashed && tb::rep().errors() == 0;
  if (pass) {
    printf("PASS %s (%llu cycles, %.1f s)\n", test.name.c_str(),
           static_cast<unsigned long long>(cycles), seconds);
  } else {
    printf("FAIL %s (%llu errors, %llu cycles, %.1f s): %s\n", test.name.c_str(),
           static_cast<unsigned long long>(tb::rep().errors()),
           static_cast<unsigned long long>(cycles), seconds, tb::rep().first_error().c_str());
  }
  fflush(stdout);
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  tb::TestArgs args;
  std::vector<std::string> names;
  gd_cover::start(argc, argv);
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (!strcmp(arg, "--seed") && i + 1 < argc) {
      args.seed = strtoull(argv[++i], nullptr, 0);
    } else if (!strcmp(arg, "--scale") && i + 1 < argc) {
      args.scale = atof(argv[++i]);
    } else if (!strcmp(arg, "--keep-going")) {
      tb::keep_going_on_assert() = true;
    } else if (!strcmp(arg, "--model-loopback")) {
      tb::model_loopback() = true;
    } else if (!strcmp(arg, "--list")) {
      for (const tb::TestInfo& test : tb::test_registry()) printf("%s\n", test.name.c_str());
      return 0;
    } else if (arg[0] == '+') {
      continue;
    } else if (arg[0] == '-') {
      usage();
      return 2;
    } else {
      names.push_back(arg);
    }
  }
  if (names.empty()) {
    usage();
    return 2;
  }

  // Run the named tests in order
  int failed = 0;
  for (const std::string& entry : names) {
    const size_t colon = entry.find(':');
    const std::string name = entry.substr(0, colon);
    tb::TestArgs test_args = args;
    if (colon != std::string::npos) test_args.scale = atof(entry.c_str() + colon + 1);
    const tb::TestInfo* found = nullptr;
    for (const tb::TestInfo& test : tb::test_registry()) {
      if (test.name == name) found = &test;
    }
    if (!found) {
      printf("FAIL %s: no such test\n", name.c_str());
      ++failed;
      continue;
    }
    if (!run_test(*found, test_args)) ++failed;
  }
  printf("%s: %zu run, %d failed\n", failed ? "FAIL" : "PASS", names.size(), failed);
  return failed ? 1 : 0;
}
