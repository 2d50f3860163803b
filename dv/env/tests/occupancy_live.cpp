#include <array>
#include <cstdio>
#include <vector>

#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

struct Limit {
  int part;
  uint32_t min_lines;
  uint32_t max_lines;
};

// Two partitions with a maximum, two with a minimum, one with both, and one left at the reset values. The stash
// partition receives headers that the reads of ports 4 to 7 move to their own partitions.
constexpr std::array<Limit, 6> kLimits = {{{3, 0, 300}, {5, 0, 90}, {7, 400, PartModel::kQuotaMaxReset},
                                           {11, 120, 700}, {14, 0, PartModel::kQuotaMaxReset},
                                           {20, 0, 500}}};
constexpr int kStashPart = 20;

struct LiveCfg {
  const char* name;
  int pauses;
  uint64_t run_cycles;  // traffic between pauses
  uint64_t region_lines;
};

// OCCUPANCY UNDER TRAFFIC
// The recount of the tags can only be compared with the occupancy registers when no tag write is on its way to the
// arrays, so traffic stops briefly many times and each pause is a quiet point. Between the pauses the registers are
// read while traffic runs and held to the bounds that hold at every instant: a maximum is passed by at most the
// guard band, and a partition that has reached its minimum stays at or above it under client traffic.
void run_live(Tb& tb, const LiveCfg& live) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 30;
  for (const Limit& limit : kLimits) write_quota(tb, limit.part, limit.min_lines, limit.max_lines);
  set_backpressure(tb, 0.9, 0.7);
  for (auto& m : tb.mem) {
    m->latency = 30;
    m->jitter = 20;
  }

  TrafficCfg cfg;
  cfg.region_lines = live.region_lines;
  cfg.p_far = 0.0;
  cfg.p_long = 0.0;
  cfg.p_stash = 0.3;
  cfg.p_full_line = 0.5;

  std::array<bool, kNumParts> reached{};
  std::array<uint32_t, kNumParts> peak{};
  uint64_t samples = 0, quiet_points = 0, disagreements = 0;
  for (int pause = 0; pause < live.pauses && !tb.stop; pause++) {
    uint64_t start = tb.cycle;
    while (!tb.stop && tb.cycle - start < live.run_cycles) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() >= 6) continue;
        bool write = p < 4 ? tb.rng.chance(0.6) : tb.rng.chance(0.2);
        AxiBurst b = tb.traffic.make(p, write, cfg);
        int stash = b.user & (1 << kUserStashBit);
        int part = (stash && p < 2) ? kStashPart : kLimits[tb.rng.below(kLimits.size())].part;
        b.user = stash | (1 << kUserDirectBit) | part;
        tb.client[p]->push(b);
      }
      tb.step();

      // LIVE BOUNDS
      if ((tb.cycle & 31) != 0) continue;
      const Limit& limit = kLimits[tb.rng.below(kLimits.size())];
      uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(limit.part))) & IA_LLC_OCC_MASK;
      samples++;
      if (occ > peak[limit.part]) peak[limit.part] = occ;
      if (occ > limit.max_lines + kQuotaGuard) {
        Log::get().error("%s: OCC[%d] reads %u under traffic, more than its maximum %u and the guard band", live.name,
                         limit.part, occ, limit.max_lines);
      }
      if (reached[limit.part] && occ < limit.min_lines) {
        Log::get().error("%s: OCC[%d] reads %u under client traffic after reaching its minimum %u", live.name,
                         limit.part, occ, limit.min_lines);
      }
      if (limit.min_lines != 0 && occ >= limit.min_lines) reached[limit.part] = true;
    }

    // QUIET POINT
    tb.drain(100000);
    quiet_points++;
    if (!compare_recount(tb, live.name)) disagreements++;
  }

  std::printf("%s: %llu quiet points, %llu with a disagreement, %llu occupancy reads under traffic\n", live.name,
              ull(quiet_points), ull(disagreements), ull(samples));
  for (const Limit& limit : kLimits) {
    std::printf("%s: partition %d min %u max %u, highest reading %u, minimum %s\n", live.name, limit.part,
                limit.min_lines, limit.max_lines, peak[limit.part], reached[limit.part] ? "reached" : "not reached");
  }
  // traffic minimums: the limits must have been reached, or the bounds checked nothing
  for (const Limit& limit : kLimits) {
    if (limit.max_lines < PartModel::kQuotaMaxReset && peak[limit.part] < limit.max_lines) {
      Log::get().error("%s: partition %d never reached its maximum %u (highest reading %u)", live.name, limit.part,
                       limit.max_lines, peak[limit.part]);
    }
    if (limit.min_lines != 0 && !reached[limit.part]) {
      Log::get().error("%s: partition %d never reached its minimum %u", live.name, limit.part, limit.min_lines);
    }
  }
  if (quiet_points == static_cast<uint64_t>(live.pauses)) tb.cover.hit("occupancy.recount_under_traffic");
}

void test_occupancy_live(Tb& tb) { run_live(tb, {"occupancy_live", 16, 1000, 24000}); }

const TestTable kTests = {
    {"occupancy_live", test_occupancy_live},
};

}  // namespace
}  // namespace ia
