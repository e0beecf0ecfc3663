#include "orw_workload.h"

#include <cmath>
#include <cstdio>
#include <fstream>
#include <random>
#include <set>
#include <sstream>
#include <stdexcept>

namespace orw {

uint32_t window_base(uint32_t warp) { return kWindowBase + warp * kWindowBytes; }

const PoisonAim *find_poison_aim(const Workload &workload, uint32_t warp, uint32_t access) {
  for (const auto &aim : workload.poison_aims)
    if (aim.warp == warp && aim.access == access) return &aim;
  return nullptr;
}

namespace {

bool parse_fields(std::istringstream &line, std::map<std::string, uint32_t> *fields, std::string *error) {
  std::string item;
  while (line >> item) {
    const auto equals = item.find('=');
    if (equals == std::string::npos) {
      *error = "expected key=value, got '" + item + "'";
      return false;
    }
    (*fields)[item.substr(0, equals)] = static_cast<uint32_t>(std::stoul(item.substr(equals + 1), nullptr, 16));
  }
  return true;
}

// a key that no record of its kind reads is an error, so that a misspelt option cannot pass unnoticed
bool check_keys(const std::string &kind, const std::map<std::string, uint32_t> &fields, std::string *error) {
  static const std::map<std::string, std::set<std::string>> kKeys = {
      {"launch", {"warp", "count", "cta", "barrier", "cta_warps", "entry", "mask", "regs", "reg_base", "force", "join",
                  "watchdog"}},
      {"config",
       {"code_base", "code_limit", "rfc", "watchdog", "bar_timeout", "timing_traps", "port_bound",
        "expect_evictions", "lsu_min", "lsu_max", "expect_sfu_corner", "expect_sfu_corner_half", "expect_timing",
        "expect_sfu_drop", "stall", "fetch_min", "fetch_max", "serial", "aim", "aim_sfu", "discard_latency",
        "lsu_hold", "lsu_hold_warp", "lsu_hold_access", "expect_withdraw", "tables", "check_memory",
        "yield_quantum", "quantum_write_at", "quantum_write_value", "kill_warp", "kill_label", "kill_delay",
        "trap_within", "check_no_warp"}},
      {"window", {"warp", "base", "limit"}},
      {"fetch_error", {"base", "limit"}},
      {"expect_trap", {"warp", "cause", "pc"}},
      {"poison", {"warp", "access", "half", "latency", "meet"}},
      {"watchdog_meet", {"warp", "other", "access"}},
      {"expect_mem", {"addr", "value", "yield_quantum"}},
      {"expect_exit", {"warp"}},
  };
  const auto known = kKeys.find(kind);
  if (known == kKeys.end()) {
    *error = "unknown record '" + kind + "'";
    return false;
  }
  for (const auto &[key, value] : fields) {
    if (!known->second.count(key)) {
      *error = "'" + key + "' is not a key of a " + kind + " record";
      return false;
    }
  }
  return true;
}

uint32_t get(const std::map<std::string, uint32_t> &fields, const char *key, uint32_t fallback) {
  const auto found = fields.find(key);
  return found == fields.end() ? fallback : found->second;
}

void default_windows(Workload *workload) {
  for (uint32_t warp = 0; warp < kWarps; ++warp)
    if (workload->windows[warp].empty())
      workload->windows[warp].push_back({window_base(warp), window_base(warp) + kWindowBytes});
}

void write_tables(Workload *workload, uint32_t warp) {
  const uint32_t base = window_base(warp);
  for (int i = 0; i < kTableEntries; ++i) {
    const double angle = std::atan(std::ldexp(1.0, -i));
    workload->memory[base + kAtanTable + 4 * i] = static_cast<uint32_t>(std::llround(std::ldexp(angle, 30)));
    const double gain = std::llround(std::ldexp(std::cos(angle), 31));
    workload->memory[base + kGainTable + 4 * i] = static_cast<uint32_t>(gain > 2147483647.0 ? 2147483647.0 : gain);
  }
}

bool apply_config(std::map<std::string, uint32_t> &fields, Workload *workload, std::string *error) {
  workload->code_base = get(fields, "code_base", workload->code_base);
  workload->code_limit = get(fields, "code_limit", workload->code_limit);
  workload->rfc_enable = get(fields, "rfc", workload->rfc_enable) != 0;
  workload->watchdog = get(fields, "watchdog", workload->watchdog);
  workload->barrier_timeout = get(fields, "bar_timeout", workload->barrier_timeout);
  workload->timing_traps = get(fields, "timing_traps", workload->timing_traps);
  if (fields.count("port_bound")) workload->port_bound = static_cast<int>(fields["port_bound"]);
  workload->expect_evictions = get(fields, "expect_evictions", workload->expect_evictions) != 0;
  workload->lsu_min = get(fields, "lsu_min", workload->lsu_min);
  workload->lsu_max = get(fields, "lsu_max", workload->lsu_max);
  workload->expect_sfu_corner = get(fields, "expect_sfu_corner", workload->expect_sfu_corner) != 0;
  workload->expect_sfu_corner_half =
      get(fields, "expect_sfu_corner_half", workload->expect_sfu_corner_half) != 0;
  workload->expect_timing = get(fields, "expect_timing", workload->expect_timing) != 0;
  workload->check_no_warp = get(fields, "check_no_warp", workload->check_no_warp) != 0;
  workload->expect_sfu_drop = get(fields, "expect_sfu_drop", workload->expect_sfu_drop) != 0;
  if (fields.count("stall")) workload->stall_percent = static_cast<int>(fields["stall"]);
  workload->fetch_min = get(fields, "fetch_min", workload->fetch_min);
  workload->fetch_max = get(fields, "fetch_max", workload->fetch_max);
  workload->serial = get(fields, "serial", workload->serial) != 0;
  workload->aim = get(fields, "aim", workload->aim);
  workload->aim_sfu = get(fields, "aim_sfu", workload->aim_sfu) != 0;
  workload->discard_latency = get(fields, "discard_latency", workload->discard_latency);
  workload->lsu_hold = get(fields, "lsu_hold", workload->lsu_hold);
  workload->lsu_hold_warp = get(fields, "lsu_hold_warp", workload->lsu_hold_warp);
  workload->lsu_hold_access = get(fields, "lsu_hold_access", workload->lsu_hold_access);
  workload->expect_withdraw = get(fields, "expect_withdraw", workload->expect_withdraw) != 0;
  if (fields.count("yield_quantum")) workload->yield_quantum = fields["yield_quantum"];
  if (fields.count("quantum_write_at") != fields.count("quantum_write_value")) {
    *error = "quantum_write_at and quantum_write_value go together";
    return false;
  }
  if (fields.count("quantum_write_at")) {
    workload->quantum_write_at = fields["quantum_write_at"];
    workload->quantum_write_value = fields["quantum_write_value"];
  }
  if (fields.count("trap_within")) workload->trap_within = fields["trap_within"];
  const size_t kill_keys = fields.count("kill_warp") + fields.count("kill_label") + fields.count("kill_delay");
  if (kill_keys) {
    KillAim kill{get(fields, "kill_warp", kWarps), get(fields, "kill_label", 0), get(fields, "kill_delay", 0)};
    if (kill_keys != 3 || kill.warp >= kWarps || kill.delay < 1 || kill.delay > 10) {
      *error = "a kill needs kill_warp below 48, kill_label and kill_delay from 1 to 10";
      return false;
    }
    workload->kills.push_back(kill);
  }
  if (get(fields, "tables", 0)) {
    for (uint32_t warp = 0; warp < kWarps; ++warp) write_tables(workload, warp);
  }
  return true;
}

}  // namespace

bool load_image(const std::string &path, Workload *workload, std::string *error,
                const std::map<std::string, uint32_t> &config) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot read " + path;
    return false;
  }
  uint32_t next_base[2] = {0, 0};
  for (const auto &launch : workload->launches) {
    uint32_t &base = next_base[launch.warp / kWarpsPerPartition];
    if (launch.reg_base + launch.reg_count > base && launch.reg_base + launch.reg_count <= kPartitionRows)
      base = launch.reg_base + launch.reg_count;
  }
  std::string text;
  int line_no = 0;
  while (std::getline(file, text)) {
    ++line_no;
    std::istringstream line(text);
    std::string kind;
    if (!(line >> kind)) continue;
    std::map<std::string, uint32_t> fields;
    std::string where = path + ":" + std::to_string(line_no) + ": ";
    if (kind == "code") {
      std::string addr, word;
      line >> addr >> word;
      workload->code[static_cast<uint32_t>(std::stoul(addr, nullptr, 16))] = std::stoull(word, nullptr, 16);
      continue;
    }
    if (kind == "mem") {
      std::string addr, word;
      line >> addr >> word;
      workload->memory[static_cast<uint32_t>(std::stoul(addr, nullptr, 16))] =
          static_cast<uint32_t>(std::stoul(word, nullptr, 16));
      continue;
    }
    if (kind == "symbol") {
      std::string name, value;
      line >> name >> value;
      workload->symbols[name] = static_cast<uint32_t>(std::stoul(value, nullptr, 16));
      continue;
    }
    if (!parse_fields(line, &fields, error) || !check_keys(kind, fields, error)) {
      *error = where + *error;
      return false;
    }
    if (kind == "launch") {
      const uint32_t count = get(fields, "count", 1);
      for (uint32_t index = 0; index < count; ++index) {
        Launch launch;
        launch.warp = get(fields, "warp", 0) + index;
        if (launch.warp >= kWarps) {
          *error = where + "warp out of range";
          return false;
        }
        launch.cta = get(fields, "cta", launch.warp);
        launch.barrier = get(fields, "barrier", launch.warp % kBarriers);
        launch.cta_warps = get(fields, "cta_warps", 1);
        launch.start_pc = get(fields, "entry", 0);
        launch.mask = get(fields, "mask", kFullMask);
        launch.reg_count = get(fields, "regs", 32);
        uint32_t &base = next_base[launch.warp / kWarpsPerPartition];
        if (fields.count("reg_base")) {
          launch.reg_base = fields["reg_base"];
        } else {
          launch.reg_base = base;
          base += launch.reg_count;
        }
        launch.force = get(fields, "force", 0) != 0;
        launch.join = get(fields, "join", 0) != 0;
        if (fields.count("watchdog")) launch.watchdog = fields["watchdog"];
        workload->launches.push_back(launch);
      }
    } else if (kind == "config") {
      if (!apply_config(fields, workload, error)) {
        *error = where + *error;
        return false;
      }
    } else if (kind == "window") {
      const uint32_t warp = get(fields, "warp", 0);
      if (warp >= kWarps) {
        *error = where + "warp out of range";
        return false;
      }
      workload->windows[warp].push_back({get(fields, "base", 0), get(fields, "limit", 0)});
    } else if (kind == "fetch_error") {
      workload->fetch_errors.push_back({get(fields, "base", 0), get(fields, "limit", 0)});
    } else if (kind == "expect_trap") {
      ExpectTrap expect;
      expect.warp = get(fields, "warp", 0);
      expect.cause = get(fields, "cause", 0);
      expect.pc_valid = fields.count("pc") != 0;
      expect.pc = get(fields, "pc", 0);
      workload->expect_traps.push_back(expect);
    } else if (kind == "poison") {
      PoisonAim aim;
      aim.warp = get(fields, "warp", 0);
      aim.access = get(fields, "access", 0);
      aim.half = get(fields, "half", 0);
      aim.latency = get(fields, "latency", 0);
      aim.meet = get(fields, "meet", 0) != 0;
      if (aim.warp >= kWarps || aim.half > 1) {
        *error = where + "poison names no warp or half";
        return false;
      }
      workload->poison_aims.push_back(aim);
    } else if (kind == "watchdog_meet") {
      WatchdogMeet meet;
      meet.warp = get(fields, "warp", 0);
      meet.other = get(fields, "other", 0);
      meet.access = get(fields, "access", 0);
      if (meet.warp >= kWarps || meet.other >= kWarps || meet.warp == meet.other) {
        *error = where + "watchdog meet names no pair of warps";
        return false;
      }
      workload->watchdog_meets.push_back(meet);
    } else if (kind == "expect_mem") {
      ExpectMem expect;
      expect.addr = get(fields, "addr", 0);
      expect.value = get(fields, "value", 0);
      if (fields.count("yield_quantum")) expect.yield_quantum = fields["yield_quantum"];
      workload->expect_mem.push_back(expect);
    } else if (kind == "expect_exit") {
      workload->expect_clean_exit.push_back(get(fields, "warp", 0));
    }
  }

  // overrides of the run, applied as one more config record
  if (!config.empty()) {
    auto fields = config;
    if (!check_keys("config", fields, error) || !apply_config(fields, workload, error)) {
      *error = "config override: " + *error;
      return false;
    }
  }

  // An expectation that names a quantum holds only at that quantum. A run at a quantum that none of them names
  // is refused, so that an override cannot pass with part of the expectations dropped.
  const int64_t quantum = workload->yield_quantum >= 0 ? workload->yield_quantum : kYieldQuantumReset;
  bool conditional = false, matched = false;
  std::vector<ExpectMem> kept;
  for (const auto &expect : workload->expect_mem) {
    conditional = conditional || expect.yield_quantum >= 0;
    if (expect.yield_quantum >= 0 && expect.yield_quantum != quantum) continue;
    matched = matched || expect.yield_quantum >= 0;
    kept.push_back(expect);
  }
  if (conditional && !matched) {
    *error = path + ": no expect_mem record names yield_quantum " + std::to_string(quantum);
    return false;
  }
  workload->expect_mem = kept;

  default_windows(workload);
  return true;
}

