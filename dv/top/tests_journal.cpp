// Top-level tests of the journal, checkpoints and recovery

#include <algorithm>
#include <cstdlib>
#include <sstream>

#include "tests.h"

namespace iol {
namespace {

constexpr uint8_t kPageImage = 0x02;
constexpr uint8_t kPageJournal = 0x03;
constexpr uint8_t kPageCheckpoint = 0x04;
constexpr uint8_t kPageBlockTable = 0x05;
constexpr uint8_t kPageCommit = 0x06;
constexpr uint8_t kPageMasks = 0x07;
constexpr uint32_t kCommitSegment = 0xffffffffu;
constexpr uint32_t kRecoveryFromNand = 2;
constexpr uint32_t kRecoveryBlank = 3;
constexpr uint64_t kDramSeqBase = 0x200000000ull;
constexpr uint64_t kSegmentFrames = 2048;
constexpr int kEntriesPerFrame = 256;
constexpr uint32_t kMapped = 1u << 31;
constexpr uint32_t kPfaMask = 0x1fffffffu;

uint64_t long_wait(const Env& env) { return 50 * env.config.watchdog; }

// Fail the test once it runs past its cycle limit
void arm_cycle_limit(Env& env, uint64_t fallback) {
  uint64_t limit = plusarg_number(env, "max_cycles", fallback);
  std::printf("cycle limit of the test: %llu cycles\n", (unsigned long long)limit);
  env.monitors.push_back([limit](uint64_t now) {
    if (now == limit) failures().fail(strf("cycle watchdog: the test ran past %llu cycles", (unsigned long long)limit));
  });
}

// Host traffic ---------------------------------------------------------------------

// Traffic over a pool of frames in runs of consecutive LFNs, one run in each of
// several segments, so that checkpoint rounds have several segments to copy
class Load {
 public:
  explicit Load(Env& e) : env(e) {}

  Env& env;
  std::set<uint64_t> lfns;
  std::vector<uint64_t> pool;
  std::vector<uint32_t> ids = {0, 1, 2, 4, 7, 33, 128, 254};
  size_t cursor = 0;

  // Cycle at which each written line (LFN x 64 + line) last had a write issued
  std::unordered_map<uint64_t, uint64_t> written_at;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }

  // Choose the pool: runs of span / runs frames at random places of random segments
  void choose_pool(uint64_t span, uint64_t runs) {
    uint64_t capacity = env.config.logical_frames;
    uint64_t segments = (capacity + kSegmentFrames - 1) / kSegmentFrames;
    runs = std::max<uint64_t>(1, std::min(runs, segments));
    uint64_t length = std::max<uint64_t>(1, span / runs);
    std::vector<uint64_t> order(segments);
    for (uint64_t s = 0; s < segments; ++s) order[s] = s;
    for (uint64_t s = segments; s > 1; --s) std::swap(order[s - 1], order[rng().below(s)]);
    std::set<uint64_t> chosen;
    for (uint64_t r = 0; r < runs; ++r) {
      uint64_t first = order[r] * kSegmentFrames;
      uint64_t room_left = std::min(kSegmentFrames, capacity - first);
      uint64_t take = std::min(length, room_left);
      uint64_t start = first + rng().below(room_left - take + 1);
      for (uint64_t i = 0; i < take; ++i) chosen.insert(start + i);
    }
    pool.assign(chosen.begin(), chosen.end());
    std::printf("traffic pool: %zu frames in %llu runs over %llu of %llu segments\n", pool.size(),
                (unsigned long long)runs, (unsigned long long)runs, (unsigned long long)segments);
  }

