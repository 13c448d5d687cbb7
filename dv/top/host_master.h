// Host AXI4 master
#pragma once

#include "pins.h"
#include "ref_model.h"

namespace iol {

struct HostConfig {
  int max_reads = 64;
  int max_writes = 64;
  double ar_gap = 0.0;
  double aw_gap = 0.0;
  double w_gap = 0.0;
  double r_stall = 0.0;
  double b_stall = 0.0;
  bool early_w = false;
};

struct HostTxn {
  HostBurst burst;
  ReadExpect expect;
  uint64_t submitted = 0;
  uint64_t ordered = 0;
  uint64_t first_valid = 0;
  uint64_t done = 0;
  int beats_done = 0;
  bool aw_done = false;
  int w_sent = 0;
  uint8_t bresp = 0;
  int slverr_beats = 0;
  std::vector<uint8_t> rresp;
};

class HostMaster {
 public:
  HostMaster(const HostConfig& config, RefModel& ref, uint64_t seed);

  std::shared_ptr<HostTxn> read(uint32_t id, uint64_t addr, int beats, int burst = kBurstIncr, int size = 5);
  std::shared_ptr<HostTxn> write(uint32_t id, uint64_t addr, const std::vector<Beat>& data,
                                 const std::vector<uint32_t>& strb, int burst = kBurstIncr, int size = 5);
  std::shared_ptr<HostTxn> write_random(uint32_t id, uint64_t addr, int beats, Rng& rng, bool partial,
                                        int burst = kBurstIncr);

  void cycle(AxiBus& bus, uint64_t now);
  void reset();
  void halt(bool on) { halted_ = on; }

  bool idle() const {
    return pending_reads_.empty() && pending_writes_.empty() && !ar_current_ && !aw_current_ && write_data_.empty() &&
           outstanding() == 0;
  }
  int outstanding() const { return outstanding_reads_ + outstanding_writes_; }
  int outstanding_reads() const { return outstanding_reads_; }
  int outstanding_writes() const { return outstanding_writes_; }
  size_t pending() const {
    return pending_reads_.size() + pending_writes_.size() + (ar_current_ ? 1 : 0) + (aw_current_ ? 1 : 0);
  }

  HostConfig& config() { return config_; }

  std::function<void(HostTxn&)> on_read_done;
  std::function<void(HostTxn&)> on_write_done;

  uint64_t last_progress = 0;
  uint64_t reads_done = 0;
  uint64_t writes_done = 0;
  uint64_t read_beats = 0;
  uint64_t same_cycle_pairs = 0;

 private:
  HostConfig config_;
  RefModel& ref_;
  Rng rng_;
  uint64_t next_uid_ = 1;
  bool halted_ = false;
  std::deque<std::shared_ptr<HostTxn>> pending_reads_;
  std::deque<std::shared_ptr<HostTxn>> pending_writes_;
  std::deque<std::shared_ptr<HostTxn>> write_data_;
  std::unordered_map<uint32_t, std::deque<std::shared_ptr<HostTxn>>> reads_by_id_;
  std::unordered_map<uint32_t, std::deque<std::shared_ptr<HostTxn>>> writes_by_id_;
  std::shared_ptr<HostTxn> ar_current_;
  std::shared_ptr<HostTxn> aw_current_;
  int outstanding_reads_ = 0;
  int outstanding_writes_ = 0;
};

}  // namespace iol
