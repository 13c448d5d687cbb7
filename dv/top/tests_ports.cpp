// Top-level tests of region bases, hit latency, poisoned beats, flush status and DRAM errors

#include <algorithm>

#include "hit_timing.h"
#include "tests.h"

namespace iol {
namespace {

constexpr uint32_t kRegBaseSeq = 0x078;
constexpr uint32_t kBaseL2pWritten = 0x00010000u;
constexpr uint32_t kStatusPortOpen = 1u << 0;
constexpr uint32_t kStatusFlushAck = 1u << 3;
constexpr uint32_t kIrqErrlog = 1u << 0;
constexpr uint32_t kIrqFlushDone = 1u << 7;
constexpr uint32_t kErrSourceDram = 7;
constexpr uint32_t kErrCodeDramResp = 9;

// Region bases are read-only and keep their reset values
struct BaseReg {
  uint32_t addr;
  uint32_t value;
  const char* name;
};
const BaseReg kBases[] = {
    {kRegBaseL2p, 0x00000000u, "BASE_L2P"},         {kRegBaseP2l, 0x00080000u, "BASE_P2L"},
    {kRegBaseCache, 0x00100000u, "BASE_CACHE"},     {kRegBaseStaging, 0x00108000u, "BASE_STAGING"},
    {kRegBaseJournal, 0x00108200u, "BASE_JOURNAL"}, {kRegBasePoison, 0x00108400u, "BASE_POISON"},
    {kRegBaseSeq, 0x00200000u, "BASE_SEQ"},
};

class Port {
 public:
  explicit Port(Env& e) : env(e) {}

  Env& env;
  std::set<uint64_t> lines;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return uint32_t(env.rng.below(8)); }
  Rng& rng() { return env.rng; }
  uint64_t long_wait() const { return 50 * env.config.watchdog; }
  void room(size_t limit = 16) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(), "room in the host queue");
  }
  void idle() { env.wait_host_idle(long_wait()); }

  // Note every line a write touches, empty strobes included
  void note_lines(uint64_t address, int beats, int burst) {
    for (uint64_t a : RefModel::beat_addresses(address, beats, 5, burst)) lines.insert(a >> 6);
  }
  std::shared_ptr<HostTxn> write(uint64_t address, const std::vector<Beat>& data, const std::vector<uint32_t>& strb,
                                 int burst = kBurstIncr) {
    room();
    note_lines(address, int(data.size()), burst);
    return env.host.write(id(), address, data, strb, burst);
  }
  std::shared_ptr<HostTxn> write_random(uint64_t address, int beats, bool partial, int burst = kBurstIncr) {
    room();
    note_lines(address, beats, burst);
    return env.host.write_random(id(), address, beats, rng(), partial, burst);
  }
  std::shared_ptr<HostTxn> read(uint64_t address, int beats, int burst = kBurstIncr) {
    room();
    return env.host.read(id(), address, beats, burst);
  }

  // Read every written line, two beats each
  void read_back(const char* what) {
    std::printf("cycle %llu: reading back %zu written lines (%s)\n", (unsigned long long)env.now(), lines.size(), what);
    uint64_t before = env.ref.checked_beats;
    for (uint64_t index : lines) read(index << 6, 2);
    idle();
    uint64_t checked = env.ref.checked_beats - before;
    std::printf("cycle %llu: %llu beats checked against the reference model\n", (unsigned long long)env.now(),
                (unsigned long long)checked);
    env.check(checked == 2 * lines.size(),
              strf("read-back checked %llu beats, expected %zu", (unsigned long long)checked, 2 * lines.size()));
  }

  // One random burst of 1 to 4 beats, INCR or WRAP, inside one frame
  void random_burst(const std::vector<uint64_t>& frames, bool write) {
    uint64_t lfn = frames[rng().below(frames.size())];
    int burst = rng().chance(0.3) ? kBurstWrap : kBurstIncr;
    int beats = burst == kBurstWrap ? (rng().chance(0.5) ? 2 : 4) : int(rng().range(1, 4));
    int first = burst == kBurstWrap ? int(rng().below(kBeatsPerFrame))
                                    : int(rng().below(uint64_t(kBeatsPerFrame - beats + 1)));
    uint64_t address = (lfn << 12) | (uint64_t(first) << 5);
    if (write)
      write_random(address, beats, rng().chance(0.3), burst);
    else
      read(address, beats, burst);
  }
};

// Region bases ---------------------------------------------------------------------

// Read every base and note what differs, so that the traffic still runs after a mismatch
void check_bases(Env& env, const char* when, std::vector<std::string>& errors) {
  size_t before = errors.size();
  for (const auto& base : kBases) {
    bool error = false;
    uint32_t value = env.apb_read(base.addr, &error);
    if (error) errors.push_back(strf("%s read answered PSLVERR %s", base.name, when));
    if (value != base.value)
      errors.push_back(strf("%s reads %08x %s, expected its reset value %08x", base.name, value, when, base.value));
  }
  for (size_t k = before; k < errors.size(); ++k) std::printf("MISMATCH: %s\n", errors[k].c_str());
  std::printf("cycle %llu: %zu region bases differ from their reset values %s\n", (unsigned long long)env.now(),
              errors.size() - before, when);
}

void write_base_l2p(Env& env) {
  std::printf("cycle %llu: writing BASE_L2P = %08x\n", (unsigned long long)env.now(), kBaseL2pWritten);
  bool error = true;
  env.apb_write(kRegBaseL2p, kBaseL2pWritten, 0xf, &error);
  std::printf("cycle %llu: BASE_L2P write completed\n", (unsigned long long)env.now());
  env.check(!error, "BASE_L2P write answered PSLVERR, a read-only register ignores writes without error");
}

void base_l2p_case(Env& env, bool in_recovery) {
  Port p(env);
  std::vector<std::string> errors;

  // Write BASE_L2P during recovery, or once the port is idle after traffic
  if (in_recovery) {
    std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
    env.reset();
    uint64_t delay = env.rng.range(100, 60000);
    std::printf("cycle %llu: waiting %llu cycles into recovery\n", (unsigned long long)env.now(),
                (unsigned long long)delay);
    env.run(delay);
    write_base_l2p(env);
    env.wait_port_open();
    env.apply_timing_registers();
  } else {
    bring_up(env);
    std::vector<uint64_t> warm = random_frames(env, 50);
    std::printf("cycle %llu: 300 bursts on 50 frames\n", (unsigned long long)env.now());
    for (int i = 0; i < 300; ++i) p.random_burst(warm, p.rng().chance(0.5));
    p.idle();
    env.run(2000);
    write_base_l2p(env);
  }

  // The test relies on DRAM noise where the bridge never wrote
  Beat unwritten = env.dram.peek(uint64_t(kBaseL2pWritten) << 12);
  env.check(unwritten != zero_beat(), "the DRAM model returns zeros for never-written bytes, the test needs noise");
  check_bases(env, "after the BASE_L2P write", errors);

  // Run mixed bursts over 200 random frames
  std::vector<uint64_t> frames = random_frames(env, 200);
  uint64_t nand_reads = env.nand.reads;
  std::printf("cycle %llu: 1,500 bursts of 1 to 4 beats, INCR and WRAP, on 200 frames\n", (unsigned long long)env.now());
  for (int i = 0; i < 1500; ++i) p.random_burst(frames, p.rng().chance(0.5));
  p.idle();
  std::printf("cycle %llu: traffic done, %llu NAND reads during it\n", (unsigned long long)env.now(),
              (unsigned long long)(env.nand.reads - nand_reads));

  // Read back and check the bases again
  p.read_back("after traffic");
  check_bases(env, "at the end", errors);
  env.check(errors.empty(), errors.empty() ? "" : errors[0]);
}

