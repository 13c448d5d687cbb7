// DRAM AXI4 slave model

#include "dram_model.h"

namespace iol {

DramModel::DramModel(const DramConfig& config, uint64_t seed)
    : config_(config), rng_(seed ^ 0xd4a3u), salt_(mix64(seed)) {}

void DramModel::reset(uint64_t salt) {
  // Drop transfers in flight and forget the contents
  reads_.clear();
  writes_.clear();
  responses_.clear();
  current_ = -1;
  memory_.clear();
  salt_ = mix64(salt);
}

Beat DramModel::peek(uint64_t addr) const {
  uint64_t index = addr >> 5;
  auto it = memory_.find(index);
  if (it != memory_.end()) return it->second;
  Beat x;
  for (int i = 0; i < 4; ++i) x.set_word(i, mix64(salt_ ^ (index * 4 + i)));
  return x;
}

void DramModel::poke(uint64_t addr, const Beat& data, uint32_t strb) {
  Beat x = peek(addr);
  for (int i = 0; i < kBeatBytes; ++i)
    if ((strb >> i) & 1) x.b[i] = data.b[i];
  memory_[addr >> 5] = x;
}

void DramModel::check_request(const char* channel, uint32_t id, uint64_t addr, int len,
                              int size, int burst) {
  (void)id;
  if (burst != kBurstIncr) failures().fail(strf("DRAM %s burst type %d is not INCR", channel, burst));
  if (size != 5) failures().fail(strf("DRAM %s size %d is not 32 bytes", channel, size));
  if (len > 15) failures().fail(strf("DRAM %s length %d beats exceeds 16", channel, len + 1));
  if (addr & 31) failures().fail(strf("DRAM %s address %llx is not beat aligned", channel, (unsigned long long)addr));
  uint64_t last = addr + uint64_t(len) * kBeatBytes;
  if ((addr >> 12) != (last >> 12))
    failures().fail(strf("DRAM %s burst at %llx crosses 4 KiB", channel, (unsigned long long)addr));
  if (last >> 34) failures().fail(strf("DRAM %s address %llx past 34 bits", channel, (unsigned long long)addr));
}

bool DramModel::overlaps_write(uint64_t addr, int beats) const {
  for (const auto& w : writes_)
    if (addr < w.addr + uint64_t(w.beats) * kBeatBytes && w.addr < addr + uint64_t(beats) * kBeatBytes) return true;
  return false;
}

bool DramModel::overlaps_read(uint64_t addr, int beats) const {
  for (const auto& r : reads_)
    if (addr < r.addr + uint64_t(r.beats) * kBeatBytes && r.addr < addr + uint64_t(beats) * kBeatBytes) return true;
  return false;
}

std::vector<int> DramModel::due_heads(uint64_t now, int* oldest) const {
  // Take the oldest burst of each ID, and keep those that are due
  std::vector<int> heads;
  std::unordered_set<uint32_t> seen;
  *oldest = -1;
  for (int i = 0; i < int(reads_.size()); ++i) {
    const auto& r = reads_[i];
    if (seen.count(r.id)) continue;
    seen.insert(r.id);
    if (r.ready_at > now) continue;
    heads.push_back(i);
    if (*oldest < 0 || r.order < reads_[*oldest].order) *oldest = i;
  }
  return heads;
}

int DramModel::pick_read(uint64_t now) {
  // Keep per-ID order and choose among the heads that are due
  int oldest = -1;
  std::vector<int> heads = due_heads(now, &oldest);
  if (heads.empty()) return -1;
  if (!config_.out_of_order) return oldest;
  return heads[rng_.below(heads.size())];
}

void DramModel::cycle(AxiBus& bus, uint64_t now) {
  // Evaluate handshakes of this cycle
  bool ar_fire = bus.arvalid && bus.arready;
  bool aw_fire = bus.awvalid && bus.awready;
  bool w_fire = bus.wvalid && bus.wready;
  bool r_fire = bus.rvalid && bus.rready;
  bool b_fire = bus.bvalid && bus.bready;
  if (ar_fire || aw_fire || w_fire || r_fire || b_fire) last_activity = now;

  if (ar_fire) {
    check_request("AR", bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst);
    ReadBurst r;
    r.id = bus.arid;
    r.addr = bus.araddr & ~31ull;
    r.beats = bus.arlen + 1;
    r.accepted = now;
    int latency = config_.latency;
    if (config_.latency_max > latency) latency = int(rng_.range(uint64_t(latency), uint64_t(config_.latency_max)));
    r.ready_at = now + uint64_t(latency);
    r.order = order_++;
    if (inject) {
      r.fault = inject(false, r.id, r.addr, r.beats, read_bursts);
      if (r.fault.resp != kRespOkay) {
        if (r.fault.beat >= r.beats) r.fault.beat = r.beats - 1;
        error_bursts.push_back(DramErrorBurst{false, r.id, r.addr, r.beats, r.fault.resp, now});
      }
    }
    if (overlaps_write(r.addr, r.beats)) ++hazards;
    reads_.push_back(r);
    ++read_bursts;
  }

  if (aw_fire) {
    check_request("AW", bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst);
    if (bus.awid != 0) failures().fail(strf("DRAM write with ID %u, only ID 0 is used", bus.awid));
    if (overlaps_read(bus.awaddr & ~31ull, bus.awlen + 1)) ++hazards;
    WriteBurst w{bus.awid, bus.awaddr & ~31ull, bus.awlen + 1};
    if (inject) {
      w.resp = inject(true, w.id, w.addr, w.beats, write_bursts).resp;
      if (w.resp != kRespOkay) error_bursts.push_back(DramErrorBurst{true, w.id, w.addr, w.beats, w.resp, now});
    }
    writes_.push_back(w);
    ++write_bursts;
  }

  if (w_fire) {
    if (writes_.empty()) {
      failures().fail("DRAM W beat accepted without a write burst");
    } else {
      WriteBurst& w = writes_.front();
      uint64_t addr = w.addr + uint64_t(w.received) * kBeatBytes;
      poke(addr, bus.wdata, bus.wstrb);
      DramWrite record{addr, bus.wdata, bus.wstrb, now};
      for (auto& snoop : snoopers) snoop(record);
      ++w.received;
      bool last = w.received == w.beats;
      if (bus.wlast != last)
        failures().fail(strf("DRAM WLAST %d on beat %d of %d", bus.wlast, w.received, w.beats));
      if (last) {
        responses_.push_back(Response{w.id, now + config_.write_response_delay, w.resp});
        writes_.pop_front();
      }
    }
  }

  if (r_fire) {
    ReadBurst& r = reads_[current_];
    if (bus.rresp != kRespOkay) ++error_beats;
    ++r.sent;
    ++read_beats;
    if (r.sent == r.beats) {
      reads_.erase(reads_.begin() + current_);
      current_ = -1;
    } else if (config_.interleave > 0.0) {
      // Move to another ID's due burst between beats; the started burst stays its ID's head
      int oldest = -1;
      std::vector<int> others;
      for (int i : due_heads(now + 1, &oldest))
        if (reads_[i].id != r.id) others.push_back(i);
      if (!others.empty() && rng_.chance(config_.interleave)) {
        current_ = others[rng_.below(others.size())];
        ++interleave_switches;
      }
    }
  }

  if (b_fire) {
    if (bus.bresp != kRespOkay) ++error_writes;
    responses_.pop_front();
  }

  // Drive ready outputs for the next cycle
  bus.arready = int(reads_.size()) < config_.max_reads && !rng_.chance(config_.ar_stall);
  bus.awready = int(writes_.size()) < config_.max_writes && !rng_.chance(config_.aw_stall);
  bool w_pending = !writes_.empty() || aw_fire;
  bus.wready = w_pending && !writes_.empty() && !rng_.chance(config_.w_stall);

  // Hold R until it is taken, otherwise pick a burst
  if (!(bus.rvalid && !bus.rready)) {
    bus.rvalid = false;
    if (current_ < 0) current_ = pick_read(now + 1);
    if (current_ >= 0 && !rng_.chance(config_.r_stall)) {
      ReadBurst& r = reads_[current_];
      if (r.sent == 0 && !r.presented) {
        r.presented = true;
        for (const auto& other : reads_)
          if (other.order < r.order && !other.presented) {
            ++reordered_reads;
            break;
          }
        last_read_latency = now + 1 - r.accepted;
        recent_reads.push_back({r.accepted, now + 1});
        recent_read_ids.push_back(r.id);
        if (recent_reads.size() > 256) {
          recent_reads.pop_front();
          recent_read_ids.pop_front();
        }
        read_log.push_back(DramRead{r.id, r.addr, r.beats, r.accepted, now + 1});
        while (read_log.size() > read_log_limit) read_log.pop_front();
      }
      bus.rvalid = true;
      bus.rid = r.id;
      bus.rdata = peek(r.addr + uint64_t(r.sent) * kBeatBytes);
      bool error = r.fault.resp != kRespOkay && (r.fault.beat < 0 || r.fault.beat == r.sent);
      bus.rresp = error ? r.fault.resp : kRespOkay;
      bus.rlast = r.sent + 1 == r.beats;
    }
  }

  if (!(bus.bvalid && !bus.bready)) {
    bus.bvalid = false;
    if (!responses_.empty() && responses_.front().ready_at <= now + 1 && !rng_.chance(config_.b_stall)) {
      bus.bvalid = true;
      bus.bid = responses_.front().id;
      bus.bresp = responses_.front().resp;
    }
  }
}

}  // namespace iol
