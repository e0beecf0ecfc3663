#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <type_traits>
#include <vector>

#include "Vorw_top.h"
#include "orw_blocking.h"
#include "orw_exec.h"
#include "orw_expect.h"
#include "orw_lsu.h"
#include "orw_model.h"
#include "orw_ports.h"
#include "orw_probe.h"
#include "orw_regs.h"
#include "orw_regtest.h"
#include "orw_workload.h"
#include "verilated.h"
#ifndef ORW_HALF_RATE
#define ORW_HALF_RATE 0
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace orw {
namespace {

constexpr int kPartitions = 2;

bool warp_done_valid(const Vorw_top &top, int partition, uint32_t *local) {
  if (!(top.lsu_warp_done_valid >> partition & 1u)) return false;
  *local = static_cast<uint32_t>(get_bits(top.lsu_warp_done, 5 * partition, 5));
  return true;
}

uint32_t partition_of(uint32_t warp) { return warp / kWarpsPerPartition; }
constexpr uint32_t kApbCtrl = ORW_CTRL, kApbQuantum = ORW_QUANTUM, kApbCodeBase = ORW_CODE_BASE,
                   kApbCodeLimit = ORW_CODE_LIMIT, kApbBarTimeout = ORW_BAR_TIMEOUT, kApbWatchdog = ORW_WATCHDOG,
                   kApbErrqStatus = ORW_ERRQ_STATUS, kApbErrqPop = ORW_ERRQ_POP, kApbErrqInfo = ORW_ERRQ_INFO,
                   kApbErrqPc = ORW_ERRQ_PC, kApbErrqMask = ORW_ERRQ_MASK, kApbId = ORW_ID,
                   kApbYieldQuantum = ORW_YIELD_QUANTUM, kApbCycles = ORW_CNT_CYCLES,
                   kApbIssuedP0 = ORW_CNT_ISSUED_P0, kApbIssuedP1 = ORW_CNT_ISSUED_P1,
                   kApbBankReads = ORW_CNT_BANK_READS, kApbRfcHits = ORW_CNT_RFC_READ_HITS,
                   kApbSwitches = ORW_CNT_SWITCHES, kApbYields = ORW_CNT_YIELDS, kApbTraps = ORW_CNT_TRAPS,
                   kApbErrqLost = ORW_ERRQ_LOST, kApbCounterClear = ORW_COUNTER_CLEAR,
                   kApbRfcEvictions = ORW_CNT_RFC_EVICTIONS, kApbBankConflicts = ORW_CNT_BANK_CONFLICTS,
                   kApbPortWait = ORW_CNT_PORT_WAIT;
static_assert(kCauseDeadlock == ORW_CAUSE_DEADLOCK, "deadlock cause of the model and the register map");

struct Options {
  std::string image;
  std::string mix_dir;
  std::string dump;
  uint32_t seed = 1;
  int stall_percent = 20;
  uint64_t max_cycles = 2000000;
  uint64_t watchdog_cycles = 20000;
  uint64_t rate_window = 0;
  int rfc = -1;
  uint64_t reset_at = 0;
  // reset once, in the first cycle in which a warp's poisoned access has been answered and a discarded
  // access of the warp is still held
  bool reset_in_discard = false;
  bool half_rate = ORW_HALF_RATE != 0;
  std::string coverage_file = "coverage.dat";
  bool containment = false;
  uint64_t run_cycles = 0;
  int fuzz_bound = -1;
  int port_bound = -1;
  bool eager = false;
  // kernel CTAs to run in the mix, relaunched into the slots of those that exit, or 0 for one launch each
  uint32_t ctas = 0;
  // overrides of the program's .config keys
  std::map<std::string, uint32_t> config;
  ProbeOptions probe;
};

struct Options options;
int failures = 0;
uint64_t cycle = 0;

// timing rules, counted from the issue cycle I and the cycle R in which a result is accepted: a
// dependent issues from R+3 on, a result that does not wait in write-back is released in stage 2 at
// R+2, and a pick at I-2 leads to an issue at I
constexpr uint64_t kResultToDependent = 3;
constexpr uint64_t kResultToRelease = 2;
constexpr uint64_t kPickToIssue = 2;
constexpr uint64_t kIssueToPort = 3;
// a store and a BAR wait for the completion of older instructions, which is counted by the hazard check
// of the release cycle, R+2 at the earliest, so they issue from R+5 on
constexpr uint64_t kResultToCompletionIssue = kResultToRelease + kPickToIssue + 1;
constexpr uint64_t kIssueToRfcPort = 2;
// a poisoned result needs no bank, so it waits in write-back only behind an earlier result of its bus.
// One with no other result on its bus in this many cycles before it is taken as released at R+2.
constexpr uint64_t kQuietBus = 8;
constexpr uint64_t kNever = ~uint64_t{0};
// a poisoned result that is aimed at a later issue is held at most this long, and the first launch of an
// aimed program gets its result this late, after every instruction that can issue behind the load
constexpr uint64_t kHoldLimit = 400;
constexpr uint64_t kAimLate = 160;
// the redirect of a group selection comes at its Commit, seven cycles after the issue of the switching instruction
// at the earliest, and a selection whose redirect would come after the fault cycle is dropped and not counted
constexpr uint64_t kIssueToCommit = 7;

void fail(const char *format, ...) {
  ++failures;
  if (failures > 30) return;
  std::va_list args;
  va_start(args, format);
  std::printf("cycle %llu: ERROR: ", static_cast<unsigned long long>(cycle));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

// one issued instruction, from its issue record to its retire record
struct Inflight {
  uint32_t warp = 0;
  uint32_t seq = 0;
  // issues of the warp before this one since its launch
  uint64_t order = 0;
  uint32_t entry = 0;
  uint32_t pc = 0;
  uint32_t mask = 0;
  uint32_t opcode = 0;
  Decoded inst;
  bool port = false;
  uint64_t issue_cycle = 0;
  int transfers = 0;
  int dispatched = 0;
  int results = 0;
  bool half_dispatched[2] = {false, false};
  bool half_result[2] = {false, false};
  uint32_t operand[3][kLanes] = {};
  uint32_t pred_operand = 0;
  uint32_t value[kLanes] = {};
  uint32_t pred_value = 0;
  bool poison = false;
  uint64_t result_cycle = 0;
  bool imm_valid = false;
  uint32_t imm = 0;
  uint32_t func = 0;
  uint64_t fetch_cycle = 0;
  uint64_t low_at_issue[3] = {};
  Step step;
  // the model trapped at an older instruction, so this one must be squashed
  bool younger = false;
  // the model traps at this instruction
  bool faulting = false;
  uint32_t barrier_generation = 0;
  // presentation of each half, and whether the load-store unit discarded it
  uint64_t present_cycle[2] = {kNever, kNever};
  bool discarded = false;
  bool present_checked[2] = {false, false};
  bool issue_checked = false;
  // second model around this instruction
  bool ghost_switched = false;
  bool ghost_yielded = false;
  uint32_t ghost_next_pc = 0;
  bool ghost_ended = false;
};

// an issue of the first launch of an aimed program, counted from its poisoned load. The fault is aimed at
// that issue, or with a lead of two at its pick.
struct AimPoint {
  uint64_t offset = 0;
  uint32_t opcode = 0;
  uint32_t pc = 0;
  uint64_t lead = 0;
};

EntrySeen entry_seen(const Inflight &record, uint64_t retire) {
  EntrySeen seen;
  seen.inst = record.inst;
  seen.port = record.port;
  seen.issue = record.issue_cycle;
  seen.read = record.present_cycle[0] == kNever ? kNoCycle : record.present_cycle[0];
  seen.result = record.results == record.transfers ? record.result_cycle : kNoCycle;
  seen.retire = retire;
  return seen;
}

struct WarpTrack {
  bool resident = false;
  uint32_t next_seq = 0;
  uint64_t issued = 0;
  // last load or store access presented, as twice its issue order plus its half
  uint64_t last_access = kNever;
  uint32_t last_access_seq = 0;
  // model stores squashed without being presented, undone in reverse at the exit record
  std::vector<Step> unperformed_stores;
  std::deque<Inflight> inflight;
  bool squashing = false;
  bool unexplained_squash = false;
  bool timing_trap = false;
  Launch launch;
  uint64_t last_retire_cycle = 0;
  uint64_t last_issue_cycle = 0;
  bool fault = false;
  uint32_t fault_seq = 0;
  uint32_t fault_cause = 0;
  // fault cycle, or its bounds
  uint64_t fault_seen = kNever;
  uint64_t seen_low = kNever;
  uint64_t seen_high = kNever;
  uint64_t fault_retired = kNever;
  // retire record of the instruction before the fault, and the watchdog pulse named by the exit record
  uint64_t prior_retire = 0;
  uint64_t pulse_seen = kNever;
  // aimed poisoned load
  bool aim_calibrating = false;
  uint64_t aim_base = 0;
  uint64_t aim_release = kNever;
  bool aim_pick = false;
  std::vector<AimPoint> aim_points;
  // instruction squashed in the fault cycle
  bool hit = false;
  uint32_t hit_opcode = 0;
  uint64_t hit_cycle = 0;
  bool hit_redirect = false;
  uint32_t hit_line = 0;
  bool hit_by_kill = false;
  uint64_t partition_launches = 0;
  uint32_t last_issue_pc = 0;
  uint32_t last_opcode = kNop;
  bool last_switched = false;
  // kill aim, the issue that released its held result, the result's cycle and the group the issue would select
  int kill = -1;
  uint64_t kill_issue = kNever;
  uint64_t kill_result = kNever;
  uint32_t kill_next_pc = 0;
  bool kill_switches = false;
};

struct PendingResult {
  uint64_t ready_cycle = 0;
  std::vector<uint32_t> result;  // packed result_t words
  uint32_t warp = 0;
  // access of the load-store unit, performed when the result is first offered
  uint64_t access = 0;
  bool offered = false;
  // the poisoned result of a kill aim, or a discarded access behind it, held until the aimed issue
  bool kill = false;
  bool kill_follower = false;
  // aimed or held poisoned result
  bool aimed = false;
  bool sfu_hold = false;
  // released in the cycle of this warp's watchdog pulse less the release delay, or held past the
  // pulse of its own warp
  int pulse_of = -1;
  bool past_pulse = false;
  // held until the next load or store of its warp is presented
  bool meet = false;
  bool met = false;
  bool met_load = false;
};

using ResultWords = std::vector<uint32_t>;

struct ApbRequestView {
  bool write;
  uint32_t addr;
  int tag;
};

class Harness {
 public:
  Harness(Vorw_top *top, Workload &workload)
      : top_(top),
        workload_(workload),
        model_(new Model(workload)),
        random_(options.seed),
        memory_(workload.memory),
        lsu_(memory_, options.half_rate) {
    for (const auto &launch : workload.launches) template_[launch.warp] = launch;
  }

  int run();

 private:
  // random readiness
  bool chance(int percent) { return std::uniform_int_distribution<int>(0, 99)(random_) < percent; }
  bool stall() { return chance(options.stall_percent); }
  uint32_t between(uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(random_); }

  void reset(int cycles);
  void restart();
  void configure(bool rfc);
  void drive();
  void sample();
  void clock_edge();

  // components
  void drive_axi();
  void sample_axi();
  void drive_units();
  void sample_dispatch(int kind, int partition, bool valid, bool ready, const uint32_t *payload);
  void sample_result(int kind, int partition, bool valid, bool ready);
  void drive_launch();
  bool watchdog_written(const Launch &launch);
  void check_no_warp();
  void check_timing_expectations();
  void sample_launch_exit();
  void drive_apb();
  void sample_apb();
  void sample_trace();
  void check_handshakes();
  void sample_warp_done();
  void on_warp_done(uint32_t warp);
  void check_access_order(WarpTrack &track, const Inflight &record, int half);
  void present_access(PendingResult &pending, LsuRequest &request, const Inflight *record, int half);
  void offer_access(PendingResult &pending);
  // latest possible fault cycle
  uint64_t fault_bound(const WarpTrack &track) const {
    return track.fault_seen != kNever ? track.fault_seen : track.seen_high;
  }
  void settle_fault(WarpTrack &track, const Inflight &fault);
  // the watchdog pulse of a warp that issues nothing more, c + WATCHDOG + 2 after its last issue c
  uint64_t watchdog_pulse(uint32_t warp) const { return warps_[warp].last_issue_cycle + watchdog_register_ + 2; }
  void check_watchdog_meets();
  void check_squashed_exit(uint32_t warp, WarpTrack &track);
  void on_sfu_issue(const Inflight &record, WarpTrack &track);
  void aim_load(WarpTrack &track, Inflight &record);
  void check_barrier_release(const Inflight &record);
  void check_hazards(const WarpTrack &track, const Inflight &record);
  void check_operands(const Inflight &record, int half, const uint32_t *words);
  void release_kill(WarpTrack &track, const Inflight &record);
  void drive_quantum();
  bool quantum_write_cycle() const;
  bool quantum_allows_launch() const;
  void note_arrivals(uint32_t total);
  void check_trap_arrival(size_t index, const TrapRecord &record);
  void relaunch_after_exit(uint32_t warp);
  void refill_after_exit(uint32_t warp);
  void check_cta(uint32_t group);
  void sample_window();
  void snapshot_window(int tag);
  void report_window();
  void drive_relaunch();
  void measure_fuzz_trap(const Inflight &record, uint64_t previous_retire, uint32_t cause);
  void report_ports();
  void report_containment();

  ResultWords execute(const uint32_t *payload, PendingResult *pending, LsuRequest *request);
  void on_issue(uint32_t partition, uint64_t record);
  void on_issue_wide(uint32_t warp, uint32_t entry, uint32_t seq, uint32_t pc, uint32_t mask, uint32_t opcode);
  void on_retire(uint32_t warp, uint32_t seq, bool squashed);
  void compare(const Inflight &record, const Step &step);
  bool address_ok(uint32_t warp, uint32_t addr) const;

  void apb_queue(bool write, uint32_t addr, uint32_t data, int tag);
  void on_apb_done(const ApbRequestView &request, uint32_t data, bool error);
  bool finished() const;
  void final_checks();
  void check_memory();

  Vorw_top *top_;
  Workload &workload_;
  std::unique_ptr<Model> model_;
  std::unique_ptr<Model> ghost_;
  std::mt19937 random_;
  std::map<uint32_t, uint32_t> memory_;
  LoadStoreUnit lsu_;
  WarpTrack warps_[kWarps];
  bool exit_shown_[kWarps] = {};
  bool pulse_expected_ = false;
  uint32_t pulse_warp_ = 0;
  uint64_t pulse_cycle_ = 0;
  uint64_t pulses_ = 0;
  uint64_t loads_past_stores_ = 0, stores_past_accesses_ = 0, aimed_poisons_ = 0;
  uint64_t meet_aims_ = 0, meets_ = 0, load_meets_ = 0;
  uint64_t discard_resets_ = 0;
  uint64_t lsu_hold_until_ = 0;
  bool lsu_hold_started_ = false;
  uint64_t withdrawn_accesses_ = 0, held_across_pulse_ = 0, high_after_pulse_ = 0;

  // fetch
  struct Burst {
    uint32_t id = 0;
    uint32_t addr = 0;
    int beat = 0;
    uint64_t ready_cycle = 0;
  };
  std::vector<Burst> bursts_[kPartitions];
  int r_burst_[kPartitions] = {-1, -1};
  bool arready_[kPartitions] = {};

  // execution units: alu0, alu1, fma0, fma1, sfu, lsu, media
  static constexpr int kUnits = 7;
  std::deque<PendingResult> unit_queue_[kUnits];
  int unit_offer_[kUnits] = {-1, -1, -1, -1, -1, -1, -1};
  bool dispatch_ready_[kUnits] = {};
  uint64_t sfu_free_cycle_ = 0;

  // dispatcher
  size_t next_launch_ = 0;
  bool launch_valid_ = false;
  bool exit_ready_ = false;
  bool slot_busy_[kWarps] = {};
  uint32_t launched_ = 0;
  uint32_t exits_ = 0;
  uint32_t expected_exits_ = 0;
  bool configured_ = false;

  // WATCHDOG as last written, and the write that a launch waits for
  uint32_t watchdog_register_ = 0;
  uint32_t watchdog_pending_ = 0;
  bool watchdog_busy_ = false;
  size_t watchdog_launch_ = ~size_t{0};

  // first cycle of the present stretch with no warp of the partition resident, and the stall records checked
  uint64_t empty_since_[kPartitions] = {kNever, kNever};
  bool empty_failed_[kPartitions] = {};
  uint64_t empty_records_ = 0, empty_mismatches_ = 0, empty_stretches_failed_ = 0;

  // apb
  struct ApbRequest {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    int tag = 0;
  };
  std::deque<ApbRequest> apb_queue_;
  int apb_phase_ = 0;
  bool draining_ = false;
  bool apb_immediate_ = false;
  uint32_t errq_info_ = 0, errq_pc_ = 0;
  std::vector<TrapRecord> design_traps_;
  std::map<uint32_t, uint32_t> counters_;
  bool counters_read_ = false;
  bool final_requested_ = false;

  uint64_t last_progress_ = 0;
  uint64_t fetches_ = 0;
  uint64_t issued_ = 0;
  uint64_t window_issued_ = 0;
  uint64_t retired_ = 0;
  uint64_t run_start_ = 0;
  bool in_reset_ = false;
  uint64_t release_cycle_ = 0;
  uint64_t issued_partition_[kPartitions] = {};
  uint64_t sfu_trap_cycles_ = 0;
  uint64_t sfu_pair_cycles_ = 0;
  uint64_t poison_cycle_ = 0;

  // shared-port waits: sfu, lsu, media
  uint64_t ready_low_[3] = {};
  std::vector<uint64_t> port_latency_[3];
  bool dispatch_held_[kUnits] = {};
  uint64_t valid_since_[kUnits] = {};
  // last two results accepted per partition and write-back bus (ALU, FMA, SFU and media, LSU), with
  // the tag of the last one less its half bit
  struct BusHistory {
    uint64_t last = 0;
    uint64_t before = 0;
    uint32_t last_tag = ~0u;
  };
  BusHistory bus_result_[kPartitions][4];
  uint64_t sfu_corner_cycles_ = 0;
  uint64_t sfu_withdrawn_ = 0;
  uint64_t checked_barriers_ = 0, checked_operands_ = 0, checked_brx_ = 0, checked_reconverge_ = 0;
  uint64_t checked_selections_ = 0;

  // switches that retired, and the squashed ones whose selection may still have committed
  uint64_t switches_retired_ = 0, yields_retired_ = 0, switches_squashed_ = 0, yields_squashed_ = 0;

  // YIELD_QUANTUM: the value a launch latches, the writes still to make, the one in flight and the last one made
  uint32_t quantum_register_ = kYieldQuantumReset;
  // value and whether it is the write of quantum_write_at
  std::deque<std::pair<uint32_t, bool>> quantum_due_;
  bool quantum_mid_run_ = false;
  bool quantum_busy_ = false;
  uint64_t quantum_written_ = kNever;
  std::pair<uint32_t, bool> quantum_pending_;
  bool quantum_mid_written_ = false;
  std::map<uint32_t, uint64_t> quantum_latched_;
  uint64_t launches_after_mid_write_ = 0;
  uint64_t launches_in_write_cycle_ = 0, launches_after_write_cycle_ = 0;

  // kill aims
  uint64_t kills_released_ = 0, kills_on_time_ = 0, kill_redirect_checks_ = 0;
  uint32_t kill_round_[kWarps] = {};

  // arrival of error records, by their order in the queue, from the rise of irq and the record counts read
  std::vector<uint64_t> arrival_;
  uint64_t records_popped_ = 0;
  bool irq_was_high_ = false;
  bool irq_armed_ = false;
  bool irq_low_armed_ = false;
  std::map<uint64_t, std::vector<uint64_t>> issue_history_;
  uint64_t arrivals_checked_ = 0;
  uint64_t worst_arrival_ = 0;
  uint32_t dispatch_held_tag_[kUnits] = {};
  bool sfu_dispatched_ = false;
  uint64_t sfu_dispatch_cycle_ = 0;

  // serial launches and aimed faults
  uint32_t ctrl_value_ = 0;
  bool invalidate_pending_ = false;
  std::map<uint32_t, uint64_t> line_request_[kPartitions];
  uint64_t partition_launches_[kPartitions] = {};
  std::map<uint32_t, std::vector<AimPoint>> calibration_;
  std::map<uint32_t, uint32_t> aim_round_;
  std::set<uint64_t> sfu_issues_[kPartitions];
  uint64_t poison_faults_ = 0, exact_faults_ = 0, aimed_faults_ = 0;
  uint64_t hits_[7] = {};
  uint64_t redirect_checks_ = 0;
  uint64_t sfu_issue_[kPartitions] = {}, sfu_done_[kPartitions] = {};
  int sfu_open_[kPartitions] = {};
  uint64_t sfu_corner_half_ = 0;
  bool half_corner_pending_ = false;
  uint32_t half_corner_partition_ = 0;
  uint64_t half_corner_cycle_ = 0;
  struct SfuOwner {
    bool active = false;
    uint32_t warp = 0;
    uint32_t seq = 0;
    uint64_t issue = 0;
    uint64_t granted = kNever;
  } sfu_owner_[kPartitions];
  bool withdrawal_open_ = false;
  uint64_t sfu_after_withdrawal_ = 0;

  // containment: fuzzed warps and relaunches
  std::map<uint32_t, uint64_t> line_return_[kPartitions];
  Launch template_[kWarps];
  bool fuzz_pending_[kWarps] = {};
  uint32_t records_expected_[kWarps] = {};
  uint32_t records_drained_[kWarps] = {};
  uint32_t group_exits_[kBarriers] = {};
  uint32_t group_generation_ = 0;
  uint32_t fuzz_programs_ = 8;
  uint64_t fuzz_traps_ = 0;
  uint64_t fuzz_bounded_ = 0;
  uint64_t worst_fetch_distance_ = 0;
  uint64_t worst_issue_distance_ = 0;
  uint32_t worst_warp_ = 0, worst_pc_ = 0;
  std::map<uint32_t, uint64_t> fuzz_causes_;

  // sustained mix: the window runs from the launch that completes the second launch of every slot to the
  // first exit that leaves its slot empty for good
  static constexpr uint32_t kCtaWarps = 3;
  uint32_t ctas_queued_ = 0;
  uint32_t ctas_checked_ = 0;
  uint32_t cta_exits_[kWarps / kCtaWarps] = {};
  uint32_t cta_id_[kWarps / kCtaWarps] = {};
  uint32_t slot_launches_[kWarps] = {};
  bool window_open_ = false;
  bool window_closed_ = false;
  uint64_t window_start_ = 0;
  uint64_t window_end_ = 0;
  uint64_t window_issued_start_ = 0;
  uint64_t window_issued_end_ = 0;
  uint64_t window_partition_issued_[kPartitions] = {};
  uint64_t window_stalls_[kPartitions][kStallReasons] = {};
  std::map<uint32_t, uint32_t> window_counters_[2];
  std::ostringstream cta_records_;
  BlockBreakdown blocking_;

  Probes probes_;
};

constexpr int kApbConfig = 1, kApbStatus = 2, kApbInfo = 3, kApbPc = 4, kApbMask = 5, kApbPop = 6, kApbCounter = 7,
              kApbIdCheck = 8, kApbZeroCheck = 9, kApbInvalidate = 10, kApbWindowStart = 11, kApbWindowEnd = 12,
              kApbQuantumWrite = 13, kApbWatchdogWrite = 14;

void Harness::apb_queue(bool write, uint32_t addr, uint32_t data, int tag) { apb_queue_.push_back({write, addr, data, tag}); }

bool Harness::address_ok(uint32_t warp, uint32_t addr) const {
  if (addr & 3u) return false;
  for (const auto &window : workload_.windows[warp])
    if (addr >= window.base && addr < window.limit) return true;
  return false;
}

void Harness::reset(int cycles) {
  in_reset_ = true;
  // a falling edge, so flops with a random start value are reset before the first clock
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  for (int index = 0; index < cycles; ++index) {
    top_->clk = 0;
    top_->eval();
    // every ready output is low in reset
    if (top_->launch_ready || top_->apb_pready || top_->icache_rready || top_->alu_result_ready ||
        top_->fma_result_ready || top_->sfu_result_ready || top_->lsu_result_ready || top_->media_result_ready ||
        top_->exit_valid || top_->trace_issue_valid)
      fail("a ready or valid output is high in reset");
    uint32_t local = 0;
    if (warp_done_valid(*top_, 0, &local) || warp_done_valid(*top_, 1, &local))
      fail("lsu_warp_done_valid is high in reset");
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 1;
  in_reset_ = false;
  apb_immediate_ = true;
  release_cycle_ = cycle;

  // nothing from before the reset is left: every slot and barrier is free
  top_->eval();
  if ((top_->warp_free & low_mask(kWarps)) != low_mask(kWarps) || (top_->barrier_free & 0xFFFFu) != 0xFFFFu)
    fail("after reset warp_free is %012llx and barrier_free %04x", static_cast<unsigned long long>(top_->warp_free),
         static_cast<unsigned>(top_->barrier_free));
  if (top_->exit_valid || top_->trace_issue_valid || top_->trace_retire_valid)
    fail("an exit or trace record is presented in the first cycle after reset");
  probes_.restart();
}

// the first access comes in the first cycle after reset
void Harness::configure(bool rfc) {
  apb_queue(false, kApbId, 0, kApbIdCheck);
  for (uint32_t addr : {kApbErrqStatus, kApbErrqLost, kApbErrqInfo, kApbTraps})
    apb_queue(false, addr, 0, kApbZeroCheck);
  apb_queue(true, kApbCodeBase, workload_.code_base, kApbConfig);
  apb_queue(true, kApbCodeLimit, workload_.code_limit, kApbConfig);
  apb_queue(true, kApbWatchdog, workload_.watchdog, kApbConfig);
  watchdog_register_ = workload_.watchdog;
  apb_queue(true, kApbBarTimeout, workload_.barrier_timeout, kApbConfig);
  if (options.probe.quantum >= 0)
    apb_queue(true, kApbQuantum, static_cast<uint32_t>(options.probe.quantum), kApbConfig);
  ctrl_value_ = (rfc ? 1u : 0u) | 4u;
  apb_queue(true, kApbCtrl, ctrl_value_, kApbConfig);

  // with early launches the counters keep counting from reset, so issue records and counters still agree
  if (!options.eager) apb_queue(true, kApbCounterClear, 0, kApbConfig);

  // YIELD_QUANTUM goes through drive_quantum, which holds the launches while a write is in flight
  if (workload_.yield_quantum >= 0) quantum_due_.push_back({static_cast<uint32_t>(workload_.yield_quantum), false});
  quantum_mid_run_ = workload_.quantum_write_at >= 0;
}

// everything the harness and the model know is dropped, and the workload starts again
void Harness::restart() {
  model_.reset(new Model(workload_));
  ghost_.reset(new Model(workload_));
  ghost_->ignore_poison = true;
  quantum_register_ = model_->yield_quantum = ghost_->yield_quantum = kYieldQuantumReset;
  quantum_due_.clear();
  quantum_mid_run_ = quantum_busy_ = quantum_mid_written_ = false;
  quantum_written_ = kNever;
  switches_retired_ = yields_retired_ = switches_squashed_ = yields_squashed_ = 0;
  arrival_.clear();
  records_popped_ = 0;
  irq_was_high_ = irq_armed_ = irq_low_armed_ = false;
  issue_history_.clear();
  memory_ = workload_.memory;
  lsu_.reset();
  std::fill(std::begin(exit_shown_), std::end(exit_shown_), false);
  pulse_expected_ = false;
  for (auto &warp : warps_) warp = WarpTrack();
  for (int partition = 0; partition < kPartitions; ++partition) {
    bursts_[partition].clear();
    r_burst_[partition] = -1;
  }
  for (int unit = 0; unit < kUnits; ++unit) {
    unit_queue_[unit].clear();
    unit_offer_[unit] = -1;
  }
  next_launch_ = 0;
  launch_valid_ = false;
  std::fill(std::begin(slot_busy_), std::end(slot_busy_), false);
  launched_ = exits_ = expected_exits_ = 0;
  configured_ = false;
  watchdog_busy_ = false;
  watchdog_launch_ = ~size_t{0};
  for (int partition = 0; partition < kPartitions; ++partition) {
    empty_since_[partition] = kNever;
    empty_failed_[partition] = false;
  }
  apb_queue_.clear();
  apb_phase_ = 0;
  draining_ = false;
  design_traps_.clear();
  counters_.clear();
  counters_read_ = final_requested_ = false;
  top_->launch_valid = 0;
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  top_->icache_rvalid = 0;
  top_->alu_result_valid = 0;
  top_->fma_result_valid = 0;
  top_->sfu_result_valid = 0;
  top_->lsu_result_valid = 0;
  top_->media_result_valid = 0;
  sfu_free_cycle_ = 0;
  last_progress_ = cycle;
  std::fill(std::begin(issued_partition_), std::end(issued_partition_), 0);
  std::fill(std::begin(dispatch_held_), std::end(dispatch_held_), false);
  sfu_dispatched_ = false;
  for (auto &lines : line_return_) lines.clear();
  for (auto &lines : line_request_) lines.clear();
  for (auto &issues : sfu_issues_) issues.clear();
  invalidate_pending_ = false;
  for (auto &owner : sfu_owner_) owner = SfuOwner();
  withdrawal_open_ = half_corner_pending_ = false;
  lsu_hold_until_ = 0;
  lsu_hold_started_ = false;
  std::fill(std::begin(sfu_open_), std::end(sfu_open_), 0);
}

// fetch

void Harness::drive_axi() {
  uint32_t arready = 0, rvalid = 0, rlast = 0, rid = 0;
  for (int partition = 0; partition < kPartitions; ++partition) {
    const bool early = options.eager && cycle < release_cycle_ + 64;
    arready_[partition] = bursts_[partition].size() < 2 && (early || !stall());
    if (arready_[partition]) arready |= 1u << partition;
    if (r_burst_[partition] < 0) {
      std::vector<int> ready;
      for (size_t index = 0; index < bursts_[partition].size(); ++index)
        if (bursts_[partition][index].ready_cycle <= cycle) ready.push_back(static_cast<int>(index));
      if (!ready.empty() && !stall()) r_burst_[partition] = ready[between(0, static_cast<uint32_t>(ready.size() - 1))];
    }
    if (r_burst_[partition] >= 0) {
      const Burst &burst = bursts_[partition][r_burst_[partition]];
      rvalid |= 1u << partition;
      if (burst.beat == 3) rlast |= 1u << partition;
      rid |= burst.id << partition;
      const uint32_t addr = burst.addr + 16u * static_cast<uint32_t>(burst.beat);
      bool error = false;
      for (const auto &range : workload_.fetch_errors)
        if ((burst.addr & ~63u) >= range.base && (burst.addr & ~63u) < range.limit) error = true;
      for (int half = 0; half < 2; ++half) {
        const auto found = workload_.code.find(addr + 8u * static_cast<uint32_t>(half));
        const uint64_t word = error || found == workload_.code.end() ? 0 : found->second;
        set_bits(top_->icache_rdata, 128 * partition + 64 * half, 64, word);
      }
      set_bits(top_->icache_rresp, 2 * partition, 2, error ? 2u : 0u);
    }
  }
  top_->icache_arready = static_cast<std::remove_reference_t<decltype(top_->icache_arready)>>(arready);
  top_->icache_rvalid = static_cast<std::remove_reference_t<decltype(top_->icache_rvalid)>>(rvalid);
  top_->icache_rlast = static_cast<std::remove_reference_t<decltype(top_->icache_rlast)>>(rlast);
  top_->icache_rid = static_cast<std::remove_reference_t<decltype(top_->icache_rid)>>(rid);
}

void Harness::sample_axi() {
  for (int partition = 0; partition < kPartitions; ++partition) {
    if ((top_->icache_arvalid >> partition & 1u) && arready_[partition]) {
      Burst burst;
      burst.id = static_cast<uint32_t>(get_bits(top_->icache_arid, partition, 1));
      burst.addr = static_cast<uint32_t>(get_bits(top_->icache_araddr, 32 * partition, 32));
      const uint32_t len = static_cast<uint32_t>(get_bits(top_->icache_arlen, 8 * partition, 8));
      const uint32_t size = static_cast<uint32_t>(get_bits(top_->icache_arsize, 3 * partition, 3));
      const uint32_t kind = static_cast<uint32_t>(get_bits(top_->icache_arburst, 2 * partition, 2));
      if (len != 3 || size != 4 || kind != 1 || (burst.addr & 63u))
        fail("partition %d: fetch burst addr %08x len %u size %u burst %u", partition, burst.addr, len, size, kind);
      for (const auto &other : bursts_[partition])
        if (other.id == burst.id) fail("partition %d: ARID %u reused while outstanding", partition, burst.id);
      burst.ready_cycle = cycle + between(workload_.fetch_min, workload_.fetch_max);
      line_request_[partition][burst.addr] = cycle;
      bursts_[partition].push_back(burst);
      ++fetches_;
    }
    if (r_burst_[partition] >= 0 && (top_->icache_rready >> partition & 1u)) {
      Burst &burst = bursts_[partition][r_burst_[partition]];
      if (++burst.beat == 4) {
        line_return_[partition][burst.addr] = cycle;
        bursts_[partition].erase(bursts_[partition].begin() + r_burst_[partition]);
      }
      r_burst_[partition] = -1;
    }
  }
}

// execution units

ResultWords Harness::execute(const uint32_t *payload, PendingResult *pending, LsuRequest *request) {
  using namespace dispatch_bits;
  auto field = [&](int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int take = std::min(32 - position % 32, width - bit);
      value |= ((static_cast<uint64_t>(payload[position / 32]) >> (position % 32)) & low_mask(take)) << bit;
      bit += take;
    }
    return value;
  };
  const uint32_t tag = static_cast<uint32_t>(field(kTag, tag_bits::kWidth));
  const uint32_t opcode = static_cast<uint32_t>(field(kOpcode, 8));
  const uint32_t func = static_cast<uint32_t>(field(kFunc, 3));
  const uint32_t mask = static_cast<uint32_t>(field(kMask, 32));
  const uint32_t pred = static_cast<uint32_t>(field(kPredValue, 32));
  const bool imm_valid = field(kImmValid, 1) != 0;
  const uint32_t imm = static_cast<uint32_t>(field(kImm, 16));
  const uint32_t partition = tag >> tag_bits::kPartition & 1u;
  const uint32_t warp = partition * kWarpsPerPartition + (tag >> tag_bits::kWarp & 31u);
  const bool half = tag >> tag_bits::kHalf & 1u;
  const int lanes = options.half_rate ? 16 : 32;
  const int lane_offset = half ? 16 : 0;

  ResultWords words((result_bits::kWidth + 31) / 32, 0);
  auto put = [&](int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int take = std::min(32 - position % 32, width - bit);
      const uint32_t slice = static_cast<uint32_t>(((value >> bit) & low_mask(take)) << (position % 32));
      words[position / 32] |= slice;
      bit += take;
    }
  };
  put(result_bits::kTag, tag_bits::kWidth, tag);
  put(result_bits::kMask, 32, mask);

  pending->warp = warp;
  request->warp = warp;
  request->tag = tag;
  if (opcode == kLd || opcode == kSt) {
    request->store = opcode == kSt;
    request->half = half;
    for (int lane = 0; lane < lanes; ++lane) {
      if (!(mask >> lane & 1u)) continue;
      const int target = lane + lane_offset;
      const uint32_t addr =
          static_cast<uint32_t>(field(kOperand + 32 * lane, 32)) + sign_extend16(static_cast<uint16_t>(imm));
      request->lanes |= 1u << target;
      request->addr[target] = addr;
      request->data[target] = static_cast<uint32_t>(field(kOperand + kOperandWidth + 32 * lane, 32));
      if (!address_ok(warp, addr)) request->bad = true;
    }
    return words;
  }
  uint32_t pred_out = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    if (!(mask >> lane & 1u)) continue;
    LaneInput in;
    in.opcode = static_cast<uint8_t>(opcode);
    in.func = static_cast<uint8_t>(func);
    in.a = static_cast<uint32_t>(field(kOperand + 32 * lane, 32));
    in.b = static_cast<uint32_t>(field(kOperand + kOperandWidth + 32 * lane, 32));
    in.c = static_cast<uint32_t>(field(kOperand + 2 * kOperandWidth + 32 * lane, 32));
    in.imm_valid = imm_valid;
    in.imm = static_cast<uint16_t>(imm);
    in.pred = pred >> lane & 1u;
    in.lane = static_cast<uint32_t>(lane + lane_offset);
    in.global_warp = warp;
    const LaneOutput out = execute_lane(in);
    put(result_bits::kData + 32 * lane, 32, out.value);
    if (out.pred) pred_out |= 1u << lane;
  }
  put(result_bits::kPredValue, 32, pred_out);
  return words;
}

// a load's words are taken when its result is first offered, after every older access of its warp
void Harness::offer_access(PendingResult &pending) {
  if (!pending.access || pending.offered) return;
  pending.offered = true;
  std::array<uint32_t, kLanes> words{};
  lsu_.perform(pending.access, &words);
  if (lsu_.poisoned(pending.access)) return;
  const int lanes = options.half_rate ? 16 : 32;
  const uint32_t mask = static_cast<uint32_t>(get_bits(pending.result.data(), result_bits::kMask, 32));
  const int offset = static_cast<int>(get_bits(pending.result.data(), result_bits::kTag + tag_bits::kHalf, 1)) * 16;
  for (int lane = 0; lane < lanes; ++lane)
    if (mask >> lane & 1u) set_bits(pending.result, result_bits::kData + 32 * lane, 32, words[lane + offset]);
}

template <typename T>
const uint32_t *wide_words(const T &signal) {
  return reinterpret_cast<const uint32_t *>(&signal[0]);
}

void Harness::drive_units() {
  uint32_t alu_ready = 0, fma_ready = 0;
  for (int unit = 0; unit < kUnits; ++unit) {
    dispatch_ready_[unit] = !stall();
    if (unit == 4 && (cycle < sfu_free_cycle_ || probes_.sfu_held(cycle))) dispatch_ready_[unit] = false;
  }
  if (workload_.lsu_hold && !lsu_hold_started_ && top_->lsu_dispatch_valid && !dispatch_held_[5]) {
    const uint32_t tag = static_cast<uint32_t>(get_bits(top_->lsu_dispatch, dispatch_bits::kTag, tag_bits::kWidth));
    const uint32_t warp = (tag >> tag_bits::kPartition & 1u) * kWarpsPerPartition + (tag >> tag_bits::kWarp & 31u);
    const uint32_t entry = tag >> tag_bits::kEntry & 7u;
    if (!(tag >> tag_bits::kHalf & 1u) && warp == workload_.lsu_hold_warp) {
      for (const auto &candidate : warps_[warp].inflight) {
        if (candidate.entry != entry || !candidate.port || candidate.half_dispatched[0]) continue;
        if (candidate.step.valid && candidate.step.access == workload_.lsu_hold_access) {
          lsu_hold_started_ = true;
          lsu_hold_until_ = cycle + workload_.lsu_hold;
        }
        break;
      }
    }
  }
  if (cycle < lsu_hold_until_) dispatch_ready_[5] = false;
  if (dispatch_ready_[0]) alu_ready |= 1;
  if (dispatch_ready_[1]) alu_ready |= 2;
  if (dispatch_ready_[2]) fma_ready |= 1;
  if (dispatch_ready_[3]) fma_ready |= 2;
  top_->alu_dispatch_ready = static_cast<std::remove_reference_t<decltype(top_->alu_dispatch_ready)>>(alu_ready);
  top_->fma_dispatch_ready = static_cast<std::remove_reference_t<decltype(top_->fma_dispatch_ready)>>(fma_ready);
  for (int port = 0; port < 3; ++port)
    if (!dispatch_ready_[4 + port]) ++ready_low_[port];
  top_->sfu_dispatch_ready = dispatch_ready_[4];
  top_->lsu_dispatch_ready = dispatch_ready_[5];
  top_->media_dispatch_ready = dispatch_ready_[6];

  // offer the next finished result of each unit
  uint32_t alu_valid = 0, fma_valid = 0;
  for (int unit = 0; unit < kUnits; ++unit) {
    auto &queue = unit_queue_[unit];

    // a poisoned result held for a meet goes in the first cycle in which a younger access of its warp is
    // presented, and no other load-store result goes while it waits
    bool hold_bus = false;
    if (unit == 5 && unit_offer_[unit] < 0) {
      const uint32_t tag = static_cast<uint32_t>(get_bits(top_->lsu_dispatch, dispatch_bits::kTag, tag_bits::kWidth));
      const bool fresh = top_->lsu_dispatch_valid && !dispatch_held_[unit];
      const uint32_t warp = (tag >> tag_bits::kPartition & 1u) * kWarpsPerPartition + (tag >> tag_bits::kWarp & 31u);
      for (size_t index = 0; index < queue.size(); ++index) {
        PendingResult &held = queue[index];
        if (!held.meet || held.ready_cycle <= cycle) continue;
        const uint32_t own = static_cast<uint32_t>(get_bits(held.result.data(), result_bits::kTag, tag_bits::kWidth));
        const uint32_t instruction = ~(1u << tag_bits::kHalf);
        if (fresh && top_->lsu_result_ready && warp == held.warp && (tag & instruction) != (own & instruction) &&
            lsu_.answerable(held.access)) {
          held.met = true;
          for (const auto &candidate : warps_[warp].inflight)
            if (candidate.entry == (tag >> tag_bits::kEntry & 7u) && candidate.port) {
              held.met_load = candidate.opcode == kLd;
              break;
            }
          unit_offer_[unit] = static_cast<int>(index);
          offer_access(held);
          break;
        }
        hold_bus = true;
      }
    }

    // results timed by a watchdog meet
    if (unit == 5) {
      for (auto &held : queue) {
        if (held.pulse_of >= 0) held.ready_cycle = watchdog_pulse(static_cast<uint32_t>(held.pulse_of)) - kResultToRelease;
        if (held.past_pulse) held.ready_cycle = std::max(held.ready_cycle, watchdog_pulse(held.warp) + 4);
      }
    }

    // an aimed result goes in its own cycle, and no other load-store result goes just before it
    if (unit == 5 && unit_offer_[unit] < 0 && !hold_bus) {
      for (size_t index = 0; index < queue.size(); ++index) {
        if (!queue[index].aimed) continue;
        if (queue[index].ready_cycle <= cycle && lsu_.answerable(queue[index].access)) {
          unit_offer_[unit] = static_cast<int>(index);
          offer_access(queue[index]);
          break;
        }
        if (queue[index].ready_cycle <= cycle + kQuietBus + 1) hold_bus = true;
      }
    }
    if (unit_offer_[unit] < 0 && !hold_bus && !queue.empty() && !stall()) {
      if (unit == 5) {
        std::vector<int> ready;
        for (size_t index = 0; index < queue.size(); ++index)
          if (queue[index].ready_cycle <= cycle && lsu_.answerable(queue[index].access))
            ready.push_back(static_cast<int>(index));
        if (!ready.empty()) unit_offer_[unit] = ready[between(0, static_cast<uint32_t>(ready.size() - 1))];
      } else if (queue.front().ready_cycle <= cycle) {
        unit_offer_[unit] = 0;
      }
      if (unit_offer_[unit] >= 0) offer_access(queue[unit_offer_[unit]]);
    }
    if (unit_offer_[unit] < 0) continue;
    const ResultWords &words = queue[unit_offer_[unit]].result;
    switch (unit) {
      case 0:
      case 1:
        alu_valid |= 1u << unit;
        for (int word = 0; word < static_cast<int>(words.size()); ++word)
          set_bits(top_->alu_result, result_bits::kWidth * unit + 32 * word,
                   std::min(32, result_bits::kWidth - 32 * word), words[word]);
        break;
      case 2:
      case 3:
        fma_valid |= 1u << (unit - 2);
        for (int word = 0; word < static_cast<int>(words.size()); ++word)
          set_bits(top_->fma_result, result_bits::kWidth * (unit - 2) + 32 * word,
                   std::min(32, result_bits::kWidth - 32 * word), words[word]);
        break;
      default: {
        auto &port = unit == 4 ? top_->sfu_result : unit == 5 ? top_->lsu_result : top_->media_result;
        for (int word = 0; word < static_cast<int>(words.size()); ++word)
          set_bits(port, 32 * word, std::min(32, result_bits::kWidth - 32 * word), words[word]);
        break;
      }
    }
  }
  top_->alu_result_valid = static_cast<std::remove_reference_t<decltype(top_->alu_result_valid)>>(alu_valid);
  top_->fma_result_valid = static_cast<std::remove_reference_t<decltype(top_->fma_result_valid)>>(fma_valid);
  top_->sfu_result_valid = unit_offer_[4] >= 0;
  top_->lsu_result_valid = unit_offer_[5] >= 0;
  top_->media_result_valid = unit_offer_[6] >= 0;
}

void Harness::sample_dispatch(int unit, int partition, bool valid, bool ready, const uint32_t *payload) {
  if (!valid || !ready) return;
  using namespace dispatch_bits;
  // realign a partition's slice of a packed array to bit 0
  const int shift = unit < 4 ? partition * kWidth : 0;
  std::vector<uint32_t> slice((kWidth + 31) / 32, 0);
  for (int bit = 0; bit < kWidth; bit += 32) {
    const int take = std::min(32, kWidth - bit);
    const int position = shift + bit;
    uint64_t value = static_cast<uint64_t>(payload[position / 32]) >> (position % 32);
    if (position % 32 + take > 32) value |= static_cast<uint64_t>(payload[position / 32 + 1]) << (32 - position % 32);
    slice[bit / 32] = static_cast<uint32_t>(value & low_mask(take));
  }
  const uint32_t *words = slice.data();
  auto field = [&](int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int take = std::min(32 - position % 32, width - bit);
      value |= ((static_cast<uint64_t>(words[position / 32]) >> (position % 32)) & low_mask(take)) << bit;
      bit += take;
    }
    return value;
  };
  const uint32_t tag = static_cast<uint32_t>(field(kTag, tag_bits::kWidth));
  const uint32_t tag_partition = tag >> tag_bits::kPartition & 1u;
  const uint32_t local = tag >> tag_bits::kWarp & 31u;
  const uint32_t entry = tag >> tag_bits::kEntry & 7u;
  const int half = tag >> tag_bits::kHalf & 1u;
  const uint32_t opcode = static_cast<uint32_t>(field(kOpcode, 8));
  const uint32_t mask = static_cast<uint32_t>(field(kMask, 32));
  if (unit < 4 && static_cast<int>(tag_partition) != partition)
    fail("unit %d partition %d: dispatch tag names partition %u", unit, partition, tag_partition);
  if (local >= kWarpsPerPartition) {
    fail("dispatch tag names warp %u", local);
    return;
  }
  if (half && !options.half_rate) fail("dispatch with tag.half set at full rate");
  const uint32_t warp = tag_partition * kWarpsPerPartition + local;

  PendingResult pending;
  LsuRequest request;
  pending.result = execute(words, &pending, &request);
  uint32_t latency = unit < 2 ? 4 : unit < 4 ? 6 : unit == 4 ? 12 : 4;
  if (unit == 5) latency = between(workload_.lsu_min, workload_.lsu_max);
  pending.ready_cycle = cycle + latency;
  unit_queue_[unit].push_back(pending);
  if (unit == 4) {
    sfu_free_cycle_ = cycle + (options.half_rate ? 8 : 4);
    sfu_dispatched_ = true;
    sfu_dispatch_cycle_ = cycle;
  }

  // join with the oldest issued instruction of that entry still waiting for this half
  WarpTrack &track = warps_[warp];
  Inflight *record = nullptr;
  for (auto &candidate : track.inflight) {
    if (candidate.entry == entry && candidate.port && !candidate.half_dispatched[half]) {
      record = &candidate;
      break;
    }
  }
  if (unit == 5) {
    if (record) check_access_order(track, *record, half);
    present_access(unit_queue_[unit].back(), request, record, half);
    if (record && lsu_.discarded(unit_queue_[unit].back().access)) record->discarded = true;
  }
  if (!record) {
    const bool twice = std::any_of(track.inflight.begin(), track.inflight.end(), [&](const Inflight &candidate) {
      return candidate.entry == entry && candidate.port && candidate.half_dispatched[half];
    });
    if (twice)
      fail("warp %u entry %u: half %d (opcode %02x) dispatched a second time", warp, entry, half, opcode);
    else
      fail("warp %u entry %u: dispatch (opcode %02x) with no issued instruction waiting for it", warp, entry, opcode);
    return;
  }

  // a squashed instruction not presented by the time its fault is seen never appears at a port, except
  // the high half of one whose low half was presented
  const uint64_t seen = fault_bound(track);
  if (record->younger && seen != kNever && valid_since_[unit] > seen && !(half == 1 && record->half_dispatched[0]))
    fail("warp %u seq %u: %s younger than the fault of seq %u presented at unit %d %llu cycles after %s", warp,
         record->seq, opcode_name(static_cast<uint8_t>(record->opcode)), track.fault_seq, unit,
         static_cast<unsigned long long>(valid_since_[unit] - seen),
         track.fault_seen == kNever ? "the retire of the fault" : "the fault was seen");
  // a dispatch valid earlier than two cycles after the issue belongs to an older instruction of the
  // same entry, such as a squashed one that should have been withdrawn
  if (valid_since_[unit] < record->issue_cycle + kIssueToRfcPort)
    fail("warp %u seq %u: %s presented at unit %d in cycle %llu, %s its issue at cycle %llu", warp, record->seq,
         opcode_name(static_cast<uint8_t>(record->opcode)), unit, static_cast<unsigned long long>(valid_since_[unit]),
         valid_since_[unit] < record->issue_cycle ? "before" : "less than two cycles after",
         static_cast<unsigned long long>(record->issue_cycle));
  // the watchdog pulses in cycle c + WATCHDOG + 2 after the warp's last issue c, and a squashed access
  // not presented by the end of that cycle is withdrawn. A warp at a barrier or past its EXIT is not counted.
  const bool watched = (workload_.timing_traps >> kCauseWatchdog & 1u) && !options.containment &&
                       track.last_opcode != kBar && track.last_opcode != kExit;
  if (unit == 5 && watched) {
    const uint64_t pulse = track.last_issue_cycle + watchdog_register_ + 2;
    const bool high_of_presented = half == 1 && record->half_dispatched[0];
    if (valid_since_[unit] > pulse && !high_of_presented)
      fail("warp %u seq %u: %s presented in cycle %llu, after the watchdog pulse of cycle %llu", warp, record->seq,
           opcode_name(static_cast<uint8_t>(record->opcode)), static_cast<unsigned long long>(valid_since_[unit]),
           static_cast<unsigned long long>(pulse));
    if (valid_since_[unit] <= pulse && cycle > pulse) ++held_across_pulse_;
    if (high_of_presented && valid_since_[unit] > pulse) ++high_after_pulse_;
  }
  record->present_cycle[half] = valid_since_[unit];
  record->present_checked[half] = seen != kNever;
  record->half_dispatched[half] = true;
  ++record->dispatched;

  // aimed poisoned results. At half rate the low half returns at once, since the entry is released with
  // the high half.
  if (unit == 5 && record->faulting && record->step.cause == kCausePoison && track.kill >= 0) {
    PendingResult &queued = unit_queue_[unit].back();
    if (options.half_rate && half == 0) {
      queued.ready_cycle = cycle + 1;
    } else {
      queued.kill = true;
      if (track.kill_issue == kNever) {
        queued.ready_cycle = cycle + kHoldLimit;
      } else {
        queued.ready_cycle = std::max(track.kill_issue + workload_.kills[track.kill].delay, cycle + 1);
        queued.aimed = true;
      }
    }
  } else if (unit == 5 && record->faulting && record->step.cause == kCausePoison &&
             (track.aim_release != kNever || workload_.aim_sfu)) {
    PendingResult &queued = unit_queue_[unit].back();
    if (options.half_rate && half == 0) {
      queued.ready_cycle = cycle + 1;
    } else if (track.aim_release != kNever) {
      queued.ready_cycle = std::max(track.aim_release, cycle + 1);
      queued.aimed = true;
    } else {
      queued.ready_cycle = cycle + kHoldLimit;
      queued.sfu_hold = true;
    }
  }
  // watchdog meets. At half rate the low half of the poisoned load returns at once, as above.
  if (unit == 5) {
    PendingResult &queued = unit_queue_[unit].back();
    for (const auto &meet : workload_.watchdog_meets) {
      if (warp == meet.warp && record->faulting && record->step.cause == kCausePoison) {
        if (options.half_rate && half == 0) {
          queued.ready_cycle = cycle + 1;
        } else {
          queued.aimed = true;
          queued.pulse_of = static_cast<int>(meet.other);
        }
      }
      if (warp == meet.other && record->step.valid && record->step.access == meet.access) queued.past_pulse = true;
    }
  }
  if (unit == 4 && half == (options.half_rate ? 1 : 0)) {
    sfu_done_[partition_of(warp)] = cycle;
    --sfu_open_[partition_of(warp)];
    SfuOwner &owner = sfu_owner_[options.half_rate ? 0 : partition_of(warp)];
    if (owner.active && owner.warp == warp && owner.seq == record->seq) {
      owner.active = false;
      owner.granted = cycle;
    }
  }
  if (unit >= 4 && half == 0) {
    const uint64_t low = ready_low_[unit - 4] - record->low_at_issue[unit - 4];
    port_latency_[unit - 4].push_back(cycle - record->issue_cycle - low);
  }
  const Port expected_port = opcode_port(static_cast<uint8_t>(record->opcode));
  const int expected_unit = expected_port == kPortAlu ? partition : expected_port == kPortFma ? 2 + partition
                            : expected_port == kPortSfu ? 4 : expected_port == kPortLsu ? 5 : 6;
  if (expected_unit != unit) fail("warp %u seq %u: %s dispatched to unit %d", warp, record->seq, opcode_name(record->opcode), unit);
  if (opcode != record->opcode) fail("warp %u seq %u: dispatch opcode %02x, issued %02x", warp, record->seq, opcode, record->opcode);
  const int lanes = options.half_rate ? 16 : 32;
  const int offset = half ? 16 : 0;
  const uint32_t expected_mask = options.half_rate ? (record->mask >> offset) & 0xFFFFu : record->mask;
  if (mask != expected_mask) fail("warp %u seq %u: dispatch mask %08x, issue mask %08x", warp, record->seq, mask, expected_mask);
  record->imm_valid = field(kImmValid, 1) != 0;
  record->imm = static_cast<uint32_t>(field(kImm, 16));
  record->func = static_cast<uint32_t>(field(kFunc, 3));
  for (int lane = 0; lane < lanes; ++lane) {
    for (int slot = 0; slot < 3; ++slot)
      record->operand[slot][lane + offset] = static_cast<uint32_t>(field(kOperand + kOperandWidth * slot + 32 * lane, 32));
    if (field(kPredValue + lane, 1)) record->pred_operand |= 1u << (lane + offset);
  }
  check_operands(*record, half, words);
}