void test_base_l2p_recovery(Env& env) { base_l2p_case(env, true); }
void test_base_l2p_idle(Env& env) { base_l2p_case(env, false); }

// Read hits that start at the second beat of a line --------------------------------

// Write 256 pairs of adjacent lines in 32 frames, two-beat INCR with every strobe, and
// return the frame and first line of each pair once every B has come and 2,000 cycles passed
std::vector<std::pair<uint64_t, int>> write_line_pairs(Port& p) {
  Env& env = p.env;
  std::vector<std::pair<uint64_t, int>> pairs;
  for (uint64_t lfn : random_frames(env, 32)) {
    std::vector<int> starts;
    for (int line = 0; line < 64; line += 2) starts.push_back(line);
    for (int k = 0; k < 8; ++k) {
      int pick = int(p.rng().below(starts.size()));
      pairs.push_back({lfn, starts[pick]});
      starts.erase(starts.begin() + pick);
    }
  }
  std::printf("cycle %llu: writing %zu lines\n", (unsigned long long)env.now(), 2 * pairs.size());
  for (auto& [lfn, line] : pairs) {
    p.write_random(Port::addr(lfn, line), 2, false);
    p.write_random(Port::addr(lfn, line + 1), 2, false);
  }
  p.idle();
  env.run(2000);
  return pairs;
}

void test_hit_second_beat(Env& env) {
  Port p(env);
  bring_up(env);
  std::vector<std::pair<uint64_t, int>> pairs = write_line_pairs(p);

  // Answer every DRAM read after 10 to 40 cycles, with no AR stall and no R bubble
  timing_dram(env, 0.0);

  // Read one burst at a time, each starting at beat 1 of a written line
  Stats stats[3] = {{"one beat INCR"}, {"two-beat INCR"}, {"two-beat WRAP"}};
  uint64_t host_nand_reads = env.nand.host_reads;
  int unmatched = 0;
  int late = 0;
  const int reads = 600;
  std::printf("cycle %llu: %d single reads starting at beat 1\n", (unsigned long long)env.now(), reads);
  for (int i = 0; i < reads; ++i) {
    int kind = i % 3;
    auto& [lfn, start] = pairs[p.rng().below(pairs.size())];
    int line = kind == 1 ? start : start + int(p.rng().below(2));
    uint64_t address = Port::addr(lfn, line, 1);
    auto txn = kind == 0 ? p.read(address, 1) : p.read(address, 2, kind == 2 ? kBurstWrap : kBurstIncr);
    p.idle();
    int64_t extra = 0;
    if (!hit_extra(env, *txn, &extra)) {
      if (++unmatched <= 4)
        std::printf("read %d at %llx: no host-class DRAM read served its first beat\n", i,
                    (unsigned long long)address);
      continue;
    }
    stats[kind].add(extra);
    if (extra > kHitBound && ++late <= 8)
      std::printf("read %d at %llx (%s): %lld cycles beyond the DRAM latency\n", i, (unsigned long long)address,
                  stats[kind].name, (long long)extra);
  }

  // Report and judge every kind
  for (const auto& s : stats) {
    std::printf("%s hits at beat 1: worst %lld, mean %.2f cycles beyond the DRAM latency over %llu reads (bound %lld)\n",
                s.name, (long long)s.worst, s.mean(), (unsigned long long)s.count, (long long)kHitBound);
    env.check(s.count > 0, strf("no %s read was timed", s.name));
    env.check(s.worst <= kHitBound, strf("%s read hit at beat 1 took %lld cycles beyond the DRAM latency, bound %lld",
                                         s.name, (long long)s.worst, (long long)kHitBound));
  }
  env.check(unmatched == 0, strf("%d reads had no host-class DRAM read for their first beat", unmatched));
  check_all_hits(env, host_nand_reads);
}

// Read hits under an interleaving DRAM -----------------------------------------------

void test_hit_interleave(Env& env) {
  Port p(env);
  bring_up(env);
  std::vector<std::pair<uint64_t, int>> pairs = write_line_pairs(p);

  // Answer every DRAM read after 10 to 40 cycles, out of order and with beats of different IDs
  // interleaved, with no AR stall and no R bubble
  timing_dram(env, 0.5);
  uint64_t switches = env.dram.interleave_switches;
  uint64_t reordered = env.dram.reordered_reads;
  uint64_t dram_reads = env.dram.read_bursts;

  // Read two bursts at a time, 1 or 2 beats from beat 0 or beat 1 of two written lines, so that
  // the DRAM has two reads to interleave
  Stats stats[4] = {{"one beat from beat 0"}, {"two beats from beat 0"}, {"one beat from beat 1"},
                    {"two beats from beat 1"}};
  uint64_t host_nand_reads = env.nand.host_reads;
  uint64_t checked = env.ref.checked_beats;
  uint64_t beats = 0;
  int unmatched = 0;
  int late = 0;
  const int reads = 800;
  std::printf("cycle %llu: %d INCR reads, two at a time, half of them from beat 1\n", (unsigned long long)env.now(),
              reads);
  auto judge = [&](int i, const std::shared_ptr<HostTxn>& txn, uint64_t address) {
    int kind = i % 4;
    const DramRead* served = line_read(env, *txn);
    if (!served) {
      if (++unmatched <= 4)
        std::printf("read %d at %llx: no host-class DRAM read of the cache served its first beat\n", i,
                    (unsigned long long)address);
      return;
    }
    int64_t extra = host_latency(*txn) - dram_latency(*served);
    stats[kind].add(extra);
    if (extra > kHitBound && ++late <= 8) {
      std::string others;
      for (const auto& r : env.dram.read_log)
        if (&r != served && r.accepted <= txn->first_valid && r.first_valid >= txn->ordered)
          others += strf(", ID %u at %09llx AR %+lld first R %+lld", r.id, (unsigned long long)r.addr,
                         (long long)(int64_t(r.accepted) - int64_t(txn->ordered)),
                         (long long)(int64_t(r.first_valid) - int64_t(txn->ordered)));
      std::printf("read %d at %llx (%s): host %lld cycles, DRAM read ID %u at %09llx AR %+lld first R %+lld, "
                  "%lld beyond; other DRAM reads%s\n",
                  i, (unsigned long long)address, stats[kind].name, (long long)host_latency(*txn), served->id,
                  (unsigned long long)served->addr, (long long)(int64_t(served->accepted) - int64_t(txn->ordered)),
                  (long long)(int64_t(served->first_valid) - int64_t(txn->ordered)), (long long)extra,
                  others.empty() ? " none" : others.c_str());
    }
  };
  std::shared_ptr<HostTxn> txns[2];
  uint64_t addresses[2] = {0, 0};
  int lengths[2] = {1, 1};
  size_t picked[2] = {0, 0};
  uint32_t ids[2] = {0, 0};
  for (int i = 0; i < reads; ++i) {
    int kind = i % 4;
    int half = kind / 2;
    int length = 1 + kind % 2;
    // The two reads of a pair touch different line offsets in their frames, so that the DRAM
    // read of each hit, matched by its offset in a cache frame, is never the other's
    auto offsets = [](uint64_t address, int beats) {
      return std::make_pair((address >> 6) & 63, ((address + 32 * uint64_t(beats - 1)) >> 6) & 63);
    };
    size_t pick = 0;
    uint64_t address = 0;
    bool clash = false;
    do {
      pick = p.rng().below(pairs.size());
      auto& [lfn, start] = pairs[pick];
      int line = half && length == 2 ? start : start + int(p.rng().below(2));
      address = Port::addr(lfn, line, half);
      if (i % 2 == 1) {
        auto [first, last] = offsets(address, length);
        auto [other_first, other_last] = offsets(addresses[0], lengths[0]);
        clash = pick == picked[0] || first == other_first || first == other_last || last == other_first ||
                last == other_last;
      }
    } while (clash);
    picked[i % 2] = pick;
    addresses[i % 2] = address;
    lengths[i % 2] = length;
    // The two reads of a pair take different IDs, so that AXI order holds neither behind the other
    ids[i % 2] = i % 2 == 0 ? p.id() : (ids[0] + 1 + uint32_t(p.rng().below(7))) % 8;
    p.room();
    txns[i % 2] = env.host.read(ids[i % 2], addresses[i % 2], length);
    beats += uint64_t(length);
    if (i % 2 == 0)
      continue;
    p.idle();
    for (int j = 0; j < 2; ++j)
      judge(i - 1 + j, txns[j], addresses[j]);
  }
  switches = env.dram.interleave_switches - switches;
  reordered = env.dram.reordered_reads - reordered;
  dram_reads = env.dram.read_bursts - dram_reads;
  checked = env.ref.checked_beats - checked;
  std::printf("cycle %llu: %llu DRAM reads during the hits, %llu returned ahead of an older read, %llu switches to "
              "another burst between beats\n",
              (unsigned long long)env.now(), (unsigned long long)dram_reads, (unsigned long long)reordered,
              (unsigned long long)switches);

  // Report and judge every kind
  for (const auto& s : stats) {
    std::printf("%s: worst %lld, mean %.2f cycles beyond the DRAM latency over %llu hits (bound %lld)\n", s.name,
                (long long)s.worst, s.mean(), (unsigned long long)s.count, (long long)kHitBound);
    env.check(s.count > 0, strf("no read of %s was timed", s.name));
    env.check(s.worst <= kHitBound, strf("read hit of %s took %lld cycles beyond the DRAM latency, bound %lld", s.name,
                                         (long long)s.worst, (long long)kHitBound));
  }
  std::printf("%d of %d hits over the bound\n", late, reads);
  env.check(unmatched == 0, strf("%d reads had no host-class DRAM read for their first beat", unmatched));
  env.check(checked == beats, strf("%llu of %llu read beats checked against the reference model",
                                   (unsigned long long)checked, (unsigned long long)beats));
  env.check(switches > 0, "the DRAM never interleaved beats of different bursts during the hits");
  check_all_hits(env, host_nand_reads);
}

