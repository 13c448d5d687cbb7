// NAND channel and die model
#pragma once

#include "pins.h"

namespace iol {

struct NandConfig {
  int dies = 16;
  int channels = 4;
  int blocks = 32;
  int pages = 32;
  uint64_t t_read = 2000;
  uint64_t t_program = 12000;
  uint64_t t_erase = 40000;
  uint64_t t_suspend = 400;
  uint64_t min_run = 3000;
  int queue_depth = 16;
  double cmd_stall = 0.0;
  double cpl_stall = 0.0;
  double wr_stall = 0.0;
  double rd_gap = 0.0;
  bool start_erased = true;
};

// One read packet offered on a channel, or one command taken from a queue
struct NandPacketView {
  int channel;
  int die;
  int block;
  int page;
  int frame;
  int retry;
  bool host;
  bool uncorrectable;
  int tag;
  bool first_of_read;
  int uncorrectable_frames;
};
struct NandCommandView {
  int channel;
  int op;
  int die;
  int block;
  int page;
  int frame_mask;
  int retry;
  bool host;
  int tag;
};

// Spare fields of one stored frame
struct FrameInfo {
  uint32_t lfn;
  uint64_t seq;
  uint8_t type;
  uint64_t program_cycle;
};

class NandModel {
 public:
  NandModel(const NandConfig& config, uint64_t seed);

  void cycle(std::vector<NandBus>& buses, uint64_t now);
  void reset();

  // Fault injection
  void set_read_fault(uint32_t pfa, int good_level) { read_fault_[pfa] = good_level; }
  void clear_read_fault(uint32_t pfa) { read_fault_.erase(pfa); }
  void arm_lfn_fault(uint32_t lfn, int good_level) { lfn_fault_[lfn] = good_level; }
  void fail_program(int die, int block, int page) { program_fail_.insert(page_key(die, block, page)); }
  void fail_next_programs(int die, int count) { program_fail_next_[die] += count; }
  void fail_erase(int die, int block) { erase_fail_.insert(block_key(die, block)); }
  void set_factory_bad(int die, int block) { block_state(die, block).factory_bad = true; }
  // Fail the next programs on a die whose frame 0 carries this page type
  void fail_programs_of_type(int die, uint8_t type, int count) { program_fail_type_[{die, type}] += count; }

  // Hold every channel's read stream before the first packet of its next read; the
  // packets of reads already begun go on
  bool hold_reads = false;
  bool reads_streaming() const;

  // Backdoor views
  const FrameInfo* frame_info(uint32_t pfa) const;
  // Stored packet of a programmed frame, spare beats first, or null
  const std::vector<Beat>* frame_packet(uint32_t pfa) const {
    auto it = frames_.find(pfa);
    return it == frames_.end() ? nullptr : it->second.get();
  }
  bool page_programmed(int die, int block, int page) const;
  int erase_count(int die, int block) const;
  int erases_since_reset(int die, int block) const;
  int read_fault_level(uint32_t pfa) const;
  bool busy() const;
  int suspended_programs() const;
  int background_reads() const;
  std::vector<uint32_t> frames_of_type(uint8_t type) const;

  const NandConfig& config() const { return config_; }
  NandConfig& mutable_config() { return config_; }

  uint64_t programs = 0;
  uint64_t program_failures = 0;
  uint64_t erases = 0;
  uint64_t erase_failures = 0;
  uint64_t reads = 0;
  uint64_t host_reads = 0;
  uint64_t uncorrectable_reads = 0;
  uint64_t suspends = 0;
  uint64_t resumes = 0;
  uint64_t order_violations = 0;
  uint64_t reclaim_erases = 0;
  uint64_t interrupted = 0;
  uint64_t last_activity = 0;
  std::vector<std::pair<uint32_t, uint64_t>> lfn_faults_applied;
  std::set<std::pair<int, int>> failed_erase_blocks;
  std::set<std::pair<int, int>> failed_program_blocks;

  // Called when a host-class read command is accepted or completes
  std::function<void(int die, int tag, uint64_t now)> on_host_read_issue;
  std::function<void(int die, int tag, uint64_t now)> on_read_complete;

