#pragma once

#include <cstdint>
#include <map>
#include <ostream>
#include <random>
#include <string>
#include <vector>

#include "orw_isa.h"

namespace orw {

constexpr uint32_t kWindowBase = 0x10000000u;
constexpr uint32_t kWindowBytes = 0x10000u;

// data layout inside a warp's window, shared with the kernels' sources
constexpr uint32_t kAtanTable = 0x0000u;
constexpr uint32_t kGainTable = 0x0080u;
constexpr uint32_t kKernelInput = 0x1000u;
constexpr uint32_t kKernelOutput = 0x4000u;
constexpr uint32_t kKernelOutputBytes = 0x2000u;
constexpr int kTableEntries = 32;

// fuzzed programs of the containment run, one 128-byte block each
constexpr uint32_t kFuzzRegion = 0x40000000u;
constexpr uint32_t kFuzzWords = 16;

struct Launch {
  uint32_t warp = 0;
  uint32_t cta = 0;
  uint32_t barrier = 0;
  uint32_t cta_warps = 1;
  uint32_t start_pc = 0;
  uint32_t mask = kFullMask;
  uint32_t reg_base = 0;
  uint32_t reg_count = 32;
  bool force = false;
  // launched beside the previous launch instead of after its exit, where launches are serial
  bool join = false;
  // WATCHDOG is written with this value before the launch, once no warp is resident, or -1
  int64_t watchdog = -1;
};

struct Window {
  uint32_t base = 0;
  uint32_t limit = 0;
};

struct AddressRange {
  uint32_t base = 0;
  uint32_t limit = 0;
};

// an expected trap of a timing cause (a bit of timing_traps) is checked against the error records of the
// design, because the model has no cycles
struct ExpectTrap {
  uint32_t warp = 0;
  uint32_t cause = 0;
  bool pc_valid = false;
  uint32_t pc = 0;
};

struct ExpectMem {
  uint32_t addr = 0;
  uint32_t value = 0;
  // the quantum at which the expectation holds, or -1 for every quantum
  int64_t yield_quantum = -1;
};

// a load or store answered with poison whatever its addresses, as for an error of the memory system. The
// access is counted among the loads and stores of the warp's launch from 0, in program order.
struct PoisonAim {
  uint32_t warp = 0;
  uint32_t access = 0;
  // at half rate the half that is poisoned
  uint32_t half = 0;
  // cycles from its presentation to its result, or 0 for the harness's range
  uint32_t latency = 0;
  // the result is held until the next load or store of the warp is presented and returned in that cycle
  bool meet = false;
};

// the poisoned load at which the model traps a warp, answered so that its fault is seen in the cycle of
// the watchdog pulse of another warp, whose load or store numbered as in a poison aim is held past that
// pulse
struct WatchdogMeet {
  uint32_t warp = 0;
  uint32_t other = 0;
  uint32_t access = 0;
};

enum AimKind : uint32_t {
  kAimBssy = 1,
  kAimBra = 2,
  kAimBrx = 4,
  kAimExit = 8,
  // any instruction that switches groups: YIELD, a BSYNC or EXIT that leaves no lane running, a quantum switch
  kAimSwitch = 16,
  kAimSfu = 32,
  kAimSfuPick = 64,
};

// kill_warp, kill_label and kill_delay of one config line. The warp must have a poisoned load or store (a poison
// line or a bad address). Its result is held until the warp issues the instruction at the label behind it, and is
// accepted delay cycles (1 to 10) after that issue record, so that the trap lands in or around the group selection
// that the instruction starts. The fault is seen two cycles after the result. Several lines for one warp are used
// in turn by its launches.
struct KillAim {
  uint32_t warp = 0;
  uint32_t pc = 0;
  uint32_t delay = 0;
};

enum class Kernel { kNone, kDct, kCordic, kAngle };

struct Workload {
  std::string name;
  std::map<uint32_t, uint64_t> code;
  std::map<uint32_t, uint32_t> memory;
  std::vector<Launch> launches;
  std::vector<Window> windows[kWarps];
  std::vector<AddressRange> fetch_errors;
  std::map<std::string, uint32_t> symbols;
  uint32_t code_base = 0;
  uint32_t code_limit = 0xFFFFFFF8u;
  bool rfc_enable = true;
  uint32_t watchdog = 0xFFFFFF;
  uint32_t barrier_timeout = 0xFFFFFF;
  // a nonzero value lets the harness accept that trap cause in place of the model's result
  uint32_t timing_traps = 0;
  // a shared-port wait bound that the test enforces, or -1
  int port_bound = -1;
  // the run must see dirty register-file cache evictions
  bool expect_evictions = false;
  // load-store latency range of the harness, narrowed by tests that time a result against an issue
  uint32_t lsu_min = 24;
  uint32_t lsu_max = 200;
  // the run must see a fault while the other scheduler picks the SFU
  bool expect_sfu_corner = false;
  // at half rate, the run must see a fault in the cycle its warp's SFU instruction issues, with the other
  // partition's SFU instruction issued next
  bool expect_sfu_corner_half = false;
  // every warp that is not expected to exit cleanly must end in one of the timing traps
  bool expect_timing = false;
  // every stall record of a partition whose pick and select fell in cycles with no warp of the partition
  // resident must read NoWarp
  bool check_no_warp = false;
  // at half rate the run must withdraw a squashed SFU instruction after it reached its collector
  bool expect_sfu_drop = false;
  // random stall percentage of the harness's handshakes, or -1 for the command line's
  int stall_percent = -1;
  // instruction-fetch burst latency range of the harness
  uint32_t fetch_min = 4;
  uint32_t fetch_max = 40;
  // each launch waits for every earlier warp to exit, and the L0 caches are invalidated after each exit,
  // so that every launch of a program runs with the same timing
  bool serial = false;
  // kinds of squashed instruction that must issue in the exact cycle their warp's fault is seen (bits of
  // AimKind); a nonzero value times each poisoned load result against the previous launch of its program
  uint32_t aim = 0;
  // a poisoned load result is held until its warp issues an SFU instruction that cannot reach the port
  // before the fault is seen
  bool aim_sfu = false;
  std::vector<PoisonAim> poison_aims;
  std::vector<WatchdogMeet> watchdog_meets;
  // YIELD_QUANTUM written after reset ahead of the launches (all but the first under --eager), or -1 to keep the
  // reset value
  int64_t yield_quantum = -1;
  // a write of YIELD_QUANTUM queued in this cycle after reset, or -1. Launches wait for the write, and the next
  // one is raised in its access cycle. The model alone has no cycles and takes the write to come after the launches
  // that find their slots free at the start and before every launch that waits for a slot.
  int64_t quantum_write_at = -1;
  uint32_t quantum_write_value = 0;
  std::vector<KillAim> kills;
  // the error record of every expected trap arrives at most this many cycles after the last issue record of
  // its PC in its warp, or -1
  int64_t trap_within = -1;
  // cycles from the presentation of a discarded access to its result, or 0 for the harness's range
  uint32_t discard_latency = 0;
  // the LSU dispatch ready is held low for this many cycles from the first presentation of one load or
  // store, counted as in a poison aim
  uint32_t lsu_hold = 0;
  uint32_t lsu_hold_warp = 0;
  uint32_t lsu_hold_access = 0;
  // the run must see a load or store withdrawn under the watchdog, a presentation held across the pulse,
  // and at half rate a high half sent after it
  bool expect_withdraw = false;
  std::vector<ExpectTrap> expect_traps;
  std::vector<ExpectMem> expect_mem;
  std::vector<uint32_t> expect_clean_exit;
  Kernel kernel[kWarps] = {};
  bool fuzz[kWarps] = {};
  uint32_t fuzz_seed = 0;
  // good warps are relaunched by group, every member of a group in one CTA
  int group[kWarps] = {};
};

uint32_t window_base(uint32_t warp);
const PoisonAim *find_poison_aim(const Workload &workload, uint32_t warp, uint32_t access);
// config holds overrides of the program's .config keys
bool load_image(const std::string &path, Workload *workload, std::string *error,
                const std::map<std::string, uint32_t> &config = {});
// overrides as written on the command line, key=value items separated by commas, in decimal or 0x hex
bool parse_config(const std::string &text, std::map<std::string, uint32_t> *fields, std::string *error);
bool build_mix(const std::string &image_dir, uint32_t seed, Workload *workload, std::string *error);
bool build_containment(const std::string &image_dir, uint32_t seed, Workload *workload, std::string *error);
uint32_t add_fuzz_program(Workload *workload, uint32_t index);
void remove_fuzz_program(Workload *workload, uint32_t base);
// fresh inputs of one kernel warp, and its outputs erased before a relaunch
void write_kernel_inputs(Kernel kernel, uint32_t warp, std::mt19937 &random, std::map<uint32_t, uint32_t> *memory);
void clear_kernel_outputs(uint32_t warp, std::map<uint32_t, uint32_t> *memory);
void write_kernel_records(const Workload &workload, const std::map<uint32_t, uint32_t> &memory, uint32_t warp,
                          std::ostream &out);
void write_kernel_dump(const Workload &workload, const std::map<uint32_t, uint32_t> &memory, const std::string &path);

}  // namespace orw