// poison comes from the addresses, a poison aim of the test or a discard, and an aimed or discarded result
// may be held as the test asks
void Harness::present_access(PendingResult &pending, LsuRequest &request, const Inflight *record, int half) {
  const PoisonAim *aim = nullptr;
  if (record && record->step.valid && record->step.aimed_poison) {
    aim = find_poison_aim(workload_, record->warp, record->step.access);
    if (aim && options.half_rate && aim->half != static_cast<uint32_t>(half)) aim = nullptr;
  }
  if (aim) request.bad = true;
  if (lsu_.holds_tag(request.tag))
    fail("warp %u: load-store access with tag %03x presented while the unit still holds one with that tag",
         request.warp, request.tag);
  pending.access = lsu_.present(request);
  if (lsu_.poisoned(pending.access)) set_bits(pending.result, result_bits::kPoison, 1, 1);
  if (aim) {
    ++aimed_poisons_;
    if (aim->latency) pending.ready_cycle = cycle + aim->latency;
    if (aim->meet) {
      pending.meet = true;
      pending.ready_cycle = cycle + kHoldLimit;
      ++meet_aims_;
    }
  } else if (lsu_.discarded(pending.access) && workload_.discard_latency) {
    pending.ready_cycle = cycle + workload_.discard_latency;
  }

  // a discarded access must not stop the warp before the poisoned result of its kill aim
  const WarpTrack &track = warps_[request.warp];
  if (track.kill >= 0 && track.kill_result == kNever && lsu_.discarded(pending.access)) {
    pending.kill_follower = true;
    pending.ready_cycle = track.kill_issue == kNever
                              ? cycle + kHoldLimit
                              : std::max(pending.ready_cycle, track.kill_issue + workload_.kills[track.kill].delay + 1);
  }
}

