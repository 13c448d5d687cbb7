// Top-level tests of static wear leveling

#include <algorithm>
#include <cstdlib>

#include "tests.h"

namespace iol {

static int log2_exact(uint64_t value) {
  int bits = 0;
  while ((1ull << bits) < value) ++bits;
  return bits;
}

// Rebuild the models for the geometry the test row gives the design. The
// environment is built for the shared test geometry before the test starts,
// so this runs first, before any cycle has reached the models.
void use_geometry(Env& env) {
  NandConfig nand = env.config.nand;
  nand.dies = int(plusarg_number(env, "dies", uint64_t(nand.dies)));
  nand.blocks = int(plusarg_number(env, "blocks", uint64_t(nand.blocks)));
  nand.pages = int(plusarg_number(env, "pages", uint64_t(nand.pages)));
  uint64_t logical = plusarg_number(env, "logical_frames", env.config.logical_frames);
  env.config.nand = nand;
  env.config.logical_frames = logical;
  env.nand = NandModel(nand, env.config.seed);
  env.ref = RefModel(logical);
  env.shadow = ShadowMap(logical);
  std::printf("geometry: %d dies on %d channels, %d blocks of %d pages, %llu logical frames\n", nand.dies,
              nand.channels, nand.blocks, nand.pages, (unsigned long long)logical);
}

// Compare the geometry registers with the models
void check_geometry(Env& env) {
  const NandConfig& nand = env.config.nand;
  uint32_t want = uint32_t(nand.dies) | (uint32_t(nand.channels) << 8) | (uint32_t(log2_exact(nand.blocks)) << 16) |
                  (uint32_t(log2_exact(nand.pages)) << 24);
  uint32_t geometry = env.apb_read(kRegGeometry);
  uint32_t logical = env.apb_read(kRegLogicalFrames);
  env.check((geometry & 0x0f0f0fff) == want,
            strf("GEOMETRY %08x, the NAND model is built for %08x; the test row's parameters and plusargs differ",
                 geometry, want));
  env.check(logical == env.config.logical_frames,
            strf("LOGICAL_FRAMES %u, the reference model has %llu", logical,
                 (unsigned long long)env.config.logical_frames));
  env.throw_if_failed();
}

namespace {

constexpr uint32_t kCtrlGcEnable = 1u << 0;
constexpr uint32_t kCtrlWearLeveling = 1u << 2;
constexpr int kEraseCountMax = 0xfff;
constexpr int kBlockStateFree = 0;
constexpr int kBlockStateClosed = 2;
constexpr int kBlockStateErasing = 3;
constexpr int kBlockStateBad = 5;

void bring_up(Env& env) {
  std::printf("cycle %llu: reset\n", (unsigned long long)env.now());
  env.reset();
  env.wait_port_open();
  env.apply_timing_registers();
  check_geometry(env);
}

// Erase counts per die ------------------------------------------------------------

struct DieWear {
  int high = 0;
  int high_block = -1;
  int low = 0;
  int low_block = -1;
  int spread() const { return low_block < 0 ? 0 : high - low; }
};

// Per-die spread of the NAND model's own erase counts since the last reset.
// The high end is the most-erased good block. The low end is the least-erased
// good block that holds programmed pages, because the leveling rule compares
// free blocks only with closed data blocks: an erased block that sits unused
// (the drain reserve, or a free block never handed out) is left out.
class WearWatch {
 public:
  WearWatch(Env& env, int limit) : env_(env), limit_(limit), peak_(size_t(env.config.nand.dies)) {
    env.monitors.push_back([this](uint64_t now) { sample(now); });
  }

  bool good(int die, int block) const {
    return !env_.nand.failed_erase_blocks.count({die, block}) && !env_.nand.failed_program_blocks.count({die, block});
  }

