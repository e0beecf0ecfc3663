#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>

#include "orw_isa.h"
#include "orw_probe.h"

namespace orw {

namespace {

// budgets of the architecture manual (Pipeline overview and Latencies), in cycles
constexpr uint64_t kBackToBack = 1;
constexpr uint64_t kDispatchFromRfc = 2;
constexpr uint64_t kDispatchFromBank = 3;
constexpr uint64_t kWakeToIssue = 3;

// fewest cases of each kind that make a run count
constexpr uint64_t kLeastCases = 8;

// a warp that waited this long has both buffer entries filled, so its next instruction is ready
constexpr uint64_t kBufferFilled = 6;

// from the last beat of a refill to the line's instructions in the buffer: the line turns valid, and the
// waiter is selected, looks the line up and receives its data
constexpr uint64_t kRefillToBuffer = 8;

enum Class { kClassRfc, kClassBank, kClassExcluded };

constexpr uint32_t kStallBuffer = 2;

struct Record {
  uint32_t seq = 0;
  uint32_t entry = 0;
  uint32_t pc = 0;
  Decoded inst;
  bool region = false;
  bool port = false;
  uint64_t issue = 0;
  uint64_t dispatch = 0;
  uint64_t result = 0;
  uint32_t bank_mask = 0;
  bool bank_pairs_distinct = true;
  // register producers of the sources, by sequence number (-1 for none)
  int64_t producer[3] = {-1, -1, -1};
};

struct WarpState {
  std::map<uint32_t, Record> records;
  int64_t writer[kMaxRegs];
  int64_t predicate_writer[8];
  int64_t last_seq = -1;
  WarpState() {
    std::fill(std::begin(writer), std::end(writer), -1);
    std::fill(std::begin(predicate_writer), std::end(predicate_writer), -1);
  }
};

struct Tally {
  uint64_t cases = 0;
  uint64_t late = 0;
  uint64_t worst = 0;
  void add(uint64_t value, uint64_t limit) {
    ++cases;
    worst = std::max(worst, value);
    if (value > limit) ++late;
  }
};

}  // namespace

struct LatencyCheck::State {
  const Workload &workload;
  bool rfc;
  uint32_t begin = 0, end = 0;
  bool region_known = false;
  WarpState warps[kWarps];
  uint32_t reg_base[kWarps] = {};
  // per partition: recent issues (cycle, banks read) and results (cycle, bank written)
  std::deque<std::pair<uint64_t, uint32_t>> reads[2];
  std::deque<std::pair<uint64_t, uint32_t>> writes[2];
  std::deque<std::pair<uint64_t, uint32_t>> stalls[2];
  // cycle in which each code line of a partition was last refilled, and the lines in flight by id
  std::map<uint32_t, uint64_t> line_refilled[2];
  uint32_t line_in_flight[2][2] = {};
  Tally back_to_back, from_rfc, from_bank, wake;
  uint64_t excluded = 0;
  uint64_t fetch_bound = 0;
  int errors = 0;

  State(const Workload &load, bool rfc_enabled) : workload(load), rfc(rfc_enabled) {}

  uint32_t bank_of(uint32_t warp, uint32_t reg) const { return (reg_base[warp] + reg) % 4; }

  // a check is left out when the instruction's line could still have been on its way from the cache
  bool fetched_by(int partition, uint32_t pc, uint64_t cycle) const {
    const auto found = line_refilled[partition].find(pc & ~63u);
    return found == line_refilled[partition].end() || found->second + kRefillToBuffer <= cycle;
  }

  Record *find_by_entry(uint32_t warp, uint32_t entry, bool want_dispatch) {
    auto &records = warps[warp].records;
    for (auto item = records.rbegin(); item != records.rend(); ++item) {
      Record &record = item->second;
      if (!record.port || record.entry != entry) continue;
      if (want_dispatch ? record.dispatch == 0 : record.dispatch != 0 && record.result == 0) return &record;
    }
    return nullptr;
  }

  static int partition_of(uint32_t warp) { return static_cast<int>(warp / kWarpsPerPartition); }

  const Record *producer_of(uint32_t warp, int64_t seq) const {
    if (seq < 0) return nullptr;
    const auto found = warps[warp].records.find(static_cast<uint32_t>(seq));
    return found == warps[warp].records.end() ? nullptr : &found->second;
  }

  void fault(uint64_t cycle, const char *what, uint32_t warp, const Record &record, uint64_t value, uint64_t limit) {
    ++errors;
    probe_error(cycle, "warp %u seq %u pc %08x %s: %s took %llu cycles, the budget is %llu", warp, record.seq,
                record.pc, opcode_name(record.inst.opcode), what, static_cast<unsigned long long>(value),
                static_cast<unsigned long long>(limit));
  }

