// Top-level tests of the journal, checkpoints and recovery

#include <algorithm>
#include <cstdlib>

#include "tests.h"

namespace iol {
namespace {

constexpr uint8_t kPageJournal = 0x03;
constexpr uint8_t kPageSegment = 0x04;
constexpr uint8_t kPageBlockTable = 0x05;
constexpr uint32_t kRecoveryFromNand = 2;
constexpr uint32_t kRecoveryBlank = 3;
constexpr uint64_t kDramSeqBase = 0x200000000ull;

uint64_t long_wait(const Env& env) { return 50 * env.config.watchdog; }

// Fail the test once it runs past its cycle limit
void arm_cycle_limit(Env& env, uint64_t fallback) {
  uint64_t limit = plusarg_number(env, "max_cycles", fallback);
  std::printf("cycle limit of the test: %llu cycles\n", (unsigned long long)limit);
  env.monitors.push_back([limit](uint64_t now) {
    if (now == limit) failures().fail(strf("cycle watchdog: the test ran past %llu cycles", (unsigned long long)limit));
  });
}

// Host traffic over the frames a test writes
class Load {
 public:
  explicit Load(Env& e) : env(e) {}

  Env& env;
  std::set<uint64_t> lfns;
  std::vector<uint32_t> ids = {0, 1, 2, 4, 7, 33, 128, 254};
  uint64_t cursor = 0;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }

  void room(size_t limit = 32) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(env), "room in the host queue");
  }
  void idle() { env.wait_host_idle(long_wait(env)); }

  void write_line(uint64_t lfn, int line) {
    room();
    lfns.insert(lfn);
    env.host.write_random(id(), addr(lfn, line), 2, rng(), false);
  }
  void write_frame(uint64_t lfn) {
    room();
    lfns.insert(lfn);
    env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
  }
  void read_frame(uint64_t lfn) {
    room();
    env.host.read(id(), addr(lfn, 0), kBeatsPerFrame);
  }

  // Issue one request of a mix of sequential frames, random lines and partial writes
  void mixed_op(uint64_t base, uint64_t span, double write_share) {
    uint64_t kind = rng().below(100);
    if (kind < 20) {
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
    int beats = int(rng().range(1, 8));
    if (line * 2 + beats > kBeatsPerFrame) beats = 2;
    room();
    if (rng().chance(write_share)) {
      lfns.insert(lfn);
      env.host.write_random(id(), addr(lfn, line), beats, rng(), kind < 40);
    } else {
      env.host.read(id(), addr(lfn, line), beats);
    }
  }

  void until(uint64_t cycle, uint64_t base, uint64_t span, double write_share) {
    while (env.now() < cycle) mixed_op(base, span, write_share);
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
};

// Recovery figures ------------------------------------------------------------

struct Recovery {
  uint32_t status = 0;
  uint32_t cycles = 0;
  uint64_t open = 0;
};

std::vector<Recovery> recoveries;

Recovery read_recovery(Env& env, uint32_t expected, const char* what) {
  Recovery r;
  r.status = env.apb_read(kRegRecoveryStatus) & 7;
  r.cycles = env.apb_read(kRegRecoveryCycles);
  r.open = env.last_recovery;
  recoveries.push_back(r);
  std::printf("recovery %zu (%s): RECOVERY_STATUS %u, RECOVERY_CYCLES %u, port open %llu cycles after reset release\n",
              recoveries.size(), what, r.status, r.cycles, (unsigned long long)r.open);
  env.check(r.status == expected,
            strf("RECOVERY_STATUS %u after the recovery %s, expected %u", r.status, what, expected));
  env.check(r.cycles > 0 && r.cycles <= r.open,
            strf("RECOVERY_CYCLES %u outside 1 to %llu, the cycles from reset release to the open port", r.cycles,
                 (unsigned long long)r.open));
  return r;
}

void report_recoveries() {
  uint64_t worst = 0;
  uint32_t worst_cycles = 0;
  for (const auto& r : recoveries) {
    worst = std::max(worst, r.open);
    worst_cycles = std::max(worst_cycles, r.cycles);
  }
  std::printf("recoveries: %zu, largest RECOVERY_CYCLES %u, largest time to the open port %llu cycles\n",
              recoveries.size(), worst_cycles, (unsigned long long)worst);
}

// Checks that let a test go on to recovery, failed when it ends
std::vector<std::string> deferred;

void defer_check(bool ok, const std::string& what) {
  if (ok) return;
  deferred.push_back(what);
  std::printf("ERROR: %s (reported when the test ends, after recovery)\n", what.c_str());
}

void finish(Env& env) {
  for (const auto& d : deferred) std::printf("deferred check: %s\n", d.c_str());
  size_t count = deferred.size();
  std::string first = count ? deferred[0] : "";
  deferred.clear();
  env.check(count == 0, strf("%zu deferred checks failed, first: %s", count, first.c_str()));
}

// Registers a test writes again after every reset
std::function<void(Env&)> configure;

void bring_up(Env& env) {
  recoveries.clear();
  deferred.clear();
  std::printf("cycle %llu: reset of a blank NAND\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  read_recovery(env, kRecoveryBlank, "of a blank NAND");
  env.apply_timing_registers();
  if (configure) configure(env);
}

// Reset with one read and one write waiting at the port from the first cycle
void restart(Env& env, Load& t, const char* what, uint32_t expected = kRecoveryFromNand) {
  std::printf("cycle %llu: reset (%s), with an AR and an AW waiting from the first cycle\n",
              (unsigned long long)env.now(), what);
  env.reset([&] {
    if (t.lfns.empty()) return;
    std::vector<uint64_t> all(t.lfns.begin(), t.lfns.end());
    env.host.read(t.id(), Load::addr(all[t.rng().below(all.size())], int(t.rng().below(64))), 2);
    env.host.write_random(t.id(), Load::addr(all[t.rng().below(all.size())], int(t.rng().below(64))), 2, t.rng(),
                          false);
  });
  env.wait_port_open();
  read_recovery(env, expected, what);
  env.apply_timing_registers();
  if (configure) configure(env);
}

// Flush while the host keeps writing; the reference model takes the edges
uint64_t flush_in_traffic(Load& t, uint64_t base, uint64_t span, double write_share) {
  Env& env = t.env;
  uint64_t start = env.now();
  env.pins.misc.flush_req = true;
  while (!env.pins.misc.flush_ack) {
    if (env.now() - start > long_wait(env)) throw TestFailure("flush_ack never rose during host traffic");
    // Keep a light load, one request in about 40 cycles, so that the flush ends soon
    if (env.host.pending() < 8 && env.rng.chance(0.025))
      t.mixed_op(base, span, write_share);
    else
      env.step();
  }
  uint64_t took = env.now() - start;
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  std::printf("cycle %llu: flush under traffic took %llu cycles\n", (unsigned long long)env.now(),
              (unsigned long long)took);
  return took;
}

// Mapping invariants from the tables in DRAM -----------------------------------

uint32_t dram_word(Env& env, uint64_t addr) {
  Beat b = env.dram.peek(addr & ~uint64_t(31));
  return uint32_t(b.field(int(addr & 31) * 8, 32));
}

uint64_t dram_dword(Env& env, uint64_t addr) {
  Beat b = env.dram.peek(addr & ~uint64_t(31));
  return b.field(int(addr & 31) * 8, 64);
}

struct PoolView {
  uint32_t free_blocks = 0;
  int by_state[8] = {0};
};

// One pass over L2P, the sequence table and every block's valid count; return the faults
std::vector<std::string> mapping_faults(Env& env, PoolView* pool, uint64_t* mapped) {
  std::vector<std::string> faults;
  std::map<uint32_t, int> counts;
  std::unordered_map<uint32_t, uint32_t> owner;
  *mapped = 0;
  for (uint64_t lfn = 0; lfn < env.config.logical_frames; ++lfn) {
    uint32_t word = dram_word(env, kDramL2pBase + 4 * lfn);
    if (!((word >> 31) & 1)) continue;
    ++*mapped;
    uint32_t pfa = word & 0x1fffffffu;
    if (!owner.emplace(pfa, uint32_t(lfn)).second)
      faults.push_back(strf("LFN %llu and %u share home %s", (unsigned long long)lfn, owner[pfa], Pfa::str(pfa).c_str()));
    const FrameInfo* info = env.nand.frame_info(pfa);
    if (!info) {
      faults.push_back(strf("LFN %llu maps to %s, which holds no programmed frame", (unsigned long long)lfn,
                            Pfa::str(pfa).c_str()));
    } else if (info->type != kPageData || info->lfn != lfn) {
      faults.push_back(strf("LFN %llu maps to %s, which holds type %02x for LFN %u", (unsigned long long)lfn,
                            Pfa::str(pfa).c_str(), info->type, info->lfn));
    } else {
      uint64_t seq = dram_dword(env, kDramSeqBase + 8 * lfn);
      if (seq != info->seq)
        faults.push_back(strf("LFN %llu: sequence table holds %llu, its home %s carries %llu", (unsigned long long)lfn,
                              (unsigned long long)seq, Pfa::str(pfa).c_str(), (unsigned long long)info->seq));
    }
    ++counts[(uint32_t(Pfa::die(pfa)) << 11) | uint32_t(Pfa::block(pfa))];
  }

  // Compare every block's valid count and collect the block states
  *pool = PoolView();
  for (int die = 0; die < env.config.nand.dies; ++die)
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      uint32_t key = (uint32_t(die) << 11) | uint32_t(block);
      env.apb_write(kRegBlockSelect, key);
      env.run(16);
      uint32_t info = env.apb_read(kRegBlockInfo);
      ++pool->by_state[(info >> 16) & 7];
      int want = counts.count(key) ? counts[key] : 0;
      if (int(info & 0xffff) != want)
        faults.push_back(strf("block d%d/b%d valid count %u, L2P in DRAM has %d", die, block, info & 0xffff, want));
    }
  pool->free_blocks = env.apb_read(kRegFreeBlocks);
  return faults;
}

// Check every mapped LFN's home and every block's valid count against L2P and
// the sequence table in DRAM. Collection or cleaning that moves frames during
// the pass makes it retry, because the counts then lag the tables.
PoolView check_mapping(Env& env, const char* when) {
  PoolView pool;
  uint64_t mapped = 0;
  std::vector<std::string> faults;
  bool moving = false;
  for (int attempt = 0; attempt < 4; ++attempt) {
    uint32_t gc_before = env.apb_read(kRegGcFrames);
    uint32_t host_before = env.apb_read(kRegHostFrames);
    faults = mapping_faults(env, &pool, &mapped);
    moving = env.apb_read(kRegGcFrames) != gc_before || env.apb_read(kRegHostFrames) != host_before;
    if (faults.empty() || !moving) break;
    std::printf("cycle %llu: %zu mapping faults while frames were programmed, checking again\n",
                (unsigned long long)env.now(), faults.size());
    env.run(20000);
  }
  for (size_t i = 0; i < faults.size() && i < 8; ++i)
    failures().invariant(faults[i] + (moving ? " (frames were still being programmed)" : ""));
  std::printf("cycle %llu: mapping checked %s: %llu LFNs mapped, %zu faults\n", (unsigned long long)env.now(), when,
              (unsigned long long)mapped, faults.size());
  std::printf("block states: %d free, %d open, %d closed, %d erasing, %d retiring, %d bad, %d not yet erased; "
              "FREE_BLOCKS %u\n",
              pool.by_state[0], pool.by_state[1], pool.by_state[2], pool.by_state[3], pool.by_state[4],
              pool.by_state[5], pool.by_state[6], pool.free_blocks);
  return pool;
}

// Let the mapping updates in flight finish. The callers only read since the
// last recovery, apart from one write, so no cleaning is running.
void settle(Load& t) {
  t.idle();
  t.env.run(5000);
}

// System pages in NAND ----------------------------------------------------------

struct SystemBlock {
  bool only_system = true;
  bool closed = false;
  bool has_checkpoint = false;
  bool has_journal = false;
  int64_t newest_sweep = -1;
  uint64_t journal_end = 0;
  uint64_t first_program = ~0ull;
};

struct SystemSurvey {
  int64_t complete_sweep = -1;
  uint64_t sweep_start = 0;
  uint64_t sweep_cycle = 0;
  size_t journal_frames = 0;
  size_t segment_frames = 0;
  size_t table_frames = 0;
  uint64_t journal_end = 0;
  std::map<uint32_t, SystemBlock> blocks;
};

SystemSurvey survey(const Env& env) {
  const NandModel& nand = env.nand;
  SystemSurvey s;
  std::set<uint32_t> keys;
  for (uint8_t type : {kPageJournal, kPageSegment, kPageBlockTable})
    for (uint32_t pfa : nand.frames_of_type(type)) {
      keys.insert((uint32_t(Pfa::die(pfa)) << 11) | uint32_t(Pfa::block(pfa)));
      const FrameInfo* info = nand.frame_info(pfa);
      if (type == kPageJournal) {
        ++s.journal_frames;
        s.journal_end = std::max(s.journal_end, info->seq + info->lfn);
      } else if (type == kPageSegment) {
        ++s.segment_frames;
      } else {
        ++s.table_frames;
        // A good frame of the last die closes its sweep
        const std::vector<Beat>* packet = nand.frame_packet(pfa);
        if (info->lfn == uint32_t(nand.config().dies - 1) && packet && int64_t(info->seq) > s.complete_sweep) {
          s.complete_sweep = int64_t(info->seq);
          s.sweep_start = (*packet)[0].field(104, 64);
          s.sweep_cycle = info->program_cycle;
        }
      }
    }

  // Classify every block that holds a system frame
  for (uint32_t key : keys) {
    SystemBlock b;
    int die = int(key >> 11);
    int block = int(key & 0x7ff);
    b.closed = nand.page_programmed(die, block, nand.config().pages - 1);
    for (int page = 0; page < nand.config().pages; ++page)
      for (int f = 0; f < kFramesPerPair; ++f) {
        const FrameInfo* info = nand.frame_info(Pfa::make(die, block, page, f >> 2, f & 3));
        if (!info) continue;
        b.first_program = std::min(b.first_program, info->program_cycle);
        if (info->type == kPageJournal) {
          b.has_journal = true;
          b.journal_end = std::max(b.journal_end, info->seq + info->lfn);
        } else if (info->type == kPageSegment || info->type == kPageBlockTable) {
          b.has_checkpoint = true;
          b.newest_sweep = std::max(b.newest_sweep, int64_t(info->seq));
        } else if (info->type != kPageEmpty) {
          b.only_system = false;
        }
      }
    s.blocks[key] = b;
  }
  return s;
}

void print_survey(const SystemSurvey& s) {
  std::printf("system pages in NAND: %zu blocks, %zu journal frames (end %llu), %zu segment frames, %zu block-table "
              "frames, newest complete sweep %lld (journal start %llu)\n",
              s.blocks.size(), s.journal_frames, (unsigned long long)s.journal_end, s.segment_frames, s.table_frames,
              (long long)s.complete_sweep, (unsigned long long)s.sweep_start);
}

// Count complete sweeps and journal frames while the test runs
class SystemWatch {
 public:
  SystemWatch(Env& env, uint64_t every) : env_(env), alive_(std::make_shared<bool>(true)) {
    std::shared_ptr<bool> alive = alive_;
    env.monitors.push_back([this, every, alive](uint64_t now) {
      if (*alive && now % every == 0) poll();
    });
  }
  ~SystemWatch() { *alive_ = false; }
  void poll() {
    SystemSurvey s = survey(env_);
    if (s.complete_sweep >= 0 && sweeps.insert(uint64_t(s.complete_sweep)).second)
      std::printf("cycle %llu: checkpoint sweep %lld complete, journal start %llu\n", (unsigned long long)env_.now(),
                  (long long)s.complete_sweep, (unsigned long long)s.sweep_start);
    for (uint32_t pfa : env_.nand.frames_of_type(kPageJournal)) {
      const FrameInfo* info = env_.nand.frame_info(pfa);
      journal_pages.insert({uint64_t(pfa >> 3), info->program_cycle});
    }
    peak_blocks = std::max(peak_blocks, s.blocks.size());
  }
  std::set<uint64_t> sweeps;
  std::set<std::pair<uint64_t, uint64_t>> journal_pages;
  size_t peak_blocks = 0;

 private:
  Env& env_;
  std::shared_ptr<bool> alive_;
};

// Each block-table frame of the newest complete sweep lists no erase count above
// the erases the NAND model saw. One more is allowed for an erase cut by reset,
// which the model does not count.
int check_block_table(Env& env, const SystemSurvey& s) {
  if (s.complete_sweep < 0) return 0;
  int faults = 0;
  int frames = 0;
  for (uint32_t pfa : env.nand.frames_of_type(kPageBlockTable)) {
    const FrameInfo* info = env.nand.frame_info(pfa);
    const std::vector<Beat>* packet = env.nand.frame_packet(pfa);
    if (int64_t(info->seq) != s.complete_sweep || !packet) continue;
    ++frames;
    int die = int(info->lfn);
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      const Beat& beat = (*packet)[2 + (2 * block) / kBeatBytes];
      uint32_t entry = uint32_t(beat.field(((2 * block) % kBeatBytes) * 8, 16));
      int count = int(entry & 0x7fff);
      int seen = env.nand.erase_count(die, block);
      if (count > seen + 1 && ++faults <= 8)
        failures().fail(strf("block table of sweep %lld: d%d/b%d erase count %d, the NAND saw %d erases",
                             (long long)s.complete_sweep, die, block, count, seen));
    }
  }
  std::printf("block table of sweep %lld: %d frames checked, %d erase counts above the NAND's\n",
              (long long)s.complete_sweep, frames, faults);
  env.check(frames == env.config.nand.dies,
            strf("sweep %lld is complete but %d of its %d block-table frames are in NAND", (long long)s.complete_sweep,
                 frames, env.config.nand.dies));
  return faults;
}

