// Top-level tests of the garbage collector

#include <algorithm>
#include <cstdlib>

#include "miss_bound.h"
#include "tests.h"

namespace iol {
namespace {

constexpr uint32_t kCtrlGcEnable = 1;
constexpr uint32_t kRegGcFrames = 0x0c4;
constexpr uint32_t kRegHostFrames = 0x0c8;
constexpr int kBlockStateFree = 0;
constexpr int kBlockStateErasing = 3;
constexpr int kBlockStateRetiring = 4;
constexpr int kBlockStateBad = 5;
constexpr int kBlockStateNotErased = 6;
constexpr uint32_t kIrqBlockRetired = 1u << 3;
constexpr uint32_t kIrqReserve = 1u << 5;
constexpr uint32_t kIrqUncorrectable = 1u << 6;
constexpr int kErrCodeUncorrectable = 1;
constexpr int kErrCodeRetried = 2;
constexpr int kLinesPerFrame = 64;

// Traffic helpers over one environment
class Bench {
 public:
  explicit Bench(Env& e, std::vector<uint32_t> id_set = {0, 1, 2, 3, 5, 17, 128, 255}) : env(e), ids(std::move(id_set)) {}

  Env& env;
  std::vector<uint32_t> ids;
  std::set<uint64_t> lfns;

  static uint64_t addr(uint64_t lfn, int line, int half = 0) {
    return (lfn << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 5);
  }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }
  Rng& rng() { return env.rng; }
  uint64_t long_wait() const { return 50 * env.config.watchdog; }

  // Keep the request queue short so requests enter in test order
  void room(size_t limit = 16) {
    env.wait_until([&] { return env.host.pending() < limit; }, long_wait(), "room in the host queue");
  }

  std::shared_ptr<HostTxn> write_line(uint64_t lfn, int line, bool partial = false) {
    room();
    lfns.insert(lfn);
    return env.host.write_random(id(), addr(lfn, line), 2, rng(), partial);
  }
  std::shared_ptr<HostTxn> write_frame(uint64_t lfn) {
    room();
    lfns.insert(lfn);
    return env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, rng(), false);
  }
  std::shared_ptr<HostTxn> read_line(uint64_t lfn, int line) {
    room();
    return env.host.read(id(), addr(lfn, line), 2);
  }
  std::shared_ptr<HostTxn> read_frame(uint64_t lfn) {
    room();
    return env.host.read(id(), addr(lfn, 0), kBeatsPerFrame);
  }

  void idle() { env.wait_host_idle(long_wait()); }
  void flush() { env.flush(long_wait()); }

  // Read back every frame the test wrote, or with +whole_reads that many whole
  // frames spread over them and one random line of each of the others
  void verify(const char* what) { read_back_sampled(env, *this, lfns, what); }

  // Read one line of mapped frames so the cache drops older clean ones. Reads
  // of never-written frames are not used, because the bridge can answer them
  // without taking a way.
  void displace(const std::vector<uint64_t>& frames) {
    std::printf("cycle %llu: displacing the cache with reads of %zu mapped frames\n", (unsigned long long)env.now(),
                frames.size());
    for (uint64_t lfn : frames) {
      room(64);
      env.host.read(id(), addr(lfn, int(rng().below(64))), 2);
    }
    idle();
  }
};

