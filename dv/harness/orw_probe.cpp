#include "orw_probe.h"

#include <cstdarg>
#include <cstdio>
#include <type_traits>
#include <utility>

#include "Vorw_top.h"
#include "orw_ports.h"

namespace orw {

const char *const kStallNames[kStallReasons] = {"no warp",     "control",   "buffer empty", "scoreboard",
                                                "port credit", "collector", "cancelled",    "other"};

namespace {

int printed_errors = 0;

// the stall trace is read only where the generated model has the port, so the harness still builds
// against a design without it
template <typename Top, typename = void>
struct HasStallTrace : std::false_type {};

template <typename Top>
struct HasStallTrace<Top, std::void_t<decltype(std::declval<Top &>().trace_stall_valid),
                                      decltype(std::declval<Top &>().trace_stall)>> : std::true_type {};

template <typename Top>
void read_stall(const Top &top, PortCycle *ports) {
  if constexpr (HasStallTrace<Top>::value) {
    ports->stall_known = true;
    for (int partition = 0; partition < 2; ++partition) {
      ports->stall_valid[partition] = get_bits(top.trace_stall_valid, partition, 1) != 0;
      ports->stall[partition] = static_cast<uint32_t>(get_bits(top.trace_stall, 3 * partition, 3));
    }
  } else {
    (void)top;
    ports->stall_known = false;
  }
}

template <typename T>
TagSeen tag_at(const T &signal, int lsb) {
  const uint32_t tag = static_cast<uint32_t>(get_bits(signal, lsb, tag_bits::kWidth));
  TagSeen seen;
  seen.warp = (tag >> tag_bits::kPartition & 1u) * kWarpsPerPartition + (tag >> tag_bits::kWarp & 31u);
  seen.entry = tag >> tag_bits::kEntry & 7u;
  seen.half = tag >> tag_bits::kHalf & 1u;
  return seen;
}

}  // namespace

void probe_error(uint64_t cycle, const char *format, ...) {
  if (++printed_errors > 30) return;
  std::va_list args;
  va_start(args, format);
  std::printf("cycle %llu: ERROR: ", static_cast<unsigned long long>(cycle));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

PortCycle read_ports(const Vorw_top &top, uint64_t cycle) {
  PortCycle ports;
  ports.cycle = cycle;
  for (int partition = 0; partition < 2; ++partition) {
    using namespace trace_issue_bits;
    ports.issue_valid[partition] = get_bits(top.trace_issue_valid, partition, 1) != 0;
    const int base = kWidth * partition;
    IssueSeen &issue = ports.issue[partition];
    issue.warp = static_cast<uint32_t>(get_bits(top.trace_issue, base + kWarp, 6));
    issue.entry = static_cast<uint32_t>(get_bits(top.trace_issue, base + kEntry, 3));
    issue.seq = static_cast<uint32_t>(get_bits(top.trace_issue, base + kSeq, 16));
    issue.pc = static_cast<uint32_t>(get_bits(top.trace_issue, base + kPc, 32));
    issue.opcode = static_cast<uint32_t>(get_bits(top.trace_issue, base + kOpcode, 8));
  }
  read_stall(top, &ports);

  // dispatch valid and result transfers of the seven ports
  for (int partition = 0; partition < 2; ++partition) {
    ports.dispatch_valid[partition] = get_bits(top.alu_dispatch_valid, partition, 1) != 0;
    ports.dispatch[partition] = tag_at(top.alu_dispatch, dispatch_bits::kWidth * partition + dispatch_bits::kTag);
    ports.dispatch_valid[2 + partition] = get_bits(top.fma_dispatch_valid, partition, 1) != 0;
    ports.dispatch[2 + partition] = tag_at(top.fma_dispatch, dispatch_bits::kWidth * partition + dispatch_bits::kTag);
    ports.result_transfer[partition] =
        get_bits(top.alu_result_valid, partition, 1) && get_bits(top.alu_result_ready, partition, 1);
    ports.result[partition] = tag_at(top.alu_result, result_bits::kWidth * partition + result_bits::kTag);
    ports.result_poison[partition] = get_bits(top.alu_result, result_bits::kWidth * partition + result_bits::kPoison, 1);
    ports.result_transfer[2 + partition] =
        get_bits(top.fma_result_valid, partition, 1) && get_bits(top.fma_result_ready, partition, 1);
    ports.result[2 + partition] = tag_at(top.fma_result, result_bits::kWidth * partition + result_bits::kTag);
    ports.result_poison[2 + partition] =
        get_bits(top.fma_result, result_bits::kWidth * partition + result_bits::kPoison, 1);
  }
  ports.dispatch_valid[4] = top.sfu_dispatch_valid;
  ports.dispatch[4] = tag_at(top.sfu_dispatch, dispatch_bits::kTag);
  ports.dispatch_valid[5] = top.lsu_dispatch_valid;
  ports.dispatch[5] = tag_at(top.lsu_dispatch, dispatch_bits::kTag);
  ports.dispatch_valid[6] = top.media_dispatch_valid;
  ports.dispatch[6] = tag_at(top.media_dispatch, dispatch_bits::kTag);
  ports.result_transfer[4] = top.sfu_result_valid && top.sfu_result_ready;
  ports.result[4] = tag_at(top.sfu_result, result_bits::kTag);
  ports.result_transfer[5] = top.lsu_result_valid && top.lsu_result_ready;
  ports.result[5] = tag_at(top.lsu_result, result_bits::kTag);
  ports.result_transfer[6] = top.media_result_valid && top.media_result_ready;
  ports.result[6] = tag_at(top.media_result, result_bits::kTag);
  ports.result_poison[4] = get_bits(top.sfu_result, result_bits::kPoison, 1);
  ports.result_poison[5] = get_bits(top.lsu_result, result_bits::kPoison, 1);
  ports.result_poison[6] = get_bits(top.media_result, result_bits::kPoison, 1);

  for (int partition = 0; partition < 2; ++partition) {
    ports.fetch_request[partition] =
        get_bits(top.icache_arvalid, partition, 1) && get_bits(top.icache_arready, partition, 1);
    ports.fetch_id[partition] = static_cast<uint32_t>(get_bits(top.icache_arid, partition, 1));
    ports.fetch_addr[partition] = static_cast<uint32_t>(get_bits(top.icache_araddr, 32 * partition, 32));
    ports.fetch_last[partition] = get_bits(top.icache_rvalid, partition, 1) &&
                                  get_bits(top.icache_rready, partition, 1) && get_bits(top.icache_rlast, partition, 1);
    ports.fetch_last_id[partition] = static_cast<uint32_t>(get_bits(top.icache_rid, partition, 1));
  }

  ports.launch_transfer = top.launch_valid && top.launch_ready;
  ports.launch_warp = static_cast<uint32_t>(get_bits(top.launch, launch_bits::kWarp, 6));
  return ports;
}

// stall breakdown

void StallBreakdown::restart() {
  frozen_ = false;
  release_ = true;
  for (int partition = 0; partition < 2; ++partition) {
    cycles_[partition] = issued_[partition] = both_or_neither_[partition] = first_bad_cycle_[partition] = 0;
    for (auto &count : idle_[partition]) count = 0;
  }
}

void StallBreakdown::sample(const PortCycle &ports) {
  if (!ports.stall_known) {
    port_missing_ = true;
    return;
  }
  // the records start with the first clock edge after the release
  if (frozen_ || std::exchange(release_, false)) return;
  for (int partition = 0; partition < 2; ++partition) {
    ++cycles_[partition];
    const bool issue = ports.issue_valid[partition];
    const bool stall = ports.stall_valid[partition];
    if (issue == stall) {
      if (!both_or_neither_[partition]) first_bad_cycle_[partition] = ports.cycle;
      ++both_or_neither_[partition];
    }
    if (issue)
      ++issued_[partition];
    else if (stall)
      ++idle_[partition][ports.stall[partition] & 7u];
  }
}

int StallBreakdown::report() const {
  if (port_missing_) {
    std::printf("stall breakdown: not measured, the design has no stall trace port\n");
    return 0;
  }
  int errors = 0;
  for (int partition = 0; partition < 2; ++partition) {
    const double total = cycles_[partition] ? static_cast<double>(cycles_[partition]) : 1.0;
    std::printf("stall breakdown, partition %d: %llu cycles, issued in %llu (%.1f%%)\n", partition,
                static_cast<unsigned long long>(cycles_[partition]),
                static_cast<unsigned long long>(issued_[partition]), 100.0 * issued_[partition] / total);
    for (int reason = 0; reason < kStallReasons; ++reason)
      std::printf("  idle, %-13s %8llu (%.1f%%)\n", kStallNames[reason],
                  static_cast<unsigned long long>(idle_[partition][reason]), 100.0 * idle_[partition][reason] / total);
    if (both_or_neither_[partition]) {
      probe_error(first_bad_cycle_[partition],
                  "partition %d: in %llu cycles both or neither of the issue and stall records were valid (first here)",
                  partition, static_cast<unsigned long long>(both_or_neither_[partition]));
      ++errors;
    }
  }
  return errors;
}

// the set of checks

void Probes::configure(const Workload &workload, const ProbeOptions &options, bool rfc_enabled) {
  report_breakdown_ = options.breakdown;
  launch_gap_ = options.launch_gap;
  hold_sfu_ = options.hold_sfu;
  if (options.hold_sfu) first_pick_.reset(new FirstPickCheck(options.hold_sfu));
  if (options.latency) latency_.reset(new LatencyCheck(workload, rfc_enabled));
  if (options.picks)
    picks_.reset(new PickCheck(workload, options.quantum >= 0 ? static_cast<uint32_t>(options.quantum) : 0x400u,
                               options.picks_order));
  if (options.halves) halves_.reset(new HalfCheck);
}

void Probes::restart() {
  launched_ = false;
  restarted_ = true;
  if (first_pick_) first_pick_->restart();
  breakdown_.restart();
  if (latency_) latency_->restart();
  if (picks_) picks_->restart();
  if (halves_) halves_->restart();
}

void Probes::sample(const Vorw_top &top, uint64_t cycle) {
  const PortCycle ports = read_ports(top, cycle);
  if (std::exchange(restarted_, false)) release_ = cycle;
  if (first_pick_) first_pick_->sample(ports);
  if (ports.launch_transfer) {
    launched_ = true;
    last_launch_ = cycle;
  }
  breakdown_.sample(ports);
  if (latency_) latency_->sample(ports);
  if (picks_) picks_->sample(ports);
  if (halves_) halves_->sample(ports);
}

int Probes::report() const {
  int errors = 0;
  if (report_breakdown_) errors += breakdown_.report();
  if (latency_) errors += latency_->report();
  if (picks_) errors += picks_->report();
  if (halves_) errors += halves_->report();
  if (first_pick_) errors += first_pick_->report();
  return errors;
}

// first pick

void FirstPickCheck::restart() {
  started_ = false;
  for (auto &phases : phases_) phases.emplace_back();
}

void FirstPickCheck::sample(const PortCycle &ports) {
  if (!std::exchange(started_, true))
    for (auto &phases : phases_) phases.back().release = ports.cycle;
  if (ports.launch_transfer && ports.launch_warp < kWarps)
    phases_[ports.launch_warp / kWarpsPerPartition].back().launches.push_back({ports.cycle, ports.launch_warp});
  for (int partition = 0; partition < 2; ++partition) {
    Partition &state = phases_[partition].back();
    if (!ports.issue_valid[partition] || state.issued) continue;
    state.issued = true;
    state.first_cycle = ports.cycle;
    state.first_warp = ports.issue[partition].warp;
  }
}

// a partition counts when its first issue came after the SFU port opened and its last launch long before,
// so every warp had its head at the pick
int FirstPickCheck::report() const {
  constexpr uint64_t kSettled = 64;
  int errors = 0;
  for (size_t phase = 0; phase < phases_[0].size(); ++phase) {
    int checked = 0;
    for (int partition = 0; partition < 2; ++partition) {
      const Partition &state = phases_[partition][phase];
      if (state.launches.size() < 2 || !state.issued) continue;
      if (state.first_cycle < state.release + hold_) continue;
      if (state.launches.back().first + kSettled > state.first_cycle) continue;
      ++checked;
      const uint32_t oldest = state.launches.front().second;
      std::printf("first pick: partition %d after reset %zu: warp %u in cycle %llu, oldest of %zu waiting warps is "
                  "%u\n", partition, phase, state.first_warp, static_cast<unsigned long long>(state.first_cycle),
                  state.launches.size(), oldest);
      if (state.first_warp != oldest) {
        ++errors;
        probe_error(state.first_cycle, "partition %d: the first pick after reset %zu is warp %u, the oldest by launch "
                    "order is warp %u", partition, phase, state.first_warp, oldest);
      }
    }
    if (!checked) {
      ++errors;
      probe_error(0, "first pick: after reset %zu no partition had all its warps waiting at its first pick", phase);
    }
  }
  return errors;
}

// halves

void HalfCheck::restart() {
  for (auto &warp : entries_)
    for (auto &entry : warp) entry = Entry();
  for (auto &cycle : poison_) cycle = 0;
}

// a pair straddles a fault when its low half was presented before the warp's poisoned result could be
// seen (two cycles after its transfer) and its high half after
void HalfCheck::sample(const PortCycle &ports) {
  constexpr uint64_t kFaultSeen = 2;
  for (int unit = 0; unit < 7; ++unit) {
    const TagSeen &tag = ports.result[unit];
    if (ports.result_transfer[unit] && ports.result_poison[unit] && tag.warp < kWarps &&
        !poison_[tag.warp])
      poison_[tag.warp] = ports.cycle + 1;
  }

  for (int unit = 0; unit < 7; ++unit) {
    if (!ports.dispatch_valid[unit]) continue;
    const TagSeen &tag = ports.dispatch[unit];
    if (tag.warp >= kWarps) continue;
    Entry &entry = entries_[tag.warp][tag.entry];
    if (!tag.half && !entry.low) {
      entry.low = true;
      entry.low_cycle = ports.cycle;
    } else if (tag.half && !entry.high) {
      entry.high = true;
      if (entry.low) ++pairs_;
      const uint64_t seen = poison_[tag.warp] ? poison_[tag.warp] - 1 + kFaultSeen : 0;
      if (entry.low && seen && entry.low_cycle <= seen && ports.cycle > seen) ++straddles_;
    }
  }

  // a new issue into an entry closes the previous instruction of that entry
  for (int partition = 0; partition < 2; ++partition) {
    if (!ports.issue_valid[partition] || ports.issue[partition].warp >= kWarps) continue;
    Entry &entry = entries_[ports.issue[partition].warp][ports.issue[partition].entry & 7u];
    if (entry.low && !entry.high) {
      ++errors_;
      probe_error(ports.cycle, "warp %u entry %u: the low half was presented in cycle %llu and the high half never was "
                  "before the entry was issued again", ports.issue[partition].warp, ports.issue[partition].entry,
                  static_cast<unsigned long long>(entry.low_cycle));
    }
    entry = Entry();
  }
}

int HalfCheck::report() const {
  int errors = errors_;
  for (uint32_t warp = 0; warp < kWarps; ++warp) {
    for (uint32_t index = 0; index < 8; ++index) {
      const Entry &entry = entries_[warp][index];
      if (!entry.low || entry.high) continue;
      ++errors;
      probe_error(entry.low_cycle, "warp %u entry %u: the low half was presented and the high half never was", warp,
                  index);
    }
  }
  std::printf("halves: %llu instructions presented both halves, %llu of them on both sides of their warp's poisoned "
              "result\n", static_cast<unsigned long long>(pairs_), static_cast<unsigned long long>(straddles_));
  if (straddles_ == 0) {
    ++errors;
    probe_error(0, "halves: no instruction had its halves on both sides of a fault, so the case was not reached");
  }
  return errors;
}

}  // namespace orw
