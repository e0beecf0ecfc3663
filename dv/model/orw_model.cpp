#include "orw_model.h"

#include <cstdio>

#include "orw_exec.h"

namespace orw {

Model::Model(const Workload &workload)
    : workload(workload),
      yield_quantum(workload.yield_quantum >= 0 ? static_cast<uint32_t>(workload.yield_quantum) : kYieldQuantumReset),
      memory(workload.memory) {}

uint32_t Model::read_word(uint32_t addr) const {
  const auto found = memory.find(addr);
  return found == memory.end() ? 0u : found->second;
}

bool Model::launch(const Launch &launch, bool slot_busy, TrapRecord *error) {
  const bool bad = slot_busy || launch.warp >= kWarps || launch.reg_count == 0 || launch.reg_count > kMaxRegs ||
                   launch.reg_base + launch.reg_count > kPartitionRows || launch.cta_warps == 0 ||
                   launch.cta_warps > kWarps || launch.mask == 0 || launch.barrier >= kBarriers ||
                   (barriers_[launch.barrier].active &&
                    (barriers_[launch.barrier].cta != launch.cta ||
                     barriers_[launch.barrier].launched >= barriers_[launch.barrier].cta_warps ||
                     barriers_[launch.barrier].cta_warps != launch.cta_warps));
  if (bad) {
    *error = {launch.warp, launch.cta, launch.start_pc, kCauseLaunchError, launch.mask};
    traps.push_back(*error);
    return false;
  }
  BarrierOwner &owner = barriers_[launch.barrier];
  if (!owner.active) owner = {true, launch.cta, 0, 0, launch.cta_warps};
  ++owner.launched;

  WarpState &warp = warps[launch.warp];
  warp = WarpState();
  warp.resident = true;
  warp.launch = launch;
  warp.pc = launch.start_pc;
  warp.active = launch.mask;
  warp.exited = ~launch.mask;
  warp.quantum = (yield_quantum & 0xFFu) ? yield_quantum & 0xFFu : 1u;
  warp.regs.assign(launch.reg_count, {});
  return true;
}

// lanes in reverse, so that the oldest word of an address written by two lanes comes back
void Model::undo_store(const Step &step) {
  for (int lane = kLanes - 1; lane >= 0; --lane) {
    if (!(step.store_lanes >> lane & 1u)) continue;
    if (step.store_existed >> lane & 1u)
      memory[step.store_addr[lane]] = step.store_before[lane];
    else
      memory.erase(step.store_addr[lane]);
  }
}

void Model::end_warp(WarpState &warp, bool trapped, uint32_t cause) {
  warp.ended = true;
  warp.trapped = trapped;
  warp.at_barrier = false;
  exits.push_back({warp.launch.warp, warp.launch.cta, trapped, cause});
  BarrierOwner &owner = barriers_[warp.launch.barrier];
  if (owner.active && owner.cta == warp.launch.cta && ++owner.ended >= owner.cta_warps) owner.active = false;
}

void Model::trap(WarpState &warp, Step &step, uint32_t cause, uint32_t mask) {
  step.trap = true;
  step.cause = cause;
  step.ended = true;
  traps.push_back({warp.launch.warp, warp.launch.cta, step.pc, cause, mask});
  end_warp(warp, true, cause);
}

void Model::park(WarpState &warp, uint32_t lanes, uint32_t pc) {
  warp.runnable |= lanes;
  for (int lane = 0; lane < kLanes; ++lane)
    if (lanes >> lane & 1u) warp.thread_pc[lane] = pc;
}

// every barrier with waiting lanes whose live lanes all wait at it lets them go at their resume addresses
void Model::release_after_exit(WarpState &warp) {
  for (uint32_t barrier = 0; barrier < kConvergenceBarriers; ++barrier) {
    uint32_t here = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      if ((warp.waiting >> lane & 1u) && warp.wait_barrier[lane] == barrier) here |= 1u << lane;
    if (!here || (warp.convergence[barrier] & ~warp.exited & ~here)) continue;
    warp.waiting &= ~here;
    warp.runnable |= here;
    warp.convergence[barrier] = 0;
  }
}

// the running group has moved to its target
void Model::backward_branch(WarpState &warp, Step &step) {
  step.backward = true;
  if (warp.backward_count < warp.quantum) ++warp.backward_count;
  if (warp.backward_count != warp.quantum || !warp.runnable) return;
  const uint32_t group = warp.active;
  park(warp, group, warp.pc);
  warp.active = 0;
  select(warp, step, group, true);
}

// the rotating pick of a leader among the runnable lanes, and every runnable lane at the leader's PC with it
void Model::select(WarpState &warp, Step &step, uint32_t parked, bool voluntary) {
  uint32_t candidates = warp.runnable;
  if (voluntary && (candidates & ~parked)) candidates &= ~parked;
  if (!candidates) {
    warp.active = 0;
    if (warp.waiting)
      trap(warp, step, kCauseDeadlock, step.mask);
    else
      end_warp(warp, false, kCauseNone);
    return;
  }
  uint32_t leader = warp.lane_pointer % kLanes;
  while (!(candidates >> leader & 1u)) leader = (leader + 1) % kLanes;
  const uint32_t pc = warp.thread_pc[leader];
  uint32_t group = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if ((warp.runnable >> lane & 1u) && warp.thread_pc[lane] == pc) group |= 1u << lane;
  warp.runnable &= ~group;
  warp.active = group;
  warp.pc = pc;
  warp.lane_pointer = (leader + 1) % kLanes;
  warp.backward_count = 0;
  step.switched = true;
  step.yielded = voluntary;
  ++warp.switches;
  if (voluntary) ++warp.yields;
}

void Model::count_groups(WarpState &warp) {
  uint32_t groups = warp.active ? 1 : 0;
  uint32_t left = warp.runnable;
  while (left) {
    const uint32_t pc = warp.thread_pc[lowest_lane(left)];
    for (int lane = 0; lane < kLanes; ++lane)
      if ((left >> lane & 1u) && warp.thread_pc[lane] == pc) left &= ~(1u << lane);
    ++groups;
  }
  if (groups > warp.most_groups) warp.most_groups = groups;
}

bool Model::address_ok(uint32_t warp, uint32_t addr) const {
  if (addr & 3u) return false;
  for (const auto &window : workload.windows[warp])
    if (addr >= window.base && addr < window.limit) return true;
  return false;
}

uint32_t Model::guard_mask(const WarpState &warp, const Decoded &inst) const {
  const uint32_t value = inst.guard == 7 ? kFullMask : warp.preds[inst.guard];
  return warp.active & (inst.guard_negate ? ~value : value);
}

bool Model::barrier_ready(uint32_t warp_index) const {
  const WarpState &warp = warps[warp_index];
  uint32_t arrived = 0;
  for (const auto &other : warps) {
    if (!other.resident || other.launch.cta != warp.launch.cta) continue;
    if (other.ended || other.at_barrier) ++arrived;
  }
  return arrived >= warp.launch.cta_warps;
}

void Model::drop(uint32_t warp_index) {
  WarpState &warp = warps[warp_index];
  if (warp.resident && !warp.ended) end_warp(warp, true, kCauseNone);
}

void Model::release_barrier(uint32_t warp_index) {
  WarpState &warp = warps[warp_index];
  if (!warp.at_barrier) return;
  warp.at_barrier = false;
  warp.pc += 8;
}

Step Model::step(uint32_t warp_index) {
  Step step;
  WarpState &warp = warps[warp_index];
  if (warp_index >= kWarps || !warp.resident || warp.ended || warp.at_barrier) return step;
  step.valid = true;
  step.warp = warp_index;
  step.pc = warp.pc;
  step.active = warp.active;
  step.mask = warp.active;
  ++warp.steps;
  ++total_steps;

  // fetch faults, lowest cause code first
  const uint32_t pc = warp.pc;
  if (pc < workload.code_base || pc >= workload.code_limit) {
    trap(warp, step, kCausePcWindow, warp.active);
    return step;
  }
  if (pc & 7u) {
    trap(warp, step, kCausePcMisaligned, warp.active);
    return step;
  }
  for (const auto &range : workload.fetch_errors) {
    const uint32_t line = pc & ~63u;
    if (line >= range.base && line < range.limit) {
      trap(warp, step, kCauseFetchError, warp.active);
      return step;
    }
  }
  const auto code = workload.code.find(pc);
  const uint64_t word = code == workload.code.end() ? 0 : code->second;
  const Decoded inst = decode(word);
  step.inst = inst;
  step.mask = guard_mask(warp, inst);
  // decode faults name the active mask, because the guard field cannot be trusted
  if (!inst.legal) {
    trap(warp, step, kCauseIllegal, warp.active);
    return step;
  }
  for (int slot = 0; slot < 3; ++slot) {
    if (inst.src_valid[slot] && inst.src[slot] >= warp.launch.reg_count) {
      trap(warp, step, kCauseRegRange, warp.active);
      return step;
    }
  }
  if (inst.dst_valid && !inst.dst_predicate && inst.dst >= warp.launch.reg_count) {
    trap(warp, step, kCauseRegRange, warp.active);
    return step;
  }

  const uint32_t mask = step.mask;
  for (int slot = 0; slot < 3; ++slot)
    if (inst.src_valid[slot]) step.operand[slot] = warp.regs[inst.src[slot]];
  if (inst.pred_src_valid) step.pred_operand = inst.pred_src == 7 ? kFullMask : warp.preds[inst.pred_src];
  const uint32_t next_pc = pc + 8;
  const uint32_t target = next_pc + 8 * sign_extend16(inst.imm);

  switch (inst.port) {
    case kPortCtrl:
      switch (inst.opcode) {
        case kNop: warp.pc = next_pc; break;
        case kBssy: {
          // lanes still waiting at the barrier stay in it
          uint32_t waiting_here = 0;
          for (int lane = 0; lane < kLanes; ++lane)
            if ((warp.waiting >> lane & 1u) && warp.wait_barrier[lane] == inst.barrier) waiting_here |= 1u << lane;
          warp.convergence[inst.barrier] = mask | waiting_here;
          warp.pc = next_pc;
          break;
        }
        case kBsync: {
          const uint32_t barrier = inst.barrier;
          const uint32_t arriving = mask & warp.convergence[barrier];
          uint32_t here = 0;
          for (int lane = 0; lane < kLanes; ++lane)
            if ((warp.waiting >> lane & 1u) && warp.wait_barrier[lane] == barrier) here |= 1u << lane;
          warp.pc = next_pc;
          if (!(warp.convergence[barrier] & ~warp.exited & ~(here | arriving))) {
            warp.waiting &= ~here;
            warp.active |= here;
            warp.convergence[barrier] = 0;
            break;
          }
          warp.waiting |= arriving;
          for (int lane = 0; lane < kLanes; ++lane) {
            if (!(arriving >> lane & 1u)) continue;
            warp.thread_pc[lane] = next_pc;
            warp.wait_barrier[lane] = static_cast<uint8_t>(barrier);
          }
          warp.active &= ~arriving;
          if (!warp.active) select(warp, step, 0, false);
          break;
        }
        case kBra:
          if (mask == 0) {
            warp.pc = next_pc;
            break;
          }
          park(warp, warp.active & ~mask, next_pc);
          warp.active = mask;
          warp.pc = target;
          if (target <= pc) backward_branch(warp, step);
          break;
        case kBrx: {
          if (mask == 0) {
            warp.pc = next_pc;
            break;
          }
          const uint32_t first = step.operand[0][lowest_lane(mask)];
          uint32_t same = 0;
          for (int lane = 0; lane < kLanes; ++lane) {
            if (!(mask >> lane & 1u)) continue;
            if (step.operand[0][lane] == first)
              same |= 1u << lane;
            else
              park(warp, 1u << lane, step.operand[0][lane]);
          }
          park(warp, warp.active & ~mask, next_pc);
          warp.active = same;
          warp.pc = first;
          if (first <= pc) backward_branch(warp, step);
          break;
        }
        case kBar: {
          if (mask != ~warp.exited) {
            trap(warp, step, kCauseBarrierPartial, mask);
            return step;
          }
          warp.at_barrier = true;
          ++warp.barriers;
          step.barrier_wait = true;
          break;
        }
        case kExit:
          warp.exited |= mask;
          warp.active &= ~mask;
          release_after_exit(warp);
          warp.pc = next_pc;
          if (!warp.active) select(warp, step, 0, false);
          break;
        case kYield: {
          if (mask == 0) {
            warp.pc = next_pc;
            break;
          }
          const uint32_t group = warp.active;
          park(warp, group, next_pc);
          warp.active = 0;
          select(warp, step, group, true);
          break;
        }
        default: break;
      }
      if (!warp.ended) count_groups(warp);
      break;

    case kPortLsu: {
      step.access = warp.accesses++;
      step.aimed_poison = find_poison_aim(workload, warp_index, step.access) != nullptr;
      bool poisoned = step.aimed_poison;
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!(mask >> lane & 1u)) continue;
        if (!address_ok(warp_index, step.operand[0][lane] + sign_extend16(inst.imm))) poisoned = true;
      }
      if (poisoned && !ignore_poison) {
        trap(warp, step, kCausePoison, mask);
        return step;
      }
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!(mask >> lane & 1u)) continue;
        const uint32_t addr = step.operand[0][lane] + sign_extend16(inst.imm);
        if (!address_ok(warp_index, addr)) continue;
        if (inst.opcode == kLd) {
          step.value[lane] = read_word(addr);
          continue;
        }
        const auto previous = memory.find(addr);
        step.store_lanes |= 1u << lane;
        step.store_addr[lane] = addr;
        if (previous != memory.end()) {
          step.store_existed |= 1u << lane;
          step.store_before[lane] = previous->second;
        }
        memory[addr] = step.operand[1][lane];
      }
      if (inst.opcode == kLd) {
        step.reg_write = true;
        for (int lane = 0; lane < kLanes; ++lane)
          if (mask >> lane & 1u) warp.regs[inst.dst][lane] = step.value[lane];
      }
      warp.pc = next_pc;
      break;
    }

    default: {
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!(mask >> lane & 1u)) continue;
        LaneInput in;
        in.opcode = inst.opcode;
        in.func = inst.func;
        in.a = step.operand[0][lane];
        in.b = step.operand[1][lane];
        in.c = step.operand[2][lane];
        in.imm_valid = inst.imm_valid;
        in.imm = inst.imm;
        in.pred = step.pred_operand >> lane & 1u;
        in.lane = static_cast<uint32_t>(lane);
        in.global_warp = warp_index;
        const LaneOutput out = execute_lane(in);
        step.value[lane] = out.value;
        if (out.pred) step.pred_value |= 1u << lane;
      }
      if (inst.dst_predicate) {
        step.pred_write = true;
        uint32_t &pred = warp.preds[inst.dst];
        pred = (pred & ~mask) | (step.pred_value & mask);
      } else if (inst.dst_valid) {
        step.reg_write = true;
        for (int lane = 0; lane < kLanes; ++lane)
          if (mask >> lane & 1u) warp.regs[inst.dst][lane] = step.value[lane];
      }
      warp.pc = next_pc;
      break;
    }
  }
  step.ended = warp.ended;
  return step;
}

