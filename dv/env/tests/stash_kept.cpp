#include <cstdio>
#include <vector>

#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

constexpr int kHeader = 9;
constexpr int kReader = 12;
constexpr uint64_t kSpareBit = 1;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

int direct(int part) { return (1 << kUserDirectBit) | part; }

// Drives the block and the partition model through the same line accesses, one at a time, so that the model
// places them in the order the block does.
class StashBench {
 public:
  StashBench(Tb& tb, const char* name) : tb_(tb), name_(name), model_(tb.build) {
    model_.set_guard_band(kQuotaGuard);
  }

  void quota(int part, uint32_t min_lines, uint32_t max_lines) {
    write_quota(tb_, part, min_lines, max_lines);
    model_.set_quota(part, min_lines, max_lines);
    tb_.steps(4);
  }

  void stash(uint64_t line, int part) {
    tb_.client[0]->push(tb_.traffic.full_line(true, line, 1, (1 << kUserStashBit) | direct(part)));
    settle();
    model_.access(line, part, PartModel::Kind::kStash);
  }

  void read(uint64_t line, int part) {
    tb_.client[4]->push(tb_.traffic.full_line(false, line, 2, direct(part)));
    settle();
    model_.access(line, part, PartModel::Kind::kRead);
  }

  // Tag entry of a resident line, checked for its partition, its spare bit and its re-reference value.
  void expect_entry(const char* step, uint64_t line, int part, bool spare, int rrpv) {
    uint64_t word = 0;
    if (tb_.find_way(line, &word) < 0) {
      Log::get().error("%s: %s: line %09llx is not resident", name_, step, ull(line));
      return;
    }
    bool got_spare = (word & kSpareBit) != 0;
    if (entry_part(word) != part || got_spare != spare || entry_rrpv(word) != rrpv) {
      Log::get().error("%s: %s: line %09llx has partition %d, spare bit %d and re-reference value %d, expected %d, %d "
                       "and %d",
                       name_, step, ull(line), entry_part(word), got_spare, entry_rrpv(word), part, spare, rrpv);
    }
  }

  // Occupancy registers and the backdoor recount of the tags against the model, for every partition.
  void expect_occupancy(const char* step) {
    auto regs = read_occupancy(tb_);
    for (int part = 0; part < kNumParts; part++) {
      if (static_cast<int64_t>(regs[part]) != model_.occupancy()[part]) {
        Log::get().error("%s: %s: OCC[%d] reads %u, the model holds %lld lines", name_, step, part, regs[part],
                         static_cast<long long>(model_.occupancy()[part]));
      }
    }
    compare_recount(tb_, step);
  }

  // Hits and misses of the directed accesses, which never overlap, so the counts are exact.
  void expect_counters() {
    for (int part : {kHeader, kReader}) {
      uint64_t hits = read_hits(tb_, part);
      uint64_t misses = read_misses(tb_, part);
      std::printf("%s: partition %d counted %llu hits and %llu misses, model %llu and %llu\n", name_, part, ull(hits),
                  ull(misses), ull(model_.hits[part]), ull(model_.misses[part]));
      if (hits != model_.hits[part] || misses != model_.misses[part]) {
        Log::get().error("%s: partition %d counted %llu hits and %llu misses, the model %llu and %llu", name_, part,
                         ull(hits), ull(misses), ull(model_.hits[part]), ull(model_.misses[part]));
      }
    }
  }

  PartModel& model() { return model_; }

 private:
  void settle() {
    tb_.drain(20000);
    // the quota flags follow a counter change one cycle later, and tag writes wait in a buffer
    tb_.steps(40);
  }

  Tb& tb_;
  const char* name_;
  PartModel model_;
};

// The model's total, checked before the step that relies on it, so that a wrong setup is told apart from a wrong
// result.
void expect_total(Tb& tb, StashBench& bench, int part, uint32_t lines, const char* step) {
  uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
  if (bench.model().occupancy()[part] != static_cast<int64_t>(lines) || occ != lines) {
    Log::get().error("%s: partition %d holds %u lines by OCC and %lld by the model, the test needs %u", step, part, occ,
                     static_cast<long long>(bench.model().occupancy()[part]), lines);
  }
}

// One line in each of several sets of every slice, away from the sets of the other group.
std::vector<uint64_t> spread_lines(const Tb& tb, int count, uint64_t first_set, uint64_t tag) {
  std::vector<uint64_t> lines;
  for (int n = 0; n < count; n++) {
    uint64_t set = (first_set + static_cast<uint64_t>(n / kNumSlices)) % static_cast<uint64_t>(tb.build.sets_per_slice);
    lines.push_back(set_lines(tb, n % kNumSlices, set, 1, tag).front());
  }
  return lines;
}

