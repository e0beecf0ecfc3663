#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "orw_isa.h"

namespace orw {

constexpr uint64_t kNoCycle = ~uint64_t{0};

// an issued instruction as the ports and the trace show it, with kNoCycle for what has not happened yet
struct EntrySeen {
  Decoded inst;
  bool port = false;
  uint64_t issue = 0;
  // first presentation at its port, by which its sources were read
  uint64_t read = kNoCycle;
  // last result transfer
  uint64_t result = kNoCycle;
  uint64_t retire = kNoCycle;
};

enum Blocker : int {
  kBlockAluFma,
  kBlockSfuMedia,
  kBlockLoad,
  kBlockStoreWait,
  kBlockBarrier,
  kBlockControl,
  kBlockFull,
  kBlockStoreOperand,
  kBlockUnseen,
  kBlockers
};

extern const char *const kBlockerNames[kBlockers];

struct Block {
  Blocker kind = kBlockUnseen;
  uint64_t issue = kNoCycle;
};

// the oldest entry that keeps a warp's next instruction from being ready in the scoreboard at cycle `at`,
// given the warp's entries from oldest to youngest
Block find_blocker(const Decoded &next, const std::vector<EntrySeen> &entries, uint64_t at);

// scoreboard stall cycles of each partition by the class of the oldest blocking entry of its warps
class BlockBreakdown {
 public:
  // a record in cycle C describes a pick judged on the registered state of C-3
  static constexpr uint64_t kRecordLag = 3;

  void start() { counting_ = true; }
  void stop() { counting_ = false; }
  bool counting() const { return counting_; }

  void retired(uint32_t warp, const EntrySeen &entry);
  const std::deque<EntrySeen> &recent(uint32_t warp, uint64_t cycle);
  void count(int partition, const std::vector<Block> &warps);
  void report() const;

 private:
  bool counting_ = false;
  uint64_t stalls_[2] = {};
  uint64_t counts_[2][kBlockers] = {};
  std::deque<EntrySeen> recent_[kWarps];
};

}  // namespace orw
