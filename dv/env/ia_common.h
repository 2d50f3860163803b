#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdarg>
#include <string>
#include <vector>

namespace ia {

// SIZES FROM THE PACKAGE
constexpr int kNumPorts = 8;
constexpr int kNumSlices = 4;
constexpr int kNumAgents = 8;
constexpr int kNumWays = 16;
constexpr int kNumBanks = 8;
constexpr int kNumParts = 32;
constexpr int kTagWordBits = 48;
constexpr int kBeatCodeBits = 289;
constexpr int kLineCodeBits = 2 * kBeatCodeBits;
constexpr int kLineBytes = 64;
constexpr int kBeatBytes = 32;
constexpr int kLaWidth = 34;
constexpr int kIdBits = 8;
constexpr int kMemIdBits = 7;
constexpr int kUserBits = 10;
constexpr int kUserStashBit = 9;
constexpr int kUserDirectBit = 8;
constexpr int kHitLatencyTarget = 14;
constexpr double kThroughputTarget = 3.0;

enum Burst : int { kFixed = 0, kIncr = 1, kWrap = 2 };
enum Resp : int { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

struct BuildCfg {
  int sets_per_slice = 256;
  int pa_width = 37;
  int set_bits() const {
    int bits = 0;
    while ((1 << bits) < sets_per_slice) bits++;
    return bits;
  }
  uint64_t pa_mask() const { return (pa_width >= 64) ? ~0ULL : ((1ULL << pa_width) - 1); }
};

// ADDRESS MAPPING
inline uint64_t la_mask() { return (1ULL << kLaWidth) - 1; }

inline int fold_slice(uint64_t la) {
  int folded = 0;
  for (int group = 1; group < kLaWidth / 2; group++) folded ^= static_cast<int>((la >> (2 * group)) & 3);
  return folded;
}

inline int slice_of(uint64_t la) { return static_cast<int>(la & 3) ^ fold_slice(la); }

inline uint64_t set_of(uint64_t la, int set_bits) { return (la >> 2) & ((1ULL << set_bits) - 1); }

inline uint64_t tag_of(uint64_t la, int set_bits) { return (la >> (2 + set_bits)) & ((1ULL << 21) - 1); }

inline uint64_t la_of(uint64_t tag, uint64_t set, int slice, int set_bits) {
  uint64_t upper = (tag << (2 + set_bits)) | ((set & ((1ULL << set_bits) - 1)) << 2);
  return upper | static_cast<uint64_t>((slice ^ fold_slice(upper)) & 3);
}

// TAG ENTRY FIELDS
enum LineState : int { kStateI = 0, kStateP = 1, kStateC = 2, kStateD = 3 };
inline int entry_state(uint64_t word) { return static_cast<int>((word >> 18) & 3); }
inline int entry_part(uint64_t word) { return static_cast<int>((word >> 4) & 31); }
inline int entry_rrpv(uint64_t word) { return static_cast<int>((word >> 2) & 3); }
inline bool entry_disabled(uint64_t word) { return ((word >> 1) & 1) != 0; }
inline bool entry_owner(uint64_t word) { return ((word >> 9) & 1) != 0; }
inline uint32_t entry_sharers(uint64_t word) { return static_cast<uint32_t>((word >> 10) & 0xFF); }
inline uint64_t entry_tag(uint64_t word) { return (word >> 20) & ((1ULL << 21) - 1); }
inline bool entry_counts(uint64_t word) { return !entry_disabled(word) && entry_state(word) != kStateI; }

// RANDOM
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed * 0x9E3779B97F4A7C15ULL + 0x1234567ULL) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n == 0 ? 0 : next() % n; }
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint64_t>(hi - lo + 1))); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// Initial memory contents, a fixed function of the byte address.
inline uint8_t init_byte(uint64_t addr) {
  uint64_t z = (addr >> 3) * 0x9E3779B97F4A7C15ULL + 0x5851F42D4C957F2DULL;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  z ^= z >> 31;
  return static_cast<uint8_t>(z >> (8 * (addr & 7)));
}

// ERROR REPORTING
class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }
  uint64_t cycle = 0;
  int errors = 0;
  int max_print = 20;
  std::string first;
  void error(const char* fmt, ...) {
    char buf[1024];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof(buf), fmt, ap);
    va_end(ap);
    if (errors == 0) first = buf;
    if (errors < max_print) std::printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle), buf);
    errors++;
  }
  void info(const char* fmt, ...) {
    char buf[1024];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof(buf), fmt, ap);
    va_end(ap);
    std::printf("@%llu: %s\n", static_cast<unsigned long long>(cycle), buf);
  }
};

}  // namespace ia