// READER AT ITS MAXIMUM
// A first read by a partition at its maximum leaves the header where it is, and a first read by the same partition
// one line below its maximum moves the next header. A second read never moves a line.
void test_stash_kept_at_max(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  StashBench bench(tb, "stash_kept_at_max");
  const uint32_t kMax = 8;
  bench.quota(kReader, 0, kMax);

  auto own = spread_lines(tb, static_cast<int>(kMax), 20, 0x30);
  auto headers = spread_lines(tb, 4, 60, 0x50);
  for (uint64_t line : own) bench.read(line, kReader);
  for (uint64_t line : headers) bench.stash(line, kHeader);
  expect_total(tb, bench, kReader, kMax, "reader filled to its maximum");
  bench.expect_entry("after the stash", headers[0], kHeader, true, 1);
  bench.expect_occupancy("stash_kept_at_max: reader at its maximum");

  // at the maximum: the read clears the mark and ages the line, and the line stays a header
  bench.read(headers[0], kReader);
  bench.expect_entry("first read at the maximum", headers[0], kHeader, false, 3);
  bench.expect_occupancy("stash_kept_at_max: after the first read at the maximum");
  tb.cover.hit("stash.first_read_kept_at_max");

  // one line below the maximum: the next header moves, and both counters change
  bench.quota(kReader, 0, kMax + 1);
  bench.read(headers[1], kReader);
  bench.expect_entry("first read below the maximum", headers[1], kReader, false, 3);
  expect_total(tb, bench, kReader, kMax + 1, "reader after one header moved");
  bench.expect_occupancy("stash_kept_at_max: after a header moved");

  // the reader is at its maximum again, exactly, so the third header stays
  bench.read(headers[2], kReader);
  bench.expect_entry("first read at the maximum again", headers[2], kHeader, false, 3);

  // a second read of the kept header, with room, hits as any line and stays
  bench.quota(kReader, 0, PartModel::kQuotaMaxReset);
  bench.read(headers[0], kReader);
  bench.expect_entry("second read with room", headers[0], kHeader, false, 0);
  bench.expect_occupancy("stash_kept_at_max: after a second read");
  bench.expect_counters();
}

// HEADER PARTITION PROTECTED
// The header partition holds its minimum plus the guard band or less, so no first read moves a header. One more
// stash takes it past the band and the next first read moves a header, which brings it back into the band.
void test_stash_kept_protected(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  StashBench bench(tb, "stash_kept_protected");
  const uint32_t kMin = 4;
  const uint32_t kBand = kMin + kQuotaGuard;
  bench.quota(kHeader, kMin, PartModel::kQuotaMaxReset);

  auto headers = spread_lines(tb, static_cast<int>(kBand) + 3, 80, 0x60);
  for (uint32_t n = 0; n < kBand; n++) bench.stash(headers[n], kHeader);
  expect_total(tb, bench, kHeader, kBand, "headers at the top of the guard band");
  bench.expect_occupancy("stash_kept_protected: header partition protected");

  bench.read(headers[0], kReader);
  bench.expect_entry("first read of a protected header", headers[0], kHeader, false, 3);
  bench.expect_occupancy("stash_kept_protected: after the first read of a protected header");
  tb.cover.hit("stash.first_read_kept_protected");

  // one line above the band the header partition is no longer protected
  bench.stash(headers[kBand], kHeader);
  bench.read(headers[1], kReader);
  bench.expect_entry("first read one line above the band", headers[1], kReader, false, 3);
  expect_total(tb, bench, kHeader, kBand, "headers after one moved");

  // back at the top of the band, protected again
  bench.read(headers[2], kReader);
  bench.expect_entry("first read back in the band", headers[2], kHeader, false, 3);

  // without a minimum the kept header does not move on its second read
  bench.quota(kHeader, 0, PartModel::kQuotaMaxReset);
  bench.read(headers[0], kReader);
  bench.expect_entry("second read unprotected", headers[0], kHeader, false, 0);
  bench.read(headers[3], kReader);
  bench.expect_entry("first read unprotected", headers[3], kReader, false, 3);
  bench.expect_occupancy("stash_kept_protected: after the minimum was cleared");
  bench.expect_counters();
}

const TestTable kTests = {
    {"stash_kept_at_max", test_stash_kept_at_max},
    {"stash_kept_protected", test_stash_kept_protected},
};

}  // namespace
}  // namespace ia
