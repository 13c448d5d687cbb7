// Harness common types
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

namespace iol {

// Interface constants
constexpr int kBeatBytes = 32;
constexpr int kLineBytes = 64;
constexpr int kFrameBytes = 4096;
constexpr int kBeatsPerFrame = 128;
constexpr int kPacketBeats = 130;
constexpr int kFramesPerPair = 8;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespExOkay = 1;
constexpr uint8_t kRespSlvErr = 2;
constexpr uint8_t kRespDecErr = 3;
constexpr uint8_t kBurstFixed = 0;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kBurstWrap = 2;

// NAND opcodes and page types
constexpr int kNandRead = 1;
constexpr int kNandProgram = 2;
constexpr int kNandErase = 3;
constexpr int kNandSuspend = 4;
constexpr int kNandResume = 5;
constexpr int kNandStatus = 6;
constexpr uint8_t kPageEmpty = 0x00;
constexpr uint8_t kPageData = 0x01;
constexpr uint8_t kPageErased = 0xff;

// DRAM regions at their reset bases
constexpr uint64_t kDramL2pBase = 0x000000000ull;
constexpr uint64_t kDramP2lBase = 0x080000000ull;
constexpr uint64_t kDramCacheBase = 0x100000000ull;
constexpr uint64_t kDramStagingBase = 0x108000000ull;
constexpr uint64_t kDramJournalBase = 0x108200000ull;
constexpr uint64_t kDramJournalBytes = 64 * 1024;
constexpr uint64_t kDramPoisonBase = 0x108400000ull;

// Register offsets
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00c;
constexpr uint32_t kRegIrqStatus = 0x010;
constexpr uint32_t kRegIrqEnable = 0x014;
constexpr uint32_t kRegFrameBudget = 0x020;
constexpr uint32_t kRegFrameHigh = 0x024;
constexpr uint32_t kRegLineBudget = 0x028;
constexpr uint32_t kRegLineHigh = 0x02c;
constexpr uint32_t kRegGcLow = 0x040;
constexpr uint32_t kRegGcHigh = 0x044;
constexpr uint32_t kRegGcReserve = 0x048;
constexpr uint32_t kRegWearDelta = 0x04c;
constexpr uint32_t kRegMinRun = 0x050;
constexpr uint32_t kRegRetryLimit = 0x054;
constexpr uint32_t kRegCkptRate = 0x058;
constexpr uint32_t kRegBaseL2p = 0x060;
constexpr uint32_t kRegBaseP2l = 0x064;
constexpr uint32_t kRegBaseCache = 0x068;
constexpr uint32_t kRegBaseStaging = 0x06c;
constexpr uint32_t kRegBaseJournal = 0x070;
constexpr uint32_t kRegBasePoison = 0x074;
constexpr uint32_t kRegDirtyFrames = 0x080;
constexpr uint32_t kRegDirtyLines = 0x084;
constexpr uint32_t kRegFreeBlocks = 0x088;
constexpr uint32_t kRegLogicalFrames = 0x08c;
constexpr uint32_t kRegGeometry = 0x090;
constexpr uint32_t kRegCacheGeometry = 0x094;
constexpr uint32_t kRegBlockSelect = 0x098;
constexpr uint32_t kRegBlockInfo = 0x09c;
constexpr uint32_t kRegRecoveryStatus = 0x0b0;
constexpr uint32_t kRegRecoveryCycles = 0x0b4;
constexpr uint32_t kRegGcBlocks = 0x0c0;
constexpr uint32_t kRegGcFrames = 0x0c4;
constexpr uint32_t kRegHostFrames = 0x0c8;
constexpr uint32_t kRegErrlogStatus = 0x100;
constexpr uint32_t kRegErrlogEntry = 0x104;
constexpr uint32_t kRegErrlogInfo = 0x108;
constexpr uint32_t kRegErrlogPop = 0x10c;
constexpr uint32_t kRegHistCtrl = 0x200;
constexpr uint32_t kRegHistMax = 0x210;
constexpr uint32_t kRegHistBase = 0x400;

// One 32-byte beat
struct Beat {
  uint8_t b[kBeatBytes];
  bool operator==(const Beat& o) const { return std::memcmp(b, o.b, kBeatBytes) == 0; }
  bool operator!=(const Beat& o) const { return !(*this == o); }
  void fill(uint8_t v) { std::memset(b, v, kBeatBytes); }
  uint64_t word(int i) const {
    uint64_t v;
    std::memcpy(&v, b + 8 * i, 8);
    return v;
  }
  void set_word(int i, uint64_t v) { std::memcpy(b + 8 * i, &v, 8); }
  // Little-endian field of up to 64 bits
  uint64_t field(int lsb, int width) const {
    uint64_t v = 0;
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      if ((b[bit >> 3] >> (bit & 7)) & 1) v |= 1ull << i;
    }
    return v;
  }
  void set_field(int lsb, int width, uint64_t v) {
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      uint8_t m = uint8_t(1u << (bit & 7));
      if ((v >> i) & 1)
        b[bit >> 3] |= m;
      else
        b[bit >> 3] &= uint8_t(~m);
    }
  }
};

inline Beat zero_beat() {
  Beat x;
  x.fill(0);
  return x;
}

std::string hex_beat(const Beat& beat);

// Simulation failure, raised by the first broken check
struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

// Failure record shared by models
class Failures {
 public:
  void fail(const std::string& reason) {
    if (first_.empty()) first_ = reason;
    ++count_;
    if (count_ <= 20 && !quiet) std::printf("ERROR: %s\n", reason.c_str());
  }
  void invariant(const std::string& reason) {
    ++invariant_count_;
    fail("invariant: " + reason);
  }
  bool failed() const { return count_ != 0; }
  const std::string& first() const { return first_; }
  int count() const { return count_; }
  int invariant_count() const { return invariant_count_; }
  bool quiet = false;

  void clear() {
    first_.clear();
    count_ = 0;
    invariant_count_ = 0;
  }

 private:
  std::string first_;
  int count_ = 0;
  int invariant_count_ = 0;
};

Failures& failures();

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// Deterministic random source
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t s) { engine_.seed(s); }
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return p > 0 && (next() >> 11) * (1.0 / 9007199254740992.0) < p; }
  Beat beat() {
    Beat x;
    for (int i = 0; i < 4; ++i) x.set_word(i, next());
    return x;
  }

 private:
  std::mt19937_64 engine_;
};

// Mix a key into a well-spread word
inline uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Physical frame address fields
struct Pfa {
  static uint32_t make(int die, int block, int page, int plane, int slot) {
    return (uint32_t(die) << 25) | (uint32_t(block) << 14) | (uint32_t(page) << 3) |
           (uint32_t(plane) << 2) | uint32_t(slot);
  }
  static int die(uint32_t p) { return (p >> 25) & 0xf; }
  static int block(uint32_t p) { return (p >> 14) & 0x7ff; }
  static int page(uint32_t p) { return (p >> 3) & 0x7ff; }
  static int plane(uint32_t p) { return (p >> 2) & 1; }
  static int slot(uint32_t p) { return p & 3; }
  static std::string str(uint32_t p) {
    return strf("d%d/b%d/p%d/pl%d/s%d", die(p), block(p), page(p), plane(p), slot(p));
  }
};

}  // namespace iol
