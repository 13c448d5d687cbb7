// Top-level tests of the built path and the registers

#include <algorithm>

#include "tests.h"

namespace iol {
namespace {

constexpr int kErrCodeStale = 6;
constexpr int kErrSourceMiss = 2;

// NAND reads of a stale home before the read gives up
constexpr int kStaleTriesSpec = 4;

class Bench {
 public:
  explicit Bench(Env& e, std::vector<uint32_t> id_set = {0, 1, 2, 3, 5, 17, 128, 255}) : env(e), ids(std::move(id_set)) {}

  Env& env;
  std::vector<uint32_t> ids;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }
  uint64_t long_wait() const { return 50 * env.config.watchdog; }
  void room(size_t limit = 16) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(), "room in the host queue");
  }
  void idle() { env.wait_host_idle(long_wait()); }

  // Write full frames, flush them and read never-written frames to push them out
  void settle(const std::vector<uint64_t>& frames, uint64_t displace_base) {
    for (uint64_t lfn : frames) {
      room();
      env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
    }
    idle();
    env.flush(long_wait());
    displace(displace_base, 2048);
  }
  // Write one line of many new frames so the cache drops older clean ones. Reads
  // of never-written frames are not used, because the bridge can answer them
  // without taking a way.
  void displace(uint64_t base, int count) {
    std::printf("cycle %llu: displacing the cache with writes to %d new frames from LFN %llu\n",
                (unsigned long long)env.now(), count, (unsigned long long)base);
    uint32_t high = env.apb_read(kRegFrameHigh);
    env.apb_write(kRegFrameHigh, 64);
    for (int i = 0; i < count; ++i) {
      room(32);
      env.host.write_random(id(), addr(base + uint64_t(i), i % 64), 2, rng(), false);
    }
    idle();
    env.apb_write(kRegFrameHigh, high);
  }
};

void bring_up(Env& env) {
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
}

// Host port ------------------------------------------------------------------------

// A host that holds back W data until later reads return must not stall the port
void test_host_w_withheld(Env& env) {
  Bench b(env, {1, 2, 3, 4});
  bring_up(env);

  // Make half of the read targets resident and leave the rest in NAND
  std::vector<uint64_t> cold, warm;
  for (int i = 0; i < 64; ++i) cold.push_back(3000 + uint64_t(i) * 5);
  b.settle(cold, 70000);
  for (int i = 0; i < 64; ++i) warm.push_back(3500 + uint64_t(i) * 5);
  for (uint64_t lfn : warm) {
    b.room();
    env.host.write_random(b.id(), Bench::addr(lfn, 1), 2, b.rng(), false);
  }
  b.idle();

  for (int round = 0; round < 4; ++round) {
    // Hold W back and send write addresses: single lines, bursts and a frame crossing
    env.host.config().w_gap = 1.0;
    std::vector<std::shared_ptr<HostTxn>> writes, reads;
    for (int i = 0; i < 24; ++i) {
      uint64_t lfn = 5000 + uint64_t(round) * 100 + uint64_t(i);
      int beats = i % 4 == 0 || i % 8 == 7 ? 4 : 2;
      uint64_t a = i % 8 == 7 ? Bench::addr(lfn, 63) : Bench::addr(lfn, i % 60);
      writes.push_back(env.host.write_random(b.id(), a, beats, b.rng(), i % 3 == 0));
    }
    uint64_t withheld_since = env.now();
    env.wait_until([&] { return env.host.pending() == 0 || env.now() - withheld_since > 2000; }, 10000,
                   "write addresses to be offered");
    uint64_t aw_taken = 0;
    for (const auto& w : writes) aw_taken += w->aw_done ? 1 : 0;

    // Later reads to other lines, hits and misses, plus other lines of the written frames
    for (int i = 0; i < 48; ++i) {
      uint64_t lfn = i % 3 == 0 ? cold[b.rng().below(cold.size())]
                     : i % 3 == 1 ? warm[b.rng().below(warm.size())]
                                  : 5000 + uint64_t(round) * 100 + uint64_t(i % 24);
      int line = i % 3 == 2 ? 62 : int(b.rng().below(64));
      if (i % 3 == 2 && (i % 24) % 8 == 7) line = 10;
      reads.push_back(env.host.read(b.id(), Bench::addr(lfn, line), 2));
    }
    env.wait_until(
        [&] {
          for (const auto& r : reads)
            if (!r->done) return false;
          return true;
        },
        40 * env.config.watchdog, "reads issued behind writes whose data is withheld");
    std::printf("cycle %llu: round %d, %llu of %zu write addresses taken with no W data, %zu later reads returned "
                "in %llu cycles\n",
                (unsigned long long)env.now(), round, (unsigned long long)aw_taken, writes.size(), reads.size(),
                (unsigned long long)(env.now() - withheld_since));

    // Release the data; every write must complete
    env.host.config().w_gap = 0.0;
    b.idle();
  }

  // Read everything back
  for (int round = 0; round < 4; ++round)
    for (int i = 0; i < 24; ++i) env.host.read(b.id(), Bench::addr(5000 + uint64_t(round) * 100 + uint64_t(i), 0),
                                               kBeatsPerFrame);
  b.idle();
}

