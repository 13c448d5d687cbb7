// Top-level tests of power loss and recovery

#include <algorithm>
#include <cmath>

#include "tests.h"

namespace iol {
namespace {

// Host traffic over the frames a test writes
class Traffic {
 public:
  explicit Traffic(Env& e) : env(e) {}

  Env& env;
  std::set<uint64_t> lfns;
  std::vector<uint32_t> ids = {0, 1, 2, 3, 6, 9, 64, 200};
  uint64_t cursor = 0;

  // Lines written in each frame, one bit a line
  std::map<uint64_t, uint64_t> written_lines;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }

  // Keep the request queue short so that requests enter in test order
  void room(size_t limit = 32) {
    env.wait_until([&] { return env.host.pending() < limit; }, 50 * env.config.watchdog, "room in the host queue");
  }
  void idle() { env.wait_host_idle(50 * env.config.watchdog); }

  void note_lines(uint64_t lfn, int first_beat, int beats) {
    lfns.insert(lfn);
    note_written_lines(written_lines, lfn, first_beat, beats);
  }
  void write_line(uint64_t lfn, int line, bool partial = false) {
    room();
    note_lines(lfn, line * 2, 2);
    env.host.write_random(id(), addr(lfn, line), 2, rng(), partial);
  }
  void write_frame(uint64_t lfn) {
    room();
    note_lines(lfn, 0, kBeatsPerFrame);
    env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
  }
  void read_line(uint64_t lfn, int line) {
    room();
    env.host.read(id(), addr(lfn, line), 2);
  }
  void read_frame(uint64_t lfn) {
    room();
    env.host.read(id(), addr(lfn, 0), kBeatsPerFrame);
  }

  // Read back every byte of every frame written so far
  void verify(const char* what) {
    std::printf("cycle %llu: reading back all %zu frames written (%s)\n", (unsigned long long)env.now(), lfns.size(),
                what);
    uint64_t beats = env.ref.checked_beats;
    for (uint64_t lfn : lfns) read_frame(lfn);
    idle();
    std::printf("cycle %llu: %llu beats checked\n", (unsigned long long)env.now(),
                (unsigned long long)(env.ref.checked_beats - beats));
  }

  // Read back every written line, in one burst for each run of written lines
  void verify_written(const char* what) {
    uint64_t lines = 0;
    for (const auto& [lfn, mask] : written_lines) lines += uint64_t(__builtin_popcountll(mask));
    std::printf("cycle %llu: reading back the %llu written lines of %zu frames (%s)\n", (unsigned long long)env.now(),
                (unsigned long long)lines, written_lines.size(), what);
    uint64_t checked = read_back_written_lines(env, *this, written_lines);
    std::printf("cycle %llu: %llu beats checked\n", (unsigned long long)env.now(), (unsigned long long)checked);
    env.check(checked >= 2 * lines, strf("%llu beats checked %s, expected %llu", (unsigned long long)checked, what,
                                         (unsigned long long)(2 * lines)));
  }

  // Read whole frames of a sample and one line of every other frame
  void verify_sample(const char* what, size_t whole) {
    std::vector<uint64_t> all(lfns.begin(), lfns.end());
    std::printf("cycle %llu: reading back %zu whole frames and one line of the other %zu (%s)\n",
                (unsigned long long)env.now(), std::min(whole, all.size()),
                all.size() - std::min(whole, all.size()), what);
    for (size_t i = 0; i < all.size(); ++i) {
      if (i % std::max<size_t>(1, all.size() / std::max<size_t>(1, whole)) == 0)
        read_frame(all[i]);
      else
        read_line(all[i], int(rng().below(64)));
    }
    idle();
  }

  // Write one line of many other frames so that the cache drops older ones
  void displace(uint64_t base, int count) {
    std::printf("cycle %llu: displacing the cache with %d frames from LFN %llu\n", (unsigned long long)env.now(), count,
                (unsigned long long)base);
    for (int i = 0; i < count; ++i) write_line(base + uint64_t(i), int(rng().below(64)));
    idle();
  }

