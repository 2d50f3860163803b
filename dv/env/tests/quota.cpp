#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

int direct(int part) { return (1 << kUserDirectBit) | part; }

uint32_t occ(Tb& tb, int part) {
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
}

uint64_t memory_writes(Tb& tb) {
  uint64_t n = 0;
  for (auto& m : tb.mem) n += m->writes;
  return n;
}

// Whole sets of one slice after another, sixteen lines each, starting at the given tag.
std::vector<uint64_t> fill_sets(const Tb& tb, uint64_t first_set, int sets, uint64_t tag) {
  std::vector<uint64_t> lines;
  for (int n = 0; n < sets; n++) {
    int slice = n % kNumSlices;
    uint64_t set = (first_set + static_cast<uint64_t>(n / kNumSlices)) % static_cast<uint64_t>(tb.build.sets_per_slice);
    auto some = set_lines(tb, slice, set, kNumWays, tag);
    lines.insert(lines.end(), some.begin(), some.end());
  }
  return lines;
}

// Hands lines to ports 4 to 7 as single-line reads, or to ports 0 to 3 as whole-line writes, keeping each port busy.
void stream(Tb& tb, const std::vector<uint64_t>& lines, bool write, int user, const std::function<void()>& each_cycle,
            uint64_t limit) {
  size_t next = 0;
  uint64_t start = tb.cycle;
  int first_port = write ? 0 : 4;
  while (!tb.stop && next < lines.size()) {
    for (int p = first_port; p < first_port + 4 && next < lines.size(); p++) {
      if (tb.client[p]->pending() < 16) tb.client[p]->push(tb.traffic.full_line(write, lines[next++], p, user));
    }
    tb.step();
    if (each_cycle) each_cycle();
    if (tb.cycle - start > limit) {
      Log::get().error("stream of %zu lines not handed over in %llu cycles", lines.size(),
                       static_cast<unsigned long long>(limit));
      tb.stop = true;
    }
  }
}

