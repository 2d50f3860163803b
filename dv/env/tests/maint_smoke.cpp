#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

constexpr uint64_t kMaintLimit = 100000;

// Starts one operation through the registers and polls MAINT_STATUS until
// DONE; returns the cycles from the start write to DONE, 0 on a failure.
uint64_t run_maint(Tb& tb, uint32_t op, bool by_part, uint32_t part, uint64_t first, uint64_t last,
                   const char* what) {
  tb.apb_write(IA_LLC_MAINT_FIRST_LO_OFFSET, static_cast<uint32_t>(first << 6));
  tb.apb_write(IA_LLC_MAINT_FIRST_HI_OFFSET, static_cast<uint32_t>(first >> 26) & 0xFF);
  tb.apb_write(IA_LLC_MAINT_LAST_LO_OFFSET, static_cast<uint32_t>(last << 6));
  tb.apb_write(IA_LLC_MAINT_LAST_HI_OFFSET, static_cast<uint32_t>(last >> 26) & 0xFF);
  uint32_t ctrl = (op << IA_LLC_MAINT_CTRL_OP_SHIFT) | (part << IA_LLC_MAINT_CTRL_PART_SHIFT) |
                  IA_LLC_MAINT_CTRL_START_MASK;
  if (by_part) ctrl |= IA_LLC_MAINT_CTRL_BY_PART_MASK;
  uint64_t start = tb.cycle;
  tb.apb_write(IA_LLC_MAINT_CTRL_OFFSET, ctrl);
  uint32_t status = 0;
  while (!tb.stop && tb.cycle - start < kMaintLimit) {
    status = tb.apb_read(IA_LLC_MAINT_STATUS_OFFSET);
    if (status & (IA_LLC_MAINT_STATUS_DONE_MASK | IA_LLC_MAINT_STATUS_REFUSED_MASK)) break;
    tb.steps(8);
  }
  uint64_t cycles = tb.cycle - start;
  if (status & IA_LLC_MAINT_STATUS_REFUSED_MASK) {
    Log::get().error("maint_smoke: %s refused with reason %u", what,
                     reg_field(status, IA_LLC_MAINT_STATUS_REASON_MASK, IA_LLC_MAINT_STATUS_REASON_SHIFT));
    return 0;
  }
  if (!(status & IA_LLC_MAINT_STATUS_DONE_MASK)) {
    Log::get().error("maint_smoke: %s not done after %llu cycles", what, static_cast<unsigned long long>(cycles));
    return 0;
  }
  tb.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK);
  std::printf("maint_smoke: %s done after %llu cycles\n", what, static_cast<unsigned long long>(cycles));
  return cycles;
}

// TESTS
// Full-line writes to lines of every slice, a clean of their range, a
// second clean that finds them clean, then a clean and invalidate of the
// whole address space, after which every line is read from memory again.
void test_maint_smoke(Tb& tb) {
  if (!bring_up(tb)) return;
  constexpr uint64_t kBase = 0x18000;
  constexpr int kLines = 48;
  std::vector<uint64_t> lines;
  std::vector<AxiBurst> written;
  for (int i = 0; i < kLines; i++) {
    uint64_t line = kBase + static_cast<uint64_t>(i) * 3;
    AxiBurst b = tb.traffic.full_line(true, line, i & 0xF);
    tb.client[i % kNumPorts]->push(b);
    lines.push_back(line);
    written.push_back(b);
  }
  tb.drain(20000);
  if (tb.stop) return;

  std::vector<uint32_t> writes_before;
  for (uint64_t line : lines) writes_before.push_back(tb.store.line(line << 6).writes);
  if (!run_maint(tb, IA_LLC_MAINT_OP_CLEAN, false, 0, kBase, lines.back(), "clean of the written lines")) return;
  for (int i = 0; i < kLines; i++) {
    const Golden::BaseLine& stored = tb.store.line(lines[i] << 6);
    if (stored.writes != writes_before[i] + 1) {
      Log::get().error("maint_smoke: line %llx written %u times by the clean, expected once",
                       static_cast<unsigned long long>(lines[i]), stored.writes - writes_before[i]);
    }
    for (int byte = 0; byte < kLineBytes; byte++) {
      uint8_t expect = written[i].wdata[byte / kBeatBytes][byte % kBeatBytes];
      if (stored.data[byte] != expect) {
        Log::get().error("maint_smoke: line %llx byte %d in memory is %02x, written %02x",
                         static_cast<unsigned long long>(lines[i]), byte, stored.data[byte], expect);
        break;
      }
    }
  }

  writes_before.clear();
  for (uint64_t line : lines) writes_before.push_back(tb.store.line(line << 6).writes);
  if (!run_maint(tb, IA_LLC_MAINT_OP_CLEAN, false, 0, kBase, lines.back(), "second clean")) return;
  for (int i = 0; i < kLines; i++) {
    if (tb.store.line(lines[i] << 6).writes != writes_before[i]) {
      Log::get().error("maint_smoke: clean line %llx written again", static_cast<unsigned long long>(lines[i]));
    }
  }

  if (!run_maint(tb, IA_LLC_MAINT_OP_CLEAN_INV, false, 0, 0, (1ULL << 34) - 1, "clean and invalidate of everything")) {
    return;
  }
  std::array<uint32_t, 32> zero{};
  check_occupancy(tb, zero);
  std::array<uint32_t, kNumParts> recount = tb.recount_occupancy();
  for (int part = 0; part < kNumParts; part++) {
    if (recount[part] != 0) Log::get().error("maint_smoke: partition %d still holds %u lines", part, recount[part]);
  }
  std::vector<uint32_t> reads_before;
  for (uint64_t line : lines) reads_before.push_back(tb.store.line(line << 6).reads);
  for (int i = 0; i < kLines; i++) tb.client[(i + 3) % kNumPorts]->push(tb.traffic.full_line(false, lines[i], 1));
  tb.drain(20000);
  for (int i = 0; i < kLines; i++) {
    if (tb.store.line(lines[i] << 6).reads == reads_before[i]) {
      Log::get().error("maint_smoke: line %llx still cached after clean and invalidate",
                       static_cast<unsigned long long>(lines[i]));
    }
  }
}

const TestTable kTests = {
    {"maint_smoke", test_maint_smoke},
};

}  // namespace
}  // namespace ia
