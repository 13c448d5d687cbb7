// Top-level test of the checkpoint rounds replayed with the journal

#include <algorithm>

#include "tests.h"

namespace iol {
namespace {

constexpr uint8_t kPageJournal = 0x03;
constexpr uint8_t kPageSegment = 0x04;
constexpr uint32_t kCommitLfn = 0xffffffffu;
constexpr uint64_t kDramSeq = 0x200000000ull;
constexpr int kSegmentFrames = 2048;

struct Record {
  uint32_t lfn;
  uint32_t word;
  uint64_t seq;
};

Record record_of(const std::vector<Beat>& packet, int i) {
  const Beat& beat = packet[size_t(2 + i / 2)];
  int lsb = (i % 2) * 128;
  return Record{uint32_t(beat.field(lsb, 32)), uint32_t(beat.field(lsb + 32, 32)), beat.field(lsb + 64, 64)};
}

// Checkpoint and journal frames as their programs pass, so that erased blocks lose nothing
struct Copy {
  uint64_t round = 0;
  uint32_t segment = 0;
  uint64_t pos = 0;
  uint64_t order = 0;
  int frames = 0;
  std::vector<Record> records = std::vector<Record>(kSegmentFrames);
};

class Recorder {
 public:
  explicit Recorder(Env& env) : env_(env) {}

  std::map<uint32_t, Copy> copies;  // page pair
  std::map<uint64_t, uint64_t> commits;  // round, J
  std::map<uint64_t, Record> journal;  // position
  uint64_t newest_commit = 0;
  int faults = 0;

  void fault(const std::string& what) {
    if (++faults <= 10) failures().fail(what);
  }

  void frame(uint32_t pfa, const std::vector<Beat>& packet) {
    uint8_t type = uint8_t(packet[0].field(96, 8));
    if (type == kPageSegment) segment_frame(pfa, packet);
    if (type == kPageJournal) journal_frame(pfa, packet);
  }

 private:
  Env& env_;
  uint64_t order_ = 0;

  void segment_frame(uint32_t pfa, const std::vector<Beat>& packet) {
    uint32_t lfn = uint32_t(packet[0].field(0, 32));
    uint64_t round = packet[0].field(104, 64);
    uint64_t pos = packet[1].field(128, 64);
    if (packet[0].field(168, 88) != 0 || packet[1].field(0, 128) != 0 || packet[1].field(192, 32) != 0)
      fault(strf("checkpoint frame %s: reserved spare bits set", Pfa::str(pfa).c_str()));
    if (lfn == kCommitLfn) {
      for (int b = 2; b < kPacketBeats; ++b)
        if (packet[size_t(b)] != Beat())
          fault(strf("commit record %s of round %llu carries data", Pfa::str(pfa).c_str(), (unsigned long long)round));
      auto [it, fresh] = commits.insert({round, pos});
      if (!fresh && it->second != pos) fault(strf("round %llu committed with two positions", (unsigned long long)round));
      if (fresh) {
        if (round != newest_commit + 1)
          fault(strf("round %llu committed after round %llu", (unsigned long long)round,
                     (unsigned long long)newest_commit));
        newest_commit = std::max(newest_commit, round);
        std::printf("cycle %llu: round %llu committed, J %llu\n", (unsigned long long)env_.now(),
                    (unsigned long long)round, (unsigned long long)pos);
      }
      return;
    }
    uint64_t segments = (env_.config.logical_frames + kSegmentFrames - 1) / kSegmentFrames;
    if (lfn >= segments) fault(strf("checkpoint frame %s names segment %u", Pfa::str(pfa).c_str(), lfn));
    if (commits.count(round)) fault(strf("copy of round %llu after its commit", (unsigned long long)round));
    Copy& c = copies[pfa >> 3];
    if (c.frames == 0) {
      c.round = round;
      c.segment = lfn;
      c.pos = pos;
      c.order = order_++;
    } else if (c.round != round || c.segment != lfn || c.pos != pos) {
      fault(strf("page pair %s holds frames of two copies", Pfa::str(pfa).c_str()));
    }
    ++c.frames;
    int f = int(pfa & 7);
    for (int i = 0; i < 256; ++i) {
      Record r = record_of(packet, i);
      uint32_t want = lfn * kSegmentFrames + uint32_t(f * 256 + i);
      if (r.lfn != want) fault(strf("record %d of frame %s names LFN %u, expected %u", i, Pfa::str(pfa).c_str(), r.lfn, want));
      if (want >= env_.config.logical_frames && r.word != 0)
        fault(strf("record of LFN %u past the last one is mapped", want));
      c.records[size_t(f * 256 + i)] = r;
    }
  }

