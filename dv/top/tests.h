// Top-level test list
#pragma once

#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>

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

// Read back every frame in lfns, or with +whole_reads that many whole frames
// spread over them and one random line of each of the others. The reader gives
// read_frame, read_line, rng and idle.
template <class Reader>
void read_back_sampled(Env& env, Reader& reader, const std::set<uint64_t>& lfns, const char* what) {
  size_t whole = size_t(plusarg_number(env, "whole_reads", 0));
  if (!whole || lfns.size() <= 2 * whole) {
    std::printf("cycle %llu: reading back %zu frames (%s)\n", (unsigned long long)env.now(), lfns.size(), what);
    for (uint64_t lfn : lfns) reader.read_frame(lfn);
    reader.idle();
    return;
  }
  size_t every = lfns.size() / whole;
  size_t sampled = (lfns.size() + every - 1) / every;
  std::printf("cycle %llu: reading back %zu whole frames and one line of the other %zu (%s)\n",
              (unsigned long long)env.now(), sampled, lfns.size() - sampled, what);
  size_t index = 0;
  for (uint64_t lfn : lfns) {
    if (index++ % every == 0)
      reader.read_frame(lfn);
    else
      reader.read_line(lfn, int(reader.rng().below(64)));
  }
  reader.idle();
}

// Mark the lines of a frame that a write of beats from first_beat touched
inline void note_written_lines(std::map<uint64_t, uint64_t>& written, uint64_t lfn, int first_beat, int beats) {
  uint64_t& mask = written[lfn];
  for (int line = first_beat / 2; line <= (first_beat + beats - 1) / 2 && line < 64; ++line) mask |= 1ull << line;
}

// Read the written lines of one frame (a mask of 64 lines), one burst for each run
// of written lines, and return the beats read. The reader gives room, id and addr.
template <class Reader>
uint64_t read_written_runs(Env& env, Reader& reader, uint64_t lfn, uint64_t mask) {
  uint64_t beats = 0;
  int line = 0;
  while (line < 64) {
    if (!((mask >> line) & 1)) {
      ++line;
      continue;
    }
    int run = 0;
    while (line + run < 64 && ((mask >> (line + run)) & 1)) ++run;
    reader.room();
    env.host.read(reader.id(), reader.addr(lfn, line), 2 * run);
    beats += uint64_t(2 * run);
    line += run;
  }
  return beats;
}

// Read back every written line of every frame, and return the beats that the
// reference model checked. The reader also gives idle.
template <class Reader>
uint64_t read_back_written_lines(Env& env, Reader& reader, const std::map<uint64_t, uint64_t>& written) {
  uint64_t before = env.ref.checked_beats;
  for (const auto& [lfn, mask] : written) read_written_runs(env, reader, lfn, mask);
  reader.idle();
  return env.ref.checked_beats - before;
}

// Geometry of a test row (+dies, +blocks, +pages, +logical_frames): rebuild the
// models before the first cycle, and compare the registers once the port is open
void use_geometry(Env& env);
void check_geometry(Env& env);

}  // namespace iol