// the held result of a kill aim goes delay cycles after the issue record of the aimed instruction
void Harness::release_kill(WarpTrack &track, const Inflight &record) {
  track.kill_issue = cycle;
  track.kill_next_pc = record.ghost_next_pc;
  track.kill_switches = record.ghost_switched;
  const uint64_t due = cycle + workload_.kills[track.kill].delay;
  for (auto &pending : unit_queue_[5]) {
    if (pending.warp != record.warp) continue;
    if (pending.kill) {
      pending.ready_cycle = due;
      pending.aimed = true;
    } else if (pending.kill_follower) {
      pending.ready_cycle = std::max(pending.ready_cycle, due + 1);
    }
  }
}

// the loads and stores of a warp reach the port in program order, at half rate with the high half of each
// right after its low half
void Harness::check_access_order(WarpTrack &track, const Inflight &record, int half) {
  const uint64_t position = 2 * record.order + static_cast<uint64_t>(half);
  const uint64_t last = track.last_access;
  const char *name = opcode_name(static_cast<uint8_t>(record.opcode));
  if (options.half_rate && last != kNever && last % 2 == 0) {
    if (position != last + 1)
      fail("warp %u: %s seq %u (half %d) presented between the two halves of seq %u", record.warp, name, record.seq,
           half, track.last_access_seq);
  } else if (half != 0) {
    fail("warp %u: high half of %s seq %u presented without its low half just before it", record.warp, name,
         record.seq);
  } else if (last != kNever && position <= last) {
    fail("warp %u: %s seq %u presented after seq %u, which is younger", record.warp, name, record.seq,
         track.last_access_seq);
  }
  track.last_access = position;
  track.last_access_seq = record.seq;
}

// lsu_warp_done comes in the cycle after the exit record is accepted, with the slot free and every access
// of the warp answered, and ends the warp's discard
void Harness::sample_warp_done() {
  int seen = 0;
  for (int partition = 0; partition < kPartitions; ++partition) {
    uint32_t local = 0;
    if (!warp_done_valid(*top_, partition, &local)) continue;
    ++seen;
    if (local >= kWarpsPerPartition)
      fail("lsu_warp_done names warp %u of partition %d", local, partition);
    else
      on_warp_done(static_cast<uint32_t>(partition) * kWarpsPerPartition + local);
  }
  if (seen > 1) fail("lsu_warp_done_valid is high in both partitions");
  if (pulse_expected_ && pulse_cycle_ <= cycle) {
    fail("no lsu_warp_done for warp %u in the cycle after its exit record was accepted", pulse_warp_);
    pulse_expected_ = false;
  }
}