// Writes over poisoned beats -------------------------------------------------------

// Read one beat alone and return whether it answered SLVERR
bool beat_poisoned(Port& p, uint64_t lfn, int line, int half) {
  auto txn = p.read(Port::addr(lfn, line, half), 1);
  p.idle();
  return txn->slverr_beats != 0;
}

void expect_beats(Port& p, uint64_t lfn, int line, bool beat0, bool beat1, const char* what) {
  bool got0 = beat_poisoned(p, lfn, line, 0);
  bool got1 = beat_poisoned(p, lfn, line, 1);
  std::printf("cycle %llu: line %d after %s: beat 0 %s, beat 1 %s\n", (unsigned long long)p.env.now(), line, what,
              got0 ? "SLVERR" : "OKAY", got1 ? "SLVERR" : "OKAY");
  p.env.check(got0 == beat0, strf("line %d beat 0 answered %s after %s, expected %s", line, got0 ? "SLVERR" : "OKAY",
                                  what, beat0 ? "SLVERR" : "OKAY"));
  p.env.check(got1 == beat1, strf("line %d beat 1 answered %s after %s, expected %s", line, got1 ? "SLVERR" : "OKAY",
                                  what, beat1 ? "SLVERR" : "OKAY"));
}

void expect_bresp(Port& p, const std::shared_ptr<HostTxn>& txn, uint8_t want, const char* what) {
  p.idle();
  std::printf("cycle %llu: %s: BRESP %d\n", (unsigned long long)p.env.now(), what, txn->bresp);
  p.env.check(txn->bresp == want, strf("%s answered BRESP %d, expected %d", what, txn->bresp, want));
}

void test_poison_beat_writes(Env& env) {
  Port p(env);
  bring_up(env);

  // Write 16 whole frames and flush them, then reset so that none is cached
  std::vector<uint64_t> frames;
  for (int i = 0; i < 16; ++i) frames.push_back(1200 + uint64_t(i) * 7);
  for (uint64_t lfn : frames) p.write_random(Port::addr(lfn, 0), kBeatsPerFrame, false);
  p.idle();
  env.flush(p.long_wait());
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();

  // Make every NAND copy of one frame unreadable at every retry level
  uint64_t victim = frames[5];
  int copies = 0;
  for (uint32_t pfa : env.nand.frames_of_type(kPageData)) {
    const FrameInfo* info = env.nand.frame_info(pfa);
    if (!info || info->lfn != victim) continue;
    env.nand.set_read_fault(pfa, 8);
    ++copies;
    std::printf("LFN %llu home %s made uncorrectable\n", (unsigned long long)victim, Pfa::str(pfa).c_str());
  }
  env.check(copies > 0, strf("no NAND copy of LFN %llu found", (unsigned long long)victim));
  env.nand.arm_lfn_fault(uint32_t(victim), 8);
  env.ref.mark_suspect_frame(victim);
  env.throw_if_failed();

  // Read its 64 lines: every beat is poisoned
  std::vector<std::shared_ptr<HostTxn>> reads;
  for (int line = 0; line < 64; ++line) reads.push_back(p.read(Port::addr(victim, line), 2));
  p.idle();
  int poisoned = 0;
  for (const auto& txn : reads) poisoned += txn->slverr_beats;
  std::printf("cycle %llu: %d of 128 beats of LFN %llu answered SLVERR\n", (unsigned long long)env.now(), poisoned,
              (unsigned long long)victim);
  env.check(poisoned == 128, strf("%d of 128 beats of an uncorrectable frame answered SLVERR", poisoned));
  env.throw_if_failed();

  // Write beat 1 alone with every strobe: OKAY, and beat 0 stays poisoned
  const uint32_t all = 0xffffffffu;
  expect_bresp(p, p.write(Port::addr(victim, 10, 1), {p.rng().beat()}, {all}), kRespOkay,
               "one full beat at beat 1 of a poisoned line");
  expect_beats(p, victim, 10, true, false, "a full write of beat 1");

  // Write both beats with every strobe on one and none on the other: OKAY
  expect_bresp(p, p.write(Port::addr(victim, 20), {p.rng().beat(), p.rng().beat()}, {all, 0}), kRespOkay,
               "full beat 0 and empty beat 1 of a poisoned line");
  expect_beats(p, victim, 20, false, true, "a full beat 0 and an empty beat 1");
  expect_bresp(p, p.write(Port::addr(victim, 30), {p.rng().beat(), p.rng().beat()}, {0, all}), kRespOkay,
               "empty beat 0 and full beat 1 of a poisoned line");
  expect_beats(p, victim, 30, true, false, "an empty beat 0 and a full beat 1");

  // Write some strobes of a poisoned beat: SLVERR, and the beat stays poisoned
  expect_bresp(p, p.write(Port::addr(victim, 40), {p.rng().beat()}, {0x0000ffffu}), kRespSlvErr,
               "a partial beat 0 of a poisoned line");
  expect_beats(p, victim, 40, true, true, "a partial write of beat 0");
  expect_bresp(p, p.write(Port::addr(victim, 50), {p.rng().beat(), p.rng().beat()}, {0xff00ff00u, all}), kRespSlvErr,
               "a partial beat 0 and a full beat 1 of a poisoned line");
  expect_beats(p, victim, 50, true, false, "a partial beat 0 and a full beat 1");

  // Read the written lines whole once more
  auto line10 = p.read(Port::addr(victim, 10), 2);
  p.idle();
  env.check(line10->slverr_beats == 1,
            strf("two-beat read of line 10 answered %d SLVERR beats, expected 1", line10->slverr_beats));
}

