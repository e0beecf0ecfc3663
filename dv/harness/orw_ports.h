#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace orw {

// bit offsets of the packed structs of orw_pkg, least significant field first
namespace tag_bits {
constexpr int kHalf = 0, kEntry = 1, kWarp = 4, kPartition = 9, kWidth = 10;
}
namespace dispatch_bits {
constexpr int kOperand = 0, kOperandWidth = 1024, kImm = 3072, kImmValid = 3088, kPredValue = 3089, kMask = 3121,
              kFunc = 3153, kOpcode = 3156, kTag = 3164, kWidth = 3174;
}
namespace result_bits {
constexpr int kPoison = 0, kPredValue = 1, kData = 33, kMask = 1057, kTag = 1089, kWidth = 1099;
}
namespace launch_bits {
constexpr int kRegCount = 0, kRegBase = 9, kMask = 19, kStartPc = 51, kCtaWarps = 83, kBarrier = 89, kCta = 93,
              kWarp = 109, kWidth = 115;
}
namespace exit_bits {
constexpr int kCause = 0, kTrapped = 4, kCta = 5, kWarp = 21, kWidth = 27;
}
namespace trace_issue_bits {
constexpr int kOpcode = 0, kMask = 8, kPc = 40, kSeq = 72, kEntry = 88, kWarp = 91, kWidth = 97;
}
namespace trace_retire_bits {
constexpr int kSquashed = 0, kSeq = 1, kWarp = 17, kWidth = 23;
}

inline uint64_t low_mask(int width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

template <typename T>
uint64_t get_bits(const T &signal, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(signal) >> lsb) & low_mask(width);
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int word = position / 32;
      const int offset = position % 32;
      const int take = std::min(32 - offset, width - bit);
      const uint64_t chunk = (static_cast<uint64_t>(signal[word]) >> offset) & low_mask(take);
      value |= chunk << bit;
      bit += take;
    }
    return value;
  }
}

template <typename T>
void set_bits(T &signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = low_mask(width) << lsb;
    signal = static_cast<T>((static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int bit = 0; bit < width;) {
      const int position = lsb + bit;
      const int word = position / 32;
      const int offset = position % 32;
      const int take = std::min(32 - offset, width - bit);
      const uint32_t mask = static_cast<uint32_t>(low_mask(take) << offset);
      const uint32_t chunk = static_cast<uint32_t>(((value >> bit) & low_mask(take)) << offset);
      signal[word] = (signal[word] & ~mask) | chunk;
      bit += take;
    }
  }
}

}  // namespace orw
