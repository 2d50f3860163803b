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

#if defined(IA_LLC_HIT_COUNT_OFFSET) && defined(IA_LLC_MISS_COUNT_OFFSET)
constexpr bool kHaveHitCounters = true;
#else
constexpr bool kHaveHitCounters = false;
#endif

#if defined(IA_LLC_STASH_WT_AT_MAX_OFFSET) && defined(IA_LLC_STASH_WT_NO_WAY_OFFSET)
constexpr bool kHaveStashCounters = true;
#else
constexpr bool kHaveStashCounters = false;
#endif

#if defined(IA_LLC_QUOTA_OVERRIDE_OFFSET)
constexpr bool kHaveOverrideCounter = true;
#else
constexpr bool kHaveOverrideCounter = false;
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

inline uint32_t read_hits(Tb& tb, int part) {
#if defined(IA_LLC_HIT_COUNT_OFFSET)
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_HIT_COUNT_OFFSET(part)));
#else
  (void)tb;
  Log::get().error("hit counter of partition %d is not in the register header", part);
  return 0;
#endif
}

inline uint32_t read_misses(Tb& tb, int part) {
#if defined(IA_LLC_MISS_COUNT_OFFSET)
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_MISS_COUNT_OFFSET(part)));
#else
  (void)tb;
  Log::get().error("miss counter of partition %d is not in the register header", part);
  return 0;
#endif
}

// Stash write-throughs by reason: 1 partition at its maximum with none of its lines in the set, 2 no eligible way.
inline uint32_t read_stash_write_through(Tb& tb, int reason) {
#if defined(IA_LLC_STASH_WT_AT_MAX_OFFSET) && defined(IA_LLC_STASH_WT_NO_WAY_OFFSET)
  return tb.apb_read(static_cast<uint16_t>(reason == 1 ? IA_LLC_STASH_WT_AT_MAX_OFFSET : IA_LLC_STASH_WT_NO_WAY_OFFSET));
#else
  (void)tb;
  Log::get().error("stash write-through counter of reason %d is not in the register header", reason);
  return 0;
#endif
}

inline uint32_t read_quota_override(Tb& tb) {
#if defined(IA_LLC_QUOTA_OVERRIDE_OFFSET)
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_QUOTA_OVERRIDE_OFFSET));
#else
  (void)tb;
  Log::get().error("quota override counter is not in the register header");
  return 0;
#endif
}

// Guard band of the quota unit, in lines: how far a total may pass its maximum, and the margin above a
// minimum within which a partition is protected.
#if defined(IA_LLC_QUOTA_GUARD_LINES)
constexpr uint32_t kQuotaGuard = IA_LLC_QUOTA_GUARD_LINES;
#else
constexpr uint32_t kQuotaGuard = 11;
#endif

}  // namespace ia
