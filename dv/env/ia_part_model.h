#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "ia_common.h"

namespace ia {

// Partition, replacement and counter reference model of the interface specification, sections Caching,
// replacement and partitions, and Stash.
//
// A hit is a line access whose line is resident (pending, clean or dirty) at its order point, and a miss is any
// other line access. Each is counted once for the partition of the request (AxUSER or the queue table), not for
// the partition of the line. A FIXED burst makes one access per beat. The model is exact only while accesses to
// one line do not overlap, because it places them in the order the test hands them over. Tests arrange that.
//
// Occupancy counts every resident way for the partition that allocated it, or for the partition of the first read
// that moved a stashed line to itself. Victims follow the class order of the
// specification (invalid ways while below the maximum, ways of partitions over their maximum, the rest). Within a
// class the re-reference value and way number decide, which the model does not track, so a choice between
// partitions within one class makes the victim ambiguous and is recorded as such.
class PartModel {
 public:
  static constexpr uint32_t kQuotaMaxReset = 131072;

  enum class Kind { kRead, kWrite, kPartialWrite, kStash };
  enum class Outcome { kHit, kAllocate, kWriteThrough, kReadAround };
  enum class Reason { kNone, kAtMax, kNoWay };

  struct Result {
    Outcome outcome = Outcome::kHit;
    Reason reason = Reason::kNone;
    int victim_part = -1;   // partition that lost a line, -1 for none
    bool ambiguous = false; // the victim's partition depends on state the model does not keep
  };

  explicit PartModel(const BuildCfg& build);

  void reset();
  void set_quota(int part, uint32_t min_lines, uint32_t max_lines);
  void set_guard_band(uint32_t lines) { guard_ = lines; }

  // One line access in the slice order.
  Result access(uint64_t line, int part, Kind kind);

  bool at_max(int part) const { return total_[part] >= max_[part]; }
  bool protect(int part) const { return min_[part] != 0 && total_[part] <= min_[part] + guard_; }
  bool resident(uint64_t line) const;
  int lines_in_set(uint64_t line, int part) const;

  std::array<uint64_t, kNumParts> hits{};
  std::array<uint64_t, kNumParts> misses{};
  std::array<uint64_t, 3> stash_write_through{};  // by Reason
  uint64_t ambiguous_victims = 0;
  const std::array<int64_t, kNumParts>& occupancy() const { return total_; }

 private:
  struct Way {
    uint64_t line;
    int part;
    bool stashed;  // stashed and not yet read
  };
  uint64_t key(uint64_t line) const;
  uint64_t set_key(uint64_t line) const;

  const BuildCfg& build_;
  std::map<uint64_t, std::vector<Way>> sets_;
  std::array<int64_t, kNumParts> total_{};
  std::array<uint32_t, kNumParts> min_{};
  std::array<uint32_t, kNumParts> max_{};
  uint32_t guard_ = 0;
};

}  // namespace ia