// System blocks that recovery no longer needs must be released and erased once a
// sweep completes: every checkpoint frame from two sweeps before it or older and
// every journal frame ending at or before the sweep's start position.
int check_release(Env& env, Load* t, uint64_t base, uint64_t span) {
  SystemSurvey s = survey(env);
  print_survey(s);
  check_block_table(env, s);
  if (s.complete_sweep < 0 || s.sweep_cycle < env.release_cycle) {
    std::printf("note: no sweep completed since the last reset, so the release of system blocks is not checked\n");
    return 0;
  }
  std::vector<std::pair<uint32_t, uint64_t>> stale;
  for (const auto& [key, b] : s.blocks) {
    if (!b.only_system || !b.closed || (!b.has_checkpoint && !b.has_journal)) continue;
    if (b.has_checkpoint && b.newest_sweep > s.complete_sweep - 2) continue;
    if (b.has_journal && b.journal_end > s.sweep_start) continue;
    stale.push_back({key, b.first_program});
  }
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t wait = 4 * ts.t_erase + 40000;
  std::printf("cycle %llu: %zu closed system blocks are no longer needed after sweep %lld; allowing %llu cycles for "
              "their release and erase\n",
              (unsigned long long)env.now(), stale.size(), (long long)s.complete_sweep, (unsigned long long)wait);
  uint64_t until = env.now() + wait;
  if (t)
    t->until(until, base, span, 0.5);
  else
    env.run(wait);

  // A block still holding the same first frame was never erased
  int kept = 0;
  for (const auto& [key, first] : stale) {
    int die = int(key >> 11);
    int block = int(key & 0x7ff);
    uint64_t now_first = ~0ull;
    for (int page = 0; page < env.config.nand.pages; ++page)
      for (int f = 0; f < kFramesPerPair; ++f) {
        const FrameInfo* info = env.nand.frame_info(Pfa::make(die, block, page, f >> 2, f & 3));
        if (info) now_first = std::min(now_first, info->program_cycle);
      }
    if (now_first == first && ++kept <= 8)
      failures().fail(strf("system block d%d/b%d holds only checkpoint frames from sweep %lld or older and journal up "
                           "to %llu, yet it was not erased %llu cycles after sweep %lld completed",
                           die, block, (long long)(s.complete_sweep - 2), (unsigned long long)s.sweep_start,
                           (unsigned long long)wait, (long long)s.complete_sweep));
  }
  std::printf("cycle %llu: %d of %zu unneeded system blocks still held\n", (unsigned long long)env.now(), kept,
              stale.size());
  return kept;
}