bool parse_config(const std::string &text, std::map<std::string, uint32_t> *fields, std::string *error) {
  std::istringstream items(text);
  std::string item;
  while (std::getline(items, item, ',')) {
    const auto equals = item.find('=');
    size_t used = 0;
    uint32_t value = 0;
    if (equals != std::string::npos) {
      try {
        value = static_cast<uint32_t>(std::stoul(item.substr(equals + 1), &used, 0));
      } catch (const std::exception &) {
        used = 0;
      }
    }
    if (equals == std::string::npos || equals == 0 || used == 0 || equals + 1 + used != item.size()) {
      *error = "config override: expected key=value, got '" + item + "'";
      return false;
    }
    (*fields)[item.substr(0, equals)] = value;
  }
  return true;
}

void write_kernel_inputs(Kernel kernel, uint32_t warp, std::mt19937 &random, std::map<uint32_t, uint32_t> *memory) {
  std::uniform_int_distribution<int> pixel(-128, 127);
  std::uniform_real_distribution<double> rotation(-1.5, 1.5);
  std::uniform_real_distribution<double> decomposition(-0.99, 0.99);
  std::uniform_int_distribution<int> precision(5, 10);
  const uint32_t base = window_base(warp);
  for (uint32_t lane = 0; lane < kLanes; ++lane) {
    switch (kernel) {
      case Kernel::kDct:
        for (uint32_t index = 0; index < 64; ++index)
          (*memory)[base + kKernelInput + 256 * lane + 4 * index] = static_cast<uint32_t>(pixel(random));
        break;
      case Kernel::kCordic:
        (*memory)[base + kKernelInput + 4 * lane] =
            static_cast<uint32_t>(static_cast<int32_t>(std::llround(std::ldexp(rotation(random), 30))));
        break;
      case Kernel::kAngle:
        (*memory)[base + kKernelInput + 8 * lane] =
            static_cast<uint32_t>(static_cast<int32_t>(std::llround(std::ldexp(decomposition(random), 30))));
        (*memory)[base + kKernelInput + 8 * lane + 4] = 1u << (2 * precision(random));
        break;
      case Kernel::kNone: break;
    }
  }
}

