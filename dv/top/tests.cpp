// Top-level tests

#include "tests.h"

#include <algorithm>
#include <cmath>

#include "miss_bound.h"

namespace iol {

namespace {

// Test helpers over one environment
class Ctx {
 public:
  explicit Ctx(Env& e, std::vector<uint32_t> id_set = {0, 1, 2, 3, 5, 17, 128, 255}) : env(e), ids(std::move(id_set)) {}

  Env& env;
  std::vector<uint32_t> ids;
  std::set<uint64_t> lfns;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }

  // Keep the request queue short so requests enter in test order
  void room(size_t limit = 16) {
    env.wait_until([&] { return env.host.pending() < limit; }, 50 * env.config.watchdog, "room in the host queue");
  }

  std::map<uint64_t, uint64_t> written;

  // Record the lines of a frame that a write touched
  void note(uint64_t lfn, const std::shared_ptr<HostTxn>& txn) {
    note_written_lines(written, lfn, int((txn->burst.addr >> 5) & 127), txn->burst.beats);
  }

  std::shared_ptr<HostTxn> write_line(uint64_t lfn, int line, bool partial = false) {
    room();
    lfns.insert(lfn);
    auto txn = env.host.write_random(id(), addr(lfn, line), 2, rng(), partial);
    note(lfn, txn);
    return txn;
  }
  std::shared_ptr<HostTxn> write_frame(uint64_t lfn) {
    room();
    lfns.insert(lfn);
    auto txn = env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
    note(lfn, txn);
    return txn;
  }
  std::shared_ptr<HostTxn> read_line(uint64_t lfn, int line) {
    room();
    return env.host.read(id(), addr(lfn, line), 2);
  }
  std::shared_ptr<HostTxn> read_frame(uint64_t lfn) {
    room();
    return env.host.read(id(), addr(lfn, 0), kBeatsPerFrame);
  }

  void idle(uint64_t limit = 0) { env.wait_host_idle(limit ? limit : 50 * env.config.watchdog); }

  // Read back every frame the test wrote, or with +whole_reads that many whole
  // frames spread over them and one random line of each of the others
  void verify(const char* what) {
    if (plusarg_flag(env, "written_reads"))
      verify_written(what);
    else
      read_back_sampled(env, *this, lfns, what);
  }

  // Read +written_reads whole frames spread over the written ones, and the written
  // lines of the others. A frame written whole gives one random line, and a frame
  // with no record of its lines is read whole.
  void verify_written(const char* what) {
    size_t whole = size_t(plusarg_number(env, "written_reads", 0));
    size_t every = whole && lfns.size() > whole ? lfns.size() / whole : 1;
    std::printf("cycle %llu: reading back %zu frames, every %zu-th whole and the written lines of the others (%s)\n",
                (unsigned long long)env.now(), lfns.size(), every, what);
    uint64_t before = env.ref.checked_beats;
    uint64_t beats = 0;
    size_t index = 0;
    size_t whole_frames = 0;
    for (uint64_t lfn : lfns) {
      auto it = written.find(lfn);
      if (index++ % every == 0 || it == written.end()) {
        read_frame(lfn);
        beats += kBeatsPerFrame;
        ++whole_frames;
        continue;
      }

      // Read a frame written whole at one line, and the others by runs of written lines
      uint64_t mask = it->second;
      if (mask == ~0ull) {
        read_line(lfn, int(rng().below(64)));
        beats += 2;
        continue;
      }
      beats += read_written_runs(env, *this, lfn, mask);
    }
    idle();
    uint64_t checked = env.ref.checked_beats - before;
    std::printf("cycle %llu: %zu whole frames and %llu beats in all read back, %llu checked\n",
                (unsigned long long)env.now(), whole_frames, (unsigned long long)beats, (unsigned long long)checked);
    env.check(checked == beats,
              strf("%llu beats checked, %llu read", (unsigned long long)checked, (unsigned long long)beats));
  }

  // Write one line of many other frames so the cache drops older ones
  void displace(uint64_t base, int count) {
    std::printf("cycle %llu: displacing the cache with %d frames from LFN %llu\n", (unsigned long long)env.now(), count,
                (unsigned long long)base);
    for (int i = 0; i < count; ++i) {
      room();
      env.host.write_random(id(), addr(base + uint64_t(i), int(rng().below(64))), 2, rng(), false);
    }
    idle();
  }