// Tests -------------------------------------------------------------------------

// Flushed data survives resets without power failure in mid-traffic
void test_flush_durable(Env& env) {
  Load t(env);
  configure = nullptr;
  int rounds = int(plusarg_number(env, "rounds", 1));
  uint64_t span = plusarg_number(env, "span", 1000);
  arm_cycle_limit(env, 3000000);
  bring_up(env);
  for (int round = 0; round < rounds; ++round) {
    uint64_t before = env.now() + env.rng.range(10000, 25000);
    std::printf("round %d: traffic over %llu frames until cycle %llu, then a flush under traffic\n", round,
                (unsigned long long)span, (unsigned long long)before);
    t.until(before, 0, span, 0.65);
    flush_in_traffic(t, 0, span, 0.65);

    // Writes after the flush may be lost, line by line
    uint64_t cut = env.now() + env.rng.range(200, 15000);
    std::printf("round %d: traffic until the reset at cycle %llu\n", round, (unsigned long long)cut);
    t.until(cut, 0, span, 0.65);
    restart(env, t, "in mid-traffic after a flush");
    t.verify("after the reset");

    // The tables in DRAM match NAND and the valid counts once the bridge is idle
    settle(t);
    check_mapping(env, "after the read-back");
  }
  report_recoveries();
}