// QUOTA LOWERED WITH FILLS IN FLIGHT
// Partition 3 fills 64 whole sets, then reads four more sets with 3,000-cycle memory. Once every one of those reads
// has its AR handshake, its maximum is lowered below the lines it will hold. Nothing may leave by itself. Partition 4
// then allocates into the same sets, and the excess of partition 3 must go first, down to its maximum plus the guard
// band. Afterwards misses of partition 3 into empty sets may not take it over its maximum plus the guard band.
void test_quota_lower(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;  // every step is reported
  const int kLowered = 3;
  const int kOther = 4;
  const int kSets = 68;
  const int kLateSets = 4;  // one set a slice, sixteen fills each, within a slice's tracker
  const uint32_t lowered_max = 1000;
  uint64_t writes_before = memory_writes(tb);

  std::vector<uint64_t> own = fill_sets(tb, 16, kSets, 0x500);
  std::vector<uint64_t> early(own.begin(), own.end() - kLateSets * kNumWays);
  std::vector<uint64_t> late(own.end() - kLateSets * kNumWays, own.end());
  stream(tb, early, false, direct(kLowered), nullptr, 100000);
  tb.drain(100000);

  for (auto& m : tb.mem) m->latency = 3000;
  // eight reads a port, within the read bursts a port holds
  for (size_t n = 0; n < late.size(); n++) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(false, late[n], static_cast<int>(n / 8), direct(kLowered)));
  }
  uint64_t start = tb.cycle;
  auto accepted = [&]() {
    uint64_t n = 0;
    for (auto& c : tb.client) n += c->ar_valid_cycles - c->ar_stall_cycles;
    return n;
  };
  uint64_t accepted_before = accepted();
  while (!tb.stop && accepted() - accepted_before < late.size() && tb.cycle - start < 1000) tb.step();
  if (accepted() - accepted_before < late.size()) {
    Log::get().error("quota_lower: only %llu of %zu late reads were accepted in 1,000 cycles",
                     static_cast<unsigned long long>(accepted() - accepted_before), late.size());
  }
  tb.steps(20);
  write_quota(tb, kLowered, 0, lowered_max);
  uint32_t lowered_at = occ(tb, kLowered);
  uint64_t lowered_cycle = tb.cycle;
  tb.drain(100000);
  for (auto& m : tb.mem) m->latency = 45;
  tb.steps(100);
  uint32_t settled = occ(tb, kLowered);
  std::printf("quota_lower: maximum of partition %d lowered to %u with %u lines counted, %llu cycles after the last "
              "reads were handed over, %u lines once the fills were in\n",
              kLowered, lowered_max, lowered_at, static_cast<unsigned long long>(lowered_cycle - start), settled);
  if (tb.cycle - lowered_cycle < 1000) {
    Log::get().error("quota_lower: the fills returned within %llu cycles of the lowering, so none was in flight",
                     static_cast<unsigned long long>(tb.cycle - lowered_cycle));
  }
  if (settled != own.size()) {
    Log::get().error("quota_lower: partition %d holds %u lines after its %zu fills, so lowering its quota evicted lines",
                     kLowered, settled, own.size());
  }
  tb.cover.hit("quota.lowered_in_flight");

  // partition 4 allocates into the same sets, and partition 3 may only shrink
  std::vector<uint64_t> other = fill_sets(tb, 16, kSets, 0x900);
  uint32_t last = settled;
  uint32_t grew = 0;
  uint64_t sample_at = tb.cycle + 64;
  bool sampling = false;
  stream(tb, other, false, direct(kOther), [&]() {
    if (tb.cycle < sample_at || sampling) return;
    sampling = true;
    uint32_t now = occ(tb, kLowered);
    if (now > last) grew++;
    last = std::min(last, now);
    sample_at = tb.cycle + 64;
    sampling = false;
  }, 200000);
  tb.drain(100000);
  tb.steps(100);
  uint32_t after = occ(tb, kLowered);
  std::printf("quota_lower: %zu allocations of partition %d into the same sets left partition %d with %u lines "
              "(maximum %u, guard band %u)\n",
              other.size(), kOther, kLowered, after, lowered_max, kQuotaGuard);
  if (grew > 0) Log::get().error("quota_lower: partition %d grew in %u samples while only partition %d allocated",
                                 kLowered, grew, kOther);
  if (after > lowered_max + kQuotaGuard) {
    Log::get().error("quota_lower: partition %d still holds %u lines, over its maximum %u plus the guard band %u, "
                     "after %zu allocations of another partition into its sets",
                     kLowered, after, lowered_max, kQuotaGuard, other.size());
  }

  // misses of the lowered partition into empty sets stay within the band
  std::vector<uint64_t> fresh = fill_sets(tb, 16 + kSets, kSets, 0xD00);
  uint32_t peak = 0;
  sample_at = tb.cycle + 32;
  stream(tb, fresh, false, direct(kLowered), [&]() {
    if (tb.cycle < sample_at || sampling) return;
    sampling = true;
    peak = std::max(peak, occ(tb, kLowered));
    sample_at = tb.cycle + 32;
    sampling = false;
  }, 200000);
  tb.drain(100000);
  tb.steps(100);
  peak = std::max(peak, occ(tb, kLowered));
  std::printf("quota_lower: %zu misses of partition %d into empty sets, at most %u lines seen (maximum %u)\n",
              fresh.size(), kLowered, peak, lowered_max);
  if (peak > lowered_max + kQuotaGuard) {
    Log::get().error("quota_lower: partition %d reached %u lines, over its maximum %u plus the guard band %u", kLowered,
                     peak, lowered_max, kQuotaGuard);
  }
  if (memory_writes(tb) != writes_before) {
    Log::get().error("quota_lower: %llu memory writes from clean lines",
                     static_cast<unsigned long long>(memory_writes(tb) - writes_before));
  }
  compare_recount(tb, "after quota_lower");
}

