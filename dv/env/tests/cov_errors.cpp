#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

constexpr uint32_t kCountMax = IA_LLC_ERR_COUNT_MASK;

// TESTS
// The patrol scrubber logs one TAG_CORR event for each damaged entry of the sets it reads, so four rounds of a
// single-bit flip in every tag entry of every slice give 0x10000 events. The count must stop at 0xFFFF
// and restart from zero after a clear, and the events raise no interrupt, which is disabled for them at reset.
void test_cov_err_count_saturate(Tb& tb) {
  if (!bring_up(tb)) return;
  set_scrub(tb, false, 1024);
  clear_error_log(tb);
  tb.irq_seen = false;

  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t per_round = sets * kNumWays * kNumSlices;
  constexpr int kRounds = 4;
  // corrected entries are written back, so each round ends with the words the tags held at the start
  std::vector<std::array<uint64_t, kNumWays>> clean;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (uint64_t set = 0; set < sets; set++) clean.push_back(tb.tag_row(slice, set));
  }
  auto all_clean = [&]() {
    size_t row = 0;
    for (int slice = 0; slice < kNumSlices; slice++) {
      for (uint64_t set = 0; set < sets; set++) {
        if (tb.tag_row(slice, set) != clean[row++]) return false;
      }
    }
    return true;
  };
  uint64_t events = 0;
  for (int round = 0; round < kRounds && !tb.stop; round++) {
    set_scrub(tb, false, 1);
    for (int slice = 0; slice < kNumSlices; slice++) {
      for (uint64_t set = 0; set < sets; set++) {
        for (int way = 0; way < kNumWays; way++) tb.tag_flip(slice, set, way, static_cast<int>(tb.rng.below(kTagWordBits)));
      }
    }
    events += per_round;
    set_scrub(tb, true, 1);
    // every slice visits all its sets within SetsPerSlice x (SCRUB_INTERVAL + 64) cycles
    uint64_t bound = sets * (1 + 64);
    uint64_t start = tb.cycle;
    uint32_t count = 0;
    uint32_t want = static_cast<uint32_t>(std::min<uint64_t>(events, kCountMax));
    // the count stops at 0xFFFF before the last round is done, so the round ends when every entry is clean
    bool done = false;
    while (!tb.stop && tb.cycle - start <= bound + 400) {
      tb.steps(200);
      count = err_count(tb, IA_LLC_ERR_TAG_CORR);
      if (count == want && all_clean()) {
        done = true;
        break;
      }
    }
    if (!done) {
      Log::get().error("round %d of %llu flipped entries: ERR_COUNT[TAG_CORR] reads %04x, expected %04x, and %s",
                       round, static_cast<unsigned long long>(events), count, want,
                       all_clean() ? "every entry is clean" : "some entries were not rewritten within the bound");
      return;
    }
  }
  set_scrub(tb, false, 1024);
  if (events >= kCountMax) tb.cover.hit("error.count_saturated");
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != (1u << IA_LLC_ERR_TAG_CORR)) Log::get().error("ERR_STATUS reads %08x after correctable tag errors", status);

  // a clear, one more event, then writes whose strobes miss and hit the count bytes
  tb.apb_write(static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_TAG_CORR)), 0);
  tb.tag_flip(2, 7, 3, 5);
  set_scrub(tb, true, 1);
  tb.steps(sets * 2 + 200);
  set_scrub(tb, false, 1024);
  uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != 1) Log::get().error("ERR_COUNT[TAG_CORR] reads %u after a clear and one damaged entry, expected 1", count);
  bool slverr = false;
  tb.apb(true, static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_TAG_CORR)), 0xFFFFFFFFu, nullptr, &slverr, 0xC);
  count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (slverr || count != 1) {
    Log::get().error("ERR_COUNT[TAG_CORR] reads %u after a write with PSTRB 1100 (PSLVERR %d), expected 1 kept", count,
                     slverr);
  }
  tb.apb(true, static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_TAG_CORR)), 0, nullptr, &slverr, 0x2);
  count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != 0) Log::get().error("ERR_COUNT[TAG_CORR] reads %u after a write with PSTRB 0010, expected 0", count);
  if (tb.irq_seen || tb.irq_level()) {
    Log::get().error("irq_o rose for correctable tag errors, whose interrupt is disabled at reset");
  }

  // the corrected tags still serve traffic
  for (int port = 0; port < kNumPorts; port++) write_line(tb, port, 0x5000 + static_cast<uint64_t>(port) * 9, 0);
  for (int port = 0; port < kNumPorts; port++) read_line(tb, (port + 3) % kNumPorts, 0x5000 + static_cast<uint64_t>(port) * 9);
}

const TestTable kTests = {
    {"cov_err_count_saturate", test_cov_err_count_saturate},
};

}  // namespace
}  // namespace ia
