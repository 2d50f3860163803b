#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

int direct(int part) { return (1 << kUserDirectBit) | part; }

constexpr uint64_t kSpareBit = 1;
constexpr uint32_t kAlwaysProtected = 0x3FFFF;  // above any total, so the partition stays protected

// HOST LINK
bool link_ready(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("host link not up with its initial credits 2000 cycles after the client ports were ready");
    tb.stop = true;
    return false;
  }
  return true;
}

bool settle_host(Tb& tb, const char* name, uint64_t limit) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      tb.host.describe(stdout);
      Log::get().error("%s: host and client traffic still outstanding after %llu cycles", name, ull(limit));
      tb.stop = true;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

bool wait_agent(Tb& tb, int agent, uint64_t line, const char* name) {
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.host.busy(agent, line)) {
    tb.step();
    if (tb.cycle - start > 5000) {
      Log::get().error("%s: agent %d still busy on line %09llx after 5000 cycles", name, agent, ull(line));
      tb.stop = true;
    }
  }
  return !tb.stop;
}

void expect_no_host_errors(Tb& tb, const char* name) {
  uint32_t proto = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  uint32_t orphan = err_count(tb, IA_LLC_ERR_ORPHAN_WB);
  if (proto != 0 || orphan != 0) {
    Log::get().error("%s: ErrHostProto %u and ErrOrphanWb %u logged by agents that keep the rules", name, proto, orphan);
  }
}

// SHARED COPY KEPT ON A DOWNGRADE
// An owner asked for data by BISnpData keeps a shared copy, and then nothing touches the line for a while, so the
// per-cycle inclusion check is the only check that looks at the directory before the end. The backdoor check of the
// sharer bits comes after that wait, and a third agent's RdOwn then has to invalidate both copies.
void test_checks_sharer_kept(Tb& tb) {
  const char* name = "checks_sharer_kept";
  const int kLines = 8;
  const uint64_t kIdle = 4000;
  tb.host.cfg.p_keep = 1.0;
  attach_host_checks(tb);
  if (!bring_up(tb) || !link_ready(tb)) return;

  std::vector<uint64_t> lines;
  for (int n = 0; n < kLines; n++) {
    lines.push_back(set_lines(tb, n % kNumSlices, 30 + static_cast<uint64_t>(n), 1, 0x140).front());
  }

  // DOWNGRADE
  for (int n = 0; n < kLines && !tb.stop; n++) {
    int owner = n % 4;
    int reader = 4 + n % 4;
    uint64_t line = lines[static_cast<size_t>(n)];
    tb.host.read_own(owner, line);
    wait_agent(tb, owner, line, name);
    // half of the owners answer with their modified data
    if (n % 2 == 1) tb.host.store(owner, (line << 6) + static_cast<uint64_t>(n), static_cast<uint8_t>(0xA0 + n));
    tb.host.read_shared(reader, line);
    wait_agent(tb, reader, line, name);
    wait_agent(tb, owner, line, name);
    if (tb.host.state(owner, line) != HostState::kS || tb.host.state(reader, line) != HostState::kS) {
      Log::get().error("%s: line %09llx, agent %d holds state %d and agent %d state %d after the downgrade, both "
                       "should hold S",
                       name, ull(line), owner, static_cast<int>(tb.host.state(owner, line)), reader,
                       static_cast<int>(tb.host.state(reader, line)));
    }
  }
  tb.cover.hit("checks.sharer_kept_downgrade");

  // IDLE
  for (uint64_t i = 0; i < kIdle && !tb.stop; i++) {
    tb.step();
    if ((tb.cycle & 63) == 0) tb.host.check_single_writer();
  }
  if (tb.stop) return;
  for (int n = 0; n < kLines; n++) {
    uint64_t line = lines[static_cast<size_t>(n)];
    uint32_t expect = (1U << (n % 4)) | (1U << (4 + n % 4));
    uint64_t word = 0;
    if (tb.find_way(line, &word) < 0) {
      Log::get().error("%s: line %09llx is not resident after the idle wait", name, ull(line));
      continue;
    }
    if (entry_sharers(word) != expect || entry_owner(word)) {
      Log::get().error("%s: line %09llx has sharers %02x and owner flag %d, expected sharers %02x without owner", name,
                       ull(line), entry_sharers(word), entry_owner(word), expect);
    }
  }

  // BOTH COPIES INVALIDATED
  uint64_t snoops_before = tb.host.snoops_answered;
  for (int n = 0; n < kLines && !tb.stop; n++) {
    uint64_t line = lines[static_cast<size_t>(n)];
    int taker = (n % 4 + 1) % 4;
    tb.host.read_own(taker, line);
    wait_agent(tb, taker, line, name);
    for (int agent : {n % 4, 4 + n % 4}) {
      wait_agent(tb, agent, line, name);
      if (tb.host.state(agent, line) != HostState::kI) {
        Log::get().error("%s: agent %d still holds line %09llx after agent %d's RdOwn", name, agent, ull(line), taker);
      }
    }
  }
  if (!settle_host(tb, name, 20000)) return;
  if (tb.host.snoops_answered - snoops_before != 2 * static_cast<uint64_t>(kLines)) {
    Log::get().error("%s: %llu back-invalidates answered for the RdOwn requests, expected %d", name,
                     ull(tb.host.snoops_answered - snoops_before), 2 * kLines);
  }
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  compare_recount(tb, name);
  expect_no_host_errors(tb, name);
}