  bool only_buffer_stalls(int partition, uint64_t from, uint64_t to) const {
    uint64_t buffer = 0;
    for (const auto &stall : stalls[partition]) {
      if (stall.first <= from || stall.first >= to) continue;
      if (stall.second != kStallBuffer) return false;
      ++buffer;
    }
    return buffer == to - from - 1;
  }

  void print_stalls(int partition, uint64_t from, uint64_t to) const {
    for (const auto &stall : stalls[partition])
      if (stall.first > from && stall.first < to)
        std::printf("  cycle %llu: partition %d idle, %s\n", static_cast<unsigned long long>(stall.first), partition,
                    kStallNames[stall.second & 7u]);
  }

  void on_result(uint64_t cycle, int partition, const TagSeen &tag) {
    if (tag.warp >= kWarps) return;
    Record *record = find_by_entry(tag.warp, tag.entry, false);
    if (!record) return;
    record->result = cycle;
    if (record->inst.dst_valid && !record->inst.dst_predicate)
      writes[partition].push_back({cycle, 1u << bank_of(tag.warp, record->inst.dst)});
  }

  void on_dispatch(uint64_t cycle, int partition, const TagSeen &tag) {
    if (tag.warp >= kWarps) return;
    Record *record = find_by_entry(tag.warp, tag.entry, true);
    if (!record) return;
    record->dispatch = cycle;
    if (!record->region) return;
    const Class kind = classify(partition, tag.warp, *record);
    const uint64_t latency = cycle - record->issue;
    if (kind == kClassRfc) {
      from_rfc.add(latency, kDispatchFromRfc);
      if (latency > kDispatchFromRfc)
        fault(cycle, "issue to dispatch valid with operands from the RFC", tag.warp, *record, latency,
              kDispatchFromRfc);
    } else if (kind == kClassBank) {
      from_bank.add(latency, kDispatchFromBank);
      if (latency > kDispatchFromBank)
        fault(cycle, "issue to dispatch valid with a conflict-free bank read", tag.warp, *record, latency,
              kDispatchFromBank);
    } else {
      ++excluded;
    }
  }

  // an instruction counts for the RFC budget when it has no register source, or when the RFC is on and
  // every source was written in the region with a near next use, which the RFC keeps; it counts for the
  // bank budget when the RFC is off, its sources lie in different banks, no other instruction issued
  // within two cycles reads those banks and no result that could be written in its read cycles targets them
  Class classify(int partition, uint32_t warp, const Record &record) const {
    const Decoded &inst = record.inst;
    bool any_source = false, all_near = true;
    for (int slot = 0; slot < 3; ++slot) {
      if (!inst.src_valid[slot]) continue;
      any_source = true;
      const Record *producer = producer_of(warp, record.producer[slot]);
      if (!producer || !producer->region || producer->inst.hint[0] == 0 || producer->inst.hint[0] == 7)
        all_near = false;
    }
    if (!any_source || (rfc && all_near)) return kClassRfc;
    if (rfc || !record.bank_pairs_distinct) return kClassExcluded;
    for (const auto &read : reads[partition])
      if (read.first != record.issue && read.first + 2 >= record.issue && read.first <= record.issue + 2 &&
          (read.second & record.bank_mask))
        return kClassExcluded;
    for (const auto &write : writes[partition])
      if (write.first + 1 >= record.issue && write.first <= record.issue + 1 && (write.second & record.bank_mask))
        return kClassExcluded;
    return kClassBank;
  }

  void on_issue(uint64_t cycle, int partition, const IssueSeen &seen) {
    if (seen.warp >= kWarps) return;
    WarpState &warp = warps[seen.warp];
    Record record;
    record.seq = seen.seq;
    record.entry = seen.entry;
    record.pc = seen.pc;
    record.issue = cycle;
    const auto code = workload.code.find(seen.pc);
    record.inst = decode(code == workload.code.end() ? 0 : code->second);
    record.region = region_known && seen.pc >= begin && seen.pc < end && record.inst.legal;
    record.port = record.inst.legal && !is_control(record.inst.opcode);
    for (int slot = 0; slot < 3; ++slot) {
      if (!record.inst.src_valid[slot]) continue;
      const uint32_t reg = record.inst.src[slot];
      record.producer[slot] = warp.writer[reg];
      const uint32_t bank = 1u << bank_of(seen.warp, reg);
      if (record.bank_mask & bank) record.bank_pairs_distinct = false;
      record.bank_mask |= bank;
    }
    reads[partition].push_back({cycle, record.bank_mask});

    if (record.region) {
      check_wake(cycle, seen.warp, warp, record);
      check_back_to_back(cycle, partition, seen.warp, warp, record);
    }

    if (record.inst.dst_valid) {
      if (record.inst.dst_predicate)
        warp.predicate_writer[record.inst.dst & 7u] = record.seq;
      else
        warp.writer[record.inst.dst] = record.seq;
    }
    warp.last_seq = record.seq;
    warp.records[record.seq] = record;
  }