// MINIMUM UNDER AN AGGRESSOR
// Partition 5 keeps a minimum of 2,000 lines and holds 2,600, most of them in slice 0. Partition 6 streams write misses over three times the capacity from ports 0 to 3. Sampled every 32
// cycles, partition 5 may never fall below its minimum and partition 6 never pass its maximum by more than the
// guard band. The maximum is set just under the lines left to it once partition 5 is at its minimum, so the
// aggressor must take lines of partition 5 and still reach its maximum.
void test_quota_guard(Tb& tb) {
  if (!bring_up(tb)) return;
  const int kVictim = 5;
  const int kAggressor = 6;
  const uint64_t capacity = static_cast<uint64_t>(tb.build.sets_per_slice) * kNumSlices * kNumWays;
  const uint32_t kMin = 2000;
  // high enough that the aggressor has to take the victim's lines, low enough to be reached
  const uint32_t kMax = static_cast<uint32_t>(capacity) - kMin - 400;
  write_quota(tb, kVictim, kMin, PartModel::kQuotaMaxReset);
  write_quota(tb, kAggressor, 0, kMax);

  // uneven spread: 1,600 lines in slice 0, 1,000 over the others
  std::vector<uint64_t> victim_lines;
  int bits = tb.build.set_bits();
  for (uint64_t n = 0; victim_lines.size() < 1600; n++) {
    victim_lines.push_back(la_of(0x100 + n / static_cast<uint64_t>(tb.build.sets_per_slice),
                                 n % static_cast<uint64_t>(tb.build.sets_per_slice), 0, bits));
  }
  for (uint64_t n = 0; victim_lines.size() < 2600; n++) {
    int slice = 1 + static_cast<int>(n % 3);
    uint64_t set = (n / 3) % static_cast<uint64_t>(tb.build.sets_per_slice);
    victim_lines.push_back(la_of(0x200 + n / (3 * static_cast<uint64_t>(tb.build.sets_per_slice)), set, slice, bits));
  }
  stream(tb, victim_lines, false, direct(kVictim), nullptr, 200000);
  tb.drain(100000);
  uint32_t start_lines = occ(tb, kVictim);
  std::printf("quota_guard: partition %d holds %u lines (minimum %u)\n", kVictim, start_lines, kMin);

  std::vector<uint64_t> stream_lines;
  for (uint64_t n = 0; n < 3 * capacity; n++) stream_lines.push_back((0x10000000 >> 6) + n);
  uint32_t victim_low = start_lines, aggressor_high = 0;
  uint64_t samples = 0;
  uint64_t sample_at = tb.cycle + 32;
  bool sampling = false;
  stream(tb, stream_lines, true, direct(kAggressor), [&]() {
    if (tb.cycle < sample_at || sampling) return;
    sampling = true;
    victim_low = std::min(victim_low, occ(tb, kVictim));
    aggressor_high = std::max(aggressor_high, occ(tb, kAggressor));
    samples++;
    sample_at = tb.cycle + 32;
    sampling = false;
  }, 2000000);
  tb.drain(200000);
  tb.steps(100);
  victim_low = std::min(victim_low, occ(tb, kVictim));
  std::printf("quota_guard: %zu write misses of partition %d, %llu samples, partition %d at least %u lines (minimum "
              "%u), partition %d at most %u (maximum %u, guard band %u)\n",
              stream_lines.size(), kAggressor, static_cast<unsigned long long>(samples), kVictim, victim_low, kMin,
              kAggressor, aggressor_high, kMax, kQuotaGuard);
  if (victim_low < kMin) {
    Log::get().error("quota_guard: partition %d fell to %u lines, below its minimum of %u", kVictim, victim_low, kMin);
  }
  if (aggressor_high > kMax + kQuotaGuard) {
    Log::get().error("quota_guard: partition %d reached %u lines, over its maximum %u plus the guard band %u",
                     kAggressor, aggressor_high, kMax, kQuotaGuard);
  }
  if (victim_low == start_lines) {
    Log::get().error("quota_guard: partition %d lost no line, so the minimum was never tested", kVictim);
  }
  compare_recount(tb, "after quota_guard");
}

