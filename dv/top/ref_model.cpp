// Host memory reference model

#include "ref_model.h"

#include <algorithm>

namespace iol {

std::vector<uint64_t> RefModel::beat_addresses(uint64_t addr, int beats, int size, int burst) {
  std::vector<uint64_t> out;
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t span = bytes * uint64_t(beats);
  uint64_t wrap_base = span ? (aligned / span) * span : aligned;
  for (int i = 0; i < beats; ++i) {
    if (burst == kBurstFixed) {
      out.push_back(addr);
    } else if (burst == kBurstWrap) {
      out.push_back(wrap_base + ((aligned - wrap_base + uint64_t(i) * bytes) % span));
    } else {
      out.push_back(i == 0 ? addr : aligned + uint64_t(i) * bytes);
    }
  }
  return out;
}

bool RefModel::out_of_range(uint64_t addr) const {
  if ((addr >> 41) & 0x7f) return true;
  return ((addr >> 12) & ((1ull << 29) - 1)) >= logical_frames_;
}

uint8_t RefModel::burst_error(const HostBurst& b) const {
  for (uint64_t a : beat_addresses(b.addr, b.beats, b.size, b.burst))
    if (out_of_range(a)) return kRespDecErr;
  if (b.size != 5 || b.burst == kBurstFixed) return kRespSlvErr;
  return kRespOkay;
}

RefModel::LineRec& RefModel::line(uint64_t index) {
  auto it = lines_.find(index);
  if (it != lines_.end()) return it->second;
  LineRec& rec = lines_[index];
  LineVal zero;
  std::memset(zero.b, 0, kLineBytes);
  rec.cur.push_back(zero);
  rec.hist.push_back(Group{0, rec.cur, LineDelta()});
  return rec;
}

void RefModel::dedup(std::vector<LineVal>& v) {
  std::vector<LineVal> out;
  for (const auto& x : v)
    if (std::find(out.begin(), out.end(), x) == out.end()) out.push_back(x);
  v.swap(out);
}

bool RefModel::apply_delta(LineVal& c, const LineDelta& d) {
  bool any_suspect = false;
  for (int half = 0; half < 2; ++half) {
    uint32_t strb = uint32_t(d.mask >> (half * kBeatBytes));
    if (strb == 0) continue;
    for (int k = 0; k < kBeatBytes; ++k) {
      int byte = half * kBeatBytes + k;
      if ((strb >> k) & 1) {
        c.b[byte] = d.b[byte];
        c.unknown &= ~(1ull << byte);
      }
    }
    if (strb == 0xffffffffu) {
      c.suspect &= uint8_t(~(1u << half));
    } else if ((c.suspect >> half) & 1) {
      // A poisoned fill may leave the other bytes undefined
      any_suspect = true;
      for (int k = 0; k < kBeatBytes; ++k)
        if (!((strb >> k) & 1)) c.unknown |= 1ull << (half * kBeatBytes + k);
    }
  }
  return any_suspect;
}

void RefModel::write_op(const HostBurst& b, uint64_t now) {
  WriteInfo info;
  info.error = burst_error(b);
  unacked_.insert(b.uid);
  if (info.error != kRespOkay) {
    writes_[b.uid] = info;
    return;
  }

  // Group the beats by line
  auto addrs = beat_addresses(b.addr, b.beats, b.size, b.burst);
  std::map<uint64_t, std::vector<int>> by_line;
  for (int i = 0; i < b.beats; ++i) by_line[addrs[i] >> 6].push_back(i);

  for (auto& [index, beats] : by_line) {
    LineRec& rec = line(index);
    rec.pre = rec.cur;
    rec.pre_cycle = now;

    // Collect the bytes this burst writes in the line
    LineDelta delta;
    std::memset(delta.b, 0, kLineBytes);
    for (int i : beats) {
      int half = int((addrs[i] >> 5) & 1);
      uint32_t strb = b.strb[i];
      for (int k = 0; k < kBeatBytes; ++k)
        if ((strb >> k) & 1) {
          delta.b[half * kBeatBytes + k] = b.data[i].b[k];
          delta.mask |= 1ull << (half * kBeatBytes + k);
        }
    }

    for (auto& c : rec.cur) apply_delta(c, delta);

    // Note partial writes to beats that may be poisoned
    for (int half = 0; half < 2; ++half) {
      uint32_t strb = uint32_t(delta.mask >> (half * kBeatBytes));
      if (strb == 0 || strb == 0xffffffffu) continue;
      bool suspect = false;
      for (const auto& c : rec.cur) suspect |= ((c.suspect >> half) & 1) != 0;
      if (suspect) info.partial_suspect.push_back(PartialBeat{index, half, strb});
    }
    dedup(rec.cur);
    rec.hist.push_back(Group{b.uid, rec.cur, delta});
    history_lines_.insert(index);
    ++rec.writes;
  }
  writes_[b.uid] = info;
}

void RefModel::write_ack(uint64_t uid, uint8_t resp) {
  auto it = writes_.find(uid);
  if (it == writes_.end()) {
    failures().fail(strf("B for unknown write %llu", (unsigned long long)uid));
    return;
  }
  WriteInfo info = it->second;
  writes_.erase(it);
  unacked_.erase(uid);
  if (info.error != kRespOkay) {
    if (resp != info.error) failures().fail(strf("write %llu: BRESP %d, expected %d", (unsigned long long)uid, resp, info.error));
    return;
  }
  if (resp == kRespOkay) return;
  if (resp == kRespSlvErr && !info.partial_suspect.empty()) {
    ++slverr_writes;

    // Keep the poisoned beats unknown, whichever of them refused the bytes
    for (const auto& p : info.partial_suspect) {
      LineRec& rec = line(p.line);
      for (auto& c : rec.cur)
        for (int k = 0; k < kBeatBytes; ++k)
          if ((p.strb >> k) & 1) c.unknown |= 1ull << (p.half * kBeatBytes + k);
      dedup(rec.cur);

      // A replay at a persistence point must not apply the refused bytes either
      for (auto& g : rec.hist)
        if (g.uid == uid) g.delta.mask &= ~(uint64_t(p.strb) << (p.half * kBeatBytes));
    }
    return;
  }
  ++unexpected;
  failures().fail(strf("write %llu: BRESP %d where OKAY is expected", (unsigned long long)uid, resp));
}

ReadExpect RefModel::read_op(const HostBurst& b, uint64_t now) {
  ReadExpect e;
  e.uid = b.uid;
  e.error = burst_error(b);
  e.beat_addr = beat_addresses(b.addr, b.beats, b.size, b.burst);
  if (e.error != kRespOkay) return e;
  for (uint64_t a : e.beat_addr) {
    uint64_t index = a >> 6;
    if (e.lines.count(index)) continue;
    auto it = lines_.find(index);
    if (it == lines_.end()) {
      LineVal zero;
      std::memset(zero.b, 0, kLineBytes);
      e.lines[index] = {zero};
      e.line_writes[index] = 0;
      continue;
    }
    std::vector<LineVal> cands = it->second.cur;

    // Same-cycle write to this line: old or new, whole
    if (it->second.pre_cycle == now) cands.insert(cands.end(), it->second.pre.begin(), it->second.pre.end());
    dedup(cands);
    e.lines[index] = cands;
    e.line_writes[index] = it->second.writes;
  }
  return e;
}

void RefModel::read_beat(ReadExpect& e, int index, const Beat& data, uint8_t resp) {
  uint64_t addr = e.beat_addr[index];
  ++checked_beats;
  if (e.error != kRespOkay) {
    if (resp != e.error)
      failures().fail(strf("read %llu beat %d at %llx: RRESP %d, expected %d", (unsigned long long)e.uid, index,
                           (unsigned long long)addr, resp, e.error));
    return;
  }
  uint64_t li = addr >> 6;
  int half = int((addr >> 5) & 1);
  auto& cands = e.lines[li];
  std::vector<LineVal> kept;
  if (resp == kRespSlvErr) {
    for (const auto& c : cands)
      if ((c.suspect >> half) & 1) kept.push_back(c);
    if (kept.empty()) {
      ++unexpected;
      failures().fail(strf("read %llu beat %d at %llx: SLVERR on a beat that cannot be poisoned",
                           (unsigned long long)e.uid, index, (unsigned long long)addr));
      return;
    }
    ++slverr_reads;
    ++e.poisoned_beats;
  } else if (resp == kRespOkay) {
    for (const auto& c : cands) {
      bool match = true;
      for (int k = 0; k < kBeatBytes && match; ++k) {
        int byte = half * kBeatBytes + k;
        if (!((c.unknown >> byte) & 1) && c.b[byte] != data.b[k]) match = false;
      }
      if (match) kept.push_back(c);
    }
    if (kept.empty()) {
      Beat want;
      std::memcpy(want.b, cands[0].b + half * kBeatBytes, kBeatBytes);
      failures().fail(strf("read %llu beat %d at %llx: data mismatch (%zu candidates)\n  got  %s\n  want %s",
                           (unsigned long long)e.uid, index, (unsigned long long)addr, cands.size(),
                           hex_beat(data).c_str(), hex_beat(want).c_str()));
      return;
    }
  } else {
    failures().fail(strf("read %llu beat %d at %llx: RRESP %d", (unsigned long long)e.uid, index,
                         (unsigned long long)addr, resp));
    return;
  }
  cands = kept;

  // Narrow the line itself when nothing wrote it since the read
  auto it = lines_.find(li);
  if (it != lines_.end() && it->second.cur.size() > 1 && it->second.writes == e.line_writes[li]) {
    std::vector<LineVal> narrowed;
    for (const auto& c : it->second.cur)
      if (std::find(kept.begin(), kept.end(), c) != kept.end()) narrowed.push_back(c);
    if (!narrowed.empty()) it->second.cur = narrowed;
  }

  // With no write since the last persistence point, the read also narrows that point
  if (it != lines_.end() && it->second.hist.size() == 1 && it->second.writes == e.line_writes[li]) {
    auto& held = it->second.hist[0].vals;
    std::vector<LineVal> narrowed;
    for (const auto& c : held)
      if (std::find(kept.begin(), kept.end(), c) != kept.end()) narrowed.push_back(c);
    if (!narrowed.empty()) held = narrowed;
  }
}

bool RefModel::durable_values(const LineRec& rec, const std::unordered_set<uint64_t>& unacked, size_t* first_unacked,
                              std::vector<LineVal>* out) const {
  // Replay from the last value before the first unacknowledged write
  const auto& hist = rec.hist;
  size_t first = hist.size();
  for (size_t g = 1; g < hist.size(); ++g)
    if (unacked.count(hist[g].uid)) {
      first = g;
      break;
    }
  *first_unacked = first;
  if (first == hist.size()) {
    *out = hist.back().vals;
    return true;
  }

  // Acknowledged writes apply, each unacknowledged one may or may not
  std::vector<LineVal> cands = hist[first - 1].vals;
  for (size_t g = first; g < hist.size(); ++g) {
    std::vector<LineVal> next;
    bool optional = unacked.count(hist[g].uid) != 0;
    for (const auto& c : cands) {
      if (optional) next.push_back(c);
      LineVal v = c;
      apply_delta(v, hist[g].delta);
      next.push_back(v);
    }
    dedup(next);
    if (next.size() > 256) return false;
    cands.swap(next);
  }
  *out = cands;
  return true;
}

void RefModel::cut_history(const std::unordered_set<uint64_t>& unacked) {
  pending_cut_.clear();
  for (uint64_t index : history_lines_) {
    const LineRec& rec = lines_[index];
    size_t first = 0;
    std::vector<LineVal> held;
    if (durable_values(rec, unacked, &first, &held)) {
      // Every group so far folds into the values the flush may hold
      pending_cut_[index] = {rec.hist.size(), held};
    } else {
      // Too many unacknowledged writes to replay: keep every value from the first of them
      ++replay_fallbacks;
      pending_cut_[index] = {first - 1, {}};
    }
  }
}

void RefModel::flush_begin() {
  cut_history(unacked_);
  flush_pending_ = true;
}

void RefModel::flush_end() {
  if (!flush_pending_) return;
  for (auto& [index, cut] : pending_cut_) {
    auto& hist = lines_[index].hist;
    if (cut.second.empty()) {
      hist.erase(hist.begin(), hist.begin() + long(cut.first));
    } else {
      hist.erase(hist.begin(), hist.begin() + long(cut.first));
      hist.insert(hist.begin(), Group{0, cut.second, LineDelta()});
    }
    if (hist.size() == 1) history_lines_.erase(index);
  }
  pending_cut_.clear();
  flush_pending_ = false;
}

void RefModel::reset_lost() {
  // Each line holds some value it had since the last flush
  for (auto& [index, rec] : lines_) {
    std::vector<LineVal> all;
    for (const auto& g : rec.hist) all.insert(all.end(), g.vals.begin(), g.vals.end());
    dedup(all);
    rec.cur = all;

    // Restart the history from the reset, so a later flush keeps the value the line now holds
    rec.hist.assign(1, Group{0, all, LineDelta()});
    rec.pre_cycle = ~0ull;
    ++rec.writes;
  }
  history_lines_.clear();
  writes_.clear();
  unacked_.clear();
  pending_cut_.clear();
  flush_pending_ = false;
}

void RefModel::reset_after_drain() {
  // Acknowledged writes survive, unacknowledged lines are old or new, and the drain is the new persistence point
  cut_history(unacked_);
  flush_pending_ = true;
  flush_end();
  reset_lost();
}

void RefModel::mark_suspect_frame(uint64_t lfn) {
  for (uint64_t l = 0; l < 64; ++l) {
    LineRec& rec = line((lfn << 6) | l);
    for (auto& c : rec.cur) c.suspect = 3;
    for (auto& g : rec.hist)
      for (auto& c : g.vals) c.suspect = 3;
    dedup(rec.cur);
  }
}

void RefModel::mark_suspect_lines(uint64_t lfn, uint64_t line_mask) {
  for (uint64_t l = 0; l < 64; ++l) {
    if (!((line_mask >> l) & 1)) continue;
    LineRec& rec = line((lfn << 6) | l);
    for (auto& c : rec.cur) c.suspect = 3;
    for (auto& g : rec.hist)
      for (auto& c : g.vals) c.suspect = 3;
    dedup(rec.cur);
  }
}

Beat RefModel::value(uint64_t addr) const {
  Beat x = zero_beat();
  auto it = lines_.find(addr >> 6);
  if (it != lines_.end()) std::memcpy(x.b, it->second.cur[0].b + ((addr >> 5) & 1) * kBeatBytes, kBeatBytes);
  return x;
}

int RefModel::candidates(uint64_t addr) const {
  auto it = lines_.find(addr >> 6);
  return it == lines_.end() ? 1 : int(it->second.cur.size());
}

}  // namespace iol