  DieWear die(int d) const {
    DieWear w;
    for (int block = 0; block < env_.config.nand.blocks; ++block) {
      if (!good(d, block)) continue;
      int count = env_.nand.erases_since_reset(d, block);
      if (w.high_block < 0 || count > w.high) {
        w.high = count;
        w.high_block = block;
      }
      if (!env_.nand.page_programmed(d, block, 0)) continue;
      if (w.low_block < 0 || count < w.low) {
        w.low = count;
        w.low_block = block;
      }
    }
    return w;
  }

  int worst_peak() const {
    int worst = 0;
    for (const DieWear& w : peak_) worst = std::max(worst, w.spread());
    return worst;
  }
  const DieWear& peak(int d) const { return peak_[size_t(d)]; }
  uint64_t over_limit = 0;
  std::string first_over;

  void print(const char* what) const {
    std::printf("cycle %llu: erase counts %s:", (unsigned long long)env_.now(), what);
    for (int d = 0; d < env_.config.nand.dies; ++d) {
      DieWear w = die(d);
      std::printf(" d%d %d..%d", d, w.low, w.high);
    }
    std::printf("\n");
  }

 private:
  // Check every die after each erase that the NAND finishes
  void sample(uint64_t now) {
    if (env_.nand.erases == erases_seen_) return;
    erases_seen_ = env_.nand.erases;
    for (int d = 0; d < env_.config.nand.dies; ++d) {
      DieWear w = die(d);
      if (w.spread() > peak_[size_t(d)].spread()) peak_[size_t(d)] = w;
      if (limit_ >= 0 && w.spread() > limit_ && over_limit++ < 4) {
        std::string what = strf("cycle %llu: die %d erase counts spread %d (block %d erased %d times, data block %d "
                                "erased %d times), above the reference %d",
                                (unsigned long long)now, d, w.spread(), w.high_block, w.high, w.low_block, w.low,
                                limit_);
        if (first_over.empty()) first_over = what;
        std::printf("%s\n", what.c_str());
      }
    }
  }

  Env& env_;
  int limit_;
  uint64_t erases_seen_ = 0;
  std::vector<DieWear> peak_;
};

// Highest erase count of the free blocks and lowest of the closed blocks of a die
struct DieRule {
  int free_high = -1;
  int closed_low = -1;
};

// Compare the erase count of BLOCK_INFO with the NAND model, at rest, and
// gather the counts that the leveling rule compares
int check_block_info(Env& env, const WearWatch& watch, std::vector<DieRule>* rule = nullptr) {
  int mismatches = 0;
  int compared = 0;
  if (rule) rule->assign(size_t(env.config.nand.dies), DieRule());
  for (int die = 0; die < env.config.nand.dies; ++die)
    for (int block = 0; block < env.config.nand.blocks; ++block) {
      env.apb_write(kRegBlockSelect, (uint32_t(die) << 11) | uint32_t(block));
      env.run(16);
      uint32_t info = env.apb_read(kRegBlockInfo);
      int state = int((info >> 16) & 0xf);
      int shown = int(info >> 20);
      int want = std::min(env.nand.erases_since_reset(die, block), kEraseCountMax);
      if (state == kBlockStateBad || !watch.good(die, block)) continue;

      // Take the rule's counts from the NAND model and the states from BLOCK_INFO
      if (rule) {
        DieRule& r = (*rule)[size_t(die)];
        if (state == kBlockStateFree) r.free_high = std::max(r.free_high, want);
        if (state == kBlockStateClosed && (r.closed_low < 0 || want < r.closed_low)) r.closed_low = want;
      }

      // An erase in flight may be counted at its command or at its end
      bool ok = shown == want || (state == kBlockStateErasing && shown == want + 1);
      ++compared;
      if (!ok && ++mismatches <= 4)
        std::printf("block d%d/b%d: BLOCK_INFO %08x shows erase count %d, the NAND finished %d erases since reset\n",
                    die, block, info, shown, want);
    }
  std::printf("cycle %llu: erase counts of %d blocks compared with BLOCK_INFO, %d mismatches\n",
              (unsigned long long)env.now(), compared, mismatches);
  return mismatches;
}

// Traffic -----------------------------------------------------------------------

// Settings of one wear-leveling run, from plusargs where given
struct WearPlan {
  uint32_t wear_delta = 2;
  int margin = 2;
  uint64_t hot_frames = 0;
  uint64_t passes = 0;
  bool shortened = false;
  uint32_t frame_high = 16;
  uint32_t gc_reserve = 2;
  uint32_t gc_low = 3;
  uint32_t gc_high = 5;
};

WearPlan make_plan(const Env& env) {
  WearPlan plan;
  plan.wear_delta = uint32_t(plusarg_number(env, "wear_delta", plan.wear_delta));
  const NandConfig& nand = env.config.nand;
  uint64_t frames_per_block = uint64_t(nand.pages) * kFramesPerPair;

  // Half a block of hot frames per die
  plan.hot_frames = plusarg_number(env, "hot_frames", frames_per_block / 2 * uint64_t(nand.dies));

  // Without leveling the cold blocks never cycle, and in the slowest case
  // the free pool hands out the other blocks of a die in turn. Each must then
  // be erased WEAR_DELTA + margin + 1 times for the spread to pass the bound,
  // so the passes over the hot range cover that, plus a quarter.
  uint64_t cold_frames = env.config.logical_frames - plan.hot_frames;
  uint64_t frames_per_row = frames_per_block * uint64_t(nand.dies);
  uint64_t cold_per_die = (cold_frames + frames_per_row - 1) / frames_per_row;
  uint64_t cycling = uint64_t(nand.blocks) - std::min<uint64_t>(cold_per_die, uint64_t(nand.blocks) - 1);
  uint64_t per_die = (plan.wear_delta + uint64_t(plan.margin) + 1) * cycling * frames_per_block;
  uint64_t frames = per_die * uint64_t(nand.dies) * 5 / 4;
  plan.passes = plusarg_number(env, "passes", (frames + plan.hot_frames - 1) / plan.hot_frames);
  plan.shortened = env.config.plusargs.count("passes") != 0;
  return plan;
}

class WearRun {
 public:
  WearRun(Env& e, const WearPlan& p) : env(e), plan(p) {}