// Uncorrectable fill of a partly dirty frame, then eviction and read-back
void test_poison_clean(Env& env) {
  Bench b(env);
  bring_up(env);
  std::vector<uint64_t> frames, neighbours;
  for (int i = 0; i < 32; ++i) (i % 2 ? neighbours : frames).push_back(9000 + uint64_t(i));
  std::vector<uint64_t> all(frames);
  all.insert(all.end(), neighbours.begin(), neighbours.end());
  b.settle(all, 71000);

  // Break the NAND copies of every second frame
  for (uint64_t lfn : frames) {
    uint32_t pfa = 0;
    env.check(env.shadow.lookup(uint32_t(lfn), &pfa), strf("LFN %llu has no home", (unsigned long long)lfn));
    env.nand.set_read_fault(pfa, 8);
    env.ref.mark_suspect_frame(lfn);
  }

  // Dirty lines 0 to 9 whole, write a few bytes of line 50, then miss on line 20
  for (uint64_t lfn : frames) {
    b.room();
    env.host.write_random(b.id(), Bench::addr(lfn, 0), 20, b.rng(), false);
    Beat data = b.rng().beat();
    env.host.write(b.id(), Bench::addr(lfn, 50), {data}, {0x0000ff0fu});
    env.host.read(b.id(), Bench::addr(lfn, 20), 2);
  }
  b.idle();

  // Clean and evict, then read back from the new NAND copy
  env.flush(b.long_wait());
  b.displace(72000, 2048);
  uint64_t nand_reads = env.nand.host_reads;
  std::vector<std::shared_ptr<HostTxn>> whole, partial;
  for (uint64_t lfn : frames) {
    b.room();
    whole.push_back(env.host.read(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame));
    partial.push_back(env.host.read(b.id(), Bench::addr(lfn, 50), 1));
  }
  for (uint64_t lfn : neighbours) env.host.read(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame);
  b.idle();
  std::printf("read-back took %llu host reads from NAND\n", (unsigned long long)(env.nand.host_reads - nand_reads));
  env.check(env.nand.host_reads > nand_reads, "the read-back never reached the NAND");

  // Exactly the beats that no line and no written byte covers are poisoned
  int expected = kBeatsPerFrame - 20 - 1;
  int wrong = 0;
  for (size_t i = 0; i < frames.size(); ++i) {
    if (whole[i]->slverr_beats != expected && ++wrong <= 4)
      std::printf("LFN %llu: %d poisoned beats, expected %d\n", (unsigned long long)frames[i], whole[i]->slverr_beats,
                  expected);
    env.check(partial[i]->slverr_beats == 0,
              strf("LFN %llu: the partly written beat of line 50 reads as poisoned", (unsigned long long)frames[i]));
  }
  std::printf("poisoned beats per frame expected %d, %d frames differ; %llu poisoned beats in all\n", expected, wrong,
              (unsigned long long)env.ref.slverr_reads);
  env.check(wrong == 0, strf("%d frames with a different number of poisoned beats", wrong));
}