// Hits on poisoned frames ------------------------------------------------------------

// Four flushed frames made uncorrectable after a reset and read whole, so every beat is
// poisoned, then half of each frame's lines written whole, with a mask of those clean lines
struct PoisonedFrames {
  std::vector<uint64_t> victims;
  std::map<uint64_t, uint64_t> clean;
};

PoisonedFrames poison_four_frames(Port& p) {
  Env& env = p.env;
  bring_up(env);

  // Write 8 whole frames and flush them, then reset so that none is cached
  std::vector<uint64_t> frames = random_frames(env, 8);
  for (uint64_t lfn : frames) p.write_random(Port::addr(lfn, 0), kBeatsPerFrame, false);
  p.idle();
  env.flush(p.long_wait());
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();

  // Make every NAND copy of four frames unreadable at every retry level
  std::vector<uint64_t> victims;
  for (size_t i = 1; i < frames.size(); i += 2) victims.push_back(frames[i]);
  for (uint64_t lfn : victims) {
    int copies = 0;
    for (uint32_t pfa : env.nand.frames_of_type(kPageData)) {
      const FrameInfo* info = env.nand.frame_info(pfa);
      if (!info || info->lfn != lfn) continue;
      env.nand.set_read_fault(pfa, 8);
      ++copies;
    }
    std::printf("LFN %llu: %d NAND copies made uncorrectable\n", (unsigned long long)lfn, copies);
    env.check(copies > 0, strf("no NAND copy of LFN %llu found", (unsigned long long)lfn));
    env.nand.arm_lfn_fault(uint32_t(lfn), 8);
    env.ref.mark_suspect_frame(lfn);
  }
  env.throw_if_failed();

  // Read their 256 lines: every beat is poisoned and the frames stay cached
  std::vector<std::shared_ptr<HostTxn>> fills;
  for (uint64_t lfn : victims)
    for (int line = 0; line < 64; ++line) fills.push_back(p.read(Port::addr(lfn, line), 2));
  p.idle();
  int poisoned = 0;
  for (const auto& txn : fills) poisoned += txn->slverr_beats;
  const int all_beats = int(victims.size()) * kBeatsPerFrame;
  std::printf("cycle %llu: %d of %d beats of the four frames answered SLVERR\n", (unsigned long long)env.now(), poisoned,
              all_beats);
  env.check(poisoned == all_beats, strf("%d of %d beats of uncorrectable frames answered SLVERR", poisoned, all_beats));
  env.throw_if_failed();

  // Write half of each frame's lines whole, which clears their poison
  std::map<uint64_t, uint64_t> clean;
  std::vector<std::shared_ptr<HostTxn>> writes;
  for (uint64_t lfn : victims) {
    std::vector<int> lines;
    for (int line = 0; line < 64; ++line) lines.push_back(line);
    uint64_t& mask = clean[lfn];
    for (int k = 0; k < 32; ++k) {
      int pick = int(p.rng().below(lines.size()));
      mask |= 1ull << lines[pick];
      lines.erase(lines.begin() + pick);
    }
    for (int line = 0; line < 64; ++line)
      if ((mask >> line) & 1) writes.push_back(p.write_random(Port::addr(lfn, line), 2, false));
  }
  p.idle();
  int refused = 0;
  for (const auto& txn : writes) refused += txn->bresp != kRespOkay;
  std::printf("cycle %llu: %zu lines written whole, %d answered other than OKAY\n", (unsigned long long)env.now(),
              writes.size(), refused);
  env.check(refused == 0, strf("%d full-line writes over poisoned beats answered other than OKAY", refused));
  env.run(2000);
  return PoisonedFrames{victims, clean};
}

