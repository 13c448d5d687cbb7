// Top-level test list
#pragma once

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

}  // namespace iol