  // One request of a mix of sequential runs and random accesses
  void mixed_op(uint64_t base, uint64_t span, double write_share) {
    uint64_t kind = rng().below(100);
    if (kind < 25) {
      // Continue a sequential run of whole frames
      uint64_t lfn = base + cursor;
      cursor = (cursor + 1) % span;
      if (rng().chance(write_share))
        write_frame(lfn);
      else
        read_frame(lfn);
      return;
    }
    uint64_t lfn = base + rng().below(span);
    int line = int(rng().below(64));
    if (rng().chance(write_share)) {
      room();
      int beats = int(rng().range(1, 8));
      if (line * 2 + beats > kBeatsPerFrame * 2) beats = 2;
      note_lines(lfn, line * 2, beats);
      env.host.write_random(id(), addr(lfn, line), beats, rng(), kind < 45);
    } else {
      room();
      env.host.read(id(), addr(lfn, line), int(rng().range(1, 8)));
    }
  }
};

// Reset with a read waiting at the port from the first cycle
void bring_up(Env& env) {
  bool geometry = plusarg_flag(env, "dies");
  if (geometry && env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset, with an AR waiting from the first cycle\n", (unsigned long long)env.now());
  env.reset([&] { env.host.read(0, 0, 2); });
  env.wait_port_open();
  env.apply_timing_registers();
  if (geometry) check_geometry(env);
}

// Reset with one read and one write waiting at the port from the first cycle
void restart(Env& env, Traffic& t) {
  std::printf("cycle %llu: reset, with an AR and an AW waiting from the first cycle\n", (unsigned long long)env.now());
  env.reset([&] {
    if (t.lfns.empty()) return;
    std::vector<uint64_t> all(t.lfns.begin(), t.lfns.end());
    env.host.read(t.id(), Traffic::addr(all[t.rng().below(all.size())], int(t.rng().below(64))), 2);
    uint64_t lfn = all[t.rng().below(all.size())];
    int line = int(t.rng().below(64));
    t.note_lines(lfn, line * 2, 2);
    env.host.write_random(t.id(), Traffic::addr(lfn, line), 2, t.rng(), false);
  });
  env.wait_port_open();
  env.apply_timing_registers();
}

// Checks that let a test go on to recovery, reported when it ends
std::vector<std::string> deferred;

void finish(Env& env) {
  for (const auto& d : deferred) std::printf("deferred check: %s\n", d.c_str());
  std::string first = deferred.empty() ? "" : deferred[0];
  size_t count = deferred.size();
  deferred.clear();
  env.check(count == 0, strf("%zu deferred checks failed, first: %s", count, first.c_str()));
}

// Raise power_fail and check the drain against its bound. Right after a reset the
// budgets are at their reset values, so the caller passes D 4,096 then. A test
// that changed the NAND model's tPROG passes it, because the bound scales with it.
uint64_t drain(Env& env, const char* what, uint64_t reset_frames = 0, uint64_t t_program = 0) {
  uint64_t bound = env.drain_bound();
  if (!t_program) t_program = timing_set(env.config.ci_timing).t_program;
  if (reset_frames || t_program != timing_set(env.config.ci_timing).t_program) {
    uint64_t frames = reset_frames ? reset_frames : env.drain_frames() ? env.drain_frames() : 4096;
    bound = ((frames + 127) / 128 + 2) * t_program + 5000;
  }
  std::printf("cycle %llu: power_fail (%s), %d reads and %d writes outstanding\n", (unsigned long long)env.now(), what,
              env.host.outstanding_reads(), env.host.outstanding_writes());
  env.raise_power_fail();

  // Wait longer with +drain_wait, to tell a slow drain from one that never ends
  uint64_t took = env.wait_drain(plusarg_number(env, "drain_wait", bound + bound / 2 + 20000));
  uint64_t frames = reset_frames ? reset_frames : env.drain_frames() ? env.drain_frames() : 4096;
  std::printf("drain took %llu cycles, bound %llu for D %llu\n", (unsigned long long)took, (unsigned long long)bound,
              (unsigned long long)frames);
  if (took > bound) {
    deferred.push_back(strf("drain took %llu cycles, bound %llu", (unsigned long long)took, (unsigned long long)bound));
    std::printf("ERROR: drain took %llu cycles, bound %llu (reported when the test ends, after recovery)\n",
                (unsigned long long)took, (unsigned long long)bound);
  }
  env.run(20);
  return took;
}

void power_cut(Env& env, Traffic& t, const char* what) {
  drain(env, what);
  restart(env, t);
}

void report_recovery(Env& env) {
  std::printf("recovery: %llu recoveries, last %llu cycles, worst %llu cycles from reset release to host port open\n",
              (unsigned long long)env.recoveries, (unsigned long long)env.last_recovery,
              (unsigned long long)env.worst_recovery);
}

// Run mixed traffic until a chosen cycle, keeping requests in flight
void traffic_until(Traffic& t, uint64_t cycle, uint64_t base, uint64_t span, double write_share) {
  while (t.env.now() < cycle) t.mixed_op(base, span, write_share);
}

// Power cuts at random cycles ------------------------------------------------

void test_power_cut_random(Env& env) {
  Traffic t(env);
  int rounds = std::atoi(env.config.plusargs.count("rounds") ? env.config.plusargs["rounds"].c_str() : "4");
  bring_up(env);
  env.set_drain_budget(1024);
  for (int round = 0; round < rounds; ++round) {
    uint64_t cut = env.now() + env.rng.range(2000, 60000);
    std::printf("round %d: traffic until cycle %llu\n", round, (unsigned long long)cut);
    traffic_until(t, cut, 0, 1200, 0.6);
    if (round == 1) {
      // Flush in mid-traffic once, then go on
      env.flush(50 * env.config.watchdog);
      traffic_until(t, env.now() + env.rng.range(500, 5000), 0, 1200, 0.6);
    }
    power_cut(env, t, "random cycle in mid-traffic");
    t.verify("after recovery");
  }
  report_recovery(env);
  finish(env);
}

void test_power_fail_in_recovery(Env& env) {
  Traffic t(env);
  int rounds = int(plusarg_number(env, "rounds", 4));
  bring_up(env);
  env.set_drain_budget(1024);

  // Measure one ordinary recovery first
  traffic_until(t, env.now() + 20000, 0, 1000, 0.7);
  power_cut(env, t, "before the measured recovery");
  t.verify("after the first recovery");
  uint64_t recovery = std::max<uint64_t>(env.last_recovery, 8);

  for (int round = 0; round < rounds; ++round) {
    traffic_until(t, env.now() + env.rng.range(5000, 30000), 0, 1000, 0.7);
    drain(env, "ahead of a recovery that is cut");
    uint64_t when = env.rng.range(1, recovery - 1);
    env.reset();
    env.run(when);
    if (round % 2 == 0) {
      std::printf("cycle %llu: power_fail %llu cycles into recovery (an ordinary recovery took %llu)\n",
                  (unsigned long long)env.now(), (unsigned long long)when, (unsigned long long)recovery);
      drain(env, "during recovery", 4096);
    } else {
      std::printf("cycle %llu: reset %llu cycles into recovery\n", (unsigned long long)env.now(),
                  (unsigned long long)when);
    }
    restart(env, t);
    t.verify("after the cut recovery");
  }
  report_recovery(env);
  finish(env);
}

// Power failure while the image reload writes the cache and the DRAM port stalls its requests
void test_power_fail_in_reload(Env& env) {
  Traffic t(env);
  int rounds = int(plusarg_number(env, "rounds", 3));
  double stall = double(plusarg_number(env, "dram_stall_pct", 60)) / 100.0;
  bring_up(env);
  env.set_drain_budget(1024);

  // Time the reload by its writes to the cache and the poison map before the port opens
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t writes = 0;
  env.dram.snoopers.push_back([&](const DramWrite& w) {
    bool cache = w.addr >= kDramCacheBase && w.addr < kDramStagingBase;
    bool poison = w.addr >= kDramPoisonBase && w.addr < kDramPoisonBase + (1ull << 20);
    if (env.port_open || !(cache || poison)) return;
    uint64_t at = w.cycle - env.release_cycle;
    if (!writes) first = at;
    last = at;
    ++writes;
  });

  // Stall the DRAM channels during recovery only, so that traffic and drains keep their pace
  auto stalls = [&](double p) {
    env.dram.config().ar_stall = p;
    env.dram.config().aw_stall = p;
    env.dram.config().w_stall = p;
  };
  auto recover = [&](const char* what) {
    writes = 0;
    stalls(stall);
    restart(env, t);
    stalls(0.0);
    std::printf("cycle %llu: reload wrote %llu beats from cycle %llu to %llu of the recovery (%s)\n",
                (unsigned long long)env.now(), (unsigned long long)writes, (unsigned long long)first,
                (unsigned long long)last, what);
  };

  // Measure one reload under stalls first
  traffic_until(t, env.now() + 20000, 0, 1000, 0.7);
  drain(env, "ahead of the measured reload");
  recover("measured");
  env.check(writes > 0, "the measured recovery reloaded no image, so the reload window is not reached");
  t.verify("after the measured reload");

  for (int round = 0; round < rounds && writes > 0; ++round) {
    traffic_until(t, env.now() + env.rng.range(5000, 20000), 0, 1000, 0.7);
    drain(env, "ahead of a reload that is cut");

    // Cut at a spread of points inside the last measured window
    uint64_t span = last - first;
    uint64_t cut = first + span * uint64_t(2 * round + 1) / uint64_t(2 * rounds) + env.rng.below(16);
    writes = 0;
    stalls(stall);
    env.reset();
    env.run(cut);
    uint64_t before = writes;
    std::printf("cycle %llu: power_fail %llu cycles into recovery, %llu reload beats written so far\n",
                (unsigned long long)env.now(), (unsigned long long)cut, (unsigned long long)before);
    env.check(before > 0, strf("round %d: no reload write before the cut at cycle %llu of recovery, so the "
                               "cut missed the reload", round, (unsigned long long)cut));
    drain(env, "during the image reload", 4096);
    stalls(0.0);
    recover("after the cut reload");
    t.verify("after the cut reload");
  }
  env.dram.snoopers.pop_back();
  report_recovery(env);
  finish(env);
}

void test_power_fail_after_reset(Env& env) {
  Traffic t(env);
  bring_up(env);
  env.set_drain_budget(1024);
  const uint64_t delays[] = {0, 1, 2, 3, 4, 6, 10, 40};
  int round = 0;
  for (uint64_t delay : delays) {
    traffic_until(t, env.now() + env.rng.range(3000, 12000), 0, 600, 0.7);
    if (round++ % 2 == 0) {
      // Make the state durable by a flush, then reset without a drain
      t.idle();
      env.flush(50 * env.config.watchdog);
      std::printf("cycle %llu: plain reset after a flush\n", (unsigned long long)env.now());
    } else {
      drain(env, "ahead of the reset");
    }
    env.reset();
    env.run(delay);
    std::printf("cycle %llu: power_fail %llu cycles after reset release\n", (unsigned long long)env.now(),
                (unsigned long long)delay);
    drain(env, "in the first cycles after reset", 4096);
    restart(env, t);
    t.verify("after power failure at reset");
  }
  report_recovery(env);
  finish(env);
}

// Drain bound ----------------------------------------------------------------

enum class Mix { kFull, kSparse, kUneven };

void drain_case(Env& env, uint64_t budget, Mix mix) {
  Traffic t(env);
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t lines = Env::line_budget_max(budget, ts.t_program);
  bring_up(env);
  env.set_drain_budget(budget);

  // Keep background cleaning off, so that the dirty state reaches the budgets
  env.apb_write(kRegFrameHigh, uint32_t(budget));
  env.apb_write(kRegLineHigh, uint32_t(lines));
  const char* names[] = {"full", "sparse", "uneven"};
  std::printf("drain test: D %llu frames, line budget %llu (largest for this D), %s frames\n",
              (unsigned long long)budget, (unsigned long long)lines, names[int(mix)]);

  // Plan frames and lines without passing either budget
  uint64_t full = 0;
  uint64_t lines_per_sparse = 1;
  if (mix == Mix::kFull) {
    full = std::min(budget, (lines - budget) / 63);
  } else if (mix == Mix::kSparse) {
    lines_per_sparse = std::min<uint64_t>(3, lines / budget);
  } else {
    full = std::min((lines - budget) / 63, budget - budget / 4);
  }
  uint64_t sparse = budget - full;
  uint64_t planned = full * 64 + sparse * lines_per_sparse;
  std::printf("plan: %llu full frames, %llu frames of %llu lines, %llu dirty lines\n", (unsigned long long)full,
              (unsigned long long)sparse, (unsigned long long)lines_per_sparse, (unsigned long long)planned);

  // Uneven puts the sparse frames first, so that they lead the sweep
  auto write_sparse = [&]() {
    for (uint64_t i = 0; i < sparse; ++i) {
      uint64_t lfn = 20000 + full + i;
      for (uint64_t k = 0; k < lines_per_sparse; ++k) t.write_line(lfn, int((i * 7 + k * 23) % 64));
    }
  };
  if (mix == Mix::kUneven) write_sparse();
  for (uint64_t i = 0; i < full; ++i) t.write_frame(20000 + i);
  if (mix != Mix::kUneven) write_sparse();
  t.idle();

  uint32_t frames = env.apb_read(kRegDirtyFrames);
  uint32_t dirty = env.apb_read(kRegDirtyLines);
  std::printf("dirty frames %u of %llu, dirty lines %u of %llu before power failure\n", frames,
              (unsigned long long)budget, dirty, (unsigned long long)planned);
  env.check(frames * 4 >= budget * 3 && dirty * 4 >= planned * 3,
            strf("the dirty state did not reach the budgets (%u frames, %u lines), so the drain bound is not tested",
                 frames, dirty));
  uint64_t took = drain(env, "drain bound");
  std::printf("drain bound result: D %llu, %s, %llu cycles against %llu (%.1f %%)\n", (unsigned long long)budget,
              names[int(mix)], (unsigned long long)took, (unsigned long long)env.drain_bound(),
              100.0 * double(took) / double(env.drain_bound()));
  restart(env, t);
  uint64_t whole = plusarg_number(env, "whole_reads", 512);
  if (t.lfns.size() <= 2 * whole)
    t.verify("after drain");
  else
    t.verify_sample("after drain", whole);
  report_recovery(env);
  finish(env);
}

// Read back every frame written, or with +whole_reads a sample of whole frames and one line of the others
void read_back(Traffic& t, const char* what) {
  if (plusarg_flag(t.env, "whole_reads"))
    t.verify_sample(what, plusarg_number(t.env, "whole_reads", 0));
  else
    t.verify(what);
}

// Design-review cases --------------------------------------------------------

// GC runs from the start on a small logical range. A die below GC_LOW holds
// host page pairs for GC_LOW - free(d) GC page pairs, so the rows of small
// dies set lower watermarks (+gc_low, +gc_high) to keep cleaning moving.
void gc_config(Env& env) {
  env.apb_write(kRegGcReserve, 4);
  env.apb_write(kRegGcLow, uint32_t(plusarg_number(env, "gc_low", 29)));
  env.apb_write(kRegGcHigh, uint32_t(plusarg_number(env, "gc_high", 30)));
  env.apb_write(kRegFrameHigh, 128);
}

void test_dr13_journal_gate(Env& env) {
  Traffic t(env);
  uint64_t frames = plusarg_number(env, "frames", 1500);
  bring_up(env);
  env.set_drain_budget(512);
  gc_config(env);

  // Make a set of frames durable, then overwrite around them until GC reclaims blocks
  for (uint64_t lfn = 0; lfn < frames; ++lfn) t.write_frame(lfn);
  t.idle();
  env.flush(50 * env.config.watchdog);
  for (int round = 0; round < 3; ++round) {
    if (round) env.flush(50 * env.config.watchdog);
    uint64_t reclaimed = env.nand.reclaim_erases;
    uint64_t start = env.now();
    std::printf("round %d: overwriting until GC erases a reclaimed block\n", round);
    while (env.nand.reclaim_erases == reclaimed) {
      if (env.now() - start > 40 * env.config.watchdog)
        throw TestFailure("no block was reclaimed and erased under GC load, so the journal gate is not reached");
      t.mixed_op(0, frames, 0.9);
    }

    // Reset without power failure right behind the erase
    uint64_t delay = env.rng.range(0, 300);
    env.run(delay);
    std::printf("cycle %llu: reset %llu cycles after a reclaimed block was erased\n", (unsigned long long)env.now(),
                (unsigned long long)delay);
    restart(env, t);
    gc_config(env);
    read_back(t, "after reset behind a GC erase");
  }
  std::printf("reclaimed erases %llu, NAND operations cut by reset %llu\n", (unsigned long long)env.nand.reclaim_erases,
              (unsigned long long)env.nand.interrupted);
}

void test_dr15_image_vs_merge(Env& env) {
  Traffic t(env);
  uint64_t frames = plusarg_number(env, "frames", 2000);
  bring_up(env);
  env.set_drain_budget(512);
  gc_config(env);

  // Give frames F a NAND home among filler frames that will be overwritten
  std::vector<uint64_t> merged;
  for (uint64_t i = 0; i < frames; ++i) {
    t.write_frame(i);
    if (i % 8 == 0) merged.push_back(i);
  }
  t.idle();
  env.flush(50 * env.config.watchdog);

  // Leave a drain image of F with one dirty line
  for (uint64_t lfn : merged) t.write_line(lfn, 3);
  t.idle();
  power_cut(env, t, "image I1 holds F");
  gc_config(env);

  // Dirty F again and overwrite the fillers so that GC merges F
  uint32_t gc_before = env.apb_read(kRegGcFrames);
  for (uint64_t lfn : merged) t.write_line(lfn, 40);
  t.idle();
  uint64_t start = env.now();
  while (env.now() - start < 40 * env.config.watchdog) {
    for (int i = 0; i < 200; ++i) {
      uint64_t lfn = env.rng.below(frames);
      if (lfn % 8 == 0) ++lfn;
      t.write_line(lfn, int(env.rng.below(64)));
    }
    t.idle();
    uint32_t gc_now = env.apb_read(kRegGcFrames);
    if (gc_now - gc_before >= merged.size() * 2) break;
  }
  uint32_t gc_after = env.apb_read(kRegGcFrames);
  std::printf("GC relocated %u frames while F was partly dirty\n", gc_after - gc_before);
  env.check(gc_after > gc_before, "GC relocated nothing, so no merge of F was reached");

  // Flush, then reset without a drain: F must read its flushed value
  env.flush(50 * env.config.watchdog);
  std::printf("cycle %llu: plain reset after the flush\n", (unsigned long long)env.now());
  restart(env, t);
  read_back(t, "F after merge, flush and reset");
  finish(env);
}

// Corner cases of the requirements -------------------------------------------

void test_power_suspended_relocation(Env& env) {
  Traffic t(env);
  uint64_t frames = plusarg_number(env, "frames", 1500);
  bring_up(env);
  env.set_drain_budget(512);
  gc_config(env);
  for (uint64_t lfn = 0; lfn < frames; ++lfn) t.write_frame(lfn);
  t.idle();
  env.flush(50 * env.config.watchdog);
  uint64_t displaced = std::min<uint64_t>(60000, env.config.logical_frames - 1024);
  t.displace(displaced, 1024);
  env.flush(50 * env.config.watchdog);

  // Reads of cold frames suspend programs while GC relocates. Half the reads
  // sweep the displaced frames in order, which the cache cannot hold beside
  // the written ones, so reads keep going to NAND once the written frames are
  // cached again.
  uint64_t start = env.now();
  uint64_t sweep = 0;
  bool hit = false;
  while (env.now() - start < 40 * env.config.watchdog) {
    if (env.rng.chance(0.2))
      t.read_line(env.rng.below(frames), int(env.rng.below(64)));
    else if (env.rng.chance(0.25))
      t.read_line(displaced + (sweep++ % 1024), int(env.rng.below(64)));
    else
      t.write_line(env.rng.below(frames), int(env.rng.below(64)));
    if (env.nand.suspended_programs() > 0 && env.nand.background_reads() > 0 && env.nand.reclaim_erases > 0) {
      hit = true;
      break;
    }
  }
  if (!hit)
    throw TestFailure("no cycle had a suspended program and a background read during GC, so the case was not reached");
  std::printf("cycle %llu: %d programs suspended, %d background reads in flight, %llu blocks reclaimed\n",
              (unsigned long long)env.now(), env.nand.suspended_programs(), env.nand.background_reads(),
              (unsigned long long)env.nand.reclaim_erases);
  power_cut(env, t, "suspended program with a relocation in flight");
  if (plusarg_flag(env, "whole_reads"))
    t.verify_sample("after power failure during a suspended program", plusarg_number(env, "whole_reads", 0));
  else
    t.verify("after power failure during a suspended program");
  finish(env);
}

void test_power_reserve_budget(Env& env) {
  Traffic t(env);
  bring_up(env);
  env.set_drain_budget(256);

  // Stop GC and raise the reserve, so that the new frames the test can write
  // fill every block above it. Each LFN is written once, so no block loses
  // valid data and none is freed without GC. A block that never held data is
  // erased whenever its die falls below GC_HIGH, so the pool reaches the
  // reserve only once every block above it has been opened.
  const NandConfig& nand = env.config.nand;
  uint32_t dies = uint32_t(nand.dies);
  uint64_t block_frames = uint64_t(nand.pages) * kFramesPerPair;
  uint64_t fitting = env.config.logical_frames / 2 / (block_frames * dies);
  uint64_t fill_blocks = plusarg_number(env, "fill_blocks", std::max<uint64_t>(1, std::min<uint64_t>(fitting, 4)));
  uint32_t reserve = uint32_t(plusarg_number(env, "reserve", uint64_t(nand.blocks) - 1 - fill_blocks));
  uint64_t planned = (uint64_t(nand.blocks) - 1 - reserve) * block_frames * dies;

  // Erase every block first, so that no block that never held data is left
  // to refill the pool once it falls to the reserve
  env.apb_write(kRegGcHigh, uint32_t(nand.blocks));
  uint32_t erasable = uint32_t(nand.blocks - 1) * dies;
  env.wait_until([&] { return env.now() % 256 == 0 && env.apb_read(kRegFreeBlocks) >= erasable; },
                 20 * env.config.watchdog, "every block erased");
  uint32_t free_blocks = env.apb_read(kRegFreeBlocks);
  std::printf("free blocks %u over %u dies; GC off, GC_RESERVE %u, GC_LOW %u, GC_HIGH %u; about %llu new frames fill "
              "the blocks above the reserve\n",
              free_blocks, dies, reserve, reserve, reserve + 1, (unsigned long long)planned);
  env.check(planned + 256 < env.config.logical_frames,
            strf("the blocks above GC_RESERVE %u hold %llu frames, more than the logical frames", reserve,
                 (unsigned long long)planned));
  env.apb_write(kRegCtrl, 0);
  env.apb_write(kRegGcReserve, reserve);
  env.apb_write(kRegGcLow, reserve);
  env.apb_write(kRegGcHigh, reserve + 1);

  // Write one line of each new frame until the dirty budget stays full at the reserve
  std::map<uint64_t, int> written;
  uint64_t next_lfn = 0;
  uint64_t stalled_since = env.now();
  uint64_t writes_seen = 0;
  uint64_t next_poll = env.now();
  uint64_t next_report = env.now() + 100000;
  while (true) {
    if (env.host.pending() < 32) {
      if (next_lfn >= env.config.logical_frames)
        throw TestFailure(strf("every logical frame was written once and the free pool never reached the reserve "
                               "with the dirty budget full (%u free blocks)",
                               env.apb_read(kRegFreeBlocks)));
      uint64_t lfn = next_lfn++;
      int line = int(env.rng.below(64));
      written[lfn] = line;
      t.lfns.insert(lfn);
      env.host.write_random(t.id(), Traffic::addr(lfn, line), 2, env.rng, env.rng.chance(0.2));
    } else {
      env.step();
    }
    if (env.host.writes_done != writes_seen) {
      writes_seen = env.host.writes_done;
      stalled_since = env.now();
    }
    if (env.now() < next_poll) continue;
    next_poll = env.now() + 1000;
    uint32_t dirty = env.apb_read(kRegDirtyFrames);
    uint32_t free_now = env.apb_read(kRegFreeBlocks);
    if (env.now() >= next_report) {
      next_report = env.now() + 100000;
      std::printf("cycle %llu: %llu frames written, %u dirty frames, %u free blocks, NAND %llu programs\n",
                  (unsigned long long)env.now(), (unsigned long long)next_lfn, dirty, free_now,
                  (unsigned long long)env.nand.programs);
    }
    if (dirty * 10 >= 256 * 9 && free_now <= reserve * dies && env.now() - stalled_since > 5000) {
      std::printf("cycle %llu: %u dirty frames of D 256, %u free blocks (GC_RESERVE %u on %u dies), writes waiting "
                  "for %llu cycles after %llu frames\n",
                  (unsigned long long)env.now(), dirty, free_now, reserve, dies,
                  (unsigned long long)(env.now() - stalled_since), (unsigned long long)next_lfn);
      break;
    }
    if (env.now() - stalled_since > env.config.watchdog / 2)
      throw TestFailure(strf("writes stalled with %u dirty frames and %u free blocks, not the case under test", dirty,
                             free_now));
  }
  power_cut(env, t, "free pool at the reserve and dirty budget full");

  // Read the written line of every frame, and a sample of whole frames
  std::printf("cycle %llu: reading back the written line of %zu frames, every 16th frame whole\n",
              (unsigned long long)env.now(), written.size());
  uint64_t beats = env.ref.checked_beats;
  for (const auto& [lfn, line] : written) {
    if (lfn % 16 == 0)
      t.read_frame(lfn);
    else
      t.read_line(lfn, line);
  }
  t.idle();
  std::printf("cycle %llu: %llu beats checked\n", (unsigned long long)env.now(),
              (unsigned long long)(env.ref.checked_beats - beats));
  finish(env);
}

// Acceptance: memory semantics through power loss ----------------------------

void test_accept_power(Env& env) {
  Traffic t(env);
  bool full = env.config.plusargs.count("full") != 0;
  bring_up(env);
  uint64_t capacity = env.config.logical_frames;
  uint64_t percent = plusarg_number(env, "fill_percent", 0);
  bool line_fill = plusarg_flag(env, "line_fill");
  uint64_t span = full || percent ? capacity : plusarg_number(env, "span", 1024);
  uint64_t fill = percent ? capacity * percent / 100 : span * 9 / 10;
  int cuts = int(plusarg_number(env, "cuts", full ? 4 : 2));
  std::printf("acceptance run (%s): %llu of %llu frames filled (%s), %d power cuts\n", full ? "full" : "short",
              (unsigned long long)fill, (unsigned long long)capacity, line_fill ? "one line each" : "whole frames",
              cuts);
  if (!full && !percent)
    std::printf("note: the short run fills 90 %% of a %llu-frame range, not of the logical capacity\n",
                (unsigned long long)span);
  env.set_drain_budget(plusarg_number(env, "budget", 1024));

  // Collection thresholds for a small spare area, written again after every recovery
  auto collection = [&] {
    if (plusarg_flag(env, "gc_low")) {
      env.apb_write(kRegGcReserve, uint32_t(plusarg_number(env, "gc_reserve", 1)));
      env.apb_write(kRegGcLow, uint32_t(plusarg_number(env, "gc_low", 3)));
      env.apb_write(kRegGcHigh, uint32_t(plusarg_number(env, "gc_high", 5)));
    }
  };
  collection();

  // Fill sequentially and check every byte
  for (uint64_t lfn = 0; lfn < fill; ++lfn) {
    if (line_fill)
      t.write_line(lfn, int(lfn % 64));
    else
      t.write_frame(lfn);
    if (lfn % 8192 == 8191)
      std::printf("cycle %llu: filled %llu frames\n", (unsigned long long)env.now(), (unsigned long long)(lfn + 1));
  }
  t.idle();
  auto check_all = [&](const char* what) {
    if (line_fill)
      t.verify_written(what);
    else
      t.verify(what);
  };
  if (!percent) check_all("after the fill, before the first power cut");

  // Mix random and sequential traffic, cut power at a random cycle, and check every byte again.
  // A run with a fill percentage checks every byte right before each cut instead of after
  // the fill, then writes for a random number of cycles so that the cut still finds dirty frames.
  for (int cut = 0; cut < cuts; ++cut) {
    traffic_until(t, env.now() + env.rng.range(20000, full ? 400000 : 60000), 0, fill, 0.6);
    if (percent) {
      t.idle();
      check_all("before the power cut");
      traffic_until(t, env.now() + env.rng.range(1000, 20000), 0, fill, 0.6);
    }
    uint32_t dirty = env.apb_read(kRegDirtyFrames);
    std::printf("cycle %llu: power cut %d with %u dirty frames, GC_FRAMES %u, FREE_BLOCKS %u\n",
                (unsigned long long)env.now(), cut, dirty, env.apb_read(kRegGcFrames), env.apb_read(kRegFreeBlocks));
    power_cut(env, t, "acceptance");
    collection();
    check_all("after recovery");
  }
  report_recovery(env);
  finish(env);
}

// Programs at the NAND ports -------------------------------------------------

// Program commands, their data and their completions, per die. A program is
// outstanding from its command handshake to its completion, so the front of a
// die's list is in the array and the rest wait behind it.
class ProgramWatch {
 public:
  struct Program {
    int die = 0;
    int block = 0;
    int page = 0;
    int tag = 0;
    uint64_t accepted = 0;
    int packets = 0;
    uint8_t type = kPageEmpty;
    std::vector<uint32_t> lfns;
  };

  explicit ProgramWatch(Env& env)
      : env_(env),
        dies_(size_t(env.config.nand.dies)),
        background_read_(size_t(env.config.nand.dies), 0),
        channels_(env.pins.nand.size()),
        slot_(env.monitors.size()) {
    env.monitors.push_back([this](uint64_t now) { sample(now); });
  }
  ~ProgramWatch() { env_.monitors[slot_] = [](uint64_t) {}; }

  // Called on the first beat of every program packet, with the fields of its spare beat 0
  std::function<void(Program&, uint32_t lfn, uint8_t type, uint64_t now)> on_packet;

  const std::deque<Program>& outstanding(int die) const { return dies_[size_t(die)]; }
  bool outstanding(int die, int tag) const {
    for (const auto& p : dies_[size_t(die)])
      if (p.tag == tag) return true;
    return false;
  }
  int busy_dies() const {
    int n = 0;
    for (const auto& d : dies_) n += d.empty() ? 0 : 1;
    return n;
  }
  int queued_dies() const {
    int n = 0;
    for (const auto& d : dies_) n += d.size() > 1 ? 1 : 0;
    return n;
  }

  // Dies that accepted a read without the host-class bit since the given cycle
  int background_read_dies(uint64_t since) const {
    int n = 0;
    for (uint64_t cycle : background_read_) n += cycle && cycle >= since ? 1 : 0;
    return n;
  }
  uint64_t background_reads = 0;
  uint64_t last_background_read = 0;

  uint64_t completed = 0;
  uint64_t failed = 0;
  size_t most_outstanding = 0;
  std::set<std::pair<int, int>> failed_blocks;
  std::vector<std::string> programs_of_failed_blocks;

 private:
  struct Channel {
    std::deque<std::pair<int, int>> data_order;
    int beat = 0;
  };

  Program* find(int die, int tag) {
    for (auto& p : dies_[size_t(die)])
      if (p.tag == tag && p.packets < kFramesPerPair) return &p;
    return nullptr;
  }

  void sample(uint64_t now) {
    // Reset abandons every transfer in flight
    if (!env_.pins.misc.rst_n) {
      for (auto& d : dies_) d.clear();
      for (auto& c : channels_) c = Channel();
      return;
    }
    for (size_t c = 0; c < channels_.size(); ++c) {
      const NandBus& bus = env_.pins.nand[c];
      Channel& channel = channels_[c];

      // Take the command
      if (bus.cmd_valid && bus.cmd_ready && (bus.cmd_data & 0xf) == uint64_t(kNandProgram)) {
        Program p;
        p.die = int((bus.cmd_data >> 4) & 0xf);
        p.block = int((bus.cmd_data >> 8) & 0x7ff);
        p.page = int((bus.cmd_data >> 19) & 0x7ff);
        p.tag = int((bus.cmd_data >> 48) & 0xff);
        p.accepted = now;
        if (failed_blocks.count({p.die, p.block}))
          programs_of_failed_blocks.push_back(strf("cycle %llu: program of d%d/b%d/p%d after a program of the block "
                                                   "failed",
                                                   (unsigned long long)now, p.die, p.block, p.page));
        if (size_t(p.die) < dies_.size()) {
          dies_[size_t(p.die)].push_back(p);
          channel.data_order.push_back({p.die, p.tag});
          most_outstanding = std::max(most_outstanding, dies_[size_t(p.die)].size());
        }
      }

      // Note reads made for no host request
      if (bus.cmd_valid && bus.cmd_ready && (bus.cmd_data & 0xf) == uint64_t(kNandRead) &&
          !((bus.cmd_data >> 43) & 1)) {
        size_t die = size_t((bus.cmd_data >> 4) & 0xf);
        if (die < background_read_.size()) background_read_[die] = now;
        ++background_reads;
        last_background_read = now;
      }

      // Follow the data, which comes in command order on each channel
      if (bus.wr_tvalid && bus.wr_tready && !channel.data_order.empty()) {
        auto [die, tag] = channel.data_order.front();
        Program* p = find(die, tag);
        if (p) {
          if (channel.beat == 0) {
            uint32_t lfn = uint32_t(bus.wr_tdata.field(0, 32));
            uint8_t type = uint8_t(bus.wr_tdata.field(96, 8));
            p->lfns.push_back(lfn);
            if (type != kPageEmpty) p->type = type;
            if (on_packet) on_packet(*p, lfn, type, now);
          }
          if (bus.wr_tlast) {
            channel.beat = 0;
            if (++p->packets == kFramesPerPair) channel.data_order.pop_front();
          } else {
            ++channel.beat;
          }
        }
      }

      // Retire the program at its completion
      if (bus.cpl_valid && bus.cpl_ready && ((bus.cpl_data >> 8) & 0xf) == uint32_t(kNandProgram)) {
        int die = int((bus.cpl_data >> 12) & 0xf);
        int tag = int(bus.cpl_data & 0xff);
        if (size_t(die) >= dies_.size()) continue;
        auto& list = dies_[size_t(die)];
        for (auto it = list.begin(); it != list.end(); ++it) {
          if (it->tag != tag) continue;
          if ((bus.cpl_data >> 17) & 1) {
            ++failed;
            failed_blocks.insert({die, it->block});
          }
          ++completed;
          list.erase(it);
          break;
        }
      }
    }
  }

  Env& env_;
  std::vector<std::deque<Program>> dies_;
  std::vector<uint64_t> background_read_;
  std::vector<Channel> channels_;
  size_t slot_;
};

// Design-review cases of the revised plan ------------------------------------

// A host write redirties a frame whose page pair is already programming, and
// the power fails before that program ends. Every other round also fails the
// first data page pair that each die starts during the drain, and the pairs
// queued behind a program at power_fail, so that kept pairs are lost.
void test_dr21_redirty_cleaning(Env& env) {
  Traffic t(env);
  bring_up(env);
  env.set_drain_budget(256);
  uint64_t lines = Env::line_budget_max(256, timing_set(env.config.ci_timing).t_program);
  int rounds = int(plusarg_number(env, "rounds", 4));
  int wanted = int(plusarg_number(env, "redirty", 3));
  uint64_t frames = std::min<uint64_t>(192, lines / 10);
  ProgramWatch watch(env);
  int reached = 0;

  for (int round = 0; round < rounds; ++round) {
    uint64_t base = uint64_t(round) * 512 + 64;
    std::vector<uint64_t> set;
    std::set<uint64_t> members;

    // Dirty eight lines of each frame with cleaning held off
    env.apb_write(kRegFrameHigh, 256);
    env.apb_write(kRegLineHigh, uint32_t(lines));
    for (uint64_t i = 0; i < frames; ++i) {
      set.push_back(base + i);
      members.insert(base + i);
      for (int k = 0; k < 8; ++k) t.write_line(base + i, int((uint64_t(k) * 8 + i) % 64));
    }
    t.idle();
    std::printf("round %d: %llu frames of eight dirty lines from LFN %llu, DIRTY_FRAMES %u\n", round,
                (unsigned long long)frames, (unsigned long long)base, env.apb_read(kRegDirtyFrames));

    // Redirty each frame as its page pair reaches the NAND port, and others at random
    struct Redirty {
      uint64_t lfn;
      int die;
      int tag;
      std::shared_ptr<HostTxn> txn;
    };
    std::deque<Redirty> queued;
    std::vector<Redirty> issued;
    watch.on_packet = [&](ProgramWatch::Program& p, uint32_t lfn, uint8_t type, uint64_t) {
      if (type == kPageData && members.count(lfn) && issued.size() + queued.size() < 512)
        queued.push_back({lfn, p.die, p.tag, nullptr});
    };
    env.apb_write(kRegFrameHigh, 8);
    uint64_t start = env.now();
    int live = 0;
    while (true) {
      while (!queued.empty()) {
        Redirty r = queued.front();
        queued.pop_front();
        r.txn = env.host.write_random(t.id(), Traffic::addr(r.lfn, int(env.rng.below(64))), 2, env.rng, false);
        t.lfns.insert(r.lfn);
        issued.push_back(r);
      }
      if (env.now() % 64 == 0 && env.host.pending() < 8) {
        uint64_t lfn = set[env.rng.below(set.size())];
        t.lfns.insert(lfn);
        env.host.write_random(t.id(), Traffic::addr(lfn, int(env.rng.below(64))), 2, env.rng, env.rng.chance(0.25));
      }
      env.step();

      // Count acknowledged redirties whose page pair has not finished
      if (env.now() % 16) continue;
      live = 0;
      for (const auto& r : issued)
        if (r.txn->done && r.txn->bresp == kRespOkay && watch.outstanding(r.die, r.tag)) ++live;
      if (live >= wanted || env.now() - start > 3 * env.config.watchdog) break;
    }
    watch.on_packet = nullptr;
    std::printf("cycle %llu: %d acknowledged redirties of frames whose page pair is programming, %zu redirties at "
                "the NAND port, %d dies programming, %d with a second program queued\n",
                (unsigned long long)env.now(), live, issued.size(), watch.busy_dies(), watch.queued_dies());
    if (live > 0) ++reached;

    // Fail the kept data pairs that start after power_fail, on odd rounds
    if (round % 2 == 1) {
      std::set<int> failed_dies;
      for (int die = 0; die < env.config.nand.dies; ++die) {
        const auto& list = watch.outstanding(die);
        for (size_t i = 1; i < list.size(); ++i) {
          env.nand.fail_program(die, list[i].block, list[i].page);
          failed_dies.insert(die);
        }
      }
      watch.on_packet = [&env, failed_dies](ProgramWatch::Program& p, uint32_t, uint8_t type, uint64_t) mutable {
        if (p.packets == 0 && p.lfns.size() == 1 && type == kPageData && !failed_dies.count(p.die)) {
          env.nand.fail_program(p.die, p.block, p.page);
          failed_dies.insert(p.die);
        }
      };
      std::printf("failing the kept data page pairs that start during the drain, one per die\n");
    }
    uint64_t failures_before = env.nand.program_failures;
    power_cut(env, t, "redirtied frames with their page pairs programming");
    watch.on_packet = nullptr;
    std::printf("%llu programs failed during the drain\n",
                (unsigned long long)(env.nand.program_failures - failures_before));
    t.verify("after recovery");
  }
  std::printf("%d of %d rounds cut power with an acknowledged redirty of a frame whose page pair was programming\n",
              reached, rounds);
  env.check(reached * 2 > rounds, strf("only %d of %d rounds reached the case", reached, rounds));
  report_recovery(env);
  finish(env);
}

// The drain with the collector running and a program in the array of every
// die at power_fail. Host cleaning loads the arrays before collection starts,
// because it had only one or two page pairs in flight over all dies while the
// collector had a victim. The cut then falls on the collector's first reads,
// while the programs that host cleaning started are still in the arrays.
void test_dr22_drain_gc_busy(Env& env) {
  Traffic t(env);
  uint64_t budget = plusarg_number(env, "budget", 256);
  bring_up(env);
  env.set_drain_budget(budget);
  const NandConfig& nand = env.config.nand;
  uint64_t row = uint64_t(nand.dies) * uint64_t(nand.pages) * kFramesPerPair;
  uint64_t span = plusarg_number(env, "span", row + row / 8);
  ProgramWatch watch(env);

  // The page writer feeds one page pair in a few thousand cycles, so at the
  // fast timings only a few arrays are busy at once. The CI rows therefore
  // lengthen tPROG alone (+t_program) once the blocks are closed, and the line
  // budget is the largest for that tPROG.
  uint64_t t_program = plusarg_number(env, "t_program", nand.t_program);
  uint64_t lines = Env::line_budget_max(budget, t_program);

  // Start cleaning at an eighth of D, so that most dirty frames are on their
  // way to the arrays while the host keeps the budget full
  uint64_t frame_high = plusarg_number(env, "frame_high", budget / 8);
  auto set_budgets = [&]() {
    env.apb_write(kRegFrameBudget, uint32_t(budget));
    env.apb_write(kRegFrameHigh, uint32_t(frame_high));
    env.apb_write(kRegLineBudget, uint32_t(lines));
    env.apb_write(kRegLineHigh, uint32_t(lines * 7 / 8));
  };
  std::printf("drain with GC busy: D %llu, FRAME_HIGH %llu, line budget %llu, %llu frames over %d dies, "
              "tPROG %llu\n",
              (unsigned long long)budget, (unsigned long long)frame_high, (unsigned long long)lines,
              (unsigned long long)span, nand.dies, (unsigned long long)t_program);

  // Close a block on every die, for the collector to move. A large budget
  // holds the frames in the cache, so a flush writes them out. GC stays off,
  // because a victim taken here slows host cleaning until it is finished.
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) & ~1u);
  env.apb_write(kRegFrameHigh, 64);
  for (uint64_t lfn = 0; lfn < span; ++lfn) t.write_line(lfn, int(lfn % 64));
  t.idle();
  env.flush(50 * env.config.watchdog);

