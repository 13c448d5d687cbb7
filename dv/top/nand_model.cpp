// NAND channel and die model

#include "nand_model.h"

#include "crc32c.h"

#include <algorithm>

namespace iol {

namespace {

// Die states of the status completion
constexpr int kStateIdle = 0;
constexpr int kStateRead = 1;
constexpr int kStateProgram = 2;
constexpr int kStateErase = 3;
constexpr int kStateProgramSuspended = 4;
constexpr int kStateEraseSuspended = 5;

}  // namespace

NandModel::NandModel(const NandConfig& config, uint64_t seed)
    : config_(config), rng_(seed ^ 0x4a4du), dies_(config.dies), channels_(config.channels) {}

void NandModel::reset() {
  // Abandon commands and transfers; the array keeps its contents
  for (auto& d : dies_) {
    // An operation cut by reset, running or suspended, leaves its page or block in an unknown state
    std::vector<Command> cut;
    if (d.has_active) cut.push_back(d.active);
    if (d.has_suspended) cut.push_back(d.suspended);
    for (const Command& cmd : cut) {
      if (cmd.op == kNandProgram) {
        BlockState& b = block_state(cmd.die, cmd.block);
        if (cmd.page < config_.pages) b.programmed[cmd.page] = 1;
        b.last_page = std::max(b.last_page, cmd.page);
        b.erased = false;
        for (int f = 0; f < kFramesPerPair; ++f) {
          uint32_t pfa = Pfa::make(cmd.die, cmd.block, cmd.page, f >> 2, f & 3);
          garbage_.insert(pfa);
          frames_.erase(pfa);
          info_.erase(pfa);
        }
        ++interrupted;
      } else if (cmd.op == kNandErase) {
        // A cut erase leaves every page unreadable and unprogrammable until the next erase
        BlockState& b = block_state(cmd.die, cmd.block);
        b.erased = false;
        b.last_page = config_.pages - 1;
        std::fill(b.programmed.begin(), b.programmed.end(), 1);
        for (int p = 0; p < config_.pages; ++p)
          for (int f = 0; f < kFramesPerPair; ++f) {
            uint32_t pfa = Pfa::make(cmd.die, cmd.block, p, f >> 2, f & 3);
            garbage_.insert(pfa);
            frames_.erase(pfa);
            info_.erase(pfa);
          }
        ++interrupted;
      }
    }
    d = Die();
  }
  for (auto& c : channels_) c = Channel();
  erases_since_reset_.clear();
}

NandModel::BlockState& NandModel::block_state(int die, int block) {
  auto key = block_key(die, block);
  auto it = blocks_.find(key);
  if (it != blocks_.end()) return it->second;
  BlockState& b = blocks_[key];
  b.programmed.assign(config_.pages, 0);
  if (!config_.start_erased) {
    b.erased = false;
    b.last_page = config_.pages - 1;
    std::fill(b.programmed.begin(), b.programmed.end(), 1);
    for (int p = 0; p < config_.pages; ++p)
      for (int f = 0; f < kFramesPerPair; ++f) garbage_.insert(Pfa::make(die, block, p, f >> 2, f & 3));
  }
  return b;
}

const NandModel::BlockState* NandModel::find_block(int die, int block) const {
  auto it = blocks_.find(block_key(die, block));
  return it == blocks_.end() ? nullptr : &it->second;
}

const FrameInfo* NandModel::frame_info(uint32_t pfa) const {
  auto it = info_.find(pfa);
  return it == info_.end() ? nullptr : &it->second;
}

bool NandModel::page_programmed(int die, int block, int page) const {
  const BlockState* b = find_block(die, block);
  if (!b) return !config_.start_erased;
  return b->programmed[page] != 0;
}

int NandModel::erase_count(int die, int block) const {
  const BlockState* b = find_block(die, block);
  return b ? b->erase_count : 0;
}

int NandModel::erases_since_reset(int die, int block) const {
  auto it = erases_since_reset_.find(block_key(die, block));
  return it == erases_since_reset_.end() ? 0 : it->second;
}

int NandModel::read_fault_level(uint32_t pfa) const {
  if (garbage_.count(pfa)) return 8;
  auto it = read_fault_.find(pfa);
  return it == read_fault_.end() ? 0 : it->second;
}

bool NandModel::busy() const {
  for (const auto& d : dies_)
    if (!d.queue.empty() || d.has_active || d.suspending || !d.out.empty()) return true;
  for (const auto& c : channels_)
    if (!c.completions.empty() || !c.program_order.empty()) return true;
  return false;
}

bool NandModel::reads_streaming() const {
  for (const auto& d : dies_)
    if (!d.out.empty() && d.out.front().next > 0) return true;
  for (const auto& c : channels_)
    if (c.current_die >= 0) return true;
  return false;
}

int NandModel::suspended_programs() const {
  int n = 0;
  for (const auto& d : dies_)
    if (d.has_suspended && d.suspended.op == kNandProgram) ++n;
  return n;
}

int NandModel::background_reads() const {
  int n = 0;
  for (const auto& d : dies_) {
    for (const auto& c : d.queue)
      if (c.op == kNandRead && !c.host) ++n;
    if (d.has_active && d.active.op == kNandRead && !d.active.host) ++n;
    for (const auto& o : d.out)
      if (!o.cmd.host) ++n;
  }
  return n;
}

std::vector<uint32_t> NandModel::frames_of_type(uint8_t type) const {
  std::vector<uint32_t> out;
  for (const auto& [pfa, info] : info_)
    if (info.type == type) out.push_back(pfa);
  std::sort(out.begin(), out.end());
  return out;
}

int NandModel::queued(int channel) const {
  int n = 0;
  for (int d = channel; d < config_.dies; d += config_.channels) n += int(dies_[d].queue.size());
  return n;
}

int NandModel::die_state(const Die& d) const {
  if (d.has_active) {
    if (d.active.op == kNandRead) return kStateRead;
    if (d.active.op == kNandProgram) return kStateProgram;
    if (d.active.op == kNandErase) return kStateErase;
  }
  if (d.has_suspended)
    return d.suspended.op == kNandProgram ? kStateProgramSuspended : kStateEraseSuspended;
  return kStateIdle;
}

void NandModel::complete(int die, const Command& cmd, bool pass, bool fail, bool uncorr,
                         bool suspended, int state) {
  uint32_t word = uint32_t(cmd.tag & 0xff) | (uint32_t(cmd.op & 0xf) << 8) |
                  (uint32_t(die & 0xf) << 12) | (uint32_t(pass) << 16) | (uint32_t(fail) << 17) |
                  (uint32_t(uncorr) << 18) | (uint32_t(suspended) << 19) |
                  (uint32_t(state & 0xf) << 20);
  channels_[die % config_.channels].completions.push_back(word);
}

void NandModel::accept_command(int channel, uint64_t word, uint64_t now) {
  Command cmd;
  cmd.word = word;
  cmd.op = int(word & 0xf);
  cmd.die = int((word >> 4) & 0xf);
  cmd.block = int((word >> 8) & 0x7ff);
  cmd.page = int((word >> 19) & 0x7ff);
  cmd.planes = int((word >> 30) & 0x3);
  cmd.frame_mask = int((word >> 32) & 0xff);
  cmd.retry = int((word >> 40) & 0x7);
  cmd.host = (word >> 43) & 1;
  cmd.tag = int((word >> 48) & 0xff);
  cmd.arrival = now;

  // Check the command word
  std::string where = strf("NAND channel %d command %016llx", channel, (unsigned long long)word);
  if (word >> 56) failures().fail(where + ": reserved bits set");
  if (cmd.die >= config_.dies || cmd.die % config_.channels != channel) {
    failures().fail(where + ": die not on this channel");
    return;
  }
  if (cmd.op < kNandRead || cmd.op > kNandStatus) {
    failures().fail(where + ": unknown opcode");
    return;
  }
  if (cmd.op == kNandRead || cmd.op == kNandProgram || cmd.op == kNandErase) {
    if (cmd.block >= config_.blocks) failures().fail(where + ": block out of range");
    if (cmd.op != kNandErase && cmd.page >= config_.pages) failures().fail(where + ": page out of range");
    cmd.block %= config_.blocks;
    cmd.page %= config_.pages;
  }
  if (cmd.op == kNandRead) {
    int planes = ((cmd.frame_mask & 0x0f) ? 1 : 0) | ((cmd.frame_mask & 0xf0) ? 2 : 0);
    if (cmd.frame_mask == 0) failures().fail(where + ": read with no frame requested");
    if (planes != cmd.planes) failures().fail(where + ": planes field disagrees with the frame mask");
    ++reads;
    if (cmd.host) {
      ++host_reads;
      if (on_host_read_issue) on_host_read_issue(cmd.die, cmd.tag, now);
    }
  }
  if ((cmd.op == kNandProgram || cmd.op == kNandErase) && cmd.planes != 3)
    failures().fail(where + ": program or erase without both planes");
  if (cmd.op == kNandProgram) {
    cmd.data = std::make_shared<ProgramBuffer>();
    cmd.data->tag = cmd.tag;
    cmd.data->beats.resize(kFramesPerPair * kPacketBeats);
    channels_[channel].program_order.push_back(cmd.data);
  }
  dies_[cmd.die].queue.push_back(cmd);
  if (on_command) {
    NandCommandView view{channel, cmd.op, cmd.die, cmd.block, cmd.page, cmd.frame_mask, cmd.retry, cmd.host, cmd.tag};
    on_command(view, now);
  }
}

NandPacketView NandModel::packet_view(int channel, const ReadOut& out) const {
  NandPacketView view;
  view.channel = channel;
  view.die = out.cmd.die;
  view.block = out.cmd.block;
  view.page = out.cmd.page;
  view.frame = out.frames[out.next];
  view.retry = out.cmd.retry;
  view.host = out.cmd.host;
  view.uncorrectable = out.uncorrectable[out.next];
  view.tag = out.cmd.tag;
  view.first_of_read = out.next == 0;
  view.uncorrectable_frames = 0;
  for (size_t i = 0; i < out.frames.size(); ++i)
    if (out.uncorrectable[i]) view.uncorrectable_frames |= 1 << out.frames[i];
  return view;
}

NandModel::ReadOut NandModel::build_read(const Command& cmd, uint64_t now) {
  ReadOut out;
  out.cmd = cmd;
  out.ready = now;
  for (int f = 0; f < kFramesPerPair; ++f) {
    if (!((cmd.frame_mask >> f) & 1)) continue;
    uint32_t pfa = Pfa::make(cmd.die, cmd.block, cmd.page, f >> 2, f & 3);
    std::vector<Beat> packet(kPacketBeats);
    bool uncorr = false;
    const BlockState* b = find_block(cmd.die, cmd.block);
    bool programmed = b ? b->programmed[cmd.page] != 0 : !config_.start_erased;
    int level = read_fault_level(pfa);
    if (!programmed) {
      for (auto& beat : packet) beat.fill(0xff);
    } else if (cmd.retry < level) {
      uncorr = true;
      for (auto& beat : packet) beat = rng_.beat();
    } else {
      auto it = frames_.find(pfa);
      if (it != frames_.end())
        packet = *it->second;
      else
        for (auto& beat : packet) beat.fill(0xff);
    }
    out.frames.push_back(f);
    out.packets.push_back(std::move(packet));
    out.uncorrectable.push_back(uncorr);
    out.any_uncorrectable |= uncorr;
  }
  if (out.any_uncorrectable) ++uncorrectable_reads;
  return out;
}

void NandModel::start_program(Die& d, Command& cmd, uint64_t now) {
  (void)now;
  BlockState& b = block_state(cmd.die, cmd.block);
  bool ok = true;
  std::string where = strf("program d%d/b%d/p%d", cmd.die, cmd.block, cmd.page);

  // Enforce page order and program-once
  if (b.programmed[cmd.page]) {
    failures().invariant(where + ": page programmed twice between erases");
    ++order_violations;
    ok = false;
  } else if (cmd.page <= b.last_page) {
    failures().invariant(strf("%s: out of order after page %d", where.c_str(), b.last_page));
    ++order_violations;
    ok = false;
  }
  if (b.factory_bad) ok = false;
  if (program_fail_.count(page_key(cmd.die, cmd.block, cmd.page))) {
    program_fail_.erase(page_key(cmd.die, cmd.block, cmd.page));
    ok = false;
  }
  auto next = program_fail_next_.find(cmd.die);
  if (next != program_fail_next_.end() && next->second > 0) {
    --next->second;
    ok = false;
  }
  auto typed = program_fail_type_.find({cmd.die, uint8_t(cmd.data->beats[0].field(96, 8))});
  if (typed != program_fail_type_.end() && typed->second > 0) {
    --typed->second;
    ok = false;
  }
  cmd.will_fail = !ok;
  d.active = cmd;
  d.has_active = true;
}

void NandModel::finish_active(int die, uint64_t now) {
  Die& d = dies_[die];
  Command cmd = d.active;
  d.has_active = false;
  d.resumed = false;
  if (cmd.op == kNandRead) {
    ReadOut out = build_read(cmd, now);
    if (out.frames.empty()) {
      complete(die, cmd, true, false, false, false, 0);
      d.last_pass = true;
      d.last_fail = false;
      d.last_uncorr = false;
    } else {
      d.out.push_back(std::move(out));
    }
    return;
  }

  if (cmd.op == kNandProgram) {
    BlockState& b = block_state(cmd.die, cmd.block);
    b.programmed[cmd.page] = 1;
    b.last_page = std::max(b.last_page, cmd.page);
    b.erased = false;
    ++programs;
    for (int f = 0; f < kFramesPerPair; ++f) {
      uint32_t pfa = Pfa::make(cmd.die, cmd.block, cmd.page, f >> 2, f & 3);
      if (cmd.will_fail) {
        garbage_.insert(pfa);
        frames_.erase(pfa);
        info_.erase(pfa);
        continue;
      }
      auto packet = std::make_shared<std::vector<Beat>>(cmd.data->beats.begin() + f * kPacketBeats,
                                                        cmd.data->beats.begin() + (f + 1) * kPacketBeats);

      // Check the CRC the bridge wrote
      Beat spare1 = (*packet)[1];
      uint32_t written = uint32_t(spare1.field(224, 32));
      Beat cleared = spare1;
      cleared.set_field(224, 32, 0);
      uint32_t crc = crc32c_update(0xffffffffu, (*packet)[0].b, kBeatBytes);
      crc = crc32c_update(crc, cleared.b, kBeatBytes);
      for (int i = 2; i < kPacketBeats; ++i) crc = crc32c_update(crc, (*packet)[i].b, kBeatBytes);
      crc = ~crc;
      const Beat& spare0 = (*packet)[0];
      FrameInfo info{uint32_t(spare0.field(0, 32)), spare0.field(32, 64), uint8_t(spare0.field(96, 8)), now};
      if (crc != written)
        failures().fail(strf("%s frame %d: CRC %08x written, %08x expected (type %02x)",
                             Pfa::str(pfa).c_str(), f, written, crc, info.type));
      frames_[pfa] = packet;
      info_[pfa] = info;
      garbage_.erase(pfa);
      read_fault_.erase(pfa);

      // Attach an armed fault to the new copy
      if (info.type == kPageData) {
        auto armed = lfn_fault_.find(info.lfn);
        if (armed != lfn_fault_.end()) {
          read_fault_[pfa] = armed->second;
          lfn_faults_applied.push_back({info.lfn, pfa});
        }
      }
    }
    if (cmd.will_fail) {
      ++program_failures;
      failed_program_blocks.insert({cmd.die, cmd.block});
    }
    if (on_program_done)
      on_program_done(cmd.die, cmd.block, cmd.page, uint8_t(cmd.data->beats[0].field(96, 8)), cmd.will_fail, now);
    complete(die, cmd, !cmd.will_fail, cmd.will_fail, false, false, 0);
    d.last_pass = !cmd.will_fail;
    d.last_fail = cmd.will_fail;
    d.last_uncorr = false;
    return;
  }

  if (cmd.op == kNandErase) {
    BlockState& b = block_state(cmd.die, cmd.block);
    bool fail = b.factory_bad || erase_fail_.count(block_key(cmd.die, cmd.block));
    erase_fail_.erase(block_key(cmd.die, cmd.block));
    ++erases;
    ++erases_since_reset_[block_key(cmd.die, cmd.block)];
    if (fail) {
      ++erase_failures;
      failed_erase_blocks.insert({cmd.die, cmd.block});
    } else {
      if (b.last_page >= 0) ++reclaim_erases;
      b.erased = true;
      b.last_page = -1;
      std::fill(b.programmed.begin(), b.programmed.end(), 0);
      ++b.erase_count;
      for (int p = 0; p < config_.pages; ++p)
        for (int f = 0; f < kFramesPerPair; ++f) {
          uint32_t pfa = Pfa::make(cmd.die, cmd.block, p, f >> 2, f & 3);
          frames_.erase(pfa);
          info_.erase(pfa);
          garbage_.erase(pfa);
          read_fault_.erase(pfa);
        }
    }
    complete(die, cmd, !fail, fail, false, false, 0);
    d.last_pass = !fail;
    d.last_fail = fail;
    d.last_uncorr = false;
  }
}

void NandModel::step_die(int die, uint64_t now) {
  Die& d = dies_[die];

  // Finish the array operation
  if (d.has_active && now >= d.end) finish_active(die, now);

  // Park the suspended operation
  if (d.suspending && now >= d.suspend_done) {
    d.suspending = false;
    if (d.has_active && (d.active.op == kNandProgram || d.active.op == kNandErase)) {
      d.remaining = d.end > now ? d.end - now : 0;
      d.suspended = d.active;
      d.has_suspended = true;
      d.has_active = false;
      d.resumed = false;
      ++suspends;
      complete(die, d.suspend_cmd, true, false, false, true, die_state(d));
    } else {
      complete(die, d.suspend_cmd, true, false, false, false, die_state(d));
    }
  }
  if (d.suspending) return;

  // Take commands in order
  for (int guard = 0; guard < 4 && !d.queue.empty(); ++guard) {
    Command& cmd = d.queue.front();
    if (cmd.op == kNandStatus) {
      complete(die, cmd, d.last_pass, d.last_fail, d.last_uncorr, false, die_state(d));
      d.queue.pop_front();
      continue;
    }
    if (cmd.op == kNandSuspend) {
      if (d.has_active && (d.active.op == kNandProgram || d.active.op == kNandErase)) {
        if (d.resumed && config_.min_run && now - d.resume_start < config_.min_run && now + config_.t_suspend < d.end)
          failures().fail(strf("die %d suspended after %llu cycles of resumed run, minimum %llu", die,
                               (unsigned long long)(now - d.resume_start), (unsigned long long)config_.min_run));
        if (d.resumed) {
          ++resumed_runs_suspended;
          shortest_resumed_run = std::min(shortest_resumed_run, now - d.resume_start);
        }
        d.suspending = true;
        d.suspend_done = now + config_.t_suspend;
        d.suspend_cmd = cmd;
        d.queue.pop_front();
        break;
      }
      complete(die, cmd, true, false, false, d.has_suspended && !d.has_active, die_state(d));
      d.queue.pop_front();
      continue;
    }
    if (d.has_active) break;
    if (cmd.op == kNandResume) {
      if (d.has_suspended) {
        // The resumed operation completes under its own tag
        d.active = d.suspended;
        d.has_active = true;
        d.has_suspended = false;
        d.end = now + d.remaining;
        d.resumed = true;
        d.resume_start = now;
        ++resumes;
        d.queue.pop_front();
        break;
      }
      // A resume gets no completion of its own, even with nothing suspended
      d.queue.pop_front();
      continue;
    }
    if (cmd.op == kNandRead) {
      d.active = cmd;
      d.has_active = true;
      d.end = now + config_.t_read;
      d.queue.pop_front();
      break;
    }
    if (cmd.op == kNandProgram) {
      if (d.has_suspended && (d.suspended.op == kNandProgram || d.suspended.block == cmd.block)) break;
      if (!cmd.data->complete) break;
      Command started = cmd;
      d.queue.pop_front();
      start_program(d, started, now);
      d.end = now + config_.t_program;
      break;
    }
    if (cmd.op == kNandErase) {
      if (d.has_suspended) break;
      d.active = cmd;
      d.has_active = true;
      d.end = now + config_.t_erase;
      d.queue.pop_front();
      break;
    }
  }
}

void NandModel::cycle(std::vector<NandBus>& buses, uint64_t now) {
  for (int c = 0; c < config_.channels; ++c) {
    NandBus& bus = buses[c];
    Channel& ch = channels_[c];

    // Evaluate handshakes of this cycle
    if (bus.cmd_valid && bus.cmd_ready) {
      accept_command(c, bus.cmd_data, now);
      last_activity = now;
    }
    if (bus.cpl_valid && bus.cpl_ready) ch.completions.pop_front();
    if (bus.wr_tvalid && bus.wr_tready) {
      last_activity = now;
      if (ch.program_order.empty()) {
        failures().fail(strf("NAND channel %d program data without a program command", c));
      } else {
        auto& buf = *ch.program_order.front();
        int beat = buf.received % kPacketBeats;
        if (int(bus.wr_tuser & 0xff) != buf.tag)
          failures().fail(strf("NAND channel %d program data tag %u, command tag %d", c, bus.wr_tuser, buf.tag));
        if (bus.wr_tlast != (beat == kPacketBeats - 1))
          failures().fail(strf("NAND channel %d TLAST %d on beat %d of a frame", c, bus.wr_tlast, beat));
        buf.beats[buf.received++] = bus.wr_tdata;
        if (buf.received == kFramesPerPair * kPacketBeats) {
          buf.complete = true;
          ch.program_order.pop_front();
        }
      }
    }
    if (bus.rd_tvalid && bus.rd_tready) {
      last_activity = now;
      Die& d = dies_[ch.current_die];
      ReadOut& out = d.out.front();
      if (ch.beat == 0 && on_packet_first_beat) on_packet_first_beat(packet_view(c, out), now);
      if (++ch.beat == kPacketBeats) {
        ch.beat = 0;
        ch.current_die = -1;
        if (++out.next == out.frames.size()) {
          complete(out.cmd.die, out.cmd, true, false, out.any_uncorrectable, false, 0);
          d.last_pass = true;
          d.last_fail = false;
          d.last_uncorr = out.any_uncorrectable;
          if (on_read_complete) on_read_complete(out.cmd.die, out.cmd.tag, now);
          d.out.pop_front();
        }
      }
    }

    // Advance the dies of this channel
    for (int die = c; die < config_.dies; die += config_.channels) step_die(die, now + 1);

    // Drive the channel outputs for the next cycle
    bus.cmd_ready = queued(c) < config_.queue_depth && !rng_.chance(config_.cmd_stall);
    if (!(bus.cpl_valid && !bus.cpl_ready)) {
      bus.cpl_valid = !ch.completions.empty() && !rng_.chance(config_.cpl_stall);
      bus.cpl_data = bus.cpl_valid ? ch.completions.front() : 0;
    }
    bus.wr_tready = !ch.program_order.empty() && !rng_.chance(config_.wr_stall);

    if (!(bus.rd_tvalid && !bus.rd_tready)) {
      bus.rd_tvalid = false;
      if (ch.current_die < 0) {
        // Choose the next packet, host class first, then oldest
        int best = -1;
        for (int die = c; die < config_.dies; die += config_.channels) {
          const Die& d = dies_[die];
          if (d.out.empty() || (hold_reads && d.out.front().next == 0)) continue;
          if (best < 0) {
            best = die;
            continue;
          }
          const ReadOut& a = d.out.front();
          const ReadOut& b = dies_[best].out.front();
          if ((a.cmd.host && !b.cmd.host) || (a.cmd.host == b.cmd.host && a.ready < b.ready)) best = die;
        }
        ch.current_die = best;
        ch.beat = 0;
        if (best >= 0 && on_packet_offer) on_packet_offer(packet_view(c, dies_[best].out.front()), now);
      }
      if (ch.current_die >= 0 && !rng_.chance(config_.rd_gap)) {
        const ReadOut& out = dies_[ch.current_die].out.front();
        bus.rd_tvalid = true;
        bus.rd_tdata = out.packets[out.next][ch.beat];
        bus.rd_tlast = ch.beat == kPacketBeats - 1;
        bus.rd_tuser = uint32_t(out.cmd.tag & 0xff) | (uint32_t(out.frames[out.next]) << 8) |
                       (uint32_t(out.uncorrectable[out.next]) << 11);
      }
    }
  }
}

}  // namespace iol
