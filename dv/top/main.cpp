// Top-level test runner

#include <cstdlib>

#include "tests.h"

using namespace iol;

namespace {

// Return the value of +name=value, or the fallback
std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  std::string key = "+" + name + "=";
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.compare(0, key.size(), key) == 0) return a.substr(key.size());
    if (a == "+" + name) return "1";
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  // Keep the log complete if the run is killed
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  std::string name = plusarg(argc, argv, "test", "smoke");
  if (plusarg(argc, argv, "list", "") == "1") {
    for (const auto& c : test_cases()) std::printf("%-20s %s%s\n", c.name, c.section, c.ci_timing ? " (CI timings)" : "");
    return 0;
  }
  const TestCase* test = nullptr;
  for (const auto& c : test_cases())
    if (name == c.name) test = &c;
  if (!test) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 2;
  }

  // Build the environment from the options
  EnvConfig config;
  config.seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  config.ci_timing = plusarg(argc, argv, "timing", "fast") == "ci";
  configure_for_test(name, config);
  TimingSet ts = timing_set(config.ci_timing);
  config.nand.t_read = ts.t_read;
  config.nand.t_program = ts.t_program;
  config.nand.t_erase = ts.t_erase;
  config.nand.t_suspend = ts.t_suspend;
  config.nand.min_run = ts.min_run;
  config.dram.latency = std::atoi(plusarg(argc, argv, "dram_latency", "40").c_str());
  config.watchdog = std::strtoull(plusarg(argc, argv, "watchdog", "0").c_str(), nullptr, 0);
  config.progress_every = std::strtoull(plusarg(argc, argv, "progress", "200000").c_str(), nullptr, 0);
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.size() < 2 || arg[0] != '+') continue;
    size_t eq = arg.find('=');
    if (eq == std::string::npos)
      config.plusargs[arg.substr(1)] = "1";
    else
      config.plusargs[arg.substr(1, eq - 1)] = arg.substr(eq + 1);
  }
  std::printf("test %s, seed %llu, %s NAND timings (tR %llu, tPROG %llu, tBERS %llu, tSUS %llu), DRAM latency %d\n",
              name.c_str(), (unsigned long long)config.seed, config.ci_timing ? "CI" : "fast",
              (unsigned long long)ts.t_read, (unsigned long long)ts.t_program, (unsigned long long)ts.t_erase,
              (unsigned long long)ts.t_suspend, config.dram.latency);

  int status = 0;
  std::string reason;
  {
    Env env(config, make_dut(argc, argv, config.seed, config.nand.channels));
    env.warn_reset_outputs = plusarg(argc, argv, "warn_reset_outputs", "") == "1";
    env.open_by_quiet = plusarg(argc, argv, "open_by_quiet", "") == "1";
    try {
      test->body(env);
      env.throw_if_failed();
    } catch (const TestFailure& e) {
      reason = e.what();
      status = 1;
    }
    env.summary();
  }
  if (!status && failures().failed()) {
    reason = failures().first();
    status = 1;
  }
  if (status) {
    std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