  uint64_t random_lfn(uint64_t span) { return rng().below(span); }
};

// DRAM AXI ID width of the test builds (the top level's default)
constexpr int kDramIdBits = 8;

// Cycles a read took beyond the DRAM read that served it, a host-class read (ID top bit clear)
int64_t hit_extra(Env& env, const HostTxn& t) {
  int64_t total = int64_t(t.first_valid - t.ordered);
  const auto& reads = env.dram.recent_reads;
  const auto& ids = env.dram.recent_read_ids;
  for (size_t k = reads.size(); k-- > 0;) {
    if ((ids[k] >> (kDramIdBits - 1)) & 1) continue;
    if (reads[k].first >= t.ordered && reads[k].second <= t.first_valid)
      return total - int64_t(reads[k].second - reads[k].first);
  }
  return total;
}

void bring_up(Env& env) {
  bool geometry = plusarg_flag(env, "dies");
  if (geometry && env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  if (geometry) check_geometry(env);
}

// Host read latency less the DRAM latency
struct LatencyStats {
  std::map<int64_t, uint64_t> histogram;
  uint64_t count = 0;
  int64_t worst = -1000000;
  double total = 0;
  void add(int64_t value) {
    ++count;
    ++histogram[value];
    worst = std::max(worst, value);
    total += double(value);
  }
  double mean() const { return count ? total / double(count) : 0.0; }
  void print(const char* what) const {
    std::printf("%s:", what);
    for (const auto& [value, n] : histogram) std::printf(" %lld:%llu", (long long)value, (unsigned long long)n);
    std::printf("\n");
  }
};

// Register checks ------------------------------------------------------------

void test_smoke(Env& env) {
  Ctx t(env);
  bring_up(env);
  uint32_t id = env.apb_read(kRegId);
  env.check(id == 0x494f4c31u, strf("ID reads %08x", id));
  uint32_t version = env.apb_read(kRegVersion);
  env.check(version == 0x00010000u, strf("VERSION reads %08x", version));

  // Write a few lines and read them back
  for (int i = 0; i < 4; ++i) t.write_line(uint64_t(i) * 37 + 1, i * 5);
  t.idle();
  for (int i = 0; i < 4; ++i) t.read_line(uint64_t(i) * 37 + 1, i * 5);
  t.idle();
  env.check(env.host.reads_done == 4 && env.host.writes_done == 4, "smoke traffic incomplete");
}

void test_regs(Env& env) {
  bring_up(env);

  // Collect every mismatch, then fail once
  std::vector<std::string> errors;
  auto check = [&errors](bool ok, const std::string& what) {
    if (!ok) errors.push_back(what);
  };
  struct Reset {
    uint32_t addr;
    uint32_t value;
  };
  const Reset resets[] = {
      {kRegId, 0x494f4c31u},       {kRegVersion, 0x00010000u},   {kRegCtrl, 1},
      {kRegIrqStatus, 0},          {kRegIrqEnable, 0},           {kRegFrameBudget, 4096},
      {kRegFrameHigh, 3584},       {kRegLineBudget, 163840},     {kRegLineHigh, 143360},
      {kRegGcLow, 8},              {kRegGcHigh, 16},             {kRegGcReserve, 4},
      {kRegWearDelta, 256},        {kRegRetryLimit, 7},          {kRegCkptRate, 1024},
      {kRegBaseL2p, 0},            {kRegBaseP2l, 0x00080000u},   {kRegBaseCache, 0x00100000u},
      {kRegBaseStaging, 0x00108000u}, {kRegBaseJournal, 0x00108200u}, {kRegBasePoison, 0x00108400u},
      {kRegDirtyFrames, 0},        {kRegDirtyLines, 0},          {kRegLogicalFrames, 115343},
      {kRegGeometry, 0x05050410u}, {kRegCacheGeometry, 0x00201006u}, {kRegBlockSelect, 0},
      {kRegErrlogStatus, 0},       {kRegHistCtrl, 0},            {kRegHistBase, 0},
      {kRegGcBlocks, 0},           {kRegGcFrames, 0},            {kRegHostFrames, 0},
      {kRegHistMax, 0},            {kRegHistMax + 12, 0},        {kRegHistBase + 0xfc, 0},
  };
  for (const auto& r : resets) {
    bool error = false;
    uint32_t v = env.apb_read(r.addr, &error);
    check(!error, strf("register %03x answers PSLVERR", r.addr));
    check(v == r.value, strf("register %03x reads %08x after reset, expected %08x", r.addr, v, r.value));
  }

  // MIN_RUN was set for the NAND timings in use
  uint32_t min_run = env.apb_read(kRegMinRun);
  check(min_run == timing_set(env.config.ci_timing).min_run, strf("MIN_RUN reads %u", min_run));

  // Undefined addresses answer PSLVERR, the histogram block does not
  for (uint32_t addr : {0x018u, 0x030u, 0x0a0u, 0x110u, 0x1fcu}) {
    bool error = false;
    env.apb_read(addr, &error);
    check(error, strf("undefined address %03x answered without PSLVERR", addr));
    env.apb_write(addr, 0xffffffffu, 0xf, &error);
    check(error, strf("write to undefined address %03x answered without PSLVERR", addr));
  }
  for (uint32_t addr : {0x204u, 0x5f0u, 0x7fcu}) {
    bool error = true;
    uint32_t v = env.apb_read(addr, &error);
    check(!error && v == 0, strf("reserved histogram address %03x reads %08x, PSLVERR %d", addr, v, error));
  }

  // Read-only writes are ignored, read-write ones stick with byte strobes
  bool error = true;
  env.apb_write(kRegId, 0, 0xf, &error);
  check(!error && env.apb_read(kRegId) == 0x494f4c31u, "write to ID changed it or answered PSLVERR");
  env.apb_write(kRegFrameHigh, 0x00000c00u);
  check(env.apb_read(kRegFrameHigh) == 0xc00u, "FRAME_HIGH write");
  env.apb_write(kRegFrameHigh, 0x000000ffu, 0x1);
  check(env.apb_read(kRegFrameHigh) == 0xcffu, "FRAME_HIGH byte-strobed write");
  env.apb_write(kRegFrameHigh, 3584);
  env.apb_write(kRegCtrl, 0x7);
  check(env.apb_read(kRegCtrl) == 0x7u, "CTRL write");
  env.apb_write(kRegCtrl, 0xffffffffu);
  check(env.apb_read(kRegCtrl) == 0x7u, "CTRL reserved bits read as zero");
  env.apb_write(kRegCtrl, 1);

  // Interrupt follows enabled status only
  env.apb_write(kRegIrqEnable, 0xff);
  env.run(4);
  check(!env.pins.misc.irq, "irq high with empty status");
  env.apb_write(kRegIrqEnable, 0);
  env.apb_write(kRegErrlogPop, 0);
  check(env.apb_read(kRegErrlogStatus) == 0, "popping an empty error log changed it");
  uint32_t free_blocks = env.apb_read(kRegFreeBlocks);
  std::printf("FREE_BLOCKS after recovery: %u\n", free_blocks);
  for (const auto& e : errors) std::printf("register check: %s\n", e.c_str());
  env.check(errors.empty(), strf("%zu register checks failed, first: %s", errors.size(),
                                 errors.empty() ? "" : errors[0].c_str()));
}

// Host semantics -------------------------------------------------------------

void test_hits(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 48; ++i) frames.push_back(t.random_lfn(env.config.logical_frames));
  for (uint64_t lfn : frames)
    for (int line = 0; line < 8; ++line) t.write_line(lfn, int(t.rng().below(64)));
  for (int round = 0; round < 3; ++round)
    for (uint64_t lfn : frames) t.read_frame(lfn);
  for (int i = 0; i < 2000; ++i) {
    uint64_t lfn = frames[t.rng().below(frames.size())];
    if (t.rng().chance(0.4))
      t.write_line(lfn, int(t.rng().below(64)), t.rng().chance(0.3));
    else
      t.read_line(lfn, int(t.rng().below(64)));
  }
  t.idle();
  t.verify("hits");
}

void test_misses(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> probes = {0, 1, 63, 64, env.config.logical_frames - 1};
  for (int i = 0; i < 200; ++i) probes.push_back(t.random_lfn(env.config.logical_frames));
  for (uint64_t lfn : probes) t.read_line(lfn, int(t.rng().below(64)));
  for (int i = 0; i < 20; ++i) t.read_frame(probes[t.rng().below(probes.size())]);
  t.idle();
}

void test_partial(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 40; ++i) frames.push_back(t.random_lfn(env.config.logical_frames));

  // Partial writes to absent, present and repeated lines
  for (int i = 0; i < 3000; ++i) {
    uint64_t lfn = frames[t.rng().below(frames.size())];
    int line = int(t.rng().below(8));
    if (t.rng().chance(0.75))
      t.write_line(lfn, line, true);
    else
      t.read_line(lfn, line);
  }
  t.idle();
  t.verify("partial");
}