// PROTECTED SETS
// A set holds sixteen lines of a protected partition. A client miss of another partition in that set may take none
// of them. A host request there must take one, and the override counter counts it.
void test_quota_override(Tb& tb) {
  if (!bring_up(tb)) return;
  const int kProtected = 7;
  const int kClient = 8;
  write_quota(tb, kProtected, kNumWays, PartModel::kQuotaMaxReset);
  auto lines = set_lines(tb, 2, 40, kNumWays + 2, 0x700);
  std::vector<uint64_t> own(lines.begin(), lines.begin() + kNumWays);
  for (size_t n = 0; n < own.size(); n++) tb.client[n % 4]->push(tb.traffic.full_line(true, own[n], 1, direct(kProtected)));
  tb.drain(50000);

  // client misses of another partition
  uint64_t writes_before = memory_writes(tb);
  tb.client[5]->push(tb.traffic.full_line(false, lines[kNumWays], 2, direct(kClient)));
  tb.client[1]->push(tb.traffic.full_line(true, lines[kNumWays + 1], 3, direct(kClient)));
  tb.drain(50000);
  tb.steps(400);
  int kept = 0;
  for (uint64_t line : own) kept += tb.find_way(line) >= 0;
  if (kept != kNumWays) {
    Log::get().error("quota_override: a client miss of partition %d took %d ways of protected partition %d",
                     kClient, kNumWays - kept, kProtected);
  }
  if (tb.find_way(lines[kNumWays]) >= 0 || tb.find_way(lines[kNumWays + 1]) >= 0) {
    Log::get().error("quota_override: a client miss allocated in a set whose ways are all protected");
  }
  if (memory_writes(tb) != writes_before + 1) {
    Log::get().error("quota_override: %llu memory writes, expected the one write-through",
                     static_cast<unsigned long long>(memory_writes(tb) - writes_before));
  }
  tb.cover.hit("quota.protected_set_client");

  // host request, which needs the directory engine
  uint64_t wait_start = tb.cycle;
  while (!tb.stop && !tb.host.link_up() && tb.cycle - wait_start < 2000) tb.step();
  if (!tb.host.link_up()) {
    Log::get().error("quota_override: the host link did not come up in 2,000 cycles, so no host request could be "
                     "sent");
    return;
  }
  uint64_t overrides = read_quota_override(tb);
  uint64_t host_line = set_lines(tb, 2, 40, kNumWays + 3, 0x700).back();
  if (!tb.host.read_shared(0, host_line)) Log::get().error("quota_override: the host model refused the request");
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.idle() && tb.cycle - start < 20000) tb.step();
  tb.steps(400);
  if (tb.find_way(host_line) < 0) Log::get().error("quota_override: the host request did not allocate its line");
  uint64_t after = read_quota_override(tb);
  if (after != overrides + 1) {
    Log::get().error("quota_override: the override counters went from %llu to %llu for one host request",
                     static_cast<unsigned long long>(overrides), static_cast<unsigned long long>(after));
  }
  tb.cover.hit("quota.override");
}