  // Load the arrays with host cleaning first, with collection off
  env.config.nand.t_program = t_program;
  env.nand.mutable_config().t_program = t_program;
  uint32_t free_blocks = env.apb_read(kRegFreeBlocks);
  uint32_t top = uint32_t(nand.blocks);
  uint32_t reserve = 2;
  env.apb_write(kRegGcReserve, reserve);
  env.apb_write(kRegGcHigh, top);
  env.apb_write(kRegGcLow, top);
  set_budgets();
  uint32_t gc_start = env.apb_read(kRegGcFrames);
  std::printf("cycle %llu: %u free blocks, GC off, GC_LOW %u, GC_HIGH %u, GC_RESERVE %u\n",
              (unsigned long long)env.now(), free_blocks, top, top, reserve);

  // Write the first lines of LFNs not written before, whole frames unless
  // +frame_lines says fewer. Cleaning can take a frame whose burst has not yet
  // arrived whole, and the hole read of a frame with a NAND copy would wait
  // behind programs of tPROG. An unmapped frame has no hole read. The
  // collector moves the closed frames, whether stale or not.
  uint64_t fresh = 0;
  uint64_t fresh_span = env.config.logical_frames - span;
  int beats = 2 * int(std::min<uint64_t>(64, plusarg_number(env, "frame_lines", 64)));
  auto write_some = [&]() {
    if (env.host.pending() < 16) {
      uint64_t lfn = span + fresh++ % fresh_span;
      t.lfns.insert(lfn);
      env.host.write_random(t.id(), Traffic::addr(lfn, 0), beats, env.rng, false);
    }
    env.step();
  };