void test_cross_frame(Env& env) {
  Ctx t(env);
  bring_up(env);
  for (int i = 0; i < 300; ++i) {
    uint64_t lfn = t.random_lfn(env.config.logical_frames - 4);
    int beats;
    uint64_t addr;
    int burst = kBurstIncr;
    if (t.rng().chance(0.3)) {
      // WRAP bursts of 2 to 16 beats
      static const int lens[] = {2, 4, 8, 16};
      beats = lens[t.rng().below(4)];
      burst = kBurstWrap;
      addr = Ctx::addr(lfn, 0) + t.rng().below(kFrameBytes / kBeatBytes) * kBeatBytes;
    } else {
      beats = int(t.rng().range(1, 256));
      addr = Ctx::addr(lfn, 0) + (kFrameBytes - t.rng().below(64) * kBeatBytes) % kFrameBytes;
    }
    t.lfns.insert(lfn);
    t.lfns.insert(lfn + 1);
    t.lfns.insert(lfn + 2);
    t.room();
    if (t.rng().chance(0.6)) {
      std::vector<Beat> data(beats);
      std::vector<uint32_t> strb(beats, 0xffffffffu);
      for (int b = 0; b < beats; ++b) {
        data[b] = t.rng().beat();
        if (t.rng().chance(0.1)) strb[b] = uint32_t(t.rng().next());
      }
      env.host.write(t.id(), addr, data, strb, burst);
    } else {
      env.host.read(t.id(), addr, beats, burst);
    }
  }
  t.idle();
  t.verify("bursts across frames");
}

void test_same_line(Env& env) {
  Ctx t(env, {0, 1, 2, 3, 4, 5, 6, 7});
  env.host.config().early_w = true;
  bring_up(env);
  std::vector<uint64_t> hot;
  for (int i = 0; i < 4; ++i) hot.push_back(t.random_lfn(env.config.logical_frames));
  for (int i = 0; i < 6000; ++i) {
    uint64_t lfn = hot[t.rng().below(hot.size())];
    int line = int(t.rng().below(3));
    t.lfns.insert(lfn);
    if (t.rng().chance(0.5)) {
      t.room(4);
      env.host.write_random(t.id(), Ctx::addr(lfn, line, int(t.rng().below(2))), int(t.rng().range(1, 2)), t.rng(),
                            t.rng().chance(0.5));
    } else {
      t.room(4);
      env.host.read(t.id(), Ctx::addr(lfn, line), 2);
    }
  }
  t.idle();
  std::printf("same-cycle AR/AW pairs: %llu\n", (unsigned long long)env.host.same_cycle_pairs);
  env.check(env.host.same_cycle_pairs > 0, "no AR and AW were accepted in the same cycle");
  t.verify("same line");
}

void test_order_bp(Env& env) {
  Ctx t(env, {1, 2, 3, 4});
  env.host.config().r_stall = 0.5;
  env.host.config().b_stall = 0.5;
  env.dram.config().r_stall = 0.2;
  env.dram.config().ar_stall = 0.2;
  env.dram.config().aw_stall = 0.2;
  env.dram.config().w_stall = 0.2;
  env.dram.config().b_stall = 0.2;
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 64; ++i) frames.push_back(t.random_lfn(env.config.logical_frames));
  for (int i = 0; i < 5000; ++i) {
    uint64_t lfn = frames[t.rng().below(frames.size())];
    int line = int(t.rng().below(64));
    t.room(128);
    if (t.rng().chance(0.5))
      t.write_line(lfn, line, t.rng().chance(0.2));
    else
      env.host.read(t.id(), Ctx::addr(lfn, line), int(t.rng().range(1, 8)));
  }
  t.idle();
  t.verify("order under backpressure");
}

void test_errors(Env& env) {
  Ctx t(env);
  bring_up(env);
  uint64_t last = env.config.logical_frames - 1;
  uint64_t base = 1000;

  // Out of range, bad size and FIXED bursts
  struct Bad {
    uint64_t addr;
    int beats, size, burst;
  };
  const Bad bad[] = {
      {Ctx::addr(env.config.logical_frames, 0), 2, 5, kBurstIncr},
      {(1ull << 41) | Ctx::addr(base, 0), 2, 5, kBurstIncr},
      {(1ull << 47) | Ctx::addr(base, 0), 1, 5, kBurstIncr},
      {Ctx::addr(last, 63), 4, 5, kBurstIncr},
      {Ctx::addr(base, 1), 2, 4, kBurstIncr},
      {Ctx::addr(base, 2), 2, 6, kBurstIncr},
      {Ctx::addr(base, 3), 4, 5, kBurstFixed},
      {Ctx::addr(env.config.logical_frames, 0), 2, 4, kBurstFixed},
  };
  // One bad burst leaves one entry and no overflow
  {
    const Bad& b = bad[0];
    t.room();
    env.host.read(t.id(), b.addr, b.beats, b.burst, b.size);
    t.idle();
    uint32_t first = env.apb_read(kRegErrlogStatus);
    env.check((first & 0x1f) >= 1 && (first & 0x1f) < 16 && !((first >> 8) & 1),
              strf("error log status %08x after one bad burst", first));
    while (env.apb_read(kRegErrlogStatus) & 0x1f) env.apb_write(kRegErrlogPop, 0);
  }

  for (int pass = 0; pass < 2; ++pass)
    for (const auto& b : bad) {
      t.room();
      std::vector<Beat> data(b.beats);
      for (auto& d : data) d = t.rng().beat();
      if (pass == 0)
        env.host.write(t.id(), b.addr, data, std::vector<uint32_t>(b.beats, 0xffffffffu), b.burst, b.size);
      else
        env.host.read(t.id(), b.addr, b.beats, b.burst, b.size);
    }
  t.idle();

  // Nothing was written: the legal neighbours still read zero
  t.read_frame(base);
  t.read_frame(last);
  t.idle();

  // Zero-strobe beats write nothing and are never an error
  t.room();
  env.host.write(t.id(), Ctx::addr(base + 1, 0), {t.rng().beat(), t.rng().beat()}, {0, 0});
  t.read_line(base + 1, 0);
  t.idle();

  // Error log carries host DECERR and SLVERR entries
  uint32_t status = env.apb_read(kRegErrlogStatus);
  std::printf("error log entries: %u, overflow %u\n", status & 0x1f, (status >> 8) & 1);
  env.check((status & 0x1f) > 0 || (status >> 8) & 1, "no error log entry after host error responses");
  // The log only grew since reset, so it overflowed only if it is full
  env.check((status & 0x1f) == 16 || !((status >> 8) & 1), "error log overflow before the log was full");
  bool seen_dec = false, seen_slv = false;
  for (int i = 0; i < 16 && (env.apb_read(kRegErrlogStatus) & 0x1f); ++i) {
    uint32_t entry = env.apb_read(kRegErrlogEntry);
    if ((entry & 0xf) == 8 && ((entry >> 4) & 0xf) == 1) seen_dec = true;
    if ((entry & 0xf) == 7 && ((entry >> 4) & 0xf) == 1) seen_slv = true;
    env.apb_write(kRegErrlogPop, 0);
  }
  env.check(seen_dec && seen_slv, strf("error log DECERR entry %d, SLVERR entry %d", seen_dec, seen_slv));
}

