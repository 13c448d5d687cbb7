// Host memory reference model
#pragma once

#include "common.h"

namespace iol {

// One line value with unknown bytes and beats that may read as poisoned
struct LineVal {
  uint8_t b[kLineBytes];
  uint64_t unknown = 0;
  uint8_t suspect = 0;
  bool operator==(const LineVal& o) const {
    return unknown == o.unknown && suspect == o.suspect && std::memcmp(b, o.b, kLineBytes) == 0;
  }
};

// A host burst as issued
struct HostBurst {
  uint64_t uid = 0;
  bool write = false;
  uint32_t id = 0;
  uint64_t addr = 0;
  int beats = 1;
  int size = 5;
  int burst = kBurstIncr;
  std::vector<Beat> data;
  std::vector<uint32_t> strb;
};

// What a read may return, captured at its ordering point
struct ReadExpect {
  uint64_t uid = 0;
  uint8_t error = kRespOkay;
  std::vector<uint64_t> beat_addr;
  std::unordered_map<uint64_t, std::vector<LineVal>> lines;
  std::unordered_map<uint64_t, uint64_t> line_writes;
  int poisoned_beats = 0;
};

class RefModel {
 public:
  explicit RefModel(uint64_t logical_frames) : logical_frames_(logical_frames) {}

  static std::vector<uint64_t> beat_addresses(uint64_t addr, int beats, int size, int burst);
  uint8_t burst_error(const HostBurst& burst) const;
  bool out_of_range(uint64_t addr) const;

  // Ordering points and responses
  void write_op(const HostBurst& burst, uint64_t now);
  void write_ack(uint64_t uid, uint8_t resp);
  ReadExpect read_op(const HostBurst& burst, uint64_t now);
  void read_beat(ReadExpect& expect, int index, const Beat& data, uint8_t resp);

  // Persistence events
  void flush_begin();
  void flush_end();
  void reset_lost();
  void reset_after_drain();

  // Fault bookkeeping
  void mark_suspect_frame(uint64_t lfn);
  void mark_suspect_lines(uint64_t lfn, uint64_t line_mask);

  // Single-value view of a beat, for tests that build expectations
  Beat value(uint64_t addr) const;
  int candidates(uint64_t addr) const;
  size_t tracked_lines() const { return lines_.size(); }
  uint64_t unexpected = 0;
  uint64_t slverr_reads = 0;
  uint64_t slverr_writes = 0;
  uint64_t checked_beats = 0;

 private:
  // One write's bytes in a line, kept to replay a persistence point
  struct LineDelta {
    uint64_t mask = 0;
    uint8_t b[kLineBytes];
  };
  struct Group {
    uint64_t uid;
    std::vector<LineVal> vals;
    LineDelta delta;
  };
  struct LineRec {
    std::vector<LineVal> cur;
    std::vector<Group> hist;
    uint64_t writes = 0;
    uint64_t pre_cycle = ~0ull;
    std::vector<LineVal> pre;
  };
  struct PartialBeat {
    uint64_t line;
    int half;
    uint32_t strb;
  };
  struct WriteInfo {
    uint8_t error = kRespOkay;
    std::vector<PartialBeat> partial_suspect;
  };

  LineRec& line(uint64_t index);
  static void dedup(std::vector<LineVal>& v);
  static bool apply_delta(LineVal& v, const LineDelta& d);
  bool durable_values(const LineRec& rec, const std::unordered_set<uint64_t>& unacked, size_t* first_unacked,
                      std::vector<LineVal>* out) const;
  void cut_history(const std::unordered_set<uint64_t>& unacked);

  uint64_t logical_frames_;
  std::unordered_map<uint64_t, LineRec> lines_;
  std::unordered_set<uint64_t> history_lines_;
  std::unordered_map<uint64_t, WriteInfo> writes_;
  std::unordered_set<uint64_t> unacked_;
  std::unordered_map<uint64_t, std::pair<size_t, std::vector<LineVal>>> pending_cut_;
  bool flush_pending_ = false;

 public:
  // Lines whose unacknowledged writes were too many to replay exactly
  uint64_t replay_fallbacks = 0;
};

}  // namespace iol