  // Called for every command taken, for every read packet when it is first offered and
  // when its first beat is taken, and for every program when its array time ends
  std::function<void(const NandCommandView& command, uint64_t now)> on_command;
  std::function<void(const NandPacketView& packet, uint64_t now)> on_packet_offer;
  std::function<void(const NandPacketView& packet, uint64_t now)> on_packet_first_beat;
  std::function<void(int die, int block, int page, uint8_t type, bool failed, uint64_t now)> on_program_done;

  // Resumed runs of programs and erases that ended in a new suspend
  uint64_t resumed_runs_suspended = 0;
  uint64_t shortest_resumed_run = ~0ull;

 private:
  struct ProgramBuffer {
    int tag;
    std::vector<Beat> beats;
    int received = 0;
    bool complete = false;
  };
  struct Command {
    uint64_t word = 0;
    int op = 0;
    int die = 0;
    int block = 0;
    int page = 0;
    int planes = 0;
    int frame_mask = 0;
    int retry = 0;
    bool host = false;
    int tag = 0;
    uint64_t arrival = 0;
    std::shared_ptr<ProgramBuffer> data;
    bool will_fail = false;
  };
  struct ReadOut {
    Command cmd;
    std::vector<int> frames;
    std::vector<std::vector<Beat>> packets;
    std::vector<bool> uncorrectable;
    size_t next = 0;
    bool any_uncorrectable = false;
    uint64_t ready = 0;
  };
  struct BlockState {
    bool factory_bad = false;
    bool erased = true;
    int last_page = -1;
    std::vector<uint8_t> programmed;
    int erase_count = 0;
  };
  struct Die {
    std::deque<Command> queue;
    bool has_active = false;
    Command active;
    uint64_t end = 0;
    bool suspending = false;
    uint64_t suspend_done = 0;
    Command suspend_cmd;
    bool has_suspended = false;
    Command suspended;
    uint64_t remaining = 0;
    bool resumed = false;
    uint64_t resume_start = 0;
    std::deque<ReadOut> out;
    bool last_pass = false;
    bool last_fail = false;
    bool last_uncorr = false;
  };
  struct Channel {
    std::deque<uint32_t> completions;
    std::deque<std::shared_ptr<ProgramBuffer>> program_order;
    int current_die = -1;
    int beat = 0;
  };

  static uint64_t page_key(int die, int block, int page) {
    return (uint64_t(die) << 32) | (uint64_t(block) << 16) | uint64_t(page);
  }
  static uint64_t block_key(int die, int block) { return (uint64_t(die) << 16) | uint64_t(block); }
  BlockState& block_state(int die, int block);
  const BlockState* find_block(int die, int block) const;

  void accept_command(int channel, uint64_t word, uint64_t now);
  void step_die(int die, uint64_t now);
  void finish_active(int die, uint64_t now);
  void start_program(Die& d, Command& cmd, uint64_t now);
  void complete(int die, const Command& cmd, bool pass, bool fail, bool uncorr, bool suspended,
                int state);
  int die_state(const Die& d) const;
  ReadOut build_read(const Command& cmd, uint64_t now);
  NandPacketView packet_view(int channel, const ReadOut& out) const;
  int queued(int channel) const;

  NandConfig config_;
  Rng rng_;
  std::vector<Die> dies_;
  std::vector<Channel> channels_;
  std::unordered_map<uint64_t, BlockState> blocks_;
  std::unordered_map<uint32_t, std::shared_ptr<std::vector<Beat>>> frames_;
  std::unordered_map<uint32_t, FrameInfo> info_;
  std::unordered_set<uint32_t> garbage_;
  std::unordered_map<uint32_t, int> read_fault_;
  std::unordered_map<uint32_t, int> lfn_fault_;
  std::unordered_set<uint64_t> program_fail_;
  std::unordered_map<int, int> program_fail_next_;
  std::map<std::pair<int, uint8_t>, int> program_fail_type_;
  std::unordered_set<uint64_t> erase_fail_;

  // Erase commands finished per block since the last reset, passed or failed
  std::unordered_map<uint64_t, int> erases_since_reset_;
};

}  // namespace iol