  Env& env;
  WearPlan plan;
  uint32_t next_id = 0;

  uint64_t long_wait() const { return 50 * env.config.watchdog; }
  uint32_t id() { return (next_id++) & 15; }
  static uint64_t addr(uint64_t lfn) { return lfn << 12; }

  void write_frame(uint64_t lfn) {
    env.wait_until([&] { return env.host.pending() < 16; }, long_wait(), "room in the host queue");
    env.host.write_random(id(), addr(lfn), kBeatsPerFrame, env.rng, false);
  }
  void read_frame(uint64_t lfn) {
    env.wait_until([&] { return env.host.pending() < 32; }, long_wait(), "room in the host queue");
    env.host.read(id(), addr(lfn), kBeatsPerFrame);
  }
  void idle() { env.wait_host_idle(long_wait()); }

  // Write every logical frame past the hot range once
  void fill_cold() {
    uint64_t first = plan.hot_frames;
    uint64_t last = env.config.logical_frames;
    std::printf("cycle %llu: writing the cold frames %llu to %llu once\n", (unsigned long long)env.now(),
                (unsigned long long)first, (unsigned long long)(last - 1));
    for (uint64_t lfn = first; lfn < last; ++lfn) {
      write_frame(lfn);
      if ((lfn - first) % 512 == 511)
        std::printf("cycle %llu: %llu cold frames written\n", (unsigned long long)env.now(),
                    (unsigned long long)(lfn - first + 1));
    }
    idle();
  }