// Register values for checkpoint tests
uint32_t ckpt_rate = 64;

void ckpt_configure(Env& env) { env.apb_write(kRegCkptRate, ckpt_rate); }

// Many journal page pairs and checkpoint sweeps across resets at random points
void test_ckpt_cycle(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 64));
  configure = ckpt_configure;
  int rounds = int(plusarg_number(env, "rounds", 2));
  uint64_t span = plusarg_number(env, "span", 1500);
  arm_cycle_limit(env, 4000000);
  bring_up(env);
  std::printf("CKPT_RATE %u, %d rounds over %llu frames\n", ckpt_rate, rounds, (unsigned long long)span);
  SystemWatch watch(env, 20000);
  std::vector<uint32_t> free_blocks;
  for (int round = 0; round < rounds; ++round) {
    uint64_t sweeps = watch.sweeps.size();
    uint64_t end = env.now() + env.rng.range(40000, 80000);
    std::printf("round %d: traffic until cycle %llu\n", round, (unsigned long long)end);
    // Flush under traffic in every second round, at a random point
    uint64_t flush_at = round % 2 == 0 ? env.rng.range(env.now(), end) : ~0ull;
    t.until(std::min(end, flush_at), 0, span, 0.6);
    if (flush_at < end) {
      flush_in_traffic(t, 0, span, 0.6);
      t.until(env.now() + env.rng.range(1000, 20000), 0, span, 0.6);
    }
    t.until(end, 0, span, 0.6);
    watch.poll();
    std::printf("round %d: %zu sweeps complete so far (%llu this round), %zu journal pages seen\n", round,
                watch.sweeps.size(), (unsigned long long)(watch.sweeps.size() - sweeps), watch.journal_pages.size());
    restart(env, t, "at a random point of the traffic");
    t.verify("after the reset");
    settle(t);
    PoolView pool = check_mapping(env, "after the read-back");
    free_blocks.push_back(pool.free_blocks);
    check_release(env, &t, 0, span);
  }

  // Summary of the journal and checkpoint activity
  watch.poll();
  std::printf("result: %zu checkpoint sweeps complete, %zu journal pages seen, at most %zu blocks held system pages\n",
              watch.sweeps.size(), watch.journal_pages.size(), watch.peak_blocks);
  std::printf("FREE_BLOCKS per round:");
  for (uint32_t f : free_blocks) std::printf(" %u", f);
  std::printf("\n");
  report_recoveries();
  env.check(watch.sweeps.size() >= 3,
            strf("only %zu checkpoint sweeps completed, so the test did not reach several sweeps", watch.sweeps.size()));
  env.check(watch.journal_pages.size() >= 16,
            strf("only %zu journal pages seen, so the test did not reach many journal page pairs",
                 watch.journal_pages.size()));
  uint32_t dies = uint32_t(env.config.nand.dies);
  for (size_t r = 1; r < free_blocks.size(); ++r)
    env.check(free_blocks[r] + dies >= free_blocks[0],
              strf("FREE_BLOCKS fell from %u after round 0 to %u after round %zu", free_blocks[0], free_blocks[r], r));
}