// Take the geometry of the test row, and check that the design was built for it
void bring_up(Env& env) {
  if (env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  uint32_t geometry = env.apb_read(kRegGeometry);
  env.check(int(geometry & 0xff) == env.config.nand.dies &&
                (1 << ((geometry >> 16) & 0xf)) == env.config.nand.blocks &&
                (1 << ((geometry >> 24) & 0xf)) == env.config.nand.pages,
            strf("GEOMETRY %08x differs from the NAND model's geometry; the row's parameters and plusargs differ",
                 geometry));
  env.throw_if_failed();
}

void set_gc(Env& env, uint32_t low, uint32_t high, uint32_t reserve) {
  env.apb_write(kRegGcReserve, reserve);
  env.apb_write(kRegGcLow, low);
  env.apb_write(kRegGcHigh, high);
  std::printf("cycle %llu: GC_LOW %u, GC_HIGH %u, GC_RESERVE %u\n", (unsigned long long)env.now(), low, high, reserve);
}

void gc_enable(Env& env, bool on) {
  uint32_t ctrl = env.apb_read(kRegCtrl);
  env.apb_write(kRegCtrl, on ? (ctrl | kCtrlGcEnable) : (ctrl & ~kCtrlGcEnable));
  std::printf("cycle %llu: GC %s\n", (unsigned long long)env.now(), on ? "enabled" : "disabled");
}

// NAND port watcher ------------------------------------------------------------

struct NandRead {
  int die = 0;
  int block = 0;
  int page = 0;
  int mask = 0;
  int retry = 0;
  int tag = 0;
  bool host = false;
  uint64_t issued = 0;
  uint64_t completed = 0;
  bool uncorr = false;
  std::vector<uint32_t> lfns;
};

struct NandProgram {
  int die = 0;
  int block = 0;
  int page = 0;
  int tag = 0;
  uint64_t issued = 0;
  uint64_t first_beat = 0;
  uint64_t last_beat = 0;
  uint64_t completed = 0;
  bool failed = false;
  int beats = 0;
  std::vector<FrameInfo> frames;
  std::vector<uint64_t> hashes;
  uint64_t hash = 0;
};

// Decode every NAND handshake the design makes
class NandWatch {
 public:
  explicit NandWatch(Env& env) : env_(env), channels_(env.config.nand.channels) {
    env.monitors.push_back([this](uint64_t now) { sample(now); });
  }

  std::deque<std::shared_ptr<NandRead>> reads;
  std::deque<std::shared_ptr<NandProgram>> programs;
  std::vector<std::pair<int, int>> erases_issued;
  uint64_t erase_commands = 0;
  uint64_t program_commands = 0;
  uint64_t programs_failed = 0;
  uint64_t data_frames_programmed = 0;
  uint64_t background_reads = 0;

  std::function<void(const NandRead&, uint64_t now)> on_read_issue;
  std::function<void(const NandRead&, uint64_t now)> on_read_done;
  std::function<void(NandProgram&, uint64_t now)> on_program_issue;
  std::function<void(const NandProgram&, uint64_t now)> on_program_done;
  std::function<void(int die, int block, uint64_t now)> on_erase_issue;

  // Drop records that finished long ago
  void prune(uint64_t keep) {
    uint64_t now = env_.now();
    while (!reads.empty() && reads.front()->completed && reads.front()->completed + keep < now) reads.pop_front();
    while (!programs.empty() && programs.front()->completed && programs.front()->completed + keep < now)
      programs.pop_front();
  }

 private:
  struct Channel {
    std::deque<std::shared_ptr<NandProgram>> program_data;
    int read_beat = 0;
    std::shared_ptr<NandRead> packet_read;
  };
  static uint64_t key(int die, int tag) { return (uint64_t(die) << 8) | uint64_t(tag); }

  void sample(uint64_t now) {
    const auto& buses = env_.pins.nand;
    if (!env_.pins.misc.rst_n) {
      open_reads_.clear();
      open_programs_.clear();
      for (auto& c : channels_) c = Channel();
      return;
    }
    for (size_t c = 0; c < buses.size(); ++c) {
      const NandBus& bus = buses[c];
      Channel& ch = channels_[c];
      if (bus.cmd_valid && bus.cmd_ready) command(int(c), bus.cmd_data, now);
      if (bus.wr_tvalid && bus.wr_tready && !ch.program_data.empty()) {
        NandProgram& p = *ch.program_data.front();
        int beat = p.beats % kPacketBeats;
        if (p.beats == 0) p.first_beat = now;
        if (beat == 0) {
          const Beat& s = bus.wr_tdata;
          p.frames.push_back(FrameInfo{uint32_t(s.field(0, 32)), s.field(32, 64), uint8_t(s.field(96, 8)), now});
          p.hash = 0x12345;
        }
        // Hash the poison mask and the data, not the CRC, which covers the sequence number
        if (beat == 1) p.hash = mix64(p.hash ^ bus.wr_tdata.word(0) ^ mix64(bus.wr_tdata.word(1)));
        if (beat >= 2)
          p.hash = mix64(p.hash ^ bus.wr_tdata.word(0) ^ mix64(bus.wr_tdata.word(1)) ^ mix64(bus.wr_tdata.word(2) + 7) ^
                         mix64(bus.wr_tdata.word(3) + 13));
        if (beat == kPacketBeats - 1) p.hashes.push_back(p.hash);
        if (++p.beats == kFramesPerPair * kPacketBeats) {
          p.last_beat = now;
          ch.program_data.pop_front();
        }
      }
      if (bus.rd_tvalid && bus.rd_tready) {
        if (ch.read_beat == 0) {
          int tag = int(bus.rd_tuser & 0xff);
          bool uncorr = (bus.rd_tuser >> 11) & 1;
          ch.packet_read.reset();
          for (int die = int(c); die < env_.config.nand.dies; die += int(buses.size())) {
            auto it = open_reads_.find(key(die, tag));
            if (it != open_reads_.end()) ch.packet_read = it->second;
          }
          if (ch.packet_read && !uncorr) ch.packet_read->lfns.push_back(uint32_t(bus.rd_tdata.field(0, 32)));
          if (ch.packet_read && uncorr) ch.packet_read->uncorr = true;
        }
        if (++ch.read_beat == kPacketBeats) ch.read_beat = 0;
      }
      if (bus.cpl_valid && bus.cpl_ready) completion(bus.cpl_data, now);
    }
  }

  void command(int channel, uint64_t word, uint64_t now) {
    int op = int(word & 0xf);
    int die = int((word >> 4) & 0xf);
    int tag = int((word >> 48) & 0xff);
    if (op == kNandRead) {
      auto r = std::make_shared<NandRead>();
      r->die = die;
      r->block = int((word >> 8) & 0x7ff);
      r->page = int((word >> 19) & 0x7ff);
      r->mask = int((word >> 32) & 0xff);
      r->retry = int((word >> 40) & 0x7);
      r->host = (word >> 43) & 1;
      r->tag = tag;
      r->issued = now;
      if (!r->host) ++background_reads;
      reads.push_back(r);
      open_reads_[key(die, tag)] = r;
      if (on_read_issue) on_read_issue(*r, now);
    } else if (op == kNandProgram) {
      auto p = std::make_shared<NandProgram>();
      p->die = die;
      p->block = int((word >> 8) & 0x7ff);
      p->page = int((word >> 19) & 0x7ff);
      p->tag = tag;
      p->issued = now;
      ++program_commands;
      programs.push_back(p);
      open_programs_[key(die, tag)] = p;
      channels_[channel].program_data.push_back(p);
      if (on_program_issue) on_program_issue(*p, now);
    } else if (op == kNandErase) {
      ++erase_commands;
      int block = int((word >> 8) & 0x7ff);
      erases_issued.push_back({die, block});
      if (on_erase_issue) on_erase_issue(die, block, now);
    }
  }

  void completion(uint32_t word, uint64_t now) {
    int tag = int(word & 0xff);
    int op = int((word >> 8) & 0xf);
    int die = int((word >> 12) & 0xf);
    bool fail = (word >> 17) & 1;
    if (op == kNandRead) {
      auto it = open_reads_.find(key(die, tag));
      if (it == open_reads_.end()) return;
      it->second->completed = now;
      if ((word >> 18) & 1) it->second->uncorr = true;
      auto r = it->second;
      open_reads_.erase(it);
      if (on_read_done) on_read_done(*r, now);
    } else if (op == kNandProgram) {
      auto it = open_programs_.find(key(die, tag));
      if (it == open_programs_.end()) return;
      auto p = it->second;
      open_programs_.erase(it);
      p->completed = now;
      p->failed = fail;
      if (fail) {
        ++programs_failed;
      } else {
        for (const auto& f : p->frames)
          if (f.type == kPageData) ++data_frames_programmed;
      }
      if (on_program_done) on_program_done(*p, now);
    }
  }

  Env& env_;
  std::vector<Channel> channels_;
  std::unordered_map<uint64_t, std::shared_ptr<NandRead>> open_reads_;
  std::unordered_map<uint64_t, std::shared_ptr<NandProgram>> open_programs_;
};

// Sequence rule of programmed data frames
//
// A copy that repeats an earlier copy's contents under the same number is a
// relocation. Any other copy carries new data or a new cleaning, so it must
// take a number above every number its LFN had since the last reset, and
// after a reset also above every data or image number programmed before it.
class SequenceCheck {
 public:
  SequenceCheck(Env& env, NandWatch& watch) : env_(env) {
    watch.on_program_done = [this](const NandProgram& p, uint64_t now) { take(p, now); };
  }

  void mark_reset() {
    floor_ = std::max(floor_, highest_);
    epoch_highest_.clear();
    std::printf("cycle %llu: new data from here on must carry a sequence number above %llu\n",
                (unsigned long long)env_.now(), (unsigned long long)floor_);
  }

  uint64_t relocations = 0;
  uint64_t new_copies = 0;
  uint64_t after_reset = 0;

 private:
  void take(const NandProgram& p, uint64_t now) {
    if (p.failed) return;
    for (size_t f = 0; f < p.frames.size() && f < p.hashes.size(); ++f) {
      const FrameInfo& info = p.frames[f];
      if (info.type != kPageData && info.type != kPageImage) continue;
      highest_ = std::max(highest_, info.seq);
      if (info.type != kPageData) continue;
      auto& seen = copies_[info.lfn];
      auto same = seen.find(p.hashes[f]);
      if (same != seen.end() && same->second == info.seq) {
        ++relocations;
        continue;
      }
      ++new_copies;
      uint64_t& top = epoch_highest_[info.lfn];
      if (top && info.seq <= top) {
        uint32_t home = 0;
        bool mapped = env_.shadow.lookup(info.lfn, &home);
        failures().fail(strf("cycle %llu: LFN %u programmed anew under sequence %llu in d%d/b%d/p%d (issued at cycle "
                             "%llu), its previous copy had %llu (%s, %s data), home now %s",
                             (unsigned long long)now, info.lfn, (unsigned long long)info.seq, p.die, p.block, p.page,
                             (unsigned long long)p.issued, (unsigned long long)top, where_[info.lfn].c_str(),
                             newest_hash_[info.lfn] == p.hashes[f] ? "same" : "other",
                             mapped ? strf("d%d/b%d/p%d", Pfa::die(home), Pfa::block(home), Pfa::page(home)).c_str()
                                    : "unmapped"));
      }
      if (floor_) {
        ++after_reset;
        if (info.seq <= floor_)
          failures().fail(strf("cycle %llu: LFN %u programmed anew under sequence %llu in d%d/b%d/p%d, not above %llu "
                               "from before the reset",
                               (unsigned long long)now, info.lfn, (unsigned long long)info.seq, p.die, p.block, p.page,
                               (unsigned long long)floor_));
      }
      if (info.seq >= top) {
        where_[info.lfn] = strf("d%d/b%d/p%d at cycle %llu", p.die, p.block, p.page, (unsigned long long)now);
        newest_hash_[info.lfn] = p.hashes[f];
      }
      top = std::max(top, info.seq);
      seen[p.hashes[f]] = info.seq;
    }
  }

  static constexpr uint8_t kPageImage = 0x02;
  Env& env_;
  uint64_t highest_ = 0;
  uint64_t floor_ = 0;
  std::unordered_map<uint32_t, uint64_t> epoch_highest_;
  std::unordered_map<uint32_t, std::unordered_map<uint64_t, uint64_t>> copies_;
  std::unordered_map<uint32_t, std::string> where_;
  std::unordered_map<uint32_t, uint64_t> newest_hash_;
};

// Shared scenarios -------------------------------------------------------------

// Wait until background cleaning has brought the dirty frames down
void wait_cleaned(Env& env, uint32_t high) {
  uint64_t start = env.now();
  while (env.apb_read(kRegDirtyFrames) > high) {
    if (env.now() - start > 20 * env.config.watchdog) throw TestFailure("background cleaning never caught up");
    env.run(500);
  }
}

// Frames whose blocks become GC victims
//
// One line of every frame of the range is written, then all but every keep-th
// frame is written again whole, so the first copies' blocks hold only the kept
// frames. FRAME_HIGH is kept low so that cleaning writes them out as they
// come, because a flush takes far longer. GC stays disabled until the caller
// enables it.
constexpr uint32_t kFieldFrameHigh = 64;
constexpr uint32_t kFrameHighReset = 3584;

struct Field {
  std::vector<uint64_t> keep;
  std::vector<uint64_t> stale;
};

Field build_field(Bench& b, uint64_t base, int keep_every = 2) {
  Env& env = b.env;
  Field f;

  // Four block rows at most, and the field starts at LFN 0 where the base is out of range
  const NandConfig& nand = env.config.nand;
  uint64_t row = uint64_t(nand.dies) * uint64_t(nand.pages) * kFramesPerPair;
  int count = int(plusarg_number(env, "field_frames", std::min<uint64_t>(4608, 4 * row)));
  if (base + uint64_t(count) > env.config.logical_frames) base = 0;
  gc_enable(env, false);
  env.apb_write(kRegFrameHigh, kFieldFrameHigh);
  std::printf("cycle %llu: writing %d frames from LFN %llu, keeping every %d-th\n", (unsigned long long)env.now(), count,
              (unsigned long long)base, keep_every);

  // Write one line of every frame, enough to close a block on every die
  for (int i = 0; i < count; ++i) {
    b.room(32);
    env.host.write_random(b.id(), Bench::addr(base + uint64_t(i), i % 64), 2, b.rng(), false);
  }
  b.idle();

  // Rewrite the others whole, so their first copies go stale
  for (int i = 0; i < count; ++i) {
    uint64_t lfn = base + uint64_t(i);
    if (i % keep_every == 0) {
      f.keep.push_back(lfn);
      b.lfns.insert(lfn);
      continue;
    }
    f.stale.push_back(lfn);
    b.room(32);
    env.host.write_random(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame, b.rng(), false);
    if (f.stale.size() % 8 == 0) b.lfns.insert(lfn);
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);

  // Restore background cleaning so that frames the test dirties stay dirty for GC
  env.apb_write(kRegFrameHigh, kFrameHighReset);
  std::printf("cycle %llu: %zu frames kept in the victim blocks, %zu rewritten, FREE_BLOCKS %u\n",
              (unsigned long long)env.now(), f.keep.size(), f.stale.size(), env.apb_read(kRegFreeBlocks));
  return f;
}

// Start GC just above the free blocks left on each die
// Keep collection running on every die: blocks that never held data are erased only as a die
// needs free blocks, so watermarks just above FREE_BLOCKS would stop it once those are erased
void gc_start(Env& env) {
  uint32_t top = uint32_t(env.config.nand.blocks);
  set_gc(env, top, top, 4);
  gc_enable(env, true);
}

// Put GC back to its reset thresholds so the bridge can go quiet, or to a
// quarter and half of the blocks of a die where those are fewer
void gc_settle(Env& env) {
  uint32_t blocks = uint32_t(env.config.nand.blocks);
  set_gc(env, std::min<uint32_t>(8, blocks / 4), std::min<uint32_t>(16, blocks / 2), std::min<uint32_t>(4, blocks / 8));
}

// GC took 1.6 million cycles for its first 16 erases in the GC field at the
// fast timings, so the wait is well above that.
uint64_t gc_wait(const Env& env) { return 40 * env.config.watchdog; }

// A write at the reserve waits until GC has emptied a victim; in the GC field
// that is 128 relocations per die, so the cycle watchdog is raised to this.
constexpr uint64_t kReserveWatchdog = 1500000;

// Wait until GC has erased at least the given number of blocks since the mark. Only
// erases of blocks that held data count, because never-used blocks are erased as the
// pool needs them.
void wait_erases(Env& env, uint64_t mark, uint64_t count, uint64_t limit, const char* what) {
  env.wait_until([&] { return env.nand.reclaim_erases >= mark + count; }, limit, what);
  std::printf("cycle %llu: %llu blocks erased since GC was enabled\n", (unsigned long long)env.now(),
              (unsigned long long)(env.nand.reclaim_erases - mark));
}

void finish(Bench& b, const char* what) {
  Env& env = b.env;
  b.idle();
  gc_settle(env);
  uint64_t host_reads = env.nand.host_reads;
  b.verify(what);
  std::printf("read-back took %llu host reads from NAND\n", (unsigned long long)(env.nand.host_reads - host_reads));
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// Check the states of blocks that failed, and the retire interrupt
void check_failed_blocks(Env& env, bool expect_retired) {
  int shown = 0;
  for (auto [die, block] : env.nand.failed_program_blocks) {
    env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
    env.run(16);
    uint32_t info = env.apb_read(kRegBlockInfo);
    int state = int((info >> 16) & 0xf);
    if (shown++ < 8)
      std::printf("block d%d/b%d failed a program: state %d, valid count %u\n", die, block, state, info & 0xffff);
    env.check(state == kBlockStateRetiring || state == kBlockStateBad,
              strf("block d%d/b%d failed a program but shows state %d", die, block, state));
  }
  for (auto [die, block] : env.nand.failed_erase_blocks) {
    env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
    env.run(16);
    int state = int((env.apb_read(kRegBlockInfo) >> 16) & 0xf);
    env.check(state == kBlockStateBad, strf("block d%d/b%d failed its erase but shows state %d", die, block, state));
  }
  if (expect_retired) {
    uint32_t irq = env.apb_read(kRegIrqStatus);
    std::printf("IRQ_STATUS %08x\n", irq);
    env.check(irq & kIrqBlockRetired, strf("IRQ_STATUS %08x has no block-retired bit after a program failure", irq));
  }
}

// Fewest blocks without data on any die: free, being erased or not yet erased.
// FREE_BLOCKS counts erased blocks only, and blocks not yet erased refill a die's
// pool up to GC_HIGH, so a reserve taken from FREE_BLOCKS is never reached.
uint32_t fewest_empty_blocks(Env& env) {
  uint32_t fewest = ~0u;
  for (int die = 0; die < env.config.nand.dies; ++die) {
    uint32_t empty = 0;
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
      env.run(16);
      int state = int((env.apb_read(kRegBlockInfo) >> 16) & 0xf);
      if (state == kBlockStateFree || state == kBlockStateErasing || state == kBlockStateNotErased) ++empty;
    }
    fewest = std::min(fewest, empty);
  }
  std::printf("cycle %llu: fewest blocks without data on a die: %u\n", (unsigned long long)env.now(), fewest);
  return fewest;
}

// A reserve that the fullest die reaches after two more host blocks. Each die
// holds about one block of valid data in the GC field, and collection needs its
// own open block beside a host one, so a reserve at every block without data
// would leave a die no block for the host at all.
uint32_t reserve_below_empty(Env& env) {
  uint32_t fewest = fewest_empty_blocks(env);
  return fewest > 2 ? fewest - 2 : 1;
}

// Pop the error log and count entries by code
std::map<int, int> drain_error_log(Env& env) {
  std::map<int, int> codes;
  for (int i = 0; i < 32 && (env.apb_read(kRegErrlogStatus) & 0x1f); ++i) {
    uint32_t entry = env.apb_read(kRegErrlogEntry);
    uint32_t info = env.apb_read(kRegErrlogInfo);
    if (i < 6) std::printf("error log: code %u, source %u, information %08x\n", entry & 0xf, (entry >> 4) & 0xf, info);
    ++codes[int(entry & 0xf)];
    env.apb_write(kRegErrlogPop, 0);
  }
  return codes;
}

// Design-review cases ----------------------------------------------------------

// DR-3: GC copies clean resident frames while misses replace their ways
void test_dr3_gc_pin(Env& env) {
  Bench b(env);
  bring_up(env);
  Field f = build_field(b, 40000);

  // Make some kept frames resident and clean, every line valid
  std::vector<uint64_t> resident(f.keep.begin(), f.keep.begin() + 512);
  for (uint64_t lfn : resident) b.read_frame(lfn);
  b.idle();

  // Misses to stale frames replace ways while GC copies the resident ones
  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  for (int round = 0; round < 2; ++round)
    for (size_t i = 0; i < f.stale.size(); i += 2) b.read_line(f.stale[i], int(b.rng().below(64)));
  b.idle();
  uint64_t erases = plusarg_number(env, "erases", uint64_t(env.config.nand.dies));
  wait_erases(env, mark, erases, gc_wait(env), "GC to erase blocks that held data");
  b.displace(f.stale);
  finish(b, "frames GC copied from the cache");
}

// DR-8: the free pool sits at the reserve while the dirty budget is full
void test_dr8_reserve(Env& env) {
  Bench b(env);
  bring_up(env);
  Field f = build_field(b, 49000);

  // Put the reserve just below the empty blocks of the fullest die, so that the dies
  // reach it and then only GC takes blocks, and shrink the budget
  env.apb_write(kRegFrameBudget, 48);
  env.apb_write(kRegFrameHigh, 32);
  uint32_t top = uint32_t(env.config.nand.blocks);
  uint32_t reserve = reserve_below_empty(env);
  set_gc(env, std::min(top, reserve + 1), std::min(top, reserve + 2), reserve);
  gc_enable(env, true);

  // Writes wait for GC to free a block here, which can take longer than the usual watchdog
  env.config.watchdog = kReserveWatchdog;

  // Random 4 KiB writes over the rewritten frames
  uint64_t mark = env.nand.reclaim_erases;
  uint32_t most_dirty = 0;
  uint32_t fewest_free = ~0u;
  bool at_reserve = false;
  int writes = int(plusarg_number(env, "writes", 3000));
  for (int i = 0; i < writes; ++i) {
    b.write_frame(f.stale[b.rng().below(f.stale.size())]);
    if (i % 500 == 499) {
      uint32_t dirty = env.apb_read(kRegDirtyFrames);
      uint32_t free_blocks = env.apb_read(kRegFreeBlocks);
      at_reserve |= (env.apb_read(kRegIrqStatus) & kIrqReserve) != 0;
      most_dirty = std::max(most_dirty, dirty);
      fewest_free = std::min(fewest_free, free_blocks);
      std::printf("cycle %llu: %d writes, DIRTY_FRAMES %u, FREE_BLOCKS %u, erases %llu\n",
                  (unsigned long long)env.now(), i + 1, dirty, free_blocks,
                  (unsigned long long)(env.nand.reclaim_erases - mark));
      env.check(dirty <= 48, strf("DIRTY_FRAMES %u above FRAME_BUDGET 48", dirty));
    }
  }
  b.idle();
  at_reserve |= (env.apb_read(kRegIrqStatus) & kIrqReserve) != 0;
  std::printf("dirty frames peaked at %u of 48, fewest free blocks %u with a reserve of %u per die\n", most_dirty,
              fewest_free, reserve);
  std::printf("cycle %llu: a die was at the reserve: %s; %llu blocks erased since GC was enabled\n",
              (unsigned long long)env.now(), at_reserve ? "yes" : "no",
              (unsigned long long)(env.nand.reclaim_erases - mark));
  env.check(at_reserve, "IRQ_STATUS never showed a die at the reserve");
  env.check(env.nand.reclaim_erases > mark, "no block was reclaimed with the pool at the reserve");
  finish(b, "writes at the reserve with a full dirty budget");
}

// DR-14: a program failure makes GC reprogram frames it took from the cache
void test_dr14_gc_reprogram(Env& env) {
  Bench b(env);
  NandWatch watch(env);
  bring_up(env);
  Field f = build_field(b, 41000);
  std::vector<uint64_t> resident(f.keep.begin(), f.keep.begin() + 512);
  for (uint64_t lfn : resident) b.read_frame(lfn);
  b.idle();
  env.wait_quiet(2000, b.long_wait());

  // Fail every fourth program from here on, one per die
  int failing = 0;
  std::set<int> dies_failed;
  watch.on_program_issue = [&](NandProgram& p, uint64_t) {
    if (dies_failed.count(p.die) || (watch.program_commands % 4) != 0) return;
    dies_failed.insert(p.die);
    env.nand.fail_program(p.die, p.block, p.page);
    ++failing;
  };

  // Misses replace the ways while the copies program and fail
  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  for (int round = 0; round < 2; ++round)
    for (size_t i = 0; i < f.stale.size(); i += 2) b.read_line(f.stale[i], int(b.rng().below(64)));
  b.idle();
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  watch.on_program_issue = nullptr;
  std::printf("programs failed on purpose: %d, failed at the NAND: %llu\n", failing,
              (unsigned long long)env.nand.program_failures);
  env.check(env.nand.program_failures > 0, "no program failed while GC ran");
  b.displace(f.stale);
  finish(b, "frames GC reprogrammed");
  check_failed_blocks(env, true);
}

// DR-15: a merge of a partly dirty frame takes a fresh sequence number
void test_dr15_merge_seq(Env& env) {
  Bench b(env);
  NandWatch watch(env);
  SequenceCheck seq(env, watch);
  bring_up(env);
  Field f = build_field(b, 42000);
  size_t merge_count = std::min<size_t>(f.keep.size(), plusarg_number(env, "merged", 512));
  std::vector<uint64_t> merged(f.keep.begin(), f.keep.begin() + merge_count);

  // Leave drain images of some kept frames, newer than their homes
  for (uint64_t lfn : merged) b.write_line(lfn, 3);
  b.idle();
  env.raise_power_fail();
  TimingSet ts = timing_set(env.config.ci_timing);
  uint64_t bound = (4096 / 128 + 2) * ts.t_program + 5000;
  uint64_t took = env.wait_drain(bound + 100000);
  std::printf("drain took %llu cycles\n", (unsigned long long)took);
  env.run(20);
  seq.mark_reset();
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  gc_enable(env, false);
  b.verify("after the power cycle");

  // Dirty one line of each, then let GC merge them. The frames stay below FRAME_HIGH, so a
  // new copy programmed before the flush is a merge by the collector, not a cleaning.
  for (uint64_t lfn : merged) b.write_line(lfn, 40);
  b.idle();
  uint64_t mark = env.nand.reclaim_erases;
  uint64_t copies_mark = seq.new_copies;
  uint32_t gc_frames_mark = env.apb_read(kRegGcFrames);
  gc_start(env);
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  uint64_t merges = seq.new_copies - copies_mark;
  std::printf("cycle %llu: %llu of %zu partly dirty frames merged by GC before the flush, GC_FRAMES %u\n",
              (unsigned long long)env.now(), (unsigned long long)merges, merged.size(),
              env.apb_read(kRegGcFrames) - gc_frames_mark);
  env.check(merges > 0, "GC merged none of the partly dirty frames");
  b.flush();
  std::printf("programmed copies: %llu with new data, %llu unchanged, %llu new since the reset\n",
              (unsigned long long)seq.new_copies, (unsigned long long)seq.relocations,
              (unsigned long long)seq.after_reset);

  // A reset without a drain must keep the flushed lines
  seq.mark_reset();
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  b.verify("after merges, a flush and a reset");
}

// DR-16: the victims hold fully dirty resident frames at the reserve
void test_dr16_dirty_victim(Env& env) {
  Bench b(env);
  bring_up(env);
  Field f = build_field(b, 43000);

  // Put the reserve just below the empty blocks of the fullest die and fill the dirty
  // budget with whole frames
  env.apb_write(kRegFrameBudget, 64);
  env.apb_write(kRegFrameHigh, 48);
  uint32_t top = uint32_t(env.config.nand.blocks);
  uint32_t reserve = reserve_below_empty(env);
  set_gc(env, std::min(top, reserve + 1), std::min(top, reserve + 2), reserve);
  uint64_t mark = env.nand.reclaim_erases;
  gc_enable(env, true);
  env.config.watchdog = kReserveWatchdog;
  bool at_reserve = false;
  for (int round = 0; round < 3; ++round) {
    for (size_t i = round; i < f.keep.size(); i += 3) b.write_frame(f.keep[i]);
    at_reserve |= (env.apb_read(kRegIrqStatus) & kIrqReserve) != 0;
    uint32_t dirty = env.apb_read(kRegDirtyFrames);
    std::printf("cycle %llu: round %d, DIRTY_FRAMES %u, FREE_BLOCKS %u, erases %llu\n", (unsigned long long)env.now(),
                round, dirty, env.apb_read(kRegFreeBlocks), (unsigned long long)(env.nand.reclaim_erases - mark));
    env.check(dirty <= 64, strf("DIRTY_FRAMES %u above FRAME_BUDGET 64", dirty));
  }
  b.idle();
  env.check(at_reserve, "IRQ_STATUS never showed a die at the reserve");
  env.check(env.nand.reclaim_erases > mark, "no block was reclaimed while its frames were fully dirty");
  finish(b, "fully dirty victims at the reserve");
}

// DR-17: a resident frame whose NAND source is uncorrectable keeps its lines
void test_dr17_resident_uncorr(Env& env) {
  Bench b(env);
  bring_up(env);
  Field f = build_field(b, 44000);

  // Take consecutive kept frames, so that they spread over the sets at nine to a
  // set of sixteen ways and stay resident. Every eighth kept frame would put 72
  // frames in each of four sets, and most of them would be replaced before line
  // 40 is written.
  std::vector<uint64_t> frames(f.keep.begin(), f.keep.begin() + std::min<size_t>(288, f.keep.size()));

  // Read lines 0 to 31, so that the fills leave the frame valid and clean, then
  // break the NAND source and dirty line 40
  for (uint64_t lfn : frames)
    for (int line = 0; line < 32; ++line) b.read_line(lfn, line);
  b.idle();
  int broken = 0;
  std::set<std::pair<int, int>> source_blocks;
  for (uint64_t lfn : frames) {
    uint32_t pfa = 0;
    if (!env.shadow.lookup(uint32_t(lfn), &pfa)) continue;
    env.nand.set_read_fault(pfa, 8);
    source_blocks.insert({Pfa::die(pfa), Pfa::block(pfa)});
    ++broken;
  }
  env.check(broken == int(frames.size()),
            strf("only %d of %zu frames have a home in the shadow mapping", broken, frames.size()));
  for (uint64_t lfn : frames) b.write_line(lfn, 40);
  b.idle();

  // Only lines the cache may never have held can read as poisoned
  for (uint64_t lfn : frames) env.ref.mark_suspect_lines(lfn, (~0ull << 32) & ~(1ull << 40));

  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  int collected = 0;
  for (auto [die, block] : source_blocks)
    if (env.nand.erase_count(die, block) > 1) ++collected;
  std::printf("%d of %zu source blocks were collected; %llu uncorrectable NAND reads\n", collected,
              source_blocks.size(), (unsigned long long)env.nand.uncorrectable_reads);
  env.check(collected > 0, "GC collected none of the blocks with a broken source");
  b.displace(f.stale);
  finish(b, "resident frames with uncorrectable sources");
  std::printf("poisoned read beats: %llu\n", (unsigned long long)env.ref.slverr_reads);
}

// DR-17 with a frame whose clean lines are only partly valid: lines 0 to 23
// are valid and clean in the cache, the rest were never held, and the NAND
// source is lost while the collector relocates the frame
void test_dr17_partial_valid(Env& env) {
  constexpr int kValidLines = 24;
  constexpr int kTargetEvery = 8;
  constexpr int kLostBeats = (kLinesPerFrame - kValidLines) * 2;
  Bench b(env);
  NandWatch watch(env);
  bring_up(env);
  gc_enable(env, false);
  env.apb_write(kRegFrameHigh, kFieldFrameHigh);
  // Size the field to three quarters of the cache, so that no set holds more
  // frames than it has ways and the clean targets are never replaced. A field
  // of four block rows put 32 targets in each of 8 sets, and the reads that were
  // to keep them resident replaced every one of them.
  uint32_t cache_geometry = env.apb_read(kRegCacheGeometry);
  uint64_t cache_frames = (uint64_t(1) << (cache_geometry & 0xff)) * ((cache_geometry >> 8) & 0xff);
  uint64_t count = plusarg_number(env, "field_frames", cache_frames * 3 / 4);
  uint64_t displacers = cache_frames + cache_frames / 4;
  if (count + displacers > env.config.logical_frames)
    throw TestFailure(strf("the field of %llu frames and %llu displacing frames exceed the %llu logical frames",
                           (unsigned long long)count, (unsigned long long)displacers,
                           (unsigned long long)env.config.logical_frames));
  std::printf("cache of %llu frames: field of %llu frames, %llu more frames to displace the targets\n",
              (unsigned long long)cache_frames, (unsigned long long)count, (unsigned long long)displacers);

  // Host reads that reach the NAND fill a target whole, so it no longer qualifies
  std::set<uint64_t> filled;
  watch.on_read_done = [&](const NandRead& r, uint64_t) {
    if (r.host)
      for (uint32_t lfn : r.lfns) filled.insert(lfn);
  };

  // Write lines 0 to 23 of every eighth frame and one line of each other frame
  std::vector<uint64_t> targets, others;
  std::printf("cycle %llu: writing %llu frames, lines 0 to %d of every %d-th\n", (unsigned long long)env.now(),
              (unsigned long long)count, kValidLines - 1, kTargetEvery);
  for (uint64_t lfn = 0; lfn < count; ++lfn) {
    b.room(32);
    if (lfn % kTargetEvery == 0) {
      targets.push_back(lfn);
      env.host.write_random(b.id(), Bench::addr(lfn, 0), kValidLines * 2, b.rng(), false);
    } else {
      others.push_back(lfn);
      env.host.write_random(b.id(), Bench::addr(lfn, int(lfn % kLinesPerFrame)), 2, b.rng(), false);
    }
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);

  // Rewrite the others whole, so that the targets' blocks go stale, and read a
  // valid line of every target now and then to keep it resident
  for (size_t k = 0; k < others.size(); ++k) {
    b.write_frame(others[k]);
    if (k % 128 == 127)
      for (uint64_t lfn : targets) b.read_line(lfn, int(b.rng().below(kValidLines)));
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);
  env.wait_quiet(2000, b.long_wait());

  // Keep the targets whose line 0 still hits, and break their sources for good
  std::vector<uint64_t> resident;
  std::map<uint64_t, std::pair<int, int>> source_of;
  for (uint64_t lfn : targets) {
    if (filled.count(lfn)) continue;
    uint64_t reads = env.nand.host_reads;
    auto t = env.host.read(b.id(), Bench::addr(lfn, 0), 2);
    env.wait_until([&] { return t->done != 0; }, b.long_wait(), "a read of a target's valid line");
    uint32_t pfa = 0;
    if (env.nand.host_reads != reads || filled.count(lfn) || !env.shadow.lookup(uint32_t(lfn), &pfa)) continue;
    resident.push_back(lfn);
    source_of[lfn] = {Pfa::die(pfa), Pfa::block(pfa)};
    env.nand.set_read_fault(pfa, 8);
    env.ref.mark_suspect_lines(lfn, ~0ull << kValidLines);
  }
  watch.on_read_done = nullptr;
  std::printf("cycle %llu: %zu of %zu targets resident with %d valid clean lines; their sources are now lost\n",
              (unsigned long long)env.now(), resident.size(), targets.size(), kValidLines);
  env.check(resident.size() >= targets.size() / 4, "too few targets stayed resident");
  env.throw_if_failed();

  // Collect until every source block of a resident target has been erased
  std::set<std::pair<int, int>> sources;
  for (const auto& [lfn, where] : source_of) sources.insert(where);
  gc_start(env);
  env.wait_until(
      [&] {
        for (auto [die, block] : sources)
          if (env.nand.erase_count(die, block) < 2) return false;
        return true;
      },
      gc_wait(env), "GC to erase every source block of a target");
  gc_settle(env);
  std::printf("cycle %llu: %zu source blocks collected, %llu uncorrectable NAND reads\n",
              (unsigned long long)env.now(), sources.size(), (unsigned long long)env.nand.uncorrectable_reads);
  env.check(env.nand.uncorrectable_reads > 0, "GC never read a lost source");

  // Valid lines keep their data and every other beat is poisoned, first from
  // the cache and then from the relocated copy
  for (int pass = 0; pass < 2; ++pass) {
    // Write one line of frames beyond the field, more than the cache holds.
    // They are dirty when they arrive, so the clean targets are replaced first.
    if (pass == 1) {
      std::printf("cycle %llu: displacing the cache with one line of %llu new frames\n", (unsigned long long)env.now(),
                  (unsigned long long)displacers);
      for (uint64_t i = 0; i < displacers; ++i) b.write_line(count + i, int(i % kLinesPerFrame));
      b.idle();
    }
    int wrong = 0;
    for (uint64_t lfn : resident) {
      auto t = b.read_frame(lfn);
      b.idle();
      if (t->slverr_beats != kLostBeats && ++wrong <= 4)
        std::printf("LFN %llu: %d beats SLVERR, expected the %d beats of lines %d to 63\n", (unsigned long long)lfn,
                    t->slverr_beats, kLostBeats, kValidLines);
    }
    std::printf("cycle %llu: %s: %d of %zu targets with a wrong count of poisoned beats\n",
                (unsigned long long)env.now(), pass ? "after displacement" : "while resident", wrong,
                resident.size());
    env.check(wrong == 0, strf("%d targets did not return SLVERR on exactly the %d beats that no valid line covers (%s)",
                               wrong, kLostBeats, pass ? "after displacement" : "while resident"));
  }
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// Corner cases of the requirements ---------------------------------------------

// A host write lands on a frame that GC is relocating
void test_gc_write_race(Env& env) {
  Bench b(env);
  NandWatch watch(env);
  bring_up(env);
  Field f = build_field(b, 45000);

  // Map the kept frames' homes back to their LFNs
  std::unordered_map<uint32_t, uint64_t> home_of;
  for (uint64_t lfn : f.keep) {
    uint32_t pfa = 0;
    if (env.shadow.lookup(uint32_t(lfn), &pfa)) home_of[pfa] = lfn;
  }
  std::printf("%zu kept frames have a known home\n", home_of.size());

  // Write and read a frame as soon as a background read of its home starts
  uint64_t raced = 0;
  std::deque<uint64_t> targets;
  watch.on_read_issue = [&](const NandRead& r, uint64_t) {
    if (r.host) return;
    for (int frame = 0; frame < kFramesPerPair; ++frame) {
      if (!((r.mask >> frame) & 1)) continue;
      auto it = home_of.find(Pfa::make(r.die, r.block, r.page, frame >> 2, frame & 3));
      if (it == home_of.end()) continue;
      targets.push_back(it->second);
      home_of.erase(it);
    }
  };
  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  uint64_t start = env.now();
  while (env.nand.reclaim_erases < mark + uint64_t(env.config.nand.dies) || !targets.empty()) {
    if (env.now() - start > gc_wait(env)) throw TestFailure("GC did not erase a block on every die in time");
    if (targets.empty()) {
      env.step();
      continue;
    }
    uint64_t lfn = targets.front();
    targets.pop_front();
    ++raced;
    env.host.write_random(b.id(), Bench::addr(lfn, int(b.rng().below(64))), 2, b.rng(), b.rng().chance(0.3));
    env.host.read(b.id(), Bench::addr(lfn, int(b.rng().below(64))), 2);
  }
  watch.on_read_issue = nullptr;
  b.idle();
  std::printf("%llu host writes issued as GC started reading their frames\n", (unsigned long long)raced);
  env.check(raced > 0, "GC never read a kept frame from NAND");
  b.displace(f.stale);
  finish(b, "frames written while GC relocated them");
}

// A block is retired in the middle of GC
void test_gc_retire(Env& env) {
  Bench b(env);
  NandWatch watch(env);
  bring_up(env);
  Field f = build_field(b, 46000);
  env.wait_quiet(2000, b.long_wait());

  // Fail one program and one erase on every second die while GC runs
  std::set<int> program_dies, erase_dies;
  watch.on_program_issue = [&](NandProgram& p, uint64_t) {
    if (p.die % 2 || program_dies.count(p.die) || p.page < 2) return;
    program_dies.insert(p.die);
    env.nand.fail_program(p.die, p.block, p.page);
  };
  watch.on_erase_issue = [&](int die, int block, uint64_t) {
    if (die % 2 == 0 || erase_dies.count(die) || env.nand.erase_count(die, block) == 0) return;
    erase_dies.insert(die);
    env.nand.fail_erase(die, block);
  };
  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  for (int i = 0; i < 1500; ++i) b.write_line(f.keep[b.rng().below(f.keep.size())], int(b.rng().below(64)));
  b.idle();
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  watch.on_program_issue = nullptr;
  watch.on_erase_issue = nullptr;
  std::printf("program failures %llu, erase failures %llu\n", (unsigned long long)env.nand.program_failures,
              (unsigned long long)env.nand.erase_failures);
  env.check(env.nand.program_failures > 0 && env.nand.erase_failures > 0, "no failure was injected while GC ran");
  b.displace(f.stale);
  finish(b, "blocks retired during GC");
  check_failed_blocks(env, true);
}

// GC reads a source that is uncorrectable, or correct only after retries
void test_gc_uncorr(Env& env) {
  Bench b(env);
  bring_up(env);
  Field f = build_field(b, 47000);

  // Break the homes of some kept frames, half of them for good
  std::vector<uint64_t> lost, retried;
  for (size_t i = 0; i < f.keep.size() && i < 192; i += 3) {
    uint32_t pfa = 0;
    if (!env.shadow.lookup(uint32_t(f.keep[i]), &pfa)) continue;
    bool never = (i / 3) % 2 == 0;
    env.nand.set_read_fault(pfa, never ? 8 : 2);
    (never ? lost : retried).push_back(f.keep[i]);
  }
  for (uint64_t lfn : lost) env.ref.mark_suspect_frame(lfn);
  std::printf("%zu sources uncorrectable at every level, %zu correct from retry level 2\n", lost.size(),
              retried.size());
  env.check(!lost.empty() && !retried.empty(), "no kept frame has a home in the shadow mapping");
  while (env.apb_read(kRegErrlogStatus) & 0x1f) env.apb_write(kRegErrlogPop, 0);

  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  std::printf("uncorrectable NAND reads: %llu\n", (unsigned long long)env.nand.uncorrectable_reads);
  env.check(env.nand.uncorrectable_reads > 0, "GC never read a broken source");
  uint32_t irq = env.apb_read(kRegIrqStatus);
  env.check(irq & kIrqUncorrectable, strf("IRQ_STATUS %08x has no uncorrectable bit after a lost GC source", irq));
  auto codes = drain_error_log(env);
  env.check(codes[kErrCodeUncorrectable] > 0 || codes[kErrCodeRetried] > 0,
            "no error-log entry for an uncorrectable or retried GC read");

  // Lost frames read as poisoned, retried ones read back whole
  finish(b, "frames relocated from broken sources");
  std::printf("poisoned read beats: %llu\n", (unsigned long long)env.ref.slverr_reads);
  env.check(env.ref.slverr_reads > 0, "no beat of a lost source read as poisoned");
}

// A program of the GC destination fails
void test_gc_program_fail(Env& env) {
  Bench b(env);
  NandWatch watch(env);
  bring_up(env);
  Field f = build_field(b, 48000);
  env.wait_quiet(2000, b.long_wait());

  // With the host quiet every program is GC's; fail two per die
  std::map<int, int> failed_on;
  watch.on_program_issue = [&](NandProgram& p, uint64_t) {
    if (failed_on[p.die] >= 2 || watch.program_commands % 3) return;
    ++failed_on[p.die];
    env.nand.fail_program(p.die, p.block, p.page);
  };
  uint64_t mark = env.nand.reclaim_erases;
  gc_start(env);
  wait_erases(env, mark, uint64_t(env.config.nand.dies), gc_wait(env), "GC to erase a block on every die");
  watch.on_program_issue = nullptr;
  std::printf("GC programs %llu, failed %llu\n", (unsigned long long)watch.program_commands,
              (unsigned long long)env.nand.program_failures);
  env.check(env.nand.program_failures > 0, "no GC program failed");
  finish(b, "frames reprogrammed after GC program failures");
  check_failed_blocks(env, true);
}

// Acceptance runs ----------------------------------------------------------------

// Read misses under random 4 KiB writes that keep GC busy, CI timings
void test_miss_gc(Env& env) {
  bool full = plusarg_flag(env, "full");
  uint64_t wanted = plusarg_number(env, "misses", full ? 20000 : 2000);
  Bench b(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
  bring_up(env);
  std::printf("miss bound under GC: %llu misses wanted (%s run)\n", (unsigned long long)wanted,
              full ? "full" : "short");

  // Map a cold set with one line each, then push it out of the cache
  std::vector<uint64_t> cold;
  uint64_t cold_count = std::max<uint64_t>(4096, wanted / 2);
  for (uint64_t i = 0; i < cold_count; ++i) cold.push_back(2000 + i * 7);
  env.apb_write(kRegFrameBudget, 512);
  env.apb_write(kRegFrameHigh, 128);
  for (uint64_t lfn : cold) b.write_line(lfn, int(lfn % 64));
  b.idle();
  wait_cleaned(env, 128);

  // Keep GC busy from the start with rewrites of a hot span
  set_gc(env, 29, 30, 4);
  uint64_t hot_base = 80000;
  uint64_t hot_span = 3000;
  for (uint64_t i = 0; i < 1200; ++i) b.write_frame(hot_base + b.rng().below(hot_span));
  b.idle();

  // Measure: two cold reads for every 4 KiB write
  MissBoundCheck check(env);
  uint64_t erase_mark = env.nand.reclaim_erases;
  uint64_t last_report = 0;
  uint64_t read_mark = env.nand.host_reads;

  // Host-class NAND reads stand for the misses until the check runs at the end
  while (env.nand.host_reads - read_mark < wanted) {
    b.room(48);
    for (int k = 0; k < 2; ++k)
      env.host.read(b.id(), Bench::addr(cold[b.rng().below(cold.size())], int(b.rng().below(64))), 2);
    uint64_t lfn = hot_base + b.rng().below(hot_span);
    b.lfns.insert(lfn);
    env.host.write_random(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame, b.rng(), false);
    uint64_t misses = env.nand.host_reads - read_mark;
    if (misses >= last_report + 500) {
      last_report = misses;
      std::printf("cycle %llu: %llu host-class NAND reads, %llu blocks erased\n", (unsigned long long)env.now(),
                  (unsigned long long)misses, (unsigned long long)(env.nand.reclaim_erases - erase_mark));
    }
  }
  b.idle();
  check.finish();
  check.print("miss bound under GC");
  std::printf("blocks erased during the measurement: %llu\n", (unsigned long long)(env.nand.reclaim_erases - erase_mark));
  env.check(env.nand.reclaim_erases > erase_mark, "GC erased no block during the measurement");
  env.check(check.over == 0, strf("%llu reads over the bound, worst %llu cycles against %llu",
                                  (unsigned long long)check.over, (unsigned long long)check.worst,
                                  (unsigned long long)check.worst_bound));
}

// Write amplification at 90 % logical fill
void test_write_amp(Env& env) {
  bool full = plusarg_flag(env, "full");
  Bench b(env, {0, 1, 2, 3, 4, 5, 6, 7});
  NandWatch watch(env);
  bring_up(env);
  uint64_t logical = env.config.logical_frames;
  uint64_t span = full ? logical * 9 / 10 : plusarg_number(env, "span", 4000);
  uint64_t rewrites = full ? span : plusarg_number(env, "rewrites", 4000);
  std::printf("write amplification: %llu frames filled of %llu (%.1f %% of the logical capacity), then %llu random "
              "4 KiB rewrites (%s run)\n",
              (unsigned long long)span, (unsigned long long)logical, 100.0 * double(span) / double(logical),
              (unsigned long long)rewrites, full ? "full" : "short");

  // Fill sequentially, then rewrite at random with GC at its reset settings,
  // scaled down where a die has too few blocks to reach GC_HIGH
  gc_settle(env);
  if (!full && (plusarg_flag(env, "gc_low") || plusarg_flag(env, "gc_high"))) {
    uint32_t blocks = uint32_t(env.config.nand.blocks);
    set_gc(env, uint32_t(plusarg_number(env, "gc_low", std::min<uint32_t>(8, blocks / 4))),
           uint32_t(plusarg_number(env, "gc_high", std::min<uint32_t>(16, blocks / 2))),
           std::min<uint32_t>(4, blocks / 8));
  }
  env.apb_write(kRegFrameHigh, kFieldFrameHigh);
  for (uint64_t lfn = 0; lfn < span; ++lfn) {
    b.room(32);
    env.host.write_random(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame, b.rng(), false);
    if (lfn % 10000 == 9999)
      std::printf("cycle %llu: %llu frames filled\n", (unsigned long long)env.now(), (unsigned long long)(lfn + 1));
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);
  env.wait_quiet(5000, b.long_wait());
  uint64_t nand_mark = watch.data_frames_programmed;
  uint32_t gc_mark = env.apb_read(kRegGcFrames);
  uint32_t host_mark = env.apb_read(kRegHostFrames);
  std::set<uint64_t> checked;
  for (uint64_t i = 0; i < rewrites; ++i) {
    b.room(32);
    uint64_t lfn = b.rng().below(span);
    env.host.write_random(b.id(), Bench::addr(lfn, 0), kBeatsPerFrame, b.rng(), false);
    if (checked.size() < 2000) checked.insert(lfn);
    if (i % 10000 == 9999)
      std::printf("cycle %llu: %llu rewrites, %llu data frames programmed\n", (unsigned long long)env.now(),
                  (unsigned long long)(i + 1), (unsigned long long)(watch.data_frames_programmed - nand_mark));
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);
  env.wait_quiet(5000, b.long_wait());

  // Compare the port count with the counters
  uint64_t programmed = watch.data_frames_programmed - nand_mark;
  bool gc_error = false, host_error = false;
  uint32_t gc_frames = env.apb_read(kRegGcFrames, &gc_error) - gc_mark;
  uint32_t host_frames = env.apb_read(kRegHostFrames, &host_error) - host_mark;
  double port_wa = double(programmed) / double(rewrites);
  std::printf("write amplification at the NAND ports: %llu data frames programmed for %llu frames written, %.3f\n",
              (unsigned long long)programmed, (unsigned long long)rewrites, port_wa);
  std::printf("GC_FRAMES %u, HOST_FRAMES %u (PSLVERR %d %d)\n", gc_frames, host_frames, gc_error, host_error);
  env.check(!gc_error && !host_error, "GC_FRAMES or HOST_FRAMES answer PSLVERR");
  env.check(gc_frames > 0, "GC moved no frame during the rewrites, so the counters were compared without collection");
  if (host_frames)
    std::printf("write amplification from the counters: %.3f\n", double(gc_frames + host_frames) / double(host_frames));
  env.check(uint64_t(gc_frames) + host_frames == programmed,
            strf("GC_FRAMES + HOST_FRAMES = %llu, data frames programmed at the ports %llu",
                 (unsigned long long)(uint64_t(gc_frames) + host_frames), (unsigned long long)programmed));

  // Read back a sample and check the mapping
  for (uint64_t lfn : checked) b.read_frame(lfn);
  b.idle();
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// Free blocks of every die from the block states in BLOCK_INFO
std::vector<int> free_per_die(Env& env) {
  std::vector<int> free(size_t(env.config.nand.dies), 0);
  for (int die = 0; die < env.config.nand.dies; ++die)
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
      env.run(16);
      if (int((env.apb_read(kRegBlockInfo) >> 16) & 0xf) == kBlockStateFree) ++free[size_t(die)];
    }
  return free;
}

// Steady state at 90 % logical fill with 12 % spare area: random 4 KiB
// writes after a warm-up, with the RESERVE interrupt watched on the pin
void test_gc_steady(Env& env) {
  Bench b(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
  NandWatch watch(env);
  bring_up(env);
  const NandConfig& nand = env.config.nand;
  uint64_t logical = env.config.logical_frames;
  uint64_t physical = uint64_t(nand.dies) * uint64_t(nand.blocks) * uint64_t(nand.pages) * kFramesPerPair;
  uint64_t fill = logical * 9 / 10;
  uint64_t warmup = plusarg_number(env, "warmup", physical / 4);
  uint64_t writes = plusarg_number(env, "writes", 3000);
  uint64_t sample_every = plusarg_number(env, "sample_every", 500);
  uint64_t min_cycles = plusarg_number(env, "gc_cycles", 2);
  uint32_t reserve = uint32_t(plusarg_number(env, "gc_reserve", 1));
  uint32_t low = uint32_t(plusarg_number(env, "gc_low", 3));
  uint32_t high = uint32_t(plusarg_number(env, "gc_high", 5));
  std::printf("steady state: %llu logical of %llu physical frames (%.1f %% spare), %llu frames filled (%.1f %%), "
              "%llu warm-up and %llu measured 4 KiB writes\n",
              (unsigned long long)logical, (unsigned long long)physical,
              100.0 - 100.0 * double(logical) / double(physical), (unsigned long long)fill,
              100.0 * double(fill) / double(logical), (unsigned long long)warmup, (unsigned long long)writes);
  env.config.watchdog = kReserveWatchdog;
  env.apb_write(kRegFrameHigh, kFieldFrameHigh);
  set_gc(env, low, high, reserve);
  gc_enable(env, true);

  // Map the filled range with one line a frame
  for (uint64_t lfn = 0; lfn < fill; ++lfn) {
    b.room(32);
    env.host.write_random(b.id(), Bench::addr(lfn, int(lfn % kLinesPerFrame)), 2, b.rng(), false);
    if (lfn % 1000 == 999)
      std::printf("cycle %llu: %llu frames filled, FREE_BLOCKS %u\n", (unsigned long long)env.now(),
                  (unsigned long long)(lfn + 1), env.apb_read(kRegFreeBlocks));
  }
  b.idle();
  wait_cleaned(env, kFieldFrameHigh);
  std::printf("cycle %llu: fill done, FREE_BLOCKS %u\n", (unsigned long long)env.now(), env.apb_read(kRegFreeBlocks));

  // Warm up until collection runs on every die
  auto random_write = [&] {
    b.room(32);
    env.host.write_random(b.id(), Bench::addr(b.rng().below(fill), 0), kBeatsPerFrame, b.rng(), false);
  };
  for (uint64_t i = 0; i < warmup; ++i) random_write();
  b.idle();
  std::printf("cycle %llu: warm-up done, FREE_BLOCKS %u, GC_BLOCKS %u\n", (unsigned long long)env.now(),
              env.apb_read(kRegFreeBlocks), env.apb_read(kRegGcBlocks));

  // Watch the RESERVE level on irq, the only enabled source
  auto reserve_cycles = std::make_shared<uint64_t>(0);
  auto first_reserve = std::make_shared<uint64_t>(0);
  auto watching = std::make_shared<bool>(true);
  env.apb_write(kRegIrqEnable, kIrqReserve);
  env.monitors.push_back([&env, reserve_cycles, first_reserve, watching](uint64_t now) {
    if (!*watching || !env.pins.misc.irq) return;
    if (!*reserve_cycles) *first_reserve = now;
    ++*reserve_cycles;
  });

  // Count the erases of blocks that held data, die by die
  std::vector<uint64_t> collected(size_t(nand.dies), 0);
  watch.on_erase_issue = [&](int die, int block, uint64_t) {
    if (env.nand.page_programmed(die, block, 0)) ++collected[size_t(die)];
  };

  // Measure
  uint64_t start = env.now();
  uint64_t writes_mark = env.host.writes_done;
  uint32_t gc_mark = env.apb_read(kRegGcFrames);
  uint32_t host_mark = env.apb_read(kRegHostFrames);
  std::vector<int> lowest = free_per_die(env);
  for (uint64_t i = 0; i < writes; ++i) {
    random_write();
    if (i % sample_every != sample_every - 1) continue;
    std::vector<int> now_free = free_per_die(env);
    std::string line;
    for (size_t d = 0; d < now_free.size(); ++d) {
      lowest[d] = std::min(lowest[d], now_free[d]);
      line += strf(" %d", now_free[d]);
    }
    std::printf("cycle %llu: %llu writes, FREE_BLOCKS %u, free blocks per die%s, %llu cycles at the reserve\n",
                (unsigned long long)env.now(), (unsigned long long)(i + 1), env.apb_read(kRegFreeBlocks),
                line.c_str(), (unsigned long long)*reserve_cycles);
  }
  b.idle();
  uint64_t cycles = env.now() - start;
  uint64_t written = env.host.writes_done - writes_mark;
  uint32_t gc_frames = env.apb_read(kRegGcFrames) - gc_mark;
  uint32_t host_frames = env.apb_read(kRegHostFrames) - host_mark;
  *watching = false;
  watch.on_erase_issue = nullptr;
  env.apb_write(kRegIrqEnable, 0);

  // Report
  double bytes_per_cycle = double(written) * 4096.0 / double(cycles);
  std::printf("host write throughput: %llu frames in %llu cycles, %.2f bytes per cycle (%.2f GB/s at 400 MHz)\n",
              (unsigned long long)written, (unsigned long long)cycles, bytes_per_cycle, bytes_per_cycle * 0.4);
  std::printf("GC_FRAMES %u, HOST_FRAMES %u over the measurement\n", gc_frames, host_frames);
  if (host_frames)
    std::printf("write amplification: %.3f\n", double(gc_frames + host_frames) / double(host_frames));
  std::string line;
  uint64_t fewest_collected = ~0ull;
  for (size_t d = 0; d < lowest.size(); ++d) {
    line += strf(" d%zu %d (%llu collected)", d, lowest[d], (unsigned long long)collected[d]);
    fewest_collected = std::min(fewest_collected, collected[d]);
  }
  std::printf("lowest free blocks per die, GC_RESERVE %u:%s\n", reserve, line.c_str());
  std::printf("cycles with a die at the reserve: %llu%s\n", (unsigned long long)*reserve_cycles,
              *reserve_cycles ? strf(", first at cycle %llu", (unsigned long long)*first_reserve).c_str() : "");
  env.check(host_frames > 0, "HOST_FRAMES did not move during the measurement");
  env.check(fewest_collected >= min_cycles,
            strf("a die collected only %llu blocks during the measurement, %llu wanted for a steady state",
                 (unsigned long long)fewest_collected, (unsigned long long)min_cycles));
  env.check(*reserve_cycles == 0,
            strf("a die was at or below GC_RESERVE for %llu cycles after the warm-up (IRQ_STATUS bit 5)",
                 (unsigned long long)*reserve_cycles));

  // Read back a sample and check the mapping
  gc_settle(env);
  uint64_t samples = plusarg_number(env, "read_back", 500);
  for (uint64_t i = 0; i < samples; ++i) b.read_frame(b.rng().below(fill));
  b.idle();
  env.wait_quiet(5000, b.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
}

// Registration -------------------------------------------------------------------

TestRegistrar dr3({"dr3_gc_pin", "Where requests meet; DRAM layout", false, test_dr3_gc_pin});
TestRegistrar dr8({"dr8_reserve", "Registers; Dirty budgets", false, test_dr8_reserve});
TestRegistrar dr14({"dr14_gc_reprogram", "Faults; Where requests meet", false, test_dr14_gc_reprogram});
TestRegistrar dr15({"dr15_merge_seq", "Spare beats; Power failure; Reset", false, test_dr15_merge_seq});
TestRegistrar dr16({"dr16_dirty_victim", "Registers; Dirty budgets", false, test_dr16_dirty_victim});
TestRegistrar dr17({"dr17_resident_uncorr", "Faults; Responses", false, test_dr17_resident_uncorr});
TestRegistrar dr17_partial({"dr17_partial_valid", "Faults; Responses", false, test_dr17_partial_valid});
TestRegistrar race({"gc_write_race", "Where requests meet", false, test_gc_write_race});
TestRegistrar retire({"gc_retire", "Faults; Registers", false, test_gc_retire});
TestRegistrar uncorr({"gc_uncorr", "Faults; Responses; Error log and interrupt", false, test_gc_uncorr});
TestRegistrar program_fail({"gc_program_fail", "Faults", false, test_gc_program_fail});
TestRegistrar miss_gc({"miss_gc", "Latency and bandwidth", true, test_miss_gc});
TestRegistrar steady({"gc_steady", "Garbage collection; Counters; Interrupts", false, test_gc_steady});
TestRegistrar write_amp({"write_amp", "Registers; DRAM layout", false, test_write_amp});

}  // namespace
}  // namespace iol