void Harness::on_warp_done(uint32_t warp) {
  if (pulse_expected_ && pulse_cycle_ == cycle && pulse_warp_ == warp)
    pulse_expected_ = false;
  else
    fail("lsu_warp_done for warp %u, whose exit record was not accepted in the cycle before", warp);
  if (!(top_->warp_free >> warp & 1u)) fail("lsu_warp_done for warp %u while its warp_free bit is low", warp);
  const size_t open = lsu_.outstanding(warp);
  if (open) fail("lsu_warp_done for warp %u with %zu of its load-store accesses unanswered", warp, open);
  lsu_.warp_done(warp);
  ++pulses_;
}

// an operand read returns the last write before the instruction in program order, so a younger write
// that landed early (WAR) or an older one that had not landed (RAW) shows at the dispatch
void Harness::check_operands(const Inflight &record, int half, const uint32_t *words) {
  (void)words;
  if (record.younger || !record.step.valid) return;
  ++checked_operands_;
  const Step &step = record.step;
  const int lanes = options.half_rate ? 16 : 32;
  const int offset = half ? 16 : 0;
  int reported = 0;
  for (int lane = offset; lane < offset + lanes && reported < 3; ++lane) {
    if (!(step.mask >> lane & 1u)) continue;
    for (int slot = 0; slot < 3; ++slot) {
      if (step.inst.src_valid[slot] && record.operand[slot][lane] != step.operand[slot][lane]) {
        fail("warp %u seq %u pc %08x %s lane %d: operand %d (r%u) dispatched as %08x, the last write before it in "
             "program order gives %08x", record.warp, record.seq, record.pc, opcode_name(step.inst.opcode), lane, slot,
             step.inst.src[slot], record.operand[slot][lane], step.operand[slot][lane]);
        ++reported;
      }
    }
    if (step.inst.pred_src_valid && ((record.pred_operand ^ step.pred_operand) >> lane & 1u)) {
      fail("warp %u seq %u: SEL predicate lane %d dispatched as %u", record.warp, record.seq, lane,
           record.pred_operand >> lane & 1u);
      ++reported;
    }
  }
}

void Harness::sample_result(int unit, int partition, bool valid, bool ready) {
  (void)partition;
  if (!valid || !ready || unit_offer_[unit] < 0) return;
  auto &queue = unit_queue_[unit];
  PendingResult pending = queue[unit_offer_[unit]];
  queue.erase(queue.begin() + unit_offer_[unit]);
  unit_offer_[unit] = -1;
  const uint32_t *words = pending.result.data();
  auto field = [&](int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int take = std::min(32 - position % 32, width - bit);
      value |= ((static_cast<uint64_t>(words[position / 32]) >> (position % 32)) & low_mask(take)) << bit;
      bit += take;
    }
    return value;
  };
  const uint32_t tag = static_cast<uint32_t>(field(result_bits::kTag, tag_bits::kWidth));
  if (unit == 5) {
    lsu_.answered(pending.access);
    if (pending.kill) {
      WarpTrack &owner = warps_[pending.warp];
      owner.kill_result = cycle;
      if (owner.kill_issue == kNever) {
        fail("warp %u: the poisoned result of its kill aim was held %llu cycles and the instruction at %08x never "
             "issued behind it", pending.warp, static_cast<unsigned long long>(kHoldLimit),
             workload_.kills[owner.kill].pc);
      } else {
        const uint64_t delay = cycle - owner.kill_issue;
        ++kills_released_;
        std::printf("kill: warp %u, poisoned result accepted %llu cycles after the issue of %08x (aimed at %u)\n",
                    pending.warp, static_cast<unsigned long long>(delay), workload_.kills[owner.kill].pc,
                    workload_.kills[owner.kill].delay);
        if (delay == workload_.kills[owner.kill].delay)
          ++kills_on_time_;
        else
          fail("warp %u: the kill aimed %u cycles after the issue of %08x landed after %llu, because the load-store "
               "result port was not ready", pending.warp, workload_.kills[owner.kill].delay,
               workload_.kills[owner.kill].pc, static_cast<unsigned long long>(delay));
      }
    }
    if (pending.met) ++meets_;
    if (pending.met_load) ++load_meets_;
  }
  const int bus = unit < 2 ? 0 : unit < 4 ? 1 : unit == 5 ? 3 : 2;
  BusHistory &history = bus_result_[tag >> tag_bits::kPartition & 1u][bus];
  const uint32_t instruction_tag = tag & ~(1u << tag_bits::kHalf);
  const uint64_t previous = history.last_tag == instruction_tag ? history.before : history.last;
  const bool quiet = previous == 0 || cycle > previous + kQuietBus;
  if (history.last_tag != instruction_tag) history.before = history.last;
  history.last = cycle;
  history.last_tag = instruction_tag;
  const uint32_t warp = (tag >> tag_bits::kPartition & 1u) * kWarpsPerPartition + (tag >> tag_bits::kWarp & 31u);
  const uint32_t entry = tag >> tag_bits::kEntry & 7u;
  const int half = tag >> tag_bits::kHalf & 1u;
  WarpTrack &track = warps_[warp];
  Inflight *record = nullptr;
  for (auto &candidate : track.inflight) {
    if (candidate.entry == entry && candidate.port && candidate.half_dispatched[half] && !candidate.half_result[half]) {
      record = &candidate;
      break;
    }
  }
  if (!record) {
    const bool twice = std::any_of(track.inflight.begin(), track.inflight.end(), [&](const Inflight &candidate) {
      return candidate.entry == entry && candidate.port && candidate.half_result[half];
    });
    fail(twice ? "warp %u entry %u: half %d written back a second time"
               : "warp %u entry %u: result of half %d accepted for no outstanding dispatch",
         warp, entry, half);
    return;
  }
  record->half_result[half] = true;
  ++record->results;
  record->result_cycle = cycle;
  if (field(result_bits::kPoison, 1)) {
    record->poison = true;
    poison_cycle_ = cycle;
  }

  // the poisoned entry is released two cycles after its last result, unless that result waited in
  // write-back behind an earlier one of its bus. A discarded younger access can stop the warp first.
  const bool stops = (record->faulting && record->step.cause == kCausePoison) || (record->younger && record->poison);
  if (stops && record->results == record->transfers && track.seen_low == kNever) {
    track.seen_low = cycle + kResultToRelease;
    if (quiet) track.fault_seen = track.seen_low;
  }
  const int lanes = options.half_rate ? 16 : 32;
  const int offset = half ? 16 : 0;
  for (int lane = 0; lane < lanes; ++lane) {
    record->value[lane + offset] = static_cast<uint32_t>(field(result_bits::kData + 32 * lane, 32));
    if (field(result_bits::kPredValue + lane, 1)) record->pred_value |= 1u << (lane + offset);
  }

  // write after read is checked through the operand values at dispatch, because a collector
  // captures its operands before it waits for its port
}

// trace and comparison

void Harness::on_issue_wide(uint32_t warp, uint32_t entry, uint32_t seq, uint32_t pc, uint32_t mask, uint32_t opcode) {
  last_progress_ = cycle;
  ++issued_;
  WarpTrack &track = warps_[warp];
  for (const auto &meet : workload_.watchdog_meets)
    if (warp == meet.other && track.resident && cycle > watchdog_pulse(warp))
      fail("warp %u: %s issued in cycle %llu, after its watchdog pulse in cycle %llu", warp,
           opcode_name(static_cast<uint8_t>(opcode)), static_cast<unsigned long long>(cycle),
           static_cast<unsigned long long>(watchdog_pulse(warp)));
  track.last_issue_cycle = cycle;
  if (!track.resident) fail("issue record for warp %u, which is not resident", warp);
  if (seq != (track.next_seq & 0xFFFFu)) fail("warp %u: issue sequence %u, expected %u", warp, seq, track.next_seq & 0xFFFFu);
  track.next_seq = seq + 1;
  Inflight record;
  record.warp = warp;
  record.seq = seq;
  record.order = track.issued++;
  record.entry = entry;
  record.pc = pc;
  record.mask = mask;
  record.opcode = opcode;
  record.issue_cycle = cycle;
  record.fetch_cycle = cycle;
  const auto line = line_return_[warp / kWarpsPerPartition].find(pc & ~63u);
  if (line != line_return_[warp / kWarpsPerPartition].end()) record.fetch_cycle = line->second;
  std::copy(std::begin(ready_low_), std::end(ready_low_), record.low_at_issue);
  ++issued_partition_[warp / kWarpsPerPartition];
  const auto code = workload_.code.find(pc);
  record.inst = decode(code == workload_.code.end() ? 0 : code->second);
  bool fault = !record.inst.legal || (pc & 7u) || pc < workload_.code_base || pc >= workload_.code_limit;
  for (int slot = 0; slot < 3; ++slot)
    if (record.inst.src_valid[slot] && record.inst.src[slot] >= track.launch.reg_count) fault = true;
  if (record.inst.dst_valid && !record.inst.dst_predicate && record.inst.dst >= track.launch.reg_count) fault = true;
  record.port = !fault && !is_control(static_cast<uint8_t>(opcode)) && record.inst.opcode == opcode;
  record.transfers = options.half_rate ? 2 : 1;
  for (const auto &entry_user : track.inflight)
    if (entry_user.entry == entry) fail("warp %u: entry %u reused before seq %u retired", warp, entry, entry_user.seq);

  // nothing of a warp issues once its fault is seen
  const uint64_t seen = fault_bound(track);
  record.issue_checked = seen != kNever;
  if (seen != kNever && cycle > seen)
    fail("warp %u seq %u: %s at pc %08x issued %llu cycles after %s of seq %u", warp, seq,
         opcode_name(static_cast<uint8_t>(opcode)), pc, static_cast<unsigned long long>(cycle - seen),
         track.fault_seen == kNever                ? "the retire of the fault"
         : track.fault_cause == kCausePoison ? "the release of the poisoned result"
                                             : "the issue of the fault",
         track.fault_seq);

  if (workload_.trap_within >= 0) issue_history_[static_cast<uint64_t>(warp) << 32 | pc].push_back(cycle);

  // second model
  WarpState &ghost = ghost_->warps[warp];
  if (ghost.resident && !ghost.ended) {
    if (ghost.at_barrier) ghost_->release_barrier(warp);
    const Step step = ghost_->step(warp);
    record.ghost_switched = step.switched;
    record.ghost_yielded = step.yielded;
  }
  record.ghost_next_pc = ghost.pc;
  record.ghost_ended = ghost.ended;

  // the model runs in program order at issue, so that operands can be checked at their dispatch
  if (track.fault) {
    record.younger = true;
  } else {
    if (model_->warps[warp].at_barrier) model_->release_barrier(warp);
    record.step = model_->step(warp);
    const Step &step = record.step;
    if (!step.valid) {
      if (!workload_.timing_traps)
        fail("warp %u seq %u: pc %08x issued, but the model warp has ended or waits at a barrier", warp, seq, pc);
    } else {
      // the targets of a BRX, the group after a release and the group that a switch selects show in the next
      // issue, before its retire is compared
      const bool control = is_control(static_cast<uint8_t>(track.last_opcode)) && track.last_opcode != kNop;
      checked_brx_ += track.last_opcode == kBrx;
      checked_reconverge_ += track.last_opcode == kBsync || track.last_opcode == kExit || track.last_opcode == kYield;
      checked_selections_ += track.last_switched;
      if (control && (step.pc != pc || step.mask != mask))
        fail("warp %u seq %u: after the %s at %08x the warp issues pc %08x mask %08x, the model %s pc %08x mask %08x",
             warp, seq, opcode_name(static_cast<uint8_t>(track.last_opcode)), track.last_issue_pc, pc, mask,
             track.last_switched ? "selects the group at" : "continues at", step.pc, step.mask);
      record.barrier_generation = model_->warps[warp].barriers;
      if (step.trap) {
        record.faulting = true;
        track.fault = true;
        track.fault_seq = seq;
        track.fault_cause = step.cause;
        // a fault of fetch, decode or a control instruction is known when it issues, because the warp
        // issues nothing behind a control instruction until the SIMT unit completes it
        if (step.cause != kCausePoison) track.fault_seen = track.seen_low = track.seen_high = cycle;
        if (step.cause == kCausePoison && opcode == kLd) aim_load(track, record);
      }
    }
  }
  track.last_issue_pc = pc;
  track.last_opcode = opcode;
  track.last_switched = record.step.valid && record.step.switched;

  if (track.kill >= 0 && track.fault && track.fault_cause == kCausePoison && track.kill_issue == kNever &&
      pc == workload_.kills[track.kill].pc)
    release_kill(track, record);

  // calibration of aimed programs
  if (record.port && opcode_port(static_cast<uint8_t>(opcode)) == kPortSfu) {
    sfu_issues_[partition_of(warp)].insert(cycle);
    on_sfu_issue(record, track);
  }
  if (record.younger && track.aim_calibrating) {
    const bool control = is_control(static_cast<uint8_t>(opcode)) && opcode != kNop;
    const bool sfu = opcode_port(static_cast<uint8_t>(opcode)) == kPortSfu;
    if ((control && (workload_.aim & (kAimBssy | kAimBra | kAimBrx | kAimExit | kAimSwitch))) ||
        (sfu && (workload_.aim & kAimSfu)))
      track.aim_points.push_back({cycle - track.aim_base, opcode, pc, 0});
    if (sfu && (workload_.aim & kAimSfuPick))
      track.aim_points.push_back({cycle - track.aim_base, opcode, pc, kPickToIssue});
  }

  if (!fault && !record.younger) check_hazards(track, record);
  track.inflight.push_back(record);
}

// an issue is checked against each older result by the cycle in which that result was accepted, since
// no register hazard clears before the third cycle after it and no completion is counted before the fifth,
// so an issue that is early by a cycle is seen
void Harness::check_hazards(const WarpTrack &track, const Inflight &record) {
  const Decoded &inst = record.inst;
  bool past_store = false, past_access = false;
  for (const auto &older : track.inflight) {
    if (!older.port) continue;
    const Decoded &prior = older.inst;
    const std::string when = older.results < older.transfers
                                 ? std::string("before its result")
                                 : std::to_string(cycle - older.result_cycle) + " cycles after its result";

    // a store waits for the older instructions whose faults the block sees and a BAR for every older one,
    // while loads and stores are kept in order by the load-store unit
    const bool completing =
        older.results < older.transfers || cycle < older.result_cycle + kResultToCompletionIssue;
    const bool memory = opcode_port(prior.opcode) == kPortLsu;
    if (completing && (inst.opcode == kBar || (inst.opcode == kSt && !memory)))
      fail("warp %u: %s seq %u issued before older %s seq %u completed (%s)", record.warp, opcode_name(inst.opcode),
           record.seq, opcode_name(prior.opcode), older.seq, when.c_str());
    if (older.results < older.transfers && memory && prior.opcode == kSt && inst.opcode == kLd) past_store = true;
    if (older.results < older.transfers && memory && inst.opcode == kSt) past_access = true;

    const bool pending = older.results < older.transfers || cycle < older.result_cycle + kResultToDependent;
    if (!pending || !prior.dst_valid) continue;
    bool hazard = false;
    if (prior.dst_predicate) {
      hazard = inst.guard == prior.dst || (inst.pred_src_valid && inst.pred_src == prior.dst) ||
               (inst.dst_valid && inst.dst_predicate && inst.dst == prior.dst);
    } else {
      for (int slot = 0; slot < 3; ++slot)
        if (inst.src_valid[slot] && inst.src[slot] == prior.dst) hazard = true;
      if (inst.dst_valid && !inst.dst_predicate && inst.dst == prior.dst) hazard = true;
    }
    if (hazard)
      fail("warp %u: seq %u (%s) issued over pending %c%u of seq %u (%s)", record.warp, record.seq,
           opcode_name(inst.opcode), prior.dst_predicate ? 'P' : 'r', prior.dst, older.seq, when.c_str());
  }
  loads_past_stores_ += past_store;
  stores_past_accesses_ += past_access;
}

// no warp of a CTA leaves a barrier before every warp of the CTA has arrived at it or ended. A warp that the
// model runs on has ended once the design shows its exit record, as after a watchdog trap.
void Harness::check_barrier_release(const Inflight &record) {
  ++checked_barriers_;
  const WarpState &self = model_->warps[record.warp];
  uint32_t arrived = 0;
  int missing = -1;
  for (uint32_t other = 0; other < kWarps; ++other) {
    const WarpState &state = model_->warps[other];
    if (!state.resident || state.launch.cta != self.launch.cta || state.launch.barrier != self.launch.barrier) continue;
    if (other == record.warp || state.ended || exit_shown_[other] || state.barriers >= record.barrier_generation)
      ++arrived;
    else
      missing = static_cast<int>(other);
  }
  if (arrived < self.launch.cta_warps)
    fail("warp %u seq %u: BAR at pc %08x released with %u of %u warps of CTA %04x arrived or ended (warp %d not)",
         record.warp, record.seq, record.pc, arrived, self.launch.cta_warps, self.launch.cta & 0xFFFFu, missing);
}

void Harness::compare(const Inflight &record, const Step &step) {
  const uint32_t warp = record.warp;
  if (!step.valid) {
    fail("warp %u seq %u: retired at pc %08x but the model has no instruction for it", warp, record.seq, record.pc);
    return;
  }
  if (record.pc != step.pc || record.mask != step.mask || record.opcode != step.inst.opcode) {
    fail("warp %u seq %u: retired pc %08x mask %08x %s, model pc %08x mask %08x %s", warp, record.seq, record.pc,
         record.mask, opcode_name(record.opcode), step.pc, step.mask, opcode_name(step.inst.opcode));
    return;
  }
  if (step.trap) {
    fail("warp %u seq %u: pc %08x retired, the model traps with %s", warp, record.seq, record.pc, cause_name(step.cause));
    return;
  }
  if (!record.port) return;
  if (record.results != record.transfers) {
    fail("warp %u seq %u: retired with %d of %d results", warp, record.seq, record.results, record.transfers);
    return;
  }
  if (record.poison) fail("warp %u seq %u: retired with a poisoned result", warp, record.seq);
  const Decoded &inst = step.inst;
  if (record.imm_valid != inst.imm_valid || (inst.imm_valid && record.imm != inst.imm))
    fail("warp %u seq %u: dispatch immediate %d/%04x, expected %d/%04x", warp, record.seq, record.imm_valid, record.imm,
         inst.imm_valid, inst.imm);
  if ((writes_predicate(inst.opcode) || inst.opcode == kS2r) && record.func != inst.func)
    fail("warp %u seq %u: dispatch func %u, expected %u", warp, record.seq, record.func, inst.func);
  int reported = 0;
  for (int lane = 0; lane < kLanes && reported < 3; ++lane) {
    if (!(step.mask >> lane & 1u)) continue;
    if (step.reg_write && record.value[lane] != step.value[lane]) {
      fail("warp %u seq %u pc %08x %s lane %d: result %08x, model %08x", warp, record.seq, record.pc,
           opcode_name(inst.opcode), lane, record.value[lane], step.value[lane]);
      ++reported;
    }
  }
  if (step.pred_write && ((record.pred_value ^ step.pred_value) & step.mask))
    fail("warp %u seq %u: predicate result %08x, model %08x", warp, record.seq, record.pred_value & step.mask,
         step.pred_value & step.mask);
}

// the poisoned load of an aimed program is released so that its fault is seen in the cycle in which the
// previous launch of the program issued one of its younger instructions, each in turn
void Harness::aim_load(WarpTrack &track, Inflight &record) {
  if (!workload_.aim) return;
  const uint32_t key = track.launch.start_pc | partition_of(record.warp) << 31;
  track.aim_base = cycle;
  const auto found = calibration_.find(key);
  if (found == calibration_.end() || found->second.empty()) {
    track.aim_calibrating = true;
    track.aim_release = cycle + kAimLate;
    return;
  }
  const auto &points = found->second;
  const AimPoint &point = points[aim_round_[key]++ % points.size()];
  track.aim_release = cycle + point.offset - point.lead - kResultToRelease;
  track.aim_pick = point.lead != 0;
  ++aimed_faults_;
}

