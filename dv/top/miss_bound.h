// Read-miss bound check
#pragma once

#include <algorithm>

#include "env.h"

namespace iol {

// The reads ahead of a miss are the host-class NAND reads of its die that the
// bridge held or had sent when the miss's AR was accepted, and that had not
// finished by then. A NAND read is held from the AR of the oldest open host
// read of one of its frames. A read that no open host read explains (a fill
// for a partial write, or a read of a stale home) is held from its command.
// Every read is judged once the traffic is over, because a read held ahead of
// a miss can reach the NAND port after the miss has finished.
class MissBoundCheck {
 public:
  explicit MissBoundCheck(Env& env) : env_(env), state_(std::make_shared<State>()) {
    state_->dies = env.config.nand.dies;
    state_->by_die.resize(size_t(env.config.nand.dies));
    auto state = state_;
    Env* e = &env;
    env.monitors.push_back([state, e](uint64_t now) {
      if (state->active) state->sample(*e, now);
    });
    env.host.on_read_done = [state](HostTxn& t) {
      if (state->active) state->take(t);
    };
  }
  ~MissBoundCheck() {
    state_->active = false;
    env_.host.on_read_done = nullptr;
  }

  uint64_t checked = 0;
  uint64_t misses = 0;
  uint64_t over = 0;
  uint64_t worst = 0;
  uint64_t worst_bound = 0;
  uint64_t worst_q = 0;
  uint64_t unexplained = 0;
  std::map<uint64_t, uint64_t> q_histogram;

  // Judge every read finished so far against its bound
  void finish() {
    TimingSet ts = timing_set(env_.config.ci_timing);
    State& s = *state_;
    unexplained = s.unexplained;
    for (const HostRecord& h : s.host) {
      ++checked;
      int die = -1;
      uint64_t first_issue = ~0ull;
      for (int d = 0; d < s.dies; ++d) {
        auto [begin, end] = window(d, h);
        for (size_t i = begin; i < end; ++i) {
          const NandRecord& r = s.by_die[size_t(d)][i];
          if (serves(r, h) && r.issued < first_issue) {
            first_issue = r.issued;
            die = d;
          }
        }
      }
      uint64_t q = 0;
      if (die >= 0) {
        ++misses;
        auto [begin, end] = window(die, h);
        for (size_t i = begin; i < end; ++i) {
          const NandRecord& r = s.by_die[size_t(die)][i];
          if (!serves(r, h) && r.origin < h.ordered && (!r.completed || r.completed > h.ordered)) ++q;
        }
        ++q_histogram[q];
      }
      uint64_t bound = ts.t_read * (1 + q) + ts.t_suspend + ts.min_run + 1500;
      uint64_t latency = h.done - h.ordered;
      if (latency > worst) {
        worst = latency;
        worst_bound = bound;
        worst_q = q;
      }
      if (latency > bound) {
        std::string what = strf("read of LFN %llu accepted at cycle %llu took %llu cycles, bound %llu with %llu host "
                                "reads ahead on die %d",
                                (unsigned long long)h.first_lfn, (unsigned long long)h.ordered,
                                (unsigned long long)latency, (unsigned long long)bound, (unsigned long long)q, die);
        if (++over <= 10) std::printf("%s\n", what.c_str());
        failures().fail(what);
      }
    }
    s.host.clear();
  }

  void print(const char* what) const {
    std::printf("%s: %llu reads checked, %llu served by a NAND read, %llu over the bound; worst %llu cycles against "
                "%llu (q %llu); %llu host-class NAND reads held from their command\n",
                what, (unsigned long long)checked, (unsigned long long)misses, (unsigned long long)over,
                (unsigned long long)worst, (unsigned long long)worst_bound, (unsigned long long)worst_q,
                (unsigned long long)unexplained);
    std::printf("%s: misses by reads queued ahead:", what);
    for (const auto& [q, n] : q_histogram) std::printf(" q%llu:%llu", (unsigned long long)q, (unsigned long long)n);
    std::printf("\n");
  }

 private:
  // No read takes this long, so a NAND read issued this far from a host read cannot matter to it
  static constexpr uint64_t kHorizon = 400000;

  struct HostRecord {
    uint64_t ordered;
    uint64_t done;
    uint64_t first_lfn;
    uint64_t last_lfn;
  };
  struct OpenRead {
    uint64_t ordered;
    uint64_t first_lfn;
    uint64_t last_lfn;
  };
  struct NandRecord {
    int tag;
    uint64_t issued;
    uint64_t origin;
    uint64_t completed;
    std::vector<uint32_t> lfns;
  };

  struct State {
    bool active = true;
    int dies = 0;
    uint64_t unexplained = 0;
    std::unordered_map<uint32_t, std::deque<OpenRead>> open_by_id;
    std::vector<std::vector<NandRecord>> by_die;
    std::unordered_map<uint64_t, std::pair<int, size_t>> open_nand;
    std::vector<HostRecord> host;
    std::deque<OpenRead> pending_done;

