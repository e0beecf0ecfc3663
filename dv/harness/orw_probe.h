#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "orw_workload.h"

class Vorw_top;

namespace orw {

// what one cycle shows at the ports, read after the harness has driven its inputs
struct IssueSeen {
  uint32_t warp = 0;
  uint32_t entry = 0;
  uint32_t seq = 0;
  uint32_t pc = 0;
  uint32_t opcode = 0;
};

struct TagSeen {
  uint32_t warp = 0;
  uint32_t entry = 0;
  bool half = false;
};

struct PortCycle {
  uint64_t cycle = 0;
  bool issue_valid[2] = {};
  IssueSeen issue[2];
  // the stall trace, where the design has it
  bool stall_known = false;
  bool stall_valid[2] = {};
  uint32_t stall[2] = {};
  // alu0, alu1, fma0, fma1, sfu, lsu, media
  bool dispatch_valid[7] = {};
  TagSeen dispatch[7];
  bool result_transfer[7] = {};
  TagSeen result[7];
  bool result_poison[7] = {};
  bool launch_transfer = false;
  uint32_t launch_warp = 0;
  // instruction-fetch bursts: address requests and last beats, by partition
  bool fetch_request[2] = {};
  uint32_t fetch_id[2] = {};
  uint32_t fetch_addr[2] = {};
  bool fetch_last[2] = {};
  uint32_t fetch_last_id[2] = {};
};

constexpr int kStallReasons = 8;
extern const char *const kStallNames[kStallReasons];

// names and counts of the idle cycles of each partition, by the reason the stall trace gives
class StallBreakdown {
 public:
  void restart();
  void sample(const PortCycle &ports);
  void freeze() { frozen_ = true; }
  int report() const;

 private:
  bool frozen_ = false;
  bool release_ = false;
  bool port_missing_ = false;
  uint64_t cycles_[2] = {};
  uint64_t issued_[2] = {};
  uint64_t idle_[2][kStallReasons] = {};
  uint64_t both_or_neither_[2] = {};
  uint64_t first_bad_cycle_[2] = {};
};

// the issue, operand and wake-up budgets of a directed program, measured cycle by cycle
class LatencyCheck {
 public:
  LatencyCheck(const Workload &workload, bool rfc_enabled);
  ~LatencyCheck();
  void restart();
  void sample(const PortCycle &ports);
  int report() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

// promotion and quantum demotion of a program with one warp more per partition than active slots
class PickCheck {
 public:
  PickCheck(const Workload &workload, uint32_t quantum, bool check_order);
  ~PickCheck();
  void restart();
  void sample(const PortCycle &ports);
  int report() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

// at half rate, an instruction whose low half was presented at its port also presents its high half
class HalfCheck {
 public:
  void restart();
  void sample(const PortCycle &ports);
  int report() const;

 private:
  struct Entry {
    bool low = false;
    bool high = false;
    uint64_t low_cycle = 0;
  };
  Entry entries_[kWarps][8];
  // first poisoned result of each warp since reset, plus one
  uint64_t poison_[kWarps] = {};
  uint64_t pairs_ = 0;
  uint64_t straddles_ = 0;
  int errors_ = 0;
};

// the first pick of a partition whose warps all became candidates at once chooses the oldest by launch order
class FirstPickCheck {
 public:
  explicit FirstPickCheck(uint64_t hold) : hold_(hold) {}
  void restart();
  void sample(const PortCycle &ports);
  int report() const;

 private:
  struct Partition {
    std::vector<std::pair<uint64_t, uint32_t>> launches;
    uint64_t release = 0;
    bool issued = false;
    uint64_t first_cycle = 0;
    uint32_t first_warp = 0;
  };
  uint64_t hold_;
  bool started_ = false;
  std::vector<Partition> phases_[2];
};

PortCycle read_ports(const Vorw_top &top, uint64_t cycle);

struct ProbeOptions {
  bool breakdown = false;
  bool latency = false;
  bool picks = false;
  bool picks_order = false;
  bool halves = false;
  int64_t quantum = -1;
  uint64_t launch_gap = 0;
  // cycles after each reset in which the SFU port is held not ready
  uint64_t hold_sfu = 0;
};

// the checks above, as the harness runs them
class Probes {
 public:
  void configure(const Workload &workload, const ProbeOptions &options, bool rfc_enabled);
  void restart();
  void sample(const Vorw_top &top, uint64_t cycle);
  void freeze() { breakdown_.freeze(); }
  // launches are spaced so that each warp is bound before the next one arrives
  bool may_launch(uint64_t cycle) const { return !launched_ || cycle >= last_launch_ + launch_gap_; }
  bool sfu_held(uint64_t cycle) const { return cycle < release_ + hold_sfu_; }
  int report() const;

 private:
  bool report_breakdown_ = false;
  uint64_t launch_gap_ = 0;
  uint64_t hold_sfu_ = 0;
  uint64_t release_ = 0;
  bool restarted_ = false;
  bool launched_ = false;
  uint64_t last_launch_ = 0;
  StallBreakdown breakdown_;
  std::unique_ptr<LatencyCheck> latency_;
  std::unique_ptr<PickCheck> picks_;
  std::unique_ptr<HalfCheck> halves_;
  std::unique_ptr<FirstPickCheck> first_pick_;
};

void probe_error(uint64_t cycle, const char *format, ...);

}  // namespace orw