void random_traffic(Ctx& t, int ops, uint64_t span, double write_share) {
  Env& env = t.env;
  for (int i = 0; i < ops; ++i) {
    uint64_t lfn = t.random_lfn(span);
    int kind = int(t.rng().below(10));
    t.room(64);
    if (t.rng().chance(write_share)) {
      t.lfns.insert(lfn);
      if (kind == 0)
        t.write_frame(lfn);
      else
        t.note(lfn, env.host.write_random(t.id(), Ctx::addr(lfn, int(t.rng().below(64))), int(t.rng().range(1, 8)),
                                          t.rng(), kind < 4));
    } else {
      env.host.read(t.id(), Ctx::addr(lfn, int(t.rng().below(64))), kind == 0 ? 128 : int(t.rng().range(1, 8)));
    }
  }
}

void test_reset_traffic(Env& env) {
  Ctx t(env);
  bring_up(env);
  int rounds = int(plusarg_number(env, "rounds", 3));
  for (int round = 0; round < rounds; ++round) {
    random_traffic(t, 1500, 3000, 0.6);
    if (round == 1) {
      t.idle();
      env.flush(50 * env.config.watchdog);
      random_traffic(t, 500, 3000, 0.7);
    }

    // Reset in mid-traffic; the next requests wait at the port from the first cycle
    env.run(t.rng().range(10, 3000));
    std::printf("cycle %llu: reset in mid-traffic\n", (unsigned long long)env.now());
    env.reset([&] {
      uint64_t lfn = *t.lfns.begin();
      env.host.read(t.id(), Ctx::addr(lfn, 0), 2);
      t.note(lfn, env.host.write_random(t.id(), Ctx::addr(lfn, 1), 2, t.rng(), false));
    });
    env.wait_port_open();
    env.apply_timing_registers();
    t.idle();
    t.verify("after reset");
  }
}

void test_eviction(Env& env) {
  Ctx t(env);
  bring_up(env);
  uint64_t span = 2304;
  for (uint64_t lfn = 0; lfn < span; ++lfn) {
    uint64_t target = (lfn * 7919) % env.config.logical_frames;
    if (lfn % 16 == 0)
      t.write_frame(target);
    else
      t.write_line(target, int(t.rng().below(64)), lfn % 5 == 0);
  }
  t.idle();
  t.verify("eviction");
  env.wait_quiet(2000, 20 * env.config.watchdog);
  env.check_invariants();

  // Cleaning is steady here, so page pairs close full rather than idle
  std::printf("eviction: %llu page pairs programmed for %llu frames written\n",
              (unsigned long long)env.nand.programs, (unsigned long long)span);
  env.check(env.nand.programs * 4 <= span, "page pairs programmed with few frames each");
}

void test_random_long(Env& env) {
  Ctx t(env);
  env.host.config().r_stall = 0.1;
  env.host.config().b_stall = 0.1;
  env.dram.config().r_stall = 0.05;
  env.dram.config().w_stall = 0.05;
  bring_up(env);
  random_traffic(t, 6000, 1500, 0.5);
  t.idle();
  t.verify("random long");
  env.wait_quiet(2000, 20 * env.config.watchdog);
  env.check_invariants();
}

// Performance ----------------------------------------------------------------

void test_hit_latency(Env& env) {
  Ctx t(env, {3});
  bring_up(env);
  std::vector<std::pair<uint64_t, int>> lines;
  for (int i = 0; i < 32; ++i) lines.push_back({t.random_lfn(env.config.logical_frames), int(t.rng().below(64))});
  for (auto& [lfn, line] : lines) t.write_line(lfn, line);
  t.idle();
  for (auto& [lfn, line] : lines) t.read_line(lfn, line);
  t.idle();

  // One read at a time, each a hit
  LatencyStats stats;
  for (int i = 0; i < 400; ++i) {
    auto& [lfn, line] = lines[t.rng().below(lines.size())];
    auto txn = t.read_line(lfn, line);
    t.idle();
    stats.add(hit_extra(env, *txn));
    if (i < 6) {
      std::printf("read %d: AR %llu, first R valid %llu; DRAM bursts:", i, (unsigned long long)txn->ordered,
                  (unsigned long long)txn->first_valid);
      for (const auto& [ar, valid] : env.dram.recent_reads)
        if (ar + 200 >= txn->ordered) std::printf(" AR %llu valid %llu", (unsigned long long)ar, (unsigned long long)valid);
      std::printf("\n");
    }
  }
  stats.print("hit latency histogram (cycles beyond DRAM:count)");
  std::printf("hit latency beyond DRAM: worst %lld, mean %.2f cycles over %llu reads (bound 8)\n",
              (long long)stats.worst, stats.mean(), (unsigned long long)stats.count);
  env.check(stats.worst <= 8, strf("hit latency %lld cycles beyond the DRAM latency, bound 8", (long long)stats.worst));
}

