// Top-level test registry
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestArgs {
  uint64_t seed = 0;
  double scale = 1.0;
};

struct TestInfo {
  std::string name;
  uint64_t seed;
  std::function<void(Env&, const TestArgs&)> body;
};

std::vector<TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint64_t seed, std::function<void(Env&, const TestArgs&)> body) {
    test_registry().push_back({name, seed, std::move(body)});
  }
};

#define TB_TEST(ident, name, seed)                                                  \
  static void ident(Env& env, const TestArgs& args);                                \
  static TestRegistrar ident##_registrar(name, seed, ident);                        \
  static void ident(Env& env, const TestArgs& args)

// Scale a frame count, at least one
inline uint64_t scaled(uint64_t frames, const TestArgs& args) {
  const uint64_t value = static_cast<uint64_t>(static_cast<double>(frames) * args.scale + 0.5);
  return value ? value : 1;
}

}  // namespace tb