  // Rewrite the hot range in order, pass after pass, until the passes are
  // done or the optional stop condition holds after a pass
  uint64_t hot_passes(const WearWatch& watch, const std::function<bool()>& stop = nullptr) {
    std::printf("cycle %llu: up to %llu passes over the hot frames 0 to %llu\n", (unsigned long long)env.now(),
                (unsigned long long)plan.passes, (unsigned long long)(plan.hot_frames - 1));
    uint64_t pass = 0;
    while (pass < plan.passes) {
      for (uint64_t lfn = 0; lfn < plan.hot_frames; ++lfn) write_frame(lfn);
      ++pass;
      bool done = stop && stop();
      if (pass % 8 == 0 || pass == plan.passes || done) {
        std::printf("cycle %llu: pass %llu of %llu, %llu erases, worst spread so far %d, FREE_BLOCKS %u, "
                    "DIRTY_FRAMES %u, GC_BLOCKS %u, GC_FRAMES %u, HOST_FRAMES %u\n",
                    (unsigned long long)env.now(), (unsigned long long)pass, (unsigned long long)plan.passes,
                    (unsigned long long)env.nand.erases, watch.worst_peak(), env.apb_read(kRegFreeBlocks),
                    env.apb_read(kRegDirtyFrames), env.apb_read(kRegGcBlocks), env.apb_read(kRegGcFrames),
                    env.apb_read(kRegHostFrames));
        watch.print("now");
      }
      if (done) break;
    }
    idle();
    return pass;
  }

  void read_line(uint64_t lfn, int line) {
    env.wait_until([&] { return env.host.pending() < 32; }, long_wait(), "room in the host queue");
    env.host.read(id(), addr(lfn) | (uint64_t(line) << 6), 2);
  }

  Rng& rng() { return env.rng; }

