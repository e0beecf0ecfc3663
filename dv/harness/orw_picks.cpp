#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "orw_isa.h"
#include "orw_probe.h"

namespace orw {

namespace {

constexpr size_t kActiveSlots = 8;

// a swap takes the demotion choice and commit (2 cycles), the flush (at least 3), the promotion, a fetch
// and the pick and select stages. The bound allows for a flush of six dirty entries behind results and
// an instruction-cache miss.
constexpr uint64_t kSwapSlack = 64;

// a phase at this quantum or shorter runs long enough for at least two swaps
constexpr uint32_t kLeastSwapsQuantum = 256;

// the demoted warp is told from the others by issuing nothing for this long after the swap, which is longer
// than a bound warp waits for an instruction-cache refill
constexpr uint64_t kSilence = 64;

// until the demoted warp is known, the next quantum count is taken to start this long before the promoted
// warp's first issue
constexpr uint64_t kPromotionToIssue = 4;

struct Partition {
  std::deque<uint32_t> bound;
  int pending = -1;
  // the quantum count cannot have started before count_from nor after count_by
  uint64_t count_from = 0;
  uint64_t count_by = 0;
  bool exit_seen = false;
  uint64_t first_exit = 0;
  bool done = false;
  std::vector<uint64_t> swaps;
  uint64_t waited = 0;
  uint64_t last_issue[kWarps] = {};
  bool reported = false;
  // the swap whose demoted warp is still to be confirmed
  bool verify = false;
  uint64_t swap_cycle = 0;
  std::deque<uint32_t> bound_before;
  uint32_t promoted = 0;
  uint64_t wrong_victims = 0;
};

}  // namespace

struct PickCheck::State {
  uint32_t quantum;
  bool check_order;
  std::vector<Partition> phases[2];
  int errors = 0;
  uint64_t last_cycle = 0;

  State(uint32_t value, bool order) : quantum(value), check_order(order) {}

  Partition &current(int partition) { return phases[partition].back(); }

  void on_launch(uint64_t cycle, uint32_t warp) {
    if (warp >= kWarps) return;
    Partition &state = current(static_cast<int>(warp / kWarpsPerPartition));
    if (state.bound.size() < kActiveSlots) {
      state.bound.push_back(warp);
    } else if (state.pending < 0) {
      state.pending = static_cast<int>(warp);
      state.count_from = state.count_by = cycle;
    } else {
      ++errors;
      probe_error(cycle, "warp %u launched while warp %d is already pending, where the program launches nine warps "
                  "per partition", warp, state.pending);
    }
  }

  // the last cycle in which the pending warp may start: a full quantum and a swap after the count began
  uint64_t latest_start(const Partition &state) const { return state.count_by + quantum + kSwapSlack; }

  void on_issue(uint64_t cycle, int partition, const IssueSeen &seen) {
    Partition &state = current(partition);
    if (seen.warp < kWarps) state.last_issue[seen.warp] = cycle;
    if (state.done) return;
    if (seen.opcode == kExit && !state.exit_seen) {
      state.exit_seen = true;
      state.first_exit = cycle;
      if (state.pending >= 0 && cycle > latest_start(state)) {
        ++errors;
        probe_error(cycle, "partition %d: warp %d has been pending for %llu cycles and was never promoted by the "
                    "quantum of %u cycles", partition, state.pending,
                    static_cast<unsigned long long>(cycle - state.count_from), quantum);
      }
    }
    if (static_cast<int>(seen.warp) != state.pending) return;

    // a warp expected to be demoted that still issues is sorted out when the swap is confirmed
    if (state.verify) return;

    // the pending warp issues: after a full quantum, or once a slot frees on an exit
    const uint64_t waited = cycle - state.count_from;
    if (state.exit_seen) {
      if (cycle > state.first_exit + kSwapSlack && cycle > latest_start(state)) {
        ++errors;
        probe_error(cycle, "partition %d: pending warp %u first issued %llu cycles after the first exit", partition,
                    seen.warp, static_cast<unsigned long long>(cycle - state.first_exit));
      }
      state.done = true;
      return;
    }
    if (waited < quantum) {
      ++errors;
      probe_error(cycle, "partition %d: warp %u issued %llu cycles after it became pending, before the quantum of %u "
                  "cycles ran out (bound in order %s)", partition, seen.warp, static_cast<unsigned long long>(waited),
                  quantum, list(state.bound).c_str());
      print_last_issues(state, cycle);
    } else if (cycle > latest_start(state)) {
      ++errors;
      probe_error(cycle, "partition %d: warp %u issued %llu cycles after the last promotion, over the quantum of %u "
                  "cycles and %llu for the swap", partition, seen.warp,
                  static_cast<unsigned long long>(cycle - state.count_by), quantum,
                  static_cast<unsigned long long>(kSwapSlack));
    }
    state.swaps.push_back(waited);

    // the warp bound longest was demoted, and this one is now the youngest bound
    state.verify = true;
    state.swap_cycle = cycle;
    state.bound_before = state.bound;
    state.promoted = seen.warp;
    const uint32_t demoted = state.bound.front();
    state.bound.pop_front();
    state.bound.push_back(seen.warp);
    state.pending = static_cast<int>(demoted);
    state.count_from = cycle - kPromotionToIssue;
    state.count_by = cycle;
  }

