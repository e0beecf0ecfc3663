#include "orw_exec.h"

#include <cmath>
#include <cstring>

#include "orw_isa.h"

namespace orw {

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float bits_float(uint32_t value) {
  float result;
  std::memcpy(&result, &value, sizeof result);
  return result;
}

namespace {

uint32_t canonical(float value) { return std::isnan(value) ? kCanonicalNan : float_bits(value); }

uint32_t from_double(double value) { return canonical(static_cast<float>(value)); }

bool integer_compare(uint8_t code, uint32_t a, uint32_t b) {
  const int32_t sa = static_cast<int32_t>(a);
  const int32_t sb = static_cast<int32_t>(b);
  switch (code) {
    case 0: return a == b;
    case 1: return a != b;
    case 2: return sa < sb;
    case 3: return sa <= sb;
    case 4: return sa > sb;
    case 5: return sa >= sb;
    case 6: return a < b;
    default: return a >= b;
  }
}

bool float_compare(uint8_t code, uint32_t a, uint32_t b) {
  const float fa = bits_float(a);
  const float fb = bits_float(b);
  if (std::isnan(fa) || std::isnan(fb)) return code == 1;
  switch (code) {
    case 0: return fa == fb;
    case 1: return fa != fb;
    case 2: return fa < fb;
    case 3: return fa <= fb;
    case 4: return fa > fb;
    default: return fa >= fb;
  }
}

uint32_t float_to_int(uint32_t a) {
  const float value = bits_float(a);
  if (std::isnan(value)) return 0;
  if (value >= 2147483648.0f) return 0x7FFFFFFFu;
  if (value < -2147483648.0f) return 0x80000000u;
  return static_cast<uint32_t>(static_cast<int32_t>(value));
}

uint32_t per_byte(uint32_t a, uint32_t b, uint32_t (*op)(uint32_t, uint32_t)) {
  uint32_t result = 0;
  for (int byte = 0; byte < 4; ++byte) {
    const uint32_t x = a >> (8 * byte) & 0xFF;
    const uint32_t y = b >> (8 * byte) & 0xFF;
    result |= (op(x, y) & 0xFF) << (8 * byte);
  }
  return result;
}

uint32_t per_half(uint32_t a, uint32_t b, uint32_t (*op)(uint32_t, uint32_t)) {
  uint32_t result = 0;
  for (int half = 0; half < 2; ++half) {
    const uint32_t x = a >> (16 * half) & 0xFFFF;
    const uint32_t y = b >> (16 * half) & 0xFFFF;
    result |= (op(x, y) & 0xFFFF) << (16 * half);
  }
  return result;
}

int32_t saturate16(int32_t value) { return value > 32767 ? 32767 : value < -32768 ? -32768 : value; }

int32_t signed16(uint32_t value) { return static_cast<int16_t>(static_cast<uint16_t>(value)); }

uint32_t add(uint32_t x, uint32_t y) { return x + y; }
uint32_t sub(uint32_t x, uint32_t y) { return x - y; }
uint32_t add_saturate(uint32_t x, uint32_t y) { return static_cast<uint32_t>(saturate16(signed16(x) + signed16(y))); }
uint32_t sub_saturate(uint32_t x, uint32_t y) { return static_cast<uint32_t>(saturate16(signed16(x) - signed16(y))); }
uint32_t absolute_difference(uint32_t x, uint32_t y) { return x > y ? x - y : y - x; }
uint32_t minimum(uint32_t x, uint32_t y) { return x < y ? x : y; }
uint32_t maximum(uint32_t x, uint32_t y) { return x > y ? x : y; }
uint32_t average(uint32_t x, uint32_t y) { return (x + y + 1) >> 1; }
uint32_t multiply(uint32_t x, uint32_t y) { return x * y; }

}  // namespace

bool writes_predicate(uint8_t opcode) { return opcode == kIsetp || opcode == kIsetpi || opcode == kFsetp; }

LaneOutput execute_lane(const LaneInput &in) {
  LaneOutput out;
  const uint32_t a = in.a;
  const uint32_t b = in.imm_valid ? sign_extend16(in.imm) : in.b;
  const uint32_t c = in.c;
  const int32_t sa = static_cast<int32_t>(a);
  const int32_t sb = static_cast<int32_t>(b);
  uint32_t &r = out.value;
  switch (in.opcode) {
    case kIadd:
    case kIaddi: r = a + b; break;
    case kIsub: r = a - b; break;
    case kAnd:
    case kAndi: r = a & b; break;
    case kOr:
    case kOri: r = a | b; break;
    case kXor:
    case kXori: r = a ^ b; break;
    case kShl:
    case kShli: r = a << (b & 31); break;
    case kShr:
    case kShri: r = a >> (b & 31); break;
    case kSra:
    case kSrai: r = static_cast<uint32_t>(sa >> (b & 31)); break;
    case kImin:
    case kImini: r = static_cast<uint32_t>(sa < sb ? sa : sb); break;
    case kImax:
    case kImaxi: r = static_cast<uint32_t>(sa > sb ? sa : sb); break;
    case kMov: r = a; break;
    case kSel: r = in.pred ? a : in.b; break;
    case kIsetp:
    case kIsetpi: out.pred = integer_compare(in.func, a, b); break;
    case kIabs: r = sa < 0 ? 0u - a : a; break;
    case kMovhi: r = static_cast<uint32_t>(in.imm) << 16; break;
    case kMovi: r = sign_extend16(in.imm); break;
    case kS2r: r = in.func == 0 ? in.lane : in.global_warp; break;
    case kImul:
    case kImuli: r = a * b; break;
    case kImad: r = a * b + c; break;
    case kImulhi: r = static_cast<uint32_t>(static_cast<uint64_t>(static_cast<int64_t>(sa) * sb) >> 32); break;
    case kFadd: r = canonical(bits_float(a) + bits_float(b)); break;
    case kFmul: r = canonical(bits_float(a) * bits_float(b)); break;
    case kFfma: r = canonical(std::fmaf(bits_float(a), bits_float(b), bits_float(c))); break;
    case kFsetp: out.pred = float_compare(in.func, a, b); break;
    case kF2i: r = float_to_int(a); break;
    case kI2f: r = canonical(static_cast<float>(sa)); break;
    case kRcp: r = from_double(1.0 / static_cast<double>(bits_float(a))); break;
    case kSqrt: r = from_double(std::sqrt(static_cast<double>(bits_float(a)))); break;
    case kSin: r = from_double(std::sin(static_cast<double>(bits_float(a)))); break;
    case kCos: r = from_double(std::cos(static_cast<double>(bits_float(a)))); break;
    case kEx2: r = from_double(std::exp2(static_cast<double>(bits_float(a)))); break;
    case kLg2: r = from_double(std::log2(static_cast<double>(bits_float(a)))); break;
    case kVadd8: r = per_byte(a, b, add); break;
    case kVsub8: r = per_byte(a, b, sub); break;
    case kVadd16: r = per_half(a, b, add); break;
    case kVsub16: r = per_half(a, b, sub); break;
    case kVadds16: r = per_half(a, b, add_saturate); break;
    case kVsubs16: r = per_half(a, b, sub_saturate); break;
    case kVabsd8: r = per_byte(a, b, absolute_difference); break;
    case kVmin8: r = per_byte(a, b, minimum); break;
    case kVmax8: r = per_byte(a, b, maximum); break;
    case kVavg8: r = per_byte(a, b, average); break;
    case kVmul16: r = per_half(a, b, multiply); break;
    default: break;
  }
  return out;
}

}  // namespace orw