// A stale mapping that never resolves ends with SLVERR and an error-log entry
void test_stale_bound(Env& env) {
  Bench b(env);
  bring_up(env);
  uint64_t other = 11000;
  b.settle({other}, 73000);
  uint32_t other_home = 0;
  env.check(env.shadow.lookup(uint32_t(other), &other_home), "the settled frame has no home");

  // Find an erased page pair to point at
  uint32_t erased = 0;
  bool found = false;
  for (int block = env.config.nand.blocks - 1; block > 0 && !found; --block)
    if (!env.nand.page_programmed(3, block, env.config.nand.pages - 1)) {
      erased = Pfa::make(3, block, env.config.nand.pages - 1, 0, 0);
      found = true;
    }
  env.check(found, "no erased page to point a mapping at");

  // Push the L2P lines of the targets out of the mapping cache, then break them
  std::vector<uint64_t> targets = {20000, 20160};
  std::vector<uint32_t> homes = {other_home, erased};
  std::printf("cycle %llu: reading 1,200 unmapped frames on distinct mapping lines\n", (unsigned long long)env.now());
  for (int i = 0; i < 1200; ++i) {
    b.room(64);
    env.host.read(b.id(), Bench::addr(40000 + uint64_t(i) * 16, 0), 2);
  }
  b.idle();
  env.shadow.invalidate("the test writes L2P words behind the bridge");
  for (size_t i = 0; i < targets.size(); ++i) {
    uint64_t word_addr = kDramL2pBase + targets[i] * 4;
    Beat data = zero_beat();
    uint32_t word = 0x80000000u | homes[i];
    std::memcpy(data.b + (word_addr & 31), &word, 4);
    env.dram.poke(word_addr & ~31ull, data, 0xfu << (word_addr & 31));
    env.ref.mark_suspect_frame(targets[i]);
    std::printf("LFN %llu now maps to %s\n", (unsigned long long)targets[i], Pfa::str(homes[i]).c_str());
  }
  while (env.apb_read(kRegErrlogStatus) & 0x1f) env.apb_write(kRegErrlogPop, 0);

  // Count the NAND reads of each broken home
  std::vector<int> tries(targets.size(), 0);
  env.monitors.push_back([&](uint64_t) {
    for (const auto& bus : env.pins.nand) {
      if (!(bus.cmd_valid && bus.cmd_ready) || (bus.cmd_data & 0xf) != uint64_t(kNandRead)) continue;
      int die = int((bus.cmd_data >> 4) & 0xf);
      int block = int((bus.cmd_data >> 8) & 0x7ff);
      int page = int((bus.cmd_data >> 19) & 0x7ff);
      for (size_t i = 0; i < homes.size(); ++i)
        if (die == Pfa::die(homes[i]) && block == Pfa::block(homes[i]) && page == Pfa::page(homes[i])) ++tries[i];
    }
  });
  std::vector<std::shared_ptr<HostTxn>> reads;
  for (uint64_t lfn : targets) reads.push_back(env.host.read(b.id(), Bench::addr(lfn, 5), 2));
  // Stop short of the watchdog so that the tries are reported
  uint64_t start = env.now();
  while (!(reads[0]->done && reads[1]->done) && env.now() - start < env.config.watchdog * 9 / 10) env.step();
  env.monitors.pop_back();
  if (!(reads[0]->done && reads[1]->done)) {
    for (size_t i = 0; i < targets.size(); ++i)
      std::printf("LFN %llu: %d NAND reads of its stale home, read %s\n", (unsigned long long)targets[i], tries[i],
                  reads[i]->done ? "done" : "still waiting");
    throw TestFailure(strf("reads of stale mappings still waiting after %llu cycles",
                           (unsigned long long)(env.now() - start)));
  }

  // Every beat is SLVERR and each read left one stale-mapping entry
  for (size_t i = 0; i < targets.size(); ++i)
    env.check(tries[i] > 0, strf("LFN %llu: no NAND read of the written L2P word's frame, so the bridge still used "
                                 "its own copy of the mapping line and the test proves nothing",
                                 (unsigned long long)targets[i]));
  for (size_t i = 0; i < targets.size(); ++i) {
    std::printf("LFN %llu: %d NAND reads of its stale home, %d of 2 beats SLVERR, %llu cycles\n",
                (unsigned long long)targets[i], tries[i], reads[i]->slverr_beats,
                (unsigned long long)(reads[i]->done - reads[i]->ordered));
    env.check(reads[i]->slverr_beats == 2,
              strf("LFN %llu: %d of 2 beats SLVERR", (unsigned long long)targets[i], reads[i]->slverr_beats));
  }
  int stale_entries = 0;
  for (int i = 0; i < 16 && (env.apb_read(kRegErrlogStatus) & 0x1f); ++i) {
    uint32_t entry = env.apb_read(kRegErrlogEntry);
    uint32_t info = env.apb_read(kRegErrlogInfo);
    std::printf("error log: code %u, source %u, information %08x\n", entry & 0xf, (entry >> 4) & 0xf, info);
    bool ours = false;
    for (size_t k = 0; k < targets.size(); ++k) ours |= info == targets[k] || info == homes[k];
    if (int(entry & 0xf) == kErrCodeStale && int((entry >> 4) & 0xf) == kErrSourceMiss && ours)
      ++stale_entries;
    env.apb_write(kRegErrlogPop, 0);
  }
  env.check(stale_entries == 2, strf("%d stale-mapping entries in the error log, expected 2", stale_entries));
  for (size_t i = 0; i < targets.size(); ++i)
    env.check(tries[i] <= kStaleTriesSpec, strf("LFN %llu: %d tries, the specification allows %d",
                                                (unsigned long long)targets[i], tries[i], kStaleTriesSpec));
}