// Power failure with dirty data after several sweeps, then a reset without drain
void test_recovery_after_drain_ckpt(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 64));
  configure = [](Env& e) {
    ckpt_configure(e);
    e.set_drain_budget(1024);
  };
  uint64_t span = plusarg_number(env, "span", 1500);
  uint64_t want_sweeps = plusarg_number(env, "sweeps", 3);
  arm_cycle_limit(env, 3000000);
  bring_up(env);
  SystemWatch watch(env, 20000);

  // Traffic without flushes until the sweeps complete
  uint64_t start = env.now();
  while (watch.sweeps.size() < want_sweeps) {
    if (env.now() - start > 2000000) throw TestFailure(strf("only %zu sweeps completed in 2,000,000 cycles", watch.sweeps.size()));
    t.until(env.now() + 20000, 0, span, 0.6);
  }
  std::printf("cycle %llu: %zu sweeps complete, %zu journal pages seen\n", (unsigned long long)env.now(),
              watch.sweeps.size(), watch.journal_pages.size());

  // Dirty data and requests in flight at the power failure
  t.until(env.now() + env.rng.range(2000, 20000), 0, span, 0.8);
  uint32_t dirty = env.apb_read(kRegDirtyFrames);
  std::printf("cycle %llu: power_fail with %u dirty frames, %d reads and %d writes outstanding\n",
              (unsigned long long)env.now(), dirty, env.host.outstanding_reads(), env.host.outstanding_writes());
  env.check(dirty > 0, "no dirty frame at the power failure, so the drain carries nothing");
  env.raise_power_fail();
  uint64_t bound = env.drain_bound();
  uint64_t took = env.wait_drain(bound * 2 + 20000);
  std::printf("drain took %llu cycles, bound %llu for D 1024\n", (unsigned long long)took, (unsigned long long)bound);
  defer_check(took <= bound, strf("drain took %llu cycles, bound %llu", (unsigned long long)took, (unsigned long long)bound));
  env.run(20);
  restart(env, t, "after the drain");
  t.verify("after the drain and recovery");
  settle(t);
  check_mapping(env, "after the drain");

  // A reset without drain keeps the state of the last persistence point
  restart(env, t, "without drain after the recovery");
  t.verify("after the reset without drain");
  settle(t);
  check_mapping(env, "after the reset without drain");
  check_release(env, nullptr, 0, 0);
  report_recoveries();
  finish(env);
}