void test_poison_hit_order(Env& env) {
  Port p(env);
  PoisonedFrames poisoned_frames = poison_four_frames(p);
  const std::vector<uint64_t>& victims = poisoned_frames.victims;
  std::map<uint64_t, uint64_t>& clean = poisoned_frames.clean;

  // Answer every DRAM read whole after 10 to 40 cycles, in any order across IDs, with no stall
  timing_dram(env, 0.0);
  uint64_t reordered = env.dram.reordered_reads;

  // Read one burst at a time at a clean or a poisoned line
  Stats map_first{"hits whose poison-map read returned first"};
  Stats line_first{"hits whose line read returned first"};
  Stats without_map{"hits without a poison-map read"};
  Stats* kinds[3] = {&map_first, &line_first, &without_map};
  uint64_t host_nand_reads = env.nand.host_reads;
  uint64_t checked = env.ref.checked_beats;
  uint64_t beats = 0;
  int unmatched = 0;
  int late_by_kind[3] = {0, 0, 0};
  int wrong = 0;
  int other_entry = 0;
  int poisoned_first = 0;
  const int reads = 300;
  std::printf("cycle %llu: %d single INCR reads of 1 or 2 beats at clean and poisoned lines\n",
              (unsigned long long)env.now(), reads);
  for (int i = 0; i < reads; ++i) {
    uint64_t lfn = victims[p.rng().below(victims.size())];
    int length = 1 + int(p.rng().below(2));
    int half = int(p.rng().below(2));
    bool want_clean = p.rng().chance(0.5);
    uint64_t mask = clean[lfn];
    std::vector<int> candidates;
    for (int line = 0; line < (half && length == 2 ? 63 : 64); ++line)
      if (((mask >> line) & 1) == (want_clean ? 1u : 0u)) candidates.push_back(line);
    int line = candidates[p.rng().below(candidates.size())];
    uint64_t address = Port::addr(lfn, line, half);
    auto txn = p.read(address, length);
    p.idle();
    beats += uint64_t(length);
    poisoned_first += !want_clean;

    // Poisoned beats answer SLVERR and clean ones OKAY, whose data the reference model checks
    check_poison_responses(*txn, i, line, half, length, mask, &wrong);

    // Time the hit against the longer of its line read and its poison-map read
    const DramRead* served = line_read(env, *txn);
    if (!served) {
      if (++unmatched <= 4)
        std::printf("read %d at %llx: no host-class DRAM read of the cache served its first beat\n", i,
                    (unsigned long long)address);
      continue;
    }
    const DramRead* map = map_read(env, *txn);
    int64_t dram_time = dram_latency(*served);
    if (map) {
      dram_time = std::max(dram_time, dram_latency(*map));
      if (!covers_entry(*map, *served)) ++other_entry;
    }
    int64_t extra = host_latency(*txn) - dram_time;
    bool map_ahead = map && map->first_valid <= served->first_valid;
    int kind = !map ? 2 : map_ahead ? 0 : 1;
    kinds[kind]->add(extra);
    if (extra > kHitBound && ++late_by_kind[kind] <= 4) {
      int line_reads = 0;
      for (const auto& r : env.dram.read_log)
        if (in_cache_region(r) && inside(r, *txn) && (r.addr & ~0xfffull) == (served->addr & ~0xfffull)) ++line_reads;
      std::string map_text = "no map read";
      if (map)
        map_text = strf("map read ID %u at %09llx AR %+lld first R %+lld", map->id, (unsigned long long)map->addr,
                        (long long)(int64_t(map->accepted) - int64_t(txn->ordered)),
                        (long long)(int64_t(map->first_valid) - int64_t(txn->ordered)));
      std::printf("read %d at %llx (%s, %s first beat): host %lld cycles, line read ID %u at %09llx AR %+lld "
                  "first R %+lld, %s, %lld beyond, %d DRAM reads of the cached frame\n",
                  i, (unsigned long long)address, length == 1 ? "one beat" : "two beats",
                  want_clean ? "clean" : "poisoned",
                  (long long)host_latency(*txn), served->id, (unsigned long long)served->addr,
                  (long long)(int64_t(served->accepted) - int64_t(txn->ordered)),
                  (long long)(int64_t(served->first_valid) - int64_t(txn->ordered)), map_text.c_str(),
                  (long long)extra, line_reads);
    }
  }
  int late = late_by_kind[0] + late_by_kind[1] + late_by_kind[2];
  reordered = env.dram.reordered_reads - reordered;
  checked = env.ref.checked_beats - checked;

  // Report and judge
  std::printf("cycle %llu: %d reads, %d from a poisoned beat, %llu DRAM reads returned ahead of an older one\n",
              (unsigned long long)env.now(), reads, poisoned_first, (unsigned long long)reordered);
  int64_t worst = -1000000;
  for (int k = 0; k < 3; ++k) {
    print_kind(*kinds[k], late_by_kind[k]);
    worst = std::max(worst, kinds[k]->worst);
  }
  std::printf("%llu of %d hits had a poison-map read, %d of them at another frame's entry; %d over the bound\n",
              (unsigned long long)(map_first.count + line_first.count), reads, other_entry, late);
  env.check(late == 0, strf("%d of %d hits on poisoned frames exceeded the bound of %lld cycles, worst %lld", late,
                            reads, (long long)kHitBound, (long long)worst));
  env.check(wrong == 0, strf("%d beats answered the wrong response for their poison", wrong));
  env.check(unmatched == 0, strf("%d reads had no host-class DRAM read for their first beat", unmatched));
  env.check(checked == beats, strf("%llu of %llu read beats checked against the reference model",
                                   (unsigned long long)checked, (unsigned long long)beats));
  check_all_hits(env, host_nand_reads);
}

// Hits on poisoned frames with eight reads outstanding ------------------------------

// Describe a DRAM read for an example line, in absolute cycles
std::string dram_text(const char* what, const DramRead* r) {
  if (!r) return strf("no %s read", what);
  return strf("%s read ID %u at %09llx AR %llu first R %llu", what, r->id, (unsigned long long)r->addr,
              (unsigned long long)r->accepted, (unsigned long long)r->first_valid);
}

struct InFlight {
  std::shared_ptr<HostTxn> txn;
  uint64_t lfn;
  int line;
  int half;
  int length;
  bool clean;
  int index;
  int outstanding_at_ar = 0;
};