void Harness::on_sfu_issue(const Inflight &record, WarpTrack &track) {
  const uint32_t partition = partition_of(record.warp);

  // one SFU instruction holds a credit from its pick to the grant of its last transfer. A withdrawn one
  // returns it only after its fault is seen, so the next pick comes a cycle later at the earliest.
  SfuOwner &owner = sfu_owner_[options.half_rate ? 0 : partition];
  if (owner.active) {
    const WarpTrack &holder = warps_[owner.warp];
    const Inflight *held = nullptr;
    for (const auto &candidate : holder.inflight)
      if (candidate.seq == owner.seq) held = &candidate;
    const bool released = !held || (held->younger && held->dispatched == 0 && holder.seen_low != kNever &&
                                     cycle >= holder.seen_low + kPickToIssue + 1);
    if (!released)
      fail("warp %u seq %u: SFU instruction issued while warp %u seq %u (issued at cycle %llu) holds the %sSFU "
           "credit", record.warp, record.seq, owner.warp, owner.seq, static_cast<unsigned long long>(owner.issue),
           options.half_rate ? "shared " : "partition's ");
  }
  // the shared credit is free in the cycle after the grant, a partition's own credit from the grant on
  const uint64_t repick = options.half_rate ? 1 : 0;
  if (!owner.active && owner.granted != kNever && cycle < owner.granted + repick + kPickToIssue)
    fail("warp %u seq %u: SFU instruction issued %llu cycles after the grant of the last transfer that held its "
         "credit", record.warp, record.seq, static_cast<unsigned long long>(cycle - owner.granted));
  owner = {true, record.warp, record.seq, cycle, kNever};
  ++sfu_open_[partition];
  sfu_issue_[partition] = cycle;
  if (withdrawal_open_) {
    ++sfu_after_withdrawal_;
    withdrawal_open_ = false;
  }
  if (half_corner_pending_) {
    if (partition != half_corner_partition_ && cycle > half_corner_cycle_) ++sfu_corner_half_;
    half_corner_pending_ = false;
  }

  // a held poisoned result is released when the port stays closed through the fault cycle, so that
  // this instruction reaches its collector and is not presented before the fault is seen
  if (!workload_.aim_sfu || !record.younger || track.seen_low != kNever) return;
  const uint64_t occupancy = options.half_rate ? 8 : 4;
  if (!sfu_dispatched_ || sfu_dispatch_cycle_ + occupancy <= cycle + kIssueToPort) return;
  for (auto &pending : unit_queue_[5]) {
    if (!pending.sfu_hold || pending.warp != record.warp) continue;
    pending.sfu_hold = false;
    pending.aimed = true;
    pending.ready_cycle = cycle + 1;
    ++aimed_faults_;
    break;
  }
}

// once the fault's retire record bounds the fault cycle, the younger instructions are checked against it,
// and a squashed instruction that issued in the fault cycle or a selection that a kill aim reached is noted
void Harness::settle_fault(WarpTrack &track, const Inflight &fault) {
  const uint32_t warp = fault.warp;
  if (fault.step.cause == kCausePoison) {
    ++poison_faults_;
    // the retire record is registered, so it follows the release by a cycle at least
    track.seen_high = cycle - 1;
    if (track.seen_low == kNever || track.seen_high < track.seen_low) {
      fail("warp %u seq %u: poisoned instruction retired at cycle %llu, before the release of its last result", warp,
           fault.seq, static_cast<unsigned long long>(cycle));
      return;
    }
    if (track.fault_seen == kNever && track.seen_high == track.seen_low) track.fault_seen = track.seen_low;
    if (track.fault_seen != kNever) ++exact_faults_;
  }
  const uint64_t bound = fault_bound(track);
  if (bound == kNever) return;

  for (auto &younger : track.inflight) {
    if (!younger.issue_checked && younger.issue_cycle > bound)
      fail("warp %u seq %u: %s issued at cycle %llu, after cycle %llu, the latest in which the fault of seq %u can "
           "have been seen", warp, younger.seq, opcode_name(static_cast<uint8_t>(younger.opcode)),
           static_cast<unsigned long long>(younger.issue_cycle), static_cast<unsigned long long>(bound), fault.seq);
    younger.issue_checked = true;
    for (int half = 0; half < 2; ++half) {
      if (younger.present_cycle[half] == kNever || younger.present_checked[half]) continue;
      younger.present_checked[half] = true;
      const bool follows_low = half == 1 && younger.present_cycle[0] <= bound;
      if (younger.present_cycle[half] > bound && !follows_low)
        fail("warp %u seq %u: %s younger than the fault of seq %u presented at cycle %llu, after cycle %llu, the "
             "latest in which the fault can have been seen", warp, younger.seq,
             opcode_name(static_cast<uint8_t>(younger.opcode)), fault.seq,
             static_cast<unsigned long long>(younger.present_cycle[half]), static_cast<unsigned long long>(bound));
    }
  }

  // a selection that the fault reaches before its commit fetches nothing for the group it would select
  if (track.kill >= 0 && track.kill_switches && track.fault_seen != kNever && track.kill_issue != kNever &&
      track.fault_seen >= track.kill_issue && track.fault_seen + 1 <= track.kill_issue + kIssueToCommit) {
    track.hit = track.hit_by_kill = true;
    track.hit_opcode = kYield;
    for (const auto &younger : track.inflight)
      if (younger.issue_cycle == track.kill_issue) track.hit_opcode = younger.opcode;
    track.hit_cycle = track.kill_issue;
    track.hit_line = track.kill_next_pc & ~63u;
    track.hit_redirect = true;
    for (uint32_t other = 0; other < kWarps; ++other)
      if (other != warp && warps_[other].resident && partition_of(other) == partition_of(warp))
        track.hit_redirect = false;
    track.partition_launches = partition_launches_[partition_of(warp)];
  }

  // at full rate a pick is aimed at only where the other scheduler issued an SFU instruction in the same
  // cycle, so that both picked the SFU in the fault cycle
  if (track.aim_calibrating) {
    std::vector<AimPoint> points;
    const auto &others = sfu_issues_[partition_of(warp) ^ 1u];
    for (const auto &point : track.aim_points)
      if (!point.lead || options.half_rate || others.count(track.aim_base + point.offset)) points.push_back(point);
    calibration_[track.launch.start_pc | partition_of(warp) << 31] = points;
    track.aim_calibrating = false;
  }
  if (fault.step.cause != kCausePoison || track.fault_seen == kNever) return;

  // the aimed pick of an SFU instruction fell in the fault cycle, so it was cancelled there
  if (track.aim_pick && track.fault_seen == track.aim_release + kResultToRelease) {
    ++hits_[6];
    if (options.half_rate) {
      half_corner_pending_ = true;
      half_corner_partition_ = partition_of(warp);
      half_corner_cycle_ = track.fault_seen;
    }
  }

  for (const auto &younger : track.inflight) {
    if (younger.issue_cycle != track.fault_seen) continue;
    const uint8_t opcode = static_cast<uint8_t>(younger.opcode);
    hits_[0] += opcode == kBssy;
    hits_[1] += opcode == kBra;
    hits_[2] += opcode == kBrx;
    hits_[3] += opcode == kExit;
    hits_[4] += younger.ghost_switched;
    hits_[5] += opcode_port(opcode) == kPortSfu;

    // the redirect check of a kill aim, where there is one, is kept
    if (!track.hit_by_kill) {
      track.hit = true;
      track.hit_opcode = opcode;
      track.hit_cycle = younger.issue_cycle;
    }
    if (!track.hit_by_kill && is_control(opcode) && opcode != kBssy && opcode != kNop && opcode != kBar &&
        !younger.ghost_ended) {
      bool alone = true;
      for (uint32_t other = 0; other < kWarps; ++other)
        if (other != warp && warps_[other].resident && partition_of(other) == partition_of(warp)) alone = false;
      track.hit_redirect = alone;
      track.hit_line = younger.ghost_next_pc & ~63u;
      track.partition_launches = partition_launches_[partition_of(warp)];
    }
    if (options.half_rate && opcode_port(opcode) == kPortSfu) {
      half_corner_pending_ = true;
      half_corner_partition_ = partition_of(warp);
      half_corner_cycle_ = younger.issue_cycle;
    }
  }
}

// fetches of a trapped warp, checked at its exit record once it has drained
void Harness::check_squashed_exit(uint32_t warp, WarpTrack &track) {
  if (!track.hit || !track.hit_redirect) return;
  const uint32_t partition = partition_of(warp);
  if (partition_launches_[partition] != track.partition_launches) return;
  const auto found = line_request_[partition].find(track.hit_line);
  if (found != line_request_[partition].end() && found->second < track.hit_cycle) return;
  ++(track.hit_by_kill ? kill_redirect_checks_ : redirect_checks_);
  if (found != line_request_[partition].end()) {
    fail("warp %u: line %08x fetched at cycle %llu, after the %s at cycle %llu that %s and would have redirected "
         "there", warp, track.hit_line, static_cast<unsigned long long>(found->second),
         opcode_name(static_cast<uint8_t>(track.hit_opcode)), static_cast<unsigned long long>(track.hit_cycle),
         track.hit_by_kill ? "started a selection the kill reached before its commit" : "was squashed in its fault cycle");
  }
}

void Harness::on_retire(uint32_t warp, uint32_t seq, bool squashed) {
  last_progress_ = cycle;
  ++retired_;
  WarpTrack &track = warps_[warp];
  if (track.inflight.empty()) {
    fail("warp %u: retire record seq %u with nothing issued", warp, seq);
    return;
  }
  Inflight record = track.inflight.front();
  track.inflight.pop_front();
  if (blocking_.counting()) blocking_.retired(warp, entry_seen(record, cycle));
  const uint64_t previous_retire = track.last_retire_cycle;
  track.last_retire_cycle = cycle;
  if (record.seq != seq) fail("warp %u: retire seq %u out of program order (expected %u)", warp, seq, record.seq);

  // every transfer writes back once before its instruction retires, squashed or not, and a presented low
  // half is followed by its high half
  if (record.port && record.results != record.dispatched)
    fail("warp %u seq %u: retired with %d of its %d dispatches written back", warp, seq, record.results,
         record.dispatched);
  if (options.half_rate && record.port && record.half_dispatched[0] != record.half_dispatched[1])
    fail("warp %u seq %u: retired with only its %s half sent", warp, seq, record.half_dispatched[0] ? "low" : "high");

  // the model stepped this store at its issue. Squashed by a trap that the model does not keep, it still
  // takes effect if it was presented and not discarded, and is undone otherwise.
  if (squashed && !record.younger && !record.faulting && record.step.valid && record.step.store_lanes &&
      (!record.half_dispatched[0] || record.discarded))
    track.unperformed_stores.push_back(record.step);
  if (squashed && !record.younger && !record.faulting && record.port && record.dispatched == 0 &&
      opcode_port(static_cast<uint8_t>(record.opcode)) == kPortLsu)
    ++withdrawn_accesses_;
  if (record.port && record.dispatched == 0 && opcode_port(static_cast<uint8_t>(record.opcode)) == kPortSfu) {
    --sfu_open_[partition_of(warp)];
    sfu_done_[partition_of(warp)] = cycle;
  }

  // SWITCHES counts a selection at its commit, before the retire, so a squashed switch may or may not count
  if (!squashed && record.step.valid && !record.younger) {
    switches_retired_ += record.step.switched;
    yields_retired_ += record.step.yielded;
  } else if (squashed && record.younger &&
             (track.fault_seen == kNever || track.fault_seen + 1 > record.issue_cycle + kIssueToCommit)) {
    switches_squashed_ += record.ghost_switched;
    yields_squashed_ += record.ghost_yielded;
  } else if (squashed && !record.faulting && record.step.valid) {
    switches_squashed_ += record.step.switched;
    yields_squashed_ += record.step.yielded;
  }
  if (track.timing_trap || track.unexplained_squash) return;
  if (!squashed) {
    if (track.squashing) {
      fail("warp %u seq %u: retired after a squashed instruction", warp, seq);
      return;
    }
    if (record.younger) {
      fail("warp %u seq %u: pc %08x retired, but it is younger than the trap of seq %u", warp, seq, record.pc,
           track.fault_seq);
      return;
    }
    compare(record, record.step);
    if (record.step.barrier_wait) check_barrier_release(record);
    return;
  }
  track.squashing = true;
  if (record.faulting) {
    track.fault_retired = cycle;
    track.prior_retire = previous_retire;
    settle_fault(track, record);
    if (record.step.pc != record.pc)
      fail("warp %u seq %u: pc %08x squashed as the trap, the model traps at pc %08x", warp, seq, record.pc,
           record.step.pc);
    if (workload_.fuzz[warp]) measure_fuzz_trap(record, previous_retire, record.step.cause);
    return;
  }
  if (record.younger) {
    // an SFU instruction that had time to reach its collector before the fault and was never sent
    if (record.port && record.dispatched == 0 && opcode_port(static_cast<uint8_t>(record.opcode)) == kPortSfu &&
        track.seen_low != kNever && record.issue_cycle + kIssueToPort <= track.seen_low) {
      ++sfu_withdrawn_;
      withdrawal_open_ = true;
    }
    return;
  }
  if (workload_.timing_traps) {
    track.unexplained_squash = true;
    return;
  }
  fail("warp %u seq %u: pc %08x squashed, but the model does not trap at or before it", warp, seq, record.pc);
}

// launch, exit and register block

// A launch accepted in the cycle in which a YIELD_QUANTUM write completes latches the old value, and one accepted
// later the new value. Launches wait while a write is queued. For the write of quantum_write_at one is raised in
// its access cycle, so that the cycle on each side of the rule is run, and the write of yield_quantum reaches
// every launch after it.
void Harness::drive_quantum() {
  if (quantum_mid_run_ && cycle - run_start_ >= static_cast<uint64_t>(workload_.quantum_write_at)) {
    quantum_due_.push_back({workload_.quantum_write_value, true});
    quantum_mid_run_ = false;
  }
  if (quantum_busy_ || quantum_due_.empty()) return;
  quantum_pending_ = quantum_due_.front();
  quantum_due_.pop_front();
  quantum_busy_ = true;
  apb_queue(true, kApbYieldQuantum, quantum_pending_.first, kApbQuantumWrite);
}

bool Harness::quantum_write_cycle() const {
  return quantum_busy_ && apb_phase_ == 2 && !apb_queue_.empty() && apb_queue_.front().tag == kApbQuantumWrite;
}

bool Harness::quantum_allows_launch() const {
  if (options.eager && cycle == release_cycle_) return true;
  return !quantum_busy_ || (quantum_pending_.second && quantum_write_cycle());
}

void Harness::drive_launch() {
  const bool prompt = (options.eager && cycle == release_cycle_) || (quantum_pending_.second && quantum_write_cycle());
  if (!launch_valid_ && (configured_ || options.eager) && next_launch_ < workload_.launches.size() &&
      (prompt || !stall()) && probes_.may_launch(cycle) && quantum_allows_launch()) {
    const Launch &launch = workload_.launches[next_launch_];
    const bool free = (top_->warp_free >> launch.warp & 1u) && !slot_busy_[launch.warp];
    const bool wait = workload_.serial && !launch.join &&
                      (invalidate_pending_ || std::any_of(std::begin(slot_busy_), std::end(slot_busy_),
                                                          [](bool busy) { return busy; }));
    if ((free || launch.force) && !wait && watchdog_written(launch)) {
      launch_valid_ = true;
      set_bits(top_->launch, launch_bits::kWarp, 6, launch.warp);
      set_bits(top_->launch, launch_bits::kCta, 16, launch.cta);
      set_bits(top_->launch, launch_bits::kBarrier, 4, launch.barrier);
      set_bits(top_->launch, launch_bits::kCtaWarps, 6, launch.cta_warps);
      set_bits(top_->launch, launch_bits::kStartPc, 32, launch.start_pc);
      set_bits(top_->launch, launch_bits::kMask, 32, launch.mask);
      set_bits(top_->launch, launch_bits::kRegBase, 10, launch.reg_base);
      set_bits(top_->launch, launch_bits::kRegCount, 9, launch.reg_count);
    }
  }
  top_->launch_valid = launch_valid_;
  exit_ready_ = !stall();
  top_->exit_ready = exit_ready_;
}

bool Harness::watchdog_written(const Launch &launch) {
  if (launch.watchdog < 0 || watchdog_launch_ == next_launch_) return true;
  if (!watchdog_busy_ && std::none_of(std::begin(slot_busy_), std::end(slot_busy_), [](bool busy) { return busy; })) {
    watchdog_busy_ = true;
    watchdog_pending_ = static_cast<uint32_t>(launch.watchdog);
    apb_queue(true, kApbWatchdog, watchdog_pending_, kApbWatchdogWrite);
  }
  return false;
}

void Harness::sample_launch_exit() {
  // a launch presented in the first cycle after reset is taken in the second, when ready has risen
  if (options.eager && cycle == release_cycle_ + 1 && !(launch_valid_ && top_->launch_ready))
    fail("no launch was accepted in the first cycle that ready allows after reset");
  if (launch_valid_ && top_->launch_ready) {
    const Launch &launch = workload_.launches[next_launch_];
    TrapRecord error;
    TrapRecord ghost_error;
    // the write of this cycle completes after the launch in sample(), so quantum_register_ holds the old value
    if (quantum_write_cycle()) ++launches_in_write_cycle_;
    if (quantum_written_ != kNever && cycle == quantum_written_ + 1) ++launches_after_write_cycle_;
    model_->yield_quantum = ghost_->yield_quantum = quantum_register_;
    ++quantum_latched_[quantum_register_];
    launches_after_mid_write_ += quantum_mid_written_;
    ghost_->launch(launch, slot_busy_[launch.warp], &ghost_error);
    ++partition_launches_[partition_of(launch.warp)];
    if (model_->launch(launch, slot_busy_[launch.warp], &error)) {
      slot_busy_[launch.warp] = true;
      ++slot_launches_[launch.warp];
      WarpTrack &track = warps_[launch.warp];
      track = WarpTrack();
      track.resident = true;
      track.launch = launch;
      track.last_issue_cycle = cycle;
      std::vector<int> kills;
      for (size_t index = 0; index < workload_.kills.size(); ++index)
        if (workload_.kills[index].warp == launch.warp) kills.push_back(static_cast<int>(index));
      if (!kills.empty()) track.kill = kills[kill_round_[launch.warp]++ % kills.size()];
      exit_shown_[launch.warp] = false;
      ++expected_exits_;
    }
    ++launched_;
    ++next_launch_;
    launch_valid_ = false;
    last_progress_ = cycle;
    if (options.ctas && !window_open_ &&
        std::all_of(std::begin(slot_launches_), std::end(slot_launches_), [](uint32_t count) { return count >= 2; })) {
      window_open_ = true;
      window_start_ = cycle;
      window_issued_start_ = issued_;
      blocking_.start();
      snapshot_window(kApbWindowStart);
    }
  }
  if (top_->exit_valid) {
    const uint32_t shown = static_cast<uint32_t>(get_bits(top_->exit, exit_bits::kWarp, 6));
    if (shown < kWarps) exit_shown_[shown] = true;
  }
  if (top_->exit_valid && exit_ready_) {
    const uint32_t warp = static_cast<uint32_t>(get_bits(top_->exit, exit_bits::kWarp, 6));
    const uint32_t cta = static_cast<uint32_t>(get_bits(top_->exit, exit_bits::kCta, 16));
    const bool trapped = get_bits(top_->exit, exit_bits::kTrapped, 1) != 0;
    const uint32_t cause = static_cast<uint32_t>(get_bits(top_->exit, exit_bits::kCause, 4));
    last_progress_ = cycle;
    ++exits_;
    if (pulse_expected_) fail("exit record of warp %u accepted in the cycle of the previous one", warp);
    pulse_expected_ = true;
    pulse_warp_ = warp;
    pulse_cycle_ = cycle + 1;
    if (warp >= kWarps || !slot_busy_[warp]) {
      fail("exit record for warp %u, which is not running", warp);
      return;
    }
    slot_busy_[warp] = false;
    ghost_->drop(warp);
    WarpTrack &track = warps_[warp];
    for (auto store = track.unperformed_stores.rbegin(); store != track.unperformed_stores.rend(); ++store)
      model_->undo_store(*store);
    track.unperformed_stores.clear();
    if (!track.inflight.empty()) fail("warp %u: exit record with %zu instructions not retired", warp, track.inflight.size());
    if (track.kill >= 0 && track.kill_result == kNever)
      fail("warp %u: exit record, and its kill aim at %08x never held a poisoned result of the warp", warp,
           workload_.kills[track.kill].pc);
    const WarpState &state = model_->warps[warp];
    const bool timing = trapped && (workload_.timing_traps >> cause & 1u);
    const bool clean = std::count(workload_.expect_clean_exit.begin(), workload_.expect_clean_exit.end(), warp) != 0;
    if (workload_.expect_timing && !timing && !clean)
      fail("warp %u: exit record trapped %d cause %u, the test expects a timing trap", warp, trapped, cause);
    if (timing && cause == kCauseWatchdog) track.pulse_seen = watchdog_pulse(warp);
    if (timing) {
      track.timing_trap = true;
    } else if (track.unexplained_squash) {
      fail("warp %u: instructions were squashed, and the exit record names cause %u (%s)", warp, cause,
           cause_name(static_cast<uint8_t>(cause)));
    } else if (!state.ended) {
      fail("warp %u: exit record (trapped %d cause %u) but the model warp is still running at pc %08x", warp, trapped,
           cause, state.pc);
    } else {
      const ExitRecord *expected = nullptr;
      for (auto record = model_->exits.rbegin(); record != model_->exits.rend() && !expected; ++record)
        if (record->warp == warp) expected = &*record;
      if (!expected || expected->cta != cta || expected->trapped != trapped || expected->cause != cause)
        fail("warp %u: exit record cta %04x trapped %d cause %u, model cta %04x trapped %d cause %u", warp, cta, trapped,
             cause, expected ? expected->cta : 0, expected ? expected->trapped : 0, expected ? expected->cause : 0);
      if (state.trapped) check_squashed_exit(warp, track);
    }
    track.resident = false;
    if (options.run_cycles) relaunch_after_exit(warp);
    if (options.ctas) refill_after_exit(warp);

    // serial launches start from empty L0 caches
    if (workload_.serial && std::none_of(std::begin(slot_busy_), std::end(slot_busy_), [](bool busy) { return busy; })) {
      apb_queue(true, kApbCtrl, ctrl_value_ | 2u, kApbInvalidate);
      invalidate_pending_ = true;
    }
  }
}

