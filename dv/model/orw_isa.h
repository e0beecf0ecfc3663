#pragma once

#include <cstdint>
#include <string>

namespace orw {

constexpr int kLanes = 32;
constexpr int kWarps = 48;
constexpr int kWarpsPerPartition = 24;
constexpr int kPartitionRows = 1024;
constexpr int kMaxRegs = 256;
constexpr int kBarriers = 16;
constexpr int kConvergenceBarriers = 16;
constexpr uint32_t kYieldQuantumReset = 0x40u;
constexpr uint32_t kCanonicalNan = 0x7FC00000u;
constexpr uint32_t kFullMask = 0xFFFFFFFFu;

enum Cause : uint8_t {
  kCauseNone = 0,
  kCauseIllegal = 1,
  kCauseRegRange = 2,
  kCausePcWindow = 3,
  kCausePcMisaligned = 4,
  kCauseFetchError = 5,
  kCauseBarrierPartial = 9,
  kCauseBarrierTimeout = 10,
  kCausePoison = 11,
  kCauseWatchdog = 12,
  kCauseLaunchError = 13,
  kCauseDeadlock = 14,
};

enum Port : uint8_t { kPortAlu = 0, kPortFma = 1, kPortSfu = 2, kPortLsu = 3, kPortMedia = 4, kPortCtrl = 5 };

enum Format : uint8_t {
  kFmtNone,
  kFmtOffset,
  kFmtBarrier,
  kFmtA,
  kFmtR1,
  kFmtR2,
  kFmtR3,
  kFmtSel,
  kFmtP2,
  kFmtP1I,
  kFmtDI,
  kFmtS2R,
  kFmtRI,
  kFmtStore,
};

enum Opcode : uint8_t {
  kNop = 0x00, kBssy = 0x01, kBra = 0x02, kBrx = 0x03, kBsync = 0x04, kBar = 0x05, kExit = 0x06, kYield = 0x07,
  kIadd = 0x10, kIsub = 0x11, kAnd = 0x12, kOr = 0x13, kXor = 0x14, kShl = 0x15, kShr = 0x16,
  kSra = 0x17, kImin = 0x18, kImax = 0x19, kMov = 0x1a, kSel = 0x1b, kIsetp = 0x1c, kIabs = 0x1d,
  kMovhi = 0x1e, kS2r = 0x1f, kIaddi = 0x20, kAndi = 0x22, kOri = 0x23, kXori = 0x24, kShli = 0x25,
  kShri = 0x26, kSrai = 0x27, kImini = 0x28, kImaxi = 0x29, kMovi = 0x2a, kIsetpi = 0x2c,
  kImul = 0x30, kImad = 0x31, kImulhi = 0x32, kFadd = 0x33, kFmul = 0x34, kFfma = 0x35,
  kFsetp = 0x36, kF2i = 0x37, kI2f = 0x38, kImuli = 0x39,
  kRcp = 0x40, kSqrt = 0x41, kSin = 0x42, kCos = 0x43, kEx2 = 0x44, kLg2 = 0x45,
  kVadd8 = 0x50, kVsub8 = 0x51, kVadd16 = 0x52, kVsub16 = 0x53, kVadds16 = 0x54, kVsubs16 = 0x55,
  kVabsd8 = 0x56, kVmin8 = 0x57, kVmax8 = 0x58, kVavg8 = 0x59, kVmul16 = 0x5a,
  kLd = 0x60, kSt = 0x61,
};

// operand slots of a decoded instruction, in dispatch order
struct Decoded {
  uint64_t word = 0;
  bool legal = false;
  uint8_t opcode = 0;
  Format format = kFmtNone;
  Port port = kPortCtrl;
  uint8_t guard = 7;
  bool guard_negate = false;
  uint8_t func = 0;
  bool dst_valid = false;
  bool dst_predicate = false;
  uint8_t dst = 0;
  uint8_t num_sources = 0;
  bool src_valid[3] = {false, false, false};
  uint8_t src[3] = {0, 0, 0};
  bool pred_src_valid = false;
  uint8_t pred_src = 0;
  bool imm_valid = false;
  uint16_t imm = 0;
  uint8_t barrier = 0;
  uint8_t hint[4] = {0, 0, 0, 0};
};

bool lookup_format(uint8_t opcode, Format *format);
Port opcode_port(uint8_t opcode);
Decoded decode(uint64_t word);
const char *opcode_name(uint8_t opcode);
const char *cause_name(uint8_t cause);
bool is_control(uint8_t opcode);

inline uint32_t sign_extend16(uint16_t value) { return static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(value))); }

inline int lowest_lane(uint32_t mask) {
  for (int lane = 0; lane < kLanes; ++lane)
    if (mask >> lane & 1u) return lane;
  return -1;
}

}  // namespace orw
