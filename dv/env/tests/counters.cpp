#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "ia_count_model.h"
#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

// PARTITION OF A REQUEST
int request_part(int user, const std::array<int, IA_LLC_QUEUES>& queue_part) {
  if ((user >> kUserDirectBit) & 1) return user & 31;
  return queue_part[user & 0xFF];
}

// RANDOM LINE ACCESSES
// Bursts go to a region of whole sets, so no set overflows and nothing is evicted. A burst is handed to its port
// only when none of its lines is in flight on any port, so the accesses of one line never overlap and the model
// sees them in slice order.
struct Pending {
  std::vector<uint64_t> lines;
};

AxiBurst make_access(Tb& tb, int port, uint64_t line, std::vector<uint64_t>* lines, std::vector<PartModel::Kind>* kinds) {
  AxiBurst b;
  int choice = static_cast<int>(tb.rng.below(10));
  bool write = tb.rng.chance(0.5);
  b.write = write;
  b.id = static_cast<int>(tb.rng.below(4));
  b.user = static_cast<int>(tb.rng.below(1U << 9));
  b.burst = kIncr;
  b.size = 5;
  b.addr = line << 6;
  b.len = 1;
  if (choice < 4) {
    // whole line, stashed on ports 0 and 1 at times
    if (write && port < 2 && tb.rng.chance(0.5)) b.user |= 1 << kUserStashBit;
  } else if (choice < 6) {
    // narrow access inside the line
    b.size = tb.rng.range(0, 4);
    b.len = tb.rng.range(0, 3);
    b.addr = (line << 6) + (tb.rng.below(64) & ~static_cast<uint64_t>((1 << b.size) - 1));
    uint64_t end = b.addr + static_cast<uint64_t>((b.len + 1) << b.size);
    if (end > (line << 6) + 64) b.len = 0;
  } else if (choice < 8) {
    // two to four lines
    b.len = 2 * tb.rng.range(2, 4) - 1;
  } else {
    // FIXED, one access per beat
    b.burst = kFixed;
    b.size = tb.rng.range(2, 5);
    b.len = tb.rng.range(1, 3);
    b.addr = (line << 6) + (tb.rng.below(64) & ~static_cast<uint64_t>((1 << b.size) - 1));
  }
  if (write) tb.traffic.fill_write(b, 0.1);

  lines->clear();
  kinds->clear();
  uint64_t previous = ~0ULL;
  for (int n = 0; n < b.beats(); n++) {
    uint64_t beat_line = b.beat_addr(n) >> 6;
    if (b.burst != kFixed && beat_line == previous) continue;
    previous = beat_line;
    lines->push_back(beat_line);
  }
  // strobes of each line access decide between a whole and a partial write
  for (size_t k = 0; k < lines->size(); k++) {
    if (!write) {
      kinds->push_back(PartModel::Kind::kRead);
      continue;
    }
    uint64_t covered = 0;
    for (int n = 0; n < b.beats(); n++) {
      if (b.burst == kFixed && n != static_cast<int>(k)) continue;
      if ((b.beat_addr(n) >> 6) != (*lines)[k]) continue;
      int lo, hi;
      uint64_t bus;
      b.lanes(n, &lo, &hi, &bus);
      for (int lane = lo; lane <= hi; lane++) {
        if ((b.wstrb[n] >> lane) & 1U) covered |= 1ULL << ((bus & 32) + static_cast<uint64_t>(lane));
      }
    }
    bool full = covered == ~0ULL;
    bool stash = full && port < 2 && ((b.user >> kUserStashBit) & 1);
    kinds->push_back(stash ? PartModel::Kind::kStash : full ? PartModel::Kind::kWrite : PartModel::Kind::kPartialWrite);
  }
  return b;
}