  // a dependent issues within the budget of its youngest producer's result, when nothing else held it; a store
  // or BAR waits for completions instead
  void check_wake(uint64_t cycle, uint32_t warp_id, const WarpState &warp, const Record &record) {
    if (record.inst.opcode == kSt || record.inst.opcode == kBar) return;
    const Record *youngest = nullptr;
    for (int slot = 0; slot < 3; ++slot) {
      const Record *producer = producer_of(warp_id, record.producer[slot]);
      if (producer && (!youngest || producer->seq > youngest->seq)) youngest = producer;
    }
    if (!youngest || !youngest->region || !youngest->port || youngest->result == 0) return;
    const uint64_t accepted = youngest->result;
    for (int slot = 0; slot < 3; ++slot) {
      const Record *producer = producer_of(warp_id, record.producer[slot]);
      if (producer && producer->port && (producer->result == 0 || producer->result > accepted)) return;
    }
    const Record *previous = producer_of(warp_id, warp.last_seq);
    if (previous && previous->issue > accepted) return;
    if (!fetched_by(partition_of(warp_id), record.pc, accepted)) {
      ++fetch_bound;
      return;
    }
    const uint64_t latency = cycle - accepted;
    wake.add(latency, kWakeToIssue);
    if (latency > kWakeToIssue)
      fault(cycle, "result accepted to dependent issue", warp_id, record, latency, kWakeToIssue);
  }

  // the next instruction issues in the cycle after the previous one when it has no hazard on it, its other
  // producers were accepted early enough, and the previous one waited long enough for the buffer to fill
  void check_back_to_back(uint64_t cycle, int partition, uint32_t warp_id, const WarpState &warp,
                          const Record &record) {
    const Record *previous = producer_of(warp_id, warp.last_seq);
    if (!previous || !previous->region || !previous->port || !record.port) return;
    const Port port = record.inst.port, previous_port = previous->inst.port;
    if ((port != kPortAlu && port != kPortFma) || (previous_port != kPortAlu && previous_port != kPortFma)) return;
    const Record *before = producer_of(warp_id, static_cast<int64_t>(previous->seq) - 1);
    if (!before || previous->issue < before->issue + kBufferFilled) return;

    const Decoded &inst = record.inst, &prior = previous->inst;
    if (prior.dst_valid && inst.dst_valid && prior.dst_predicate == inst.dst_predicate && prior.dst == inst.dst) return;
    if (prior.dst_valid && !prior.dst_predicate)
      for (int slot = 0; slot < 3; ++slot)
        if (inst.src_valid[slot] && inst.src[slot] == prior.dst) return;
    if (prior.dst_valid && prior.dst_predicate &&
        (inst.guard == prior.dst || (inst.pred_src_valid && inst.pred_src == prior.dst)))
      return;
    if (inst.dst_valid && !inst.dst_predicate)
      for (int slot = 0; slot < 3; ++slot)
        if (prior.src_valid[slot] && prior.src[slot] == inst.dst) return;
    for (int slot = 0; slot < 3; ++slot) {
      const Record *producer = producer_of(warp_id, record.producer[slot]);
      if (producer && producer->port &&
          (producer->result == 0 || producer->result + kWakeToIssue > previous->issue + 1))
        return;
    }
    if (!fetched_by(partition, record.pc, previous->issue)) {
      ++fetch_bound;
      return;
    }
    if (inst.dst_valid && !inst.dst_predicate) {
      const Record *overwritten = producer_of(warp_id, warp.writer[inst.dst]);
      if (overwritten && overwritten->port && overwritten->result == 0) return;
    }

    // the budget holds only while the instruction sits in the buffer, which the stall trace reports, so idle
    // cycles that all name an empty buffer leave the pair out
    const uint64_t gap = cycle - previous->issue;
    if (gap > kBackToBack && only_buffer_stalls(partition, previous->issue, cycle)) {
      ++fetch_bound;
      return;
    }
    back_to_back.add(gap, kBackToBack);
    if (gap > kBackToBack) {
      fault(cycle, "issue after an instruction it has no hazard on", warp_id, record, gap, kBackToBack);
      print_stalls(partition, previous->issue, cycle);
    }
  }