// STASHED LINES READ IN A FULL SET
// A model of one set: line, partition, re-reference value and spare bit of every way, with the victim rules of the
// specification (Replacement, and Partitions and quotas). The test drives one access at a time and compares the
// whole row by backdoor after each, so the ageing and the victim order are checked value by value.
struct WayView {
  bool valid = false;
  uint64_t line = 0;
  int part = 0;
  int rrpv = 0;
  bool spare = false;
};

class FullSet {
 public:
  FullSet(Tb& tb, const char* name, int slice, uint64_t set) : tb_(tb), name_(name), slice_(slice), set_(set) {}

  std::vector<uint64_t> lines(int count, uint64_t first_tag) const {
    return set_lines(tb_, slice_, set_, count, first_tag);
  }

  // While the set still has invalid ways the design picks one of them, so the model learns the way from the row.
  void fill_read(uint64_t line, int part) { fill(line, part, false); }
  void fill_stash(uint64_t line, int part) { fill(line, part, true); }

  void read_hit(uint64_t line, int part, bool moves) {
    int w = way_of(line);
    if (w < 0) {
      Log::get().error("%s: line %09llx is not in the model of slice %d set %llu", name_, ull(line), slice_, ull(set_));
      return;
    }
    read(line, part);
    WayView& way = ways_[static_cast<size_t>(w)];
    if (way.spare) {
      way.spare = false;
      way.rrpv = 3;
      if (moves) way.part = part;
    } else {
      way.rrpv = 0;
    }
  }

  // A read miss of a full set. Eligible ways are the requester's own and those of partitions that are not
  // protected (the requester is never at its maximum here); ways of partitions at their maximum go first.
  int read_miss(uint64_t line, int part, const std::array<bool, kNumParts>& protect,
                const std::array<bool, kNumParts>& at_max) {
    std::vector<int> first, rest;
    for (int w = 0; w < kNumWays; w++) {
      const WayView& way = ways_[static_cast<size_t>(w)];
      if (!way.valid) {
        Log::get().error("%s: the model of slice %d set %llu has an invalid way %d", name_, slice_, ull(set_), w);
        return -1;
      }
      if (way.part != part && protect[way.part]) continue;
      (at_max[way.part] && way.part != part ? first : rest).push_back(w);
    }
    std::vector<int>& candidates = first.empty() ? rest : first;
    int top = 0;
    for (int w : candidates) top = std::max(top, ways_[static_cast<size_t>(w)].rrpv);
    if (top < 3) agings++;
    for (int w : candidates) ways_[static_cast<size_t>(w)].rrpv += 3 - top;
    int victim = -1;
    for (int w : candidates) {
      if (ways_[static_cast<size_t>(w)].rrpv == 3) {
        victim = w;
        break;
      }
    }
    read(line, part);
    if (victim >= 0) ways_[static_cast<size_t>(victim)] = {true, line, part, 2, false};
    return victim;
  }

