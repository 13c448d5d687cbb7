// Top-level tests of the mapping under cleaning and collection

#include <algorithm>

#include "miss_bound.h"
#include "tests.h"

namespace iol {
namespace {

constexpr uint32_t kCtrlGcEnable = 1;

// Frames sixteen apart sit in different 64-byte lines of the L2P table
constexpr uint64_t kFramesPerMapLine = 16;

class Bench {
 public:
  explicit Bench(Env& e) : env(e) {}

  Env& env;
  uint32_t next_id = 0;

  static uint64_t addr(uint64_t lfn, int line) { return (lfn << 12) | (uint64_t(line) << 6); }
  uint32_t id() { return (next_id++) & 15; }
  Rng& rng() { return env.rng; }
  uint64_t long_wait() const { return 50 * env.config.watchdog; }
  void room(size_t limit = 32) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(), "room in the host queue");
  }
  void idle() { env.wait_host_idle(long_wait()); }

  void write_line(uint64_t lfn, int line) {
    room();
    env.host.write_random(id(), addr(lfn, line), 2, rng(), false);
  }
  void write_frame(uint64_t lfn) {
    room();
    env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
  }
  std::shared_ptr<HostTxn> read_line(uint64_t lfn, int line) { return env.host.read(id(), addr(lfn, line), 2); }
  std::shared_ptr<HostTxn> read_frame(uint64_t lfn) { return env.host.read(id(), addr(lfn, 0), kBeatsPerFrame); }

  // Map frames with one line each and clean them to NAND
  void map_lines(const std::vector<uint64_t>& frames, const char* what) {
    std::printf("cycle %llu: mapping %zu %s frames from LFN %llu\n", (unsigned long long)env.now(), frames.size(),
                what, (unsigned long long)frames.front());
    for (uint64_t lfn : frames) write_line(lfn, int(lfn % 64));
    idle();
    env.flush(10 * long_wait());
  }
};

// Frames from a base, a given step apart
std::vector<uint64_t> frames_from(uint64_t base, uint64_t step, uint64_t count) {
  std::vector<uint64_t> frames;
  for (uint64_t i = 0; i < count; ++i) frames.push_back(base + i * step);
  return frames;
}