void test_part_counters(Tb& tb) {
  if (!bring_up(tb)) return;
  PartModel model(tb.build);
  std::array<int, IA_LLC_QUEUES> queue_part{};
  for (uint32_t q = 0; q < IA_LLC_QUEUES; q++) {
    queue_part[q] = static_cast<int>(tb.rng.below(kNumParts));
    tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(q)), static_cast<uint32_t>(queue_part[q]));
  }
  for (auto& c : tb.client) {
    c->record_reads = true;
    c->record_writes = true;
  }

  const uint64_t region = static_cast<uint64_t>(tb.build.sets_per_slice) * kNumSlices * 8;  // eight lines a set
  const uint64_t base = 0x4000000 >> 6;
  const int kBursts = 1500;
  std::set<uint64_t> busy;
  std::array<std::map<std::pair<bool, uint64_t>, Pending>, kNumPorts> in_flight;
  std::array<int, kNumPorts> issued{};
  uint64_t start = tb.cycle;
  uint64_t accesses = 0;
  std::vector<uint64_t> lines;
  std::vector<PartModel::Kind> kinds;

  auto retire = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      AxiClient& c = *tb.client[p];
      auto finish = [&](bool write, uint64_t addr) {
        auto it = in_flight[p].find({write, addr});
        if (it == in_flight[p].end()) {
          Log::get().error("part_counters: port %d completed a burst at %010llx that is not in flight", p,
                           static_cast<unsigned long long>(addr));
          return;
        }
        for (uint64_t line : it->second.lines) busy.erase(line);
        in_flight[p].erase(it);
      };
      while (!c.completed_reads.empty()) {
        finish(false, c.completed_reads.front().addr);
        c.completed_reads.pop_front();
      }
      while (!c.completed_writes.empty()) {
        finish(true, c.completed_writes.front().first);
        c.completed_writes.pop_front();
      }
    }
  };

  while (!tb.stop) {
    bool more = false;
    for (int p = 0; p < kNumPorts; p++) {
      if (issued[p] >= kBursts) continue;
      more = true;
      if (tb.client[p]->pending() >= 6) continue;
      uint64_t line = base + tb.rng.below(region - 4);
      AxiBurst b = make_access(tb, p, line, &lines, &kinds);
      bool clash = std::any_of(lines.begin(), lines.end(), [&](uint64_t l) { return busy.count(l) > 0; });
      if (clash || in_flight[p].count({b.write, b.addr})) continue;
      int part = request_part(b.user, queue_part);
      for (size_t k = 0; k < lines.size(); k++) {
        auto result = model.access(lines[k], part, kinds[k]);
        if (result.outcome != PartModel::Outcome::kHit && result.outcome != PartModel::Outcome::kAllocate) {
          Log::get().error("part_counters: the model expects line %010llx to bypass the cache in a region that fits",
                           static_cast<unsigned long long>(lines[k] << 6));
        }
        busy.insert(lines[k]);
        accesses++;
      }
      in_flight[p][{b.write, b.addr}] = {lines};
      tb.client[p]->push(b);
      issued[p]++;
    }
    if (!more) break;
    tb.step();
    retire();
    if (tb.cycle - start > 400000) {
      Log::get().error("part_counters: traffic did not finish in 400,000 cycles");
      tb.stop = true;
    }
  }
  tb.drain(100000);
  retire();
  tb.steps(400);
  if (tb.stop) return;

  // counters against the model, every partition reported
  tb.keep_going = true;
  auto occupancy = read_occupancy(tb);
  uint64_t total_hits = 0, total_misses = 0, total_lines = 0;
  int wrong = 0;
  for (int part = 0; part < kNumParts; part++) {
    total_hits += model.hits[part];
    total_misses += model.misses[part];
    total_lines += static_cast<uint64_t>(model.occupancy()[part]);
    if (static_cast<int64_t>(occupancy[part]) != model.occupancy()[part]) {
      wrong++;
      Log::get().error("part_counters: OCC[%d] reads %u, the model holds %lld lines", part, occupancy[part],
                       static_cast<long long>(model.occupancy()[part]));
    }
  }
  std::printf("part_counters: %llu line accesses, %llu hits and %llu misses in the model, %llu lines resident\n",
              static_cast<unsigned long long>(accesses), static_cast<unsigned long long>(total_hits),
              static_cast<unsigned long long>(total_misses), static_cast<unsigned long long>(total_lines));
  if (!kHaveCounters) {
    Log::get().error("part_counters: the hit and miss counters are not in the register header, so only OCC was "
                     "compared");
    return;
  }
  for (int part = 0; part < kNumParts; part++) {
    uint64_t hits = read_hits(tb, part);
    uint64_t misses = read_misses(tb, part);
    if (hits != model.hits[part] || misses != model.misses[part]) {
      wrong++;
      Log::get().error("part_counters: partition %d counted %llu hits and %llu misses, the model %llu and %llu", part,
                       static_cast<unsigned long long>(hits), static_cast<unsigned long long>(misses),
                       static_cast<unsigned long long>(model.hits[part]),
                       static_cast<unsigned long long>(model.misses[part]));
    }
  }
  compare_recount(tb, "after the random run");
}

// RANDOM TESTS WITH THE COUNTERS
// Runs a registered random test and then compares the event counters and OCC with the requests it made. The
// plain tests stay in the list as they are, so a counter fault does not hide their data checks.
void with_counters(Tb& tb, const char* base, const char* name) {
  auto& tests = TestRegistry::get().tests;
  auto it = tests.find(base);
  if (it == tests.end()) {
    Log::get().error("%s: test %s is not registered", name, base);
    return;
  }
  CountTally tally(tb);
  it->second(tb);
  if (!tb.stop) tb.drain(50000);
  tb.steps(100);
  if (tb.stop) return;
  tally.check(name, true);
}

void test_rand_rw_counters(Tb& tb) { with_counters(tb, "rand_rw", "rand_rw_counters"); }
void test_rand_hot_counters(Tb& tb) { with_counters(tb, "rand_hot", "rand_hot_counters"); }
void test_rand_bp_counters(Tb& tb) { with_counters(tb, "rand_bp", "rand_bp_counters"); }
void test_stash_counters(Tb& tb) { with_counters(tb, "stash", "stash_counters"); }
void test_host_rand_mix_counters(Tb& tb) { with_counters(tb, "host_rand_mix", "host_rand_mix_counters"); }
void test_host_rand_bp_counters(Tb& tb) { with_counters(tb, "host_rand_bp", "host_rand_bp_counters"); }
void test_host_rand_hot_counters(Tb& tb) { with_counters(tb, "host_rand_hot", "host_rand_hot_counters"); }
void test_host_rand_evict_counters(Tb& tb) { with_counters(tb, "host_rand_evict", "host_rand_evict_counters"); }

}  // namespace

const TestTable kCounterTests = {
    {"part_counters", test_part_counters},
    {"rand_rw_counters", test_rand_rw_counters},
    {"rand_hot_counters", test_rand_hot_counters},
    {"rand_bp_counters", test_rand_bp_counters},
    {"stash_counters", test_stash_counters},
    {"host_rand_mix_counters", test_host_rand_mix_counters},
    {"host_rand_bp_counters", test_host_rand_bp_counters},
    {"host_rand_hot_counters", test_host_rand_hot_counters},
    {"host_rand_evict_counters", test_host_rand_evict_counters},
};

}  // namespace ia
