#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>

#include "orw_isa.h"

namespace orw {

// one dispatch on the load-store port, with lanes numbered across the whole warp
struct LsuRequest {
  uint32_t warp = 0;
  uint32_t tag = 0;
  bool store = false;
  int half = 0;
  uint32_t lanes = 0;
  std::array<uint32_t, kLanes> addr{};
  std::array<uint32_t, kLanes> data{};
  // a lane is misaligned or outside the warp's memory, or the access is aimed at
  bool bad = false;
};

// The memory side of the load-store port. The accesses of a warp are performed in the order of their
// presentation, each no later than its first offered result, and an access presented after a poisoned
// one of its warp is discarded until warp_done. At half rate the two halves of a store are performed
// together.
class LoadStoreUnit {
 public:
  LoadStoreUnit(std::map<uint32_t, uint32_t> &memory, bool half_rate) : memory_(memory), half_rate_(half_rate) {}

  uint64_t present(const LsuRequest &request);
  // the result carries poison and no data
  bool poisoned(uint64_t id) const;
  bool discarded(uint64_t id) const;
  // a store half that will be performed is answered only once its high half has been presented
  bool answerable(uint64_t id) const;
  // performs the access and every older one of its warp, and gives a load's words
  void perform(uint64_t id, std::array<uint32_t, kLanes> *words);
  void answered(uint64_t id);
  void warp_done(uint32_t warp);
  void reset();

  bool discarding(uint32_t warp) const { return warps_[warp].discarding; }
  // the warp's poisoned access was answered and a discarded access of the warp is still held
  bool discard_held(uint32_t warp) const;
  // an access with this tag is held
  bool holds_tag(uint32_t tag) const;
  // a low store half waits for its high half
  bool split_open(uint32_t warp) const { return warps_[warp].open_store != 0; }
  size_t outstanding(uint32_t warp) const;

  uint64_t discards = 0;
  uint64_t split_faults = 0;

 private:
  struct Access {
    LsuRequest request;
    bool discarded = false;
    bool performed = false;
    bool waiting_high = false;
    uint64_t partner = 0;
    std::array<uint32_t, kLanes> words{};
  };
  struct WarpQueue {
    bool discarding = false;
    bool poison_answered = false;
    uint64_t open_store = 0;
    std::deque<uint64_t> order;
  };

  void perform_one(Access &access);
  void write_lanes(const LsuRequest &request);

  std::map<uint32_t, uint32_t> &memory_;
  bool half_rate_;
  std::map<uint64_t, Access> accesses_;
  WarpQueue warps_[kWarps];
  uint64_t next_id_ = 1;
};

}  // namespace orw