// Program stream rate with DRAM otherwise idle
void test_program_rate(Env& env) {
  Bench b(env);
  bring_up(env);

  // Dirty whole frames, enough for 16 page pairs per channel
  int frames = 8 * 16 * env.config.nand.channels;
  for (int i = 0; i < frames; ++i) {
    b.room();
    env.host.write_random(b.id(), Bench::addr(12000 + uint64_t(i), 0), kBeatsPerFrame, b.rng(), false);
  }
  b.idle();
  env.wait_quiet(2000, b.long_wait());

  // Time each page pair from its command and from its first data beat
  struct Stream {
    std::deque<uint64_t> commands;
    uint64_t beats = 0;
    uint64_t first = 0;
  };
  std::vector<Stream> streams(env.config.nand.channels);
  std::vector<uint64_t> to_first, stream_time;
  uint64_t first_command = 0, last_beat = 0;
  env.monitors.push_back([&](uint64_t now) {
    for (size_t c = 0; c < env.pins.nand.size(); ++c) {
      const NandBus& bus = env.pins.nand[c];
      Stream& s = streams[c];
      if (bus.cmd_valid && bus.cmd_ready && (bus.cmd_data & 0xf) == uint64_t(kNandProgram)) {
        if (first_command == 0) first_command = now;
        s.commands.push_back(now);
      }
      if (!(bus.wr_tvalid && bus.wr_tready) || s.commands.empty()) continue;
      last_beat = now;
      if (s.beats == 0) {
        s.first = now;
        to_first.push_back(now - s.commands.front());
      }
      if (++s.beats < uint64_t(kFramesPerPair * kPacketBeats)) continue;
      s.commands.pop_front();
      stream_time.push_back(now + 1 - s.first);
      s.beats = 0;
    }
  });
  env.flush(b.long_wait());
  env.monitors.pop_back();

  auto report = [](const char* what, std::vector<uint64_t> v) -> uint64_t {
    if (v.empty()) return 0;
    std::sort(v.begin(), v.end());
    double mean = 0;
    for (uint64_t x : v) mean += double(x);
    mean /= double(v.size());
    std::printf("%s: %zu page pairs, best %llu, median %llu, worst %llu, mean %.0f cycles\n", what, v.size(),
                (unsigned long long)v.front(), (unsigned long long)v[v.size() / 2], (unsigned long long)v.back(), mean);
    return v.back();
  };
  report("program command to first data beat", to_first);
  uint64_t worst = report("first to last data beat of a page pair", stream_time);

  // Report the program rate over the whole flush, which one program per die bounds
  if (!stream_time.empty() && last_beat > first_command) {
    uint64_t span = last_beat + 1 - first_command;
    std::printf("program rate: %zu page pairs from the first command to the last data beat in %llu cycles, "
                "%.2f page pairs per tPROG\n", stream_time.size(), (unsigned long long)span,
                double(stream_time.size()) * double(timing_set(env.config.ci_timing).t_program) / double(span));
  }
  env.check(stream_time.size() >= size_t(frames / kFramesPerPair),
            strf("%zu page pairs programmed for %d frames", stream_time.size(), frames));

  // Eight packets of 130 beats is 1,040 cycles; a tenth more is allowed for gaps
  env.check(worst <= 1144, strf("a page pair took %llu cycles from its first to its last beat, limit 1,144",
                                (unsigned long long)worst));
}

TestRegistrar w_withheld({"host_w_withheld", "Bursts; Outstanding requests and ordering", false, test_host_w_withheld});
TestRegistrar poison_clean({"poison_clean", "Where requests meet; Responses", false, test_poison_clean});
TestRegistrar stale_bound({"stale_bound", "Error log and interrupt; Responses", false, test_stale_bound});
TestRegistrar program_rate({"program_rate", "NAND channel contract", false, test_program_rate});

}  // namespace
}  // namespace iol
