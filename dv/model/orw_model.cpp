#include "orw_model.h"

#include <cstdio>

#include "orw_exec.h"

namespace orw {

Model::Model(const Workload &workload) : workload(workload), memory(workload.memory) {}

uint32_t Model::read_word(uint32_t addr) const {
  const auto found = memory.find(addr);
  return found == memory.end() ? 0u : found->second;
}

bool Model::launch(const Launch &launch, bool slot_busy, TrapRecord *error) {
  const bool bad = slot_busy || launch.warp >= kWarps || launch.reg_count == 0 || launch.reg_count > kMaxRegs ||
                   launch.reg_base + launch.reg_count > kPartitionRows || launch.stack_base % kSpillBlockBytes != 0 ||
                   launch.stack_base > launch.stack_limit ||
                   launch.cta_warps == 0 || launch.cta_warps > kWarps || launch.mask == 0 ||
                   launch.barrier >= kBarriers ||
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
  warp.regs.assign(launch.reg_count, {});
  warp.backing_store_reserved = true;
  return true;
}

void Model::release_backing_store(uint32_t warp) {
  if (warp < kWarps) warps[warp].backing_store_reserved = false;
}

bool Model::in_backing_store(uint32_t addr) const {
  for (const auto &warp : warps)
    if (warp.backing_store_reserved && addr >= warp.launch.stack_base && addr < warp.launch.stack_limit) return true;
  return false;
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

uint32_t Model::spill_depth_limit(const WarpState &warp) const {
  const uint32_t blocks = (warp.launch.stack_limit - warp.launch.stack_base) / kSpillBlockBytes;
  return kStackOnChip + kSpillEntries * blocks;
}

void Model::end_warp(WarpState &warp, bool trapped, uint32_t cause) {
  warp.ended = true;
  warp.trapped = trapped;
  warp.at_barrier = false;
  exits.push_back({warp.launch.warp, warp.launch.cta, trapped, cause});
  if (!release_on_pulse) warp.backing_store_reserved = false;
  BarrierOwner &owner = barriers_[warp.launch.barrier];
  if (owner.active && owner.cta == warp.launch.cta && ++owner.ended >= owner.cta_warps) owner.active = false;
}

void Model::trap(WarpState &warp, Step &step, uint32_t cause, uint32_t mask) {
  step.trap = true;
  step.cause = cause;
  step.ended = true;
  traps.push_back({warp.launch.warp, warp.launch.cta, step.pc, cause, mask});
  warp.backing_store_defined = false;
  end_warp(warp, true, cause);
}

bool Model::push(WarpState &warp, Step &step, bool diverge, uint32_t pc, uint32_t mask) {
  if (diverge && !warp.stack.empty() && warp.stack.back().diverge && warp.stack.back().pc == pc) {
    warp.stack.back().mask |= mask;
    return true;
  }
  if (warp.stack.size() >= spill_depth_limit(warp)) {
    trap(warp, step, kCauseSpillLimit, step.mask);
    return false;
  }
  // a push onto eight on-chip entries first spills the bottom four as the next block
  if (warp.on_chip == static_cast<uint32_t>(kStackOnChip)) {
    warp.blocks.push_back({false, warp.spilled});
    ++warp.spilled;
    warp.on_chip -= kSpillEntries;
  }
  ++warp.on_chip;
  warp.stack.push_back({diverge, pc, mask});
  if (warp.stack.size() > warp.max_depth) warp.max_depth = static_cast<uint32_t>(warp.stack.size());
  return true;
}

// a pop that empties the on-chip entries while blocks are spilled fills the last block
void Model::pop(WarpState &warp) {
  warp.stack.pop_back();
  --warp.on_chip;
  if (warp.on_chip == 0 && warp.spilled > 0) {
    --warp.spilled;
    warp.blocks.push_back({true, warp.spilled});
    warp.on_chip = kSpillEntries;
  }
}

// discard entries whose lanes have all exited; an empty stack ends the warp
void Model::pop_discarding(WarpState &warp) {
  while (!warp.stack.empty()) {
    const StackEntry entry = warp.stack.back();
    pop(warp);
    warp.active = entry.mask & ~warp.exited;
    warp.pc = entry.pc;
    if (warp.active) return;
  }
  warp.active = 0;
  end_warp(warp, false, kCauseNone);
}

bool Model::address_ok(uint32_t warp, uint32_t addr) const {
  if ((addr & 3u) || in_backing_store(addr)) return false;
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
        case kSsy:
          if (!push(warp, step, false, target, warp.active)) return step;
          warp.pc = next_pc;
          break;
        case kBra:
          if (mask == warp.active) {
            warp.pc = target;
          } else if (mask == 0) {
            warp.pc = next_pc;
          } else {
            if (!push(warp, step, true, next_pc, warp.active & ~mask)) return step;
            warp.active = mask;
            warp.pc = target;
          }
          break;
        case kBrx: {
          if (mask == 0) {
            warp.pc = next_pc;
            break;
          }
          if (mask != warp.active && !push(warp, step, true, next_pc, warp.active & ~mask)) return step;
          const uint32_t first = step.operand[0][lowest_lane(mask)];
          uint32_t same = 0;
          for (int lane = 0; lane < kLanes; ++lane)
            if ((mask >> lane & 1u) && step.operand[0][lane] == first) same |= 1u << lane;
          if (same != mask && !push(warp, step, true, pc, mask & ~same)) return step;
          warp.active = same;
          warp.pc = first;
          break;
        }
        case kSync: {
          if (warp.stack.empty()) {
            trap(warp, step, kCauseStackUnderflow, mask);
            return step;
          }
          const StackEntry top = warp.stack.back();
          if (!top.diverge && top.pc != target) {
            trap(warp, step, kCauseReconvMismatch, mask);
            return step;
          }
          pop(warp);
          warp.active = top.mask & ~warp.exited;
          warp.pc = top.pc;
          if (!warp.active) pop_discarding(warp);
          break;
        }
        case kBar: {
          const uint32_t live = warp.launch.mask & ~warp.exited;
          if (mask != live) {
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
          if (warp.active)
            warp.pc = next_pc;
          else
            pop_discarding(warp);
          break;
        default: break;
      }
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
  step.stack_depth = static_cast<uint32_t>(warp.stack.size());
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
      step(index);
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
