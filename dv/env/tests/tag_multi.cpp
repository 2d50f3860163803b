#include <cstdio>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

// Several entries of one tag row damaged at once are found by one lookup. Each damaged entry is logged, its way
// disabled and its partition's counter decremented, as for a single one.
void test_tag_multi_uncorr(Tb& tb) {
  if (!bring_up(tb)) return;
  const int slice = 3;
  const int damaged_per_set[] = {2, 5, 15};
  uint32_t logged = 0;
  for (int k = 0; k < 3 && !tb.stop; k++) {
    const uint64_t set = 60 + 7 * static_cast<uint64_t>(k);
    auto lines = set_lines(tb, slice, set, kNumWays, 0x4400 + 0x40 * static_cast<uint64_t>(k));
    for (uint64_t line : lines) read_line(tb, k, line);
    tb.steps(100);
    auto before = read_occupancy(tb);
    int keep = tb.find_way(lines[0]);
    auto row = tb.tag_row(slice, set);
    int count = 0;
    for (int w = 0; w < kNumWays && count < damaged_per_set[k]; w++) {
      if (w == keep || !entry_counts(row[w])) continue;
      tb.tag_flip(slice, set, w, 24);
      tb.tag_flip(slice, set, w, 33);
      count++;
    }
    read_line(tb, 4, lines[0]);
    tb.steps(200);
    logged += static_cast<uint32_t>(count);
    auto after = read_occupancy(tb);
    row = tb.tag_row(slice, set);
    int disabled = 0;
    for (uint64_t word : row) disabled += entry_disabled(word);
    uint32_t uncorr = err_count(tb, IA_LLC_ERR_TAG_UNCORR);
    std::printf("tag_multi_uncorr: %d entries damaged, %d ways disabled, OCC[0] %u to %u, ErrTagUncorr %u\n", count,
                disabled, before[0], after[0], uncorr);
    if (disabled != count) Log::get().error("%d ways disabled after %d entries of one row were damaged", disabled, count);
    if (before[0] - after[0] != static_cast<uint32_t>(count)) {
      Log::get().error("OCC[0] fell by %u after %d entries of one row were damaged", before[0] - after[0], count);
    }
    if (uncorr != logged) Log::get().error("ErrTagUncorr count %u, expected %u", uncorr, logged);
    compare_recount(tb, "after several damaged entries in one row");
    tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
  }
}

const TestTable kTests = {
    {"tag_multi_uncorr", test_tag_multi_uncorr},
};

}  // namespace
}  // namespace ia
