#pragma once

#include <cstdint>

#include "ia_llc_regs.h"
#include "ia_tb.h"

namespace ia {

// QUOTA AND COUNTER REGISTERS
// Until the register header defines them, every access reports an error, so a test that needs them fails rather
// than passing on default values.
#if defined(IA_LLC_QUOTA_MIN_OFFSET) && defined(IA_LLC_QUOTA_MAX_OFFSET)
constexpr bool kHaveQuotaRegs = true;
#else
constexpr bool kHaveQuotaRegs = false;
#endif

#if defined(IA_LLC_CNT_LO_OFFSET) && defined(IA_LLC_CNT_HI_OFFSET)
constexpr bool kHaveCounters = true;
#else
constexpr bool kHaveCounters = false;
#endif

inline void write_quota(Tb& tb, int part, uint32_t min_lines, uint32_t max_lines) {
#if defined(IA_LLC_QUOTA_MIN_OFFSET) && defined(IA_LLC_QUOTA_MAX_OFFSET)
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUOTA_MIN_OFFSET(part)), min_lines);
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUOTA_MAX_OFFSET(part)), max_lines);
#else
  (void)tb;
  Log::get().error("quota registers of partition %d (min %u, max %u lines) are not in the register header", part,
                   min_lines, max_lines);
#endif
}

// Event counter of one kind and partition, 48 bits read as LO and then HI.
inline uint64_t read_counter(Tb& tb, uint32_t kind, int part) {
#if defined(IA_LLC_CNT_LO_OFFSET) && defined(IA_LLC_CNT_HI_OFFSET)
  uint64_t lo = tb.apb_read(static_cast<uint16_t>(IA_LLC_CNT_LO_OFFSET(kind, part)));
  uint64_t hi = tb.apb_read(static_cast<uint16_t>(IA_LLC_CNT_HI_OFFSET(kind, part))) & IA_LLC_CNT_HI_MASK;
  return (hi << 32) | lo;
#else
  (void)tb;
  Log::get().error("event counter %u of partition %d is not in the register header", kind, part);
  return 0;
#endif
}

// COUNTER KINDS
#if defined(IA_LLC_CNT_HIT)
constexpr uint32_t kCountHit = IA_LLC_CNT_HIT;
constexpr uint32_t kCountMiss = IA_LLC_CNT_MISS;
constexpr uint32_t kCountStashAtMax = IA_LLC_CNT_STASH_WT_AT_MAX;
constexpr uint32_t kCountStashNoWay = IA_LLC_CNT_STASH_WT_NO_WAY;
constexpr uint32_t kCountOverride = IA_LLC_CNT_QUOTA_OVERRIDE;
#else
constexpr uint32_t kCountHit = 0;
constexpr uint32_t kCountMiss = 1;
constexpr uint32_t kCountStashAtMax = 2;
constexpr uint32_t kCountStashNoWay = 3;
constexpr uint32_t kCountOverride = 4;
#endif

inline uint64_t read_hits(Tb& tb, int part) { return read_counter(tb, kCountHit, part); }
inline uint64_t read_misses(Tb& tb, int part) { return read_counter(tb, kCountMiss, part); }

// Stash write-throughs of one partition by reason: 1 at its maximum with none of its lines in the set, 2 no eligible
// way.
inline uint64_t read_stash_write_through(Tb& tb, int reason, int part) {
  return read_counter(tb, reason == 1 ? kCountStashAtMax : kCountStashNoWay, part);
}

inline uint64_t read_quota_override(Tb& tb) {
  uint64_t total = 0;
  for (int part = 0; part < kNumParts; part++) total += read_counter(tb, kCountOverride, part);
  return total;
}

// Guard band of the quota rules, in lines: how far a total may pass its maximum, and the margin above a minimum
// within which a partition is protected.
#if defined(IA_LLC_QUOTA_GUARD_LINES)
constexpr uint32_t kQuotaGuard = IA_LLC_QUOTA_GUARD_LINES;
#else
constexpr uint32_t kQuotaGuard = 7;
#endif

}  // namespace ia