void test_hit_bandwidth(Env& env) {
  Ctx t(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
  bring_up(env);
  std::vector<std::pair<uint64_t, int>> lines;
  for (int i = 0; i < 512; ++i) lines.push_back({t.random_lfn(env.config.logical_frames) % 256, int(t.rng().below(64))});
  std::set<uint64_t> frames;
  for (auto& [lfn, line] : lines) frames.insert(lfn);
  for (uint64_t lfn : frames) t.write_frame(lfn);
  t.idle();
  for (uint64_t lfn : frames) t.read_frame(lfn);
  t.idle();

  // Keep 64 reads outstanding and count beats per cycle
  const int total = 6000;
  uint64_t beats_before = env.host.read_beats;
  for (int i = 0; i < 64; ++i) {
    auto& [lfn, line] = lines[t.rng().below(lines.size())];
    env.host.read(t.id(), Ctx::addr(lfn, line), 2);
  }
  env.wait_until([&] { return env.host.read_beats > beats_before; }, 10000, "first hit data");
  uint64_t start = env.now();
  uint64_t start_beats = env.host.read_beats;
  for (int i = 64; i < total; ++i) {
    t.room(8);
    auto& [lfn, line] = lines[t.rng().below(lines.size())];
    env.host.read(t.id(), Ctx::addr(lfn, line), 2);
  }
  uint64_t end = env.now();
  uint64_t beats = env.host.read_beats - start_beats;
  t.idle();
  double share = double(beats) / double(end - start);
  std::printf("hit bandwidth: %llu beats in %llu cycles, %.1f %% of the port (target 90 %%)\n", (unsigned long long)beats,
              (unsigned long long)(end - start), 100.0 * share);
  env.check(share >= 0.9, strf("hit bandwidth %.1f %% of the port, target 90 %%", 100.0 * share));
}

// Media faults ---------------------------------------------------------------

// Write frames, clean them to NAND and push them out of the cache
std::vector<uint64_t> settle_frames(Ctx& t, int count, uint64_t base) {
  Env& env = t.env;
  std::vector<uint64_t> frames;
  for (int i = 0; i < count; ++i) frames.push_back(base + uint64_t(i) * 3);
  for (uint64_t lfn : frames) {
    t.write_frame(lfn);
    t.write_line(lfn, 9, true);
  }
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(base + 100000, 2048);
  return frames;
}

void test_media_retry(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 24; ++i) frames.push_back(500 + uint64_t(i) * 3);
  for (uint64_t lfn : frames) env.nand.arm_lfn_fault(uint32_t(lfn), 1 + int(lfn % 3));
  frames = settle_frames(t, 24, 500);
  uint64_t before = env.nand.uncorrectable_reads;
  t.verify("retried frames");
  std::printf("uncorrectable NAND reads during read-back: %llu, faults attached: %zu\n",
              (unsigned long long)(env.nand.uncorrectable_reads - before), env.nand.lfn_faults_applied.size());
  env.check(!env.nand.lfn_faults_applied.empty(), "no faulty frame was ever programmed");
  env.check(env.nand.uncorrectable_reads > before, "no read of a faulty frame reached the NAND");
}

void test_media_poison(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 16; ++i) frames.push_back(700 + uint64_t(i) * 3);
  for (int i = 0; i < 8; ++i) env.nand.arm_lfn_fault(uint32_t(frames[i]), 8);
  frames = settle_frames(t, 16, 700);
  for (int i = 0; i < 8; ++i) env.ref.mark_suspect_frame(frames[i]);
  t.verify("poisoned frames");
  uint64_t poisoned = env.ref.slverr_reads;
  std::printf("poisoned read beats: %llu\n", (unsigned long long)poisoned);
  env.check(poisoned > 0, "no beat of a never-correct frame was poisoned");

  // Partial writes to poisoned beats answer SLVERR, full beats clear poison
  for (int i = 0; i < 8; ++i) {
    t.room();
    env.host.write(t.id(), Ctx::addr(frames[i], 20), {t.rng().beat()}, {0x00ff00ffu});
    env.host.write(t.id(), Ctx::addr(frames[i], 21), {t.rng().beat(), t.rng().beat()}, {0xffffffffu, 0xffffffffu});
  }
  t.idle();
  env.check(env.ref.slverr_writes > 0, "no partial write to a poisoned beat answered SLVERR");
  t.verify("after poison writes");
  uint32_t status = env.apb_read(kRegErrlogStatus);
  env.check((status & 0x1f) > 0 || ((status >> 8) & 1), "no error log entry for uncorrectable reads");
}

void test_program_fail(Env& env) {
  Ctx t(env);
  bring_up(env);
  for (int die = 0; die < env.config.nand.dies; die += 3) env.nand.fail_next_programs(die, 1);
  for (int i = 0; i < 600; ++i) t.write_frame(2000 + uint64_t(i));
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(20000, 2048);
  t.verify("after program failures");
  env.check(env.nand.program_failures > 0, "no program failure was injected");
  env.wait_quiet(2000, 20 * env.config.watchdog);
  env.check_invariants();
}

void test_erase_fail(Env& env) {
  Ctx t(env);
  for (int die = 0; die < env.config.nand.dies; ++die) {
    env.nand.set_factory_bad(die, int((die * 5) % env.config.nand.blocks));
    env.nand.fail_erase(die, int((die * 5 + 7) % env.config.nand.blocks));
  }
  bring_up(env);
  for (int i = 0; i < 1200; ++i) t.write_frame(3000 + uint64_t(i));
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(30000, 2048);
  t.verify("after erase failures");
  env.check(env.nand.erase_failures > 0, "no erase failure was seen");

  // Every block that failed an erase is reported bad
  for (auto [die, block] : env.nand.failed_erase_blocks) {
    env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
    env.run(16);
    uint32_t state = (env.apb_read(kRegBlockInfo) >> 16) & 0xf;
    env.check(state == 5, strf("block d%d/b%d failed its erase but shows state %u", die, block, state));
  }
}

// Persistence ----------------------------------------------------------------

void test_flush(Env& env) {
  Ctx t(env);
  bring_up(env);
  random_traffic(t, 2000, 1500, 0.8);
  t.idle();
  env.flush(50 * env.config.watchdog);

  // Writes after the flush may be lost by a plain reset
  random_traffic(t, 600, 1500, 0.8);
  t.idle();
  uint32_t dirty = env.apb_read(kRegDirtyFrames);
  std::printf("dirty frames before reset: %u\n", dirty);
  env.reset();
  env.wait_port_open();
  t.verify("after flush and reset");
}

void power_cycle(Env& env, uint64_t bound) {
  env.raise_power_fail();
  uint64_t took = env.wait_drain(bound + 100000);
  std::printf("drain took %llu cycles, bound %llu\n", (unsigned long long)took, (unsigned long long)bound);
  env.check(took <= bound, strf("drain took %llu cycles, bound %llu", (unsigned long long)took, (unsigned long long)bound));
  env.run(20);
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
}

uint64_t drain_bound(Env& env, uint64_t budget) {
  TimingSet ts = timing_set(env.config.ci_timing);
  return ((budget + 127) / 128 + 2) * ts.t_program + 5000;
}

void test_power_fail(Env& env) {
  Ctx t(env);
  bring_up(env);
  env.set_drain_budget(4096);
  random_traffic(t, 3000, 2000, 0.8);
  env.run(500);
  power_cycle(env, drain_bound(env, 4096));
  t.verify("after power failure");
}