// STASH WRITE-THROUGH REASONS
void test_stash_wt_reasons(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;  // every step is reported
  const int kHeader = 9;
  const int kWall = 10;
  const int kOther = 11;
  const uint32_t kMax = 64;
  const int stash = 1 << kUserStashBit;
  write_quota(tb, kHeader, 0, kMax);

  // one header line in each of 64 sets brings the partition to its maximum
  std::vector<uint64_t> headers;
  for (int n = 0; n < static_cast<int>(kMax); n++) headers.push_back(set_lines(tb, n % 4, 64 + n / 4, 1, 0x40).front());
  for (uint64_t line : headers) {
    tb.client[0]->push(tb.traffic.full_line(true, line, 0, stash | direct(kHeader)));
    tb.drain(20000);
  }
  tb.steps(50);
  uint32_t held = occ(tb, kHeader);
  if (held != kMax) Log::get().error("stash_wt_reasons: partition %d holds %u lines after %u stashes", kHeader, held, kMax);

  // at the maximum, a stash to a set with none of its lines writes through
  uint64_t lonely = set_lines(tb, 1, 200, 1, 0x41).front();
  uint64_t writes_before = tb.store.line(line_addr(tb, lonely)).writes;
  tb.client[1]->push(tb.traffic.full_line(true, lonely, 1, stash | direct(kHeader)));
  tb.drain(20000);
  tb.steps(400);
  if (tb.find_way(lonely) >= 0) Log::get().error("stash_wt_reasons: a stash at the maximum allocated in a set without "
                                                 "its partition's lines");
  if (tb.store.line(line_addr(tb, lonely)).writes != writes_before + 1) {
    Log::get().error("stash_wt_reasons: the stash at the maximum did not reach memory");
  }
  tb.cover.hit("stash.write_through_at_max");

  // at the maximum, a stash to a set that holds one of its lines replaces it
  uint64_t beside = set_lines(tb, 0, 64, 2, 0x40).back();
  tb.client[0]->push(tb.traffic.full_line(true, beside, 2, stash | direct(kHeader)));
  tb.drain(20000);
  tb.steps(400);
  if (tb.find_way(beside) < 0 || tb.find_way(headers[0]) >= 0) {
    Log::get().error("stash_wt_reasons: a stash at the maximum did not replace its partition's line in its set");
  }

  // no eligible way: a set full of lines of a protected partition
  write_quota(tb, kWall, kNumWays, PartModel::kQuotaMaxReset);
  auto wall = set_lines(tb, 3, 300 % tb.build.sets_per_slice, kNumWays + 1, 0x80);
  for (int n = 0; n < kNumWays; n++) tb.client[2 + n % 2]->push(tb.traffic.full_line(true, wall[n], n, direct(kWall)));
  tb.drain(20000);
  tb.client[1]->push(tb.traffic.full_line(true, wall[kNumWays], 3, stash | direct(kOther)));
  tb.drain(20000);
  tb.steps(400);
  if (tb.find_way(wall[kNumWays]) >= 0) {
    Log::get().error("stash_wt_reasons: a stash took a way of a protected partition");
  }
  tb.cover.hit("stash.write_through_no_way");

  // no eligible way: every way of the set pending its fill
  for (auto& m : tb.mem) m->latency = 3000;
  auto pending = set_lines(tb, 2, 301 % tb.build.sets_per_slice, kNumWays + 1, 0x90);
  for (int n = 0; n < kNumWays; n++) tb.client[4 + n % 4]->push(tb.traffic.full_line(false, pending[n], n, direct(kOther)));
  tb.steps(200);
  uint64_t pending_writes = tb.store.line(line_addr(tb, pending[kNumWays])).writes;
  tb.client[0]->push(tb.traffic.full_line(true, pending[kNumWays], 4, stash | direct(kOther)));
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.store.line(line_addr(tb, pending[kNumWays])).writes == pending_writes && tb.cycle - start < 2500) {
    tb.step();
  }
  bool written_early = tb.store.line(line_addr(tb, pending[kNumWays])).writes != pending_writes;
  tb.drain(20000);
  for (auto& m : tb.mem) m->latency = 45;
  if (!written_early) {
    Log::get().error("stash_wt_reasons: a stash to a set of pending fills did not write through before they returned");
  }

  // the counters start at zero after reset, and count for the partition of the stash
  uint64_t header_at_max = read_stash_write_through(tb, 1, kHeader);
  uint64_t header_no_way = read_stash_write_through(tb, 2, kHeader);
  uint64_t other_at_max = read_stash_write_through(tb, 1, kOther);
  uint64_t other_no_way = read_stash_write_through(tb, 2, kOther);
  std::printf("stash_wt_reasons: partition %d counted %llu write-throughs at the maximum (expected 1) and %llu with "
              "no eligible way (expected 0), partition %d %llu and %llu (expected 0 and 2)\n",
              kHeader, static_cast<unsigned long long>(header_at_max), static_cast<unsigned long long>(header_no_way),
              kOther, static_cast<unsigned long long>(other_at_max), static_cast<unsigned long long>(other_no_way));
  if (header_at_max != 1 || header_no_way != 0 || other_at_max != 0 || other_no_way != 2) {
    Log::get().error("stash_wt_reasons: write-through counters differ from the three cases forced");
  }
}

