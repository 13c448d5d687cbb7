// Shadow mapping built from the journal ring
#pragma once

#include "dram_model.h"
#include "nand_model.h"

#include <array>

namespace iol {

class ShadowMap {
 public:
  explicit ShadowMap(uint64_t logical_frames) : logical_frames_(logical_frames) {}

  void on_dram_write(const DramWrite& write);
  // Recovery rebuilds the mapping with new journal entries, so the order check starts afresh
  void invalidate(const std::string& why) {
    valid_ = false;
    why_ = why;
    l2p_.clear();
    seq_.clear();
    partial_.clear();
  }
  bool valid() const { return valid_; }
  const std::string& why() const { return why_; }

  // Mapping views
  bool lookup(uint32_t lfn, uint32_t* pfa) const;
  std::map<uint32_t, int> block_counts() const;
  size_t mapped() const { return l2p_.size(); }
  uint64_t entries() const { return entries_; }

  // Check every home against the NAND contents; return the number of faults
  int check_homes(const NandModel& nand) const;

  std::function<void(uint32_t lfn, uint32_t word, uint64_t seq)> on_entry;

 private:
  void take_entry(const uint8_t* entry);

  uint64_t logical_frames_;
  bool valid_ = true;
  std::string why_;
  uint64_t entries_ = 0;
  std::unordered_map<uint32_t, uint32_t> l2p_;
  std::unordered_map<uint32_t, uint64_t> seq_;
  std::unordered_map<uint64_t, std::pair<std::array<uint8_t, 16>, uint16_t>> partial_;
};

}  // namespace iol