  void journal_frame(uint32_t pfa, const std::vector<Beat>& packet) {
    uint64_t count = packet[0].field(0, 32);
    uint64_t first = packet[1].field(128, 64);
    uint64_t round = packet[1].field(192, 32);
    if (round > newest_commit)
      fault(strf("journal frame %s names round %llu, newest committed %llu", Pfa::str(pfa).c_str(),
                 (unsigned long long)round, (unsigned long long)newest_commit));
    for (uint64_t i = 0; i < count && i < 256; ++i) {
      Record r = record_of(packet, int(i));
      auto [it, fresh] = journal.insert({first + i, r});
      if (!fresh && (it->second.lfn != r.lfn || it->second.word != r.word || it->second.seq != r.seq))
        fault(strf("journal position %llu has two different entries", (unsigned long long)(first + i)));
    }
  }
};

uint32_t dram_word(Env& env, uint64_t addr) {
  Beat b = env.dram.peek(addr & ~uint64_t(31));
  return uint32_t(b.field(int(addr & 31) * 8, 32));
}

uint64_t dram_dword(Env& env, uint64_t addr) {
  Beat b = env.dram.peek(addr & ~uint64_t(31));
  return b.field(int(addr & 31) * 8, 64);
}

// Host writes over a few segments until rounds commit, a flush, then the recovery rule: the
// copies of rounds K-1 and K in round order and the journal from J(K-1) must give L2P, the
// sequence table and every written frame's home.
void test_ckpt_replay(Env& env) {
  uint64_t limit = 50 * env.config.watchdog;
  uint64_t rounds = plusarg_number(env, "rounds", 3);
  uint32_t rate = uint32_t(plusarg_number(env, "ckpt_rate", 256));
  uint64_t max_cycles = plusarg_number(env, "max_cycles", 6000000);
  std::printf("cycle %llu: reset of a blank NAND\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  env.apb_write(kRegCkptRate, rate);

  Recorder rec(env);
  env.nand.on_program_frame = [&rec](uint32_t pfa, const std::vector<Beat>& packet, uint64_t) {
    rec.frame(pfa, packet);
  };

  // Frames and lines over every fourth segment, with more writes to a hot few
  uint64_t segments = (env.config.logical_frames + kSegmentFrames - 1) / kSegmentFrames;
  std::vector<uint64_t> used;
  for (uint64_t s = 0; s < segments; s += 4) used.push_back(s);
  std::set<uint64_t> lfns;
  std::vector<uint32_t> ids = {0, 1, 5, 9, 77};
  uint64_t writes = 0;
  std::printf("writing over %zu of %llu segments until round %llu commits, CKPT_RATE %u\n", used.size(),
              (unsigned long long)segments, (unsigned long long)rounds, rate);
  while (rec.newest_commit < rounds) {
    if (env.now() > max_cycles) throw TestFailure(strf("round %llu did not commit within %llu cycles",
                                                       (unsigned long long)rounds, (unsigned long long)max_cycles));
    env.wait_until([&] { return env.host.pending() < 16; }, limit, "room in the host queue");
    uint64_t seg = env.rng.chance(0.6) ? used[env.rng.below(3)] : used[env.rng.below(used.size())];
    uint64_t lfn = seg * kSegmentFrames + env.rng.below(kSegmentFrames);
    if (lfn >= env.config.logical_frames) continue;
    lfns.insert(lfn);
    uint32_t id = ids[env.rng.below(ids.size())];
    if (env.rng.chance(0.5))
      env.host.write_random(id, lfn << 12, kBeatsPerFrame, env.rng, false);
    else
      env.host.write_random(id, (lfn << 12) | (env.rng.below(64) << 6), 2, env.rng, false);
    ++writes;
    env.run(env.rng.range(50, 400));
  }
  env.wait_host_idle(limit);
  uint64_t took = env.flush(limit);
  uint32_t gc_frames = env.apb_read(kRegGcFrames);
  std::printf("cycle %llu: %llu writes to %zu frames, flush took %llu cycles, %zu copies and %zu journal entries "
              "recorded\n",
              (unsigned long long)env.now(), (unsigned long long)writes, lfns.size(), (unsigned long long)took,
              rec.copies.size(), rec.journal.size());

  // Load the copies of rounds K-1 and K in round order, then the journal from J(K-1)
  uint64_t k = rec.newest_commit;
  uint64_t first_pos = (k >= 2) ? rec.commits[k - 1] : 0;
  std::vector<const Copy*> load;
  for (const auto& [pair, c] : rec.copies)
    if (c.round + 1 >= k && c.round <= k) load.push_back(&c);
  std::sort(load.begin(), load.end(), [](const Copy* a, const Copy* b) {
    return a->round != b->round ? a->round < b->round : a->order < b->order;
  });
  std::unordered_map<uint32_t, Record> l2p;
  for (const Copy* c : load) {
    if (c->frames != kFramesPerPair) rec.fault(strf("copy of segment %u in round %llu has %d frames", c->segment,
                                                     (unsigned long long)c->round, c->frames));
    for (const Record& r : c->records)
      if (r.lfn < env.config.logical_frames) l2p[r.lfn] = r;
  }
  uint64_t expect = first_pos;
  uint64_t replayed = 0;
  for (auto it = rec.journal.lower_bound(first_pos); it != rec.journal.end(); ++it) {
    if (it->first != expect) {
      rec.fault(strf("journal positions jump from %llu to %llu", (unsigned long long)expect,
                     (unsigned long long)it->first));
      break;
    }
    l2p[it->second.lfn] = it->second;
    ++expect;
    ++replayed;
  }
  std::printf("round %llu: %zu copies of rounds %llu and %llu loaded, %llu journal entries replayed from %llu\n",
              (unsigned long long)k, load.size(), (unsigned long long)(k - 1), (unsigned long long)k,
              (unsigned long long)replayed, (unsigned long long)first_pos);

  // Every LFN against L2P and the sequence table in DRAM
  uint64_t mapped = 0;
  for (uint64_t lfn = 0; lfn < env.config.logical_frames; ++lfn) {
    uint32_t word = dram_word(env, kDramL2pBase + 4 * lfn);
    auto it = l2p.find(uint32_t(lfn));
    uint32_t got = it == l2p.end() ? 0 : it->second.word;
    if (got != word) {
      rec.fault(strf("LFN %llu: the replay gives %08x, L2P holds %08x", (unsigned long long)lfn, got, word));
      continue;
    }
    if (!(word >> 31)) continue;
    ++mapped;
    uint64_t seq = dram_dword(env, kDramSeq + 8 * lfn);
    if (it->second.seq != seq)
      rec.fault(strf("LFN %llu: the replay gives sequence %llu, the table holds %llu", (unsigned long long)lfn,
                     (unsigned long long)it->second.seq, (unsigned long long)seq));
  }

  // Every written frame's home holds the reference data
  uint64_t beats = 0;
  for (uint64_t lfn : lfns) {
    auto it = l2p.find(uint32_t(lfn));
    if (it == l2p.end() || !(it->second.word >> 31)) {
      rec.fault(strf("LFN %llu was written but the replay does not map it", (unsigned long long)lfn));
      continue;
    }
    uint32_t pfa = it->second.word & 0x1fffffffu;
    const FrameInfo* info = env.nand.frame_info(pfa);
    const std::vector<Beat>* packet = env.nand.frame_packet(pfa);
    if (!info || !packet || info->type != kPageData || info->lfn != uint32_t(lfn)) {
      rec.fault(strf("LFN %llu: the replay maps it to %s, which does not hold it", (unsigned long long)lfn,
                     Pfa::str(pfa).c_str()));
      continue;
    }
    for (int b = 0; b < kBeatsPerFrame; ++b) {
      uint64_t addr = (lfn << 12) | (uint64_t(b) << 5);
      if (env.ref.candidates(addr) != 1) continue;
      ++beats;
      if ((*packet)[size_t(2 + b)] != env.ref.value(addr)) {
        rec.fault(strf("LFN %llu beat %d at %s differs from the reference", (unsigned long long)lfn, b,
                       Pfa::str(pfa).c_str()));
        break;
      }
    }
  }
  env.nand.on_program_frame = nullptr;
  std::printf("replay matches L2P for %llu mapped LFNs, %zu written frames checked with %llu beats\n",
              (unsigned long long)mapped, lfns.size(), (unsigned long long)beats);
  env.check(env.apb_read(kRegGcFrames) == gc_frames,
            "the collector moved frames after the flush, so L2P changed under the compare");
  env.check(k >= rounds, strf("only %llu rounds committed", (unsigned long long)k));
  env.check(rec.faults == 0, strf("%d checkpoint faults", rec.faults));
}

static TestRegistrar ckpt_replay({"ckpt_replay", "Power failure", false, test_ckpt_replay});

}  // namespace
}  // namespace iol
