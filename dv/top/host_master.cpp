// Host AXI4 master

#include "host_master.h"

namespace iol {

HostMaster::HostMaster(const HostConfig& config, RefModel& ref, uint64_t seed)
    : config_(config), ref_(ref), rng_(seed ^ 0x4057u) {}

std::shared_ptr<HostTxn> HostMaster::read(uint32_t id, uint64_t addr, int beats, int burst, int size) {
  auto t = std::make_shared<HostTxn>();
  t->burst.uid = next_uid_++;
  t->burst.write = false;
  t->burst.id = id;
  t->burst.addr = addr;
  t->burst.beats = beats;
  t->burst.burst = burst;
  t->burst.size = size;
  pending_reads_.push_back(t);
  return t;
}

std::shared_ptr<HostTxn> HostMaster::write(uint32_t id, uint64_t addr, const std::vector<Beat>& data,
                                           const std::vector<uint32_t>& strb, int burst, int size) {
  auto t = std::make_shared<HostTxn>();
  t->burst.uid = next_uid_++;
  t->burst.write = true;
  t->burst.id = id;
  t->burst.addr = addr;
  t->burst.beats = int(data.size());
  t->burst.burst = burst;
  t->burst.size = size;
  t->burst.data = data;
  t->burst.strb = strb;
  pending_writes_.push_back(t);
  return t;
}

std::shared_ptr<HostTxn> HostMaster::write_random(uint32_t id, uint64_t addr, int beats, Rng& rng,
                                                  bool partial, int burst) {
  std::vector<Beat> data(beats);
  std::vector<uint32_t> strb(beats, 0xffffffffu);
  for (int i = 0; i < beats; ++i) {
    data[i] = rng.beat();
    if (partial) {
      switch (rng.below(4)) {
        case 0: strb[i] = uint32_t(rng.next()); break;
        case 1: strb[i] = 0; break;
        case 2: strb[i] = 1u << rng.below(32); break;
        default: break;
      }
    }
  }
  return write(id, addr, data, strb, burst);
}

void HostMaster::reset() {
  // Abandon every request; the bridge promises no response
  pending_reads_.clear();
  pending_writes_.clear();
  write_data_.clear();
  reads_by_id_.clear();
  writes_by_id_.clear();
  ar_current_.reset();
  aw_current_.reset();
  outstanding_reads_ = 0;
  outstanding_writes_ = 0;
}

void HostMaster::cycle(AxiBus& bus, uint64_t now) {
  bool aw_fire = bus.awvalid && bus.awready;
  bool ar_fire = bus.arvalid && bus.arready;
  bool w_fire = bus.wvalid && bus.wready;
  bool r_fire = bus.rvalid && bus.rready;
  bool b_fire = bus.bvalid && bus.bready;
  if (aw_fire || ar_fire || w_fire || r_fire || b_fire) last_progress = now;

  // Writes take their ordering point ahead of a read in the same cycle
  if (aw_fire) {
    auto t = aw_current_;
    aw_current_.reset();
    t->ordered = now;
    t->aw_done = true;
    ref_.write_op(t->burst, now);
    writes_by_id_[t->burst.id].push_back(t);
    ++outstanding_writes_;
    if (!config_.early_w) write_data_.push_back(t);
  }
  if (ar_fire) {
    auto t = ar_current_;
    ar_current_.reset();
    t->ordered = now;
    if (aw_fire) ++same_cycle_pairs;
    t->expect = ref_.read_op(t->burst, now);
    reads_by_id_[t->burst.id].push_back(t);
    ++outstanding_reads_;
  }

  if (w_fire) {
    if (write_data_.empty()) {
      failures().fail("host W accepted with no burst pending");
    } else {
      auto t = write_data_.front();
      if (++t->w_sent == t->burst.beats) write_data_.pop_front();
    }
  }

  // Stamp the first R valid of each read for latency
  if (bus.rvalid) {
    auto it = reads_by_id_.find(bus.rid);
    if (it != reads_by_id_.end() && !it->second.empty() && !it->second.front()->first_valid)
      it->second.front()->first_valid = now;
  }

  // Stamp the first B valid of each write likewise
  if (bus.bvalid) {
    auto it = writes_by_id_.find(bus.bid);
    if (it != writes_by_id_.end() && !it->second.empty() && !it->second.front()->first_valid)
      it->second.front()->first_valid = now;
  }

  if (r_fire) {
    auto it = reads_by_id_.find(bus.rid);
    if (it == reads_by_id_.end() || it->second.empty()) {
      failures().fail(strf("R beat with ID %u and no read outstanding", bus.rid));
    } else {
      auto t = it->second.front();
      int index = t->beats_done++;
      ref_.read_beat(t->expect, index, bus.rdata, bus.rresp);
      if (bus.rresp == kRespSlvErr) ++t->slverr_beats;
      t->rresp.push_back(bus.rresp);
      ++read_beats;
      bool last = t->beats_done == t->burst.beats;
      if (bus.rlast != last)
        failures().fail(strf("RLAST %d on beat %d of %d (ID %u, addr %llx)", bus.rlast, t->beats_done,
                             t->burst.beats, bus.rid, (unsigned long long)t->burst.addr));
      if (last) {
        t->done = now;
        it->second.pop_front();
        --outstanding_reads_;
        ++reads_done;
        if (on_read_done) on_read_done(*t);
      }
    }
  }

  if (b_fire) {
    auto it = writes_by_id_.find(bus.bid);
    if (it == writes_by_id_.end() || it->second.empty()) {
      failures().fail(strf("B with ID %u and no write outstanding", bus.bid));
    } else {
      auto t = it->second.front();
      if (t->w_sent != t->burst.beats)
        failures().fail(strf("B for ID %u before its last W beat", bus.bid));
      t->bresp = bus.bresp;
      t->done = now;
      ref_.write_ack(t->burst.uid, bus.bresp);
      it->second.pop_front();
      --outstanding_writes_;
      ++writes_done;
      if (on_write_done) on_write_done(*t);
    }
  }

  // Present the next AR, holding one that waits
  if (!(bus.arvalid && !bus.arready)) {
    bus.arvalid = false;
    if (!halted_ && !pending_reads_.empty() && outstanding_reads_ < config_.max_reads && !rng_.chance(config_.ar_gap)) {
      ar_current_ = pending_reads_.front();
      pending_reads_.pop_front();
      const HostBurst& b = ar_current_->burst;
      bus.arvalid = true;
      bus.arid = b.id;
      bus.araddr = b.addr;
      bus.arlen = uint8_t(b.beats - 1);
      bus.arsize = uint8_t(b.size);
      bus.arburst = uint8_t(b.burst);
      ar_current_->submitted = now + 1;
    }
  }

  if (!(bus.awvalid && !bus.awready)) {
    bus.awvalid = false;
    if (!halted_ && !pending_writes_.empty() && outstanding_writes_ < config_.max_writes && !rng_.chance(config_.aw_gap)) {
      aw_current_ = pending_writes_.front();
      pending_writes_.pop_front();
      const HostBurst& b = aw_current_->burst;
      bus.awvalid = true;
      bus.awid = b.id;
      bus.awaddr = b.addr;
      bus.awlen = uint8_t(b.beats - 1);
      bus.awsize = uint8_t(b.size);
      bus.awburst = uint8_t(b.burst);
      aw_current_->submitted = now + 1;
      if (config_.early_w) write_data_.push_back(aw_current_);
    }
  }

  if (!(bus.wvalid && !bus.wready)) {
    bus.wvalid = false;
    if (!halted_ && !write_data_.empty() && !rng_.chance(config_.w_gap)) {
      auto t = write_data_.front();
      bus.wvalid = true;
      bus.wdata = t->burst.data[t->w_sent];
      bus.wstrb = t->burst.strb[t->w_sent];
      bus.wlast = t->w_sent + 1 == t->burst.beats;
    }
  }

  bus.rready = !rng_.chance(config_.r_stall);
  bus.bready = !rng_.chance(config_.b_stall);
}

}  // namespace iol