void clear_kernel_outputs(uint32_t warp, std::map<uint32_t, uint32_t> *memory) {
  const uint32_t base = window_base(warp) + kKernelOutput;
  memory->erase(memory->lower_bound(base), memory->lower_bound(base + kKernelOutputBytes));
}

bool build_mix(const std::string &image_dir, uint32_t seed, Workload *workload, std::string *error) {
  workload->name = "mix";
  for (const char *name : {"dct", "cordic", "angle"})
    if (!load_image(image_dir + "/" + name + ".img", workload, error)) return false;
  const uint32_t entry[3] = {workload->symbols["dct_entry"], workload->symbols["cordic_entry"],
                             workload->symbols["angle_entry"]};
  const uint32_t regs[3] = {workload->symbols["dct_regs"], workload->symbols["cordic_regs"],
                            workload->symbols["angle_regs"]};
  std::mt19937 random(seed);
  uint32_t next_base[2] = {0, 0};
  constexpr int kCtas = kWarps / 3;
  for (int cta = 0; cta < kCtas; ++cta) {
    for (int member = 0; member < 3; ++member) {
      Launch launch;
      launch.warp = static_cast<uint32_t>(3 * cta + member);
      launch.cta = 0x100u + static_cast<uint32_t>(cta);
      launch.barrier = static_cast<uint32_t>(cta);
      launch.cta_warps = 3;
      launch.start_pc = entry[member];
      launch.reg_count = regs[member];
      uint32_t &base = next_base[launch.warp / kWarpsPerPartition];
      launch.reg_base = base;
      base += launch.reg_count;
      workload->launches.push_back(launch);
      workload->kernel[launch.warp] = member == 0 ? Kernel::kDct : member == 1 ? Kernel::kCordic : Kernel::kAngle;
    }
  }
  if (next_base[0] > kPartitionRows || next_base[1] > kPartitionRows) {
    *error = "kernel mix needs more register rows than a partition holds";
    return false;
  }

  for (uint32_t warp = 0; warp < kWarps; ++warp) {
    write_tables(workload, warp);
    write_kernel_inputs(workload->kernel[warp], warp, random, &workload->memory);
  }
  default_windows(workload);
  return true;
}