void Harness::drive_apb() {
  const bool prompt = apb_immediate_ || workload_.trap_within >= 0;
  if (apb_phase_ == 0 && !apb_queue_.empty() && (prompt || !stall())) apb_phase_ = 1;
  apb_immediate_ = false;
  if (apb_phase_ == 0) {
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    return;
  }
  const ApbRequest &request = apb_queue_.front();
  top_->apb_psel = 1;
  top_->apb_penable = apb_phase_ == 2;
  top_->apb_pwrite = request.write;
  top_->apb_paddr = static_cast<std::remove_reference_t<decltype(top_->apb_paddr)>>(request.addr);
  top_->apb_pwdata = request.data;
  top_->apb_pstrb = 0xF;
  top_->apb_pprot = 0;
}

void Harness::sample_apb() {
  if (apb_phase_ == 1) {
    apb_phase_ = 2;
    return;
  }
  if (apb_phase_ == 2 && top_->apb_pready) {
    const ApbRequest request = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 0;
    on_apb_done({request.write, request.addr, request.tag}, top_->apb_prdata, top_->apb_pslverr);
  }
}

void Harness::on_apb_done(const ApbRequestView &request, uint32_t data, bool error) {
  const int tag = request.tag;
  if (error) fail("APB %s of %03x returned PSLVERR", request.write ? "write" : "read", request.addr);
  switch (tag) {
    case kApbConfig:
      if (request.addr == kApbCtrl) irq_armed_ = true;
      if (apb_queue_.empty() || apb_queue_.front().tag != kApbConfig) configured_ = true;
      break;
    case kApbPop: ++records_popped_; break;
    case kApbIdCheck: {
      const uint32_t expected = 0x3000u | (options.half_rate ? 1u : 0u);
      if (data != expected) fail("ID register reads %08x, expected %08x", data, expected);
      break;
    }
    case kApbStatus:
      if (data & 0x100u) fail("error queue overflowed (status %08x)", data);
      note_arrivals(static_cast<uint32_t>(records_popped_) + (data & 0x3Fu));
      // two polls can be queued back to back; the second must not drain the same record again
      if (std::any_of(apb_queue_.begin(), apb_queue_.end(), [](const ApbRequest &queued) {
            return queued.tag == kApbPop || queued.tag == kApbStatus;
          })) {
        break;
      }
      if (data & 0x3Fu) {
        draining_ = true;
        apb_queue(false, kApbErrqInfo, 0, kApbInfo);
        apb_queue(false, kApbErrqPc, 0, kApbPc);
        apb_queue(false, kApbErrqMask, 0, kApbMask);
        apb_queue(true, kApbErrqPop, 0, kApbPop);
        apb_queue(false, kApbErrqStatus, 0, kApbStatus);
      } else {
        draining_ = false;
      }
      break;
    case kApbInfo: errq_info_ = data; break;
    case kApbPc: errq_pc_ = data; break;
    case kApbMask: {
      TrapRecord record;
      record.warp = errq_info_ & 0x3Fu;
      record.cause = errq_info_ >> 8 & 0xFu;
      record.cta = errq_info_ >> 16;
      record.pc = errq_pc_;
      record.mask = data;
      design_traps_.push_back(record);
      if (record.warp < kWarps) ++records_drained_[record.warp];
      last_progress_ = cycle;
      break;
    }
    case kApbCounter: counters_[request.addr] = data; break;
    case kApbQuantumWrite:
      quantum_register_ = quantum_pending_.first;
      quantum_written_ = cycle;
      quantum_busy_ = false;
      if (quantum_pending_.second) quantum_mid_written_ = true;
      std::printf("yield quantum: %08x written at cycle %llu%s\n", quantum_pending_.first,
                  static_cast<unsigned long long>(cycle - run_start_), quantum_pending_.second ? " (mid-run)" : "");
      break;
    case kApbWatchdogWrite:
      watchdog_register_ = watchdog_pending_;
      watchdog_busy_ = false;
      watchdog_launch_ = next_launch_;
      break;
    case kApbWindowStart: window_counters_[0][request.addr] = data; break;
    case kApbWindowEnd: window_counters_[1][request.addr] = data; break;
    case kApbInvalidate:
      invalidate_pending_ = false;
      for (auto &lines : line_request_) lines.clear();
      break;
    case kApbZeroCheck:
      if (data) fail("register %03x reads %08x after reset, expected 0", request.addr, data);
      break;
    default: break;
  }
}

void Harness::sample_trace() {
  // both partitions issue to the SFU in the cycle that a warp retires squashed
  int sfu_issues = 0;
  bool squash_retire = false;
  for (int partition = 0; partition < kPartitions; ++partition) {
    const int base = trace_issue_bits::kWidth * partition;
    if ((top_->trace_issue_valid >> partition & 1u) &&
        opcode_port(static_cast<uint8_t>(get_bits(top_->trace_issue, base + trace_issue_bits::kOpcode, 8))) == kPortSfu)
      ++sfu_issues;
    if ((top_->trace_retire_valid >> partition & 1u) &&
        get_bits(top_->trace_retire, trace_retire_bits::kWidth * partition + trace_retire_bits::kSquashed, 1))
      squash_retire = true;
  }
  if (sfu_issues == 2) ++sfu_pair_cycles_;
  if (sfu_issues == 2 && (squash_retire || (poison_cycle_ && cycle - poison_cycle_ <= 4))) ++sfu_trap_cycles_;

  // a warp sees its fault in the cycle that the other scheduler picks an SFU instruction, while its own
  // next instruction goes to the SFU with its operands and its partition's credit free, so it can be
  // picked in that cycle too
  if (cycle >= kPickToIssue) {
    for (uint32_t warp = 0; warp < kWarps; ++warp) {
      const WarpTrack &track = warps_[warp];
      const uint64_t fault_cycle = cycle - kPickToIssue;
      if (track.fault_seen != fault_cycle || is_control(static_cast<uint8_t>(track.last_opcode))) continue;
      const uint32_t partition = partition_of(warp);
      const int other = partition == 0 ? 1 : 0;
      const int base = trace_issue_bits::kWidth * other;
      const auto next = workload_.code.find(ghost_->warps[warp].pc);
      if (next == workload_.code.end() || sfu_open_[partition] != 0 || sfu_done_[partition] >= fault_cycle) continue;
      const Decoded inst = decode(next->second);
      bool ready = inst.legal && inst.port == kPortSfu;
      for (const auto &older : track.inflight) {
        if (!older.port || older.results == older.transfers) continue;
        const Decoded &prior = older.inst;
        if (!prior.dst_valid) continue;
        if (prior.dst_predicate ? inst.guard == prior.dst : inst.src_valid[0] && inst.src[0] == prior.dst)
          ready = false;
      }
      if (ready && (top_->trace_issue_valid >> other & 1u) &&
          opcode_port(static_cast<uint8_t>(get_bits(top_->trace_issue, base + trace_issue_bits::kOpcode, 8))) ==
              kPortSfu)
        ++sfu_corner_cycles_;
    }
  }
  for (int partition = 0; partition < kPartitions; ++partition) {
    if (top_->trace_issue_valid >> partition & 1u) {
      using namespace trace_issue_bits;
      const int base = kWidth * partition;
      const uint32_t warp = static_cast<uint32_t>(get_bits(top_->trace_issue, base + kWarp, 6));
      if (warp / kWarpsPerPartition != static_cast<uint32_t>(partition))
        fail("partition %d traces an issue of warp %u", partition, warp);
      if (warp < kWarps)
        on_issue_wide(warp, static_cast<uint32_t>(get_bits(top_->trace_issue, base + kEntry, 3)),
                      static_cast<uint32_t>(get_bits(top_->trace_issue, base + kSeq, 16)),
                      static_cast<uint32_t>(get_bits(top_->trace_issue, base + kPc, 32)),
                      static_cast<uint32_t>(get_bits(top_->trace_issue, base + kMask, 32)),
                      static_cast<uint32_t>(get_bits(top_->trace_issue, base + kOpcode, 8)));
    }
  }
  for (int partition = 0; partition < kPartitions; ++partition) {
    if (top_->trace_retire_valid >> partition & 1u) {
      using namespace trace_retire_bits;
      const int base = kWidth * partition;
      const uint32_t warp = static_cast<uint32_t>(get_bits(top_->trace_retire, base + kWarp, 6));
      if (warp < kWarps)
        on_retire(warp, static_cast<uint32_t>(get_bits(top_->trace_retire, base + kSeq, 16)),
                  get_bits(top_->trace_retire, base + kSquashed, 1) != 0);
      else
        fail("retire record names warp %u", warp);
    }
  }
}

// handshake rules of the dispatch ports, and ready outputs that must stay high

void Harness::check_handshakes() {
  // ready outputs are registered and rise one cycle after the release
  if (cycle > release_cycle_ && !top_->launch_ready) fail("launch_ready is low out of reset");
  if (cycle > release_cycle_ && !top_->apb_pready) fail("apb_pready is low out of reset");
  using namespace dispatch_bits;
  const uint32_t alu_valid = top_->alu_dispatch_valid, fma_valid = top_->fma_dispatch_valid;
  for (int unit = 0; unit < kUnits; ++unit) {
    bool valid = false;
    uint32_t tag = 0;
    if (unit < 2) {
      valid = alu_valid >> unit & 1u;
      tag = static_cast<uint32_t>(get_bits(top_->alu_dispatch, unit * kWidth + kTag, tag_bits::kWidth));
    } else if (unit < 4) {
      valid = fma_valid >> (unit - 2) & 1u;
      tag = static_cast<uint32_t>(get_bits(top_->fma_dispatch, (unit - 2) * kWidth + kTag, tag_bits::kWidth));
    } else {
      const auto &port = unit == 4 ? top_->sfu_dispatch : unit == 5 ? top_->lsu_dispatch : top_->media_dispatch;
      valid = unit == 4 ? top_->sfu_dispatch_valid : unit == 5 ? top_->lsu_dispatch_valid : top_->media_dispatch_valid;
      tag = static_cast<uint32_t>(get_bits(port, kTag, tag_bits::kWidth));
    }
    if (dispatch_held_[unit] && !valid) fail("unit %d: dispatch valid dropped before its transfer", unit);
    if (dispatch_held_[unit] && valid && tag != dispatch_held_tag_[unit])
      fail("unit %d: dispatch tag changed from %03x to %03x before its transfer", unit, dispatch_held_tag_[unit], tag);
    if (valid && !dispatch_held_[unit]) valid_since_[unit] = cycle;
    dispatch_held_[unit] = valid && !dispatch_ready_[unit];
    dispatch_held_tag_[unit] = tag;
  }

  // the SFU takes no dispatch while it is busy with the last one
  const uint64_t occupancy = options.half_rate ? 8 : 4;
  if (top_->sfu_dispatch_valid && sfu_dispatched_ && cycle > sfu_dispatch_cycle_ &&
      cycle - sfu_dispatch_cycle_ < occupancy)
    fail("sfu_dispatch_valid raised %llu cycles after the last SFU dispatch",
         static_cast<unsigned long long>(cycle - sfu_dispatch_cycle_));
}

// A stall record describes the pick of two cycles before, so it must read NoWarp from the third cycle of a
// stretch with no warp of its partition resident. The stretch starts in the cycle after an exit record is
// accepted and ends with the cycle of the next launch, and the first cycle after reset is left out. Only
// the first stretch that breaks the rule is an error, so that the run goes on, and the others are counted.
void Harness::check_no_warp() {
  for (int partition = 0; partition < kPartitions; ++partition) {
    const bool *first = slot_busy_ + partition * kWarpsPerPartition;
    if (cycle <= release_cycle_ || std::any_of(first, first + kWarpsPerPartition, [](bool busy) { return busy; })) {
      empty_since_[partition] = kNever;
      empty_failed_[partition] = false;
      continue;
    }
    if (empty_since_[partition] == kNever) empty_since_[partition] = cycle;
    if (cycle < empty_since_[partition] + kPickToIssue) continue;

    const bool issued = top_->trace_issue_valid >> partition & 1u;
    const bool stalled = top_->trace_stall_valid >> partition & 1u;
    const uint32_t reason = top_->trace_stall >> (3 * partition) & 7u;
    ++empty_records_;
    if (!issued && stalled && reason == 0) continue;
    ++empty_mismatches_;
    if (empty_failed_[partition]) continue;
    if (!empty_stretches_failed_++)
      fail("partition %d: no warp resident since cycle %llu, and the trace shows issue %d, stall %d, reason %u (%s)",
           partition, static_cast<unsigned long long>(empty_since_[partition]), issued, stalled, reason,
           kStallNames[reason]);
    empty_failed_[partition] = true;
  }
}

// containment: relaunch good groups as they finish and fuzzed warps once their records are drained

void Harness::relaunch_after_exit(uint32_t warp) {
  if (cycle - run_start_ >= options.run_cycles) return;
  if (workload_.fuzz[warp]) {
    if (model_->warps[warp].trapped) ++records_expected_[warp];
    fuzz_pending_[warp] = true;
    return;
  }
  const int group = workload_.group[warp];
  if (group < 0 || ++group_exits_[group] < template_[warp].cta_warps) return;
  group_exits_[group] = 0;
  ++group_generation_;
  const uint32_t cta = 0x100u + (group_generation_ % 0x1C0u) * 8u + static_cast<uint32_t>(group);
  for (uint32_t member = 0; member < kWarps; ++member) {
    if (workload_.group[member] != group || workload_.fuzz[member]) continue;
    Launch launch = template_[member];
    launch.cta = cta;
    workload_.launches.push_back(launch);
  }
}

void Harness::drive_relaunch() {
  for (uint32_t warp = 0; warp < kWarps; ++warp) {
    if (!fuzz_pending_[warp] || records_drained_[warp] < records_expected_[warp]) continue;
    fuzz_pending_[warp] = false;
    const uint32_t old_base = template_[warp].start_pc;
    remove_fuzz_program(&workload_, old_base);
    auto &lines = line_return_[warp / kWarpsPerPartition];
    lines.erase(lines.lower_bound(old_base), lines.lower_bound(old_base + kFuzzWords * 8));
    Launch launch = template_[warp];
    launch.start_pc = add_fuzz_program(&workload_, fuzz_programs_);
    launch.cta = 0x1000u + fuzz_programs_ % 0xF000u;
    ++fuzz_programs_;
    template_[warp] = launch;
    workload_.launches.push_back(launch);
  }
}

// sustained mix: each CTA holds three consecutive slots, and when its last warp exits its outputs are
// checked and it is launched again with new inputs until the CTA count is reached

void Harness::refill_after_exit(uint32_t warp) {
  if (window_open_ && !window_closed_ && ctas_queued_ >= options.ctas) {
    window_closed_ = true;
    window_end_ = cycle;
    window_issued_end_ = issued_;
    blocking_.stop();
    snapshot_window(kApbWindowEnd);
  }
  const uint32_t group = warp / kCtaWarps;
  if (++cta_exits_[group] < kCtaWarps) return;
  cta_exits_[group] = 0;
  check_cta(group);
  if (ctas_queued_ >= options.ctas) return;

  std::seed_seq sequence{options.seed, ctas_queued_};
  std::mt19937 random(sequence);
  for (uint32_t member = 0; member < kCtaWarps; ++member) {
    const uint32_t slot = kCtaWarps * group + member;
    std::map<uint32_t, uint32_t> inputs;
    write_kernel_inputs(workload_.kernel[slot], slot, random, &inputs);
    for (auto *memory : {&memory_, &model_->memory, &ghost_->memory, &workload_.memory}) {
      clear_kernel_outputs(slot, memory);
      for (const auto &[addr, value] : inputs) (*memory)[addr] = value;
    }
    Launch launch = template_[slot];
    launch.cta = 0x100u + ctas_queued_;
    workload_.launches.push_back(launch);
  }
  cta_id_[group] = 0x100u + ctas_queued_;
  ++ctas_queued_;
}

// the outputs against the model, then into the dump for SciPy and NumPy
void Harness::check_cta(uint32_t group) {
  cta_records_ << "cta " << cta_id_[group] << '\n';
  for (uint32_t member = 0; member < kCtaWarps; ++member) {
    const uint32_t slot = kCtaWarps * group + member;
    const uint32_t base = window_base(slot) + kKernelOutput;
    std::set<uint32_t> addresses;
    for (const auto *memory : {&memory_, &model_->memory})
      for (auto word = memory->lower_bound(base); word != memory->end() && word->first < base + kKernelOutputBytes;
           ++word)
        addresses.insert(word->first);
    for (const uint32_t addr : addresses) {
      const auto seen = memory_.find(addr);
      const uint32_t value = seen == memory_.end() ? 0u : seen->second;
      if (value != model_->read_word(addr))
        fail("cta %04x warp %u: output %08x holds %08x, the model wrote %08x", cta_id_[group], slot, addr, value,
             model_->read_word(addr));
    }
    write_kernel_records(workload_, memory_, slot, cta_records_);
  }
  ++ctas_checked_;
}

void Harness::snapshot_window(int tag) {
  for (uint32_t addr : {kApbCycles, kApbIssuedP0, kApbIssuedP1, kApbBankReads, kApbRfcHits})
    apb_queue(false, addr, 0, tag);
}

