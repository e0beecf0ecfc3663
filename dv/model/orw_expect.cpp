#include "orw_expect.h"

#include <cstdio>

namespace orw {

int check_expectations(const Workload &workload, const Model &model) {
  int failures = 0;
  for (const auto &expect : workload.expect_traps) {
    if (workload.timing_traps >> expect.cause & 1u) continue;
    bool found = false;
    for (const auto &record : model.traps) {
      if (record.warp == expect.warp && record.cause == expect.cause && (!expect.pc_valid || record.pc == expect.pc))
        found = true;
    }
    if (!found) {
      std::printf("expected trap not seen: warp %u cause %u (%s) pc %08x\n", expect.warp, expect.cause,
                  cause_name(static_cast<uint8_t>(expect.cause)), expect.pc);
      ++failures;
    }
  }
  for (const uint32_t warp : workload.expect_clean_exit) {
    bool found = false;
    for (const auto &record : model.exits)
      if (record.warp == warp && !record.trapped) found = true;
    if (!found) {
      std::printf("expected clean exit not seen: warp %u\n", warp);
      ++failures;
    }
  }
  for (const auto &expect : workload.expect_mem) {
    const uint32_t value = model.read_word(expect.addr);
    if (value != expect.value) {
      std::printf("memory %08x: expected %08x, model has %08x\n", expect.addr, expect.value, value);
      ++failures;
    }
  }
  return failures;
}

}  // namespace orw
