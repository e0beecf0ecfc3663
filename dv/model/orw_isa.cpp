#include "orw_isa.h"

namespace orw {

namespace {

struct OpcodeInfo {
  uint8_t opcode;
  Format format;
  const char *name;
};

const OpcodeInfo kOpcodes[] = {
    {kNop, kFmtNone, "NOP"},        {kBssy, kFmtBarrier, "BSSY"},   {kBra, kFmtOffset, "BRA"},
    {kBrx, kFmtA, "BRX"},           {kBsync, kFmtBarrier, "BSYNC"}, {kBar, kFmtNone, "BAR"},
    {kExit, kFmtNone, "EXIT"},      {kYield, kFmtNone, "YIELD"},    {kIadd, kFmtR2, "IADD"},
    {kIsub, kFmtR2, "ISUB"},        {kAnd, kFmtR2, "AND"},          {kOr, kFmtR2, "OR"},
    {kXor, kFmtR2, "XOR"},          {kShl, kFmtR2, "SHL"},          {kShr, kFmtR2, "SHR"},
    {kSra, kFmtR2, "SRA"},          {kImin, kFmtR2, "IMIN"},        {kImax, kFmtR2, "IMAX"},
    {kMov, kFmtR1, "MOV"},          {kSel, kFmtSel, "SEL"},         {kIsetp, kFmtP2, "ISETP"},
    {kIabs, kFmtR1, "IABS"},        {kMovhi, kFmtDI, "MOVHI"},      {kS2r, kFmtS2R, "S2R"},
    {kIaddi, kFmtRI, "IADDI"},      {kAndi, kFmtRI, "ANDI"},        {kOri, kFmtRI, "ORI"},
    {kXori, kFmtRI, "XORI"},        {kShli, kFmtRI, "SHLI"},        {kShri, kFmtRI, "SHRI"},
    {kSrai, kFmtRI, "SRAI"},        {kImini, kFmtRI, "IMINI"},      {kImaxi, kFmtRI, "IMAXI"},
    {kMovi, kFmtDI, "MOVI"},        {kIsetpi, kFmtP1I, "ISETPI"},   {kImul, kFmtR2, "IMUL"},
    {kImad, kFmtR3, "IMAD"},        {kImulhi, kFmtR2, "IMULHI"},    {kFadd, kFmtR2, "FADD"},
    {kFmul, kFmtR2, "FMUL"},        {kFfma, kFmtR3, "FFMA"},        {kFsetp, kFmtP2, "FSETP"},
    {kF2i, kFmtR1, "F2I"},          {kI2f, kFmtR1, "I2F"},          {kImuli, kFmtRI, "IMULI"},
    {kRcp, kFmtR1, "RCP"},          {kSqrt, kFmtR1, "SQRT"},        {kSin, kFmtR1, "SIN"},
    {kCos, kFmtR1, "COS"},          {kEx2, kFmtR1, "EX2"},          {kLg2, kFmtR1, "LG2"},
    {kVadd8, kFmtR2, "VADD8"},      {kVsub8, kFmtR2, "VSUB8"},      {kVadd16, kFmtR2, "VADD16"},
    {kVsub16, kFmtR2, "VSUB16"},    {kVadds16, kFmtR2, "VADDS16"},  {kVsubs16, kFmtR2, "VSUBS16"},
    {kVabsd8, kFmtR2, "VABSD8"},    {kVmin8, kFmtR2, "VMIN8"},      {kVmax8, kFmtR2, "VMAX8"},
    {kVavg8, kFmtR2, "VAVG8"},      {kVmul16, kFmtR2, "VMUL16"},    {kLd, kFmtRI, "LD"},
    {kSt, kFmtStore, "ST"},
};

constexpr uint64_t field(int lsb, int width) { return ((uint64_t{1} << width) - 1) << lsb; }

constexpr uint64_t kOpcodeBits = field(0, 8);
constexpr uint64_t kGuardBits = field(8, 4);
constexpr uint64_t kDstBits = field(12, 8);
constexpr uint64_t kBarrierBits = field(12, 4);
constexpr uint64_t kSrcABits = field(20, 8);
constexpr uint64_t kSrcBBits = field(28, 8);
constexpr uint64_t kSrcCBits = field(36, 8);
constexpr uint64_t kImmBits = field(28, 16);
constexpr uint64_t kHintDBits = field(44, 3);
constexpr uint64_t kHintABits = field(47, 3);
constexpr uint64_t kHintBBits = field(50, 3);
constexpr uint64_t kHintCBits = field(53, 3);

uint32_t bits(uint64_t word, int lsb, int width) { return static_cast<uint32_t>((word >> lsb) & ((uint64_t{1} << width) - 1)); }

}  // namespace

bool lookup_format(uint8_t opcode, Format *format) {
  for (const auto &info : kOpcodes) {
    if (info.opcode == opcode) {
      *format = info.format;
      return true;
    }
  }
  return false;
}

const char *opcode_name(uint8_t opcode) {
  for (const auto &info : kOpcodes)
    if (info.opcode == opcode) return info.name;
  return "?";
}

const char *cause_name(uint8_t cause) {
  static const char *const kNames[] = {"none",           "illegal encoding", "register range",
                                       "pc window",      "misaligned pc",    "fetch error",
                                       "reserved",       "reserved",         "reserved",
                                       "barrier partial mask", "barrier timeout", "poisoned result",
                                       "watchdog",       "launch error",     "convergence deadlock"};
  return cause < sizeof(kNames) / sizeof(kNames[0]) ? kNames[cause] : "?";
}

Port opcode_port(uint8_t opcode) {
  switch (opcode >> 4) {
    case 0x0: return kPortCtrl;
    case 0x1:
    case 0x2: return kPortAlu;
    case 0x3: return kPortFma;
    case 0x4: return kPortSfu;
    case 0x5: return kPortMedia;
    default: return kPortLsu;
  }
}

bool is_control(uint8_t opcode) { return opcode_port(opcode) == kPortCtrl; }

Decoded decode(uint64_t word) {
  Decoded inst;
  inst.word = word;
  inst.opcode = static_cast<uint8_t>(bits(word, 0, 8));
  inst.guard = static_cast<uint8_t>(bits(word, 8, 3));
  inst.guard_negate = bits(word, 11, 1) != 0;
  inst.port = opcode_port(inst.opcode);
  Format format;
  if (!lookup_format(inst.opcode, &format) || bits(word, 56, 8) != 0) return inst;
  inst.format = format;

  uint64_t allowed = kOpcodeBits | kGuardBits;
  uint32_t d_field = bits(word, 12, 8);
  auto source = [&](int slot, int lsb, int hint_slot) {
    inst.src_valid[slot] = true;
    inst.src[slot] = static_cast<uint8_t>(bits(word, lsb, 8));
    inst.hint[hint_slot] = static_cast<uint8_t>(bits(word, 44 + 3 * hint_slot, 3));
  };
  auto destination = [&]() {
    inst.dst_valid = true;
    inst.dst = static_cast<uint8_t>(d_field);
    inst.hint[0] = static_cast<uint8_t>(bits(word, 44, 3));
  };
  auto immediate = [&]() {
    inst.imm_valid = true;
    inst.imm = static_cast<uint16_t>(bits(word, 28, 16));
  };
  bool predicate_dst = false;

  switch (format) {
    case kFmtNone: break;
    case kFmtOffset:
      allowed |= kImmBits;
      immediate();
      break;
    case kFmtBarrier:
      allowed |= kBarrierBits;
      inst.barrier = static_cast<uint8_t>(bits(word, 12, 4));
      break;
    case kFmtA:
      allowed |= kSrcABits | kHintABits;
      source(0, 20, 1);
      break;
    case kFmtR1:
      allowed |= kDstBits | kSrcABits | kHintDBits | kHintABits;
      destination();
      source(0, 20, 1);
      break;
    case kFmtR2:
      allowed |= kDstBits | kSrcABits | kSrcBBits | kHintDBits | kHintABits | kHintBBits;
      destination();
      source(0, 20, 1);
      source(1, 28, 2);
      break;
    case kFmtR3:
      allowed |= kDstBits | kSrcABits | kSrcBBits | kSrcCBits | kHintDBits | kHintABits | kHintBBits | kHintCBits;
      destination();
      source(0, 20, 1);
      source(1, 28, 2);
      source(2, 36, 3);
      break;
    case kFmtSel:
      allowed |= kDstBits | kSrcABits | kSrcBBits | field(36, 3) | kHintDBits | kHintABits | kHintBBits;
      destination();
      source(0, 20, 1);
      source(1, 28, 2);
      inst.pred_src_valid = true;
      inst.pred_src = static_cast<uint8_t>(bits(word, 36, 3));
      break;
    case kFmtP2:
      allowed |= field(12, 6) | kSrcABits | kSrcBBits | kHintABits | kHintBBits;
      predicate_dst = true;
      source(0, 20, 1);
      source(1, 28, 2);
      break;
    case kFmtP1I:
      allowed |= field(12, 6) | kSrcABits | kImmBits | kHintABits;
      predicate_dst = true;
      source(0, 20, 1);
      immediate();
      break;
    case kFmtDI:
      allowed |= kDstBits | kImmBits | kHintDBits;
      destination();
      immediate();
      break;
    case kFmtS2R:
      allowed |= kDstBits | field(20, 3) | kHintDBits;
      destination();
      inst.func = static_cast<uint8_t>(bits(word, 20, 3));
      if (inst.func > 1) return inst;
      break;
    case kFmtRI:
      allowed |= kDstBits | kSrcABits | kImmBits | kHintDBits | kHintABits;
      destination();
      source(0, 20, 1);
      immediate();
      break;
    case kFmtStore:
      // operand 0 is the address, operand 1 the data register held in the d field
      allowed |= kDstBits | kSrcABits | kImmBits | kHintDBits | kHintABits;
      source(0, 20, 1);
      inst.src_valid[1] = true;
      inst.src[1] = static_cast<uint8_t>(d_field);
      inst.hint[0] = static_cast<uint8_t>(bits(word, 44, 3));
      immediate();
      break;
  }
  if (word & ~allowed) return inst;

  if (predicate_dst) {
    inst.dst_valid = true;
    inst.dst_predicate = true;
    inst.dst = static_cast<uint8_t>(d_field & 7);
    inst.func = static_cast<uint8_t>(d_field >> 3 & 7);
    if (inst.dst == 7) return inst;
    if (inst.opcode == kFsetp && inst.func > 5) return inst;
  }
  inst.num_sources = inst.src_valid[2] ? 3 : inst.src_valid[1] ? 2 : inst.src_valid[0] ? 1 : 0;
  inst.legal = true;
  return inst;
}

}  // namespace orw
