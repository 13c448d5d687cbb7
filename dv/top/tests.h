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
void configure_for_test(const std::string& name, EnvConfig& config);

}  // namespace iol