// stall records of the window, and for a scoreboard stall the oldest entry that blocks a resident warp.
// The record does not name the warp whose reason it carries, and the active set is not seen at the
// ports, so every resident warp that has a next instruction is judged.
void Harness::sample_window() {
  constexpr uint32_t kScoreboard = 3;
  for (int partition = 0; partition < kPartitions; ++partition) {
    if (top_->trace_issue_valid >> partition & 1u) {
      ++window_partition_issued_[partition];
      continue;
    }
    if (!(top_->trace_stall_valid >> partition & 1u)) continue;
    const uint32_t reason = top_->trace_stall >> (3 * partition) & 7u;
    ++window_stalls_[partition][reason];
    if (reason != kScoreboard) continue;
    std::vector<Block> blocks;
    for (uint32_t warp = partition * kWarpsPerPartition; warp < (partition + 1u) * kWarpsPerPartition; ++warp) {
      const WarpTrack &track = warps_[warp];
      const WarpState &state = model_->warps[warp];
      if (!track.resident || state.ended || state.at_barrier) continue;
      const auto code = workload_.code.find(state.pc);
      if (code == workload_.code.end()) continue;
      std::vector<EntrySeen> entries;
      for (const auto &older : blocking_.recent(warp, cycle)) entries.push_back(older);
      for (const auto &record : track.inflight) entries.push_back(entry_seen(record, kNoCycle));
      blocks.push_back(find_blocker(decode(code->second), entries, cycle - BlockBreakdown::kRecordLag));
    }
    blocking_.count(partition, blocks);
  }
}

void Harness::report_window() {
  std::printf("sustained: %u CTAs launched, %u checked against the model at their exit\n", ctas_queued_,
              ctas_checked_);
  if (ctas_checked_ != ctas_queued_) fail("%u of %u CTAs were checked", ctas_checked_, ctas_queued_);
  if (!window_closed_) {
    fail("the steady-state window was not reached (%s)",
         window_open_ ? "no slot was left empty" : "not every slot was launched twice");
    return;
  }
  const uint64_t cycles = window_end_ - window_start_;
  const uint64_t issued = window_issued_end_ - window_issued_start_;
  std::printf("window: cycles %llu to %llu, %llu cycles, %llu issued, %.3f warp-instructions per cycle\n",
              static_cast<unsigned long long>(window_start_ - run_start_),
              static_cast<unsigned long long>(window_end_ - run_start_), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(issued), cycles ? static_cast<double>(issued) / cycles : 0.0);
  const auto &start = window_counters_[0];
  const auto &end = window_counters_[1];
  if (start.size() != 5 || end.size() != 5) {
    fail("the counters at the ends of the window could not be read");
  } else {
    auto delta = [&](uint32_t addr) { return end.at(addr) - start.at(addr); };
    const uint32_t counted = delta(kApbIssuedP0) + delta(kApbIssuedP1);
    std::printf("window: counters %u cycles, %u issued, %u bank reads, %.3f per instruction, %u RFC hits\n",
                delta(kApbCycles), counted, delta(kApbBankReads),
                counted ? static_cast<double>(delta(kApbBankReads)) / counted : 0.0, delta(kApbRfcHits));
  }
  for (int partition = 0; partition < kPartitions; ++partition) {
    std::printf("window: partition %d, issued in %llu cycles (%.1f%%)\n", partition,
                static_cast<unsigned long long>(window_partition_issued_[partition]),
                cycles ? 100.0 * window_partition_issued_[partition] / cycles : 0.0);
    for (int reason = 0; reason < kStallReasons; ++reason)
      std::printf("window: partition %d, idle, %s: %llu (%.1f%%)\n", partition, kStallNames[reason],
                  static_cast<unsigned long long>(window_stalls_[partition][reason]),
                  cycles ? 100.0 * window_stalls_[partition][reason] / cycles : 0.0);
  }
  blocking_.report();
}

// decode is not visible at the ports, so the distance runs from the later of the return of the faulting
// word's line and the retire of the warp's previous instruction, which excludes the wait for older
// instructions that a precise trap needs. Causes that depend on a result, a timeout or the watchdog are
// counted but not bounded.
void Harness::measure_fuzz_trap(const Inflight &record, uint64_t previous_retire, uint32_t cause) {
  ++fuzz_traps_;
  ++fuzz_causes_[cause];
  if (cause == kCauseBarrierTimeout || cause == kCausePoison || cause == kCauseWatchdog) return;
  ++fuzz_bounded_;
  const uint64_t start = std::max(record.fetch_cycle, previous_retire);
  const uint64_t distance = cycle - start;
  const uint64_t from_issue = cycle - record.issue_cycle;
  if (distance > worst_fetch_distance_) {
    worst_fetch_distance_ = distance;
    worst_warp_ = record.warp;
    worst_pc_ = record.pc;
  }
  worst_issue_distance_ = std::max(worst_issue_distance_, from_issue);
  if (options.fuzz_bound >= 0 && distance > static_cast<uint64_t>(options.fuzz_bound))
    fail("warp %u pc %08x: %s trap %llu cycles after its word was fetched (bound %d)", record.warp, record.pc,
         cause_name(static_cast<uint8_t>(cause)), static_cast<unsigned long long>(distance), options.fuzz_bound);
}

void Harness::report_containment() {
  std::printf("containment: %u fuzzed programs, %llu traps of fuzzed warps, %llu of them bounded\n", fuzz_programs_,
              static_cast<unsigned long long>(fuzz_traps_), static_cast<unsigned long long>(fuzz_bounded_));
  for (const auto &[cause, count] : fuzz_causes_)
    std::printf("  %-24s %llu\n", cause_name(static_cast<uint8_t>(cause)), static_cast<unsigned long long>(count));
  std::printf("containment: worst decode-to-trap distance %llu cycles (warp %u pc %08x), measured from the fetch "
              "return of the faulting line; %llu cycles from the issue record\n",
              static_cast<unsigned long long>(worst_fetch_distance_), worst_warp_, worst_pc_,
              static_cast<unsigned long long>(worst_issue_distance_));
  if (fuzz_bounded_ == 0) fail("no fuzzed warp trapped on a decode or control fault");
}

// the issue-to-dispatch latency without waiting is taken as the least one seen on the port in the run.
void Harness::report_ports() {
  static const char *const names[3] = {"sfu", "lsu", "media"};
  for (int port = 0; port < 3; ++port) {
    const auto &latency = port_latency_[port];
    if (latency.empty()) {
      std::printf("shared port %s: no dispatches\n", names[port]);
      if (options.port_bound >= 0) fail("shared port %s saw no dispatch", names[port]);
      continue;
    }
    const uint64_t least = *std::min_element(latency.begin(), latency.end());
    const uint64_t worst = *std::max_element(latency.begin(), latency.end()) - least;
    uint64_t over = 0;
    for (uint64_t value : latency)
      if (options.port_bound >= 0 && value - least > static_cast<uint64_t>(options.port_bound)) ++over;
    std::printf("shared port %s: %zu dispatches, least issue-to-dispatch %llu cycles, worst wait %llu cycles\n",
                names[port], latency.size(), static_cast<unsigned long long>(least),
                static_cast<unsigned long long>(worst));
    if (over) fail("shared port %s: %llu dispatches waited over %d cycles while ready", names[port],
                   static_cast<unsigned long long>(over), options.port_bound);
  }
}

// cycle loop

void Harness::drive() {
  if (options.run_cycles) drive_relaunch();
  drive_axi();
  drive_units();
  drive_quantum();
  drive_launch();

  // the record count is read whenever the bus is free, so that each record's arrival is known closely
  if (workload_.trap_within >= 0 && configured_ && !final_requested_ && apb_queue_.empty() && apb_phase_ == 0)
    apb_queue(false, kApbErrqStatus, 0, kApbStatus);
  drive_apb();
}

void Harness::sample() {
  probes_.sample(*top_, cycle);
  check_handshakes();
  if (workload_.check_no_warp) check_no_warp();
  sample_warp_done();
  if (blocking_.counting()) sample_window();
  sample_trace();
  sample_axi();
  const uint32_t alu_valid = top_->alu_dispatch_valid, fma_valid = top_->fma_dispatch_valid;
  const uint32_t *alu = wide_words(top_->alu_dispatch);
  const uint32_t *fma = wide_words(top_->fma_dispatch);
  for (int partition = 0; partition < kPartitions; ++partition) {
    sample_dispatch(partition, partition, alu_valid >> partition & 1u, dispatch_ready_[partition], alu);
    sample_dispatch(2 + partition, partition, fma_valid >> partition & 1u, dispatch_ready_[2 + partition], fma);
  }
  sample_dispatch(4, 0, top_->sfu_dispatch_valid, dispatch_ready_[4], wide_words(top_->sfu_dispatch));
  sample_dispatch(5, 0, top_->lsu_dispatch_valid, dispatch_ready_[5], wide_words(top_->lsu_dispatch));
  sample_dispatch(6, 0, top_->media_dispatch_valid, dispatch_ready_[6], wide_words(top_->media_dispatch));
  const uint32_t alu_ready = top_->alu_result_ready, fma_ready = top_->fma_result_ready;
  sample_result(0, 0, unit_offer_[0] >= 0, alu_ready & 1u);
  sample_result(1, 1, unit_offer_[1] >= 0, alu_ready >> 1 & 1u);
  sample_result(2, 0, unit_offer_[2] >= 0, fma_ready & 1u);
  sample_result(3, 1, unit_offer_[3] >= 0, fma_ready >> 1 & 1u);
  sample_result(4, 0, unit_offer_[4] >= 0, top_->sfu_result_ready);
  sample_result(5, 0, unit_offer_[5] >= 0, top_->lsu_result_ready);
  sample_result(6, 0, unit_offer_[6] >= 0, top_->media_result_ready);
  sample_launch_exit();
  sample_apb();

  // with IRQ_EN_NOT_EMPTY set, irq low means an empty queue, so its rise dates the next record
  if (top_->irq && !irq_was_high_ && irq_low_armed_ && arrival_.size() == records_popped_)
    arrival_.push_back(cycle);
  irq_was_high_ = top_->irq;
  irq_low_armed_ = irq_armed_ && !top_->irq;
  if (top_->irq && !draining_ && configured_) {
    draining_ = true;
    apb_queue(false, kApbErrqStatus, 0, kApbStatus);
  }
}

void Harness::clock_edge() {
  top_->clk = 1;
  top_->eval();
  ++cycle;
  top_->clk = 0;
  top_->eval();

  // issue rate per window, to tell the phases of a run apart
  if (options.rate_window && cycle % options.rate_window == 0) {
    uint32_t resident = 0;
    for (uint32_t warp = 0; warp < kWarps; ++warp) resident += warps_[warp].resident;
    std::printf("window ending at cycle %llu: %.3f warp-instructions per cycle, %u warps resident\n",
                static_cast<unsigned long long>(cycle),
                static_cast<double>(issued_ - window_issued_) / static_cast<double>(options.rate_window), resident);
    window_issued_ = issued_;
  }
}

bool Harness::finished() const {
  return configured_ && next_launch_ >= workload_.launches.size() && exits_ >= expected_exits_ && !launch_valid_;
}

void Harness::final_checks() {
  for (uint32_t warp = 0; warp < kWarps; ++warp)
    if (!warps_[warp].inflight.empty())
      fail("warp %u: %zu issued instructions never retired", warp, warps_[warp].inflight.size());
  for (int unit = 0; unit < kUnits; ++unit)
    if (!unit_queue_[unit].empty()) fail("unit %d: %zu results never accepted", unit, unit_queue_[unit].size());

  // error records: each model record once, timing traps by warp and cause only
  std::vector<bool> used(design_traps_.size(), false);
  std::map<std::pair<uint32_t, uint32_t>, std::deque<size_t>> by_warp_cause;
  for (size_t index = 0; index < design_traps_.size(); ++index)
    by_warp_cause[{design_traps_[index].warp, design_traps_[index].cause}].push_back(index);
  for (const auto &expected : model_->traps) {
    if (warps_[expected.warp].timing_trap) continue;
    bool found = false;
    auto &candidates = by_warp_cause[{expected.warp, expected.cause}];
    while (!candidates.empty()) {
      const size_t index = candidates.front();
      candidates.pop_front();
      const TrapRecord &seen = design_traps_[index];
      if (seen.pc != expected.pc || seen.mask != expected.mask || seen.cta != (expected.cta & 0xFFFFu)) {
        fail("warp %u %s record: pc %08x mask %08x cta %04x, model pc %08x mask %08x cta %04x", seen.warp,
             cause_name(static_cast<uint8_t>(seen.cause)), seen.pc, seen.mask, seen.cta, expected.pc, expected.mask,
             expected.cta);
      }
      used[index] = found = true;
      check_trap_arrival(index, expected);
      break;
    }
    if (!found)
      fail("model record warp %u cause %u (%s) pc %08x mask %08x missing from the error queue", expected.warp,
           expected.cause, cause_name(static_cast<uint8_t>(expected.cause)), expected.pc, expected.mask);
  }
  for (size_t index = 0; index < design_traps_.size(); ++index) {
    const TrapRecord &seen = design_traps_[index];
    if (used[index]) continue;
    if (warps_[seen.warp].timing_trap && (workload_.timing_traps >> seen.cause & 1u)) continue;
    fail("unexpected error record warp %u cause %u (%s) pc %08x mask %08x", seen.warp, seen.cause,
         cause_name(static_cast<uint8_t>(seen.cause)), seen.pc, seen.mask);
  }
  check_watchdog_meets();
  check_timing_expectations();
  if (workload_.check_no_warp)
    std::printf("checks: %llu stall records of partitions with no warp resident, %llu of them not NoWarp, in %llu "
                "stretches\n", static_cast<unsigned long long>(empty_records_),
                static_cast<unsigned long long>(empty_mismatches_),
                static_cast<unsigned long long>(empty_stretches_failed_));
  for (const auto &expect : workload_.expect_mem) {
    const auto found = memory_.find(expect.addr);
    const uint32_t value = found == memory_.end() ? 0u : found->second;
    if (value != expect.value) fail("memory %08x holds %08x, expected %08x", expect.addr, value, expect.value);
  }
  if (check_expectations(workload_, *model_)) fail("the test's own expectations do not hold in the model");
  for (auto &track : warps_) {
    for (auto store = track.unperformed_stores.rbegin(); store != track.unperformed_stores.rend(); ++store)
      model_->undo_store(*store);
    track.unperformed_stores.clear();
  }
  check_memory();
}

// the model has no timing traps, so their expected records are looked up in the error queue
void Harness::check_timing_expectations() {
  for (const auto &expect : workload_.expect_traps) {
    if (!(workload_.timing_traps >> expect.cause & 1u)) continue;
    bool found = false;
    for (const auto &seen : design_traps_) {
      if (seen.warp != expect.warp || seen.cause != expect.cause) continue;
      if (!expect.pc_valid || seen.pc == expect.pc)
        found = true;
      else
        std::printf("warp %u %s record names pc %08x\n", seen.warp, cause_name(static_cast<uint8_t>(seen.cause)),
                    seen.pc);
    }
    if (!found)
      fail("expected %s record of warp %u at pc %08x not in the error queue",
           cause_name(static_cast<uint8_t>(expect.cause)), expect.warp, expect.pc);
  }
}

void Harness::note_arrivals(uint32_t total) {
  while (arrival_.size() < total) arrival_.push_back(cycle);
}

// the arrival is the rise of irq or the first read of a record count that includes the record, so the figure is
// at most a few cycles above the true one
void Harness::check_trap_arrival(size_t index, const TrapRecord &record) {
  if (workload_.trap_within < 0 || record.cause == kCauseLaunchError) return;
  if (index >= arrival_.size()) {
    fail("warp %u %s record: its arrival in the error queue was not seen", record.warp,
         cause_name(static_cast<uint8_t>(record.cause)));
    return;
  }
  const uint64_t arrived = arrival_[index];
  const auto issues = issue_history_.find(static_cast<uint64_t>(record.warp) << 32 | record.pc);
  uint64_t last = kNever;
  if (issues != issue_history_.end()) {
    const auto after = std::upper_bound(issues->second.begin(), issues->second.end(), arrived);
    if (after != issues->second.begin()) last = *(after - 1);
  }
  if (last == kNever) {
    fail("warp %u %s record: no issue record of pc %08x came before it", record.warp,
         cause_name(static_cast<uint8_t>(record.cause)), record.pc);
    return;
  }
  const uint64_t figure = arrived - last;
  ++arrivals_checked_;
  worst_arrival_ = std::max(worst_arrival_, figure);
  std::printf("trap_within: warp %u %s record at pc %08x arrived %llu cycles after the last issue of its pc (bound "
              "%lld)\n", record.warp, cause_name(static_cast<uint8_t>(record.cause)), record.pc,
              static_cast<unsigned long long>(figure), static_cast<long long>(workload_.trap_within));
  if (figure > static_cast<uint64_t>(workload_.trap_within))
    fail("warp %u %s record at pc %08x arrived %llu cycles after the last issue of its pc, over the bound of %lld",
         record.warp, cause_name(static_cast<uint8_t>(record.cause)), record.pc,
         static_cast<unsigned long long>(figure), static_cast<long long>(workload_.trap_within));
}

// a watchdog meet makes both warps request their traps in one cycle: the poisoned load is released in the
// cycle of the other warp's pulse, at the head of its warp. Each warp leaves one record, and the records
// of warps in different partitions, which arrive in one cycle, are queued partition 0 first.
void Harness::check_watchdog_meets() {
  uint64_t met = 0;
  for (const auto &meet : workload_.watchdog_meets) {
    const WarpTrack &faulting = warps_[meet.warp];
    const WarpTrack &waiting = warps_[meet.other];
    int fault_records = 0, pulse_records = 0;
    size_t fault_index = 0, pulse_index = 0;
    for (size_t index = 0; index < design_traps_.size(); ++index) {
      const TrapRecord &record = design_traps_[index];
      if (record.warp == meet.warp && record.cause == kCausePoison && fault_records++ == 0) fault_index = index;
      if (record.warp == meet.other && record.cause == kCauseWatchdog && pulse_records++ == 0) pulse_index = index;
    }
    if (fault_records != 1 || pulse_records != 1)
      fail("warps %u and %u: %d poisoned-result and %d watchdog records in the error queue, expected one each",
           meet.warp, meet.other, fault_records, pulse_records);
    if (waiting.pulse_seen == kNever) {
      fail("warp %u: no watchdog trap in its exit record, so the meet with warp %u was not reached", meet.other,
           meet.warp);
      continue;
    }
    if (faulting.fault_seen != waiting.pulse_seen) {
      fail("warp %u: fault seen in cycle %lld, warp %u pulsed in cycle %llu, so their trap requests were not in "
           "one cycle", meet.warp, faulting.fault_seen == kNever ? -1LL : static_cast<long long>(faulting.fault_seen),
           meet.other, static_cast<unsigned long long>(waiting.pulse_seen));
      continue;
    }
    if (faulting.prior_retire + 2 > faulting.fault_seen) {
      fail("warp %u: the instruction before its fault retired in cycle %llu, so the fault of cycle %llu was not at "
           "the head", meet.warp, static_cast<unsigned long long>(faulting.prior_retire),
           static_cast<unsigned long long>(faulting.fault_seen));
      continue;
    }
    ++met;
    if (partition_of(meet.warp) != partition_of(meet.other) && fault_records == 1 && pulse_records == 1 &&
        (fault_index < pulse_index) != (partition_of(meet.warp) == 0))
      fail("warps %u and %u: records of one cycle queued with the record of partition 1 first", meet.warp,
           meet.other);
  }
  if (!workload_.watchdog_meets.empty())
    std::printf("corner: %llu of %zu poisoned results released in the cycle of another warp's watchdog pulse\n",
                static_cast<unsigned long long>(met), workload_.watchdog_meets.size());
}

void Harness::check_memory() {
  std::set<uint32_t> addresses;
  for (const auto &word : memory_) addresses.insert(word.first);
  for (const auto &word : model_->memory) addresses.insert(word.first);
  uint64_t compared = 0;
  for (const uint32_t addr : addresses) {
    ++compared;
    const auto seen = memory_.find(addr);
    const uint32_t value = seen == memory_.end() ? 0u : seen->second;
    const uint32_t expected = model_->read_word(addr);
    if (value != expected) fail("memory %08x holds %08x, the model wrote %08x", addr, value, expected);
  }
  std::printf("checks: %llu memory words against the model\n", static_cast<unsigned long long>(compared));
}

