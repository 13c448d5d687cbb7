// Top-level test list
#pragma once

#include <cstdlib>

#include "env.h"

namespace iol {

struct TestCase {
  const char* name;
  const char* section;
  bool ci_timing;
  std::function<void(Env&)> body;
};

const std::vector<TestCase>& test_cases();

// Register a test from a file of its own: static TestRegistrar name({...});
std::vector<TestCase>& registered_test_cases();
struct TestRegistrar {
  explicit TestRegistrar(TestCase c) { registered_test_cases().push_back(std::move(c)); }
};
void configure_for_test(const std::string& name, EnvConfig& config);

// Plusargs of a test: a number with its default, or whether a flag was given
inline uint64_t plusarg_number(const Env& env, const char* name, uint64_t fallback) {
  auto it = env.config.plusargs.find(name);
  return it == env.config.plusargs.end() ? fallback : std::strtoull(it->second.c_str(), nullptr, 0);
}
inline bool plusarg_flag(const Env& env, const char* name) { return env.config.plusargs.count(name) != 0; }

// Geometry of a test row (+dies, +blocks, +pages, +logical_frames): rebuild the
// models before the first cycle, and compare the registers once the port is open
void use_geometry(Env& env);
void check_geometry(Env& env);

}  // namespace iol