    static uint64_t key(int die, int tag) { return (uint64_t(die) << 8) | uint64_t(tag); }

    void sample(Env& env, uint64_t now) {
      const Pins& p = env.pins;
      // Reads in flight at a reset are abandoned there
      if (!p.misc.rst_n) {
        open_by_id.clear();
        for (const auto& [k, where] : open_nand) by_die[size_t(where.first)][where.second].completed = now;
        open_nand.clear();
        return;
      }

      // Host read bursts from AR to their last R beat
      if (p.host.arvalid && p.host.arready) {
        uint64_t beats = uint64_t(p.host.arlen) + 1;
        uint64_t first = (p.host.araddr >> 12) & ((1ull << 29) - 1);
        uint64_t last = ((p.host.araddr + beats * 32 - 1) >> 12) & ((1ull << 29) - 1);
        open_by_id[p.host.arid].push_back(OpenRead{now, first, std::max(first, last)});
      }
      if (p.host.rvalid && p.host.rready && p.host.rlast) {
        auto it = open_by_id.find(p.host.rid);
        if (it != open_by_id.end() && !it->second.empty()) it->second.pop_front();
      }

      // Host-class read commands and their completions
      for (const NandBus& bus : p.nand) {
        if (bus.cmd_valid && bus.cmd_ready) command(env, bus.cmd_data, now);
        if (bus.cpl_valid && bus.cpl_ready && (bus.cpl_data & 0xf00) == (uint32_t(kNandRead) << 8)) {
          int die = int((bus.cpl_data >> 12) & 0xf);
          auto it = open_nand.find(key(die, int(bus.cpl_data & 0xff)));
          if (it != open_nand.end()) {
            by_die[size_t(it->second.first)][it->second.second].completed = now;
            open_nand.erase(it);
          }
        }
      }
    }

    void command(Env& env, uint64_t word, uint64_t now) {
      if (int(word & 0xf) != kNandRead || !((word >> 43) & 1)) return;
      int die = int((word >> 4) & 0xf);
      if (die >= dies) return;
      NandRecord r{int((word >> 48) & 0xff), now, now, 0, {}};
      int block = int((word >> 8) & 0x7ff);
      int page = int((word >> 19) & 0x7ff);
      int mask = int((word >> 32) & 0xff);
      for (int frame = 0; frame < kFramesPerPair; ++frame) {
        if (!((mask >> frame) & 1)) continue;
        const FrameInfo* info = env.nand.frame_info(Pfa::make(die, block, page, frame >> 2, frame & 3));
        if (info && info->type == kPageData) r.lfns.push_back(info->lfn);
      }

      // Held from the oldest open host read of one of its frames
      bool explained = false;
      for (const auto& [id, reads] : open_by_id)
        for (const OpenRead& o : reads)
          for (uint32_t lfn : r.lfns)
            if (lfn >= o.first_lfn && lfn <= o.last_lfn && o.ordered <= r.origin) {
              r.origin = o.ordered;
              explained = true;
            }
      if (!explained) ++unexplained;
      by_die[size_t(die)].push_back(r);
      open_nand[key(die, r.tag)] = {die, by_die[size_t(die)].size() - 1};
    }

    void take(const HostTxn& t) {
      uint64_t first = (t.burst.addr >> 12) & ((1ull << 29) - 1);
      uint64_t last = ((t.burst.addr + uint64_t(t.burst.beats) * 32 - 1) >> 12) & ((1ull << 29) - 1);
      host.push_back(HostRecord{t.ordered, t.done, first, std::max(first, last)});
    }
  };

  // NAND reads of a die issued near a host read, in issue order
  std::pair<size_t, size_t> window(int die, const HostRecord& h) const {
    const auto& list = state_->by_die[size_t(die)];
    uint64_t low = h.ordered > kHorizon ? h.ordered - kHorizon : 0;
    auto begin = std::lower_bound(list.begin(), list.end(), low,
                                  [](const NandRecord& r, uint64_t v) { return r.issued < v; });
    auto end = std::upper_bound(begin, list.end(), h.done + kHorizon,
                                [](uint64_t v, const NandRecord& r) { return v < r.issued; });
    return {size_t(begin - list.begin()), size_t(end - list.begin())};
  }

  // A NAND read of one of the burst's frames that was busy while the burst was open
  static bool serves(const NandRecord& r, const HostRecord& h) {
    if (r.issued > h.done || (r.completed && r.completed < h.ordered)) return false;
    for (uint32_t lfn : r.lfns)
      if (lfn >= h.first_lfn && lfn <= h.last_lfn) return true;
    return false;
  }

  Env& env_;
  std::shared_ptr<State> state_;
};

}  // namespace iol