  // Read back every logical frame, or with +whole_reads that many whole frames
  // spread over them and one random line of each of the others. Every frame was
  // written whole, so each line read holds data. The reference model checks each beat.
  void verify() {
    uint64_t frames = env.config.logical_frames;
    uint64_t whole = plusarg_number(env, "whole_reads", 0);
    uint64_t every = whole && frames > 2 * whole ? frames / whole : 1;
    uint64_t sampled = (frames + every - 1) / every;
    uint64_t want = sampled * kBeatsPerFrame + (frames - sampled) * 2;
    std::set<uint64_t> all;
    for (uint64_t lfn = 0; lfn < frames; ++lfn) all.insert(all.end(), lfn);
    uint64_t checked = env.ref.checked_beats;
    read_back_sampled(env, *this, all, "every logical frame");
    uint64_t beats = env.ref.checked_beats - checked;
    std::printf("cycle %llu: %llu beats read back and checked\n", (unsigned long long)env.now(),
                (unsigned long long)beats);
    env.check(beats == want,
              strf("%llu beats checked, expected %llu", (unsigned long long)beats, (unsigned long long)want));
  }
};

// Blocks that hold cold frames right after the fill
std::set<std::pair<int, int>> cold_blocks(const Env& env, uint64_t first_cold) {
  std::set<std::pair<int, int>> blocks;
  const NandConfig& nand = env.config.nand;
  for (int die = 0; die < nand.dies; ++die)
    for (int block = 0; block < nand.blocks; ++block)
      for (int page = 0; page < nand.pages && env.nand.page_programmed(die, block, page); ++page)
        for (int frame = 0; frame < kFramesPerPair; ++frame) {
          const FrameInfo* info = env.nand.frame_info(Pfa::make(die, block, page, frame >> 2, frame & 3));
          if (info && info->type == kPageData && info->lfn >= first_cold) blocks.insert({die, block});
        }
  return blocks;
}

// The specification bounds the erase counts only through the rule itself.
// Once the bridge is quiet with leveling on, no forced victim is pending, so
// on every die the highest count of a free block is at most WEAR_DELTA above
// the lowest count of a closed block, which the test checks from the BLOCK_INFO
// states and the NAND model's counts. During the traffic the spread can pass
// WEAR_DELTA + 1, where the rule acts, for as long as the forced moves take:
// collection starts a group at most every 4,096 cycles, and every cold block
// at the lowest count must move before that count rises. The peak spread is
// printed against WEAR_DELTA + 2, a reference that assumes one further erase
// per forced move, and is not a pass criterion.
void wear_case(Env& env, bool leveling) {
  use_geometry(env);
  WearPlan plan = make_plan(env);
  int bound = int(plan.wear_delta) + plan.margin;
  WearWatch watch(env, bound);
  WearRun run(env, plan);
  bring_up(env);
  std::printf("static wear leveling %s, WEAR_DELTA %u, reference spread %d, %llu hot frames\n", leveling ? "on" : "off",
              plan.wear_delta, bound, (unsigned long long)plan.hot_frames);

  // Clean early, keep GC to what the leveling forces, and set the rule
  env.apb_write(kRegFrameHigh, plan.frame_high);
  env.apb_write(kRegLineHigh, plan.frame_high * 64);
  env.apb_write(kRegGcReserve, plan.gc_reserve);
  env.apb_write(kRegGcLow, plan.gc_low);
  env.apb_write(kRegGcHigh, plan.gc_high);
  env.apb_write(kRegWearDelta, plan.wear_delta);
  env.apb_write(kRegCtrl, kCtrlGcEnable | (leveling ? kCtrlWearLeveling : 0));
  uint32_t ctrl = env.apb_read(kRegCtrl);
  uint32_t delta = env.apb_read(kRegWearDelta);
  env.check(ctrl == (kCtrlGcEnable | (leveling ? kCtrlWearLeveling : 0u)) && delta == plan.wear_delta,
            strf("CTRL %08x, WEAR_DELTA %u after the writes", ctrl, delta));

  // Fill the logical space past the hot range once
  run.fill_cold();
  env.wait_quiet(5000, run.long_wait());
  auto cold = cold_blocks(env, plan.hot_frames);
  std::printf("cycle %llu: %zu blocks hold cold frames, FREE_BLOCKS %u\n", (unsigned long long)env.now(), cold.size(),
              env.apb_read(kRegFreeBlocks));
  watch.print("after the cold fill");
  int mismatches = check_block_info(env, watch);

  // Rewrite the hot range. Without leveling the run stops once every die has
  // passed the reference, since the rest of the traffic only repeats it. A
  // shortened run checks only that every die passed WEAR_DELTA, so it stops there.
  int stop_spread = plan.shortened ? int(plan.wear_delta) : bound;
  uint64_t passes = run.hot_passes(watch, [&] {
    if (leveling) return false;
    for (int d = 0; d < env.config.nand.dies; ++d)
      if (watch.peak(d).spread() <= stop_spread) return false;
    return true;
  });
  std::printf("cycle %llu: %llu passes of %llu hot frames written\n", (unsigned long long)env.now(),
              (unsigned long long)passes, (unsigned long long)plan.hot_frames);

  // Collection paces forced moves at one group per 4,096 cycles, so leveling
  // every cold block at rest takes millions of cycles. A shortened run turns
  // leveling off here and leaves the rule at rest to the full run.
  if (leveling && plan.shortened) {
    env.apb_write(kRegCtrl, kCtrlGcEnable);
    std::printf("cycle %llu: leveling turned off for the end of a shortened run\n", (unsigned long long)env.now());
  }
  env.wait_quiet(5000, 4 * run.long_wait());
  watch.print("at rest");

  // Count cold blocks that were erased after the fill
  int moved = 0;
  for (auto [die, block] : cold)
    if (env.nand.erases_since_reset(die, block) > 1) ++moved;
  std::printf("%d of %zu cold blocks were erased after the fill\n", moved, cold.size());
  for (int d = 0; d < env.config.nand.dies; ++d) {
    const DieWear& p = watch.peak(d);
    std::printf("die %d: peak spread %d (block %d at %d, data block %d at %d)\n", d, p.spread(), p.high_block, p.high,
                p.low_block, p.low);
  }

  // Registers, data and mapping at the end; the wear checks follow, so
  // that a run that breaks the rule still reports its data
  std::vector<DieRule> rule;
  mismatches += check_block_info(env, watch, &rule);
  int rule_broken = 0;
  for (int d = 0; d < env.config.nand.dies; ++d) {
    const DieRule& r = rule[size_t(d)];
    bool broken = r.free_high >= 0 && r.closed_low >= 0 && r.free_high - r.closed_low > int(plan.wear_delta);
    std::printf("die %d at rest: highest free block count %d, lowest closed block count %d%s\n", d, r.free_high,
                r.closed_low, broken ? ", more than WEAR_DELTA apart" : "");
    if (broken) ++rule_broken;
  }
  run.verify();
  env.wait_quiet(5000, run.long_wait());
  int faults = env.check_invariants();
  env.check(faults == 0, strf("%d mapping invariant faults", faults));
  env.check(mismatches == 0, strf("%d BLOCK_INFO erase counts differ from the NAND model", mismatches));

  // Leveling keeps the rule at rest; without it no block is forced and the spread grows
  int worst = watch.worst_peak();
  std::printf("erases that left a spread above the reference WEAR_DELTA + 2: %llu%s%s\n",
              (unsigned long long)watch.over_limit, watch.first_over.empty() ? "" : ", first ",
              watch.first_over.c_str());
  if (leveling) {
    env.check(moved > 0, "no cold block was erased with static wear leveling on");

    // A shortened run turned leveling off before the end, so the rule need not hold at rest
    if (!plan.shortened)
      env.check(rule_broken == 0, strf("at rest with leveling on, %d dies have a free block more than WEAR_DELTA %u "
                                       "above their least-erased closed block",
                                       rule_broken, plan.wear_delta));
  } else {
    env.check(moved == 0, strf("%d cold blocks were erased with leveling off, where no block is forced", moved));
    int under = 0;
    for (int d = 0; d < env.config.nand.dies; ++d)
      if (watch.peak(d).spread() <= int(plan.wear_delta)) ++under;

    // A run shortened with +passes only has to pass WEAR_DELTA
    if (!plan.shortened)
      env.check(worst > bound, strf("with leveling off the worst spread is %d, not above the reference %d, so the "
                                    "traffic does not show the leveling",
                                    worst, bound));
    env.check(under == 0, strf("with leveling off %d dies never passed WEAR_DELTA %u", under, plan.wear_delta));
  }
}

// Recovery time ------------------------------------------------------------------

constexpr uint32_t kRecoveryFromNand = 2;

// Recovery of a NAND filled to 90 % of the logical capacity, after a plain reset
void test_recovery_time(Env& env) {
  WearPlan unused;
  WearRun run(env, unused);
  bring_up(env);
  uint64_t percent = plusarg_number(env, "fill_percent", 90);
  uint64_t frames = env.config.logical_frames * percent / 100;
  std::printf("recovery time: %llu of %llu logical frames written (%llu %%), one line each\n",
              (unsigned long long)frames, (unsigned long long)env.config.logical_frames, (unsigned long long)percent);

  // Data never goes stale here, so collection would only move full blocks.
  // GC stays off and the host reserve is lowered to leave room for the fill.
  env.apb_write(kRegCtrl, 0);
  env.apb_write(kRegGcReserve, 2);
  env.apb_write(kRegFrameHigh, 64);
  for (uint64_t lfn = 0; lfn < frames; ++lfn) {
    env.wait_until([&] { return env.host.pending() < 32; }, run.long_wait(), "room in the host queue");
    env.host.write_random(run.id(), (lfn << 12) | ((lfn % 64) << 6), 2, env.rng, false);
    if (lfn % 10000 == 9999)
      std::printf("cycle %llu: %llu frames written, NAND %llu programs\n", (unsigned long long)env.now(),
                  (unsigned long long)(lfn + 1), (unsigned long long)env.nand.programs);
  }
  run.idle();
  env.flush(run.long_wait() * 10);
  env.wait_quiet(5000, run.long_wait() * 10);
  std::printf("cycle %llu: NAND %llu page pairs programmed, FREE_BLOCKS %u\n", (unsigned long long)env.now(),
              (unsigned long long)env.nand.programs, env.apb_read(kRegFreeBlocks));

  // Reset without power failure, then poll RECOVERY_STATUS until recovery ends
  env.reset();
  uint64_t release = env.release_cycle;
  uint64_t limit = env.config.ci_timing ? 120000000 : 40000000;
  uint64_t running_seen = 0;
  uint64_t last_running = 0;
  uint32_t state = 0;
  while (state == 0 || state == 1) {
    if (env.now() - release > limit) throw TestFailure("recovery did not end within the test's limit");
    uint64_t asked = env.now();
    state = env.apb_read(kRegRecoveryStatus) & 7;
    if (state == 1) {
      if (!running_seen) running_seen = asked;
      last_running = env.now();
    }
  }
  uint64_t ended = env.now();
  env.wait_port_open(limit);
  uint64_t open = env.now() - release;
  uint32_t cycles = env.apb_read(kRegRecoveryCycles);
  state = env.apb_read(kRegRecoveryStatus) & 7;
  std::printf("RECOVERY_CYCLES %u; cycles from reset release: recovery over at %llu, port open at %llu\n", cycles,
              (unsigned long long)(ended - release), (unsigned long long)open);
  if (running_seen)
    std::printf("RECOVERY_STATUS read 1 from %llu to %llu cycles after reset release\n",
                (unsigned long long)(running_seen - release), (unsigned long long)(last_running - release));
  env.check(state == kRecoveryFromNand, strf("RECOVERY_STATUS %u, expected %u (recovered from NAND)", state,
                                             kRecoveryFromNand));

  // Each poll is one APB read of a few cycles, so the running window seen
  // by the polls and the counter agree within two reads at either end. If
  // the bridge held the reads until recovery ended, only the upper limit
  // from reset release is known.
  constexpr uint64_t kSlack = 16;
  if (running_seen) {
    uint64_t low = last_running - running_seen;
    uint64_t high = ended - running_seen;
    env.check(cycles + kSlack >= low && cycles <= high + kSlack,
              strf("RECOVERY_CYCLES %u, the polls saw recovery running for %llu to %llu cycles (slack %llu)", cycles,
                   (unsigned long long)low, (unsigned long long)high, (unsigned long long)kSlack));
  } else {
    std::printf("note: no poll returned RECOVERY_STATUS 1, so only the upper limit is checked\n");
    env.check(cycles <= ended - release, strf("RECOVERY_CYCLES %u, recovery ended %llu cycles after reset release",
                                              cycles, (unsigned long long)(ended - release)));
  }

  // Read back every written line, and a whole frame of every 64th
  env.apply_timing_registers();
  env.apb_write(kRegCtrl, 0);
  env.apb_write(kRegGcReserve, 2);
  uint64_t checked = env.ref.checked_beats;
  for (uint64_t lfn = 0; lfn < frames; ++lfn) {
    env.wait_until([&] { return env.host.pending() < 32; }, run.long_wait(), "room in the host queue");
    if (lfn % 64 == 0)
      env.host.read(run.id(), lfn << 12, kBeatsPerFrame);
    else
      env.host.read(run.id(), (lfn << 12) | ((lfn % 64) << 6), 2);
    if (lfn % 10000 == 9999)
      std::printf("cycle %llu: %llu frames read back\n", (unsigned long long)env.now(), (unsigned long long)(lfn + 1));
  }
  run.idle();
  uint64_t beats = env.ref.checked_beats - checked;
  uint64_t want = frames * 2 + ((frames + 63) / 64) * (kBeatsPerFrame - 2);
  std::printf("cycle %llu: %llu beats read back and checked\n", (unsigned long long)env.now(),
              (unsigned long long)beats);
  env.check(beats == want,
            strf("%llu beats checked, expected %llu", (unsigned long long)beats, (unsigned long long)want));
}

TestRegistrar wear_level({"wear_level", "Static wear leveling; Registers", false,
                          [](Env& env) { wear_case(env, true); }});
TestRegistrar wear_level_off({"wear_level_off", "Static wear leveling; Registers", false,
                              [](Env& env) { wear_case(env, false); }});
TestRegistrar recovery_time({"recovery_time", "Counters; Registers; Reset", false, test_recovery_time});

}  // namespace
}  // namespace iol
