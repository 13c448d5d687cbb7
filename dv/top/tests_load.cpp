// Top-level tests of read hits under load

#include "hit_timing.h"
#include "tests.h"

namespace iol {
namespace {

constexpr size_t kLoadFrames = 32;
constexpr int kWriteBeats = 16;
constexpr size_t kLogDepth = 16384;

// One read of the load, with the lines it touches
struct LoadRead {
  uint64_t lfn = 0;
  uint64_t addr = 0;
  int beats = 1;
  int burst = kBurstIncr;
  int kind = 0;
  std::vector<uint64_t> lines;
};

// Draws the next read of a kind from the frames
using ReadShape = std::function<LoadRead(Rng&, uint64_t lfn)>;

struct LoadKind {
  const char* name;
  ReadShape shape;
};

// How a load is offered and judged
struct LoadPlan {
  size_t depth = 64;
  double issue_chance = 1.0;
  int reads = 600;
  bool timed = true;
};

struct InFlightRead {
  LoadRead read;
  std::shared_ptr<HostTxn> txn;
  int index = 0;
};

// Shape of an INCR or WRAP read at a beat of a frame
LoadRead shaped(uint64_t lfn, int first_beat, int beats, int burst) {
  LoadRead r;
  r.lfn = lfn;
  r.addr = (lfn << 12) | (uint64_t(first_beat) << 5);
  r.beats = beats;
  r.burst = burst;
  std::set<uint64_t> lines;
  for (uint64_t a : RefModel::beat_addresses(r.addr, beats, 5, burst)) lines.insert(a >> 6);
  r.lines.assign(lines.begin(), lines.end());
  return r;
}

// Random line of a frame at one of its beats
int line_beat(Rng& rng, int half) { return 2 * int(rng.below(64)) + half; }

class Load {
 public:
  explicit Load(Env& e) : env(e) {}

  Env& env;
  std::vector<uint64_t> frames;
  std::map<uint64_t, uint64_t> cache_frame;

  uint64_t long_wait() const { return 50 * env.config.watchdog; }

  // Write the frames whole in 16-beat INCR bursts, wait for every B, then 2,000 cycles
  void write_frames() {
    frames = random_frames(env, kLoadFrames);
    std::printf("cycle %llu: writing %zu frames whole in %d-beat bursts\n", (unsigned long long)env.now(),
                frames.size(), kWriteBeats);
    uint32_t id = 0;
    for (uint64_t lfn : frames)
      for (int beat = 0; beat < kBeatsPerFrame; beat += kWriteBeats) {
        env.wait_until([&] { return env.host.pending() < 16; }, long_wait(), "room in the host queue");
        env.host.write_random(id++ % 16, (lfn << 12) | (uint64_t(beat) << 5), kWriteBeats, env.rng, false);
      }
    env.wait_host_idle(long_wait());
    env.run(2000);
    std::printf("cycle %llu: every B taken and 2,000 cycles passed\n", (unsigned long long)env.now());
  }

  // Find the cache frame of each frame from one lone read, so that reads in flight together are told
  // apart by their DRAM frame
  void find_cache_frames() {
    std::set<uint64_t> seen;
    for (uint64_t lfn : frames) {
      auto txn = env.host.read(0, lfn << 12, 1);
      env.wait_host_idle(long_wait());
      const DramRead* served = line_read(env, *txn);
      env.check(served != nullptr,
                strf("LFN %llu: no host-class DRAM read of the cache served a lone read", (unsigned long long)lfn));
      env.throw_if_failed();
      uint64_t frame = served->addr & ~0xfffull;
      env.check(seen.insert(frame).second,
                strf("LFN %llu: cache frame %09llx already seen for another frame", (unsigned long long)lfn,
                     (unsigned long long)frame));
      cache_frame[lfn] = frame;
    }
    std::printf("cycle %llu: cache frames of the %zu frames found from one read each\n",
                (unsigned long long)env.now(), frames.size());
  }

