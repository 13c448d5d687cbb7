// Top-level test environment

#include "env.h"

#include <algorithm>

namespace iol {

namespace {

// Flops in the reset synchronizer
constexpr int kResetSyncStages = 2;

}  // namespace

TimingSet timing_set(bool ci) {
  if (ci) return TimingSet{2000, 12000, 40000, 400, 3000};
  return TimingSet{200, 1200, 4000, 40, 300};
}

Env::Env(const EnvConfig& c, std::unique_ptr<DutPort> dut)
    : config(c),
      ref(c.logical_frames),
      dram(c.dram, c.seed),
      nand(c.nand, c.seed),
      host(c.host, ref, c.seed),
      shadow(c.logical_frames),
      rng(c.seed * 7919 + 17),
      dut_(std::move(dut)),
      wall_start_(std::chrono::steady_clock::now()),
      cpu_start_(std::clock()) {
  pins.nand.resize(c.nand.channels);
  last_ = pins;
  dram.snoopers.push_back([this](const DramWrite& w) { shadow.on_dram_write(w); });
  if (!config.watchdog) config.watchdog = config.ci_timing ? 600000 : 100000;

  // Power up with reset released and assertions off
  // The reset synchronizer can start with its output low, and a two-state simulator then gives the core
  // reset no falling edge. Clock it high first so that asserting reset resets every flop at once, as the
  // level-sensitive reset does in silicon.
  dut_->enable_assertions(false);
  pins.misc.rst_n = true;
  dut_->write_inputs(pins);
  for (int edge = 0; edge < kResetSyncStages; ++edge) {
    dut_->set_clock(false);
    dut_->eval();
    dut_->set_clock(true);
    dut_->eval();
  }
  dut_->set_clock(false);
  dut_->eval();

  // Assert reset before the first checked clock edge
  pins.misc.rst_n = false;
  dut_->write_inputs(pins);
  dut_->eval();
  dut_->enable_assertions(true);
}

Env::~Env() { dut_->finish(); }

void Env::throw_if_failed() {
  if (failures().failed()) throw TestFailure(failures().first());
}

void Env::check_outputs() {
  const Pins& p = pins;

  // Nothing moves while the bridge is in reset
  if (!p.misc.rst_n && reset_seen_) {
    std::string high;
    auto note = [&high](bool level, const char* name) {
      if (level) high += std::string(high.empty() ? "" : " ") + name;
    };
    note(p.host.awready, "s_axi_awready");
    note(p.host.wready, "s_axi_wready");
    note(p.host.arready, "s_axi_arready");
    note(p.host.bvalid, "s_axi_bvalid");
    note(p.host.rvalid, "s_axi_rvalid");
    note(p.dram.awvalid, "m_axi_awvalid");
    note(p.dram.wvalid, "m_axi_wvalid");
    note(p.dram.arvalid, "m_axi_arvalid");
    note(p.dram.bready, "m_axi_bready");
    note(p.dram.rready, "m_axi_rready");
    note(p.apb.pready, "pready");
    note(p.misc.drain_done, "drain_done");
    note(p.misc.flush_ack, "flush_ack");
    for (const auto& n : p.nand) {
      note(n.cmd_valid, "nand_cmd_valid");
      note(n.cpl_ready, "nand_cpl_ready");
      note(n.wr_tvalid, "nand_wr_tvalid");
      note(n.rd_tready, "nand_rd_tready");
    }
    if (!high.empty()) {
      std::string what = strf("cycle %llu: high in reset: %s", (unsigned long long)now_, high.c_str());
      if (!warn_reset_outputs)
        failures().fail(what);
      else if (reset_warnings_++ < 4)
        std::printf("WARNING: %s\n", what.c_str());
    }
  }
  reset_seen_ = !p.misc.rst_n;
  if (!p.misc.rst_n || !last_.misc.rst_n) return;

  // Held valids keep their payload
  const Pins& q = last_;
  if (q.host.rvalid && !q.host.rready &&
      (!p.host.rvalid || p.host.rid != q.host.rid || p.host.rdata != q.host.rdata || p.host.rresp != q.host.rresp ||
       p.host.rlast != q.host.rlast))
    failures().fail(strf("cycle %llu: host R changed before its handshake", (unsigned long long)now_));
  if (q.host.bvalid && !q.host.bready && (!p.host.bvalid || p.host.bid != q.host.bid || p.host.bresp != q.host.bresp))
    failures().fail(strf("cycle %llu: host B changed before its handshake", (unsigned long long)now_));
  if (q.dram.arvalid && !q.dram.arready &&
      (!p.dram.arvalid || p.dram.araddr != q.dram.araddr || p.dram.arid != q.dram.arid || p.dram.arlen != q.dram.arlen))
    failures().fail(strf("cycle %llu: DRAM AR changed before its handshake", (unsigned long long)now_));
  if (q.dram.awvalid && !q.dram.awready &&
      (!p.dram.awvalid || p.dram.awaddr != q.dram.awaddr || p.dram.awlen != q.dram.awlen))
    failures().fail(strf("cycle %llu: DRAM AW changed before its handshake", (unsigned long long)now_));
  if (q.dram.wvalid && !q.dram.wready &&
      (!p.dram.wvalid || p.dram.wdata != q.dram.wdata || p.dram.wstrb != q.dram.wstrb || p.dram.wlast != q.dram.wlast))
    failures().fail(strf("cycle %llu: DRAM W changed before its handshake (valid %d, strobes %08x to %08x, last %d to %d)",
                         (unsigned long long)now_, p.dram.wvalid, q.dram.wstrb, p.dram.wstrb, q.dram.wlast, p.dram.wlast));
  for (size_t c = 0; c < p.nand.size(); ++c) {
    const NandBus& a = q.nand[c];
    const NandBus& b = p.nand[c];
    if (a.cmd_valid && !a.cmd_ready && (!b.cmd_valid || b.cmd_data != a.cmd_data))
      failures().fail(strf("cycle %llu: NAND %zu command changed before its handshake", (unsigned long long)now_, c));
    if (a.wr_tvalid && !a.wr_tready &&
        (!b.wr_tvalid || b.wr_tdata != a.wr_tdata || b.wr_tlast != a.wr_tlast || b.wr_tuser != a.wr_tuser))
      failures().fail(strf("cycle %llu: NAND %zu program data changed before its handshake", (unsigned long long)now_, c));
  }

  // No host transfer is taken once power failure is seen
  if (power_fail_cycle && now_ >= power_fail_cycle + 4 &&
      ((p.host.awready && p.host.awvalid) || (p.host.arready && p.host.arvalid) || (p.host.wready && p.host.wvalid)))
    failures().fail(strf("cycle %llu: host transfer accepted %llu cycles after power_fail", (unsigned long long)now_,
                         (unsigned long long)(now_ - power_fail_cycle)));
}

void Env::step() {
  // Sample the settled outputs of this cycle
  dut_->read_outputs(pins);
  check_outputs();
  last_ = pins;
  for (auto& monitor : monitors) monitor(now_);

  // Rising edge, then the models take the handshakes
  dut_->set_clock(true);
  dut_->eval();
  host.cycle(pins.host, now_);
  dram.cycle(pins.dram, now_);
  nand.cycle(pins.nand, now_);
  apb_cycle();

  // Track the flush and drain handshakes
  if (pins.misc.flush_req && !flush_req_driven_) ref.flush_begin();
  flush_req_driven_ = pins.misc.flush_req;
  bool ack = pins.misc.rst_n && pins.misc.flush_ack;
  if (ack && !flush_ack_seen_) {
    if (!last_.misc.flush_req)
      failures().fail(strf("cycle %llu: flush_ack rose while flush_req was low", (unsigned long long)now_));
    ref.flush_end();
  }
  if (!ack && flush_ack_seen_ && pins.misc.rst_n && last_.misc.flush_req)
    failures().fail(strf("cycle %llu: flush_ack fell while flush_req was still high", (unsigned long long)now_));
  flush_ack_seen_ = ack;
  if (pins.misc.rst_n && pins.misc.drain_done && !drain_seen_) {
    drain_seen_ = true;
    drain_done_cycle = now_;
  }
  if (drain_seen_ && pins.misc.rst_n && !pins.misc.drain_done)
    failures().fail(strf("cycle %llu: drain_done fell before reset", (unsigned long long)now_));
  if (power_fail_cycle && !pins.misc.power_fail) power_fail_cycle = 0;

  // Cycle watchdog on host requests
  // Requests that wait for recovery to open the port are not stalled
  bool waiting = !host.idle() && pins.misc.rst_n && port_open && !power_fail_cycle;
  if (!waiting) host.last_progress = now_;
  if (waiting && now_ - host.last_progress > config.watchdog)
    failures().fail(strf("watchdog: no host progress for %llu cycles (%d reads, %d writes outstanding, %zu queued)",
                         (unsigned long long)config.watchdog, host.outstanding_reads(), host.outstanding_writes(),
                         host.pending()));

  dut_->write_inputs(pins);
  dut_->set_clock(false);
  dut_->eval();
  if (dut_->got_error())
    failures().fail(strf("cycle %llu: assertion or $error in the design (message above)", (unsigned long long)now_));
  ++now_;

  if (config.progress_every && now_ % config.progress_every == 0)
    std::printf("cycle %llu: %llu reads, %llu writes done, %d outstanding, NAND %llu reads %llu programs %llu erases\n",
                (unsigned long long)now_, (unsigned long long)host.reads_done, (unsigned long long)host.writes_done,
                host.outstanding(), (unsigned long long)nand.reads, (unsigned long long)nand.programs,
                (unsigned long long)nand.erases);
  if (failures().failed()) throw TestFailure(failures().first());
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Env::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = now_;
  while (!done()) {
    if (now_ - start >= limit)
      throw TestFailure(strf("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what.c_str()));
    step();
  }
}

void Env::reset(const std::function<void()>& at_release) {
  // Assert reset at once, then drop everything in flight on every port
  pins.misc.rst_n = false;
  dut_->write_inputs(pins);
  dut_->eval();
  ++resets;
  if (drain_seen_)
    ref.reset_after_drain();
  else
    ref.reset_lost();
  if (now_ > 0) shadow.invalidate("the mapping is rebuilt by recovery after a reset");
  host.reset();
  host.halt(false);
  dram.reset(config.seed + resets * 1000003);
  nand.reset();
  pins.misc.rst_n = false;
  pins.misc.power_fail = false;
  pins.misc.flush_req = false;
  pins.apb = ApbBus();
  apb_phase_ = 0;
  pins.host.awvalid = pins.host.wvalid = pins.host.arvalid = false;
  for (auto& n : pins.nand) n.cpl_valid = n.rd_tvalid = false;
  pins.dram.rvalid = pins.dram.bvalid = false;
  power_fail_cycle = 0;
  drain_seen_ = false;
  drain_done_cycle = 0;
  flush_ack_seen_ = false;
  port_open = false;
  dut_->write_inputs(pins);
  dut_->eval();
  last_ = pins;
  run(config.reset_cycles);
  pins.misc.rst_n = true;
  release_cycle = now_;
  if (at_release) at_release();
}

void Env::wait_port_open(uint64_t limit) {
  uint64_t start = now_;
  if (!limit) limit = config.ci_timing ? 12000000 : 2000000;

  // Diagnostic mode: carry on once the NAND has been quiet for a while
  if (open_by_quiet) {
    wait_quiet(5000, limit);
    port_open = true;
    std::printf("cycle %llu: NAND quiet, STATUS %08x, going on without the open bit\n", (unsigned long long)now_,
                apb_read(kRegStatus));
    return;
  }
  // PREADY stays low until recovery ends, so the first read returns at its end
  apb_limit_ = limit;
  while (true) {
    uint32_t status = apb_read(kRegStatus);
    if (status & 1) break;
    if (now_ - start > limit) {
      apb_limit_ = 1000000;
      throw TestFailure(strf("host port not open %llu cycles after reset (STATUS %08x)", (unsigned long long)limit, status));
    }
    run(8);
  }
  apb_limit_ = 1000000;
  port_open = true;
  last_recovery = now_ - release_cycle;
  worst_recovery = std::max(worst_recovery, last_recovery);
  ++recoveries;
  std::printf("cycle %llu: host port open, recovery took %llu cycles from reset release\n", (unsigned long long)now_,
              (unsigned long long)last_recovery);
}

void Env::apb_cycle() {
  // Advance the transfer on the sampled PREADY. Phase 4 lets the setup phase
  // reach the design for one cycle before PENABLE rises.
  if (apb_phase_ == 4) {
    apb_phase_ = 1;
  } else if (apb_phase_ == 1) {
    pins.apb.penable = true;
    apb_phase_ = 2;
  } else if (apb_phase_ == 2) {
    if (pins.apb.pready) {
      apb_rdata_ = pins.apb.prdata;
      apb_error_ = pins.apb.pslverr;
      pins.apb.psel = false;
      pins.apb.penable = false;
      pins.apb.pwrite = false;
      apb_phase_ = 3;
    } else {
      ++apb_waits_;
    }
  }
}

void Env::apb_transfer(bool write, uint32_t addr, uint32_t value, uint32_t strb, uint32_t* data, bool* error) {
  pins.apb.psel = true;
  pins.apb.penable = false;
  pins.apb.pwrite = write;
  pins.apb.paddr = addr;
  pins.apb.pwdata = write ? value : 0;
  pins.apb.pstrb = write ? strb : 0;
  apb_phase_ = 4;
  apb_waits_ = 0;
  uint64_t start = now_;
  while (apb_phase_ != 3) {
    if (now_ - start > apb_limit_)
      throw TestFailure(strf("APB %s of %03x never completed", write ? "write" : "read", addr));
    step();
  }
  apb_phase_ = 0;
  if (port_open && apb_waits_) {
    apb_wait_states += apb_waits_;
    failures().fail(strf("APB %s of %03x took %llu wait states", write ? "write" : "read", addr,
                         (unsigned long long)apb_waits_));
  }
  if (data) *data = apb_rdata_;
  if (error) *error = apb_error_;
}

uint32_t Env::apb_read(uint32_t addr, bool* error) {
  uint32_t value = 0;
  apb_transfer(false, addr, 0, 0, &value, error);
  return value;
}

void Env::apb_write(uint32_t addr, uint32_t value, uint32_t strb, bool* error) {
  apb_transfer(true, addr, value, strb, nullptr, error);
}

Env::ApbResult Env::apb_access(bool write, uint32_t addr, uint32_t value, uint32_t strb) {
  ApbResult result;
  apb_transfer(write, addr, value, strb, &result.data, &result.error);
  result.waits = apb_waits_;
  result.done = now_;
  return result;
}

void Env::apply_timing_registers() {
  // The minimum resumed run scales with the NAND timings
  TimingSet t = timing_set(config.ci_timing);
  apb_write(kRegMinRun, uint32_t(t.min_run));
  if (drain_frames_) set_drain_budget(drain_frames_);
}

uint64_t Env::line_budget_max(uint64_t frames, uint64_t t_program) {
  // Image frames of 56 lines, eight to a page pair of 1,040 cycles
  uint64_t pairs = (((frames + 127) / 128 + 1) * t_program + 3000) / 1040 - 1;
  return 56 * (8 * pairs - 1);
}

void Env::set_drain_budget(uint64_t frames) {
  // Cleaning starts at seven eighths of each budget, the ratio of the reset values
  // Size the line budget for the NAND model's present tPROG, which a test may have lengthened.
  // A budget for the shorter tPROG set at a reset falls below the dirty lines the reload brings
  // back, and host writes to clean lines would then wait for cleaning at the longer tPROG.
  uint64_t lines = line_budget_max(frames, config.nand.t_program);
  drain_frames_ = frames;
  apb_write(kRegFrameBudget, uint32_t(frames));
  apb_write(kRegFrameHigh, uint32_t(frames * 7 / 8));
  apb_write(kRegLineBudget, uint32_t(lines));
  apb_write(kRegLineHigh, uint32_t(lines * 7 / 8));
  std::printf("cycle %llu: dirty budgets %llu frames and %llu lines\n", (unsigned long long)now_,
              (unsigned long long)frames, (unsigned long long)lines);
}

uint64_t Env::drain_bound() const {
  uint64_t frames = drain_frames_ ? drain_frames_ : 4096;
  return ((frames + 127) / 128 + 2) * timing_set(config.ci_timing).t_program + 5000;
}

uint64_t Env::flush(uint64_t limit) {
  uint64_t start = now_;
  pins.misc.flush_req = true;
  wait_until([this] { return pins.misc.flush_ack; }, limit, "flush_ack");
  uint64_t took = now_ - start;
  pins.misc.flush_req = false;
  wait_until([this] { return !pins.misc.flush_ack; }, 1000, "flush_ack to fall");
  std::printf("cycle %llu: flush took %llu cycles\n", (unsigned long long)now_, (unsigned long long)took);
  return took;
}

void Env::raise_power_fail() {
  pins.misc.power_fail = true;
  power_fail_cycle = now_ + 1;
  host.halt(true);
}

uint64_t Env::wait_drain(uint64_t limit) {
  uint64_t start = power_fail_cycle ? power_fail_cycle : now_;
  wait_until([this] { return pins.misc.drain_done; }, limit, "drain_done");
  return now_ - start;
}

void Env::wait_host_idle(uint64_t limit) { wait_until([this] { return host.idle(); }, limit, "host requests to finish"); }

void Env::wait_quiet(uint64_t quiet, uint64_t limit) {
  uint64_t start = now_;
  while (true) {
    bool idle = host.idle() && !nand.busy() && dram.idle();
    uint64_t last = std::max(nand.last_activity, dram.last_activity);
    if (idle && now_ - last >= quiet) return;
    if (now_ - start > limit) throw TestFailure(strf("bridge not quiet after %llu cycles", (unsigned long long)limit));
    step();
  }
}

int Env::check_invariants(bool with_block_counts) {
  if (!shadow.valid()) {
    std::printf("note: mapping invariants not checked: %s\n", shadow.why().c_str());
    return 0;
  }
  int faults = shadow.check_homes(nand);
  std::printf("cycle %llu: %zu mapped frames from %llu journal entries, %d home faults\n", (unsigned long long)now_,
              shadow.mapped(), (unsigned long long)shadow.entries(), faults);
  if (!with_block_counts) return faults;

  // Compare every block's valid count with the shadow mapping
  auto counts = shadow.block_counts();
  int mismatches = 0;
  for (int die = 0; die < config.nand.dies; ++die)
    for (int block = 0; block < config.nand.blocks; ++block) {
      uint32_t key = (uint32_t(die) << 11) | uint32_t(block);
      apb_write(kRegBlockSelect, key);
      run(16);
      uint32_t info = apb_read(kRegBlockInfo);
      int want = counts.count(key) ? counts[key] : 0;
      int got = int(info & 0xffff);
      if (got != want) {
        if (++mismatches <= 8)
          failures().invariant(strf("block d%d/b%d valid count %d, shadow mapping has %d", die, block, got, want));
      }
    }
  std::printf("cycle %llu: block valid counts checked, %d mismatches\n", (unsigned long long)now_, mismatches);
  return faults + mismatches;
}

void Env::summary() {
  std::printf("summary: %llu cycles, %llu reads (%llu beats), %llu writes, %llu same-cycle AR/AW, "
              "%llu poisoned read beats, %llu SLVERR writes\n",
              (unsigned long long)now_, (unsigned long long)host.reads_done, (unsigned long long)host.read_beats,
              (unsigned long long)host.writes_done, (unsigned long long)host.same_cycle_pairs,
              (unsigned long long)ref.slverr_reads, (unsigned long long)ref.slverr_writes);
  std::printf("summary: DRAM %llu read and %llu write bursts, %llu overlapping; NAND %llu reads (%llu host, %llu "
              "uncorrectable), %llu programs (%llu failed), %llu erases (%llu failed), %llu suspends\n",
              (unsigned long long)dram.read_bursts, (unsigned long long)dram.write_bursts,
              (unsigned long long)dram.hazards, (unsigned long long)nand.reads, (unsigned long long)nand.host_reads,
              (unsigned long long)nand.uncorrectable_reads, (unsigned long long)nand.programs,
              (unsigned long long)nand.program_failures, (unsigned long long)nand.erases,
              (unsigned long long)nand.erase_failures, (unsigned long long)nand.suspends);

  // Report the simulation speed
  double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start_).count();
  double cpu = double(std::clock() - cpu_start_) / CLOCKS_PER_SEC;
  std::printf("summary: %llu cycles in %.1f s of wall time and %.1f s of CPU time, %.0f cycles per CPU second\n",
              (unsigned long long)now_, wall, cpu, cpu > 0 ? double(now_) / cpu : 0.0);
}

}  // namespace iol