void test_poison_hit_concurrent(Env& env) {
  Port p(env);
  PoisonedFrames poisoned_frames = poison_four_frames(p);
  const std::vector<uint64_t>& victims = poisoned_frames.victims;
  const std::map<uint64_t, uint64_t>& clean = poisoned_frames.clean;

  // Answer every DRAM read whole after 10 to 40 cycles, in any order across IDs, with no stall
  timing_dram(env, 0.0);
  uint64_t reordered = env.dram.reordered_reads;
  uint64_t host_nand_reads = env.nand.host_reads;
  uint64_t checked = env.ref.checked_beats;
  uint64_t beats = 0;

  // Find the cache frame of each victim from one read of a clean line alone, so that line
  // reads of different frames at the same offset are told apart once reads overlap
  std::map<uint64_t, uint64_t> cache_frame;
  for (uint64_t lfn : victims) {
    uint64_t mask = clean.at(lfn);
    int line = 0;
    while (!((mask >> line) & 1)) ++line;
    auto txn = p.read(Port::addr(lfn, line), 1);
    p.idle();
    ++beats;
    const DramRead* served = line_read(env, *txn);
    env.check(served != nullptr, strf("LFN %llu: no host-class DRAM read of the cache served a lone read of line %d",
                                      (unsigned long long)lfn, line));
    env.check(txn->slverr_beats == 0, strf("LFN %llu: clean line %d answered SLVERR", (unsigned long long)lfn, line));
    env.throw_if_failed();
    cache_frame[lfn] = served->addr & ~0xfffull;
    std::printf("LFN %llu is cached at DRAM %09llx\n", (unsigned long long)lfn, (unsigned long long)cache_frame[lfn]);
  }

  // Read at clean and poisoned lines with eight reads outstanding, each under an ID of its own,
  // and never two outstanding reads that touch one line
  const int reads = 400;
  const size_t depth = 8;
  const uint32_t ids = 16;
  Stats map_first{"hits whose poison-map read returned first"};
  Stats line_first{"hits whose line read returned first"};
  Stats without_map{"hits without a poison-map read"};
  Stats all{"all hits"};
  Stats* kinds[3] = {&map_first, &line_first, &without_map};
  int late_by_kind[3] = {0, 0, 0};
  int late = 0;
  int wrong = 0;
  int unmatched = 0;
  int ambiguous_line = 0;
  int ambiguous_map = 0;
  int log_short = 0;
  int poisoned_first = 0;
  int issued = 0;
  int max_outstanding = 0;
  double outstanding_total = 0;
  int64_t worst_seen = -1000000;
  std::string worst_text;
  std::vector<InFlight> flights;
  std::set<uint32_t> busy_ids;
  std::set<uint64_t> busy_lines;
  std::printf("cycle %llu: %d INCR reads of 1 or 2 beats at clean and poisoned lines, %zu outstanding\n",
              (unsigned long long)env.now(), reads, depth);
  uint64_t start = env.now();
  while (issued < reads || !flights.empty()) {
    // Issue reads until eight are outstanding
    while (issued < reads && flights.size() < depth) {
      InFlight f;
      f.lfn = victims[p.rng().below(victims.size())];
      f.length = 1 + int(p.rng().below(2));
      f.half = int(p.rng().below(2));
      f.clean = p.rng().chance(0.5);
      uint64_t mask = clean.at(f.lfn);
      int span = f.half && f.length == 2 ? 2 : 1;
      std::vector<int> candidates;
      for (int line = 0; line + span <= 64; ++line) {
        if (((mask >> line) & 1) != (f.clean ? 1u : 0u)) continue;
        bool free = true;
        for (int k = 0; k < span; ++k) free &= !busy_lines.count(f.lfn * 64 + uint64_t(line + k));
        if (free) candidates.push_back(line);
      }
      if (candidates.empty()) continue;
      f.line = candidates[p.rng().below(candidates.size())];
      std::vector<uint32_t> free_ids;
      for (uint32_t id = 0; id < ids; ++id)
        if (!busy_ids.count(id)) free_ids.push_back(id);
      uint32_t id = free_ids[p.rng().below(free_ids.size())];
      f.txn = env.host.read(id, Port::addr(f.lfn, f.line, f.half), f.length);
      f.index = issued++;
      busy_ids.insert(id);
      for (int k = 0; k < span; ++k) busy_lines.insert(f.lfn * 64 + uint64_t(f.line + k));
      flights.push_back(f);
    }

    env.step();
    if (env.now() - start > p.long_wait())
      throw TestFailure(strf("%zu reads still outstanding after %llu cycles", flights.size(),
                             (unsigned long long)p.long_wait()));

    // Note how many reads were outstanding at each AR handshake
    int outstanding = env.host.outstanding_reads();
    max_outstanding = std::max(max_outstanding, outstanding);
    for (auto& f : flights)
      if (f.txn->ordered && !f.outstanding_at_ar) {
        f.outstanding_at_ar = outstanding;
        outstanding_total += outstanding;
      }

    // Judge every read whose last beat has come
    for (size_t n = 0; n < flights.size();) {
      InFlight f = flights[n];
      const HostTxn& t = *f.txn;
      if (!t.done) {
        ++n;
        continue;
      }
      flights.erase(flights.begin() + long(n));
      busy_ids.erase(t.burst.id);
      for (int k = 0; k < (f.half && f.length == 2 ? 2 : 1); ++k) busy_lines.erase(f.lfn * 64 + uint64_t(f.line + k));
      beats += uint64_t(f.length);
      poisoned_first += !f.clean;

      // Poisoned beats answer SLVERR and clean ones OKAY, whose data the reference model checks
      uint64_t address = t.burst.addr;
      check_poison_responses(t, f.index, f.line, f.half, f.length, clean.at(f.lfn), &wrong);

      // The log must still hold every DRAM read whose first beat came after this host AR
      if (env.dram.read_log.size() >= env.dram.read_log_limit && env.dram.read_log.front().first_valid > t.ordered) {
        if (++log_short <= 4)
          std::printf("read %d at %llx: the DRAM read log no longer reaches back to its AR\n", f.index,
                      (unsigned long long)address);
        continue;
      }

      // Take the host-class line reads of its cache frame and the map reads of that frame's entry,
      // both within the window from the host AR to the host first R
      uint64_t frame = cache_frame.at(f.lfn);
      uint64_t offset = address & 0xfe0u;
      uint64_t entry = kDramPoisonBase + ((frame - kDramCacheBase) >> 12) * kPoisonEntryBytes;
      const DramRead* served = nullptr;
      const DramRead* map = nullptr;
      int line_matches = 0;
      int map_matches = 0;
      std::string other_maps;
      for (const auto& r : env.dram.read_log) {
        if (!inside(r, t)) continue;
        if (in_cache_region(r) && !((r.id >> (kDramIdBits - 1)) & 1) && (r.addr & ~0xfffull) == frame) {
          uint64_t low = r.addr & 0xfffu;
          if (offset < low || offset >= low + uint64_t(r.beats) * kBeatBytes) continue;
          ++line_matches;
          if (!served || dram_latency(r) > dram_latency(*served)) served = &r;
        }
        if (in_poison_region(r)) {
          if (entry < r.addr || entry >= r.addr + uint64_t(r.beats) * kBeatBytes) {
            other_maps += strf(", %09llx AR %llu first R %llu", (unsigned long long)r.addr,
                               (unsigned long long)r.accepted, (unsigned long long)r.first_valid);
            continue;
          }
          ++map_matches;
          if (!map || dram_latency(r) > dram_latency(*map)) map = &r;
        }
      }
      if (!served) {
        if (++unmatched <= 4)
          std::printf("read %d at %llx: no host-class DRAM read of its cache frame served its first beat\n", f.index,
                      (unsigned long long)address);
        continue;
      }

      // A second candidate can belong to another outstanding hit of the same frame, or repeat a
      // read. Time the hit against the longest candidate, so that a wrong match can never
      // produce an excess.
      ambiguous_line += line_matches > 1;
      ambiguous_map += map_matches > 1;

      // Time the hit against the longer of its line read and its poison-map read
      int64_t dram_time = dram_latency(*served);
      if (map) dram_time = std::max(dram_time, dram_latency(*map));
      int64_t extra = host_latency(t) - dram_time;
      bool map_ahead = map && map->first_valid <= served->first_valid;
      int kind = !map ? 2 : map_ahead ? 0 : 1;
      kinds[kind]->add(extra);
      all.add(extra);
      std::string text = strf("read %d at %llx (%s, %s first beat, %d outstanding at AR): host AR %llu first R %llu, "
                              "%s, %s, %lld beyond; other map reads in the window%s",
                              f.index, (unsigned long long)address, f.length == 1 ? "one beat" : "two beats",
                              f.clean ? "clean" : "poisoned", f.outstanding_at_ar, (unsigned long long)t.ordered,
                              (unsigned long long)t.first_valid, dram_text("line", served).c_str(),
                              dram_text("map", map).c_str(), (long long)extra,
                              other_maps.empty() ? " none" : other_maps.c_str());
      if (extra > worst_seen) {
        worst_seen = extra;
        worst_text = text;
      }
      if (extra > kHitBound) {
        ++late_by_kind[kind];
        if (++late <= 6) std::printf("%s\n", text.c_str());
      }
    }
  }
  reordered = env.dram.reordered_reads - reordered;
  checked = env.ref.checked_beats - checked;

  // Report and judge
  std::printf("cycle %llu: %d reads in %llu cycles, %d from a poisoned beat, up to %d outstanding and %.2f on "
              "average at each AR, %llu DRAM reads returned ahead of an older one\n",
              (unsigned long long)env.now(), reads, (unsigned long long)(env.now() - start), poisoned_first,
              max_outstanding, outstanding_total / reads, (unsigned long long)reordered);
  for (int k = 0; k < 3; ++k) print_kind(*kinds[k], late_by_kind[k]);
  print_kind(all, late);
  std::printf("%d hits matched more than one line read and %d more than one map read, each timed against the "
              "longest\n",
              ambiguous_line, ambiguous_map);
  if (!worst_text.empty()) std::printf("worst hit: %s\n", worst_text.c_str());
  env.check(late == 0, strf("%d of %d hits on poisoned frames with %zu outstanding exceeded the bound of %lld cycles, "
                            "worst %lld",
                            late, reads, depth, (long long)kHitBound, (long long)all.worst));
  env.check(max_outstanding == int(depth),
            strf("at most %d reads were outstanding at the host port, the test keeps %zu", max_outstanding, depth));
  env.check(wrong == 0, strf("%d beats answered the wrong response for their poison", wrong));
  env.check(unmatched == 0, strf("%d reads had no host-class DRAM read of their frame for the first beat", unmatched));
  env.check(log_short == 0, strf("%d reads could not be timed, the DRAM read log was too short", log_short));
  env.check(checked == beats, strf("%llu of %llu read beats checked against the reference model",
                                   (unsigned long long)checked, (unsigned long long)beats));
  check_all_hits(env, host_nand_reads);
}