  // Wait until the dirty frames are near D and host cleaning leaves at most
  // four dies without a program, or as many as +loaded says
  uint64_t start = env.now();
  uint64_t limit = plusarg_number(env, "reach_limit", 40 * env.config.watchdog);
  uint64_t next_poll = env.now();
  uint32_t dirty = 0;
  int loaded = int(plusarg_number(env, "loaded", uint64_t(std::max(1, nand.dies - 4))));
  uint64_t next_load_report = env.now() + 100000;
  while (true) {
    write_some();
    if (env.now() >= next_poll) {
      next_poll = env.now() + 2000;
      dirty = env.apb_read(kRegDirtyFrames);
    }
    if (env.now() >= next_load_report) {
      next_load_report = env.now() + 100000;
      std::printf("cycle %llu: %d dies programming, %u dirty frames, %llu background reads\n",
                  (unsigned long long)env.now(), watch.busy_dies(), dirty,
                  (unsigned long long)watch.background_reads);
    }
    if (dirty * 4 >= budget * 3 && watch.busy_dies() >= loaded) break;
    if (env.now() - start > limit)
      throw TestFailure(strf("host cleaning never had %d dies programming with %u dirty frames within %llu cycles",
                             loaded, dirty, (unsigned long long)limit));
  }
  std::printf("cycle %llu: %d dies programming, %u dirty frames\n", (unsigned long long)env.now(), watch.busy_dies(),
              dirty);