  void room(size_t limit = 32) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(env), "room in the host queue");
  }
  void idle() { env.wait_host_idle(long_wait(env)); }

  void note_write(uint64_t lfn, int first_beat, int beats) {
    lfns.insert(lfn);
    for (int line = first_beat / 2; line <= (first_beat + beats - 1) / 2 && line < 64; ++line)
      written_at[lfn * 64 + uint64_t(line)] = env.now();
  }
  void write_line(uint64_t lfn, int line) {
    room();
    note_write(lfn, line * 2, 2);
    env.host.write_random(id(), addr(lfn, line), 2, rng(), false);
  }
  void write_frame(uint64_t lfn) {
    room();
    note_write(lfn, 0, kBeatsPerFrame);
    env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
  }
  void read_frame(uint64_t lfn) {
    room();
    env.host.read(id(), addr(lfn, 0), kBeatsPerFrame);
  }

  // Issue one request of a mix of sequential frames, random lines and partial writes
  void mixed_op(double write_share) {
    uint64_t kind = rng().below(100);
    if (kind < 20) {
      uint64_t lfn = pool[cursor];
      cursor = (cursor + 1) % pool.size();
      if (rng().chance(write_share))
        write_frame(lfn);
      else
        read_frame(lfn);
      return;
    }
    uint64_t lfn = pool[rng().below(pool.size())];
    int line = int(rng().below(64));
    int beats = int(rng().range(1, 8));
    if (line * 2 + beats > kBeatsPerFrame) beats = 2;
    room();
    if (rng().chance(write_share)) {
      note_write(lfn, line * 2, beats);
      env.host.write_random(id(), addr(lfn, line), beats, rng(), kind < 40);
    } else {
      env.host.read(id(), addr(lfn, line), beats);
    }
  }

  void until(uint64_t cycle, double write_share) {
    while (env.now() < cycle) mixed_op(write_share);
  }

  // Read back every byte of every frame written so far
  void verify(const char* what) {
    std::printf("cycle %llu: reading back all %zu frames written (%s)\n", (unsigned long long)env.now(), lfns.size(),
                what);
    uint64_t beats = env.ref.checked_beats;
    for (uint64_t lfn : lfns) read_frame(lfn);
    idle();
    uint64_t checked = env.ref.checked_beats - beats;
    std::printf("cycle %llu: %llu beats checked\n", (unsigned long long)env.now(), (unsigned long long)checked);
    env.check(checked >= lfns.size() * kBeatsPerFrame,
              strf("%llu beats checked %s, expected %llu", (unsigned long long)checked, what,
                   (unsigned long long)(lfns.size() * kBeatsPerFrame)));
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

// Cycle of the last reset release
uint64_t reset_release = 0;

// Registers a test writes again after every reset
std::function<void(Env&)> configure;

void bring_up(Env& env) {
  recoveries.clear();
  deferred.clear();
  bool geometry = plusarg_flag(env, "dies");
  if (geometry && env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset of a blank NAND\n", (unsigned long long)env.now());
  env.reset([&] { reset_release = env.now(); });
  env.wait_port_open();
  read_recovery(env, kRecoveryBlank, "of a blank NAND");
  env.apply_timing_registers();
  if (geometry) check_geometry(env);
  if (configure) configure(env);
}

// Data frames in NAND at the last reset release, to tell the faults of a home apart
std::unordered_map<uint32_t, FrameInfo> frames_at_reset;

void note_frames_at_reset(const Env& env) {
  frames_at_reset.clear();
  for (uint32_t pfa : env.nand.frames_of_type(kPageData)) frames_at_reset[pfa] = *env.nand.frame_info(pfa);
}

std::string history(uint32_t pfa) {
  auto it = frames_at_reset.find(pfa);
  if (it == frames_at_reset.end()) return "no data frame there at the last reset";
  return strf("at the last reset it held LFN %u, sequence number %llu, programmed at cycle %llu", it->second.lfn,
              (unsigned long long)it->second.seq, (unsigned long long)it->second.program_cycle);
}

// Homes of the mapping rebuilt from NAND at the last reset release
std::unordered_map<uint32_t, uint32_t> homes_at_reset;

void note_homes_at_reset(const Env& env);

std::string rebuilt_home(uint64_t lfn) {
  auto it = homes_at_reset.find(uint32_t(lfn));
  if (it == homes_at_reset.end()) return "unmapped by the rule of recovery at the last reset";
  return "mapped to " + Pfa::str(it->second) + " by the rule of recovery at the last reset";
}

// Reset with one read and one write waiting at the port from the first cycle.
// The hook runs at reset release, before recovery has taken a cycle.
void restart(Env& env, Load& t, const char* what, uint32_t expected = kRecoveryFromNand,
             const std::function<void()>& at_release = nullptr) {
  std::printf("cycle %llu: reset (%s), with an AR and an AW waiting from the first cycle\n",
              (unsigned long long)env.now(), what);
  env.reset([&] {
    reset_release = env.now();
    note_frames_at_reset(env);
    note_homes_at_reset(env);
    if (at_release) at_release();
    if (t.lfns.empty()) return;
    std::vector<uint64_t> all(t.lfns.begin(), t.lfns.end());
    env.host.read(t.id(), Load::addr(all[t.rng().below(all.size())], int(t.rng().below(64))), 2);
    uint64_t lfn = all[t.rng().below(all.size())];
    int line = int(t.rng().below(64));
    t.note_write(lfn, line * 2, 2);
    env.host.write_random(t.id(), Load::addr(lfn, line), 2, t.rng(), false);
  });
  env.wait_port_open();
  read_recovery(env, expected, what);
  env.apply_timing_registers();
  if (configure) configure(env);
}

// Flush while the host keeps writing; the reference model takes the edges.
// The hook runs in the cycle flush_ack is seen.
uint64_t flush_in_traffic(Load& t, double write_share, const std::function<void()>& at_ack = nullptr) {
  Env& env = t.env;
  uint64_t start = env.now();
  env.pins.misc.flush_req = true;
  while (!env.pins.misc.flush_ack) {
    if (env.now() - start > long_wait(env)) throw TestFailure("flush_ack never rose during host traffic");
    // Keep a light load, one request in about 40 cycles and few writes, so that
    // the flush ends soon and most lines stay as the flush found them
    if (env.host.pending() < 8 && env.rng.chance(0.025))
      t.mixed_op(write_share / 4);
    else
      env.step();
  }
  uint64_t took = env.now() - start;
  if (at_ack) at_ack();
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
  uint64_t moved = 0;
  int by_state[8] = {0};
};

// Newest data frame of each LFN programmed since the last reset release, by
// sequence number and then by program cycle, because a relocation keeps the
// sequence number of its source
struct Copy {
  uint32_t pfa = 0;
  const FrameInfo* info = nullptr;
};

std::unordered_map<uint32_t, Copy> copies_since_reset(const Env& env) {
  std::unordered_map<uint32_t, Copy> newest;
  for (uint32_t pfa : env.nand.frames_of_type(kPageData)) {
    const FrameInfo* info = env.nand.frame_info(pfa);
    if (!info || info->program_cycle < reset_release || info->lfn >= env.config.logical_frames) continue;
    Copy& c = newest[info->lfn];
    if (!c.info || info->seq > c.info->seq || (info->seq == c.info->seq && info->program_cycle > c.info->program_cycle))
      c = Copy{pfa, info};
  }
  return newest;
}

// One pass over the mapping, the sequence table and every block's valid count;
// return the faults. Recovery writes the whole L2P table and the sequence table
// to DRAM, but later updates can stay in the mapping cache, whose dirty lines
// reach DRAM only when they are evicted. An LFN with a data frame programmed
// since the reset is therefore taken to map to the newest such frame when that
// frame is at least as new as the home that recovery wrote.
std::vector<std::string> mapping_faults(Env& env, PoolView* pool, uint64_t* mapped) {
  std::vector<std::string> faults;
  std::map<uint32_t, int> counts;
  std::unordered_map<uint32_t, uint32_t> owner;
  std::unordered_map<uint32_t, Copy> since = copies_since_reset(env);
  uint64_t moved_homes = 0;
  *mapped = 0;
  for (uint64_t lfn = 0; lfn < env.config.logical_frames; ++lfn) {
    uint32_t word = dram_word(env, kDramL2pBase + 4 * lfn);
    uint64_t table_seq = dram_dword(env, kDramSeqBase + 8 * lfn);

    // Take the newest copy programmed since the reset over the table in DRAM
    auto newer = since.find(uint32_t(lfn));
    bool moved = newer != since.end() && (!(word & kMapped) || newer->second.info->seq >= table_seq);
    if (!moved && !(word & kMapped)) continue;
    ++*mapped;
    moved_homes += moved ? 1 : 0;
    uint32_t pfa = moved ? newer->second.pfa : word & kPfaMask;
    std::string source = moved ? "the newest copy programmed since the reset" : "the L2P table in DRAM";
    if (!owner.emplace(pfa, uint32_t(lfn)).second)
      faults.push_back(strf("LFN %llu and %u share home %s", (unsigned long long)lfn, owner[pfa], Pfa::str(pfa).c_str()));
    const FrameInfo* info = env.nand.frame_info(pfa);
    if (!info) {
      faults.push_back(strf("LFN %llu maps to %s in %s, which holds no programmed frame (%s; %s)",
                            (unsigned long long)lfn, Pfa::str(pfa).c_str(), source.c_str(), history(pfa).c_str(),
                            rebuilt_home(lfn).c_str()));
    } else if (info->type != kPageData || info->lfn != lfn) {
      faults.push_back(strf("LFN %llu maps to %s in %s, which holds type %02x for LFN %u (%s; %s)",
                            (unsigned long long)lfn, Pfa::str(pfa).c_str(), source.c_str(), info->type, info->lfn,
                            history(pfa).c_str(), rebuilt_home(lfn).c_str()));
    } else if (!moved && table_seq != info->seq) {
      // Only recovery writes the sequence table, so it is compared for homes that recovery chose
      faults.push_back(strf("LFN %llu: sequence table holds %llu, its home %s carries %llu", (unsigned long long)lfn,
                            (unsigned long long)table_seq, Pfa::str(pfa).c_str(), (unsigned long long)info->seq));
    }
    ++counts[(uint32_t(Pfa::die(pfa)) << 11) | uint32_t(Pfa::block(pfa))];
  }

  // Compare every block's valid count and collect the block states
  *pool = PoolView();
  pool->moved = moved_homes;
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

// Check every mapped LFN's home and every block's valid count against the
// mapping. Collection or cleaning that moves frames during the pass makes it
// retry, because the counts then lag the mapping.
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
  std::printf("cycle %llu: mapping checked %s: %llu LFNs mapped, %llu of them to copies programmed since the reset, "
              "%zu faults\n",
              (unsigned long long)env.now(), when, (unsigned long long)mapped, (unsigned long long)pool.moved,
              faults.size());
  std::printf("block states: %d free, %d open, %d closed, %d erasing, %d retiring, %d bad, %d not yet erased; "
              "FREE_BLOCKS %u\n",
              pool.by_state[0], pool.by_state[1], pool.by_state[2], pool.by_state[3], pool.by_state[4],
              pool.by_state[5], pool.by_state[6], pool.free_blocks);
  return pool;
}

// Let the mapping updates in flight finish. The callers only read since the
// last recovery, apart from one write, but collection can still move frames.
void settle(Load& t) {
  t.idle();
  t.env.run(5000);
}

// System pages in NAND ----------------------------------------------------------

// One journal entry or checkpoint record
struct Entry {
  uint32_t lfn = 0;
  uint32_t word = 0;
  uint64_t seq = 0;
  bool operator==(const Entry& o) const { return lfn == o.lfn && word == o.word && seq == o.seq; }
};

Entry entry_at(const std::vector<Beat>& packet, int index) {
  const Beat& beat = packet[2 + index / 2];
  int bit = (index % 2) * 128;
  return Entry{uint32_t(beat.field(bit, 32)), uint32_t(beat.field(bit + 32, 32)), beat.field(bit + 64, 64)};
}

uint64_t block_key(uint32_t pfa) { return (uint64_t(Pfa::die(pfa)) << 11) | uint64_t(Pfa::block(pfa)); }
int frame_index(uint32_t pfa) { return Pfa::plane(pfa) * 4 + Pfa::slot(pfa); }

// Journal frames, checkpoint copies and commit records in NAND, decoded from the spare beats
struct SystemView {
  // Commit records by round: J(k) and the cycle of the program
  std::map<uint64_t, uint64_t> commit_position;
  std::map<uint64_t, uint64_t> commit_cycle;

  // J(k) of every round seen in a copy or commit record
  std::map<uint64_t, uint64_t> round_position;

  // Checkpoint copy frames by round, then segment, and how many frames of each copy
  std::map<uint64_t, std::map<uint32_t, std::vector<uint32_t>>> copies;

  // Journal entries by position, the newest frame's scan mark and the end of the journal
  std::map<uint64_t, Entry> entries;
  uint64_t journal_frames = 0;
  uint64_t journal_end = 0;
  uint64_t scan_mark = 0;
  bool has_journal = false;

  // Blocks holding system pages: newest round of a copy, last journal position
  struct Block {
    int64_t newest_round = -1;
    uint64_t journal_end = 0;
    bool has_journal = false;
    bool only_system = true;
    uint64_t first_program = ~0ull;
  };
  std::map<uint64_t, Block> blocks;

  std::vector<std::string> faults;

  int64_t newest_commit() const { return commit_position.empty() ? -1 : int64_t(commit_position.rbegin()->first); }
};

void fault(SystemView& v, const std::string& what) {
  if (v.faults.size() < 64) v.faults.push_back(what);
}

SystemView read_system(const Env& env) {
  const NandModel& nand = env.nand;
  SystemView v;

  // Checkpoint copies and commit records
  for (uint32_t pfa : nand.frames_of_type(kPageCheckpoint)) {
    const FrameInfo* info = nand.frame_info(pfa);
    const std::vector<Beat>* packet = nand.frame_packet(pfa);
    if (!info || !packet) continue;
    uint64_t round = (*packet)[0].field(104, 64);
    uint64_t position = (*packet)[1].field(128, 64);
    auto known = v.round_position.emplace(round, position);
    if (!known.second && known.first->second != position)
      fault(v, strf("round %llu carries J(k) %llu at %s and %llu elsewhere", (unsigned long long)round,
                    (unsigned long long)position, Pfa::str(pfa).c_str(), (unsigned long long)known.first->second));
    SystemView::Block& b = v.blocks[block_key(pfa)];
    b.newest_round = std::max(b.newest_round, int64_t(round));
    if (info->lfn == kCommitSegment) {
      v.commit_position[round] = position;
      uint64_t& cycle = v.commit_cycle[round];
      cycle = cycle ? std::min(cycle, info->program_cycle) : info->program_cycle;
    } else {
      v.copies[round][info->lfn].push_back(pfa);
    }
  }

  // Journal frames
  uint64_t newest_first = 0;
  for (uint32_t pfa : nand.frames_of_type(kPageJournal)) {
    const FrameInfo* info = nand.frame_info(pfa);
    const std::vector<Beat>* packet = nand.frame_packet(pfa);
    if (!info || !packet) continue;
    uint32_t count = info->lfn;
    uint64_t first = (*packet)[1].field(128, 64);
    uint64_t mark = (*packet)[0].field(104, 64);
    ++v.journal_frames;
    if (count > uint32_t(kEntriesPerFrame)) {
      fault(v, strf("journal frame %s holds %u entries", Pfa::str(pfa).c_str(), count));
      continue;
    }
    if (count == 0) continue;
    for (uint32_t i = 0; i < count; ++i) {
      Entry e = entry_at(*packet, int(i));
      auto put = v.entries.emplace(first + i, e);
      if (!put.second && !(put.first->second == e))
        fault(v, strf("journal position %llu holds LFN %u word %08x in %s and LFN %u word %08x elsewhere",
                      (unsigned long long)(first + i), e.lfn, e.word, Pfa::str(pfa).c_str(), put.first->second.lfn,
                      put.first->second.word));
    }
    uint64_t end = first + count;
    if (!v.has_journal || end > v.journal_end || (end == v.journal_end && first >= newest_first)) {
      v.journal_end = end;
      newest_first = first;
      v.scan_mark = mark;
    }
    v.has_journal = true;
    SystemView::Block& b = v.blocks[block_key(pfa)];
    b.has_journal = true;
    b.journal_end = std::max(b.journal_end, end);
  }

  // Classify what else each system block holds
  for (auto& [key, b] : v.blocks) {
    int die = int(key >> 11);
    int block = int(key & 0x7ff);
    for (int page = 0; page < nand.config().pages; ++page)
      for (int f = 0; f < kFramesPerPair; ++f) {
        const FrameInfo* info = nand.frame_info(Pfa::make(die, block, page, f >> 2, f & 3));
        if (!info) continue;
        b.first_program = std::min(b.first_program, info->program_cycle);
        if (info->type != kPageJournal && info->type != kPageCheckpoint && info->type != kPageEmpty)
          b.only_system = false;
      }
  }
  return v;
}

// Where a rebuilt mapping points an LFN
struct Home {
  uint32_t pfa = 0;
  uint64_t seq = 0;
};

struct Rebuilt {
  std::unordered_map<uint32_t, Home> map;
  int64_t round = -1;
  uint64_t replay_from = 0;
  uint64_t replayed = 0;
  uint64_t copies = 0;
  uint64_t scanned = 0;
  uint64_t replaced = 0;
  std::vector<std::string> faults;
};

void apply(Rebuilt& r, const Entry& e) {
  if (e.word & kMapped)
    r.map[e.lfn] = Home{e.word & kPfaMask, e.seq};
  else
    r.map.erase(e.lfn);
}

// Rebuild the mapping from NAND by the rule of the specification: the copies of
// rounds K - 1 and newer in round order, the journal from J(K - 1) in position
// order, then, with scan set, every data frame whose stamp is at or above the
// newest journal frame's scan mark
Rebuilt rebuild(const Env& env, const SystemView& v, bool scan) {
  Rebuilt r;
  const NandModel& nand = env.nand;
  r.round = v.newest_commit();
  if (r.round >= 0) {
    uint64_t k = uint64_t(r.round);
    auto older = v.round_position.find(k - 1);
    r.replay_from = (k > 0 && older != v.round_position.end()) ? older->second : v.commit_position.at(k);
    for (const auto& [round, segments] : v.copies) {
      if (int64_t(round) < r.round - 1) continue;
      for (const auto& [segment, frames] : segments) {
        if (frames.size() != size_t(kFramesPerPair) && r.faults.size() < 32 && round <= k)
          r.faults.push_back(strf("the copy of segment %u in committed round %llu has %zu of its %d frames", segment,
                                  (unsigned long long)round, frames.size(), kFramesPerPair));
        ++r.copies;
        for (uint32_t pfa : frames) {
          const std::vector<Beat>* packet = nand.frame_packet(pfa);
          if (!packet) continue;
          for (int i = 0; i < kEntriesPerFrame; ++i) {
            Entry e = entry_at(*packet, i);
            uint64_t want = uint64_t(segment) * kSegmentFrames + uint64_t(frame_index(pfa)) * kEntriesPerFrame + i;
            if (want >= env.config.logical_frames) continue;
            if (e.lfn != want) {
              if (r.faults.size() < 32)
                r.faults.push_back(strf("record %d of copy frame %s (segment %u, round %llu) names LFN %u, not %llu",
                                        i, Pfa::str(pfa).c_str(), segment, (unsigned long long)round, e.lfn,
                                        (unsigned long long)want));
              continue;
            }
            apply(r, e);
          }
        }
      }
    }
  }

  // Replay the journal and look for gaps
  uint64_t expect = r.replay_from;
  for (auto it = v.entries.lower_bound(r.replay_from); it != v.entries.end(); ++it) {
    if (it->first != expect && r.faults.size() < 32)
      r.faults.push_back(strf("journal positions %llu to %llu, which recovery needs, are not in NAND",
                              (unsigned long long)expect, (unsigned long long)(it->first - 1)));
    expect = it->first + 1;
    apply(r, it->second);
    ++r.replayed;
  }
  if (!scan) return r;

  // Scan the data frames stamped at or above the scan mark
  for (uint32_t pfa : nand.frames_of_type(kPageData)) {
    const FrameInfo* info = nand.frame_info(pfa);
    const std::vector<Beat>* packet = nand.frame_packet(pfa);
    if (!info || !packet) continue;
    uint64_t stamp = (*packet)[1].field(128, 64);
    if (v.has_journal && stamp < v.scan_mark) continue;
    ++r.scanned;
    auto it = r.map.find(info->lfn);
    if (it == r.map.end() || info->seq >= it->second.seq) {
      if (it == r.map.end() || it->second.pfa != pfa) ++r.replaced;
      r.map[info->lfn] = Home{pfa, info->seq};
    }
  }
  return r;
}

void note_homes_at_reset(const Env& env) {
  homes_at_reset.clear();
  for (const auto& [lfn, home] : rebuild(env, read_system(env), true).map) homes_at_reset[lfn] = home.pfa;
}

void print_system(const Env& env, const SystemView& v) {
  size_t copy_frames = 0;
  for (const auto& [round, segments] : v.copies)
    for (const auto& [segment, frames] : segments) copy_frames += frames.size();
  std::printf("cycle %llu: system pages in NAND: %zu blocks, %llu journal frames (positions up to %llu, scan mark "
              "%llu), %zu copy frames in %zu rounds, %zu commit records, newest committed round %lld\n",
              (unsigned long long)env.now(), v.blocks.size(), (unsigned long long)v.journal_frames,
              (unsigned long long)v.journal_end, (unsigned long long)v.scan_mark, copy_frames, v.copies.size(),
              v.commit_position.size(), (long long)v.newest_commit());
}

// Compare the lines of a frame in NAND with the reference model; return the lines that differ
int compare_lines(Env& env, uint32_t pfa, uint64_t lfn, const std::vector<int>& lines, std::string* first) {
  const std::vector<Beat>* packet = env.nand.frame_packet(pfa);
  if (!packet) return int(lines.size());
  uint64_t poison = (*packet)[1].field(0, 64);
  uint64_t poison_high = (*packet)[1].field(64, 64);
  int differ = 0;
  for (int line : lines)
    for (int half = 0; half < 2; ++half) {
      int beat = line * 2 + half;
      bool poisoned = beat < 64 ? (poison >> beat) & 1 : (poison_high >> (beat - 64)) & 1;
      uint64_t address = Load::addr(lfn, line, half);
      if (poisoned || env.ref.candidates(address) != 1) continue;
      Beat want = env.ref.value(address);
      if ((*packet)[size_t(2 + beat)] != want) {
        if (!differ && first)
          *first = strf("line %d beat %d of LFN %llu at %s: NAND holds %s, the reference model %s", line, half,
                        (unsigned long long)lfn, Pfa::str(pfa).c_str(), hex_beat((*packet)[size_t(2 + beat)]).c_str(),
                        hex_beat(want).c_str());
        ++differ;
        break;
      }
    }
  return differ;
}

// Check a rebuilt mapping against the harness. Every mapped LFN must point at a
// data frame of that LFN, and every line last written before the given cycle
// must hold the reference model's value in the frame its LFN maps to.
int check_rebuilt(Env& env, Load& t, const Rebuilt& given, uint64_t stable_before, const char* what,
                  bool need_lines = true, const Rebuilt* scanned = nullptr) {
  int faults = 0;
  auto report = [&](const std::string& s) {
    if (++faults <= 8) failures().fail(strf("%s: %s", what, s.c_str()));
  };
  for (const auto& f : given.faults) report(f);

  // A home that collection erased after relocating it, with the relocation not
  // yet in the journal, is taken from the scan when its copy keeps the sequence number
  Rebuilt r = given;
  int relocated = 0;
  if (scanned)
    for (auto& [lfn, home] : r.map) {
      if (env.nand.frame_info(home.pfa)) continue;
      auto it = scanned->map.find(lfn);
      if (it != scanned->map.end() && it->second.seq == home.seq && env.nand.frame_info(it->second.pfa)) {
        home = it->second;
        ++relocated;
      }
    }
  if (relocated) std::printf("note: %d homes were relocated and erased after the journal was written\n", relocated);

  // Every home holds its LFN
  for (const auto& [lfn, home] : r.map) {
    const FrameInfo* info = env.nand.frame_info(home.pfa);
    if (!info)
      report(strf("LFN %u maps to %s, which holds no programmed frame", lfn, Pfa::str(home.pfa).c_str()));
    else if (info->type != kPageData || info->lfn != lfn)
      report(strf("LFN %u maps to %s, which holds type %02x for LFN %u", lfn, Pfa::str(home.pfa).c_str(), info->type,
                  info->lfn));
  }

  // Every stable line reads the reference value
  std::map<uint64_t, std::vector<int>> stable;
  for (const auto& [line, cycle] : t.written_at)
    if (cycle < stable_before) stable[line / 64].push_back(int(line % 64));
  uint64_t lines = 0;
  uint64_t frames = 0;
  for (auto& [lfn, list] : stable) {
    std::sort(list.begin(), list.end());
    auto it = r.map.find(uint32_t(lfn));
    if (it == r.map.end()) {
      report(strf("LFN %llu, written and made durable, is not mapped", (unsigned long long)lfn));
      continue;
    }
    std::string first;
    int differ = compare_lines(env, it->second.pfa, lfn, list, &first);
    if (differ) report(strf("%d of %zu durable lines differ, first %s", differ, list.size(), first.c_str()));
    lines += list.size();
    ++frames;
  }
  std::printf("cycle %llu: %s: round %lld, %llu copies, %llu journal entries from position %llu, %llu frames scanned "
              "(%llu replaced a mapping), %zu LFNs mapped, %llu durable lines of %llu frames compared (%zu frames "
              "written before cycle %llu), %d faults\n",
              (unsigned long long)env.now(), what, (long long)r.round, (unsigned long long)r.copies,
              (unsigned long long)r.replayed, (unsigned long long)r.replay_from, (unsigned long long)r.scanned,
              (unsigned long long)r.replaced, r.map.size(), (unsigned long long)lines, (unsigned long long)frames,
              stable.size(), (unsigned long long)stable_before, faults);
  if (need_lines && !lines) report("no durable line was left to compare");
  return faults;
}

// Rounds, copies and erases of system blocks, polled while a test runs ----------

class RoundWatch {
 public:
  RoundWatch(Env& env, uint64_t every) : env_(env), alive_(std::make_shared<bool>(true)) {
    std::shared_ptr<bool> alive = alive_;
    env.monitors.push_back([this, every, alive](uint64_t now) {
      if (*alive && now % every == 0) poll();
    });
    TimingSet ts = timing_set(env.config.ci_timing);
    grace_ = 4 * ts.t_erase + 40000;
  }
  ~RoundWatch() { *alive_ = false; }

  void poll() {
    SystemView v = read_system(env_);
    for (const auto& f : v.faults) fail(f);
    peak_blocks = std::max(peak_blocks, v.blocks.size());
    peak_rounds = std::max(peak_rounds, v.copies.size());
    journal_frames = std::max(journal_frames, v.journal_frames);
    if (v.journal_end > journal_end) journal_end = v.journal_end;

    // Earliest journal position seen for each segment
    for (const auto& [position, e] : v.entries) {
      uint32_t segment = uint32_t(e.lfn / kSegmentFrames);
      auto it = first_position.find(segment);
      if (it == first_position.end() || position < it->second) first_position[segment] = position;
    }

    // New commit records must carry rising round numbers and positions
    for (const auto& [round, position] : v.commit_position) {
      if (commits.count(round)) continue;
      if (!commits.empty() && round <= commits.rbegin()->first)
        fail(strf("commit record of round %llu appeared after round %llu", (unsigned long long)round,
                  (unsigned long long)commits.rbegin()->first));
      if (!commits.empty() && position < commit_positions.rbegin()->second)
        fail(strf("round %llu starts at journal position %llu, below %llu of round %llu", (unsigned long long)round,
                  (unsigned long long)position, (unsigned long long)commit_positions.rbegin()->second,
                  (unsigned long long)commit_positions.rbegin()->first));
      commits[round] = env_.now();
      commit_positions[round] = position;
      commit_cycles[round] = v.commit_cycle.at(round);
      std::printf("cycle %llu: commit record of round %llu (J %llu, programmed at cycle %llu)\n",
                  (unsigned long long)env_.now(), (unsigned long long)round, (unsigned long long)position,
                  (unsigned long long)v.commit_cycle.at(round));
      check_coverage(v, round);
    }
    check_erases(v);
  }

  // Commit records seen in a cycle window
  size_t commits_between(uint64_t from, uint64_t to) const {
    size_t n = 0;
    for (const auto& [round, cycle] : commit_cycles) n += cycle >= from && cycle < to ? 1 : 0;
    return n;
  }

  std::map<uint64_t, uint64_t> commits;
  std::map<uint64_t, uint64_t> commit_positions;
  std::map<uint64_t, uint64_t> commit_cycles;
  std::map<uint32_t, uint64_t> first_position;
  size_t peak_blocks = 0;
  size_t peak_rounds = 0;
  uint64_t journal_frames = 0;
  uint64_t journal_end = 0;
  uint64_t coverage_checks = 0;
  uint64_t stale_seen = 0;
  int faults = 0;

 private:
  void fail(const std::string& what) {
    if (++faults <= 8) failures().fail(what);
  }

  // Every segment mapped before J(K - 1) has a whole copy in round K - 1 or K
  void check_coverage(const SystemView& v, uint64_t k) {
    if (k == 0 || !v.round_position.count(k - 1)) return;
    uint64_t from = v.round_position.at(k - 1);
    int checked = 0;
    for (const auto& [segment, position] : first_position) {
      if (position >= from) continue;
      ++checked;
      bool found = false;
      for (uint64_t round : {k - 1, k}) {
        auto r = v.copies.find(round);
        if (r == v.copies.end()) continue;
        auto s = r->second.find(segment);
        if (s != r->second.end() && s->second.size() == size_t(kFramesPerPair)) found = true;
      }
      if (!found)
        fail(strf("segment %u was mapped at journal position %llu, before J(%llu) %llu, and has no whole copy in "
                  "round %llu or %llu",
                  segment, (unsigned long long)position, (unsigned long long)(k - 1), (unsigned long long)from,
                  (unsigned long long)(k - 1), (unsigned long long)k));
    }
    ++coverage_checks;
    std::printf("round %llu: %d segments mapped before J(%llu) checked for a copy in round %llu or %llu\n",
                (unsigned long long)k, checked, (unsigned long long)(k - 1), (unsigned long long)(k - 1),
                (unsigned long long)k);
  }

  // A block that recovery no longer needs, even with one round of slack, must
  // be erased within the grace time after the commit that released it. Round k
  // releases the copies of rounds below k - 2 and the journal below J(k - 2).
  void check_erases(const SystemView& v) {
    for (const auto& [round, position] : v.round_position) round_positions_[round] = position;
    int64_t k = -1;
    for (const auto& [round, cycle] : commit_cycles)
      if (cycle + grace_ <= env_.now() && round >= 3) k = int64_t(round);
    if (k < 0) return;
    uint64_t released = commit_cycles.at(uint64_t(k));
    auto slack = round_positions_.find(uint64_t(k - 2));
    for (const auto& [key, b] : v.blocks) {
      if (!b.only_system) continue;
      bool old_copies = b.newest_round < k - 2;
      bool old_journal = !b.has_journal || (slack != round_positions_.end() && b.journal_end <= slack->second);
      if (!old_copies || !old_journal || !reported_.insert(key).second) continue;
      ++stale_seen;
      fail(strf("system block d%llu/b%llu holds only copies of round %lld or older and journal up to position %llu, "
                "yet %llu cycles after the commit of round %lld it is not erased",
                (unsigned long long)(key >> 11), (unsigned long long)(key & 0x7ff), (long long)b.newest_round,
                (unsigned long long)b.journal_end, (unsigned long long)(env_.now() - released), (long long)k));
    }
  }

  Env& env_;
  std::shared_ptr<bool> alive_;
  uint64_t grace_ = 0;
  std::set<uint64_t> reported_;
  std::map<uint64_t, uint64_t> round_positions_;
};

// Frames in NAND by address, with their type and sequence number
std::map<uint32_t, std::pair<uint8_t, uint64_t>> nand_contents(const Env& env) {
  std::map<uint32_t, std::pair<uint8_t, uint64_t>> out;
  for (uint8_t type : {kPageData, kPageImage, kPageJournal, kPageCheckpoint, kPageBlockTable, kPageCommit, kPageMasks})
    for (uint32_t pfa : env.nand.frames_of_type(type)) {
      const FrameInfo* info = env.nand.frame_info(pfa);
      out[pfa] = {info->type, info->seq};
    }
  return out;
}

// Tests -------------------------------------------------------------------------

// Flushed data survives resets without power failure in mid-traffic, and the
// journal in NAND maps every flushed frame
void test_flush_durable(Env& env) {
  Load t(env);
  configure = nullptr;
  int rounds = int(plusarg_number(env, "rounds", 1));
  arm_cycle_limit(env, plusarg_number(env, "limit", 3000000));
  bring_up(env);
  t.choose_pool(plusarg_number(env, "span", 1000), plusarg_number(env, "runs", 8));
  int faults = 0;
  for (int round = 0; round < rounds; ++round) {
    uint64_t before = env.now() + env.rng.range(10000, 25000);
    std::printf("round %d: traffic until cycle %llu, then a flush under traffic\n", round, (unsigned long long)before);
    t.until(before, 0.65);

    // Every write before flush_req rose is acknowledged, so the flush holds it
    t.idle();
    uint64_t flush_start = env.now();
    flush_in_traffic(t, 0.65, [&] {
      SystemView v = read_system(env);
      print_system(env, v);
      env.check(v.has_journal, "flush_ack rose with no journal frame in NAND");
      Rebuilt scanned = rebuild(env, v, true);
      faults += check_rebuilt(env, t, rebuild(env, v, false), flush_start,
                              "at flush_ack, checkpoint and journal without the scan", true, &scanned);
    });

    // Writes after the flush may be lost, line by line
    uint64_t cut = env.now() + env.rng.range(200, 15000);
    std::printf("round %d: traffic until the reset at cycle %llu\n", round, (unsigned long long)cut);
    t.until(cut, 0.65);
    restart(env, t, "in mid-traffic after a flush", kRecoveryFromNand, [&] {
      SystemView v = read_system(env);
      print_system(env, v);
      faults += check_rebuilt(env, t, rebuild(env, v, true), flush_start, "at reset, the rule of recovery");
    });
    t.verify("after the reset");

    // The tables in DRAM match NAND and the valid counts once the bridge is idle
    settle(t);
    check_mapping(env, "after the read-back");
  }
  report_recoveries();
  env.check(faults == 0, strf("%d faults of the mapping rebuilt from NAND", faults));
}

// Register values for checkpoint tests
uint32_t ckpt_rate = 1024;

void ckpt_configure(Env& env) { env.apb_write(kRegCkptRate, ckpt_rate); }

std::vector<uint64_t> number_list(const Env& env, const char* name, const char* fallback) {
  auto it = env.config.plusargs.find(name);
  std::stringstream in(it == env.config.plusargs.end() ? fallback : it->second);
  std::vector<uint64_t> out;
  std::string item;
  while (std::getline(in, item, ',')) out.push_back(std::strtoull(item.c_str(), nullptr, 0));
  return out;
}

// Checkpoint rounds under traffic at several CKPT_RATE values, then a reset at a random point, in each pass
void test_ckpt_cycle(Env& env) {
  Load t(env);
  std::vector<uint64_t> rates = number_list(env, "rates", "1024,128");
  uint64_t phase = plusarg_number(env, "phase_cycles", 400000);
  int resets = int(plusarg_number(env, "rounds", 1));
  ckpt_rate = uint32_t(rates[0]);
  configure = ckpt_configure;
  arm_cycle_limit(env, plusarg_number(env, "limit", 4000000));
  bring_up(env);
  t.choose_pool(plusarg_number(env, "span", 3000), plusarg_number(env, "runs", 16));
  RoundWatch watch(env, plusarg_number(env, "poll", 10000));
  std::vector<uint32_t> free_blocks;
  std::vector<std::string> rows;
  int faults = 0;
  for (int pass = 0; pass < resets; ++pass) {
    uint64_t flush_start = 0;
    for (uint64_t rate : rates) {
      ckpt_rate = uint32_t(rate);
      ckpt_configure(env);
      uint64_t start = env.now();
      uint64_t end = start + phase;
      std::printf("phase at CKPT_RATE %llu: traffic until cycle %llu\n", (unsigned long long)rate,
                  (unsigned long long)end);

      // Flush under traffic once, at a random point
      uint64_t flush_at = env.rng.range(start, end - phase / 4);
      t.until(flush_at, 0.6);
      t.idle();
      flush_start = env.now();
      flush_in_traffic(t, 0.6);
      t.until(end, 0.6);
      watch.poll();
      size_t rounds = watch.commits_between(start, env.now());
      double per_million = double(rounds) * 1e6 / double(env.now() - start);
      rows.push_back(strf("CKPT_RATE %llu: %zu rounds committed in %llu cycles, %.1f rounds per million cycles",
                          (unsigned long long)rate, rounds, (unsigned long long)(env.now() - start), per_million));
      std::printf("%s\n", rows.back().c_str());
      defer_check(rounds >= 2, strf("only %zu rounds committed in %llu cycles at CKPT_RATE %llu", rounds,
                                    (unsigned long long)(env.now() - start), (unsigned long long)rate));
    }

    // Reset at a random point of the traffic and rebuild the mapping from NAND
    t.until(env.now() + env.rng.range(100, 10000), 0.6);
    uint64_t end_before = 0;
    restart(env, t, "at a random point of the traffic", kRecoveryFromNand, [&] {
      SystemView v = read_system(env);
      print_system(env, v);
      end_before = v.journal_end;
      faults += check_rebuilt(env, t, rebuild(env, v, true), flush_start, "at reset, the rule of recovery", false);
    });
    t.verify("after the reset");
    settle(t);
    PoolView pool = check_mapping(env, "after the read-back");
    free_blocks.push_back(pool.free_blocks);

    // Journal positions continue across the reset
    t.until(env.now() + 80000, 0.6);
    env.flush(long_wait(env));
    SystemView after = read_system(env);
    uint64_t lowest = ~0ull;
    for (const auto& [position, e] : after.entries)
      if (position >= end_before) lowest = std::min(lowest, position);
    std::printf("journal ended at position %llu before the reset and continues at %llu\n",
                (unsigned long long)end_before, (unsigned long long)lowest);
    env.check(lowest != ~0ull && after.journal_end > end_before,
              strf("no journal entry at or above position %llu after the reset and a flush", (unsigned long long)end_before));
  }

  // Summary of the journal and checkpoint activity
  watch.poll();
  std::printf("result: %zu rounds committed, %llu coverage checks, %llu journal frames at most, at most %zu blocks "
              "held system pages and %zu rounds had copies in NAND at once\n",
              watch.commits.size(), (unsigned long long)watch.coverage_checks,
              (unsigned long long)watch.journal_frames, watch.peak_blocks, watch.peak_rounds);
  for (const auto& row : rows) std::printf("result: %s\n", row.c_str());
  std::printf("FREE_BLOCKS after each reset:");
  for (uint32_t f : free_blocks) std::printf(" %u", f);
  std::printf("\n");
  report_recoveries();
  env.check(watch.coverage_checks >= 1, "no committed round had an older round to check coverage against");
  uint32_t dies = uint32_t(env.config.nand.dies);
  for (size_t r = 1; r < free_blocks.size(); ++r)
    env.check(free_blocks[r] + dies >= free_blocks[0],
              strf("FREE_BLOCKS fell from %u after the first reset to %u after reset %zu", free_blocks[0],
                   free_blocks[r], r + 1));
  env.check(faults == 0, strf("%d faults of the mapping rebuilt from NAND", faults));
  finish(env);
}

// Power failure with dirty data after several rounds, then a reset without drain
void test_recovery_after_drain_ckpt(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 128));
  configure = [](Env& e) {
    ckpt_configure(e);
    e.set_drain_budget(1024);
  };
  uint64_t want_rounds = plusarg_number(env, "sweeps", 4);
  arm_cycle_limit(env, plusarg_number(env, "limit", 3000000));
  bring_up(env);
  t.choose_pool(plusarg_number(env, "span", 1500), plusarg_number(env, "runs", 8));
  RoundWatch watch(env, 10000);

  // Traffic without flushes until the rounds are committed
  uint64_t start = env.now();
  // Stop early when no round commits at all, because a round of every segment needs far fewer cycles
  uint64_t first_round = plusarg_number(env, "first_round", 500000);
  while (watch.commits.size() < want_rounds) {
    if (watch.commits.empty() && env.now() - start > first_round)
      throw TestFailure(strf("no checkpoint round committed in %llu cycles", (unsigned long long)first_round));
    if (env.now() - start > 2000000)
      throw TestFailure(strf("only %zu rounds committed in 2,000,000 cycles", watch.commits.size()));
    t.until(env.now() + 20000, 0.6);
  }
  std::printf("cycle %llu: %zu rounds committed\n", (unsigned long long)env.now(), watch.commits.size());

  // Dirty data and requests in flight at the power failure
  t.until(env.now() + env.rng.range(2000, 20000), 0.8);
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

  // Old rounds are still released once traffic brings new ones
  size_t before = watch.commits.size();
  start = env.now();
  while (watch.commits.size() < before + 3 && env.now() - start < 1000000) t.until(env.now() + 20000, 0.6);
  std::printf("cycle %llu: %zu rounds committed after the resets\n", (unsigned long long)env.now(),
              watch.commits.size() - before);
  env.check(watch.commits.size() >= before + 3,
            strf("only %zu rounds committed in %llu cycles after the resets", watch.commits.size() - before,
                 (unsigned long long)(env.now() - start)));
  t.verify("after more rounds");
  report_recoveries();
  finish(env);
}