void drain_at_budget(Env& env, uint64_t budget, bool sparse_mix) {
  Ctx t(env);
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t lines = Env::line_budget_max(budget, ts.t_program);
  bring_up(env);
  env.set_drain_budget(budget);
  env.apb_write(kRegFrameHigh, uint32_t(budget));
  env.apb_write(kRegLineHigh, uint32_t(lines));
  std::printf("drain test: D %llu frames, line budget %llu\n", (unsigned long long)budget, (unsigned long long)lines);

  // Fill the budget: full frames first, then one line of each other frame, within both budgets
  uint64_t full = std::min<uint64_t>(sparse_mix ? budget / 4 : budget, (lines - budget) / 63);
  for (uint64_t i = 0; i < full; ++i) t.write_frame(10000 + i);
  for (uint64_t i = full; i < budget; ++i) t.write_line(10000 + i * 17, int(i % 64));
  t.idle();
  uint32_t frames = env.apb_read(kRegDirtyFrames);
  uint32_t dirty = env.apb_read(kRegDirtyLines);
  std::printf("dirty frames %u, dirty lines %u before power failure\n", frames, dirty);
  power_cycle(env, drain_bound(env, budget));
  t.verify("after drain");
}

void test_drain_256(Env& env) { drain_at_budget(env, 256, false); }
void test_drain_4096(Env& env) { drain_at_budget(env, 4096, false); }
void test_drain_mixed(Env& env) { drain_at_budget(env, 1024, true); }

void test_recovery(Env& env) {
  Ctx t(env);
  bring_up(env);
  env.set_drain_budget(4096);
  for (int cycle = 0; cycle < 3; ++cycle) {
    random_traffic(t, 1500, 2500, 0.7);
    t.idle();
    if (cycle == 1) env.flush(50 * env.config.watchdog);
    power_cycle(env, drain_bound(env, 4096));
    t.verify("after recovery");
  }
}

// GC and scheduling ----------------------------------------------------------

// GC_LOW and GC_HIGH three and two blocks below the blocks of a die, so that GC runs from the start.
// Rows on small dies can raise them (+gc_low, +gc_high) to start collection after fewer writes.
void gc_setup(Env& env) {
  bring_up(env);
  uint32_t blocks = uint32_t(env.config.nand.blocks);
  uint32_t low = uint32_t(plusarg_number(env, "gc_low", blocks - 3));
  uint32_t high = uint32_t(plusarg_number(env, "gc_high", blocks - 2));
  env.apb_write(kRegGcReserve, 4);
  env.apb_write(kRegGcLow, low);
  env.apb_write(kRegGcHigh, high);
  std::printf("cycle %llu: GC_LOW %u, GC_HIGH %u, GC_RESERVE 4\n", (unsigned long long)env.now(), low, high);
  env.apb_write(kRegFrameBudget, 512);
  env.apb_write(kRegFrameHigh, 128);
}

// Put GC back to its reset thresholds, or a quarter and half of the blocks of
// a die where those are fewer, so that no victim starts once the traffic ends
void gc_rest(Env& env) {
  uint32_t blocks = uint32_t(env.config.nand.blocks);
  env.apb_write(kRegGcLow, std::min<uint32_t>(8, blocks / 4));
  env.apb_write(kRegGcHigh, std::min<uint32_t>(16, blocks / 2));
}

// Overwrite a small logical range so that NAND fills with stale frames
void gc_load(Ctx& t, uint64_t span, int ops, double read_share) {
  Env& env = t.env;
  for (int i = 0; i < ops; ++i) {
    uint64_t lfn = t.random_lfn(span);
    t.room(32);
    if (t.rng().chance(read_share)) {
      env.host.read(t.id(), Ctx::addr(lfn, int(t.rng().below(64))), 2);
    } else {
      t.lfns.insert(lfn);
      env.host.write_random(t.id(), Ctx::addr(lfn, int(t.rng().below(64))), 2, t.rng(), t.rng().chance(0.3));
    }
  }
}

void test_gc(Env& env) {
  Ctx t(env);
  gc_setup(env);
  uint32_t free_before = env.apb_read(kRegFreeBlocks);
  gc_load(t, 3000, int(plusarg_number(env, "ops", 15000)), 0.2);
  t.idle();
  gc_rest(env);
  uint32_t free_after = env.apb_read(kRegFreeBlocks);
  std::printf("free blocks %u before, %u after; NAND erases %llu, of blocks that held data %llu\n", free_before,
              free_after, (unsigned long long)env.nand.erases, (unsigned long long)env.nand.reclaim_erases);
  t.verify("under GC");
  env.wait_quiet(5000, 50 * env.config.watchdog);
  env.check_invariants();
  env.check(env.nand.reclaim_erases > 0, "GC never erased a reclaimed block");
}

void test_miss_bound(Env& env) {
  Ctx t(env);
  gc_setup(env);
  std::vector<uint64_t> cold;
  for (int i = 0; i < 800; ++i) cold.push_back(50000 + uint64_t(i) * 5);
  for (uint64_t lfn : cold) t.write_frame(lfn);
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(70000, 2048);
  MissBoundCheck bound(env);
  for (int i = 0; i < 6000; ++i) {
    if (i % 3 == 0)
      t.read_line(cold[t.rng().below(cold.size())], int(t.rng().below(64)));
    else
      gc_load(t, 3000, 1, 0.0);
  }
  t.idle();
  bound.finish();
  bound.print("miss bound");
  env.check(bound.misses > 100, "too few reads reached the NAND");
}

// Design-review cases --------------------------------------------------------

void test_dr1_fill_race(Env& env) {
  Ctx t(env);
  bring_up(env);
  auto frames = settle_frames(t, 64, 4000);

  // Full-line writes chase the fill of the same frame
  for (uint64_t lfn : frames) {
    t.read_line(lfn, 0);
    for (int line = 1; line < 64; line += 3) t.write_line(lfn, line);
  }
  t.idle();
  t.verify("fill race");
}

void test_dr2_partial_flush(Env& env) {
  Ctx t(env);
  bring_up(env);
  auto frames = settle_frames(t, 32, 5000);
  for (uint64_t lfn : frames) t.write_line(lfn, 33, true);
  t.idle();
  env.flush(50 * env.config.watchdog);
  env.reset();
  env.wait_port_open();
  t.verify("partial write across flush and reset");
}

void test_dr6_image_replay(Env& env) {
  Ctx t(env);
  bring_up(env);
  env.set_drain_budget(4096);
  for (int i = 0; i < 64; ++i) t.write_line(6000 + uint64_t(i), 4);
  t.idle();
  power_cycle(env, drain_bound(env, 4096));
  for (int i = 0; i < 64; ++i) t.write_line(6000 + uint64_t(i), 4);
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(80000, 2048);
  env.flush(50 * env.config.watchdog);
  uint32_t dirty = env.apb_read(kRegDirtyFrames);
  std::printf("dirty frames before the empty drain: %u\n", dirty);
  env.check(dirty == 0, strf("%u frames dirty after a flush with no traffic, so the drain is not empty", dirty));

  // A drain with nothing dirty must not bring back the first image
  power_cycle(env, drain_bound(env, 4096));
  t.verify("after empty drain");
  env.reset();
  env.wait_port_open();
  t.verify("after a later reset");
}

