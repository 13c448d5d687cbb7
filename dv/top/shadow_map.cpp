// Shadow mapping built from the journal ring

#include "shadow_map.h"

namespace iol {

void ShadowMap::on_dram_write(const DramWrite& w) {
  if (w.addr < kDramJournalBase || w.addr >= kDramJournalBase + kDramJournalBytes) return;

  // Collect each 16-byte entry until all its bytes arrived
  for (int half = 0; half < 2; ++half) {
    uint32_t strb = (w.strb >> (half * 16)) & 0xffff;
    if (!strb) continue;
    uint64_t slot = (w.addr + half * 16) >> 4;
    auto& acc = partial_[slot];
    for (int k = 0; k < 16; ++k)
      if ((strb >> k) & 1) acc.first[k] = w.data.b[half * 16 + k];
    acc.second |= uint16_t(strb);
    if (acc.second == 0xffff) {
      take_entry(acc.first.data());
      partial_.erase(slot);
    }
  }
}

void ShadowMap::take_entry(const uint8_t* e) {
  uint32_t lfn, word;
  uint64_t seq;
  std::memcpy(&lfn, e, 4);
  std::memcpy(&word, e + 4, 4);
  std::memcpy(&seq, e + 8, 8);
  ++entries_;
  if (lfn >= logical_frames_) {
    failures().fail(strf("journal entry for LFN %u past the logical capacity", lfn));
    return;
  }

  // A newer copy never carries an older sequence number
  auto s = seq_.find(lfn);
  if (s != seq_.end() && seq < s->second)
    failures().invariant(strf("journal: LFN %u sequence %llu after %llu", lfn, (unsigned long long)seq,
                              (unsigned long long)s->second));
  seq_[lfn] = seq;
  if ((word >> 31) & 1)
    l2p_[lfn] = word & 0x1fffffffu;
  else
    l2p_.erase(lfn);
  if (on_entry) on_entry(lfn, word, seq);
}

bool ShadowMap::lookup(uint32_t lfn, uint32_t* pfa) const {
  auto it = l2p_.find(lfn);
  if (it == l2p_.end()) return false;
  *pfa = it->second;
  return true;
}

std::map<uint32_t, int> ShadowMap::block_counts() const {
  std::map<uint32_t, int> counts;
  for (const auto& [lfn, pfa] : l2p_) ++counts[(uint32_t(Pfa::die(pfa)) << 11) | uint32_t(Pfa::block(pfa))];
  return counts;
}

int ShadowMap::check_homes(const NandModel& nand) const {
  int faults = 0;
  std::unordered_map<uint32_t, uint32_t> owner;
  for (const auto& [lfn, pfa] : l2p_) {
    auto o = owner.find(pfa);
    if (o != owner.end()) {
      failures().invariant(strf("LFN %u and %u share home %s", lfn, o->second, Pfa::str(pfa).c_str()));
      ++faults;
    }
    owner[pfa] = lfn;
    const FrameInfo* info = nand.frame_info(pfa);
    if (!info) {
      failures().invariant(strf("LFN %u maps to %s, which holds no programmed frame", lfn, Pfa::str(pfa).c_str()));
      ++faults;
    } else if (info->type != kPageData || info->lfn != lfn) {
      failures().invariant(strf("LFN %u maps to %s, which holds type %02x for LFN %u", lfn, Pfa::str(pfa).c_str(),
                                info->type, info->lfn));
      ++faults;
    }
    if (faults > 10) break;
  }
  return faults;
}

}  // namespace iol