int Harness::run() {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  options.probe.breakdown = !options.mix_dir.empty() && !options.containment;
  if (workload_.stall_percent >= 0) options.stall_percent = workload_.stall_percent;
  probes_.configure(workload_, options.probe, options.rfc >= 0 ? options.rfc != 0 : workload_.rfc_enable);
  restart();
  reset(8);
  run_start_ = cycle;
  bool reset_done = options.reset_at == 0 && !options.reset_in_discard;

  if (options.port_bound < 0) options.port_bound = workload_.port_bound;
  const bool rfc = options.rfc >= 0 ? options.rfc != 0 : workload_.rfc_enable;
  configure(rfc);

  uint64_t done_cycle = 0;
  if (options.ctas) {
    ctas_queued_ = kWarps / kCtaWarps;
    for (uint32_t group = 0; group < kWarps / kCtaWarps; ++group) cta_id_[group] = 0x100u + group;
  }

  for (;;) {
    drive();
    top_->eval();
    sample();
    clock_edge();
    if (top_->contextp()->gotError()) {
      fail("an assertion of the design failed in this cycle (message above)");
      return failures;
    }
    if (failures > 30) break;

    uint32_t discard_warp = kWarps;
    if (options.reset_in_discard && !reset_done)
      for (uint32_t warp = 0; warp < kWarps && discard_warp == kWarps; ++warp)
        if (lsu_.discard_held(warp)) discard_warp = warp;
    if (!reset_done && (options.reset_in_discard ? discard_warp < kWarps : cycle - run_start_ >= options.reset_at)) {
      // reset in mid-traffic, then the whole workload again from the first cycle after it
      std::printf("reset at cycle %llu with %llu instructions issued\n", static_cast<unsigned long long>(cycle),
                  static_cast<unsigned long long>(issued_));
      if (discard_warp < kWarps) {
        std::printf("reset with the discard of warp %u open and %zu of its accesses held\n", discard_warp,
                    lsu_.outstanding(discard_warp));
        ++discard_resets_;
      }
      reset_done = true;
      restart();
      reset(3);
      configure(rfc);
      run_start_ = cycle;
      issued_ = retired_ = window_issued_ = 0;
      continue;
    }

    if (cycle - last_progress_ > options.watchdog_cycles) {
      fail("no progress for %llu cycles (%u of %u launches, %u of %u exits, %llu fetch bursts)",
           static_cast<unsigned long long>(options.watchdog_cycles), launched_,
           static_cast<unsigned>(workload_.launches.size()), exits_, expected_exits_,
           static_cast<unsigned long long>(fetches_));
      std::printf("  warp_free %012llx barrier_free %04x\n", static_cast<unsigned long long>(top_->warp_free),
                  static_cast<unsigned>(top_->barrier_free));
      for (uint32_t warp = 0; warp < kWarps; ++warp) {
        const WarpTrack &track = warps_[warp];
        if (track.resident)
          std::printf("  warp %u: %zu in flight, model pc %08x, next seq %u\n", warp, track.inflight.size(),
                      model_->warps[warp].pc, track.next_seq);
      }
      break;
    }
    if (cycle - run_start_ > options.max_cycles) {
      fail("cycle limit reached");
      break;
    }
    if (finished() && !final_requested_) {
      final_requested_ = true;
      done_cycle = cycle;
      probes_.freeze();
      draining_ = true;
      apb_queue(false, kApbErrqStatus, 0, kApbStatus);
      for (uint32_t addr : {kApbCycles, kApbIssuedP0, kApbIssuedP1, kApbBankReads, kApbRfcHits, kApbSwitches, kApbYields,
                            kApbTraps, kApbRfcEvictions, kApbBankConflicts, kApbPortWait})
        apb_queue(false, addr, 0, kApbCounter);
    }
    if (final_requested_ && apb_queue_.empty() && apb_phase_ == 0 && !draining_) break;
  }

  if (!done_cycle) done_cycle = cycle;
  final_checks();
  const double cycles = static_cast<double>(done_cycle - run_start_);
  if (!options.dump.empty() && options.ctas) {
    std::ofstream out(options.dump);
    out << cta_records_.str();
  } else if (!options.dump.empty()) {
    write_kernel_dump(workload_, memory_, options.dump);
  }
  const double issued = static_cast<double>(counters_[kApbIssuedP0]) + counters_[kApbIssuedP1];
  if (counters_.size() >= 8 && counters_[kApbCycles]) {
    std::printf("counters: %u cycles, %.0f issued, %.3f warp-instructions per cycle, %u bank reads, %.3f per instruction,"
                " %u RFC hits, %u switches, %u yields, %u traps\n",
                counters_[kApbCycles], issued, issued / counters_[kApbCycles], counters_[kApbBankReads],
                issued > 0 ? counters_[kApbBankReads] / issued : 0.0, counters_[kApbRfcHits], counters_[kApbSwitches],
                counters_[kApbYields], counters_[kApbTraps]);
    if (counters_[kApbIssuedP0] != static_cast<uint32_t>(issued_partition_[0]) ||
        counters_[kApbIssuedP1] != static_cast<uint32_t>(issued_partition_[1]))
      fail("ISSUED_P0 and ISSUED_P1 read %u and %u, the trace has %llu and %llu issue records",
           counters_[kApbIssuedP0], counters_[kApbIssuedP1], static_cast<unsigned long long>(issued_partition_[0]),
           static_cast<unsigned long long>(issued_partition_[1]));
    uint32_t warp_traps = 0;
    for (const auto &record : design_traps_)
      if (record.cause != kCauseLaunchError) ++warp_traps;
    if (counters_[kApbTraps] != warp_traps)
      fail("TRAPS reads %u, the error queue gave %u warp trap records", counters_[kApbTraps], warp_traps);
    // the counters wrap at 32 bits, which no run reaches
    const auto within = [](uint32_t value, uint64_t low, uint64_t high) { return value >= low && value <= high; };
    std::printf("counters: the model gives %llu switches and %llu yields that retired, and %llu and %llu more that "
                "were squashed and may have committed\n",
                static_cast<unsigned long long>(switches_retired_), static_cast<unsigned long long>(yields_retired_),
                static_cast<unsigned long long>(switches_squashed_), static_cast<unsigned long long>(yields_squashed_));
    if (!within(counters_[kApbSwitches], switches_retired_, switches_retired_ + switches_squashed_) ||
        !within(counters_[kApbYields], yields_retired_, yields_retired_ + yields_squashed_))
      fail("SWITCHES and YIELDS read %u and %u, the model gives %llu to %llu and %llu to %llu", counters_[kApbSwitches],
           counters_[kApbYields], static_cast<unsigned long long>(switches_retired_),
           static_cast<unsigned long long>(switches_retired_ + switches_squashed_),
           static_cast<unsigned long long>(yields_retired_),
           static_cast<unsigned long long>(yields_retired_ + yields_squashed_));
  } else {
    fail("the counters could not be read");
  }
  std::printf("counters: %u RFC evictions, %u bank conflict cycles, %u shared-port wait cycles\n",
              counters_[kApbRfcEvictions], counters_[kApbBankConflicts], counters_[kApbPortWait]);
  if (workload_.expect_evictions && counters_[kApbRfcEvictions] == 0) fail("the test saw no RFC eviction");
  std::printf("corner: %llu cycles in which both partitions issued to the SFU, %llu of them within 4 cycles of a "
              "poisoned result or with a squashed retire\n",
              static_cast<unsigned long long>(sfu_pair_cycles_), static_cast<unsigned long long>(sfu_trap_cycles_));
  std::printf("corner: %llu faults seen while the warp's next instruction was a ready SFU one with its credit free "
              "and the other scheduler picked the SFU\n", static_cast<unsigned long long>(sfu_corner_cycles_));
  std::printf("checks: %llu dispatches against program-order operands, %llu BAR releases, %llu issues after a BRX, "
              "%llu after a BSYNC, EXIT or YIELD, %llu after a group selection\n",
              static_cast<unsigned long long>(checked_operands_), static_cast<unsigned long long>(checked_barriers_),
              static_cast<unsigned long long>(checked_brx_), static_cast<unsigned long long>(checked_reconverge_),
              static_cast<unsigned long long>(checked_selections_));
  std::printf("checks: %llu lsu_warp_done pulses, %llu load-store accesses discarded after a poisoned one, %llu "
              "half-rate stores with a bad lane in one half, %llu accesses poisoned by the test's aims\n",
              static_cast<unsigned long long>(pulses_),
              static_cast<unsigned long long>(lsu_.discards), static_cast<unsigned long long>(lsu_.split_faults),
              static_cast<unsigned long long>(aimed_poisons_));
  std::printf("corner: %llu loads issued before the result of an older store, %llu stores before the result of an "
              "older load or store\n",
              static_cast<unsigned long long>(loads_past_stores_), static_cast<unsigned long long>(stores_past_accesses_));
  if (!workload_.poison_aims.empty() && aimed_poisons_ == 0) fail("no access named by a poison aim was presented");
  std::printf("corner: %llu of %llu poisoned results held for a meet returned as a younger access of the warp was "
              "presented, %llu of those accesses loads; %llu resets with a discard open\n",
              static_cast<unsigned long long>(meets_), static_cast<unsigned long long>(meet_aims_),
              static_cast<unsigned long long>(load_meets_), static_cast<unsigned long long>(discard_resets_));
  if (meets_ < meet_aims_) fail("a poisoned result held for a meet was returned with no younger access presented");
  if (options.reset_in_discard && discard_resets_ == 0)
    fail("no warp held a discarded access after its poisoned answer, so the reset was not placed");
  std::printf("corner: %llu loads and stores withdrawn under a timing trap, %llu presented before the watchdog pulse "
              "and sent after it, %llu high halves sent after it\n", static_cast<unsigned long long>(withdrawn_accesses_),
              static_cast<unsigned long long>(held_across_pulse_), static_cast<unsigned long long>(high_after_pulse_));
  if (workload_.expect_withdraw &&
      (!withdrawn_accesses_ || !held_across_pulse_ || (options.half_rate && !high_after_pulse_)))
    fail("the test did not withdraw an access under the watchdog, hold one across the pulse and, at half rate, "
         "send a high half after it");
  std::printf("corner: %llu squashed SFU instructions withdrawn after reaching a collector\n",
              static_cast<unsigned long long>(sfu_withdrawn_));
  std::printf("corner: %llu SFU instructions issued after such a withdrawal, %llu half-rate faults seen as the "
              "warp's SFU instruction issued, with the other partition's SFU instruction next\n",
              static_cast<unsigned long long>(sfu_after_withdrawal_),
              static_cast<unsigned long long>(sfu_corner_half_));
  if (workload_.expect_sfu_drop && options.half_rate && sfu_withdrawn_ == 0)
    fail("no squashed SFU instruction was withdrawn after reaching its collector");
  if (workload_.expect_sfu_drop && options.half_rate && sfu_after_withdrawal_ == 0)
    fail("no SFU instruction issued after a withdrawal, so the return of its credit was not seen");
  if (workload_.expect_sfu_corner_half && options.half_rate && sfu_corner_half_ == 0)
    fail("the test did not reach its half-rate SFU corner case");
  std::printf("faults: %llu poisoned, %llu with the fault cycle fixed at the ports, %llu of them aimed; squashed in "
              "the fault cycle: %llu BSSY, %llu BRA, %llu BRX, %llu EXIT, %llu switching, %llu SFU; %llu "
              "redirects of those checked at the fetch port; %llu SFU picks cancelled in the fault cycle\n",
              static_cast<unsigned long long>(poison_faults_), static_cast<unsigned long long>(exact_faults_),
              static_cast<unsigned long long>(aimed_faults_), static_cast<unsigned long long>(hits_[0]),
              static_cast<unsigned long long>(hits_[1]), static_cast<unsigned long long>(hits_[2]),
              static_cast<unsigned long long>(hits_[3]), static_cast<unsigned long long>(hits_[4]),
              static_cast<unsigned long long>(hits_[5]), static_cast<unsigned long long>(redirect_checks_),
              static_cast<unsigned long long>(hits_[6]));
  static const char *const kAimNames[7] = {"BSSY", "BRA", "BRX", "EXIT", "switching instruction", "SFU instruction",
                                           "pick of an SFU instruction"};
  for (int kind = 0; kind < 7; ++kind)
    if ((workload_.aim >> kind & 1u) && hits_[kind] == 0)
      fail("no %s issued in the cycle its warp's fault was seen, so the case was not reached", kAimNames[kind]);
  if ((workload_.aim & (kAimBra | kAimBrx | kAimExit | kAimSwitch)) && redirect_checks_ == 0)
    fail("no redirect of a control instruction squashed in its fault cycle could be checked at the fetch port");

  std::printf("kills: %llu of %zu aims released, %llu on their cycle, %llu selections reached before their commit "
              "checked at the fetch port\n", static_cast<unsigned long long>(kills_released_), workload_.kills.size(),
              static_cast<unsigned long long>(kills_on_time_), static_cast<unsigned long long>(kill_redirect_checks_));
  if (!workload_.kills.empty() && kills_released_ == 0) fail("no kill aim was released");
  for (size_t index = 0; index < workload_.kills.size(); ++index) {
    const uint32_t warp = workload_.kills[index].warp;
    if (kill_round_[warp] == 0) fail("kill aim %zu names warp %u, which was never launched", index, warp);
  }
  if (workload_.trap_within >= 0) {
    std::printf("trap_within: %llu records checked, the latest %llu cycles after the last issue of its pc\n",
                static_cast<unsigned long long>(arrivals_checked_), static_cast<unsigned long long>(worst_arrival_));
    if (arrivals_checked_ == 0) fail("trap_within is set and no expected trap record was checked");
  }
  std::string latched;
  for (const auto &[value, count] : quantum_latched_)
    latched += (latched.empty() ? "" : ", ") + std::to_string(count) + " at " + std::to_string(value);
  std::printf("yield quantum: launches latched %s, %llu accepted in the cycle of a write and %llu in the cycle after\n",
              latched.empty() ? "nothing" : latched.c_str(), static_cast<unsigned long long>(launches_in_write_cycle_),
              static_cast<unsigned long long>(launches_after_write_cycle_));
  if (workload_.quantum_write_at >= 0 && !quantum_mid_written_)
    fail("the YIELD_QUANTUM write of quantum_write_at was not made before the run ended");
  if (workload_.quantum_write_at >= 0 && launches_after_mid_write_ == 0)
    fail("no launch came after the YIELD_QUANTUM write of quantum_write_at");
  // at half rate the partitions share one SFU credit, so the two schedulers never both pick the SFU
  if (workload_.expect_sfu_corner && !options.half_rate && sfu_corner_cycles_ == 0)
    fail("the test did not reach its SFU corner case");
  report_ports();
  if (options.containment) report_containment();
  if (options.ctas) report_window();
  failures += probes_.report();
  std::printf("harness: %llu cycles, %llu issued, %llu retired, %.3f warp-instructions per cycle\n",
              static_cast<unsigned long long>(done_cycle - run_start_), static_cast<unsigned long long>(issued_),
              static_cast<unsigned long long>(retired_), cycles > 0 ? static_cast<double>(issued_) / cycles : 0.0);
  return failures;
}

}  // namespace
}  // namespace orw

int main(int argc, char **argv) {
  using orw::options;
  Verilated::commandArgs(argc, argv);
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    auto value = [&]() -> std::string { return index + 1 < argc ? argv[++index] : std::string(); };
    if (arg == "--image") options.image = value();
    else if (arg == "--mix") options.mix_dir = value();
    else if (arg == "--dump") options.dump = value();
    else if (arg == "--seed") options.seed = static_cast<uint32_t>(std::stoul(value(), nullptr, 0));
    else if (arg == "--stall") options.stall_percent = std::stoi(value());
    else if (arg == "--rate-window") options.rate_window = std::stoull(value());
    else if (arg == "--max-cycles") options.max_cycles = std::stoull(value());
    else if (arg == "--watchdog") options.watchdog_cycles = std::stoull(value());
    else if (arg == "--rfc") options.rfc = std::stoi(value());
    else if (arg == "--reset-at") options.reset_at = std::stoull(value());
    else if (arg == "--reset-in-discard") options.reset_in_discard = true;
    else if (arg == "--half") options.half_rate = true;
    else if (arg == "--coverage") options.coverage_file = value();
    else if (arg == "--containment") { options.containment = true; options.mix_dir = value(); }
    else if (arg == "--run-cycles") options.run_cycles = std::stoull(value());
    else if (arg == "--fuzz-bound") options.fuzz_bound = std::stoi(value());
    else if (arg == "--port-bound") options.port_bound = std::stoi(value());
    else if (arg == "--eager") options.eager = true;
    else if (arg == "--ctas") options.ctas = static_cast<uint32_t>(std::stoul(value()));
    else if (arg == "--latency") options.probe.latency = true;
    else if (arg == "--picks") options.probe.picks = true;
    else if (arg == "--picks-order") options.probe.picks = options.probe.picks_order = true;
    else if (arg == "--halves") options.probe.halves = true;
    else if (arg == "--quantum") options.probe.quantum = std::stoll(value(), nullptr, 0);
    else if (arg == "--launch-gap") options.probe.launch_gap = std::stoull(value());
    else if (arg == "--hold-sfu") options.probe.hold_sfu = std::stoull(value());
    else if (arg == "--config") {
      std::string error;
      if (!orw::parse_config(value(), &options.config, &error)) {
        std::fprintf(stderr, "%s\n", error.c_str());
        return 2;
      }
    }
    else if (arg == "--regs") options.image = "regs";
    else if (arg == "--first-launch") options.image = "first-launch";
    else if (arg == "--queue-pop") options.image = "queue-pop";
    else if (arg.rfind("+", 0) == 0) continue;
    else {
      std::fprintf(stderr, "unknown option %s\n", arg.c_str());
      return 2;
    }
  }
  if (options.image == "regs" || options.image == "first-launch" || options.image == "queue-pop") {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto top = std::make_unique<Vorw_top>(context.get());
    int result = options.image == "queue-pop"
                     ? orw::run_queue_pop_test(top.get(), options.half_rate)
                     : orw::run_register_test(top.get(), options.half_rate, options.image == "first-launch");
    if (context->gotError()) {
      std::printf("ERROR: an assertion of the design failed (message above)\n");
      result += 1;
    }
    top->final();
#if VM_COVERAGE
    context->coveragep()->write(options.coverage_file.c_str());
#endif
    std::printf(result ? "FAIL: %d error(s)\n" : "PASS\n", result);
    return result ? 1 : 0;
  }
  if (options.ctas && (options.mix_dir.empty() || options.containment || options.reset_at || options.reset_in_discard)) {
    std::fprintf(stderr, "--ctas runs the kernel mix without a reset in mid-run\n");
    return 2;
  }
  if (!options.config.empty() && !options.mix_dir.empty()) {
    std::fprintf(stderr, "--config overrides the .config keys of an --image run\n");
    return 2;
  }
  orw::Workload workload;
  std::string error;
  const bool loaded = !options.mix_dir.empty()
                          ? options.containment ? orw::build_containment(options.mix_dir, options.seed, &workload, &error)
                                                : orw::build_mix(options.mix_dir, options.seed, &workload, &error)
                          : orw::load_image(options.image, &workload, &error, options.config);
  if (!loaded) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 1;
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // an assertion stops the run through the harness, so the failing cycle is reported
  context->fatalOnError(false);
  auto top = std::make_unique<Vorw_top>(context.get());
  orw::Harness harness(top.get(), workload);
  int result = harness.run();
  if (context->gotError() && !result) result = 1;
  top->final();
#if VM_COVERAGE
  context->coveragep()->write(options.coverage_file.c_str());
#endif
  if (result) {
    std::printf("FAIL: %d error(s)\n", result);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