  // Every way of the row against the model.
  bool expect_row(const char* step) {
    auto row = tb_.tag_row(slice_, set_);
    int bits = tb_.build.set_bits();
    bool ok = true;
    for (int w = 0; w < kNumWays; w++) {
      const WayView& want = ways_[static_cast<size_t>(w)];
      uint64_t word = row[static_cast<size_t>(w)];
      bool valid = entry_counts(word) && entry_state(word) != kStateP;
      uint64_t line = valid ? la_of(entry_tag(word), set_, slice_, bits) : 0;
      bool spare = (word & kSpareBit) != 0;
      if (valid != want.valid || (valid && (line != want.line || entry_part(word) != want.part ||
                                            entry_rrpv(word) != want.rrpv || spare != want.spare))) {
        Log::get().error("%s: %s: slice %d set %llu way %d holds line %09llx (valid %d) partition %d re-reference "
                         "value %d spare bit %d, expected line %09llx (valid %d) partition %d value %d spare bit %d",
                         name_, step, slice_, ull(set_), w, ull(line), valid, entry_part(word), entry_rrpv(word),
                         spare, ull(want.line), want.valid, want.part, want.rrpv, want.spare);
        ok = false;
      }
    }
    return ok;
  }

  int agings = 0;  // misses that aged the set before choosing

  int way_of(uint64_t line) const {
    for (int w = 0; w < kNumWays; w++) {
      if (ways_[static_cast<size_t>(w)].valid && ways_[static_cast<size_t>(w)].line == line) return w;
    }
    return -1;
  }

 private:
  void settle() {
    tb_.drain(20000);
    // the quota flags follow a counter change one cycle later, and tag writes wait in a buffer
    tb_.steps(40);
  }

  void read(uint64_t line, int part) {
    tb_.client[4]->push(tb_.traffic.full_line(false, line, 2, direct(part)));
    settle();
  }

  void fill(uint64_t line, int part, bool stash) {
    if (stash) {
      tb_.client[0]->push(tb_.traffic.full_line(true, line, 1, (1 << kUserStashBit) | direct(part)));
    } else {
      tb_.client[5]->push(tb_.traffic.full_line(false, line, 3, direct(part)));
    }
    settle();
    uint64_t word = 0;
    int w = tb_.find_way(line, &word);
    if (w < 0 || way_of(line) >= 0 || ways_[static_cast<size_t>(w)].valid) {
      Log::get().error("%s: the fill of line %09llx did not take an invalid way (way %d)", name_, ull(line), w);
      return;
    }
    ways_[static_cast<size_t>(w)] = {true, line, part, stash ? 1 : 2, stash};
    expect_row(stash ? "stash into a free way" : "read into a free way");
  }

  Tb& tb_;
  const char* name_;
  int slice_;
  uint64_t set_;
  std::array<WayView, kNumWays> ways_{};
};

uint32_t occ(Tb& tb, int part) {
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
}

void expect_occ(Tb& tb, const char* name, const char* step, int part, uint32_t lines) {
  uint32_t got = occ(tb, part);
  if (got != lines) Log::get().error("%s: %s: OCC[%d] reads %u, expected %u", name, step, part, got, lines);
}

// Twelve lines of the filler partition, two of them hit again, and four stashed headers fill the set.
void fill_set(FullSet& set, int filler, int header, std::vector<uint64_t>* fill_lines,
              std::vector<uint64_t>* headers) {
  *fill_lines = set.lines(12, 0x200);
  *headers = set.lines(4, 0x300);
  for (uint64_t line : *fill_lines) set.fill_read(line, filler);
  set.read_hit((*fill_lines)[0], filler, false);
  set.read_hit((*fill_lines)[5], filler, false);
  for (uint64_t line : *headers) set.fill_stash(line, header);
  set.expect_row("set full");
}

