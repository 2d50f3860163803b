#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <type_traits>

#include "verilated.h"

namespace ia {

inline uint64_t mask64(int width) { return width >= 64 ? ~0ULL : ((1ULL << width) - 1); }

// Fields of up to 64 bits, taken a 32-bit word at a time
inline uint64_t get_words(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int done = 0; done < width;) {
    int bit = lsb + done;
    int shift = bit & 31;
    int take = std::min(32 - shift, width - done);
    value |= ((static_cast<uint64_t>(words[bit >> 5]) >> shift) & mask64(take)) << done;
    done += take;
  }
  return value;
}

inline void set_words(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    int bit = lsb + done;
    int shift = bit & 31;
    int take = std::min(32 - shift, width - done);
    uint32_t m = static_cast<uint32_t>(mask64(take) << shift);
    uint32_t part = static_cast<uint32_t>(((value >> done) & mask64(take)) << shift);
    words[bit >> 5] = (words[bit >> 5] & ~m) | part;
    done += take;
  }
}

// SCALAR SIGNALS
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t get(const T& sig, int lsb, int width) {
  return (static_cast<uint64_t>(sig) >> lsb) & mask64(width);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void set(T& sig, int lsb, int width, uint64_t value) {
  uint64_t full = static_cast<uint64_t>(sig);
  uint64_t m = mask64(width) << lsb;
  full = (full & ~m) | ((value << lsb) & m);
  sig = static_cast<T>(full);
}

// WIDE SIGNALS
template <std::size_t N>
uint64_t get(const VlWide<N>& sig, int lsb, int width) {
  return get_words(sig.data(), lsb, width);
}

template <std::size_t N>
void set(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  set_words(sig.data(), lsb, width, value);
}

// Byte lanes of a wide field, byte 0 at bit lsb.
// Words are little-endian, so a field on a byte boundary is copied as bytes.
static_assert(__BYTE_ORDER__ == __ORDER_LITTLE_ENDIAN__, "byte lanes are copied from little-endian words");

template <std::size_t N>
void get_bytes(const VlWide<N>& sig, int lsb, int count, uint8_t* out) {
  if ((lsb & 7) == 0) {
    std::memcpy(out, reinterpret_cast<const uint8_t*>(sig.data()) + lsb / 8, static_cast<std::size_t>(count));
    return;
  }
  for (int i = 0; i < count; i++) out[i] = static_cast<uint8_t>(get_words(sig.data(), lsb + 8 * i, 8));
}

template <std::size_t N>
void set_bytes(VlWide<N>& sig, int lsb, int count, const uint8_t* in) {
  if ((lsb & 7) == 0) {
    std::memcpy(reinterpret_cast<uint8_t*>(sig.data()) + lsb / 8, in, static_cast<std::size_t>(count));
    return;
  }
  for (int i = 0; i < count; i++) set_words(sig.data(), lsb + 8 * i, 8, in[i]);
}

}  // namespace ia
