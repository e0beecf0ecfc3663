#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "orw_isa.h"
#include "orw_workload.h"

namespace orw {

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

// Every lane is in exactly one of the running group (active), the runnable, waiting and exited masks.
// The PC of a running lane is the group's pc, and thread_pc holds the PC of every parked or waiting lane.
struct WarpState {
  bool resident = false;
  bool ended = false;
  bool trapped = false;
  bool at_barrier = false;
  Launch launch;
  uint32_t pc = 0;
  uint32_t active = 0;
  uint32_t runnable = 0;
  uint32_t waiting = 0;
  uint32_t exited = 0;
  std::array<uint32_t, kLanes> thread_pc{};
  std::array<uint8_t, kLanes> wait_barrier{};
  uint32_t convergence[kConvergenceBarriers] = {};
  uint32_t lane_pointer = 0;
  uint32_t backward_count = 0;
  uint32_t quantum = 1;
  std::vector<std::array<uint32_t, kLanes>> regs;
  uint32_t preds[7] = {};
  uint64_t steps = 0;
  uint64_t switches = 0;
  uint64_t yields = 0;
  // most groups that the warp held at once, the running group and the runnable lanes by PC
  uint32_t most_groups = 1;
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
  bool backward = false;
  // a group was selected after the switch that this instruction made, by YIELD or the quantum when yielded
  bool switched = false;
  bool yielded = false;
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

  // returns false and fills error when the launch is refused. A good launch latches yield_quantum.
  bool launch(const Launch &launch, bool slot_busy, TrapRecord *error);
  Step step(uint32_t warp);
  void release_barrier(uint32_t warp);
  // ends a warp that the model would run on, such as one that trapped in the design
  void drop(uint32_t warp);
  void undo_store(const Step &step);

  // runs every launch to completion with its own warp scheduler
  bool run(uint64_t max_steps, std::string *error);

  uint32_t read_word(uint32_t addr) const;
  bool barrier_ready(uint32_t warp) const;

  const Workload &workload;
  // a load or store outside the warp's memory completes instead of trapping, so that a second model can
  // follow the instructions that issue behind a poisoned load
  bool ignore_poison = false;
  // run prints every step
  bool trace = false;
  // the YIELD_QUANTUM register as the next launch sees it
  uint32_t yield_quantum = kYieldQuantumReset;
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
  void park(WarpState &warp, uint32_t lanes, uint32_t pc);
  void release_after_exit(WarpState &warp);
  void backward_branch(WarpState &warp, Step &step);
  void select(WarpState &warp, Step &step, uint32_t parked, bool voluntary);
  void count_groups(WarpState &warp);
  bool address_ok(uint32_t warp, uint32_t addr) const;
  uint32_t guard_mask(const WarpState &warp, const Decoded &inst) const;

  BarrierOwner barriers_[kBarriers];
};

}  // namespace orw