void test_checks_stash_full_set(Tb& tb) {
  const char* name = "checks_stash_full_set";
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 40;
  const int kFiller = 3;
  const int kHeader = 9;
  const int kReader = 12;
  const uint32_t kReaderMax = 4;
  std::array<bool, kNumParts> protect{};
  std::array<bool, kNumParts> at_max{};
  std::vector<uint64_t> fill_lines, headers;

  // READER AT ITS MAXIMUM
  // The reader's own lines sit in other sets, so the sets under test hold no line of a partition at its maximum.
  write_quota(tb, kReader, 0, kReaderMax);
  for (uint64_t line : set_lines(tb, 3, 200, static_cast<int>(kReaderMax), 0x100)) {
    tb.client[6]->push(tb.traffic.full_line(false, line, 4, direct(kReader)));
    tb.drain(20000);
  }
  tb.steps(40);
  FullSet a(tb, name, 0, 40);
  fill_set(a, kFiller, kHeader, &fill_lines, &headers);
  expect_occ(tb, name, "reader filled to its maximum", kReader, kReaderMax);
  uint32_t header_lines = occ(tb, kHeader);

  a.read_hit(headers[0], kReader, false);
  a.expect_row("first read at the reader's maximum");
  expect_occ(tb, name, "first read at the maximum", kHeader, header_lines);
  expect_occ(tb, name, "first read at the maximum", kReader, kReaderMax);
  // the read header is the only line at 3, so the next miss takes it without ageing
  int header_way = a.way_of(headers[0]);
  int victim = a.read_miss(set_lines(tb, 0, 40, 1, 0x400).front(), kFiller, protect, at_max);
  a.expect_row("first miss after the read");
  if (victim != header_way) Log::get().error("%s: the model did not evict the read header first", name);
  expect_occ(tb, name, "read header evicted", kHeader, header_lines - 1);
  // no line at 3: the whole set ages by one, and the lowest way at 3 goes
  a.read_miss(set_lines(tb, 0, 40, 1, 0x401).front(), kFiller, protect, at_max);
  a.expect_row("second miss, the set aged");
  a.read_hit(headers[1], kReader, false);
  a.expect_row("second header read at the maximum");
  a.read_miss(set_lines(tb, 0, 40, 1, 0x402).front(), kFiller, protect, at_max);
  a.expect_row("third miss");
  tb.cover.hit("checks.stash_full_set_at_max");

  // READER WITH ROOM
  write_quota(tb, kReader, 0, PartModel::kQuotaMaxReset);
  tb.steps(4);
  FullSet b(tb, name, 1, 41);
  fill_set(b, kFiller, kHeader, &fill_lines, &headers);
  header_lines = occ(tb, kHeader);
  uint32_t reader_lines = occ(tb, kReader);
  b.read_hit(headers[0], kReader, true);
  b.expect_row("first read with room, header handed over");
  expect_occ(tb, name, "header handed over", kHeader, header_lines - 1);
  expect_occ(tb, name, "header handed over", kReader, reader_lines + 1);
  b.read_miss(set_lines(tb, 1, 41, 1, 0x400).front(), kFiller, protect, at_max);
  b.expect_row("miss after the hand-over");
  if (b.way_of(headers[0]) >= 0) Log::get().error("%s: the handed-over header was not the first victim", name);
  expect_occ(tb, name, "handed-over header evicted", kReader, reader_lines);
  b.read_hit(headers[1], kReader, true);
  b.read_hit(headers[1], kReader, true);
  b.expect_row("second read of a handed-over header");
  tb.cover.hit("checks.stash_full_set_moved");

  // HEADER PARTITION PROTECTED
  // Protected ways are no candidates for the filler's misses, so they neither go nor age.
  FullSet c(tb, name, 2, 42);
  fill_set(c, kFiller, kHeader, &fill_lines, &headers);
  header_lines = occ(tb, kHeader);
  write_quota(tb, kHeader, header_lines, PartModel::kQuotaMaxReset);
  tb.steps(4);
  protect[kHeader] = true;
  reader_lines = occ(tb, kReader);
  c.read_hit(headers[0], kReader, false);
  c.expect_row("first read of a protected header");
  expect_occ(tb, name, "first read of a protected header", kHeader, header_lines);
  expect_occ(tb, name, "first read of a protected header", kReader, reader_lines);
  for (uint64_t tag = 0x400; tag < 0x403; tag++) {
    c.read_miss(set_lines(tb, 2, 42, 1, tag).front(), kFiller, protect, at_max);
    c.expect_row("miss beside protected headers");
  }
  if (c.way_of(headers[0]) < 0) Log::get().error("%s: a protected header was evicted by a client miss", name);
  c.read_hit(headers[1], kReader, false);
  c.expect_row("second protected header read");

  // protection lifted: the read headers at 3 compete with the filler's lines again
  write_quota(tb, kHeader, 0, PartModel::kQuotaMaxReset);
  tb.steps(4);
  protect[kHeader] = false;
  for (uint64_t tag = 0x403; tag < 0x406; tag++) {
    c.read_miss(set_lines(tb, 2, 42, 1, tag).front(), kFiller, protect, at_max);
    c.expect_row("miss after the protection was lifted");
  }
  tb.cover.hit("checks.stash_full_set_protected");
  compare_recount(tb, name);
  std::printf("%s: %d, %d and %d misses aged the three sets\n", name, a.agings, b.agings, c.agings);
  if (a.agings == 0 || c.agings == 0) Log::get().error("%s: no miss aged the first or the third set", name);
}

