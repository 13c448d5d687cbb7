// Top-level tests of the register port and the error log

#include <algorithm>

#include "tests.h"

namespace iol {
namespace {

constexpr uint32_t kRegBaseSeq = 0x078;
constexpr uint32_t kIdValue = 0x494f4c31u;
constexpr uint32_t kVersionValue = 0x00010000u;

// Interrupt bits
constexpr uint32_t kIrqOverflow = 1u << 1;
constexpr uint32_t kIrqBlockRetired = 1u << 3;
constexpr uint32_t kIrqUncorrectable = 1u << 6;
constexpr uint32_t kIrqEvents = 0xdeu;

// Error log fields
constexpr uint32_t kLogCountMask = 0x1f;
constexpr uint32_t kLogOverflow = 1u << 8;
constexpr int kLogDepth = 16;
constexpr int kSourceScheduler = 3;
constexpr int kSourcePower = 8;
constexpr int kCodeUncorrectable = 1;
constexpr int kCodeProgramFail = 3;
constexpr uint8_t kPageBlockTable = 0x05;

// Every retry level of the NAND model fails below this one
constexpr int kNeverCorrect = 8;

// Failed checks, printed as they happen and reported once at the end
class Checks {
 public:
  explicit Checks(Env& e) : env(e) {}

  void expect(bool ok, const std::string& what) {
    if (ok) return;
    std::printf("check failed at cycle %llu: %s\n", (unsigned long long)env.now(), what.c_str());
    errors.push_back(what);
  }
  void finish() {
    env.check(errors.empty(),
              strf("%zu checks failed, first: %s", errors.size(), errors.empty() ? "" : errors[0].c_str()));
  }

  Env& env;
  std::vector<std::string> errors;
};

// Host traffic over the lines a test writes
class Load {
 public:
  explicit Load(Env& e) : env(e) {}

  Env& env;
  std::map<uint64_t, uint64_t> written;
  std::vector<uint32_t> ids = {0, 1, 4, 7, 33, 130};

  static uint64_t addr(uint64_t lfn, int line) { return (lfn << 12) | (uint64_t(line) << 6); }
  uint32_t id() { return ids[env.rng.below(ids.size())]; }

  void room(size_t limit = 16) {
    env.wait_until([&] { return env.host.pending() < limit; }, 50 * env.config.watchdog, "room in the host queue");
  }
  void idle() { env.wait_host_idle(50 * env.config.watchdog); }

  void write_line(uint64_t lfn, int line) {
    room();
    written[lfn] |= 1ull << line;
    env.host.write_random(id(), addr(lfn, line), 2, env.rng, false);
  }
  void write_frame(uint64_t lfn) {
    room();
    written[lfn] = ~0ull;
    env.host.write_random(id(), addr(lfn, 0), kBeatsPerFrame, env.rng, false);
  }
  std::shared_ptr<HostTxn> read_line(uint64_t lfn, int line) {
    room();
    return env.host.read(id(), addr(lfn, line), 2);
  }