// FLUSH_DONE and STATUS bit 3 -------------------------------------------------------

// Level of flush_ack in every cycle, kept as the cycles where it changed
class AckWatch {
 public:
  explicit AckWatch(Env& e) : env_(e) {
    env_.monitors.push_back([this](uint64_t now) {
      bool ack = env_.pins.misc.rst_n && env_.pins.misc.flush_ack;
      if (ack != level_) {
        changes_.push_back(now);
        if (ack) rises_.push_back(now);
        level_ = ack;
      }
    });
    slot_ = env_.monitors.size() - 1;
  }
  ~AckWatch() {
    if (slot_ < env_.monitors.size()) env_.monitors[slot_] = [](uint64_t) {};
  }

  bool level_at(uint64_t cycle) const {
    size_t n = size_t(std::upper_bound(changes_.begin(), changes_.end(), cycle) - changes_.begin());
    return n & 1;
  }
  // First rise of flush_ack after a cycle, or ~0
  uint64_t rise_after(uint64_t cycle) const {
    auto it = std::upper_bound(rises_.begin(), rises_.end(), cycle);
    return it == rises_.end() ? ~0ull : *it;
  }
  bool level() const { return level_; }

 private:
  Env& env_;
  size_t slot_ = 0;
  bool level_ = false;
  std::vector<uint64_t> changes_;
  std::vector<uint64_t> rises_;
};

// Read STATUS and IRQ_STATUS and compare them with the pin
struct FlushPoller {
  Env& env;
  AckWatch& watch;
  uint64_t cleared_at = 0;
  int polls = 0;
  uint32_t last_status = ~0u;
  uint32_t last_irq = ~0u;

  void poll() {
    uint32_t status = env.apb_read(kRegStatus);
    uint64_t at_status = env.now() - 1;
    uint32_t irq = env.apb_read(kRegIrqStatus);
    uint64_t at_irq = env.now() - 1;
    ++polls;
    bool pin = watch.level_at(at_status);
    if ((status & kStatusFlushAck) != (last_status & kStatusFlushAck) || (irq & kIrqFlushDone) != (last_irq & kIrqFlushDone))
      std::printf("cycle %llu: STATUS %08x, IRQ_STATUS %02x, flush_ack %d\n", (unsigned long long)at_status, status, irq,
                  pin);
    last_status = status;
    last_irq = irq;

    // STATUS bit 3 follows the pin, allowing two cycles for a change to reach it
    bool bit = (status & kStatusFlushAck) != 0;
    bool near = bit == watch.level_at(at_status) || (at_status >= 1 && bit == watch.level_at(at_status - 1)) ||
                (at_status >= 2 && bit == watch.level_at(at_status - 2));
    env.check(near, strf("cycle %llu: STATUS %08x bit 3 is %d while flush_ack is %d", (unsigned long long)at_status,
                         status, bit, pin));

    // A flush requested before the port opens is acknowledged after it has opened
    if (pin) env.check(status & kStatusPortOpen, strf("cycle %llu: flush_ack high while STATUS %08x shows the host port closed",
                                        (unsigned long long)at_status, status));

    // FLUSH_DONE is set only by a rise of flush_ack since it was cleared, and soon after one
    uint64_t rise = watch.rise_after(cleared_at);
    bool done = (irq & kIrqFlushDone) != 0;
    if (done)
      env.check(rise <= at_irq, strf("cycle %llu: IRQ_STATUS %02x has FLUSH_DONE set but flush_ack has not risen since "
                                     "cycle %llu",
                                     (unsigned long long)at_irq, irq, (unsigned long long)cleared_at));
    else
      env.check(rise == ~0ull || rise + 3 > at_irq,
                strf("cycle %llu: IRQ_STATUS %02x has FLUSH_DONE clear %llu cycles after flush_ack rose",
                     (unsigned long long)at_irq, irq, (unsigned long long)(at_irq - rise)));
  }

  // Poll every few hundred cycles until a condition holds
  void poll_until(const std::function<bool()>& done, uint64_t every, uint64_t limit, const char* what) {
    uint64_t start = env.now();
    while (!done()) {
      if (env.now() - start > limit)
        throw TestFailure(strf("%s not seen within %llu cycles", what, (unsigned long long)limit));
      poll();
      env.run(every);
    }
  }

  void clear() {
    env.apb_write(kRegIrqStatus, kIrqFlushDone);
    cleared_at = env.now();
    std::printf("cycle %llu: FLUSH_DONE cleared\n", (unsigned long long)env.now());
  }
};

// Hold flush_req until flush_ack rises, polling, then lower it and poll again
void flush_with_polls(Env& env, FlushPoller& poller, AckWatch& watch, uint64_t every) {
  uint64_t start = env.now();
  env.pins.misc.flush_req = true;
  std::printf("cycle %llu: flush_req raised\n", (unsigned long long)env.now());
  poller.poll_until([&] { return watch.level(); }, every, 2000000, "flush_ack");
  std::printf("cycle %llu: flush_ack high %llu cycles after the request\n", (unsigned long long)env.now(),
              (unsigned long long)(env.now() - start));
  for (int i = 0; i < 3; ++i) {
    poller.poll();
    env.run(every);
  }
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  for (int i = 0; i < 3; ++i) {
    env.run(every);
    poller.poll();
  }
  uint32_t irq = env.apb_read(kRegIrqStatus);
  env.check(irq & kIrqFlushDone, strf("IRQ_STATUS %02x: FLUSH_DONE not set after the handshake", irq));
  poller.clear();
  poller.poll();
}

void test_flush_status(Env& env) {
  Port p(env);
  AckWatch watch(env);
  FlushPoller poller{env, watch};

  // Raise flush_req during recovery and poll until the handshake ends
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.run(200);
  flush_with_polls(env, poller, watch, 300);
  env.wait_port_open();
  env.apply_timing_registers();
  std::printf("cycle %llu: %d polls during and after recovery\n", (unsigned long long)env.now(), poller.polls);

  // Queue writes and flush while they run
  std::vector<uint64_t> frames = random_frames(env, 100);
  for (int i = 0; i < 300; ++i) {
    uint64_t address = Port::addr(frames[i % 100], int(p.rng().below(64)));
    p.note_lines(address, 2, kBurstIncr);
    env.host.write_random(p.id(), address, 2, p.rng(), p.rng().chance(0.2));
  }
  env.run(500);
  flush_with_polls(env, poller, watch, 200);
  p.idle();
  std::printf("cycle %llu: %d polls in all\n", (unsigned long long)env.now(), poller.polls);
  p.read_back("after the flushes");
}

// DRAM error responses --------------------------------------------------------------

struct LogEntry {
  uint32_t code;
  uint32_t source;
  uint32_t info;
};