// OCCUPANCY OF FROZEN PARTITIONS UNDER TRAFFIC
// A protected partition with no traffic of its own cannot gain or lose a line: client requests never take a way of
// a protected partition, a first read moves no line out of one, and no host agent or maintenance operation runs.
// So once the passes decided before its protection have drained, its OCC must equal a recount of its ways while
// the other partitions keep the block busy, and must not change until it is released.
struct FrozenStats {
  uint64_t checks = 0;
  uint64_t lines_checked = 0;
  uint64_t changes_elsewhere = 0;  // lines that the active partitions gained or lost during the frozen windows
};

uint32_t recount_part(Tb& tb, int part) {
  return tb.recount_occupancy()[static_cast<size_t>(part)];
}

void test_checks_occupancy_frozen(Tb& tb) {
  const char* name = "checks_occupancy_frozen";
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 30;
  set_backpressure(tb, 0.9, 0.7);
  for (auto& m : tb.mem) {
    m->latency = 30;
    m->jitter = 20;
  }
  const std::array<int, 6> parts = {2, 5, 8, 17, 23, 30};
  std::array<TrafficCfg, 6> cfgs;
  for (size_t i = 0; i < parts.size(); i++) {
    cfgs[i].region_base = 0x1000000 + 0x100000 * i;
    cfgs[i].region_lines = 3072;
    cfgs[i].p_far = 0.0;
    cfgs[i].p_long = 0.0;
    cfgs[i].p_cross_page = 0.0;
    cfgs[i].p_stash = 0.1;
  }
  std::array<bool, 6> frozen{};
  auto traffic = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !tb.stop; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() >= 6) continue;
        std::vector<size_t> active;
        for (size_t k = 0; k < parts.size(); k++) {
          if (!frozen[k]) active.push_back(k);
        }
        size_t k = active[tb.rng.below(active.size())];
        AxiBurst b = tb.traffic.make(p, tb.rng.chance(0.5), cfgs[k]);
        b.user = (b.user & (1 << kUserStashBit)) | direct(parts[k]);
        tb.client[p]->push(b);
      }
      tb.step();
    }
  };

  FrozenStats stats;
  traffic(20000);
  for (size_t round = 0; round < parts.size() && !tb.stop; round++) {
    // FREEZE
    std::array<size_t, 2> pick = {round, (round + 3) % parts.size()};
    for (size_t k : pick) {
      frozen[k] = true;
      write_quota(tb, parts[k], kAlwaysProtected, PartModel::kQuotaMaxReset);
    }
    // passes decided with the old flags, and the frozen partitions' own, drain before the window opens
    tb.drain(100000);
    auto before = read_occupancy(tb);

    // WINDOW
    std::array<uint32_t, 2> first{};
    for (int look = 0; look < 4 && !tb.stop; look++) {
      traffic(600);
      for (size_t j = 0; j < pick.size(); j++) {
        int part = parts[pick[j]];
        uint32_t counted = recount_part(tb, part);
        uint32_t reg = occ(tb, part);
        stats.checks++;
        stats.lines_checked += counted;
        if (reg != counted) {
          Log::get().error("%s: round %zu, frozen partition %d: OCC reads %u under traffic, the tag arrays hold %u "
                           "lines of it",
                           name, round, part, reg, counted);
        }
        if (look == 0) first[j] = counted;
        if (counted != first[j]) {
          Log::get().error("%s: round %zu, frozen partition %d held %u lines and now %u while it had no traffic and "
                           "was protected",
                           name, round, part, first[j], counted);
        }
      }
    }
    auto after = read_occupancy(tb);
    for (size_t k = 0; k < parts.size(); k++) {
      if (frozen[k]) continue;
      int part = parts[k];
      stats.changes_elsewhere += after[part] > before[part] ? after[part] - before[part] : before[part] - after[part];
    }

    // RELEASE
    for (size_t k : pick) {
      frozen[k] = false;
      write_quota(tb, parts[k], 0, PartModel::kQuotaMaxReset);
    }
    traffic(3000);
  }
  tb.drain(100000);
  compare_recount(tb, name);
  std::printf("%s: %llu recounts of frozen partitions under traffic, %llu lines in them, the active partitions "
              "changed by %llu lines during the windows\n",
              name, ull(stats.checks), ull(stats.lines_checked), ull(stats.changes_elsewhere));
  // traffic minimums: frozen partitions must hold lines and the others must move, or the check saw nothing
  if (stats.lines_checked < 1000 || stats.changes_elsewhere < 100) {
    Log::get().error("%s: too little to check (%llu frozen lines, %llu lines changed elsewhere; need 1000 and 100)",
                     name, ull(stats.lines_checked), ull(stats.changes_elsewhere));
  }
  if (stats.checks > 0) tb.cover.hit("occupancy.recount_frozen_under_traffic");
}