  // Read back every written line, each run of lines in one burst
  void verify(const char* what) {
    std::printf("cycle %llu: reading back the written lines of %zu frames (%s)\n", (unsigned long long)env.now(),
                written.size(), what);
    uint64_t checked = read_back_written_lines(env, *this, written);
    std::printf("cycle %llu: %llu beats checked\n", (unsigned long long)env.now(), (unsigned long long)checked);
  }
};

void bring_up(Env& env) {
  bool geometry = plusarg_flag(env, "dies");
  if (geometry && env.now() == 0) use_geometry(env);
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  if (geometry) check_geometry(env);
}

uint32_t geometry_value(const Env& env) {
  auto log2 = [](int value) {
    uint32_t bits = 0;
    while ((1 << bits) < value) ++bits;
    return bits;
  };
  const NandConfig& nand = env.config.nand;
  return uint32_t(nand.dies) | (uint32_t(nand.channels) << 8) | (log2(nand.blocks) << 16) | (log2(nand.pages) << 24);
}

// One error log entry
struct LogEntry {
  int code;
  int source;
  uint32_t info;
};

LogEntry pop_entry(Env& env) {
  LogEntry entry;
  uint32_t word = env.apb_read(kRegErrlogEntry);
  entry.code = int(word & 0xf);
  entry.source = int((word >> 4) & 0xf);
  entry.info = env.apb_read(kRegErrlogInfo);
  env.apb_write(kRegErrlogPop, 0);
  return entry;
}

std::vector<LogEntry> pop_all(Env& env) {
  std::vector<LogEntry> entries;
  while ((env.apb_read(kRegErrlogStatus) & kLogCountMask) && entries.size() < 64) entries.push_back(pop_entry(env));
  return entries;
}

// Page pair of a PFA, plane and slot zero
uint32_t page_pair(uint32_t pfa) { return pfa & ~7u; }

// Reset, and start one APB transfer offset cycles after rst_n rises
Env::ApbResult reset_with_access(Env& env, bool write, uint32_t addr, uint32_t value, int offset) {
  // Let erases end first where nothing is in flight, so that the reset cuts no NAND operation
  if (env.port_open && env.host.idle()) env.wait_quiet(2000, 50 * env.config.watchdog);
  Env::ApbResult result;
  env.reset([&] {
    if (offset) env.run(uint64_t(offset));
    result = env.apb_access(write, addr, value);
  });
  return result;
}

// First access after reset -----------------------------------------------------

struct FirstAccess {
  const char* name;
  bool write;
  uint32_t addr;
  uint32_t value;
  int offset;
};

// Wait states of a setup phase offset cycles after rst_n rises. The bridge
// leaves reset two edges after rst_n rises, and an access set up before that
// completes in the cycle after its first access cycle out of reset.
bool waits_allowed(int offset, uint64_t waits) {
  if (offset == 0) return waits == 2;
  if (offset == 1) return waits == 1;
  return waits == 0;
}

void check_first_access(Env& env, Checks& checks, const FirstAccess& access, const Env::ApbResult& first,
                        const char* when) {
  std::printf("cycle %llu: %s %s of %s set up %d cycles after rst_n rose: %llu wait states, data %08x, PSLVERR %d\n",
              (unsigned long long)env.now(), when, access.write ? "write" : "read", access.name, access.offset,
              (unsigned long long)first.waits, first.data, first.error);
  checks.expect(!first.error, strf("%s %s of %s answered PSLVERR", when, access.write ? "write" : "read", access.name));
  checks.expect(waits_allowed(access.offset, first.waits),
                strf("%s access to %s set up %d cycles after rst_n rose took %llu wait states", when, access.name,
                     access.offset, (unsigned long long)first.waits));

  // Once the block has seen a setup phase it answers at once, also during recovery
  Env::ApbResult next = env.apb_access(false, kRegId);
  checks.expect(next.waits == 0 && next.data == kIdValue && !next.error,
                strf("ID read right after the %s access: %08x, %llu wait states, PSLVERR %d", when, next.data,
                     (unsigned long long)next.waits, next.error));
}

void test_regs_first_access(Env& env) {
  Checks checks(env);
  Load load(env);
  bool geometry = plusarg_flag(env, "dies");
  if (geometry) use_geometry(env);
  uint32_t shape = geometry_value(env);

  const FirstAccess reads[] = {
      {"ID", false, kRegId, kIdValue, 0},           {"ID", false, kRegId, kIdValue, 1},
      {"ID", false, kRegId, kIdValue, 2},           {"CTRL", false, kRegCtrl, 1, 0},
      {"VERSION", false, kRegVersion, kVersionValue, 0}, {"GEOMETRY", false, kRegGeometry, shape, 0},
  };
  for (const auto& access : reads) {
    std::printf("cycle %llu: reset, then a read of %s set up %d cycles after rst_n rises\n",
                (unsigned long long)env.now(), access.name, access.offset);
    Env::ApbResult first = reset_with_access(env, false, access.addr, 0, access.offset);
    check_first_access(env, checks, access, first, "first");
    checks.expect(first.data == access.value, strf("first read of %s returned %08x, expected %08x", access.name,
                                                   first.data, access.value));
    env.wait_port_open();
    env.apply_timing_registers();
    if (geometry && &access == &reads[0]) check_geometry(env);
  }

  // Writes set up in the first cycle take effect
  const FirstAccess writes[] = {
      {"IRQ_ENABLE", true, kRegIrqEnable, 0x5a, 0},
      {"CTRL", true, kRegCtrl, 0x5, 0},
      {"ERRLOG_POP", true, kRegErrlogPop, 0, 0},
      {"IRQ_STATUS", true, kRegIrqStatus, 0xff, 0},
  };
  for (const auto& access : writes) {
    std::printf("cycle %llu: reset, then a write of %s set up in the first cycle after rst_n rises\n",
                (unsigned long long)env.now(), access.name);
    Env::ApbResult first = reset_with_access(env, true, access.addr, access.value, 0);
    check_first_access(env, checks, access, first, "first");
    env.wait_port_open();
    env.apply_timing_registers();
    if (access.addr == kRegIrqEnable) {
      uint32_t enable = env.apb_read(kRegIrqEnable);
      checks.expect(enable == 0x5a, strf("IRQ_ENABLE reads %08x after a first-cycle write of 5Ah", enable));
      env.apb_write(kRegIrqEnable, 0);
    } else if (access.addr == kRegCtrl) {
      uint32_t ctrl = env.apb_read(kRegCtrl);
      checks.expect(ctrl == 0x5, strf("CTRL reads %08x after a first-cycle write of 5", ctrl));
      env.apb_write(kRegCtrl, 1);
    } else if (access.addr == kRegErrlogPop) {
      uint32_t log = env.apb_read(kRegErrlogStatus);
      checks.expect(log == 0, strf("ERRLOG_STATUS reads %08x after a first-cycle pop of the empty log", log));
    } else {
      uint32_t status = env.apb_read(kRegIrqStatus);
      checks.expect((status & kIrqEvents) == 0 && (status >> 8) == 0,
                    strf("IRQ_STATUS reads %08x after a first-cycle clear and a blank recovery", status));
    }
  }

  // Resets in mid-traffic with the APB idle, then an access in the first cycle
  const FirstAccess traffic[] = {
      {"ID", false, kRegId, kIdValue, 0},
      {"IRQ_ENABLE", true, kRegIrqEnable, 0x5a, 0},
  };
  uint64_t base = 3000;
  for (const auto& access : traffic) {
    for (int i = 0; i < 120; ++i) {
      uint64_t lfn = base + env.rng.below(400);
      if (i % 3 == 2)
        load.read_line(lfn, int(env.rng.below(64)));
      else if (i % 7 == 0)
        load.write_frame(lfn);
      else
        load.write_line(lfn, int(env.rng.below(64)));
    }
    env.wait_until([&] { return env.host.outstanding_writes() >= 8 && env.host.outstanding_reads() >= 2; },
                   50 * env.config.watchdog, "host requests in flight");
    std::printf("cycle %llu: reset in mid-traffic with %d reads and %d writes outstanding, then a %s of %s\n",
                (unsigned long long)env.now(), env.host.outstanding_reads(), env.host.outstanding_writes(),
                access.write ? "write" : "read", access.name);
    Env::ApbResult first = reset_with_access(env, access.write, access.addr, access.value, 0);
    check_first_access(env, checks, access, first, "first");
    if (!access.write)
      checks.expect(first.data == access.value, strf("first read of %s after a reset in mid-traffic returned %08x",
                                                     access.name, first.data));
    env.wait_port_open();
    env.apply_timing_registers();
    if (access.write) {
      uint32_t enable = env.apb_read(kRegIrqEnable);
      checks.expect(enable == 0x5a, strf("IRQ_ENABLE reads %08x after a first-cycle write in mid-traffic", enable));
      env.apb_write(kRegIrqEnable, 0);
    }
    load.verify("after a reset in mid-traffic");
  }
  checks.finish();
}

// Register fields ------------------------------------------------------------------

struct RegField {
  const char* name;
  uint32_t addr;
  uint32_t mask;
};

// Byte strobes of the bytes that hold no field bit
uint32_t reserved_bytes(uint32_t mask) {
  uint32_t strb = 0;
  for (int b = 0; b < 4; ++b)
    if (((mask >> (8 * b)) & 0xff) == 0) strb |= 1u << b;
  return strb;
}

// Measure the shortest resumed run of a program that is suspended again, with
// MIN_RUN written past its field
void measure_min_run(Env& env, Checks& checks, uint32_t written, uint64_t expected) {
  Load load(env);

  // Keep collection off, because on dies of 16 blocks it never reaches GC_HIGH and never rests
  env.apb_write(kRegCtrl, 0);

  // Put one line of many frames in NAND, and empty the cache with a reset
  std::printf("cycle %llu: writing one line of 512 frames for later misses\n", (unsigned long long)env.now());
  std::vector<uint64_t> cold;
  for (uint64_t i = 0; i < 512; ++i) {
    cold.push_back(500 + i);
    load.write_line(500 + i, int(i % 64));
  }
  load.idle();
  env.flush(50 * env.config.watchdog);
  env.wait_quiet(2000, 50 * env.config.watchdog);
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  env.apb_write(kRegCtrl, 0);

  // Lengthen tPROG so that a resumed program runs long enough to be suspended again
  uint64_t t_program = plusarg_number(env, "min_run_t_program", 20000);
  env.config.nand.t_program = t_program;
  env.nand.mutable_config().t_program = t_program;
  env.nand.mutable_config().min_run = expected;
  env.apb_write(kRegMinRun, written);
  uint32_t min_run = env.apb_read(kRegMinRun);
  std::printf("cycle %llu: MIN_RUN written %08x reads %08x, tPROG %llu\n", (unsigned long long)env.now(), written,
              min_run, (unsigned long long)t_program);

  // Programs of a flush while read misses keep arriving on every die
  uint64_t suspended = env.nand.resumed_runs_suspended;
  env.nand.shortest_resumed_run = ~0ull;
  for (uint64_t i = 0; i < 128; ++i) load.write_frame(8000 + i);
  load.idle();
  env.pins.misc.flush_req = true;
  size_t next = 0;
  uint64_t start = env.now();
  while (!env.pins.misc.flush_ack) {
    if (env.now() - start > 100 * t_program) throw TestFailure("flush_ack did not rise while misses were read");
    if (env.host.outstanding_reads() < 12 && env.host.pending() < 4) {
      // Each frame's written line first, then lines that only the flush wrote
      uint64_t lfn = cold[next * 97 % cold.size()];
      load.read_line(lfn, int((lfn - 500 + next / cold.size()) % 64));
      ++next;
    }
    env.step();
  }
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  load.idle();

  uint64_t runs = env.nand.resumed_runs_suspended - suspended;
  uint64_t shortest = env.nand.shortest_resumed_run;
  std::printf("cycle %llu: %zu misses read during the flush, %llu resumed runs suspended again, shortest %llu cycles, "
              "%llu suspends in all\n",
              (unsigned long long)env.now(), next, (unsigned long long)runs,
              runs ? (unsigned long long)shortest : 0ull, (unsigned long long)env.nand.suspends);
  checks.expect(runs > 0, strf("no resumed program was suspended again with MIN_RUN written %08x and tPROG %llu, so "
                               "MIN_RUN acted as more than %llu",
                               written, (unsigned long long)t_program, (unsigned long long)(t_program - expected)));
  checks.expect(!runs || (shortest >= expected && shortest <= expected + 1500),
                strf("shortest resumed run %llu cycles, MIN_RUN should act as %llu", (unsigned long long)shortest,
                     (unsigned long long)expected));

  // Restore the timings of the row
  TimingSet timing = timing_set(env.config.ci_timing);
  env.config.nand.t_program = timing.t_program;
  env.nand.mutable_config().t_program = timing.t_program;
  env.nand.mutable_config().min_run = timing.min_run;
  env.wait_quiet(2000, 50 * env.config.watchdog);
  env.apply_timing_registers();
  load.verify("after the misses");
}

void test_regs_fields(Env& env) {
  Checks checks(env);
  bring_up(env);

  const RegField fields[] = {
      {"CTRL", kRegCtrl, 0x7},
      {"IRQ_ENABLE", kRegIrqEnable, 0xff},
      {"FRAME_BUDGET", kRegFrameBudget, 0xffff},
      {"FRAME_HIGH", kRegFrameHigh, 0xffff},
      {"LINE_BUDGET", kRegLineBudget, 0x3fffff},
      {"LINE_HIGH", kRegLineHigh, 0x3fffff},
      {"GC_LOW", kRegGcLow, 0xfff},
      {"GC_HIGH", kRegGcHigh, 0xfff},
      {"GC_RESERVE", kRegGcReserve, 0xfff},
      {"WEAR_DELTA", kRegWearDelta, 0xffff},
      {"MIN_RUN", kRegMinRun, 0xffff},
      {"RETRY_LIMIT", kRegRetryLimit, 0x7},
      {"CKPT_RATE", kRegCkptRate, 0xffff},
      {"BLOCK_SELECT", kRegBlockSelect, 0x7fff},
      {"HIST_CTRL", kRegHistCtrl, 0x2},
  };
  for (const auto& f : fields) {
    bool error = false;
    uint32_t saved = env.apb_read(f.addr, &error);
    checks.expect(!error && (saved & ~f.mask) == 0, strf("%s reads %08x before the test", f.name, saved));

    // All ones keep only the field
    env.apb_write(f.addr, 0xffffffffu, 0xf, &error);
    uint32_t ones = env.apb_read(f.addr);
    checks.expect(!error && ones == f.mask,
                  strf("%s reads %08x after a write of FFFFFFFFh, expected %08x", f.name, ones, f.mask));

    // Reserved bytes alone leave the field as it was
    uint32_t strb = reserved_bytes(f.mask);
    uint32_t kept = ones;
    if (strb) {
      env.apb_write(f.addr, ~f.mask, strb, &error);
      kept = env.apb_read(f.addr);
      checks.expect(!error && kept == f.mask,
                    strf("%s reads %08x after a write of %08x to its reserved bytes (strobes %x), expected %08x",
                         f.name, kept, ~f.mask, strb, f.mask));
    }

    // Every reserved bit set and the field clear reads zero
    env.apb_write(f.addr, ~f.mask, 0xf, &error);
    uint32_t reserved = env.apb_read(f.addr);
    checks.expect(!error && reserved == 0,
                  strf("%s reads %08x after a write of %08x, expected 0", f.name, reserved, ~f.mask));
    std::printf("%-12s field %08x: FFFFFFFFh reads %08x, reserved bytes %08x, reserved bits %08x\n", f.name, f.mask,
                ones, kept, reserved);
    env.apb_write(f.addr, saved);
  }

  // Interrupt status clears by writing one and keeps no reserved bit
  env.apb_write(kRegIrqStatus, 0xffffffffu);
  uint32_t status = env.apb_read(kRegIrqStatus);
  checks.expect((status & ~0xffu) == 0, strf("IRQ_STATUS reads %08x after a write of FFFFFFFFh", status));

  // Region bases are read-only and keep their reset values
  const RegField bases[] = {
      {"BASE_L2P", kRegBaseL2p, 0x00000000u},      {"BASE_P2L", kRegBaseP2l, 0x00080000u},
      {"BASE_CACHE", kRegBaseCache, 0x00100000u},  {"BASE_STAGING", kRegBaseStaging, 0x00108000u},
      {"BASE_JOURNAL", kRegBaseJournal, 0x00108200u}, {"BASE_POISON", kRegBasePoison, 0x00108400u},
      {"BASE_SEQ", kRegBaseSeq, 0x00200000u},
  };
  for (const auto& b : bases) {
    for (uint32_t value : {0xffffffffu, 0x0u, 0x00155555u}) {
      bool error = true;
      env.apb_write(b.addr, value, 0xf, &error);
      uint32_t got = env.apb_read(b.addr);
      checks.expect(!error && got == b.mask, strf("%s reads %08x after a write of %08x (PSLVERR %d), expected %08x",
                                                  b.name, got, value, error, b.mask));
    }

    // Write the reset value back in case the write was taken
    env.apb_write(b.addr, b.mask);
  }
  std::printf("cycle %llu: region bases checked\n", (unsigned long long)env.now());

  // MIN_RUN keeps its low 16 bits
  constexpr uint32_t kMinRunWide = 70000;
  env.apb_write(kRegMinRun, kMinRunWide);
  uint32_t min_run = env.apb_read(kRegMinRun);
  checks.expect(min_run == (kMinRunWide & 0xffff),
                strf("MIN_RUN reads %08x after a write of %08x, expected %08x", min_run, kMinRunWide,
                     kMinRunWide & 0xffff));
  env.apply_timing_registers();
  if (!plusarg_flag(env, "no_min_run_measure")) measure_min_run(env, checks, kMinRunWide, kMinRunWide & 0xffff);
  checks.finish();
}

// Full error log -------------------------------------------------------------------

// Write frames, flush them to NAND and return one frame of each of count page pairs
std::vector<uint32_t> pick_faulty_frames(Env& env, size_t count) {
  Load load(env);
  std::printf("cycle %llu: writing one line of %zu frames\n", (unsigned long long)env.now(), count * 10);
  for (uint64_t i = 0; i < count * 10; ++i) load.write_line(200 + i, int(i % 64));
  load.idle();
  env.flush(50 * env.config.watchdog);
  env.wait_quiet(2000, 50 * env.config.watchdog);

  // Take a different frame index in each page pair
  std::map<uint32_t, std::vector<uint32_t>> by_pair;
  for (uint32_t pfa : env.nand.frames_of_type(kPageData)) by_pair[page_pair(pfa)].push_back(pfa);
  std::vector<uint32_t> picked;
  for (const auto& [pair, data] : by_pair) {
    if (picked.size() == count) break;
    picked.push_back(data[picked.size() % data.size()]);
  }
  std::printf("cycle %llu: %zu page pairs hold data, %zu frames picked\n", (unsigned long long)env.now(),
              by_pair.size(), picked.size());
  if (picked.size() < count) throw TestFailure(strf("only %zu page pairs hold data", picked.size()));
  return picked;
}

// Wait for the read stream to stop and hold it so long that no error can be decided
struct HoldWatch {
  std::set<uint32_t> faulty;
  std::vector<uint32_t> offered;
  size_t target = 0;
  uint64_t held_at = 0;
};

// Uncorrectable packets by frame, of a part of the offered list
std::map<uint32_t, int> frame_counts(const std::vector<uint32_t>& offered, size_t from, size_t to) {
  std::map<uint32_t, int> counts;
  for (size_t i = from; i < to && i < offered.size(); ++i) ++counts[offered[i]];
  return counts;
}

// Wait for the hold, then for the reads already begun to end and for their entries to land
void wait_hold(Env& env, HoldWatch& watch, const char* what) {
  env.wait_until([&] { return env.nand.hold_reads; }, env.config.ci_timing ? 12000000 : 2000000, what);
  std::printf("cycle %llu: NAND reads held after %zu reads with an uncorrectable packet (%s)\n",
              (unsigned long long)env.now(), watch.offered.size(), what);
  // The bridge takes one channel's packets at a time, so the begun reads can take a few thousand cycles
  env.wait_until([&] { return !env.nand.reads_streaming(); }, 20000, "the reads already begun to end");
  watch.held_at = env.now();
  std::printf("cycle %llu: the reads already begun have ended\n", (unsigned long long)env.now());
  env.run(200);
}

void release_after_hold(Env& env, HoldWatch& watch, uint64_t cycles) {
  if (env.now() < watch.held_at + cycles) env.run(watch.held_at + cycles - env.now());
  env.nand.hold_reads = false;
}

void test_errlog_full(Env& env) {
  Checks checks(env);
  bring_up(env);
  size_t first = plusarg_number(env, "first_errors", 19);
  constexpr size_t kRefill = kLogDepth;
  size_t total = first + kRefill + 1;
  std::vector<uint32_t> frames = pick_faulty_frames(env, total);

  // Fail every level of one frame in each page pair before the next recovery
  HoldWatch watch;
  for (uint32_t pfa : frames) {
    env.nand.set_read_fault(pfa, kNeverCorrect);
    watch.faulty.insert(pfa);
  }
  watch.target = first;
  // Count each read with an uncorrectable frame when its first packet is offered, because the
  // scheduler may log the frame only when the whole read has ended
  env.nand.on_packet_offer = [&](const NandPacketView& p, uint64_t) {
    if (!p.first_of_read) return;
    for (int frame = 0; frame < kFramesPerPair; ++frame) {
      uint32_t pfa = Pfa::make(p.die, p.block, p.page, frame >> 2, frame & 3);
      if (!((p.uncorrectable_frames >> frame) & 1) || !watch.faulty.count(pfa)) continue;
      watch.offered.push_back(pfa);
      if (watch.offered.size() == watch.target) env.nand.hold_reads = true;
    }
  };

  // RETRY_LIMIT 0 at once, so that every uncorrectable scan packet is one error
  std::printf("cycle %llu: reset with %zu frames uncorrectable at every level, RETRY_LIMIT 0 in the first cycle\n",
              (unsigned long long)env.now(), frames.size());
  // The wait states of this write are the subject of regs_first_access, which checks the same access
  Env::ApbResult limit = reset_with_access(env, true, kRegRetryLimit, 0, 0);
  std::printf("cycle %llu: RETRY_LIMIT written with %llu wait states\n", (unsigned long long)env.now(),
              (unsigned long long)limit.waits);
  checks.expect(!limit.error, "RETRY_LIMIT write after reset answered PSLVERR");
  uint32_t retry = env.apb_read(kRegRetryLimit);
  checks.expect(retry == 0, strf("RETRY_LIMIT reads %u during recovery", retry));

  // Phase 1: more errors than the log holds, while nobody pops
  wait_hold(env, watch, "the first errors");
  uint32_t log = env.apb_read(kRegErrlogStatus);
  uint32_t irq = env.apb_read(kRegIrqStatus);
  std::printf("cycle %llu: ERRLOG_STATUS %08x, IRQ_STATUS %08x after %zu errors\n", (unsigned long long)env.now(), log,
              irq, watch.offered.size());
  checks.expect((log & kLogCountMask) == kLogDepth && (log & kLogOverflow),
                strf("ERRLOG_STATUS %08x after %zu errors, expected 16 entries and overflow", log,
                     watch.offered.size()));
  checks.expect((irq & kIrqOverflow) && (irq & kIrqUncorrectable),
                strf("IRQ_STATUS %08x after the log overflowed on uncorrectable reads", irq));
  // Each entry names the frame of one uncorrectable packet of this phase
  std::map<uint32_t, int> first_frames = frame_counts(watch.offered, 0, watch.offered.size());
  size_t accepted = 0;
  for (int i = 0; i < kLogDepth; ++i) {
    LogEntry e = pop_entry(env);
    bool known = first_frames[e.info] > 0;
    if (known) --first_frames[e.info];
    checks.expect(e.code == kCodeUncorrectable && e.source == kSourceScheduler && known,
                  strf("entry %d of the full log: code %d, source %d, information %08x (%s), not an error of the "
                       "phase or named twice",
                       i, e.code, e.source, e.info, Pfa::str(e.info).c_str()));
    if (i < 4) std::printf("entry %d: code %d, source %d, information %s\n", i, e.code, e.source, Pfa::str(e.info).c_str());
    ++accepted;
  }
  log = env.apb_read(kRegErrlogStatus);
  std::printf("cycle %llu: 16 entries popped, ERRLOG_STATUS %08x\n", (unsigned long long)env.now(), log);
  checks.expect((log & kLogCountMask) == 0, strf("ERRLOG_STATUS %08x after 16 pops of a full log, expected empty", log));

  // Clear the overflow and keep the read stream held past 1,500 cycles
  env.apb_write(kRegIrqStatus, kIrqOverflow | kIrqUncorrectable);
  log = env.apb_read(kRegErrlogStatus);
  checks.expect(!(log & kLogOverflow), strf("ERRLOG_STATUS %08x after IRQ_STATUS bit 1 was cleared", log));
  release_after_hold(env, watch, 1500);
  log = env.apb_read(kRegErrlogStatus);
  checks.expect((log & kLogCountMask) == 0, strf("ERRLOG_STATUS %08x at the end of the hold, expected empty", log));

  // Phase 2: exactly fill the log again
  watch.target = first + kRefill;
  wait_hold(env, watch, "errors that fill the log");
  log = env.apb_read(kRegErrlogStatus);
  irq = env.apb_read(kRegIrqStatus);
  std::printf("cycle %llu: ERRLOG_STATUS %08x, IRQ_STATUS %08x with the log filled again\n",
              (unsigned long long)env.now(), log, irq);
  checks.expect((log & kLogCountMask) == kLogDepth && !(log & kLogOverflow),
                strf("ERRLOG_STATUS %08x after 16 new errors in an empty log, expected 16 entries and no overflow", log));
  checks.expect(!(irq & kIrqOverflow), strf("IRQ_STATUS %08x: overflow set although no entry was dropped", irq));
  env.apb_write(kRegIrqStatus, kIrqOverflow | kIrqUncorrectable);
  release_after_hold(env, watch, 1500);

  // Phase 3: the first entry that meets the full log sets overflow again
  watch.target = total;
  wait_hold(env, watch, "one more error");
  log = env.apb_read(kRegErrlogStatus);
  irq = env.apb_read(kRegIrqStatus);
  std::printf("cycle %llu: ERRLOG_STATUS %08x, IRQ_STATUS %08x after one error more than the log holds\n",
              (unsigned long long)env.now(), log, irq);
  checks.expect((log & kLogCountMask) == kLogDepth && (log & kLogOverflow),
                strf("ERRLOG_STATUS %08x after the first entry that met the full log, expected 16 and overflow", log));
  checks.expect((irq & kIrqOverflow) && (irq & kIrqUncorrectable),
                strf("IRQ_STATUS %08x after a dropped uncorrectable entry, expected bits 1 and 6", irq));
  release_after_hold(env, watch, 1500);

  // Later errors meet a full log, and the log keeps exactly the errors of phase 2
  env.wait_port_open();
  env.apply_timing_registers();
  env.apb_write(kRegRetryLimit, 7);
  env.run(2000);
  std::map<uint32_t, int> second_frames = frame_counts(watch.offered, first, first + kRefill);
  std::vector<LogEntry> rest = pop_all(env);
  for (const auto& e : rest) {
    bool known = second_frames[e.info] > 0;
    if (known) --second_frames[e.info];
    checks.expect(e.code == kCodeUncorrectable && e.source == kSourceScheduler && known,
                  strf("entry of the refilled log: code %d, source %d, information %08x (%s), not an error of the "
                       "refill or named twice",
                       e.code, e.source, e.info, Pfa::str(e.info).c_str()));
  }
  checks.expect(rest.size() == kRefill, strf("%zu entries left after recovery, expected the 16 errors of the refill",
                                             rest.size()));
  accepted += rest.size();

  // Every uncorrectable packet is one error, taken or dropped, and none is held back
  size_t produced = watch.offered.size();
  env.run(2000);
  log = env.apb_read(kRegErrlogStatus);
  checks.expect((log & kLogCountMask) == 0 && watch.offered.size() == produced,
                strf("ERRLOG_STATUS %08x once the log was emptied after recovery, %zu further uncorrectable packets",
                     log, watch.offered.size() - produced));
  size_t dropped = produced - std::min(produced, accepted);
  std::printf("cycle %llu: %zu errors produced (%zu frames uncorrectable, some read twice by the scan), %zu entries "
              "accepted, %zu dropped\n",
              (unsigned long long)env.now(), produced, frames.size(), accepted, dropped);
  checks.expect(produced >= total, strf("%zu uncorrectable packets offered, at least %zu expected", produced, total));
  checks.expect(accepted == 2 * kLogDepth && dropped == produced - 2 * kLogDepth,
                strf("%zu entries accepted and %zu dropped for %zu errors", accepted, dropped, produced));
  env.nand.on_packet_offer = nullptr;
  checks.finish();
}

// RETRY_LIMIT lowered during a retry -------------------------------------------------

void test_retry_limit_lowered(Env& env) {
  Checks checks(env);
  Load load(env);
  bring_up(env);
  for (uint64_t i = 0; i < 64; ++i) load.write_line(1000 + i, int(i % 64));
  load.idle();
  env.flush(50 * env.config.watchdog);
  env.wait_quiet(2000, 50 * env.config.watchdog);

  // Empty the cache, then break the home of one frame at every level
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  uint64_t lfn = 1000 + plusarg_number(env, "frame", 21);
  uint32_t home = 0;
  bool found = false;
  for (uint32_t pfa : env.nand.frames_of_type(kPageData))
    if (env.nand.frame_info(pfa)->lfn == lfn) {
      home = pfa;
      found = true;
    }
  if (!found) throw TestFailure(strf("LFN %llu has no data frame in NAND", (unsigned long long)lfn));
  env.nand.set_read_fault(home, kNeverCorrect);
  env.ref.mark_suspect_frame(lfn);
  env.apb_write(kRegRetryLimit, 6);
  while (env.apb_read(kRegErrlogStatus) & kLogCountMask) env.apb_write(kRegErrlogPop, 0);
  std::printf("cycle %llu: LFN %llu at %s uncorrectable at every level, RETRY_LIMIT 6\n", (unsigned long long)env.now(),
              (unsigned long long)lfn, Pfa::str(home).c_str());

  // Note every read of the frame and the first beat of its level-3 packet
  int frame_bit = 1 << (4 * Pfa::plane(home) + Pfa::slot(home));
  std::vector<int> levels;
  int level3_tag = -1;
  int level3_die = -1;
  bool level3_done = false;
  env.nand.on_command = [&](const NandCommandView& c, uint64_t now) {
    if (c.op != kNandRead || c.die != Pfa::die(home) || c.block != Pfa::block(home) || c.page != Pfa::page(home) ||
        !(c.frame_mask & frame_bit))
      return;
    std::printf("cycle %llu: read of %s at level %d, frames %02x, tag %d\n", (unsigned long long)now,
                Pfa::str(home).c_str(), c.retry, c.frame_mask, c.tag);
    levels.push_back(c.retry);
  };
  env.nand.on_packet_first_beat = [&](const NandPacketView& p, uint64_t now) {
    if (p.die == Pfa::die(home) && p.block == Pfa::block(home) && p.page == Pfa::page(home) &&
        p.frame == 4 * Pfa::plane(home) + Pfa::slot(home) && p.retry == 3 && level3_tag < 0) {
      std::printf("cycle %llu: first beat of the level-3 packet\n", (unsigned long long)now);
      level3_tag = p.tag;
      level3_die = p.die;
    }
  };
  env.nand.on_read_complete = [&](int die, int tag, uint64_t) {
    if (die == level3_die && tag == level3_tag) level3_done = true;
  };

  auto read = load.read_line(lfn, 5);
  env.wait_until([&] { return level3_tag >= 0; }, 50 * env.config.watchdog, "the level-3 retry packet");
  env.apb_write(kRegRetryLimit, 1);
  std::printf("cycle %llu: RETRY_LIMIT 1 written, level-3 read %s\n", (unsigned long long)env.now(),
              level3_done ? "already complete" : "still in flight");
  checks.expect(!level3_done, "the level-3 read completed before RETRY_LIMIT 1 was written");
  load.idle();
  env.run(20 * timing_set(env.config.ci_timing).t_read);

  std::string seen;
  for (int level : levels) seen += strf("%s%d", seen.empty() ? "" : ",", level);
  std::printf("cycle %llu: read levels %s, host read %d SLVERR beats\n", (unsigned long long)env.now(), seen.c_str(),
              read->slverr_beats);
  checks.expect(levels == std::vector<int>({0, 1, 2, 3, 4}),
                strf("reads of the frame went out at levels %s, expected 0,1,2,3,4", seen.c_str()));
  checks.expect(read->slverr_beats == 2, strf("host read of the lost frame had %d SLVERR beats of 2",
                                              read->slverr_beats));
  bool logged = false;
  for (const auto& e : pop_all(env)) {
    std::printf("error log: code %d, source %d, information %08x\n", e.code, e.source, e.info);
    if (e.code == kCodeUncorrectable && e.source == kSourceScheduler && e.info == home)
      logged = true;
  }
  checks.expect(logged, "no entry with code 1 from the die scheduler for the lost frame");
  env.nand.on_command = nullptr;
  env.nand.on_packet_first_beat = nullptr;
  env.nand.on_read_complete = nullptr;
  env.apb_write(kRegRetryLimit, 7);
  checks.finish();
}

// Block table copy program failure ---------------------------------------------------

struct CopyWatch {
  int die = -1;
  bool failed = false;
  uint32_t failed_pair = 0;
  bool rewritten = false;
  uint32_t rewritten_pair = 0;
  std::vector<std::string> late_programs;
};

void watch_copies(Env& env, CopyWatch& watch) {
  env.nand.on_program_done = [&watch](int die, int block, int page, uint8_t type, bool failed, uint64_t now) {
    if (die != watch.die) return;
    uint32_t pair = Pfa::make(die, block, page, 0, 0);
    if (watch.failed && Pfa::block(watch.failed_pair) == block)
      watch.late_programs.push_back(strf("cycle %llu: program of %s after its block failed a program",
                                         (unsigned long long)now, Pfa::str(pair).c_str()));
    if (type != kPageBlockTable) return;
    std::printf("cycle %llu: block table copy of die %d at %s %s\n", (unsigned long long)now, die,
                Pfa::str(pair).c_str(), failed ? "failed" : "passed");
    if (failed && !watch.failed) {
      watch.failed = true;
      watch.failed_pair = pair;
    } else if (!failed && watch.failed && !watch.rewritten) {
      watch.rewritten = true;
      watch.rewritten_pair = pair;
    }
  };
}

void check_copy_failure(Env& env, Checks& checks, const CopyWatch& watch, const char* what) {
  uint32_t irq = env.apb_read(kRegIrqStatus);
  std::printf("cycle %llu: IRQ_STATUS %08x after the failed copy (%s)\n", (unsigned long long)env.now(), irq, what);
  checks.expect(irq & kIrqBlockRetired, strf("IRQ_STATUS %08x has no BLOCK_RETIRED bit after a block table copy "
                                             "failed its program (%s)", irq, what));
  bool logged = false;
  for (const auto& e : pop_all(env)) {
    std::printf("error log: code %d, source %d, information %08x (%s)\n", e.code, e.source, e.info,
                Pfa::str(e.info).c_str());
    if (e.code == kCodeProgramFail && e.source == kSourcePower && e.info == watch.failed_pair) logged = true;
  }
  checks.expect(logged, strf("no entry with code 3 from source 8 and information %08x (%s) for the failed copy (%s)",
                             watch.failed_pair, Pfa::str(watch.failed_pair).c_str(), what));
  checks.expect(watch.rewritten && Pfa::block(watch.rewritten_pair) != Pfa::block(watch.failed_pair),
                strf("the failed copy of die %d was not written again on another block (%s)", watch.die, what));
  for (const auto& p : watch.late_programs) checks.expect(false, p);
}

void test_table_copy_fail(Env& env) {
  Checks checks(env);
  Load load(env);
  bool geometry = plusarg_flag(env, "dies");
  if (geometry) use_geometry(env);

  // A factory bad block makes its die write a copy once its erase fails, and that copy fails
  CopyWatch watch;
  watch.die = int(plusarg_number(env, "bad_die", 2)) % env.config.nand.dies;
  int bad_block = int(plusarg_number(env, "bad_block", 1)) % env.config.nand.blocks;
  env.nand.set_factory_bad(watch.die, bad_block);
  env.nand.fail_programs_of_type(watch.die, kPageBlockTable, 1);
  watch_copies(env, watch);
  std::printf("cycle %llu: block d%d/b%d factory bad, the first block table copy of die %d fails; reset with "
              "IRQ_STATUS cleared in the first cycle\n",
              (unsigned long long)env.now(), watch.die, bad_block, watch.die);
  Env::ApbResult clear = reset_with_access(env, true, kRegIrqStatus, 0xff, 0);
  checks.expect(!clear.error, "IRQ_STATUS write in the first cycle answered PSLVERR");
  env.wait_port_open();
  env.apply_timing_registers();
  if (geometry) check_geometry(env);
  uint64_t limit = 50 * env.config.watchdog;
  env.wait_until([&] { return watch.failed && watch.rewritten; }, limit, "the failed copy and its rewrite");
  env.run(200);
  checks.expect(env.nand.failed_erase_blocks.count({watch.die, bad_block}) != 0,
                strf("block d%d/b%d was never erased", watch.die, bad_block));
  check_copy_failure(env, checks, watch, "copy after a failed erase");

  // A copy of a persistence flush fails while host writes go on
  CopyWatch flush_watch;
  flush_watch.die = (watch.die + 3) % env.config.nand.dies;
  env.nand.fail_programs_of_type(flush_watch.die, kPageBlockTable, 1);
  watch_copies(env, flush_watch);
  env.apb_write(kRegIrqStatus, 0xff);
  pop_all(env);
  for (uint64_t i = 0; i < 200; ++i) load.write_line(4000 + i, int(i % 64));
  load.idle();
  std::printf("cycle %llu: flush under host writes, the copy of die %d fails\n", (unsigned long long)env.now(),
              flush_watch.die);
  env.pins.misc.flush_req = true;
  uint64_t start = env.now();
  uint64_t next = 0;
  uint64_t flush_limit = plusarg_number(env, "flush_limit", 1000000);
  while (!env.pins.misc.flush_ack) {
    if (env.now() - start > flush_limit)
      throw TestFailure(strf("flush_ack did not rise within %llu cycles of flush_req, with a failed block table copy "
                             "and %llu host writes issued during the flush",
                             (unsigned long long)flush_limit, (unsigned long long)next));
    if (next < 400 && env.host.pending() < 8) {
      load.write_line(6000 + next % 300, int(next % 64));
      ++next;
    }
    env.step();
  }
  env.pins.misc.flush_req = false;
  env.wait_until([&] { return !env.pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  load.idle();
  std::printf("cycle %llu: flush done with %llu writes during it\n", (unsigned long long)env.now(),
              (unsigned long long)next);
  env.wait_until([&] { return flush_watch.rewritten; }, limit, "the rewrite of the failed flush copy");
  env.run(200);
  check_copy_failure(env, checks, flush_watch, "flush copy under host writes");
  env.nand.on_program_done = nullptr;
  load.verify("after the failed copies");
  checks.finish();
}

}  // namespace

static TestRegistrar regs_first_access({"regs_first_access", "Registers; Reset", false, test_regs_first_access});
static TestRegistrar regs_fields({"regs_fields", "Registers", false, test_regs_fields});
static TestRegistrar errlog_full({"errlog_full", "Error log and interrupt; Interrupts", false, test_errlog_full});
static TestRegistrar retry_limit_lowered({"retry_limit_lowered", "Registers; Error log and interrupt", false,
                                          test_retry_limit_lowered});
static TestRegistrar table_copy_fail({"table_copy_fail", "Block table; Error log and interrupt; Interrupts", false,
                                      test_table_copy_fail});

}  // namespace iol
