#pragma once

#include <cstdint>

namespace orw {

// One lane of an execution-port instruction. The model and the harness's
// behavioral units both call this, so their results agree bit for bit.
struct LaneInput {
  uint8_t opcode = 0;
  uint8_t func = 0;
  uint32_t a = 0;
  uint32_t b = 0;
  uint32_t c = 0;
  bool imm_valid = false;
  uint16_t imm = 0;
  bool pred = false;
  uint32_t lane = 0;
  uint32_t global_warp = 0;
};

struct LaneOutput {
  uint32_t value = 0;
  bool pred = false;
};

LaneOutput execute_lane(const LaneInput &in);
bool writes_predicate(uint8_t opcode);

uint32_t float_bits(float value);
float bits_float(uint32_t value);

}  // namespace orw