// FORWARDED DATA OF HELD VICTIMS
// When an agent answers a back-invalidate of a line that is no longer in the tag arrays with its modified data, the
// block holds that victim and writes the data to memory. Until memory holds that data, a read of the line from
// memory would return stale data, so no memory read of the line may come first. The block writes its own dirty copy
// of the victim without waiting for the answer, so one write of the line may land before the agent's data, and no
// more, because the line's address stays locked from the eviction on. The expected data must land before the next
// quiet point.
class ForwardWatch {
 public:
  ForwardWatch(Tb& tb, const char* name) : tb_(tb), name_(name) {
    tb.host.on_snoop = [this](int agent, uint64_t line, bool dirty) { on_snoop(agent, line, dirty); };
    tb.store.on_commit = [this](uint64_t addr, const Golden::BaseLine& stored) { on_commit(addr, stored); };
  }
  ~ForwardWatch() {
    tb_.host.on_snoop = nullptr;
    tb_.store.on_commit = nullptr;
  }

  void on_cycle() {
    for (auto it = open_.begin(); it != open_.end();) {
      const Golden::BaseLine& stored = tb_.store.line(it->first);
      uint32_t added = stored.writes - it->second.writes;
      other_writes += added;
      it->second.writes = stored.writes;
      it->second.early += added;
      if (added > 0 && it->second.early > 1) {
        Log::get().error("%s: %u writes of line %09llx landed before the modified data that agent %d gave up for its "
                         "held victim at cycle %llu, only the block's own write-back of the victim may",
                         name_, it->second.early, ull(it->first >> 6), it->second.agent, ull(it->second.since));
      }
      if (stored.reads == it->second.reads) {
        ++it;
        continue;
      }
      Log::get().error("%s: line %09llx was read from memory while the modified data that agent %d gave up for its "
                       "held victim at cycle %llu had not reached memory",
                       name_, ull(it->first >> 6), it->second.agent, ull(it->second.since));
      it = open_.erase(it);
    }
  }