bool Model::run(uint64_t max_steps, std::string *error) {
  std::vector<Launch> pending(workload.launches.begin(), workload.launches.end());
  size_t next_launch = 0;
  uint64_t steps = 0;
  for (;;) {
    // launch in order; a launch waits for its slot unless it is meant to hit a busy slot
    while (next_launch < pending.size()) {
      const Launch &launch = pending[next_launch];
      const WarpState &slot = warps[launch.warp % kWarps];
      const bool busy = slot.resident && !slot.ended;
      if (busy && !launch.force) break;
      TrapRecord record;
      this->launch(launch, busy, &record);
      ++next_launch;
    }

    // the write of quantum_write_at is taken to come after the launches that found their slots free
    if (workload.quantum_write_at >= 0) yield_quantum = workload.quantum_write_value;

    bool progress = false;
    bool any_live = false;
    for (uint32_t index = 0; index < kWarps; ++index) {
      WarpState &warp = warps[index];
      if (!warp.resident || warp.ended) continue;
      any_live = true;
      if (warp.at_barrier) {
        if (barrier_ready(index)) {
          for (uint32_t other = 0; other < kWarps; ++other)
            if (warps[other].resident && warps[other].launch.cta == warp.launch.cta) release_barrier(other);
          progress = true;
        }
        continue;
      }
      const Step done = step(index);
      if (trace)
        std::printf("warp %u pc %08x mask %08x %s%s%s\n", index, done.pc, done.mask, opcode_name(done.inst.opcode),
                    done.switched ? ", switch" : "", done.trap ? ", trap" : done.ended ? ", end" : "");
      progress = true;
      if (++steps > max_steps) {
        *error = "model step limit reached";
        return false;
      }
    }
    if (!any_live && next_launch >= pending.size()) return true;
    if (!progress && next_launch >= pending.size()) {
      // a barrier timeout is timing the model does not keep, so the test names it instead
      if (workload.timing_traps >> kCauseBarrierTimeout & 1u) return true;
      *error = "model deadlock: every live warp waits at a barrier";
      return false;
    }
  }
}

}  // namespace orw