  void prune(uint64_t cycle) {
    for (int partition = 0; partition < 2; ++partition) {
      for (auto *list : {&reads[partition], &writes[partition], &stalls[partition]})
        while (!list->empty() && list->front().first + 64 < cycle) list->pop_front();
    }
    for (auto &warp : warps)
      while (warp.records.size() > 64) warp.records.erase(warp.records.begin());
  }
};

LatencyCheck::LatencyCheck(const Workload &workload, bool rfc_enabled)
    : state_(new State(workload, rfc_enabled)) {
  const auto begin = workload.symbols.find("latency_begin");
  const auto end = workload.symbols.find("latency_end");
  state_->region_known = begin != workload.symbols.end() && end != workload.symbols.end();
  if (state_->region_known) {
    state_->begin = begin->second;
    state_->end = end->second;
  }
  for (const auto &launch : workload.launches) state_->reg_base[launch.warp] = launch.reg_base;
}

LatencyCheck::~LatencyCheck() = default;

void LatencyCheck::restart() {
  State &state = *state_;
  for (auto &warp : state.warps) warp = WarpState();
  for (int partition = 0; partition < 2; ++partition) {
    state.reads[partition].clear();
    state.writes[partition].clear();
    state.stalls[partition].clear();
    state.line_refilled[partition].clear();
  }
}

void LatencyCheck::sample(const PortCycle &ports) {
  State &state = *state_;
  for (int unit = 0; unit < 7; ++unit) {
    const int partition = unit < 4 ? unit % 2 : static_cast<int>(ports.result[unit].warp / kWarpsPerPartition);
    if (ports.result_transfer[unit]) state.on_result(ports.cycle, partition & 1, ports.result[unit]);
  }
  for (int unit = 0; unit < 7; ++unit) {
    const int partition = unit < 4 ? unit % 2 : static_cast<int>(ports.dispatch[unit].warp / kWarpsPerPartition);
    if (ports.dispatch_valid[unit]) state.on_dispatch(ports.cycle, partition & 1, ports.dispatch[unit]);
  }
  for (int partition = 0; partition < 2; ++partition) {
    if (ports.fetch_request[partition])
      state.line_in_flight[partition][ports.fetch_id[partition] & 1u] = ports.fetch_addr[partition];
    if (ports.fetch_last[partition])
      state.line_refilled[partition][state.line_in_flight[partition][ports.fetch_last_id[partition] & 1u] & ~63u] =
          ports.cycle;
  }
  for (int partition = 0; partition < 2; ++partition) {
    if (ports.issue_valid[partition]) state.on_issue(ports.cycle, partition, ports.issue[partition]);
    if (ports.stall_known && ports.stall_valid[partition])
      state.stalls[partition].push_back({ports.cycle, ports.stall[partition]});
  }
  state.prune(ports.cycle);
}

int LatencyCheck::report() const {
  const State &state = *state_;
  int errors = state.errors;
  if (!state.region_known) {
    probe_error(0, "the program marks no measured region (latency_begin and latency_end)");
    return errors + 1;
  }
  auto line = [](const char *name, const Tally &tally, uint64_t limit) {
    std::printf("latency: %s: %llu cases, worst %llu cycles, %llu over the budget of %llu\n", name,
                static_cast<unsigned long long>(tally.cases), static_cast<unsigned long long>(tally.worst),
                static_cast<unsigned long long>(tally.late), static_cast<unsigned long long>(limit));
  };
  line("back-to-back issue without a hazard", state.back_to_back, kBackToBack);
  line("issue to dispatch valid, RFC operands or none", state.from_rfc, kDispatchFromRfc);
  line("issue to dispatch valid, conflict-free bank read", state.from_bank, kDispatchFromBank);
  line("result accepted to dependent issue", state.wake, kWakeToIssue);
  std::printf("latency: %llu dispatches of the region left out (bank conflict possible or RFC contents unknown), "
              "%llu issues left out (line refilled too late or buffer empty)\n",
              static_cast<unsigned long long>(state.excluded), static_cast<unsigned long long>(state.fetch_bound));

  // every budget that the run is meant to measure must have been seen often enough
  auto need = [&](const char *name, const Tally &tally) {
    if (tally.cases >= kLeastCases) return;
    probe_error(0, "latency: only %llu cases of %s, at least %llu are needed",
                static_cast<unsigned long long>(tally.cases), name, static_cast<unsigned long long>(kLeastCases));
    ++errors;
  };
  need("back-to-back issue", state.back_to_back);
  need("dependent issue", state.wake);
  if (state.rfc)
    need("dispatch from the RFC", state.from_rfc);
  else
    need("dispatch after a bank read", state.from_bank);
  return errors;
}

}  // namespace orw