// Power failure in the first cycles after a reset and at points inside recovery,
// once or twice before a recovery that runs to its end
void test_power_fail_early(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 256));
  configure = [](Env& e) {
    ckpt_configure(e);
    e.set_drain_budget(1024);
  };
  size_t cases = size_t(plusarg_number(env, "cases", 3));
  arm_cycle_limit(env, plusarg_number(env, "limit", 8000000));
  bring_up(env);
  t.choose_pool(plusarg_number(env, "span", 600), plusarg_number(env, "runs", 4));
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t reset_bound = (4096 / 128 + 2) * ts.t_program + 5000;

  // Make state durable both ways: a flush, then writes left for a drain
  t.until(env.now() + 30000, 0.7);
  t.idle();
  env.flush(long_wait(env));
  t.until(env.now() + 10000, 0.7);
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

  // Each cut recovery stops and leaves NAND as it found it, so the next one
  // reaches the same state. The first cases of the list spread over the whole recovery.
  std::vector<uint64_t> points;
  auto at = [&](double share) { return uint64_t(double(ordinary) * share); };
  for (uint64_t point : {uint64_t(0), at(0.3), at(0.9), uint64_t(3), uint64_t(40), at(0.6), uint64_t(1), at(0.99),
                         uint64_t(2), at(0.1), uint64_t(5), at(0.8), uint64_t(9)})
    points.push_back(point);
  points.resize(std::min(cases, points.size()));
  int round = 0;
  for (uint64_t point : points) {
    // A flush before the reset in every second case, else writes that are lost at the reset
    t.until(env.now() + env.rng.range(2000, 8000), 0.7);
    if (round % 2 == 1) {
      t.idle();
      env.flush(long_wait(env));
      t.until(env.now() + env.rng.range(100, 2000), 0.7);
    }

    // Cut the recovery once, and a second time inside the next recovery in every second case
    int cuts = round % 2 == 0 ? 2 : 1;
    for (int cut = 0; cut < cuts; ++cut) {
      uint64_t when = cut == 0 ? point : at(0.05 + 0.9 * double(env.rng.below(1000)) / 1000.0);
      std::printf("case %d, cut %d: reset, then power_fail %llu cycles after reset release (an ordinary recovery took "
                  "%llu)\n",
                  round, cut, (unsigned long long)when, (unsigned long long)ordinary);
      std::shared_ptr<HostTxn> probe;
      std::map<uint32_t, std::pair<uint8_t, uint64_t>> found;
      Rebuilt expected;
      env.reset([&] {
        found = nand_contents(env);
        expected = rebuild(env, read_system(env), true);
        probe = env.host.read(t.id(), Load::addr(*t.lfns.begin(), 0), 2);
      });
      env.run(when);
      if (probe->ordered)
        std::printf("note: case %d: the port opened before the power failure, so this case cuts no recovery\n", round);
      env.raise_power_fail();
      uint64_t stop = env.wait_drain(2 * reset_bound + 20000);
      std::printf("case %d: drain_done %llu cycles after power_fail\n", round, (unsigned long long)stop);
      defer_check(stop <= reset_bound,
                  strf("drain_done %llu cycles after a power failure in recovery, bound %llu for D 4096",
                       (unsigned long long)stop, (unsigned long long)reset_bound));
      env.run(20);
      if (probe->ordered) continue;

      // NAND holds the same frames, apart from erases of blocks without data, and rebuilds the same mapping
      auto left = nand_contents(env);
      int changed = 0;
      for (const auto& [pfa, frame] : left)
        if (!found.count(pfa) || found[pfa] != frame) ++changed;
      std::set<uint32_t> homes;
      for (const auto& [lfn, home] : expected.map) homes.insert(home.pfa);
      int erased = 0;
      for (const auto& [pfa, frame] : found)
        if (!left.count(pfa) && (homes.count(pfa) || frame.first == kPageImage || frame.first == kPageCommit ||
                                 frame.first == kPageMasks))
          ++erased;
      Rebuilt again = rebuild(env, read_system(env), true);
      int moved = 0;
      for (const auto& [lfn, home] : expected.map) {
        auto it = again.map.find(lfn);
        if (it == again.map.end() || it->second.pfa != home.pfa) ++moved;
      }
      moved += int(again.map.size() > expected.map.size() ? again.map.size() - expected.map.size() : 0);
      std::printf("case %d: the cut recovery programmed %d frames and erased %d mapped or image frames; %d LFNs rebuild "
                  "differently\n",
                  round, changed, erased, moved);
      defer_check(changed == 0 && erased == 0 && moved == 0,
                  strf("case %d, cut %d at %llu cycles: the cut recovery changed NAND (%d frames programmed, %d data "
                       "frames erased, %d LFNs rebuild differently)",
                       round, cut, (unsigned long long)when, changed, erased, moved));
    }
    restart(env, t, "after a cut recovery");
    t.verify("after the cut recovery");
    ++round;
  }
  settle(t);
  check_mapping(env, "after the cut recoveries");
  report_recoveries();
  finish(env);
}