void test_dr7_partial_uncorr(Env& env) {
  Ctx t(env);
  bring_up(env);
  std::vector<uint64_t> frames;
  for (int i = 0; i < 8; ++i) frames.push_back(7000 + uint64_t(i) * 3);
  for (uint64_t lfn : frames) env.nand.arm_lfn_fault(uint32_t(lfn), 8);
  frames = settle_frames(t, 8, 7000);
  for (uint64_t lfn : frames) env.ref.mark_suspect_frame(lfn);

  // The partial bytes survive the failed fill
  for (uint64_t lfn : frames) t.write_line(lfn, 5, true);
  t.idle();
  t.verify("partial write over an uncorrectable fill");
  env.check(env.ref.slverr_reads > 0, "no beat of the failed fill was poisoned");
}

void test_dr10_read_around(Env& env) {
  Ctx t(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
  bring_up(env);
  std::vector<uint64_t> cold;
  for (int i = 0; i < 256; ++i) cold.push_back(8000 + uint64_t(i) * 11);
  for (uint64_t lfn : cold) t.write_line(lfn, 1);
  t.idle();
  env.flush(50 * env.config.watchdog);
  t.displace(90000, 2048);
  MissBoundCheck bound(env);
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 64; ++i) env.host.read(t.id(), Ctx::addr(cold[round * 64 + i], 1), 2);
    t.idle();
  }
  bound.finish();
  bound.print("read-around");
  env.check(bound.misses > 0, "no read reached the NAND");
}

void test_dr11_hit_fairness(Env& env) {
  Ctx t(env, {9});
  bring_up(env);
  std::vector<std::pair<uint64_t, int>> hot;
  for (int i = 0; i < 16; ++i) hot.push_back({t.random_lfn(env.config.logical_frames), int(t.rng().below(64))});
  for (auto& [lfn, line] : hot) t.write_line(lfn, line);
  t.idle();
  for (auto& [lfn, line] : hot) t.read_line(lfn, line);
  t.idle();

  // Background writes keep cleaning busy while single hits are timed
  env.apb_write(kRegFrameHigh, 64);
  Ctx background(env, {20, 21, 22});
  LatencyStats stats;
  int misses = 0;
  for (int i = 0; i < 300; ++i) {
    for (int k = 0; k < 6; ++k) background.write_frame(90000 + uint64_t(i * 6 + k));
    auto& [lfn, line] = hot[t.rng().below(hot.size())];
    uint64_t nand_reads = env.nand.host_reads;
    auto txn = env.host.read(9, Ctx::addr(lfn, line), 2);
    env.wait_until([&] { return txn->done != 0; }, env.config.watchdog, "a timed hit");

    // A read that reached the NAND was a miss, so it is not timed
    if (env.nand.host_reads != nand_reads) {
      ++misses;
      continue;
    }
    stats.add(hit_extra(env, *txn));
  }
  t.idle();
  stats.print("hit latency histogram under cleaning");
  std::printf("%d timed reads were misses and are left out\n", misses);
  std::printf("hit latency under cleaning: worst %lld, mean %.2f cycles beyond DRAM (bound 8)\n",
              (long long)stats.worst, stats.mean());
  env.check(stats.worst <= 8, strf("hit latency %lld cycles beyond DRAM under background traffic", (long long)stats.worst));
}

void test_dr12_same_line_ids(Env& env) {
  Ctx t(env);
  bring_up(env);
  uint64_t lfn = 12345;
  t.write_line(lfn, 7);
  t.idle();
  t.read_line(lfn, 7);
  t.idle();
  LatencyStats stats;
  for (int i = 0; i < 100; ++i) {
    auto first = env.host.read(40, Ctx::addr(lfn, 7), 2);
    auto second = env.host.read(41, Ctx::addr(lfn, 7), 2);
    t.idle();
    stats.add(hit_extra(env, *second));
    env.check(second->ordered <= first->ordered + 2, "second read not accepted right behind the first");
  }
  std::printf("second same-line read: worst %lld, mean %.2f cycles beyond DRAM\n", (long long)stats.worst, stats.mean());
  env.check(stats.worst <= 8, strf("second read of the same line waited %lld cycles beyond DRAM", (long long)stats.worst));
}

void test_r2_1_partial_clean(Env& env) {
  Ctx t(env);
  bring_up(env);
  auto frames = settle_frames(t, 32, 9000);
  for (uint64_t lfn : frames) t.write_line(lfn, 2);
  t.idle();

  // Partial writes land while the flush cleans the same frames
  env.pins.misc.flush_req = true;
  for (uint64_t lfn : frames) t.write_line(lfn, 40, true);
  env.wait_until([&] { return env.pins.misc.flush_ack; }, 50 * env.config.watchdog, "flush_ack");
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  t.idle();
  env.flush(50 * env.config.watchdog);
  env.reset();
  env.wait_port_open();
  t.verify("partial lines across a clean");
}

// Report what the collector did under the host load, and fail if it reclaimed nothing
void gc_report(Env& env, const char* what) {
  std::printf("cycle %llu: %s: GC_BLOCKS %u, GC_FRAMES %u, FREE_BLOCKS %u, erases of blocks that held data %llu\n",
              (unsigned long long)env.now(), what, env.apb_read(kRegGcBlocks), env.apb_read(kRegGcFrames),
              env.apb_read(kRegFreeBlocks), (unsigned long long)env.nand.reclaim_erases);
  env.check(env.nand.reclaim_erases > 0, strf("GC never erased a reclaimed block (%s)", what));
}

void test_r2_2_merge_cas(Env& env) {
  Ctx t(env);
  gc_setup(env);
  gc_load(t, 2000, int(plusarg_number(env, "ops", 30000)), 0.1);
  t.idle();
  gc_report(env, "after the host load");
  gc_rest(env);
  env.flush(50 * env.config.watchdog);
  env.reset();
  env.wait_port_open();
  t.verify("after GC merges and reset");
}

void test_r2_3_no_stale_copy(Env& env) {
  Ctx t(env);
  gc_setup(env);
  env.set_drain_budget(512);
  env.apb_write(kRegFrameHigh, 128);
  gc_load(t, 2000, int(plusarg_number(env, "ops", 20000)), 0.1);
  uint32_t gc_blocks = env.apb_read(kRegGcBlocks);
  uint32_t gc_frames = env.apb_read(kRegGcFrames);
  uint32_t dirty = env.apb_read(kRegDirtyFrames);
  std::printf("cycle %llu: power_fail with GC_BLOCKS %u, GC_FRAMES %u, %u dirty frames\n", (unsigned long long)env.now(),
              gc_blocks, gc_frames, dirty);
  env.check(gc_frames > 0, "GC had relocated no frame when the power failed, so no stale copy can exist");
  power_cycle(env, drain_bound(env, 512));
  t.verify("after drain under GC");
  env.reset();
  env.wait_port_open();
  t.verify("after a second reset");
}