// Power failure in the first cycles after a reset and at points inside recovery
void test_power_fail_early(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 256));
  configure = [](Env& e) {
    ckpt_configure(e);
    e.set_drain_budget(1024);
  };
  uint64_t span = plusarg_number(env, "span", 600);
  size_t cases = size_t(plusarg_number(env, "cases", 3));
  arm_cycle_limit(env, plusarg_number(env, "limit", 8000000));
  bring_up(env);
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t reset_bound = (4096 / 128 + 2) * ts.t_program + 5000;

  // Make state durable both ways: a flush, then writes left for a drain
  t.until(env.now() + 30000, 0, span, 0.7);
  t.idle();
  env.flush(long_wait(env));
  t.until(env.now() + 10000, 0, span, 0.7);
  env.raise_power_fail();
  uint64_t took = env.wait_drain(2 * env.drain_bound() + 20000);
  std::printf("drain took %llu cycles, bound %llu for D 1024\n", (unsigned long long)took,
              (unsigned long long)env.drain_bound());
  defer_check(took <= env.drain_bound(),
              strf("drain took %llu cycles, bound %llu", (unsigned long long)took, (unsigned long long)env.drain_bound()));
  env.run(20);
  restart(env, t, "after the first drain");
  t.verify("after the first drain");
  uint64_t ordinary = std::max<uint64_t>(env.last_recovery, 64);

  // Each cut recovery stops, and the next one reaches the same state. The
  // first cases of the list spread over the whole recovery.
  std::vector<uint64_t> points;
  auto at = [&](double share) { return uint64_t(double(ordinary) * share); };
  for (uint64_t point : {uint64_t(0), at(0.3), at(0.9), uint64_t(3), uint64_t(40), at(0.6), uint64_t(1), at(0.99),
                         uint64_t(2), at(0.1), uint64_t(5), at(0.8), uint64_t(9)})
    points.push_back(point);
  points.resize(std::min(cases, points.size()));
  int round = 0;
  for (uint64_t point : points) {
    if (round % 4 == 3) {
      t.until(env.now() + env.rng.range(2000, 8000), 0, span, 0.7);
      t.idle();
      env.flush(long_wait(env));
    }
    std::printf("case %d: reset, then power_fail %llu cycles after reset release (an ordinary recovery took %llu)\n",
                round, (unsigned long long)point, (unsigned long long)ordinary);
    std::shared_ptr<HostTxn> probe;
    env.reset([&] { probe = env.host.read(t.id(), Load::addr(*t.lfns.begin(), 0), 2); });
    env.run(point);
    if (probe->ordered)
      std::printf("note: case %d: the port opened before the power failure, so this case cuts no recovery\n", round);
    env.raise_power_fail();
    uint64_t stop = env.wait_drain(2 * reset_bound + 20000);
    std::printf("case %d: drain_done %llu cycles after power_fail\n", round, (unsigned long long)stop);
    defer_check(stop <= reset_bound, strf("drain_done %llu cycles after a power failure in recovery, bound %llu for D 4096",
                                          (unsigned long long)stop, (unsigned long long)reset_bound));
    env.run(20);
    restart(env, t, "after a cut recovery");
    t.verify("after the cut recovery");
    ++round;
  }
  settle(t);
  check_mapping(env, "after the cut recoveries");
  report_recoveries();
  finish(env);
}

