// Top-level test environment
#pragma once

#include <chrono>
#include <ctime>

#include "dram_model.h"
#include "dut.h"
#include "host_master.h"
#include "nand_model.h"
#include "ref_model.h"
#include "shadow_map.h"

namespace iol {

struct EnvConfig {
  uint64_t seed = 1;
  bool ci_timing = false;
  uint64_t watchdog = 0;
  uint64_t logical_frames = 115343;
  int sets = 64;
  uint64_t progress_every = 200000;
  int reset_cycles = 10;
  DramConfig dram;
  NandConfig nand;
  HostConfig host;
  std::map<std::string, std::string> plusargs;
};

// Register values the fast NAND timings need
struct TimingSet {
  uint64_t t_read, t_program, t_erase, t_suspend, min_run;
};
TimingSet timing_set(bool ci);

class Env {
 public:
  Env(const EnvConfig& config, std::unique_ptr<DutPort> dut);
  ~Env();

  // Cycle control
  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t now() const { return now_; }

  // Resets and power
  void reset(const std::function<void()>& at_release = nullptr);
  void wait_port_open(uint64_t limit = 0);
  uint64_t flush(uint64_t limit);
  void raise_power_fail();
  uint64_t wait_drain(uint64_t limit);

  // Dirty budgets for the drain bound, kept across resets once set
  static uint64_t line_budget_max(uint64_t frames, uint64_t t_program);
  void set_drain_budget(uint64_t frames);
  uint64_t drain_bound() const;
  uint64_t drain_frames() const { return drain_frames_; }

  // APB transfers, blocking
  uint32_t apb_read(uint32_t addr, bool* error = nullptr);
  void apb_write(uint32_t addr, uint32_t value, uint32_t strb = 0xf, bool* error = nullptr);
  void apply_timing_registers();

  // APB transfer whose setup phase reaches the design in the coming cycle, also
  // while the bridge leaves reset, with the wait states it took
  struct ApbResult {
    uint32_t data = 0;
    bool error = false;
    uint64_t waits = 0;
    uint64_t done = 0;
  };
  ApbResult apb_access(bool write, uint32_t addr, uint32_t value = 0, uint32_t strb = 0xf);

  // Traffic helpers
  void wait_host_idle(uint64_t limit);
  void wait_quiet(uint64_t quiet, uint64_t limit);
  int check_invariants(bool with_block_counts = true);

  void check(bool ok, const std::string& what) {
    if (!ok) failures().fail(what);
  }
  void throw_if_failed();
  void summary();

  EnvConfig config;
  Pins pins;
  RefModel ref;
  DramModel dram;
  NandModel nand;
  HostMaster host;
  ShadowMap shadow;
  Rng rng;

  bool port_open = false;
  uint64_t release_cycle = 0;
  uint64_t last_recovery = 0;
  uint64_t worst_recovery = 0;
  uint64_t recoveries = 0;
  uint64_t power_fail_cycle = 0;
  uint64_t drain_done_cycle = 0;
  uint64_t apb_wait_states = 0;
  uint64_t resets = 0;
  bool warn_reset_outputs = false;
  bool open_by_quiet = false;

  // Called every cycle with the settled outputs, before the models take the edge
  std::vector<std::function<void(uint64_t now)>> monitors;

 private:
  void check_outputs();
  void apb_cycle();
  void apb_transfer(bool write, uint32_t addr, uint32_t value, uint32_t strb, uint32_t* data, bool* error);

  // APB transfer in progress: 0 idle, 1 setup, 2 access, 3 done
  int apb_phase_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
  uint64_t apb_waits_ = 0;

  std::unique_ptr<DutPort> dut_;
  uint64_t now_ = 0;
  bool flush_req_driven_ = false;
  bool flush_ack_seen_ = false;
  bool drain_seen_ = false;
  bool reset_seen_ = false;
  uint64_t drain_frames_ = 0;
  uint64_t apb_limit_ = 1000000;
  uint64_t reset_warnings_ = 0;
  Pins last_;
  std::chrono::steady_clock::time_point wall_start_;
  std::clock_t cpu_start_ = 0;
};

}  // namespace iol
