#include "orw_blocking.h"

#include <cstdio>

namespace orw {

const char *const kBlockerNames[kBlockers] = {
    "ALU or FMA result",     "SFU or media result",   "load result",          "store behind older result",
    "BAR behind older",      "control in SIMT unit",  "eight entries pending", "store operand unread",
    "no blocker seen"};

namespace {

constexpr uint64_t kRelease = 2;
constexpr int kEntries = 8;

Blocker unit_class(const Decoded &inst) {
  switch (inst.port) {
    case kPortAlu:
    case kPortFma: return kBlockAluFma;
    case kPortSfu:
    case kPortMedia: return kBlockSfuMedia;
    case kPortLsu: return inst.opcode == kLd ? kBlockLoad : kBlockStoreOperand;
    default: return kBlockControl;
  }
}

bool reads_register(const Decoded &inst, uint8_t reg) {
  for (int slot = 0; slot < 3; ++slot)
    if (inst.src_valid[slot] && inst.src[slot] == reg) return true;
  return false;
}

}  // namespace

Block find_blocker(const Decoded &next, const std::vector<EntrySeen> &entries, uint64_t at) {
  const bool barrier = next.opcode == kBar;
  int valid = 0;
  uint64_t oldest = kNoCycle;
  for (const EntrySeen &entry : entries) {
    if (entry.retire != kNoCycle && entry.retire <= at) continue;
    ++valid;
    if (oldest == kNoCycle) oldest = entry.issue;
    const Decoded &prior = entry.inst;
    const bool control = is_control(prior.opcode);
    const bool woken = entry.port && entry.result != kNoCycle && entry.result <= at;
    const bool done = entry.port ? entry.result != kNoCycle && entry.result + kRelease <= at : !control;
    if (barrier) return {kBlockBarrier, entry.issue};
    if (control && !done) return {kBlockControl, entry.issue};
    if (done) continue;
    if (next.opcode == kSt && prior.port != kPortLsu) return {kBlockStoreWait, entry.issue};

    // raw, waw and war on registers and predicates
    bool hazard = false;
    if (prior.dst_valid && prior.dst_predicate) {
      hazard = (!woken && (next.guard == prior.dst || (next.pred_src_valid && next.pred_src == prior.dst))) ||
               (next.dst_valid && next.dst_predicate && next.dst == prior.dst);
    } else if (prior.dst_valid) {
      hazard = (!woken && reads_register(next, prior.dst)) ||
               (next.dst_valid && !next.dst_predicate && next.dst == prior.dst);
    }
    if (entry.port && (entry.read == kNoCycle || entry.read > at) && next.dst_valid && !next.dst_predicate &&
        reads_register(prior, next.dst))
      hazard = true;
    if (hazard) return {unit_class(prior), entry.issue};
  }
  if (valid >= kEntries) return {kBlockFull, oldest};
  return {};
}

void BlockBreakdown::retired(uint32_t warp, const EntrySeen &entry) {
  if (warp < kWarps) recent_[warp].push_back(entry);
}

// entries that retired within the lag of the stall record still counted at its pick
const std::deque<EntrySeen> &BlockBreakdown::recent(uint32_t warp, uint64_t cycle) {
  auto &list = recent_[warp];
  while (!list.empty() && list.front().retire + kRecordLag < cycle) list.pop_front();
  return list;
}

// a warp held by an uncompleted control instruction reports Control before Scoreboard, so it names the
// record only when no other warp is blocked
void BlockBreakdown::count(int partition, const std::vector<Block> &warps) {
  if (!counting_) return;
  ++stalls_[partition];
  Block pick;
  Block control;
  for (const Block &block : warps) {
    Block &slot = block.kind == kBlockControl ? control : pick;
    if (block.kind != kBlockUnseen && block.issue < slot.issue) slot = block;
  }
  if (pick.kind == kBlockUnseen) pick = control;
  ++counts_[partition][pick.kind];
}

void BlockBreakdown::report() const {
  for (int partition = 0; partition < 2; ++partition) {
    const double total = stalls_[partition] ? static_cast<double>(stalls_[partition]) : 1.0;
    std::printf("window: scoreboard stalls, partition %d: %llu cycles\n", partition,
                static_cast<unsigned long long>(stalls_[partition]));
    for (int kind = 0; kind < kBlockers; ++kind)
      std::printf("window: scoreboard stalls, partition %d, %s: %llu (%.1f%%)\n", partition, kBlockerNames[kind],
                  static_cast<unsigned long long>(counts_[partition][kind]), 100.0 * counts_[partition][kind] / total);
  }
}

}  // namespace orw