  // Run one load of the given kinds and judge every read; returns the reads over the bound
  int run(const char* title, const std::vector<LoadKind>& kinds, const LoadPlan& plan);

  // Note a failed check of a load, to be raised once every load has run
  void expect(bool ok, const std::string& what) {
    if (ok) return;
    std::printf("CHECK FAILED: %s\n", what.c_str());
    problems.push_back(what);
  }

  // Raise the first failed check of the loads
  void judge() { env.check(problems.empty(), problems.empty() ? "" : problems.front()); }

  std::vector<std::string> problems;
  std::string first_wrong;
};

// Count host AR cycles with ARVALID, and those without ARREADY, while it lives
class ArWatch {
 public:
  explicit ArWatch(Env& e) : env_(e) {
    env_.monitors.push_back([this](uint64_t) {
      if (!env_.pins.host.arvalid) return;
      ++valid;
      waits += !env_.pins.host.arready;
    });
    slot_ = env_.monitors.size() - 1;
  }
  ~ArWatch() {
    if (slot_ < env_.monitors.size()) env_.monitors[slot_] = [](uint64_t) {};
  }
  uint64_t valid = 0;
  uint64_t waits = 0;

 private:
  Env& env_;
  size_t slot_ = 0;
};

// Drop the read callback of a load when it ends, also when a check stops the test
struct ReadDoneGuard {
  Env& env;
  ~ReadDoneGuard() { env.host.on_read_done = nullptr; }
};

int Load::run(const char* title, const std::vector<LoadKind>& kinds, const LoadPlan& plan) {
  Rng& rng = env.rng;
  const uint32_t ids = uint32_t(2 * plan.depth);
  std::vector<Stats> stats;
  std::vector<int> late(kinds.size(), 0);
  std::vector<int64_t> worst_ar(kinds.size(), 0);
  for (const auto& k : kinds) stats.push_back(Stats{k.name});
  Stats all{"all hits"};

  // Note the first read with a beat that the reference model refused. The refusal stops the test at
  // the end of its cycle, so no later read is judged.
  int seen_failures = failures().count();
  int done_reads = 0;
  ReadDoneGuard guard{env};
  env.host.on_read_done = [&](HostTxn& t) {
    ++done_reads;
    if (failures().count() == seen_failures || !first_wrong.empty()) return;
    first_wrong = strf("read %d to complete in the load, at %llx (%d beats, ID %u), AR at cycle %llu, last beat at "
                       "cycle %llu",
                       done_reads, (unsigned long long)t.burst.addr, t.burst.beats, t.burst.id,
                       (unsigned long long)t.ordered, (unsigned long long)t.done);
    std::printf("wrong data: %s\n", first_wrong.c_str());
  };
  ArWatch ar(env);

  uint64_t host_nand_reads = env.nand.host_reads;
  uint64_t checked = env.ref.checked_beats;
  uint64_t switches = env.dram.interleave_switches;
  uint64_t dram_reads = env.dram.read_bursts;
  uint64_t beats = 0;
  int issued = 0;
  int unmatched = 0;
  int ambiguous = 0;
  int not_first = 0;
  int log_short = 0;
  int max_outstanding = 0;
  int64_t worst_seen = -1000000;
  std::string worst_text;
  std::vector<InFlightRead> flights;
  std::set<uint32_t> busy_ids;
  std::set<uint64_t> busy_lines;
  std::printf("cycle %llu: %s, %d reads, up to %zu in flight, AR offered with chance %.2f per cycle\n",
              (unsigned long long)env.now(), title, plan.reads, plan.depth, plan.issue_chance);
  uint64_t start = env.now();
  while (issued < plan.reads || !flights.empty()) {
    // Offer a read on a free ID and free lines, keeping the AR channel fed
    bool offer = issued < plan.reads && flights.size() < plan.depth && env.host.pending() < 2 &&
                 rng.chance(plan.issue_chance);
    for (int attempt = 0; offer && attempt < 64; ++attempt) {
      int kind = int(rng.below(kinds.size()));
      LoadRead r = kinds[size_t(kind)].shape(rng, frames[rng.below(frames.size())]);
      r.kind = kind;
      bool free = true;
      for (uint64_t line : r.lines) free &= !busy_lines.count(line);
      if (!free) continue;
      std::vector<uint32_t> free_ids;
      for (uint32_t id = 0; id < ids; ++id)
        if (!busy_ids.count(id)) free_ids.push_back(id);
      uint32_t id = free_ids[rng.below(free_ids.size())];
      InFlightRead f;
      f.read = r;
      f.txn = env.host.read(id, r.addr, r.beats, r.burst);
      f.index = issued++;
      busy_ids.insert(id);
      for (uint64_t line : r.lines) busy_lines.insert(line);
      flights.push_back(f);
      break;
    }

    env.step();
    if (env.now() - start > long_wait())
      throw TestFailure(strf("%zu reads still in flight after %llu cycles", flights.size(),
                             (unsigned long long)long_wait()));
    max_outstanding = std::max(max_outstanding, env.host.outstanding_reads());

    // Judge every read whose last beat has come
    for (size_t n = 0; n < flights.size();) {
      if (!flights[n].txn->done) {
        ++n;
        continue;
      }
      InFlightRead f = flights[n];
      flights.erase(flights.begin() + long(n));
      const HostTxn& t = *f.txn;
      busy_ids.erase(t.burst.id);
      for (uint64_t line : f.read.lines) busy_lines.erase(line);
      beats += uint64_t(f.read.beats);
      if (!plan.timed) continue;

      // The log must still hold every DRAM read whose first beat came after this host AR
      if (env.dram.read_log.size() >= env.dram.read_log_limit && env.dram.read_log.front().first_valid > t.ordered) {
        ++log_short;
        continue;
      }

      // Take the host-class reads of its cache frame that cover its first beat inside the window,
      // and time the hit against the longest, so that a wrong match can only favour the design
      uint64_t frame = cache_frame.at(f.read.lfn);
      uint64_t offset = t.burst.addr & 0xfe0u;
      const DramRead* served = nullptr;
      int matches = 0;
      for (const auto& r : env.dram.read_log) {
        if (!inside(r, t) || !in_cache_region(r) || ((r.id >> (kDramIdBits - 1)) & 1)) continue;
        if ((r.addr & ~0xfffull) != frame) continue;
        uint64_t low = r.addr & 0xfffu;
        if (offset < low || offset >= low + uint64_t(r.beats) * kBeatBytes) continue;
        ++matches;
        if (!served || dram_latency(r) > dram_latency(*served)) served = &r;
      }
      if (!served) {
        if (++unmatched <= 4)
          std::printf("read %d at %llx: no host-class DRAM read of its cache frame served its first beat\n", f.index,
                      (unsigned long long)t.burst.addr);
        continue;
      }
      ambiguous += matches > 1;
      not_first += (served->addr & 0xfffu) != offset;
      int64_t extra = host_latency(t) - dram_latency(*served);
      int64_t ar_delay = int64_t(served->accepted - t.ordered);
      size_t kind = size_t(f.read.kind);
      stats[kind].add(extra);
      all.add(extra);
      worst_ar[kind] = std::max(worst_ar[kind], ar_delay);
      std::string text = strf("read %d at %llx (%s, %d in flight at its end): host AR %llu first R %llu, DRAM read "
                              "ID %u at %09llx AR %+lld first R %+lld, %lld beyond",
                              f.index, (unsigned long long)t.burst.addr, kinds[kind].name, int(flights.size()) + 1,
                              (unsigned long long)t.ordered, (unsigned long long)t.first_valid, served->id,
                              (unsigned long long)served->addr, (long long)ar_delay,
                              (long long)(int64_t(served->first_valid) - int64_t(t.ordered)), (long long)extra);
      if (extra > worst_seen) {
        worst_seen = extra;
        worst_text = text;
      }
      if (extra > kHitBound && ++late[kind] <= 4) std::printf("%s\n", text.c_str());
    }
  }
  checked = env.ref.checked_beats - checked;
  switches = env.dram.interleave_switches - switches;
  dram_reads = env.dram.read_bursts - dram_reads;

  // Report and judge
  std::printf("cycle %llu: %s: %d reads in %llu cycles, up to %d outstanding, ARVALID in %llu cycles of which "
              "%llu without ARREADY, %llu DRAM reads, %llu switches between bursts\n",
              (unsigned long long)env.now(), title, plan.reads, (unsigned long long)(env.now() - start),
              max_outstanding, (unsigned long long)ar.valid, (unsigned long long)ar.waits,
              (unsigned long long)dram_reads, (unsigned long long)switches);
  int over = 0;
  if (plan.timed) {
    for (size_t k = 0; k < kinds.size(); ++k) {
      print_kind(stats[k], late[k]);
      std::printf("%s: latest DRAM read of a first beat %lld cycles after the host AR\n", kinds[k].name,
                  (long long)worst_ar[k]);
      over += late[k];
      expect(stats[k].count > 0, strf("%s: no read of %s was timed", title, kinds[k].name));
    }
    print_kind(all, over);
    std::printf("%d hits matched more than one DRAM read and were timed against the longest, %d were served by a "
                "DRAM read that starts before their first beat\n",
                ambiguous, not_first);
    if (!worst_text.empty()) std::printf("worst hit: %s\n", worst_text.c_str());
    expect(over == 0, strf("%s: %d of %d hits exceeded the bound of %lld cycles, worst %lld", title, over, plan.reads,
                           (long long)kHitBound, (long long)all.worst));
    expect(unmatched == 0, strf("%s: %d reads had no host-class DRAM read of their cache frame for the first beat",
                                title, unmatched));
    expect(log_short == 0,
           strf("%s: %d reads could not be timed, the DRAM read log was too short", title, log_short));
  }
  std::printf("%s: %llu of %llu read beats checked against the reference model\n", title, (unsigned long long)checked,
              (unsigned long long)beats);
  expect(checked == beats, strf("%s: %llu of %llu read beats checked against the reference model", title,
                                (unsigned long long)checked, (unsigned long long)beats));
  uint64_t misses = env.nand.host_reads - host_nand_reads;
  std::printf("%s: %llu host-class NAND reads\n", title, (unsigned long long)misses);
  expect(misses == 0, strf("%s: %llu host-class NAND reads during the hits, every read should hit", title,
                           (unsigned long long)misses));
  return over;
}

// Answer DRAM reads as timing_dram does, after 10 cycles up to the given latency, with no limit on
// the reads outstanding so that AR never stalls
void load_dram(Env& env, double interleave, int latency_max) {
  timing_dram(env, interleave);
  env.dram.config().latency_max = latency_max;
  env.dram.config().max_reads = 1 << 20;
}

// Bring the bridge up with the frames written and their cache frames known
void prepare(Load& load) {
  load.env.dram.read_log_limit = kLogDepth;
  bring_up(load.env);
  load.write_frames();
  load.find_cache_frames();
}

// One-beat reads of beat 1 and beat 0, and 64-byte reads of whole lines
const LoadKind kOneBeatHigh{"one beat from beat 1",
                            [](Rng& rng, uint64_t lfn) { return shaped(lfn, line_beat(rng, 1), 1, kBurstIncr); }};
const LoadKind kOneBeatLow{"one beat from beat 0",
                           [](Rng& rng, uint64_t lfn) { return shaped(lfn, line_beat(rng, 0), 1, kBurstIncr); }};
const LoadKind kWholeLine{"whole line",
                          [](Rng& rng, uint64_t lfn) { return shaped(lfn, line_beat(rng, 0), 2, kBurstIncr); }};

// Back-to-back hits of one kind at a time, 64 in flight at most
void back_to_back(Env& env, double interleave, const std::vector<std::pair<const char*, LoadKind>>& loads) {
  Load load(env);
  prepare(load);
  load_dram(env, interleave, 40);
  LoadPlan plan;
  plan.reads = int(plusarg_number(env, "reads", 600));

  // Run every load, or with +load=n only the nth, each after 2,000 quiet cycles
  size_t only = size_t(plusarg_number(env, "load", 0));
  uint64_t switches = env.dram.interleave_switches;
  int over = 0;
  for (size_t n = 0; n < loads.size(); ++n) {
    if (only && only != n + 1) continue;
    over += load.run(loads[n].first, {loads[n].second}, plan);
    env.run(2000);
  }
  std::printf("%d hits over the bound in all loads\n", over);
  if (interleave > 0.0)
    load.expect(env.dram.interleave_switches > switches, "the DRAM never interleaved beats of different bursts");
  load.judge();
}

void test_hit_load_whole(Env& env) {
  back_to_back(env, 0.0,
               {{"one-beat reads of beat 1", kOneBeatHigh},
                {"one-beat reads of beat 0", kOneBeatLow},
                {"reads of whole lines", kWholeLine}});
}

// Run whole lines, then single beats
void test_hit_load_interleave(Env& env) {
  back_to_back(env, 0.5,
               {{"reads of whole lines", kWholeLine},
                {"one-beat reads of beat 0", kOneBeatLow},
                {"one-beat reads of beat 1", kOneBeatHigh}});
}

// Hits of every shape inside one frame at a low rate
void test_hit_load_shapes(Env& env) {
  Load load(env);
  prepare(load);
  load_dram(env, 0.0, 40);
  std::vector<LoadKind> kinds = {
      kOneBeatLow,
      kOneBeatHigh,
      {"two-beat INCR from beat 0",
       [](Rng& rng, uint64_t lfn) { return shaped(lfn, line_beat(rng, 0), 2, kBurstIncr); }},
      {"two-beat INCR from beat 1",
       [](Rng& rng, uint64_t lfn) { return shaped(lfn, 2 * int(rng.below(63)) + 1, 2, kBurstIncr); }},
      {"two-beat WRAP from beat 1",
       [](Rng& rng, uint64_t lfn) { return shaped(lfn, line_beat(rng, 1), 2, kBurstWrap); }},
      {"four-beat WRAP", [](Rng& rng, uint64_t lfn) { return shaped(lfn, int(rng.below(128)), 4, kBurstWrap); }},
      {"three-beat INCR", [](Rng& rng, uint64_t lfn) { return shaped(lfn, int(rng.below(126)), 3, kBurstIncr); }},
      {"four-beat INCR", [](Rng& rng, uint64_t lfn) { return shaped(lfn, int(rng.below(125)), 4, kBurstIncr); }},
  };
  LoadPlan plan;
  plan.depth = 16;
  plan.issue_chance = 0.1;
  plan.reads = int(plusarg_number(env, "reads", 600));
  load.run("hits of every shape", kinds, plan);
  load.judge();
}

// One-beat reads of either beat under a slow interleaving DRAM, checked for data only
void test_stale_slot(Env& env) {
  Load load(env);
  prepare(load);
  load_dram(env, 0.5, 200);
  LoadPlan plan;
  plan.timed = false;
  plan.reads = int(plusarg_number(env, "reads", 2000));
  load.run("one-beat reads of either beat", {kOneBeatLow, kOneBeatHigh}, plan);
  load.judge();
}

// Register every test of this file
static TestRegistrar hit_load_whole({"hit_load_whole", "Latency and bandwidth", false, test_hit_load_whole});
static TestRegistrar hit_load_interleave({"hit_load_interleave", "Latency and bandwidth; DRAM AXI4 master", false,
                                          test_hit_load_interleave});
static TestRegistrar hit_load_shapes({"hit_load_shapes", "Latency and bandwidth", false, test_hit_load_shapes});
static TestRegistrar stale_slot({"stale_slot", "Outstanding requests and ordering; DRAM AXI4 master", false,
                                 test_stale_slot});

}  // namespace
}  // namespace iol
