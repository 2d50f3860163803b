#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <unordered_set>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_part_regs.h"
#include "ia_tb.h"
#include "ia_test_util.h"

namespace ia {

// LINE ACCESSES OF A BURST
// One access per line the burst touches, and one per beat of a FIXED burst. The second value is set for an access
// that writes all 64 bytes of its line.
inline std::vector<std::pair<uint64_t, bool>> line_accesses(const AxiBurst& b, const BuildCfg& build) {
  std::vector<std::pair<uint64_t, bool>> out;
  std::vector<uint64_t> covered;
  for (int n = 0; n < b.beats(); n++) {
    uint64_t line = (b.beat_addr(n) & build.pa_mask()) >> 6;
    size_t k = out.size();
    if (b.burst != kFixed) {
      for (size_t i = 0; i < out.size(); i++) {
        if (out[i].first == line) k = i;
      }
    }
    if (k == out.size()) {
      out.push_back({line, false});
      covered.push_back(0);
    }
    if (!b.write) continue;
    int lo, hi;
    uint64_t bus;
    b.lanes(n, &lo, &hi, &bus);
    for (int lane = lo; lane <= hi; lane++) {
      if ((b.wstrb[n] >> lane) & 1U) covered[k] |= 1ULL << ((bus & 32) + static_cast<uint64_t>(lane));
    }
  }
  for (size_t k = 0; k < out.size(); k++) out[k].second = covered[k] == ~0ULL;
  return out;
}

// REQUEST TALLY
// Counts the line accesses handed to the clients and the host requests granted, by the partition field they carry.
// The queue table and the agent map are read over APB when the counts are compared, so a test may set them first.
class CountTally {
 public:
  explicit CountTally(Tb& tb) : tb_(tb) {
    for (int p = 0; p < kNumPorts; p++) {
      tb.client[p]->on_push = [this](int port, const AxiBurst& b) { add_burst(port, b); };
    }
    tb.host.on_grant = [this](int agent, uint64_t line) {
      agent_[agent]++;
      lines_.insert(tb_.golden.mask(line << 6) >> 6);
    };
  }
  ~CountTally() {
    for (auto& c : tb_.client) c->on_push = nullptr;
    tb_.host.on_grant = nullptr;
  }

  // Compares HIT + MISS of every partition with the requests of that partition, a sum that does not depend on the
  // order in which accesses to one line were placed. Every line first touched since reset was a miss, so the misses
  // are at least the distinct lines. With the quota registers at their reset values no partition is ever at its
  // maximum or protected, so WtAtMax and QUOTA_OVERRIDE stay zero, and WtNoWay is bounded by the stashes.
  bool check(const char* name, bool default_quotas) {
    if (!kHaveCounters) {
      Log::get().error("%s: the event counters are not in the register header", name);
      return false;
    }
    // every partition is reported, not only the first that differs
    tb_.keep_going = true;
    std::array<uint64_t, kNumParts> requests{};
    std::array<uint64_t, kNumParts> stashes{};
    requests = direct_;
    stashes = direct_stash_;
    for (uint32_t q = 0; q < IA_LLC_QUEUES; q++) {
      if (queue_[q] == 0) continue;
      int part = static_cast<int>(tb_.apb_read(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(q))) &
                                  IA_LLC_QUEUE_PART_MASK);
      requests[part] += queue_[q];
      stashes[part] += queue_stash_[q];
    }
    for (int a = 0; a < kNumAgents; a++) {
      if (agent_[a] == 0) continue;
      int part = static_cast<int>(tb_.apb_read(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a))) &
                                  IA_LLC_AGENT_PART_MASK);
      requests[part] += agent_[a];
    }

    uint64_t total_requests = 0, total_hits = 0, total_misses = 0, total_no_way = 0;
    int wrong = 0;
    for (int part = 0; part < kNumParts && !tb_.stop; part++) {
      uint64_t hits = read_counter(tb_, kCountHit, part);
      uint64_t misses = read_counter(tb_, kCountMiss, part);
      uint64_t at_max = read_counter(tb_, kCountStashAtMax, part);
      uint64_t no_way = read_counter(tb_, kCountStashNoWay, part);
      uint64_t override_count = read_counter(tb_, kCountOverride, part);
      total_requests += requests[part];
      total_hits += hits;
      total_misses += misses;
      total_no_way += no_way;
      if (hits + misses != requests[part]) {
        wrong++;
        Log::get().error("%s: partition %d counted %llu hits and %llu misses, %llu in all, for %llu requests", name,
                         part, ull(hits), ull(misses), ull(hits + misses), ull(requests[part]));
      }
      if (no_way > stashes[part]) {
        wrong++;
        Log::get().error("%s: partition %d counted %llu stash write-throughs for lack of a way, but had only %llu "
                         "stashes", name, part, ull(no_way), ull(stashes[part]));
      }
      if (default_quotas && (at_max != 0 || override_count != 0)) {
        wrong++;
        Log::get().error("%s: partition %d counted %llu write-throughs at its maximum and %llu quota overrides with "
                         "the quotas at their reset values", name, part, ull(at_max), ull(override_count));
      }
    }
    if (total_misses < lines_.size()) {
      wrong++;
      Log::get().error("%s: %llu misses counted, fewer than the %llu distinct lines accessed since reset", name,
                       ull(total_misses), ull(lines_.size()));
    }
    std::printf("%s: counters %llu requests, %llu hits, %llu misses, %llu distinct lines, %llu stash write-throughs "
                "for lack of a way\n",
                name, ull(total_requests), ull(total_hits), ull(total_misses), ull(lines_.size()), ull(total_no_way));
    bool occupancy = compare_recount(tb_, name);
    return wrong == 0 && occupancy;
  }

 private:
  static unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

  void add_burst(int port, const AxiBurst& b) {
    bool direct = (b.user >> kUserDirectBit) & 1;
    bool stash = b.write && port < 2 && ((b.user >> kUserStashBit) & 1);
    for (const auto& [line, full] : line_accesses(b, tb_.build)) {
      lines_.insert(line);
      uint64_t& count = direct ? direct_[b.user & 31] : queue_[b.user & 0xFF];
      count++;
      if (stash && full) (direct ? direct_stash_[b.user & 31] : queue_stash_[b.user & 0xFF])++;
    }
  }

  Tb& tb_;
  std::array<uint64_t, kNumParts> direct_{};
  std::array<uint64_t, kNumParts> direct_stash_{};
  std::array<uint64_t, IA_LLC_QUEUES> queue_{};
  std::array<uint64_t, IA_LLC_QUEUES> queue_stash_{};
  std::array<uint64_t, kNumAgents> agent_{};
  std::unordered_set<uint64_t> lines_;
};

}  // namespace ia