  // the demoted warp is the one of the bound warps before the swap that has issued nothing since
  void confirm(uint64_t cycle, int partition) {
    Partition &state = current(partition);
    if (!state.verify || cycle < state.swap_cycle + std::min<uint64_t>(kSilence, quantum / 2)) return;
    state.verify = false;

    // once a warp has exited, a slot can free without a quantum demotion
    if (state.exit_seen) return;
    std::vector<uint32_t> silent;
    for (uint32_t warp : state.bound_before)
      if (state.last_issue[warp] < state.swap_cycle) silent.push_back(warp);
    // the next quantum count starts after the demoted warp's slot has flushed, so after its last issue
    if (silent.size() == 1) state.count_from = std::min(state.count_from, state.last_issue[silent.front()]);

    const uint32_t expected = state.bound_before.front();
    if (silent.size() == 1 && silent.front() == expected) return;
    ++state.wrong_victims;
    if (check_order || silent.size() != 1) ++errors;
    if (silent.size() != 1) {
      probe_error(cycle, "partition %d: %zu of the bound warps issued nothing since warp %u was promoted, where only "
                  "warp %u (bound longest) should have been demoted", partition, silent.size(), state.promoted,
                  expected);
      print_last_issues(state, cycle);
      return;
    }

    // follow the design from here, so every later swap is judged on its own
    const uint32_t victim = silent.front();
    if (check_order)
      probe_error(cycle, "partition %d: the quantum demoted warp %u, where warp %u had been bound longest (bound in "
                  "order %s)", partition, victim, expected, list(state.bound_before).c_str());
    std::deque<uint32_t> bound;
    for (uint32_t warp : state.bound_before)
      if (warp != victim) bound.push_back(warp);
    bound.push_back(state.promoted);
    state.bound = bound;
    state.pending = static_cast<int>(victim);
  }

  // with the first error of a phase, the last issue of every warp, which shows the one that was demoted
  void print_last_issues(Partition &state, uint64_t cycle) {
    if (std::exchange(state.reported, true)) return;
    std::string text;
    for (uint32_t warp = 0; warp < kWarps; ++warp)
      if (state.last_issue[warp])
        text += " " + std::to_string(warp) + "@" + std::to_string(cycle - state.last_issue[warp]);
    std::printf("  cycles since the last issue of each warp:%s\n", text.c_str());
  }

  static std::string list(const std::deque<uint32_t> &warps) {
    std::string text;
    for (uint32_t warp : warps) text += (text.empty() ? "" : ",") + std::to_string(warp);
    return text;
  }

  void close_phase(uint64_t cycle) {
    for (int partition = 0; partition < 2; ++partition) {
      if (phases[partition].empty()) continue;
      Partition &state = current(partition);
      if (state.pending >= 0 && !state.done) state.waited = cycle - state.count_from;
      if (state.pending >= 0 && !state.done && !state.exit_seen && cycle > latest_start(state)) {
        ++errors;
        probe_error(cycle, "partition %d: warp %d has been pending for %llu cycles, over the quantum of %u cycles",
                    partition, state.pending, static_cast<unsigned long long>(state.waited), quantum);
      }
    }
  }
};

PickCheck::PickCheck(const Workload &workload, uint32_t quantum, bool check_order)
    : state_(new State(quantum, check_order)) {
  (void)workload;
}

PickCheck::~PickCheck() = default;

void PickCheck::restart() {
  State &state = *state_;
  state.close_phase(state.last_cycle);
  for (auto &phases : state.phases) phases.emplace_back();
}

void PickCheck::sample(const PortCycle &ports) {
  State &state = *state_;
  state.last_cycle = ports.cycle;
  if (state.phases[0].empty()) restart();
  if (ports.launch_transfer) state.on_launch(ports.cycle, ports.launch_warp);
  for (int partition = 0; partition < 2; ++partition) {
    if (ports.issue_valid[partition]) state.on_issue(ports.cycle, partition, ports.issue[partition]);
    state.confirm(ports.cycle, partition);
  }
}

int PickCheck::report() const {
  State &state = *state_;
  state.close_phase(state.last_cycle);
  int errors = state.errors;
  for (int partition = 0; partition < 2; ++partition) {
    for (size_t phase = 0; phase < state.phases[partition].size(); ++phase) {
      const Partition &part = state.phases[partition][phase];
      uint64_t least = 0, most = 0;
      if (!part.swaps.empty()) {
        least = *std::min_element(part.swaps.begin(), part.swaps.end());
        most = *std::max_element(part.swaps.begin(), part.swaps.end());
      }
      std::printf("picks: partition %d after reset %zu: %zu quantum swaps (waits %llu to %llu cycles, quantum %u), "
                  "%llu not of the warp bound longest, pending warp %s\n", partition, phase, part.swaps.size(),
                  static_cast<unsigned long long>(least), static_cast<unsigned long long>(most), state.quantum,
                  static_cast<unsigned long long>(part.wrong_victims),
                  part.done ? "promoted after an exit"
                  : part.pending >= 0 ? ("still waiting after " + std::to_string(part.waited) + " cycles").c_str()
                                      : "none");
      if (state.quantum <= kLeastSwapsQuantum && part.swaps.size() < 2) {
        ++errors;
        probe_error(0, "picks: partition %d after reset %zu saw %zu quantum swaps, at least 2 are needed", partition,
                    phase, part.swaps.size());
      }
      if (part.bound.size() < kActiveSlots || part.pending < 0) {
        ++errors;
        probe_error(0, "picks: partition %d after reset %zu saw %zu bound warps and %s pending warp", partition, phase,
                    part.bound.size(), part.pending < 0 ? "no" : "a");
      }
    }
  }
  return errors;
}

}  // namespace orw
