#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "orw_isa.h"
#include "orw_workload.h"

namespace orw {

struct StackEntry {
  bool diverge = false;
  uint32_t pc = 0;
  uint32_t mask = 0;
};

// a block moved between the on-chip stack and the backing store
struct StackBlock {
  bool fill = false;
  uint32_t block = 0;
};

struct TrapRecord {
  uint32_t warp = 0;
  uint32_t cta = 0;
  uint32_t pc = 0;
  uint32_t cause = 0;
  uint32_t mask = 0;
};

struct ExitRecord {
  uint32_t warp = 0;
  uint32_t cta = 0;
  bool trapped = false;
  uint32_t cause = 0;
};

struct WarpState {
  bool resident = false;
  bool ended = false;
  bool trapped = false;
  bool at_barrier = false;
  Launch launch;
  uint32_t pc = 0;
  uint32_t active = 0;
  uint32_t exited = 0;
  std::vector<StackEntry> stack;
  std::vector<std::array<uint32_t, kLanes>> regs;
  uint32_t preds[7] = {};
  uint64_t steps = 0;
  uint32_t max_depth = 0;
  uint32_t on_chip = 0;
  uint32_t spilled = 0;
  std::vector<StackBlock> blocks;
  // a trap leaves the warp's backing store undefined, so its blocks are not compared
  bool backing_store_defined = true;
  // no load or store may use the backing store from the launch until it is released
  bool backing_store_reserved = false;
  uint32_t barriers = 0;
  // loads and stores stepped since the launch
  uint32_t accesses = 0;
};

// everything one instruction did, for comparison against the design
struct Step {
  bool valid = false;
  uint32_t warp = 0;
  uint32_t pc = 0;
  Decoded inst;
  uint32_t active = 0;
  uint32_t mask = 0;
  bool trap = false;
  uint32_t cause = 0;
  std::array<std::array<uint32_t, kLanes>, 3> operand{};
  uint32_t pred_operand = 0;
  bool reg_write = false;
  uint32_t value[kLanes] = {};
  bool pred_write = false;
  uint32_t pred_value = 0;
  bool ended = false;
  bool barrier_wait = false;
  uint32_t stack_depth = 0;
  // a load or store: its number among the warp's loads and stores, and whether a poison aim names it
  uint32_t access = 0;
  bool aimed_poison = false;
  // the words a store overwrote, so that a store squashed before it was presented can be undone
  uint32_t store_lanes = 0;
  uint32_t store_existed = 0;
  std::array<uint32_t, kLanes> store_addr{};
  std::array<uint32_t, kLanes> store_before{};
};

class Model {
 public:
  explicit Model(const Workload &workload);

  // returns false and fills error when the launch is refused
  bool launch(const Launch &launch, bool slot_busy, TrapRecord *error);
  Step step(uint32_t warp);
  void release_barrier(uint32_t warp);
  // ends a warp that the model would run on, such as one that trapped in the design
  void drop(uint32_t warp);
  // the backing store becomes memory again, at the end of the warp or at the design's lsu_warp_done
  void release_backing_store(uint32_t warp);
  void undo_store(const Step &step);

  // runs every launch to completion with its own warp scheduler
  bool run(uint64_t max_steps, std::string *error);

  uint32_t read_word(uint32_t addr) const;
  bool barrier_ready(uint32_t warp) const;
  uint32_t spill_depth_limit(const WarpState &warp) const;

  const Workload &workload;
  // a load or store outside the warp's memory completes instead of trapping, so that a second model can
  // follow the instructions that issue behind a poisoned load
  bool ignore_poison = false;
  // backing stores stay reserved after the end of their warp until release_backing_store
  bool release_on_pulse = false;
  std::map<uint32_t, uint32_t> memory;
  WarpState warps[kWarps];
  std::vector<TrapRecord> traps;
  std::vector<ExitRecord> exits;
  uint64_t total_steps = 0;

 private:
  struct BarrierOwner {
    bool active = false;
    uint32_t cta = 0;
    uint32_t ended = 0;
    uint32_t launched = 0;
    uint32_t cta_warps = 0;
  };

  void trap(WarpState &warp, Step &step, uint32_t cause, uint32_t mask);
  void end_warp(WarpState &warp, bool trapped, uint32_t cause);
  bool push(WarpState &warp, Step &step, bool diverge, uint32_t pc, uint32_t mask);
  void pop_discarding(WarpState &warp);
  void pop(WarpState &warp);
  bool address_ok(uint32_t warp, uint32_t addr) const;
  bool in_backing_store(uint32_t addr) const;
  uint32_t guard_mask(const WarpState &warp, const Decoded &inst) const;

  BarrierOwner barriers_[kBarriers];
};

}  // namespace orw