// 8 of the 48 warps run random words, each its own single-warp CTA, and the 40 others keep their kernels
// in CTAs of five so that the 16 barrier ids suffice
bool build_containment(const std::string &image_dir, uint32_t seed, Workload *workload, std::string *error) {
  if (!build_mix(image_dir, seed, workload, error)) return false;
  workload->name = "containment";
  workload->fuzz_seed = seed;
  constexpr uint32_t kGroupSize = 5;
  uint32_t good = 0, fuzzed = 0;
  for (auto &launch : workload->launches) {
    const uint32_t cta_index = launch.warp / 3;
    if (launch.warp % 3 == 2 && cta_index % 2 == 0) {
      workload->fuzz[launch.warp] = true;
      workload->kernel[launch.warp] = Kernel::kNone;
      workload->group[launch.warp] = -1;
      launch.barrier = 8 + fuzzed;
      launch.cta = 0x1000u + fuzzed;
      launch.cta_warps = 1;
      launch.start_pc = add_fuzz_program(workload, fuzzed);
      ++fuzzed;
    } else {
      const uint32_t group = good / kGroupSize;
      workload->group[launch.warp] = static_cast<int>(group);
      launch.barrier = group;
      launch.cta = 0x100u + group;
      launch.cta_warps = kGroupSize;
      ++good;
    }
  }
  if (fuzzed != 8 || good != 40) {
    *error = "containment split is not 8 fuzzed and 40 kernel warps";
    return false;
  }
  return true;
}

