// DRAM AXI4 slave model
#pragma once

#include "pins.h"

namespace iol {

struct DramConfig {
  int latency = 40;
  // Above latency, each read draws its round trip from latency to latency_max
  int latency_max = 0;
  double ar_stall = 0.0;
  double aw_stall = 0.0;
  double w_stall = 0.0;
  double r_stall = 0.0;
  double b_stall = 0.0;
  bool out_of_order = true;
  // Chance that the next R beat comes from another due burst of another ID, taken after
  // each beat that does not end its burst
  double interleave = 0.0;
  int max_reads = 64;
  int max_writes = 16;
  int write_response_delay = 4;
};

// Error response chosen for one burst; beat -1 puts it on every R beat
struct DramFault {
  uint8_t resp = kRespOkay;
  int beat = -1;
};

// A burst that was answered with an error
struct DramErrorBurst {
  bool write;
  uint32_t id;
  uint64_t addr;
  int beats;
  uint8_t resp;
  uint64_t accepted;
};

// One read burst as the bridge saw it
struct DramRead {
  uint32_t id;
  uint64_t addr;
  int beats;
  uint64_t accepted;
  uint64_t first_valid;
};

struct DramWrite {
  uint64_t addr;
  Beat data;
  uint32_t strb;
  uint64_t cycle;
};

class DramModel {
 public:
  DramModel(const DramConfig& config, uint64_t seed);

  void cycle(AxiBus& bus, uint64_t now);
  void reset(uint64_t salt);

  // Backdoor view of memory
  Beat peek(uint64_t addr) const;
  void poke(uint64_t addr, const Beat& data, uint32_t strb = 0xffffffffu);

  DramConfig& config() { return config_; }
  bool idle() const { return reads_.empty() && writes_.empty() && responses_.empty(); }

  std::vector<std::function<void(const DramWrite&)>> snoopers;

  // Error injection: asked once per accepted burst, with the count of earlier bursts of its kind
  std::function<DramFault(bool write, uint32_t id, uint64_t addr, int beats, uint64_t index)> inject;
  std::vector<DramErrorBurst> error_bursts;
  uint64_t error_beats = 0;
  uint64_t error_writes = 0;

  // Reads with their first R valid, oldest first, up to read_log_limit of them
  std::deque<DramRead> read_log;
  size_t read_log_limit = 256;

  // Statistics of the last read bursts
  uint64_t last_read_latency = 0;
  std::deque<std::pair<uint64_t, uint64_t>> recent_reads;
  std::deque<uint32_t> recent_read_ids;
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t interleave_switches = 0;
  uint64_t reordered_reads = 0;
  uint64_t hazards = 0;
  uint64_t last_activity = 0;

 private:
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    int beats;
    int sent = 0;
    uint64_t accepted;
    uint64_t ready_at;
    uint64_t order;
    bool presented = false;
    DramFault fault;
  };
  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    int beats;
    int received = 0;
    uint8_t resp = kRespOkay;
  };
  struct Response {
    uint32_t id;
    uint64_t ready_at;
    uint8_t resp;
  };

  void check_request(const char* channel, uint32_t id, uint64_t addr, int len, int size,
                     int burst);
  std::vector<int> due_heads(uint64_t now, int* oldest) const;
  int pick_read(uint64_t now);
  bool overlaps_write(uint64_t addr, int beats) const;
  bool overlaps_read(uint64_t addr, int beats) const;

  DramConfig config_;
  Rng rng_;
  uint64_t salt_;
  std::unordered_map<uint64_t, Beat> memory_;
  std::vector<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<Response> responses_;
  int current_ = -1;
  uint64_t order_ = 0;
};

}  // namespace iol