// STASH WITH THE TRACKERS AND POOLS FULL
// Read misses with 2,000-cycle memory hold every tracker entry, and write-backs held at the memory port hold pool
// entries. Stashes of a partition under its maximum into sets with room must wait, never write through.
void test_stash_no_fallback(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.keep_going = true;  // every step is reported
  const int kHeader = 12;
  const int stash = 1 << kUserStashBit;
  write_quota(tb, kHeader, 0, 4096);

  // dirty lines to be evicted, in sets of their own
  std::vector<uint64_t> dirty = fill_sets(tb, 8, 64, 0x600);
  stream(tb, dirty, true, direct(13), nullptr, 100000);
  tb.drain(50000);

  // write-backs stuck at the memory port, reads waiting on slow memory
  for (auto& m : tb.mem) {
    m->latency = 2000;
    m->p_aw_ready = 0.0;
    m->p_w_ready = 0.0;
  }
  std::vector<uint64_t> evictors = fill_sets(tb, 8, 64, 0x680);
  for (size_t n = 0; n < evictors.size(); n++) {
    tb.client[2 + n % 2]->push(tb.traffic.full_line(true, evictors[n], 5, direct(13)));
  }
  std::vector<uint64_t> reads;
  for (uint64_t n = 0; n < 400; n++) reads.push_back((0x20000000 >> 6) + n * 3);
  for (size_t n = 0; n < reads.size(); n++) tb.client[4 + n % 4]->push(tb.traffic.full_line(false, reads[n], 6, direct(14)));
  tb.steps(600);
  size_t reads_at_memory = 0;
  for (auto& m : tb.mem) reads_at_memory += m->outstanding_reads();
  size_t evictions_waiting = tb.client[2]->pending() + tb.client[3]->pending();

  // stashes into sets with invalid ways, away from the sets of the evictions
  std::vector<uint64_t> headers;
  for (uint64_t n = 0; n < 256; n++) headers.push_back((0x30000000 >> 6) + 400 + n);
  uint64_t stalls_before = 0;
  for (int p = 0; p < 2; p++) stalls_before += tb.client[p]->aw_stall_cycles + tb.client[p]->w_stall_cycles;
  for (size_t n = 0; n < headers.size(); n++) {
    tb.client[n % 2]->push(tb.traffic.full_line(true, headers[n], static_cast<int>(n & 3), stash | direct(kHeader)));
  }
  tb.steps(1500);
  uint64_t stalls = 0;
  for (int p = 0; p < 2; p++) stalls += tb.client[p]->aw_stall_cycles + tb.client[p]->w_stall_cycles;
  stalls -= stalls_before;
  std::printf("stash_no_fallback: %zu reads outstanding at memory and %zu of %zu evicting writes still waiting when "
              "the stashes began, stash ports held back in %llu port-cycles while memory was blocked\n",
              reads_at_memory, evictions_waiting, evictors.size(), static_cast<unsigned long long>(stalls));
  // Tracker and pool entries are not visible at the ports. Writes that cannot finish and stash ports held back
  // are taken as the sign that both were in use.
  if (evictions_waiting == 0 || stalls == 0) {
    Log::get().error("stash_no_fallback: the slices were not shown full (%zu evicting writes waiting, %llu stalled "
                     "port-cycles), so the case was not reached",
                     evictions_waiting, static_cast<unsigned long long>(stalls));
  } else {
    tb.cover.hit("stash.resources_full");
  }
  for (auto& m : tb.mem) {
    m->p_aw_ready = 1.0;
    m->p_w_ready = 1.0;
  }
  tb.drain(200000);
  for (auto& m : tb.mem) m->latency = 45;
  tb.steps(400);
  if (tb.stop) return;

  int written = 0, missing = 0;
  for (uint64_t line : headers) {
    written += tb.store.line(line_addr(tb, line)).writes > 0;
    missing += tb.find_way(line) < 0;
  }
  uint64_t at_max = 0, no_way = 0;
  for (int part = 0; part < kNumParts; part++) {
    at_max += read_stash_write_through(tb, 1, part);
    no_way += read_stash_write_through(tb, 2, part);
  }
  std::printf("stash_no_fallback: %zu stashes behind full trackers and pools, %d reached memory, %d not resident, "
              "write-throughs counted %llu and %llu\n",
              headers.size(), written, missing, static_cast<unsigned long long>(at_max),
              static_cast<unsigned long long>(no_way));
  if (written > 0 || missing > 0 || at_max > 0 || no_way > 0) {
    Log::get().error("stash_no_fallback: %d of %zu stashes under the maximum wrote through (%d not resident, counters "
                     "%llu and %llu)",
                     written, headers.size(), missing, static_cast<unsigned long long>(at_max),
                     static_cast<unsigned long long>(no_way));
  }
  uint32_t held = occ(tb, kHeader);
  if (held != headers.size()) {
    Log::get().error("stash_no_fallback: OCC[%d] reads %u after %zu stashes", kHeader, held, headers.size());
  }
}