void bring_up(Env& env) {
  if (env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
}

// Commands and completions on the NAND ports
class CommandWatch {
 public:
  explicit CommandWatch(Env& env) : env_(env), state_(std::make_shared<State>()) {
    auto state = state_;
    Env* e = &env;
    env.monitors.push_back([state, e](uint64_t now) {
      if (state->active) state->sample(*e, now);
    });
  }
  ~CommandWatch() { state_->active = false; }

  // A program finished, with the LFNs of its data frames
  std::function<void(int die, const std::vector<uint32_t>& lfns, uint64_t now)>& on_program_done() {
    return state_->program_done;
  }
  // A resume command was accepted for a die
  std::function<void(int die, uint64_t now)>& on_resume() { return state_->resume; }
  // Dies with a program command accepted and not yet completed
  const std::set<int>& programming() const { return state_->programming; }
  uint64_t background_reads() const { return state_->background_reads; }

 private:
  struct Program {
    int die;
    int block;
    int page;
  };
  struct State {
    bool active = true;
    std::function<void(int, const std::vector<uint32_t>&, uint64_t)> program_done;
    std::function<void(int, uint64_t)> resume;
    std::map<uint64_t, Program> open;
    std::set<int> programming;
    std::map<int, int> programs_per_die;
    uint64_t background_reads = 0;

    void sample(Env& env, uint64_t now) {
      if (!env.pins.misc.rst_n) {
        open.clear();
        programming.clear();
        programs_per_die.clear();
        return;
      }
      for (const NandBus& bus : env.pins.nand) {
        if (bus.cmd_valid && bus.cmd_ready) {
          uint64_t word = bus.cmd_data;
          int op = int(word & 0xf);
          int die = int((word >> 4) & 0xf);
          if (op == kNandProgram) {
            open[(uint64_t(die) << 8) | ((word >> 48) & 0xff)] =
                Program{die, int((word >> 8) & 0x7ff), int((word >> 19) & 0x7ff)};
            ++programs_per_die[die];
            programming.insert(die);
          } else if (op == kNandResume && resume) {
            resume(die, now);
          } else if (op == kNandRead && !((word >> 43) & 1)) {
            ++background_reads;
          }
        }
        if (bus.cpl_valid && bus.cpl_ready && int((bus.cpl_data >> 8) & 0xf) == kNandProgram) {
          auto it = open.find((uint64_t((bus.cpl_data >> 12) & 0xf) << 8) | (bus.cpl_data & 0xff));
          if (it == open.end()) continue;
          Program p = it->second;
          open.erase(it);
          if (--programs_per_die[p.die] == 0) programming.erase(p.die);
          if (!program_done) continue;

          // The model stores the frames when the program is accepted
          std::vector<uint32_t> lfns;
          for (int frame = 0; frame < kFramesPerPair; ++frame) {
            const FrameInfo* info = env.nand.frame_info(Pfa::make(p.die, p.block, p.page, frame >> 2, frame & 3));
            if (info && info->type == kPageData) lfns.push_back(info->lfn);
          }
          program_done(p.die, lfns, now);
        }
      }
    }
  };

  Env& env_;
  std::shared_ptr<State> state_;
};

// DR-18: a frame's cleaning program finishes while 64 read misses flood the
// mapping with lookups; reads then fill the frame's set past its ways and the
// frame itself is read. The read must return the cleaned data, whether or
// not the way was replaced. The set of a frame is taken as its LFN modulo the
// number of sets.
void test_dr18_update_before_release(Env& env) {
  Bench b(env);
  CommandWatch watch(env);
  bring_up(env);
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) & ~kCtrlGcEnable);
  uint64_t sets = uint64_t(env.config.sets);
  uint64_t rounds = plusarg_number(env, "rounds", 24);
  constexpr uint64_t kFlood = 64;
  constexpr uint64_t kSetMates = 20;

  // Targets in distinct sets, their set mates, cold frames on distinct mapping
  // lines for the lookups, and frames that push all of them out of the caches
  std::vector<uint64_t> targets = frames_from(1000, 1, rounds);
  std::vector<uint64_t> mates;
  for (uint64_t lfn : targets)
    for (uint64_t k = 1; k <= kSetMates; ++k) mates.push_back(lfn + k * sets);
  std::vector<uint64_t> cold = frames_from(20000, kFramesPerMapLine, rounds * kFlood);
  std::vector<uint64_t> pushers = frames_from(20001 + rounds * kFlood * kFramesPerMapLine, kFramesPerMapLine, 2048);
  b.map_lines(targets, "target");
  b.map_lines(mates, "set-mate");
  b.map_lines(cold, "cold");
  b.map_lines(pushers, "displacing");

  uint64_t fired = 0;
  uint64_t round = 0;
  std::shared_ptr<HostTxn> probe;
  watch.on_program_done() = [&](int, const std::vector<uint32_t>& lfns, uint64_t now) {
    if (round >= rounds || probe || std::find(lfns.begin(), lfns.end(), uint32_t(targets[round])) == lfns.end())
      return;
    for (uint64_t i = 0; i < kFlood; ++i) b.read_line(cold[round * kFlood + i], int(i % 64));
    for (uint64_t k = 0; k < kSetMates; ++k) b.read_line(mates[round * kSetMates + k], int(k));
    probe = b.read_frame(targets[round]);
    ++fired;
    if (fired <= 4)
      std::printf("cycle %llu: cleaning program of LFN %llu done, %llu lookups, %llu set-mate reads and the "
                  "frame's read queued\n",
                  (unsigned long long)now, (unsigned long long)targets[round], (unsigned long long)kFlood,
                  (unsigned long long)kSetMates);
  };
  // Write a target, then clean it with a flush that the traffic runs alongside
  for (round = 0; round < rounds; ++round) {
    probe.reset();
    b.write_frame(targets[round]);
    b.idle();
    env.pins.misc.flush_req = true;
    env.wait_until([&] { return probe && probe->done && env.pins.misc.flush_ack; }, b.long_wait(),
                   "the cleaning and the read of a target");
    env.pins.misc.flush_req = false;
    env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
    b.idle();
  }
  watch.on_program_done() = nullptr;
  std::printf("cycle %llu: %llu rounds, every target read after its cleaning program; %llu poisoned read beats\n",
              (unsigned long long)env.now(), (unsigned long long)fired, (unsigned long long)env.ref.slverr_reads);
  env.check(fired == rounds, "a target's cleaning program was never seen");

  // Read the targets again from NAND
  for (uint64_t lfn : pushers) {
    b.room();
    b.read_line(lfn, int(lfn % 64));
  }
  for (uint64_t lfn : targets) {
    b.room();
    b.read_frame(lfn);
  }
  b.idle();
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// DR-19: lookups that miss the mapping cache evict dirty mapping lines while
// reads need those lines back. The evicting frames are 16,384 LFNs apart,
// 1,024 mapping lines, so that they share a line's place in a cache of 1,024
// lines indexed by the low bits of the line number; the specification leaves
// the organization open, and in any other the lookups still evict by number.
// Host writes to resident lines keep the DRAM write path busy, so that a
// write-back waits. Whether a lookup met a line in the write-back buffer is
// not visible at the ports, so the test checks the data and the mapping only.
void test_dr19_writeback_order(Env& env) {
  Bench b(env);
  bring_up(env);
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) & ~kCtrlGcEnable);
  uint64_t batches = plusarg_number(env, "batches", 8);
  constexpr uint64_t kBatch = 64;
  constexpr uint64_t kEvictors = 5;
  constexpr uint64_t kSameIndex = 1024 * kFramesPerMapLine;

  // Frames to rewrite, each in a mapping line of its own; frames whose lookups
  // evict those lines; frames on few lines that empty the directory; and hot
  // resident lines for the write traffic
  std::vector<uint64_t> targets = frames_from(20000, kFramesPerMapLine, batches * kBatch);
  std::vector<uint64_t> evictors;
  for (uint64_t lfn : targets)
    for (uint64_t k = 1; k <= kEvictors; ++k) evictors.push_back(lfn + k * kSameIndex);
  std::vector<uint64_t> dense = frames_from(100000, 1, 1280);
  std::vector<uint64_t> hot = frames_from(112000, 1, 16);
  b.map_lines(targets, "target");
  b.map_lines(evictors, "evicting");
  b.map_lines(dense, "dense");
  for (uint64_t lfn : hot) b.write_frame(lfn);
  b.idle();

  for (uint64_t batch = 0; batch < batches; ++batch) {
    // Clean new data of the batch, so that its mapping lines are dirty on chip
    for (uint64_t i = 0; i < kBatch; ++i) b.write_frame(targets[batch * kBatch + i]);
    b.idle();
    env.flush(10 * b.long_wait());

    // Empty the directory through few mapping lines
    for (uint64_t lfn : dense) {
      b.room();
      b.read_line(lfn, int(lfn % 64));
    }
    b.idle();

    // Evict each frame's mapping line and read the frame at once, under hot writes
    for (uint64_t i = 0; i < kBatch; ++i) {
      for (uint64_t k = 0; k < kEvictors; ++k) {
        b.room(48);
        b.read_line(evictors[(batch * kBatch + i) * kEvictors + k], int(k));
      }
      b.room(48);
      b.read_frame(targets[batch * kBatch + i]);
      b.room(48);
      env.host.write_random(b.id(), Bench::addr(hot[i % hot.size()], int(i % 64)), 2, b.rng(), false);
    }
    b.idle();
    std::printf("cycle %llu: batch %llu of %llu read back through evicted mapping lines\n",
                (unsigned long long)env.now(), (unsigned long long)(batch + 1), (unsigned long long)batches);
  }
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// DR-20: while the collector holds mapping work, a host read suspends a
// program on a die; once the die resumes, 64 read misses on distinct mapping
// lines arrive together, the last of them for that die. Every read is held to
// the specification's read-miss bound, CI timings.
void test_dr20_lookup_burst(Env& env) {
  Bench b(env);
  CommandWatch watch(env);
  bring_up(env);
  uint64_t rounds = plusarg_number(env, "rounds", 4);
  constexpr uint64_t kBurst = 64;
  constexpr uint64_t kOnDie = 8;
  int dies = env.config.nand.dies;
  uint32_t blocks = uint32_t(env.config.nand.blocks);
  env.apb_write(kRegFrameBudget, 512);
  env.apb_write(kRegFrameHigh, 128);
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) & ~kCtrlGcEnable);

  // Cold frames on distinct mapping lines, then frames on other lines written
  // twice, which push the cold ones out of both caches and leave stale copies
  std::vector<uint64_t> cold = frames_from(20000, kFramesPerMapLine, 1024);
  std::vector<uint64_t> churn = frames_from(20000 + 1024 * kFramesPerMapLine + 1, kFramesPerMapLine, 2048);
  b.map_lines(cold, "cold");
  b.map_lines(churn, "churn");
  std::printf("cycle %llu: rewriting the churn frames whole\n", (unsigned long long)env.now());
  for (uint64_t lfn : churn) b.write_frame(lfn);
  b.idle();

  // Cold frames by the die of their home
  std::vector<std::vector<uint64_t>> by_die(static_cast<size_t>(dies));
  for (uint64_t lfn : cold) {
    uint32_t pfa = 0;
    if (env.shadow.lookup(uint32_t(lfn), &pfa)) by_die[size_t(Pfa::die(pfa))].push_back(lfn);
  }

  // Collect on every die from here on
  env.apb_write(kRegGcReserve, 4);
  env.apb_write(kRegGcLow, blocks);
  env.apb_write(kRegGcHigh, blocks);
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) | kCtrlGcEnable);
  uint64_t reads_mark = watch.background_reads();
  env.wait_until([&] { return watch.background_reads() > reads_mark + 16; }, b.long_wait(),
                 "the collector to read from NAND");
  std::printf("cycle %llu: collection running\n", (unsigned long long)env.now());

  MissBoundCheck check(env);
  uint64_t bursts = 0;
  std::set<uint64_t> used;
  auto take = [&](int die) -> uint64_t {
    for (uint64_t lfn : by_die[size_t(die)])
      if (!used.count(lfn)) {
        used.insert(lfn);
        return lfn;
      }
    return ~0ull;
  };
  for (uint64_t round = 0; round < rounds * 4 && bursts < rounds; ++round) {
    // Find a die with a program in its array
    env.wait_until([&] { return !watch.programming().empty(); }, b.long_wait(), "a program on some die");
    int die = *watch.programming().begin();
    uint64_t trigger = take(die);
    if (trigger == ~0ull) break;

    // A host read suspends the program; at the resume the burst goes out
    int resumed = -1;
    uint64_t resumed_at = 0;
    watch.on_resume() = [&](int d, uint64_t now) {
      if (d == die && resumed < 0) {
        resumed = d;
        resumed_at = now;
      }
    };
    b.read_line(trigger, 0);
    uint64_t limit = env.now() + 4 * timing_set(true).min_run + 4 * timing_set(true).t_read;
    while (resumed < 0 && env.now() < limit) env.step();
    watch.on_resume() = nullptr;
    if (resumed < 0) {
      std::printf("cycle %llu: no resume on die %d after its read, trying again\n", (unsigned long long)env.now(),
                  die);
      b.idle();
      continue;
    }
    std::vector<uint64_t> burst;
    for (int d = 0; d < dies && burst.size() < kBurst - kOnDie; ++d) {
      if (d == die) continue;
      for (uint64_t k = 0; k < (kBurst - kOnDie) / uint64_t(dies - 1) + 1 && burst.size() < kBurst - kOnDie; ++k) {
        uint64_t lfn = take(d);
        if (lfn != ~0ull) burst.push_back(lfn);
      }
    }
    for (uint64_t k = 0; k < kOnDie; ++k) {
      uint64_t lfn = take(die);
      if (lfn != ~0ull) burst.push_back(lfn);
    }
    for (uint64_t lfn : burst) b.read_line(lfn, int(lfn % 64));
    ++bursts;
    std::printf("cycle %llu: die %d resumed at cycle %llu; %zu read misses sent, the last %llu on that die\n",
                (unsigned long long)env.now(), die, (unsigned long long)resumed_at, burst.size(),
                (unsigned long long)kOnDie);
    b.idle();
  }
  env.apb_write(kRegCtrl, env.apb_read(kRegCtrl) & ~kCtrlGcEnable);
  check.finish();
  check.print("lookup bursts");
  env.check(bursts == rounds, strf("%llu of %llu bursts sent after a resume", (unsigned long long)bursts,
                                   (unsigned long long)rounds));
  env.check(check.misses >= bursts * kBurst / 2, "too few reads of the bursts were served by the NAND");
}

TestRegistrar dr18({"dr18_update_before_release", "Where requests meet; DRAM layout", false,
                    test_dr18_update_before_release});
TestRegistrar dr19({"dr19_writeback_order", "Where requests meet; DRAM layout", false, test_dr19_writeback_order});
TestRegistrar dr20({"dr20_lookup_burst", "Latency and bandwidth", true, test_dr20_lookup_burst});

}  // namespace
}  // namespace iol