  // at a quiet point every victim has been written back
  void quiet(const char* when) {
    for (const auto& entry : open_) {
      Log::get().error("%s: %s: the modified data that agent %d gave up at cycle %llu for held victim %09llx never "
                       "reached memory",
                       name_, when, entry.second.agent, ull(entry.second.since), ull(entry.first >> 6));
    }
    open_.clear();
  }

  uint64_t landed = 0;
  uint64_t early_writes = 0;  // victims whose own write-back landed first
  uint64_t other_writes = 0;
  uint64_t max_wait = 0;

 private:
  struct Expect {
    int agent;
    uint64_t since;
    uint32_t reads;
    uint32_t writes;
    uint32_t early;  // writes of the line that landed before the expected data
    std::array<uint8_t, kLineBytes> data;
  };

  // A second victim of a line whose first is still open lands behind it, so only the first is followed.
  void on_snoop(int agent, uint64_t line, bool dirty) {
    if (!dirty || tb_.find_way(line) >= 0) return;
    uint64_t addr = line_addr(tb_, line);
    if (open_.count(addr)) return;
    Expect e{agent, tb_.cycle, 0, 0, 0, {}};
    if (!tb_.host.copy_of(agent, line, &e.data)) return;
    e.reads = tb_.store.line(addr).reads;
    e.writes = tb_.store.line(addr).writes;
    open_[addr] = e;
  }

  // Each beat lands by itself, so the line matches only once the second beat of the write-back is in.
  void on_commit(uint64_t addr, const Golden::BaseLine& stored) {
    auto it = open_.find(addr);
    if (it == open_.end() || stored.data != it->second.data) return;
    landed++;
    if (it->second.early > 0) early_writes++;
    max_wait = std::max(max_wait, tb_.cycle - it->second.since);
    open_.erase(it);
  }

  Tb& tb_;
  const char* name_;
  std::map<uint64_t, Expect> open_;
};

void forward_action(Tb& tb, int agent, uint64_t line) {
  HostModel& host = tb.host;
  Rng& rng = tb.rng;
  switch (host.state(agent, line)) {
    case HostState::kI:
      if (rng.chance(0.3)) {
        host.read_shared(agent, line);
      } else {
        host.read_own(agent, line);
      }
      break;
    case HostState::kS:
      if (rng.chance(0.5)) {
        host.read_own(agent, line);
      } else if (rng.chance(0.1)) {
        host.evict(agent, line, rng.chance(0.4));
      }
      break;
    default:
      // owners mostly store and keep the line, so evictions find it modified
      if (rng.chance(0.9)) {
        for (int k = rng.range(1, 8); k > 0; k--) {
          host.store(agent, (line << 6) + rng.below(64), static_cast<uint8_t>(rng.next()));
        }
      } else if (rng.chance(0.3)) {
        host.evict(agent, line, rng.chance(0.2));
      }
      break;
  }
}