// Recovery time at a high logical fill
void test_recovery_fill(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 1024));
  configure = nullptr;
  uint64_t percent = plusarg_number(env, "fill_percent", 90);
  uint64_t every = plusarg_number(env, "check_every", 1);
  uint64_t frames = env.config.logical_frames * percent / 100;
  arm_cycle_limit(env, plusarg_number(env, "limit", 60000000));
  bring_up(env);
  std::printf("recovery time: %llu of %llu logical frames written (%llu %%), one line each\n",
              (unsigned long long)frames, (unsigned long long)env.config.logical_frames, (unsigned long long)percent);

  // Data never goes stale here, so GC stays off and the host reserve is lowered for the fill
  configure = [](Env& e) {
    e.apb_write(kRegCtrl, 0);
    e.apb_write(kRegGcReserve, 2);
    e.apb_write(kRegFrameHigh, 64);
    ckpt_configure(e);
  };
  configure(env);
  for (uint64_t lfn = 0; lfn < frames; ++lfn) {
    t.write_line(lfn, int(lfn % 64));
    if (lfn % 10000 == 9999)
      std::printf("cycle %llu: %llu frames written, NAND %llu programs\n", (unsigned long long)env.now(),
                  (unsigned long long)(lfn + 1), (unsigned long long)env.nand.programs);
  }
  t.idle();
  env.flush(10 * long_wait(env));
  env.run(5000);
  print_survey(survey(env));
  std::printf("cycle %llu: NAND %llu page pairs programmed, FREE_BLOCKS %u\n", (unsigned long long)env.now(),
              (unsigned long long)env.nand.programs, env.apb_read(kRegFreeBlocks));

  // Two resets: right after the flush, and in mid-traffic after more writes
  for (int pass = 0; pass < 2; ++pass) {
    if (pass == 1) {
      for (uint64_t i = 0; i < 2000; ++i) t.write_line(env.rng.below(frames), int(env.rng.below(64)));
      env.run(env.rng.range(100, 3000));
    }
    restart(env, t, pass == 0 ? "after the fill and a flush" : "in mid-traffic after more writes");

    // Read back one line of every checked frame and every 64th frame whole
    uint64_t checked = env.ref.checked_beats;
    uint64_t reads = 0;
    for (uint64_t lfn = 0; lfn < frames; lfn += every) {
      t.room();
      if (lfn % 64 == 0)
        env.host.read(t.id(), lfn << 12, kBeatsPerFrame);
      else
        env.host.read(t.id(), (lfn << 12) | ((lfn % 64) << 6), 2);
      ++reads;
      if (reads % 10000 == 0)
        std::printf("cycle %llu: %llu frames read back\n", (unsigned long long)env.now(), (unsigned long long)reads);
    }
    t.idle();
    std::printf("cycle %llu: %llu beats read back and checked\n", (unsigned long long)env.now(),
                (unsigned long long)(env.ref.checked_beats - checked));
    env.check(env.ref.checked_beats > checked, "no beat was read back");
    settle(t);
    check_mapping(env, "after recovery at high fill");
  }
  const Recovery& a = recoveries[recoveries.size() - 2];
  const Recovery& b = recoveries.back();
  std::printf("recovery time result at %llu %% fill: RECOVERY_CYCLES %u and %u, port open %llu and %llu cycles after "
              "reset release\n",
              (unsigned long long)percent, a.cycles, b.cycles, (unsigned long long)a.open, (unsigned long long)b.open);
  report_recoveries();
}

TestRegistrar flush_durable({"flush_durable", "Persistence flush; Reset", false, test_flush_durable});
TestRegistrar ckpt_cycle({"ckpt_cycle", "Journal and checkpoints; Reset", false, test_ckpt_cycle});
TestRegistrar recovery_after_drain_ckpt({"recovery_after_drain_ckpt", "Power failure; Journal and checkpoints; Reset",
                                         false, test_recovery_after_drain_ckpt});
TestRegistrar power_fail_early({"power_fail_early", "Power failure; Reset", false, test_power_fail_early});
TestRegistrar recovery_fill({"recovery_fill", "Reset; Counters", false, test_recovery_fill});

}  // namespace
}  // namespace iol