// VICTIM PARTITION
// Partition 1 has a minimum of 1 MiB and reads a working set of 512 KiB on ports 4 to 7, first alone and then while
// partition 2 streams write misses over four times the capacity on ports 0 to 3. A read hits when its line had no
// memory read between its hand-over and its last R beat. The loaded hit share must reach 98% of the standalone one.
struct VictimReads {
  std::set<uint64_t> busy;
  std::array<std::map<uint64_t, uint32_t>, kNumPorts> in_flight;  // address, memory reads of the line at hand-over
  uint64_t reads = 0;
  uint64_t hits = 0;
};

void victim_issue(Tb& tb, VictimReads& state, const std::vector<uint64_t>& working, int user) {
  for (int p = 4; p < kNumPorts; p++) {
    if (tb.client[p]->pending() >= 16) continue;
    uint64_t line = working[tb.rng.below(working.size())];
    if (state.busy.count(line)) continue;
    state.busy.insert(line);
    state.in_flight[p][line << 6] = tb.store.line(line_addr(tb, line)).reads;
    tb.client[p]->push(tb.traffic.full_line(false, line, static_cast<int>(tb.rng.below(8)), user));
  }
}

void victim_retire(Tb& tb, VictimReads& state) {
  for (int p = 4; p < kNumPorts; p++) {
    auto& done = tb.client[p]->completed_reads;
    while (!done.empty()) {
      uint64_t addr = done.front().addr;
      done.pop_front();
      auto it = state.in_flight[p].find(addr);
      if (it == state.in_flight[p].end()) continue;
      state.reads++;
      if (tb.store.line(line_addr(tb, addr >> 6)).reads == it->second) state.hits++;
      state.busy.erase(addr >> 6);
      state.in_flight[p].erase(it);
    }
  }
}

// The full-build run is long, so each phase and every 65,536 cycles of the loaded phase leave a line in the log.
void victim_progress(const Tb& tb, const char* phase, uint64_t reads, uint64_t hits, uint64_t streamed = 0) {
  std::printf("victim_partition: cycle %llu, %s, %llu streamed, %llu reads, %llu hits\n",
              static_cast<unsigned long long>(tb.cycle), phase, static_cast<unsigned long long>(streamed),
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(hits));
  std::fflush(stdout);
}