// Recovery from checkpoint and journal after many rounds, at a logical fill
void test_recovery_fill(Env& env) {
  Load t(env);
  ckpt_rate = uint32_t(plusarg_number(env, "ckpt_rate", 64));
  configure = nullptr;
  uint64_t percent = plusarg_number(env, "fill_percent", 90);
  uint64_t every = plusarg_number(env, "check_every", 1);
  uint64_t want_rounds = plusarg_number(env, "sweeps", 4);
  uint64_t frames = env.config.logical_frames * percent / 100;
  arm_cycle_limit(env, plusarg_number(env, "limit", 60000000));
  bring_up(env);
  std::printf("recovery after rounds: %llu of %llu logical frames written (%llu %%), one line each, spread over "
              "every segment\n",
              (unsigned long long)frames, (unsigned long long)env.config.logical_frames, (unsigned long long)percent);

  // Data never goes stale here, so GC stays off and the host reserve is lowered for the fill
  configure = [](Env& e) {
    e.apb_write(kRegCtrl, 0);
    e.apb_write(kRegGcReserve, 2);
    e.apb_write(kRegFrameHigh, 64);
    ckpt_configure(e);
  };
  configure(env);
  RoundWatch watch(env, 20000);
  // Spread the frames over the first segments given, or over every segment
  uint64_t segments = plusarg_number(env, "segments", 0);
  uint64_t range = segments ? std::min(env.config.logical_frames, segments * kSegmentFrames) : env.config.logical_frames;
  frames = std::min(frames, range);
  uint64_t stride = std::max<uint64_t>(1, range / std::max<uint64_t>(1, frames));
  std::printf("the frames are spread over %llu frames from LFN 0, one in %llu\n", (unsigned long long)range,
              (unsigned long long)stride);
  std::vector<uint64_t> filled;
  for (uint64_t i = 0; i < frames; ++i) {
    uint64_t lfn = (i * stride) % range;
    filled.push_back(lfn);
    t.write_line(lfn, int(lfn % 64));
    if (i % 10000 == 9999)
      std::printf("cycle %llu: %llu frames written, NAND %llu programs\n", (unsigned long long)env.now(),
                  (unsigned long long)(i + 1), (unsigned long long)env.nand.programs);
  }
  t.idle();

  // Rewrite lines until the rounds are committed
  uint64_t start = env.now();
  // Stop early when no round commits at all, because a round of every segment needs far fewer cycles
  uint64_t first_round = plusarg_number(env, "first_round", 500000);
  while (watch.commits.size() < want_rounds) {
    if (watch.commits.empty() && env.now() - start > first_round)
      throw TestFailure(strf("no checkpoint round committed in %llu cycles", (unsigned long long)first_round));
    if (env.now() - start > 4000000)
      throw TestFailure(strf("only %zu rounds committed in 4,000,000 cycles", watch.commits.size()));
    for (int i = 0; i < 200; ++i) {
      uint64_t lfn = filled[env.rng.below(filled.size())];
      t.write_line(lfn, int(lfn % 64));
    }
    env.run(2000);
  }
  t.idle();
  env.flush(10 * long_wait(env));
  env.run(5000);
  print_system(env, read_system(env));
  std::printf("cycle %llu: %zu rounds committed, NAND %llu page pairs programmed, FREE_BLOCKS %u\n",
              (unsigned long long)env.now(), watch.commits.size(), (unsigned long long)env.nand.programs,
              env.apb_read(kRegFreeBlocks));

  // Two resets: right after the flush, and in mid-traffic after more writes
  for (int pass = 0; pass < 2; ++pass) {
    uint64_t stable_before = env.now();
    if (pass == 1) {
      for (uint64_t i = 0; i < 2000; ++i) {
        uint64_t lfn = filled[env.rng.below(filled.size())];
        t.write_line(lfn, int(lfn % 64));
      }
      env.run(env.rng.range(100, 3000));
    }
    int faults = 0;
    restart(env, t, pass == 0 ? "after the rounds and a flush" : "in mid-traffic after more writes", kRecoveryFromNand,
            [&] {
              SystemView v = read_system(env);
              print_system(env, v);
              faults = check_rebuilt(env, t, rebuild(env, v, true), stable_before, "at reset, the rule of recovery");
            });
    env.check(faults == 0, strf("%d faults of the mapping rebuilt from NAND", faults));

    // Read back the written line of every frame, so every written byte, and every 64th frame whole
    uint64_t checked = env.ref.checked_beats;
    uint64_t reads = 0;
    for (size_t i = 0; i < filled.size(); i += every) {
      uint64_t lfn = filled[i];
      t.room();
      if (i % 64 == 0)
        env.host.read(t.id(), lfn << 12, kBeatsPerFrame);
      else
        env.host.read(t.id(), Load::addr(lfn, int(lfn % 64)), 2);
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
  std::printf("recovery time result at %llu %% fill after %zu rounds: RECOVERY_CYCLES %u and %u, port open %llu and "
              "%llu cycles after reset release\n",
              (unsigned long long)percent, watch.commits.size(), a.cycles, b.cycles, (unsigned long long)a.open,
              (unsigned long long)b.open);
  report_recoveries();
}

TestRegistrar flush_durable({"flush_durable", "Persistence flush; Journal and checkpoints; Reset", false,
                             test_flush_durable});
TestRegistrar ckpt_cycle({"ckpt_cycle", "Journal and checkpoints; Reset", false, test_ckpt_cycle});
TestRegistrar recovery_after_drain_ckpt({"recovery_after_drain_ckpt", "Power failure; Journal and checkpoints; Reset",
                                         false, test_recovery_after_drain_ckpt});
TestRegistrar power_fail_early({"power_fail_early", "Power failure; Reset", false, test_power_fail_early});
TestRegistrar recovery_fill({"recovery_fill", "Journal and checkpoints; Reset; Counters", false, test_recovery_fill});

}  // namespace
}  // namespace iol