  // Start collection with every die below GC_LOW. The collector takes victims
  // on up to four dies, which can be those that host cleaning leaves idle, and
  // GC_HIGH at the blocks of a die keeps it going.
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) | 1u);
  std::printf("cycle %llu: GC on\n", (unsigned long long)env.now());

  // Write until the dirty frames are near D, the collector has read a source
  // or moved frames since GC was turned on and within the last two program
  // times, and every die is programming. Programs that host cleaning started
  // before GC was turned on stay in the arrays for up to one tPROG, so the cut
  // can fall on the collector's first reads.
  uint64_t window = 2 * t_program;
  uint64_t gc_on = env.now();
  uint32_t gc_seen = gc_start;
  uint32_t gc_last = gc_start;
  uint64_t gc_moved_at = 0;
  uint64_t next_report = env.now() + 100000;
  auto gc_busy = [&]() {
    uint64_t last = std::max(gc_moved_at, watch.last_background_read);
    return last > gc_on && env.now() - last <= window;
  };
  int peak = 0;
  uint64_t peak_at = 0;

  // Count the programs each die accepts between reports
  std::vector<int> accepted(size_t(nand.dies), 0);
  watch.on_packet = [&](ProgramWatch::Program& p, uint32_t, uint8_t, uint64_t) {
    if (p.lfns.size() == 1) ++accepted[size_t(p.die)];
  };
  auto per_die = [&](const std::function<size_t(int)>& value) {
    std::string text;
    for (int die = 0; die < nand.dies; ++die) text += strf(" %zu", value(die));
    return text;
  };
  while (true) {
    write_some();
    if (watch.busy_dies() > peak) {
      peak = watch.busy_dies();
      peak_at = env.now();
    }
    if (env.now() - start > limit)
      throw TestFailure(strf("no cycle with GC moving frames, %u dirty frames and every die programming within %llu "
                             "cycles, so the case was not reached (at most %d dies programming after GC was turned "
                             "on, at cycle %llu)",
                             dirty, (unsigned long long)limit, peak, (unsigned long long)peak_at));
    if (env.now() >= next_poll) {
      next_poll = env.now() + 2000;
      gc_seen = env.apb_read(kRegGcFrames);
      if (gc_seen != gc_last) {
        gc_last = gc_seen;
        gc_moved_at = env.now();
      }
      dirty = env.apb_read(kRegDirtyFrames);
      if (env.now() >= next_report) {
        next_report = env.now() + 100000;
        std::printf("cycle %llu: GC moved %u frames, %u dirty frames, %d dies programming, %d with a second program "
                    "queued, %d dies read by the collector in the last %llu cycles\n",
                    (unsigned long long)env.now(), gc_seen - gc_start, dirty, watch.busy_dies(), watch.queued_dies(),
                    watch.background_read_dies(env.now() - std::min(env.now(), window)),
                    (unsigned long long)window);
        std::printf("  programs accepted per die since the last report:%s; outstanding now:%s; at most %d dies "
                    "programming since GC was turned on, at cycle %llu; in the NAND model %d background reads "
                    "and %d suspended programs\n",
                    per_die([&](int die) { return size_t(accepted[size_t(die)]); }).c_str(),
                    per_die([&](int die) { return watch.outstanding(die).size(); }).c_str(), peak,
                    (unsigned long long)peak_at, env.nand.background_reads(), env.nand.suspended_programs());
        std::fill(accepted.begin(), accepted.end(), 0);
      }
    }
    if (watch.busy_dies() == nand.dies && gc_busy() && dirty * 4 >= budget * 3) break;
  }
  int collecting = watch.background_read_dies(env.now() - std::min(env.now(), window));
  bool gc_was_busy = gc_busy();
  std::printf("cycle %llu: GC on for %llu cycles, %u frames moved, last background read %llu cycles ago, %u dirty "
              "frames, %d dies programming, %d with a second program queued, at most %zu programs outstanding on a "
              "die, %d dies read by the collector in the last %llu cycles\n",
              (unsigned long long)env.now(), (unsigned long long)(env.now() - gc_on), gc_seen - gc_start,
              (unsigned long long)(env.now() - watch.last_background_read), dirty, watch.busy_dies(),
              watch.queued_dies(), watch.most_outstanding, collecting, (unsigned long long)window);
  std::printf("programs outstanding per die at power_fail:%s\n",
              per_die([&](int die) { return watch.outstanding(die).size(); }).c_str());
  watch.on_packet = nullptr;

  // Cut power at once and hold the drain to the specification's bound
  int busy = watch.busy_dies();
  int queued = watch.queued_dies();
  uint64_t took = drain(env, "GC busy, every die programming", 0, t_program);
  uint64_t bound = ((budget + 127) / 128 + 2) * t_program + 5000;
  std::printf("drain with GC busy: D %llu, %llu cycles against the bound %llu, %d dies programming and %d with a "
              "second program queued at power_fail\n",
              (unsigned long long)budget, (unsigned long long)took, (unsigned long long)bound, busy, queued);
  env.check(busy == nand.dies, "not every die was programming at power_fail");
  env.check(gc_was_busy, "the collector neither read nor moved a frame in the two program times before power_fail");
  restart(env, t);
  t.verify_sample("after the drain", plusarg_number(env, "whole_reads", 256));
  report_recovery(env);
  finish(env);
}