void test_r2_4_drain_uneven(Env& env) {
  Ctx t(env);
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t budget = 4096;
  uint64_t lines = Env::line_budget_max(budget, ts.t_program);
  bring_up(env);
  env.set_drain_budget(budget);
  env.apb_write(kRegFrameHigh, uint32_t(budget));
  env.apb_write(kRegLineHigh, uint32_t(lines));

  // Sparse frames first, then as many full frames as the line budget allows
  uint64_t full = (lines - budget) / 63;
  uint64_t sparse = budget - full;
  std::printf("uneven drain: %llu sparse and %llu full frames, line budget %llu\n", (unsigned long long)sparse,
              (unsigned long long)full, (unsigned long long)lines);
  for (uint64_t i = 0; i < sparse; ++i) t.write_line(30000 + i * 13, int(i % 64));
  for (uint64_t i = 0; i < full; ++i) t.write_frame(20000 + i);
  t.idle();
  power_cycle(env, drain_bound(env, budget));
  t.verify("after uneven drain");
}

void test_r2_5_sequence(Env& env) {
  Ctx t(env);
  std::unordered_map<uint32_t, uint64_t> latest;
  uint64_t entries = 0;
  env.shadow.on_entry = [&](uint32_t lfn, uint32_t, uint64_t seq) {
    ++entries;
    auto it = latest.find(lfn);
    if (it != latest.end() && seq <= it->second)
      failures().fail(strf("LFN %u cleaned again with sequence %llu after %llu", lfn, (unsigned long long)seq,
                           (unsigned long long)it->second));
    latest[lfn] = seq;
  };
  bring_up(env);
  env.apb_write(kRegCtrl, 0);
  for (int round = 0; round < 6; ++round) {
    for (int i = 0; i < 64; ++i) t.write_line(11000 + uint64_t(i), round);
    t.idle();
    env.flush(50 * env.config.watchdog);
  }
  std::printf("journal entries %llu for %zu frames\n", (unsigned long long)entries, latest.size());
  env.check(entries >= 64, "flushes wrote no journal entries");
  t.verify("sequence rounds");
  env.shadow.on_entry = nullptr;
}

void test_r2_6_gc_durable(Env& env) {
  Ctx t(env);
  gc_setup(env);
  int ops = int(plusarg_number(env, "ops", 20000));
  gc_load(t, 2000, ops, 0.1);
  t.idle();
  env.flush(50 * env.config.watchdog);
  gc_load(t, 2000, ops / 2, 0.0);
  gc_report(env, "after the overwrites");
  env.run(t.rng().range(1000, 20000));
  env.reset();
  env.wait_port_open();
  t.verify("flushed data after GC and reset");
}

}  // namespace

std::vector<TestCase>& registered_test_cases() {
  static std::vector<TestCase> cases;
  return cases;
}

const std::vector<TestCase>& test_cases() {
  static std::vector<TestCase> cases = {
      {"smoke", "Registers; Host port", false, test_smoke},
      {"regs", "Registers", false, test_regs},
      {"hits", "Outstanding requests and ordering", false, test_hits},
      {"misses", "Persistence", false, test_misses},
      {"partial", "Responses; Where requests meet", false, test_partial},
      {"cross_frame", "Bursts", false, test_cross_frame},
      {"same_line", "Outstanding requests and ordering", false, test_same_line},
      {"order_bp", "Outstanding requests and ordering", false, test_order_bp},
      {"errors", "Responses; Error log and interrupt", false, test_errors},
      {"reset_traffic", "Reset", false, test_reset_traffic},
      {"eviction", "DRAM layout; Persistence", false, test_eviction},
      {"random_long", "Host port", false, test_random_long},
      {"hit_latency", "Latency and bandwidth", false, test_hit_latency},
      {"hit_bandwidth", "Latency and bandwidth", false, test_hit_bandwidth},
      {"media_retry", "Faults", false, test_media_retry},
      {"media_poison", "Faults; Responses", false, test_media_poison},
      {"program_fail", "Faults", false, test_program_fail},
      {"erase_fail", "Faults", false, test_erase_fail},
      {"flush", "Persistence flush", false, test_flush},
      {"power_fail", "Power failure", false, test_power_fail},
      {"drain_256", "Power failure; Dirty budgets", true, test_drain_256},
      {"drain_4096", "Power failure; Dirty budgets", true, test_drain_4096},
      {"drain_mixed", "Power failure; Dirty budgets", true, test_drain_mixed},
      {"recovery", "Power failure; Reset", false, test_recovery},
      {"gc", "DRAM layout; Faults", false, test_gc},
      {"miss_bound", "Latency and bandwidth", true, test_miss_bound},
      {"dr1_fill_race", "Where requests meet", false, test_dr1_fill_race},
      {"dr2_partial_flush", "Persistence flush", false, test_dr2_partial_flush},
      {"dr6_image_replay", "Power failure", false, test_dr6_image_replay},
      {"dr7_partial_uncorr", "Where requests meet; Faults", false, test_dr7_partial_uncorr},
      {"dr10_read_around", "Latency and bandwidth", true, test_dr10_read_around},
      {"dr11_hit_fairness", "Latency and bandwidth", false, test_dr11_hit_fairness},
      {"dr12_same_line_ids", "Outstanding requests and ordering", false, test_dr12_same_line_ids},
      {"r2_1_partial_clean", "Persistence flush; Dirty budgets", false, test_r2_1_partial_clean},
      {"r2_2_merge_cas", "Where requests meet", false, test_r2_2_merge_cas},
      {"r2_3_no_stale_copy", "Power failure", false, test_r2_3_no_stale_copy},
      {"r2_4_drain_uneven", "Power failure; Dirty budgets", true, test_r2_4_drain_uneven},
      {"r2_5_sequence", "Spare beats; DRAM layout", false, test_r2_5_sequence},
      {"r2_6_gc_durable", "Reset; Persistence flush", false, test_r2_6_gc_durable},
  };

  // Append the tests of the other files once
  static bool merged = false;
  if (!merged) {
    merged = true;
    for (const auto& c : registered_test_cases()) cases.push_back(c);
  }
  return cases;
}

void configure_for_test(const std::string& name, EnvConfig& config) {
  for (const auto& c : test_cases())
    if (name == c.name) config.ci_timing = config.ci_timing || c.ci_timing;
}

}  // namespace iol
