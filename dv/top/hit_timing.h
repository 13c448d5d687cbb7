// Read hit timing helpers of the top-level tests
#pragma once

#include <algorithm>
#include <set>

#include "env.h"

namespace iol {

constexpr int kDramIdBits = 8;
constexpr int64_t kHitBound = 8;
constexpr uint64_t kPoisonEntryBytes = 16;

// Poison map span at the product's 32,768 cache frames, which covers every smaller cache
constexpr uint64_t kDramPoisonEnd = kDramPoisonBase + kPoisonEntryBytes * 2048 * 16;

// Reset the bridge and wait until the host port opens
inline void bring_up(Env& env) {
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
}

// Pick distinct random frames, in address order
inline std::vector<uint64_t> random_frames(Env& env, size_t count) {
  std::set<uint64_t> picked;
  while (picked.size() < count) picked.insert(env.rng.below(env.config.logical_frames - 1));
  return std::vector<uint64_t>(picked.begin(), picked.end());
}

// DRAM reads of the cache frames and of the poison map, by address
inline bool in_cache_region(const DramRead& r) { return r.addr >= kDramCacheBase && r.addr < kDramStagingBase; }
inline bool in_poison_region(const DramRead& r) { return r.addr >= kDramPoisonBase && r.addr < kDramPoisonEnd; }
inline int64_t dram_latency(const DramRead& r) { return int64_t(r.first_valid - r.accepted); }
inline int64_t host_latency(const HostTxn& t) { return int64_t(t.first_valid - t.ordered); }

// A DRAM read that started after the host AR and whose first beat came no later than the host's
inline bool inside(const DramRead& r, const HostTxn& t) {
  return r.accepted >= t.ordered && r.first_valid <= t.first_valid;
}

// Earliest host-class read of the cache region that covers the offset of the host read's first beat
inline const DramRead* line_read(Env& env, const HostTxn& t) {
  uint64_t offset = t.burst.addr & 0xfe0u;
  const DramRead* found = nullptr;
  for (const auto& r : env.dram.read_log) {
    if ((r.id >> (kDramIdBits - 1)) & 1) continue;
    if (!in_cache_region(r) || !inside(r, t)) continue;
    uint64_t low = r.addr & 0xfffu;
    if (offset < low || offset >= low + uint64_t(r.beats) * kBeatBytes) continue;
    if (!found || r.accepted < found->accepted) found = &r;
  }
  return found;
}

// Earliest poison-map read of either ID class during the host read
inline const DramRead* map_read(Env& env, const HostTxn& t) {
  const DramRead* found = nullptr;
  for (const auto& r : env.dram.read_log)
    if (in_poison_region(r) && inside(r, t) && (!found || r.accepted < found->accepted)) found = &r;
  return found;
}

// Whether a poison-map read covers the entry of the cache frame that a line read names
inline bool covers_entry(const DramRead& map, const DramRead& line) {
  uint64_t entry = kDramPoisonBase + ((line.addr - kDramCacheBase) >> 12) * kPoisonEntryBytes;
  return entry >= map.addr && entry < map.addr + uint64_t(map.beats) * kBeatBytes;
}

// Cycles from the host AR to the first R valid, less the round trip of the DRAM read
// that served the first beat
inline bool hit_extra(Env& env, const HostTxn& t, int64_t* extra) {
  const DramRead* found = line_read(env, t);
  if (!found) return false;
  *extra = host_latency(t) - dram_latency(*found);
  return true;
}

struct Stats {
  const char* name;
  uint64_t count = 0;
  int64_t worst = -1000000;
  double total = 0;
  void add(int64_t value) {
    ++count;
    worst = std::max(worst, value);
    total += double(value);
  }
  double mean() const { return count ? total / double(count) : 0.0; }
};

// Answer every DRAM read after 10 to 40 cycles, in any order across IDs, with no AR stall and
// no R bubble, interleaving beats of different IDs after a beat with the given chance
inline void timing_dram(Env& env, double interleave) {
  DramConfig& dram = env.dram.config();
  dram.latency = 10;
  dram.latency_max = 40;
  dram.ar_stall = 0.0;
  dram.r_stall = 0.0;
  dram.out_of_order = true;
  dram.interleave = interleave;
}

// Check the response of every beat of a read against the poison of its line, printing the first
// eight that differ; a line whose bit is set in the clean mask answers OKAY, any other SLVERR
inline void check_poison_responses(const HostTxn& t, int index, int line, int half, int length, uint64_t clean_mask,
                            int* wrong) {
  for (int k = 0; k < length; ++k) {
    int beat_line = line + (half + k) / 2;
    uint8_t want = ((clean_mask >> beat_line) & 1) ? kRespOkay : kRespSlvErr;
    uint8_t got = k < int(t.rresp.size()) ? t.rresp[k] : 0xff;
    if (got != want && ++*wrong <= 8)
      std::printf("read %d at %llx beat %d (line %d, %s): RRESP %d, expected %d\n", index,
                  (unsigned long long)t.burst.addr, k, beat_line, want == kRespOkay ? "clean" : "poisoned", got, want);
  }
}

// Print one kind of timed hits with the count over the bound
inline void print_kind(const Stats& s, int late) {
  std::printf("%s: %llu, worst %lld, mean %.2f cycles beyond the DRAM latency, %d over the bound of %lld\n", s.name,
              (unsigned long long)s.count, s.count ? (long long)s.worst : 0LL, s.mean(), late, (long long)kHitBound);
}

// Every timed read must be a hit: no host-class NAND read since the count was taken
inline void check_all_hits(Env& env, uint64_t host_nand_reads) {
  env.check(env.nand.host_reads == host_nand_reads,
            strf("%llu host-class NAND reads during the hits, every read should hit",
                 (unsigned long long)(env.nand.host_reads - host_nand_reads)));
}

}  // namespace iol