// Erase counts and a retired block across a reset --------------------------

constexpr int kBlockStateRetiring = 4;
constexpr int kBlockStateBad = 5;

struct BlockView {
  int state = 0;
  int erases = 0;
};

std::map<std::pair<int, int>, BlockView> read_block_table(Env& env) {
  std::map<std::pair<int, int>, BlockView> table;
  for (int die = 0; die < env.config.nand.dies; ++die)
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
      env.run(16);
      uint32_t info = env.apb_read(kRegBlockInfo);
      table[{die, block}] = BlockView{int((info >> 16) & 0xf), int(info >> 20)};
    }
  return table;
}

// Compare BLOCK_INFO with the erases the NAND model counted since it was blank
int compare_erase_counts(Env& env, const std::map<std::pair<int, int>, BlockView>& table, const char* when) {
  int mismatches = 0;
  for (const auto& [key, view] : table) {
    if (env.nand.failed_erase_blocks.count(key)) continue;
    int want = std::min(env.nand.erase_count(key.first, key.second), 0xfff);
    if (view.erases == want) continue;
    if (++mismatches <= 4)
      std::printf("block d%d/b%d %s: BLOCK_INFO erase count %d, the NAND model counted %d erases\n", key.first,
                  key.second, when, view.erases, want);
  }
  std::printf("cycle %llu: erase counts of %zu blocks compared %s, %d mismatches\n", (unsigned long long)env.now(),
              table.size(), when, mismatches);
  if (mismatches)
    deferred.push_back(strf("%d blocks show an erase count other than the NAND model's %s", mismatches, when));
  return mismatches;
}

void check_retired(const std::map<std::pair<int, int>, BlockView>& table, std::pair<int, int> block,
                   const char* when) {
  int state = table.at(block).state;
  std::printf("block d%d/b%d %s: state %d\n", block.first, block.second, when, state);
  if (state != kBlockStateRetiring && state != kBlockStateBad)
    deferred.push_back(strf("block d%d/b%d, whose program failed, is in state %d %s, expected retiring (4) or bad (5)",
                            block.first, block.second, state, when));
}

// Overwrite with collection running until the die has opened half as many
// blocks as it has, more than its free pool holds, so that a failed block back
// in the pool would be handed out
void cycle_blocks(Env& env, Traffic& t, ProgramWatch& watch, int die, uint64_t span, const char* what) {
  int opened = 0;
  auto previous = watch.on_packet;
  watch.on_packet = [&](ProgramWatch::Program& p, uint32_t, uint8_t, uint64_t) {
    if (p.die == die && p.page == 0 && p.packets == 0 && p.lfns.size() == 1) ++opened;
  };
  int wanted = env.config.nand.blocks / 2;
  uint64_t start = env.now();
  std::printf("cycle %llu: overwriting until die %d has opened %d blocks (%s)\n", (unsigned long long)env.now(), die,
              wanted, what);
  while (opened < wanted) {
    if (env.now() - start > 40 * env.config.watchdog) {
      deferred.push_back(strf("die %d opened only %d of %d blocks %s within %llu cycles", die, opened, wanted, what,
                              (unsigned long long)(40 * env.config.watchdog)));
      break;
    }
    t.write_line(env.rng.below(span), int(env.rng.below(64)));
  }
  t.idle();
  watch.on_packet = previous;
  std::printf("cycle %llu: die %d opened %d blocks\n", (unsigned long long)env.now(), die, opened);
}

void test_block_table_reset(Env& env) {
  Traffic t(env);
  bring_up(env);
  const NandConfig& nand = env.config.nand;
  uint64_t span = std::min<uint64_t>(env.config.logical_frames, uint64_t(nand.dies) * uint64_t(nand.pages) *
                                                                    kFramesPerPair * uint64_t(nand.blocks) / 4);
  ProgramWatch watch(env);
  int die = 1;

  // Fail one program on the die and let GC move the block's data, with the
  // watermarks of the wear tests. Collection is stopped (CTRL 0) before each
  // wait for a quiet bridge, because a die of 16 blocks never reaches GC_HIGH
  // at the reset values and would go on taking victims.
  env.apb_write(kRegFrameHigh, 64);
  env.apb_write(kRegGcReserve, 2);
  env.apb_write(kRegGcLow, 3);
  env.apb_write(kRegGcHigh, 5);
  env.nand.fail_next_programs(die, 1);
  std::printf("cycle %llu: the next program on die %d fails; %llu frames written in turn\n",
              (unsigned long long)env.now(), die, (unsigned long long)span);
  uint64_t lfn = 0;
  while (watch.failed_blocks.empty()) {
    if (lfn > 4 * span) throw TestFailure("no program failed, so no block was retired");
    t.write_line(lfn % span, int(lfn % 64));
    ++lfn;
  }
  t.idle();
  std::pair<int, int> failed = *watch.failed_blocks.begin();
  std::printf("cycle %llu: program of block d%d/b%d failed\n", (unsigned long long)env.now(), failed.first,
              failed.second);
  cycle_blocks(env, t, watch, die, span, "before the reset");
  env.apb_write(kRegCtrl, 0);
  env.wait_quiet(5000, 50 * env.config.watchdog);

  // Read the block table at rest, flush, and reset without a drain
  auto before = read_block_table(env);
  compare_erase_counts(env, before, "before the reset");
  check_retired(before, failed, "before the reset");
  env.flush(50 * env.config.watchdog);
  env.wait_quiet(5000, 50 * env.config.watchdog);
  restart(env, t);
  env.apb_write(kRegCtrl, 0);
  env.wait_quiet(5000, 50 * env.config.watchdog);
  auto after = read_block_table(env);
  int lower = 0;
  for (const auto& [key, view] : after) {
    if (view.erases >= before[key].erases) continue;
    if (++lower <= 4)
      std::printf("block d%d/b%d: erase count %d after the reset, %d before\n", key.first, key.second, view.erases,
                  before[key].erases);
  }
  if (lower) deferred.push_back(strf("%d blocks show a lower erase count after the reset than before it", lower));
  compare_erase_counts(env, after, "after the reset");
  check_retired(after, failed, "after the reset");

  // The failed block takes no program, before or after the reset
  env.apb_write(kRegGcReserve, 2);
  env.apb_write(kRegGcLow, 3);
  env.apb_write(kRegGcHigh, 5);
  env.apb_write(kRegCtrl, 1);
  cycle_blocks(env, t, watch, die, span, "after the reset");
  env.apb_write(kRegCtrl, 0);
  env.wait_quiet(5000, 50 * env.config.watchdog);
  check_retired(read_block_table(env), failed, "after traffic that followed the reset");
  for (const auto& p : watch.programs_of_failed_blocks) std::printf("%s\n", p.c_str());
  if (!watch.programs_of_failed_blocks.empty())
    deferred.push_back(watch.programs_of_failed_blocks.front());
  t.verify("after the reset and the traffic that followed");
  finish(env);
}

// An image page pair fails while later image page pairs of its die are on their
// way. tPROG is lengthened, so that the drain has further page pairs ready for
// die 0, which takes the first image page pair, while that one is still in the
// array. The failed block must take no further program, the drain must end within
// its bound, and recovery must report the short image and return every other frame.
void test_drain_image_fail(Env& env) {
  Traffic t(env);
  uint64_t budget = plusarg_number(env, "budget", 384);
  uint64_t t_program = plusarg_number(env, "t_program", 60000);
  int die = int(plusarg_number(env, "fail_die", 0)) % env.config.nand.dies;
  bring_up(env);
  env.config.nand.t_program = t_program;
  env.nand.mutable_config().t_program = t_program;
  env.set_drain_budget(budget);
  env.apb_write(kRegFrameHigh, uint32_t(budget));
  uint32_t lines = env.apb_read(kRegLineBudget);
  env.apb_write(kRegLineHigh, lines);

  // Fill the budget: whole frames within the line budget, one line of each other frame
  uint64_t full = std::min<uint64_t>(budget, (lines - budget) / 63);
  std::printf("image failure test: D %llu frames, %llu whole, tPROG %llu, failing the first image page pair of die %d\n",
              (unsigned long long)budget, (unsigned long long)full, (unsigned long long)t_program, die);
  for (uint64_t i = 0; i < budget; ++i) {
    if (i < full)
      t.write_frame(10000 + i);
    else
      t.write_line(10000 + i * 17, int(i % 64));
  }
  t.idle();
  std::printf("dirty frames %u, dirty lines %u before power failure\n", env.apb_read(kRegDirtyFrames),
              env.apb_read(kRegDirtyLines));

  // Fail the first image page pair of the chosen die and note the frames it carries
  ProgramWatch watch(env);
  int failed_block = -1, failed_page = -1;
  std::set<uint64_t> lost;
  size_t queued_on_die = 0;
  std::set<int> same_block_pages;
  watch.on_packet = [&](ProgramWatch::Program& p, uint32_t lfn, uint8_t type, uint64_t) {
    if (p.die != die) return;
    queued_on_die = std::max(queued_on_die, watch.outstanding(die).size());
    if (failed_block >= 0 && p.block == failed_block && p.page != failed_page) same_block_pages.insert(p.page);
    if (failed_block < 0 && p.packets == 0 && type == 0x02) {
      failed_block = p.block;
      failed_page = p.page;
      env.nand.fail_program(p.die, p.block, p.page);
    }
    if (p.block == failed_block && p.page == failed_page && type == 0x02) {
      if (lfn & 0x80000000u)
        lost.insert(~uint64_t(0));
      else
        lost.insert(lfn);
    }
  };
  uint64_t took = drain(env, "image page pair failing", budget, t_program);
  watch.on_packet = nullptr;
  std::printf("drain of %llu cycles: %llu programs completed, %llu failed, at most %zu outstanding on one die, "
              "%zu on die %d while its image streamed, %zu other pages of the failed block programmed\n",
              (unsigned long long)took, (unsigned long long)watch.completed, (unsigned long long)watch.failed,
              watch.most_outstanding, queued_on_die, die, same_block_pages.size());
  env.check(failed_block >= 0, strf("no image page pair was programmed on die %d", die));
  env.check(watch.failed > 0, "the image program did not fail");
  for (const auto& p : watch.programs_of_failed_blocks) std::printf("%s\n", p.c_str());
  if (!watch.programs_of_failed_blocks.empty()) deferred.push_back(watch.programs_of_failed_blocks.front());

  // Recovery reports the short image. A packed frame's lines are not told apart here,
  // so the test keeps to whole frames in the failed page pair.
  env.check(!lost.count(~uint64_t(0)), "the failed image page pair held a packed frame");
  restart(env, t);
  uint32_t recovery = env.apb_read(kRegRecoveryStatus) & 7;
  std::printf("RECOVERY_STATUS %u, %zu frames lost with the failed image page pair d%d/b%d/p%d\n", recovery,
              lost.size(), die, failed_block, failed_page);
  env.check(recovery == 4, strf("RECOVERY_STATUS %u after a drain whose image page pair failed, expected 4", recovery));
  for (uint64_t lfn : lost) t.lfns.erase(lfn);
  t.verify("after recovery of the short image");
  finish(env);
}