// Pop every entry of the error log and compare them with the expected DRAM errors
void check_dram_log(Env& env, std::vector<uint32_t> expected, const char* when) {
  env.run(64);
  uint32_t status = env.apb_read(kRegErrlogStatus);
  uint32_t irq = env.apb_read(kRegIrqStatus);
  uint32_t count = status & 0x1f;
  std::printf("cycle %llu: %s: ERRLOG_STATUS %08x, IRQ_STATUS %02x, %zu DRAM error bursts expected\n",
              (unsigned long long)env.now(), when, status, irq, expected.size());
  env.check(!((status >> 8) & 1), strf("%s: error log overflow set", when));
  env.check(count == expected.size(),
            strf("%s: the error log holds %u entries, expected %zu DRAM errors", when, count, expected.size()));
  if (!expected.empty()) env.check(irq & kIrqErrlog, strf("%s: IRQ_STATUS %02x without the ERRLOG bit", when, irq));

  // Pop the entries in order
  std::vector<LogEntry> entries;
  for (uint32_t k = 0; k < count; ++k) {
    uint32_t entry = env.apb_read(kRegErrlogEntry);
    uint32_t info = env.apb_read(kRegErrlogInfo);
    env.apb_write(kRegErrlogPop, 0);
    entries.push_back(LogEntry{entry & 0xf, (entry >> 4) & 0xf, info});
    std::printf("  entry %u: source %u, code %u, information %08x\n", k, (entry >> 4) & 0xf, entry & 0xf, info);
  }

  // Each entry is one erroring burst, source 7, code 9, its address bits 33:2
  std::vector<uint32_t> seen;
  for (const auto& e : entries) {
    env.check(e.source == kErrSourceDram && e.code == kErrCodeDramResp,
              strf("%s: error log entry with source %u and code %u, expected source 7 code 9", when, e.source, e.code));
    seen.push_back(e.info);
  }
  std::sort(seen.begin(), seen.end());
  std::sort(expected.begin(), expected.end());
  for (uint32_t info : expected)
    env.check(std::binary_search(seen.begin(), seen.end(), info),
              strf("%s: no error log entry with information %08x", when, info));
  env.check(seen == expected, strf("%s: logged information words differ from the erroring bursts", when));

  // The log is empty and its level bit falls
  env.run(4);
  status = env.apb_read(kRegErrlogStatus);
  irq = env.apb_read(kRegIrqStatus);
  env.check((status & 0x1f) == 0, strf("%s: ERRLOG_STATUS %08x after every entry was popped", when, status));
  env.check(!(irq & kIrqErrlog), strf("%s: IRQ_STATUS %02x keeps the ERRLOG bit with the log empty", when, irq));
}

void test_dram_errors(Env& env) {
  Port p(env);
  const uint64_t l2p_end = kDramL2pBase + env.config.logical_frames * 4;
  const int planned = 6;

  // Answer some L2P write bursts of recovery and later some background reads with an error
  bool writes_on = true;
  bool reads_on = false;
  int writes_left = planned;
  int reads_left = planned;
  uint64_t l2p_writes = 0;
  uint64_t next_write = env.rng.range(5, 40);
  uint64_t background_reads = 0;
  uint64_t next_read = env.rng.range(5, 40);
  std::vector<uint32_t> write_infos;
  std::vector<uint32_t> read_infos;
  int which = 0;
  env.dram.inject = [&](bool write, uint32_t id, uint64_t addr, int beats, uint64_t) {
    DramFault fault;
    uint8_t resp = (which & 1) ? kRespDecErr : kRespSlvErr;
    if (write && writes_on && writes_left > 0 && addr < l2p_end && ++l2p_writes == next_write) {
      next_write += env.rng.range(5, 40);
      --writes_left;
      ++which;
      fault.resp = resp;
      write_infos.push_back(uint32_t(addr >> 2));
    }
    if (!write && reads_on && reads_left > 0 && ((id >> (kDramIdBits - 1)) & 1) && ++background_reads == next_read) {
      next_read += env.rng.range(5, 40);
      --reads_left;
      ++which;
      fault.resp = resp;
      fault.beat = env.rng.chance(0.3) ? -1 : int(env.rng.below(uint64_t(beats)));
      read_infos.push_back(uint32_t(addr >> 2));
    }
    if (fault.resp != kRespOkay)
      std::printf("cycle %llu: DRAM %s burst at %09llx, %d beats, ID %u answered %s\n", (unsigned long long)env.now(),
                  write ? "write" : "read", (unsigned long long)addr, beats, id,
                  fault.resp == kRespDecErr ? "DECERR" : "SLVERR");
    return fault;
  };

  // Recover with errors on the L2P initialization
  bring_up(env);
  writes_on = false;
  env.check(write_infos.size() == size_t(planned),
            strf("only %zu of %d L2P write bursts were answered with an error during recovery", write_infos.size(),
                 planned));
  check_dram_log(env, write_infos, "after recovery");
  env.throw_if_failed();

  // Write and read frames, then flush, until the background reads got their errors
  reads_on = true;
  std::vector<uint64_t> written;
  for (int round = 0; round < 8 && reads_left > 0; ++round) {
    std::vector<uint64_t> frames = random_frames(env, 64);
    std::printf("cycle %llu: round %d, %d read errors left\n", (unsigned long long)env.now(), round, reads_left);
    for (size_t i = 0; i < frames.size(); ++i) {
      if (i % 2 == 0) {
        p.write_random(Port::addr(frames[i], int(p.rng().below(64))), 2, true);
        written.push_back(frames[i]);
      } else {
        p.read(Port::addr(frames[i], int(p.rng().below(64))), 2);
      }
    }
    p.idle();
    env.flush(p.long_wait());
  }
  reads_on = false;
  env.check(read_infos.size() == size_t(planned),
            strf("only %zu of %d background read bursts were answered with an error", read_infos.size(), planned));
  env.wait_quiet(500, p.long_wait());
  check_dram_log(env, read_infos, "after background reads");
  std::printf("DRAM error responses: %llu R beats, %llu B\n", (unsigned long long)env.dram.error_beats,
              (unsigned long long)env.dram.error_writes);
  env.check(env.dram.error_writes == uint64_t(planned), strf("%llu B error responses were taken, expected %d",
                                                            (unsigned long long)env.dram.error_writes, planned));

  // The data of the erroring bursts was used as is
  p.read_back("after DRAM errors");
}

// Register every test of this file
static TestRegistrar base_l2p_recovery({"base_l2p_recovery", "DRAM layout; Registers", false, test_base_l2p_recovery});
static TestRegistrar base_l2p_idle({"base_l2p_idle", "DRAM layout; Registers", false, test_base_l2p_idle});
static TestRegistrar hit_second_beat({"hit_second_beat", "Latency and bandwidth", false, test_hit_second_beat});
static TestRegistrar hit_interleave({"hit_interleave", "Latency and bandwidth; DRAM AXI4 master", false,
                                     test_hit_interleave});
static TestRegistrar poison_beat_writes({"poison_beat_writes", "Responses; Where requests meet", false,
                                        test_poison_beat_writes});
static TestRegistrar poison_hit_order({"poison_hit_order", "Latency and bandwidth; Responses", false,
                                       test_poison_hit_order});
static TestRegistrar poison_hit_concurrent({"poison_hit_concurrent", "Latency and bandwidth; Responses", false,
                                            test_poison_hit_concurrent});
static TestRegistrar flush_status({"flush_status", "Persistence flush; Interrupts", false, test_flush_status});
static TestRegistrar dram_errors({"dram_errors", "DRAM AXI4 master; Error log and interrupt", false, test_dram_errors});

}  // namespace
}  // namespace iol