void test_checks_victim_forward(Tb& tb) {
  const char* name = "checks_victim_forward";
  for (int k = 0; k < 3; k++) tb.host.cfg.outbound_credits[k] = tb.rng.range(2, 8);
  tb.host.cfg.p_deliver = 0.6;
  tb.host.cfg.p_send = 0.8;
  attach_host_checks(tb);
  if (!bring_up(tb) || !link_ready(tb)) return;
  set_backpressure(tb, 0.9, 0.6);
  for (auto& m : tb.mem) {
    m->latency = 20;
    m->jitter = 40;
  }

  // Crowded sets with more host lines than ways. A victim goes to a line that no host holds first, so agents keep
  // most of their lines, and misses then find every way of a set held.
  std::vector<uint64_t> host_lines;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (uint64_t set = 120; set < 122; set++) {
      auto some = set_lines(tb, slice, set, 24, 0x180);
      host_lines.insert(host_lines.end(), some.begin(), some.end());
    }
  }
  // Clients stay off the host lines, whose copies their writes would invalidate, and miss on other lines of the
  // same sets instead.
  std::vector<uint64_t> neighbours;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (uint64_t set = 120; set < 122; set++) {
      auto some = set_lines(tb, slice, set, 8, 0x280);
      neighbours.insert(neighbours.end(), some.begin(), some.end());
    }
  }
  TrafficCfg cfg;
  cfg.region_lines = 2048;
  cfg.p_far = 0.0;
  cfg.p_long = 0.0;
  cfg.p_cross_page = 0.0;
  cfg.hot_lines = neighbours;
  cfg.p_hot = 0.8;

  ForwardWatch watch(tb, name);
  for (int round = 0; round < 2 && !tb.stop; round++) {
    std::array<int, kNumPorts> issued{};
    uint64_t start = tb.cycle;
    while (!tb.stop) {
      bool more = false;
      for (int p = 0; p < kNumPorts; p++) {
        if (issued[p] >= 160) continue;
        more = true;
        if (tb.client[p]->pending() < 6) {
          tb.client[p]->push(tb.traffic.make(p, tb.rng.chance(0.5), cfg));
          issued[p]++;
        }
      }
      if (!more) break;
      for (int a = 0; a < kNumAgents; a++) {
        if (!tb.rng.chance(0.15)) continue;
        uint64_t line = host_lines[tb.rng.below(host_lines.size())];
        if (!tb.host.busy(a, line)) forward_action(tb, a, line);
      }
      tb.step();
      watch.on_cycle();
      if ((tb.cycle & 63) == 0) tb.host.check_single_writer();
      if (tb.cycle - start > 400000) {
        Log::get().error("%s: round %d did not finish in 400000 cycles", name, round);
        tb.stop = true;
      }
    }
    uint64_t drain_start = tb.cycle;
    while (!tb.stop && !(tb.idle() && tb.host.idle())) {
      tb.step();
      watch.on_cycle();
      if (tb.cycle - drain_start > 60000) {
        tb.host.describe(stdout);
        Log::get().error("%s: round %d did not drain", name, round);
        tb.stop = true;
      }
    }
    tb.steps(400);
    if (tb.stop) break;
    watch.quiet("end of round");
    tb.host.check_single_writer();
    tb.host.check_copies(tb.cycle);
    compare_recount(tb, name);
  }
  expect_no_host_errors(tb, name);
  std::printf("%s: %llu held victims whose forwarded data reached memory (at most %llu cycles after the answer), "
              "%llu of them after the block's own write-back of the victim, %llu other writes of such lines landed "
              "first\n",
              name, ull(watch.landed), ull(watch.max_wait), ull(watch.early_writes), ull(watch.other_writes));
  if (watch.landed < 20) {
    Log::get().error("%s: only %llu held victims with forwarded data, the test needs 20", name, ull(watch.landed));
  }
  if (watch.landed > 0) tb.cover.hit("host.victim_forward_landed");
}

const TestTable kTests = {
    {"checks_sharer_kept", test_checks_sharer_kept},
    {"checks_stash_full_set", test_checks_stash_full_set},
    {"checks_occupancy_frozen", test_checks_occupancy_frozen},
    {"checks_victim_forward", test_checks_victim_forward},
};

}  // namespace
}  // namespace ia