// Registers ------------------------------------------------------------------

int hist_bin(uint64_t latency) {
  if (latency < 16) return 0;
  int log2 = 63 - __builtin_clzll(latency);
  return std::min(15, log2 - 3);
}

struct PathHistogram {
  uint64_t bins[16] = {0};
  uint64_t max = 0;
  uint64_t count = 0;
  void add(uint64_t latency) {
    latency = std::min<uint64_t>(latency, 0xffffff);
    ++bins[hist_bin(latency)];
    max = std::max(max, latency);
    ++count;
  }
};

void test_hist_latency(Env& env) {
  Traffic t(env);
  bring_up(env);

  // Prepare cold frames in NAND only, then hot frames with every line valid
  std::vector<uint64_t> cold, hot;
  for (uint64_t i = 0; i < 160; ++i) cold.push_back(3000 + i * 5);
  for (uint64_t lfn : cold) t.write_frame(lfn);
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(70000, 2048);
  env.flush(50 * env.config.watchdog);
  for (uint64_t i = 0; i < 16; ++i) hot.push_back(5000 + i);
  for (uint64_t lfn : hot) t.write_frame(lfn);
  t.idle();
  env.wait_quiet(2000, 50 * env.config.watchdog);

  // Time NAND read commands at the channel handshakes
  PathHistogram expect[4];
  std::map<uint32_t, uint64_t> issued;
  bool measuring = false;
  env.monitors.push_back([&](uint64_t now) {
    for (const auto& bus : env.pins.nand) {
      if (bus.cmd_valid && bus.cmd_ready && (bus.cmd_data & 0xf) == uint64_t(kNandRead))
        issued[uint32_t(((bus.cmd_data >> 4) & 0xf) << 8 | ((bus.cmd_data >> 48) & 0xff))] = now;
      if (bus.cpl_valid && bus.cpl_ready && ((bus.cpl_data >> 8) & 0xf) == uint32_t(kNandRead)) {
        uint32_t key = ((bus.cpl_data >> 12) & 0xf) << 8 | (bus.cpl_data & 0xff);
        auto it = issued.find(key);
        if (it != issued.end()) {
          if (measuring) expect[3].add(now - it->second);
          issued.erase(it);
        }
      }
    }
  });

  // Clear the live bins, then run reads one at a time so that each is known as hit or miss
  env.apb_write(kRegHistCtrl, 1);
  env.run(16);
  measuring = true;
  // Vary the DRAM and NAND times so that the latencies spread over many bins
  int hits = 0, misses = 0;
  size_t next_cold = 0;
  DramConfig dram_before = env.dram.config();
  uint64_t t_read_before = env.nand.config().t_read;
  for (int i = 0; i < 300; ++i) {
    // Each cold frame is read once, because the miss brings it into the cache
    bool want_miss = i % 3 == 0 && next_cold < cold.size();
    uint64_t lfn = want_miss ? cold[next_cold++] : hot[env.rng.below(hot.size())];
    uint64_t host_reads = env.nand.host_reads;
    env.dram.config().latency = int(env.rng.range(1, 1500));
    env.nand.mutable_config().t_read = env.rng.range(100, 6000);
    t.room();
    auto txn = env.host.read(t.id(), Traffic::addr(lfn, int(env.rng.below(64))), 2);
    t.idle();
    bool miss = env.nand.host_reads != host_reads;
    if (!miss && want_miss)
      std::printf("note: read of cold LFN %llu was served from the cache\n", (unsigned long long)lfn);
    (miss ? expect[1] : expect[0]).add(txn->first_valid - txn->ordered);
    (miss ? misses : hits)++;

    // Writes to hot frames, timed from AW to the first BVALID
    env.dram.config().write_response_delay = int(env.rng.range(1, 1000));
    auto write = env.host.write_random(t.id(), Traffic::addr(hot[env.rng.below(hot.size())], int(env.rng.below(64))),
                                       2, env.rng, false);
    t.idle();
    expect[2].add(write->first_valid - write->ordered);
  }
  env.dram.config() = dram_before;
  env.nand.mutable_config().t_read = t_read_before;
  env.wait_quiet(2000, 50 * env.config.watchdog);
  measuring = false;
  env.run(16);
  env.apb_write(kRegHistCtrl, 1);
  env.monitors.pop_back();
  std::printf("measured %d hits, %d misses, %llu writes, %llu NAND reads\n", hits, misses,
              (unsigned long long)expect[2].count, (unsigned long long)expect[3].count);
  env.check(hits > 50 && misses > 50, "too few hits or misses to compare the histograms");

  // Compare every bin and the maximum of every path, then fail once
  const char* names[] = {"read hit", "read miss", "write", "NAND read"};
  std::vector<std::string> errors;
  for (int path = 0; path < 4; ++path) {
    std::printf("%-9s harness:", names[path]);
    for (int bin = 0; bin < 16; ++bin) std::printf(" %llu", (unsigned long long)expect[path].bins[bin]);
    std::printf(", max %llu\n%-9s design: ", (unsigned long long)expect[path].max, names[path]);
    for (int bin = 0; bin < 16; ++bin) {
      uint32_t got = env.apb_read(kRegHistBase + 64 * uint32_t(path) + 4 * uint32_t(bin));
      std::printf(" %u", got);
      if (got != expect[path].bins[bin])
        errors.push_back(strf("%s bin %d reads %u, harness counted %llu", names[path], bin, got,
                              (unsigned long long)expect[path].bins[bin]));
    }
    uint32_t max = env.apb_read(kRegHistMax + 4 * uint32_t(path)) & 0xffffff;
    std::printf(", max %u\n", max);
    if (max != expect[path].max)
      errors.push_back(strf("%s maximum reads %u, harness measured %llu", names[path], max,
                            (unsigned long long)expect[path].max));
  }
  // Nothing counts while frozen
  env.apb_write(kRegHistCtrl, 2);
  uint32_t ctrl = env.apb_read(kRegHistCtrl);
  if (ctrl != 2) errors.push_back(strf("HIST_CTRL reads %08x after writing 2", ctrl));
  for (int i = 0; i < 20; ++i) t.read_line(hot[env.rng.below(hot.size())], int(env.rng.below(64)));
  t.idle();
  env.run(16);
  env.apb_write(kRegHistCtrl, 3);
  env.apb_write(kRegHistCtrl, 0);
  for (int path = 0; path < 4; ++path)
    for (int bin = 0; bin < 16; ++bin) {
      uint32_t got = env.apb_read(kRegHistBase + 64 * uint32_t(path) + 4 * uint32_t(bin));
      if (got) errors.push_back(strf("%s bin %d reads %u after traffic while frozen", names[path], bin, got));
    }

  for (const auto& e : errors) std::printf("histogram check: %s\n", e.c_str());
  env.check(errors.empty(), strf("%zu histogram checks failed, first: %s", errors.size(),
                                 errors.empty() ? "" : errors[0].c_str()));
}

// Check one interrupt source: raw status, enable, irq and clear
class IrqCheck {
 public:
  explicit IrqCheck(Env& e) : env(e) {}
  Env& env;
  std::vector<std::string> errors;

  void expect_status(int bit, bool set, const char* when) {
    env.run(2);
    uint32_t status = env.apb_read(kRegIrqStatus);
    bool got = (status >> bit) & 1;
    std::printf("IRQ_STATUS %02x %s\n", status, when);
    if (got != set) note(strf("IRQ_STATUS bit %d is %d %s", bit, got, when));
  }
  void check(bool ok, const std::string& what) {
    if (!ok) note(what);
  }
  void note(const std::string& what) {
    errors.push_back(what);
    std::printf("interrupt check failed: %s\n", what.c_str());
  }
  void expect_irq(bool level, const char* when) {
    env.run(2);
    if (env.pins.misc.irq != level) note(strf("irq is %d %s", env.pins.misc.irq, when));
  }

  // The raised bit drives irq only while enabled
  void enable_cycle(int bit) {
    expect_irq(false, strf("with bit %d raised and IRQ_ENABLE 0", bit).c_str());
    env.apb_write(kRegIrqEnable, 1u << bit);
    expect_irq(true, strf("with bit %d raised and enabled", bit).c_str());
    uint32_t status = env.apb_read(kRegIrqStatus);
    env.apb_write(kRegIrqEnable, 0xffu & ~status);
    expect_irq(false, "with only the other clear bits enabled");
    env.apb_write(kRegIrqEnable, 1u << bit);
  }

  // An event bit clears by writing one, a level bit does not
  void clear(int bit, bool event) {
    uint32_t status = env.apb_read(kRegIrqStatus);
    env.apb_write(kRegIrqStatus, 0xffu & ~status);
    expect_status(bit, true, "after writing one to the other bits");
    env.apb_write(kRegIrqStatus, 1u << bit);
    expect_status(bit, !event, event ? "after writing one to the event bit" : "after writing one to the level bit");
    if (event) expect_irq(false, "after clearing the only enabled bit");
    env.apb_write(kRegIrqEnable, 0);
  }
};