uint32_t add_fuzz_program(Workload *workload, uint32_t index) {
  const uint32_t base = kFuzzRegion + (index % 0x100000u) * kFuzzWords * 8;
  std::mt19937_64 random((static_cast<uint64_t>(workload->fuzz_seed) << 32) ^ index);
  // every other program has its reserved byte cleared, so that the later decode checks are reached too
  const uint64_t keep = index % 2 ? 0x00FFFFFFFFFFFFFFull : ~uint64_t{0};
  for (uint32_t word = 0; word < kFuzzWords; ++word) workload->code[base + 8 * word] = random() & keep;
  return base;
}

void remove_fuzz_program(Workload *workload, uint32_t base) {
  for (uint32_t word = 0; word < kFuzzWords; ++word) workload->code.erase(base + 8 * word);
}

void write_kernel_records(const Workload &workload, const std::map<uint32_t, uint32_t> &memory, uint32_t warp,
                          std::ostream &out) {
  const uint32_t base = window_base(warp);
  auto word = [&](uint32_t addr) {
    const auto found = memory.find(addr);
    return found == memory.end() ? 0u : found->second;
  };
  auto signed_word = [&](uint32_t addr) { return static_cast<int32_t>(word(addr)); };
  if (workload.kernel[warp] == Kernel::kNone) return;
  out << "table " << warp;
  for (int i = 0; i < kTableEntries; ++i) out << ' ' << word(base + kAtanTable + 4 * i);
  out << '\n';
  for (uint32_t lane = 0; lane < kLanes; ++lane) {
    switch (workload.kernel[warp]) {
      case Kernel::kDct:
        out << "dct " << warp << ' ' << lane;
        for (uint32_t index = 0; index < 64; ++index) out << ' ' << signed_word(base + kKernelInput + 256 * lane + 4 * index);
        for (uint32_t index = 0; index < 64; ++index) out << ' ' << signed_word(base + kKernelOutput + 256 * lane + 4 * index);
        out << '\n';
        break;
      case Kernel::kCordic:
        out << "cordic " << warp << ' ' << lane << ' ' << signed_word(base + kKernelInput + 4 * lane) << ' '
            << signed_word(base + kKernelOutput + 8 * lane) << ' ' << signed_word(base + kKernelOutput + 8 * lane + 4) << '\n';
        break;
      case Kernel::kAngle:
        out << "angle " << warp << ' ' << lane << ' ' << signed_word(base + kKernelInput + 8 * lane) << ' '
            << signed_word(base + kKernelInput + 8 * lane + 4);
        for (uint32_t index = 0; index < 4; ++index) out << ' ' << signed_word(base + kKernelOutput + 16 * lane + 4 * index);
        out << '\n';
        break;
      case Kernel::kNone: break;
    }
  }
}

void write_kernel_dump(const Workload &workload, const std::map<uint32_t, uint32_t> &memory, const std::string &path) {
  std::ofstream out(path);
  for (uint32_t warp = 0; warp < kWarps; ++warp) write_kernel_records(workload, memory, warp, out);
}

}  // namespace orw