void test_victim_partition(Tb& tb) {
  if (!bring_up(tb)) return;
  const int kVictim = 1;
  const int kAggressor = 2;
  const uint64_t capacity = static_cast<uint64_t>(tb.build.sets_per_slice) * kNumSlices * kNumWays;
  const uint32_t kMinLines = (1U << 20) / kLineBytes;      // 1 MiB
  const uint64_t kWorkingLines = (512U << 10) / kLineBytes;  // 512 KiB
  const uint64_t kStandaloneReads = 40000;
  const double kTarget = 0.98;
  tb.max_cycles = 20000000;
  write_quota(tb, kVictim, kMinLines, PartModel::kQuotaMaxReset);
  for (int p = 4; p < kNumPorts; p++) tb.client[p]->record_reads = true;

  std::vector<uint64_t> working;
  for (uint64_t n = 0; n < kWorkingLines; n++) working.push_back((0x40000000 >> 6) + n);
  stream(tb, working, false, direct(kVictim), nullptr, 2000000);
  tb.drain(100000);
  for (int p = 4; p < kNumPorts; p++) tb.client[p]->completed_reads.clear();
  victim_progress(tb, "working set read in", 0, 0);

  // alone
  VictimReads alone;
  while (!tb.stop && alone.reads < kStandaloneReads) {
    victim_issue(tb, alone, working, direct(kVictim));
    tb.step();
    victim_retire(tb, alone);
  }
  tb.drain(100000);
  victim_retire(tb, alone);
  double standalone = alone.reads ? static_cast<double>(alone.hits) / static_cast<double>(alone.reads) : 0.0;
  victim_progress(tb, "standalone reads done", alone.reads, alone.hits);

  // with the aggressor
  VictimReads loaded;
  const uint64_t stream_lines = 4 * capacity;
  uint64_t next = 0;
  uint64_t start = tb.cycle;
  while (!tb.stop && next < stream_lines) {
    for (int p = 0; p < 4 && next < stream_lines; p++) {
      if (tb.client[p]->pending() < 16) {
        tb.client[p]->push(tb.traffic.full_line(true, (0x100000000ULL >> 6) + next, static_cast<int>(next & 7),
                                                direct(kAggressor)));
        next++;
      }
    }
    victim_issue(tb, loaded, working, direct(kVictim));
    tb.step();
    victim_retire(tb, loaded);
    if ((tb.cycle & 0xFFFF) == 0) victim_progress(tb, "aggressor lines handed over", loaded.reads, loaded.hits, next);
  }
  tb.drain(200000);
  victim_retire(tb, loaded);
  if (tb.stop) return;
  double share = loaded.reads ? static_cast<double>(loaded.hits) / static_cast<double>(loaded.reads) : 0.0;
  uint32_t victim_lines = occ(tb, kVictim);
  std::printf("MEASURED victim_partition: standalone hit share %.4f over %llu reads, %.4f over %llu reads while "
              "partition %d streamed %llu write misses in %llu cycles, ratio %.4f (target %.2f), partition %d holds %u "
              "lines\n",
              standalone, static_cast<unsigned long long>(alone.reads), share,
              static_cast<unsigned long long>(loaded.reads), kAggressor, static_cast<unsigned long long>(stream_lines),
              static_cast<unsigned long long>(tb.cycle - start), standalone > 0 ? share / standalone : 0.0, kTarget,
              kVictim, victim_lines);
  if (standalone == 0.0 || share < kTarget * standalone) {
    Log::get().error("victim_partition: hit share %.4f under the aggressor against %.4f alone, below %.0f%%", share,
                     standalone, 100.0 * kTarget);
  }
}

const TestTable kTests = {
    {"victim_partition", test_victim_partition},
    {"quota_lower", test_quota_lower},
    {"quota_guard", test_quota_guard},
    {"quota_override", test_quota_override},
    {"stash_wt_reasons", test_stash_wt_reasons},
    {"stash_no_fallback", test_stash_no_fallback},
};

}  // namespace
}  // namespace ia