void test_irq_sources(Env& env) {
  Traffic t(env);
  IrqCheck irq(env);
  bring_up(env);
  uint32_t status = env.apb_read(kRegIrqStatus);
  irq.check((status & ~0x20u) == 0, strf("IRQ_STATUS %02x after reset", status));

  // Bit 7: flush_ack rose
  t.write_line(100, 1);
  t.idle();
  env.flush(50 * env.config.watchdog);
  irq.expect_status(7, true, "after a flush");
  irq.enable_cycle(7);
  irq.clear(7, true);

  // Bit 0 level and bit 1 event: error log entries and overflow from host DECERR bursts
  for (int i = 0; i < 20; ++i) {
    t.room();
    env.host.read(t.id(), Traffic::addr(env.config.logical_frames + uint64_t(i), 0), 1);
  }
  t.idle();
  irq.expect_status(0, true, "with error log entries");
  irq.expect_status(1, true, "after the error log overflowed");
  irq.enable_cycle(0);
  irq.clear(0, false);
  irq.enable_cycle(1);
  irq.clear(1, true);
  uint32_t log = env.apb_read(kRegErrlogStatus);
  irq.check(!((log >> 8) & 1), strf("ERRLOG_STATUS %08x: overflow left set after IRQ_STATUS bit 1 was cleared", log));
  while (env.apb_read(kRegErrlogStatus) & 0x1f) env.apb_write(kRegErrlogPop, 0);
  irq.expect_status(0, false, "after the error log was emptied");

  // Bit 6: an uncorrectable read after all retries
  std::vector<uint64_t> bad;
  for (uint64_t i = 0; i < 4; ++i) bad.push_back(900 + i * 3);
  for (uint64_t lfn : bad) env.nand.arm_lfn_fault(uint32_t(lfn), 8);
  for (uint64_t lfn : bad) t.write_frame(lfn);
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(80000, 2048);
  env.flush(50 * env.config.watchdog);
  for (uint64_t lfn : bad) env.ref.mark_suspect_frame(lfn);
  for (uint64_t lfn : bad) t.read_line(lfn, 0);
  t.idle();
  irq.expect_status(6, true, "after an uncorrectable read");
  irq.enable_cycle(6);
  irq.clear(6, true);
  while (env.apb_read(kRegErrlogStatus) & 0x1f) env.apb_write(kRegErrlogPop, 0);
  env.apb_write(kRegIrqStatus, 0x02);

  // Bit 3: a program failure retires its block
  for (int die = 0; die < env.config.nand.dies; ++die) env.nand.fail_next_programs(die, 1);
  for (uint64_t i = 0; i < 400; ++i) t.write_frame(90000 + i);
  t.idle();
  env.flush(50 * env.config.watchdog);
  irq.check(env.nand.program_failures > 0, "no program failure was injected");
  irq.expect_status(3, true, "after program failures");
  irq.enable_cycle(3);
  irq.clear(3, true);

  // Bit 5 level: the free pool at or below GC_RESERVE
  uint32_t per_die = env.apb_read(kRegFreeBlocks) / uint32_t(env.config.nand.dies);
  env.apb_write(kRegGcReserve, per_die + 2);
  irq.expect_status(5, true, "with GC_RESERVE above the free pool");
  irq.enable_cycle(5);
  irq.clear(5, false);
  env.apb_write(kRegGcReserve, 4);
  irq.expect_status(5, false, "with GC_RESERVE back at 4");

  // Bit 2: a drain finished
  t.write_line(101, 2);
  t.idle();
  env.raise_power_fail();
  env.wait_drain(env.drain_bound() * 2);
  uint32_t seen = env.apb_read(kRegStatus);
  irq.check((seen >> 2) & 1, strf("STATUS %08x: power fail seen bit low after a drain", seen));
  irq.expect_status(2, true, "after a drain");
  irq.enable_cycle(2);
  irq.clear(2, true);

  // Bit 4: recovery meets unreadable drain images
  std::vector<uint32_t> images = env.nand.frames_of_type(0x02);
  std::printf("making %zu drain image frames unreadable at every retry level\n", images.size());
  irq.check(!images.empty(), "the drain wrote no image frame, so a recovery error cannot be provoked");
  for (uint32_t pfa : images) env.nand.set_read_fault(pfa, 8);
  // The host port opens after a recovery error too
  env.reset();
  env.wait_port_open();
  uint32_t recovery = env.apb_read(kRegRecoveryStatus) & 7;
  std::printf("RECOVERY_STATUS %u after unreadable images\n", recovery);
  irq.check(recovery == 4, strf("RECOVERY_STATUS %u after a recovery that met unreadable images, expected 4", recovery));
  irq.expect_status(4, true, "after a recovery error");
  irq.enable_cycle(4);
  irq.clear(4, true);
  env.check(irq.errors.empty(), strf("%zu interrupt checks failed, first: %s", irq.errors.size(),
                                     irq.errors.empty() ? "" : irq.errors[0].c_str()));
  finish(env);
}

void test_recovery_regs(Env& env) {
  Traffic t(env);
  bring_up(env);

  // A blank NAND is formatted
  uint32_t state = env.apb_read(kRegRecoveryStatus) & 7;
  uint32_t cycles = env.apb_read(kRegRecoveryCycles);
  std::printf("first recovery: RECOVERY_STATUS %u, RECOVERY_CYCLES %u, harness %llu\n", state, cycles,
              (unsigned long long)env.last_recovery);
  env.check(state == 3, strf("RECOVERY_STATUS %u after the first reset, expected 3 (blank NAND formatted)", state));
  env.check(cycles > 0 && cycles <= env.last_recovery,
            strf("RECOVERY_CYCLES %u outside 1 to %llu", cycles, (unsigned long long)env.last_recovery));

  // STATUS shows the flush acknowledge while it is high
  t.write_line(10, 1);
  t.idle();
  env.pins.misc.flush_req = true;
  env.wait_until([&] { return env.pins.misc.flush_ack; }, 50 * env.config.watchdog, "flush_ack");
  uint32_t status = env.apb_read(kRegStatus);
  env.check(status & 8, strf("STATUS %08x while flush_ack is high", status));
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  status = env.apb_read(kRegStatus);
  env.check(!(status & 4), strf("STATUS %08x: power fail seen before any power failure", status));

  // After a drain the next recovery reads NAND
  for (uint64_t lfn = 0; lfn < 200; ++lfn) t.write_line(lfn, int(lfn % 64));
  t.idle();
  drain(env, "recovery registers");
  restart(env, t);
  state = env.apb_read(kRegRecoveryStatus) & 7;
  cycles = env.apb_read(kRegRecoveryCycles);
  std::printf("second recovery: RECOVERY_STATUS %u, RECOVERY_CYCLES %u, harness %llu\n", state, cycles,
              (unsigned long long)env.last_recovery);
  env.check(state == 2, strf("RECOVERY_STATUS %u after a recovery from NAND, expected 2", state));
  env.check(cycles > 0 && cycles <= env.last_recovery,
            strf("RECOVERY_CYCLES %u outside 1 to %llu", cycles, (unsigned long long)env.last_recovery));
  t.verify("after recovery");
  finish(env);
}

// Register every test of this file
static TestRegistrar power_cut_random({"power_cut_random", "Power failure; Reset", false, test_power_cut_random});
static TestRegistrar power_fail_in_recovery({"power_fail_in_recovery", "Power failure; Reset", false,
                                            test_power_fail_in_recovery});
static TestRegistrar power_fail_in_reload({"power_fail_in_reload", "Power failure; Reset", false,
                                          test_power_fail_in_reload});
static TestRegistrar power_fail_after_reset({"power_fail_after_reset", "Power failure; Reset", false,
                                            test_power_fail_after_reset});
static TestRegistrar drain_1024({"drain_1024", "Power failure; Dirty budgets", true,
                                [](Env& env) { drain_case(env, 1024, Mix::kFull); }});
static TestRegistrar drain_2048({"drain_2048", "Power failure; Dirty budgets", true,
                                [](Env& env) { drain_case(env, 2048, Mix::kFull); }});
static TestRegistrar drain_sparse_256({"drain_sparse_256", "Power failure; Dirty budgets", true,
                                      [](Env& env) { drain_case(env, 256, Mix::kSparse); }});
static TestRegistrar drain_sparse_1024({"drain_sparse_1024", "Power failure; Dirty budgets", true,
                                       [](Env& env) { drain_case(env, 1024, Mix::kSparse); }});
static TestRegistrar drain_sparse_2048({"drain_sparse_2048", "Power failure; Dirty budgets", true,
                                       [](Env& env) { drain_case(env, 2048, Mix::kSparse); }});
static TestRegistrar drain_sparse_4096({"drain_sparse_4096", "Power failure; Dirty budgets", true,
                                       [](Env& env) { drain_case(env, 4096, Mix::kSparse); }});
static TestRegistrar drain_uneven_256({"drain_uneven_256", "Power failure; Dirty budgets", true,
                                      [](Env& env) { drain_case(env, 256, Mix::kUneven); }});
static TestRegistrar drain_uneven_1024({"drain_uneven_1024", "Power failure; Dirty budgets", true,
                                       [](Env& env) { drain_case(env, 1024, Mix::kUneven); }});
static TestRegistrar drain_uneven_2048({"drain_uneven_2048", "Power failure; Dirty budgets", true,
                                       [](Env& env) { drain_case(env, 2048, Mix::kUneven); }});
static TestRegistrar dr13_journal_gate({"dr13_journal_gate", "Reset; Power failure", false, test_dr13_journal_gate});
static TestRegistrar dr15_image_vs_merge({"dr15_image_vs_merge", "Power failure; Persistence flush; Reset", false,
                                         test_dr15_image_vs_merge});
static TestRegistrar power_suspended_relocation({"power_suspended_relocation", "Power failure; NAND channel contract",
                                                false, test_power_suspended_relocation});
static TestRegistrar power_reserve_budget({"power_reserve_budget", "Power failure; Dirty budgets", false,
                                          test_power_reserve_budget});
static TestRegistrar accept_power({"accept_power", "Persistence; Power failure", false, test_accept_power});
static TestRegistrar dr21_redirty_cleaning({"dr21_redirty_cleaning", "Power failure; Where requests meet", false,
                                           test_dr21_redirty_cleaning});
static TestRegistrar dr22_drain_gc_busy({"dr22_drain_gc_busy", "Power failure; Dirty budgets; Garbage collection",
                                        false, test_dr22_drain_gc_busy});
static TestRegistrar drain_image_fail({"drain_image_fail", "Power failure; Faults", false,
                                     test_drain_image_fail});
static TestRegistrar block_table_reset({"block_table_reset", "Static wear leveling; Faults; Reset", false,
                                       test_block_table_reset});
static TestRegistrar drain_sparse_4096_fast({"drain_sparse_4096_fast", "Power failure; Dirty budgets", false,
                                            [](Env& env) { drain_case(env, 4096, Mix::kSparse); }});
static TestRegistrar drain_uneven_1024_fast({"drain_uneven_1024_fast", "Power failure; Dirty budgets", false,
                                            [](Env& env) { drain_case(env, 1024, Mix::kUneven); }});
static TestRegistrar drain_uneven_2048_fast({"drain_uneven_2048_fast", "Power failure; Dirty budgets", false,
                                            [](Env& env) { drain_case(env, 2048, Mix::kUneven); }});
static TestRegistrar hist_latency({"hist_latency", "Latency histograms", false, test_hist_latency});
static TestRegistrar irq_sources({"irq_sources", "Interrupts", false, test_irq_sources});
static TestRegistrar recovery_regs({"recovery_regs", "Registers; Counters; Reset", false, test_recovery_regs});

}  // namespace
}  // namespace iol
