#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Tracker entries of a slice
constexpr uint64_t kTrackerEntries = 32;
// Share of the walker in S0 while a walk runs, one slot in kWalkShare
constexpr uint64_t kWalkShare = 4;
// Revisit of the walker that starts work, as Maintenance operations counts it
constexpr uint64_t kRevisit = kWalkShare + 11;
// Cycles a host request naps after a pass that had to wait, waits for its slot at most, and takes through the
// pipeline
constexpr uint64_t kHostNap = 15;
constexpr uint64_t kHostSlot = 16;
constexpr uint64_t kPipeTrip = 8;
// Memory of the loaded slice: slow reads keep every tracker entry busy, writes stay quick
constexpr int kSlowRead = 600;
constexpr int kWriteLatency = 30;

bool link_up(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("host link or credits not up");
    tb.stop = true;
    return false;
  }
  return true;
}

bool settle(Tb& tb, uint64_t limit, const char* name) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      tb.host.describe(stdout);
      Log::get().error("%s: traffic still outstanding after %llu cycles", name, ull(limit));
      tb.stop = true;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

// MAINTENANCE
uint64_t start_range(Tb& tb, int op, uint64_t first, uint64_t last) {
  tb.apb_write(IA_LLC_MAINT_FIRST_LO_OFFSET, static_cast<uint32_t>(first << 6));
  tb.apb_write(IA_LLC_MAINT_FIRST_HI_OFFSET, static_cast<uint32_t>((first << 6) >> 32) & IA_LLC_MAINT_FIRST_HI_ADDR_MASK);
  tb.apb_write(IA_LLC_MAINT_LAST_LO_OFFSET, static_cast<uint32_t>(last << 6));
  tb.apb_write(IA_LLC_MAINT_LAST_HI_OFFSET, static_cast<uint32_t>((last << 6) >> 32) & IA_LLC_MAINT_LAST_HI_ADDR_MASK);
  uint64_t before = tb.cycle;
  tb.apb_write(IA_LLC_MAINT_CTRL_OFFSET, static_cast<uint32_t>(op) | IA_LLC_MAINT_CTRL_START_MASK);
  // setup phase, access phase, then the first cycle of the operation
  return before + 3;
}

struct Done {
  bool seen = false;
  uint64_t at = 0;          // DONE was set no later than this cycle
  uint64_t not_before = 0;  // and after this one
};

// Reads MAINT_STATUS back to back while each_cycle runs before every clock, until DONE or the limit.
Done wait_done(Tb& tb, uint64_t limit, const std::function<void()>& each_cycle, const char* name) {
  Done d;
  uint64_t start = tb.cycle;
  uint64_t previous = tb.cycle;
  while (!tb.stop) {
    uint64_t pushed = tb.cycle;
    size_t handle = tb.apb_driver.push(false, IA_LLC_MAINT_STATUS_OFFSET);
    const ApbDriver::Op* op = nullptr;
    for (int i = 0; i < 64 && !tb.stop; i++) {
      if (each_cycle) each_cycle();
      tb.step();
      op = tb.apb_driver.result(handle);
      if (op && op->done) break;
    }
    if (!op || !op->done) {
      Log::get().error("%s: a read of MAINT_STATUS did not complete", name);
      return d;
    }
    if (op->rdata & IA_LLC_MAINT_STATUS_DONE_MASK) {
      d.seen = true;
      d.at = pushed + 1;
      d.not_before = previous + 1;
      tb.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK | IA_LLC_MAINT_STATUS_REFUSED_MASK);
      return d;
    }
    previous = pushed;
    if (tb.cycle - start > limit) {
      Log::get().error("%s: no DONE %llu cycles after the start", name, ull(limit));
      return d;
    }
  }
  return d;
}

// WALKER WRITE-BACKS AND A HOST REQUEST BESIDE A FULL TRACKER
// All eight ports stream read misses into one slice whose memory answers reads after 600 cycles, so every tracker
// entry of the slice is busy with a fill and the retry queue holds further misses that wait for the next free entry.
// A CLEAN of eight dirty lines, one in each of eight sets of that slice, runs meanwhile, and agent 0 asks for a line
// of the slice that is not resident. Each walker write-back and the request's allocation must get a tracker entry
// within the longest transaction that holds an entry when they first wait, which the misses streaming behind them
// cannot extend.
//
// The longest transaction in flight is taken as a quiet read miss of the slice plus three cycles per tracker entry:
// under load a fill can wait for the AR of every other entry, and its two R beats for those of every other fill.
// The operation's bound is the specification's: the walk of 2 x SetsPerSlice + 64 cycles, the wait of each write-back,
// and the drain of the entries busy when the walk ends.
void test_progress_full_tracker(Tb& tb) {
  const char* name = "progress_full_tracker";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  const int slice = 2;
  tb.mem[slice]->latency = kSlowRead;
  tb.mem[slice]->write_latency = kWriteLatency;
  tb.mem[slice]->jitter = 0;
  tb.max_cycles = 1500000;
  tb.stall_limit = 40000;

  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t kDirty = 8;
  std::vector<uint64_t> dirty;
  for (uint64_t set = 8; set < 8 + kDirty; set++) dirty.push_back(set_lines(tb, slice, set, 1, 0x5100)[0]);
  const uint64_t first = *std::min_element(dirty.begin(), dirty.end());
  const uint64_t last = *std::max_element(dirty.begin(), dirty.end());
  const uint64_t quiet_host = set_lines(tb, slice, 30, 1, 0x7000)[0];
  const uint64_t asked = set_lines(tb, slice, 31, 1, 0x7000)[0];
  const uint64_t quiet_read = set_lines(tb, slice, 40, 1, 0x7100)[0];

  for (size_t i = 0; i < dirty.size(); i++) write_line(tb, static_cast<int>(i % kNumPorts), dirty[i]);
  if (!settle(tb, 20000, name)) return;

  // quiet figures of the slow slice
  uint64_t quiet_start = tb.cycle;
  uint64_t reads_before = tb.client[3]->reads_done;
  tb.client[3]->push(tb.traffic.full_line(false, quiet_read, 3));
  while (!tb.stop && tb.client[3]->reads_done == reads_before && tb.cycle - quiet_start < 20000) tb.step();
  const uint64_t quiet_miss = tb.cycle - quiet_start;
  if (!settle(tb, 20000, name)) return;
  quiet_start = tb.cycle;
  uint64_t quiet_grant = 0;
  if (tb.host.read_shared(1, quiet_host)) {
    while (!tb.stop && tb.cycle - quiet_start < 20000) {
      tb.step();
      if (tb.host.state(1, quiet_host) == HostState::kS) {
        quiet_grant = tb.cycle - quiet_start;
        break;
      }
    }
  }
  if (quiet_grant == 0) {
    Log::get().error("%s: the quiet RdShared was not granted", name);
    return;
  }
  if (!settle(tb, 20000, name)) return;

  // read misses into sets 64 and up of the slice, each line read once
  for (auto& c : tb.client) c->max_reads = 16;
  uint64_t next_set = 64;
  uint64_t next_tag = 0x6000;
  uint64_t streamed = 0;
  auto stream = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() >= 8) continue;
      tb.client[p]->push(tb.traffic.full_line(false, set_lines(tb, slice, next_set, 1, next_tag)[0], p));
      streamed++;
      if (++next_set == sets) {
        next_set = 64;
        next_tag++;
      }
    }
  };
  for (int i = 0; i < 3 * kSlowRead && !tb.stop; i++) {
    stream();
    tb.step();
  }
  const uint64_t window = 2000;
  uint64_t occupancy_before = tb.mem[slice]->read_occupancy;
  uint64_t fills_before = tb.mem[slice]->reads;
  uint64_t stalls_before = 0;
  for (auto& c : tb.client) stalls_before += c->ar_stall_cycles;
  for (uint64_t i = 0; i < window && !tb.stop; i++) {
    stream();
    tb.step();
  }
  uint64_t stalls = 0;
  for (auto& c : tb.client) stalls += c->ar_stall_cycles;
  stalls -= stalls_before;
  const double outstanding =
      static_cast<double>(tb.mem[slice]->read_occupancy - occupancy_before) / static_cast<double>(window);
  const uint64_t fills = tb.mem[slice]->reads - fills_before;
  std::printf("%s: %.1f fills outstanding on average, %llu fills and %llu stalled AR cycles of the ports in %llu "
              "cycles\n",
              name, outstanding, ull(fills), ull(stalls), ull(window));
  if (outstanding < 0.8 * static_cast<double>(kTrackerEntries - 1)) {
    Log::get().error("%s: invalid load, only %.1f fills outstanding, the tracker is not kept busy", name, outstanding);
  }
  if (stalls < window) Log::get().error("%s: invalid load, the ports were not held back", name);

  const uint64_t longest = quiet_miss + 3 * kTrackerEntries;
  // a write-back or the host request waits at most for the longest transaction, one revisit of the walker and
  // the nap, slot and trip of a host pass
  const uint64_t owed_wait = longest + kRevisit + kHostNap + kHostSlot + kPipeTrip;
  const uint64_t owed_write_back = owed_wait;
  const uint64_t op_bound = (kWalkShare + 3) * sets + 64 + kDirty * owed_write_back + longest;
  const uint64_t grant_bound = quiet_grant + 3 * kTrackerEntries + owed_wait;

  std::vector<uint64_t> writes_before;
  for (uint64_t line : dirty) writes_before.push_back(tb.store.line(line << 6).writes);
  uint64_t grant_time = 0;
  uint64_t begin = start_range(tb, IA_LLC_MAINT_OP_CLEAN, first, last);
  const uint64_t asked_at = tb.cycle;
  if (!tb.host.read_shared(0, asked)) {
    Log::get().error("%s: the host model refused the RdShared", name);
    return;
  }
  auto each_cycle = [&]() {
    stream();
    if (grant_time == 0 && tb.host.state(0, asked) == HostState::kS) grant_time = tb.cycle - asked_at;
  };
  const uint64_t limit = 3 * std::max(op_bound, grant_bound);
  Done done = wait_done(tb, limit, each_cycle, name);
  std::vector<uint64_t> written_at_done;
  for (uint64_t line : dirty) written_at_done.push_back(tb.store.line(line << 6).writes);
  while (!tb.stop && grant_time == 0 && tb.cycle - asked_at < limit) {
    each_cycle();
    tb.step();
  }
  const uint64_t streamed_during = streamed;

  if (done.seen) {
    uint64_t low = done.not_before > begin ? done.not_before - begin : 0;
    std::printf("%s: CLEAN of %llu dirty lines done between %llu and %llu cycles after its start, bound %llu\n", name,
                ull(kDirty), ull(low), ull(done.at - begin), ull(op_bound));
    std::printf("MEASURED %s operation_cycles %llu bound %llu\n", name, ull(done.at - begin), ull(op_bound));
    if (low > op_bound) {
      Log::get().error("%s: the operation took at least %llu cycles, more than %llu", name, ull(low), ull(op_bound));
    }
  }
  std::printf("%s: RdShared granted after %llu cycles, %llu for the quiet request, bound %llu\n", name,
              ull(grant_time), ull(quiet_grant), ull(grant_bound));
  std::printf("MEASURED %s grant_cycles %llu bound %llu\n", name, ull(grant_time), ull(grant_bound));
  std::printf("%s: quiet miss %llu cycles, longest transaction taken as %llu, %llu reads streamed\n", name,
              ull(quiet_miss), ull(longest), ull(streamed_during));
  if (grant_time == 0) {
    Log::get().error("%s: the RdShared was not granted within %llu cycles", name, ull(limit));
  } else if (grant_time > grant_bound) {
    Log::get().error("%s: the RdShared took %llu cycles, more than %llu", name, ull(grant_time), ull(grant_bound));
  }
  for (size_t i = 0; i < dirty.size() && done.seen; i++) {
    if (written_at_done[i] == writes_before[i]) {
      Log::get().error("%s: line %09llx not written to memory at DONE", name, ull(dirty[i]));
    }
  }

  // stop the stream and check the lines
  if (!settle(tb, 200000, name)) return;
  for (uint64_t line : dirty) {
    uint64_t word = 0;
    int way = tb.find_way(line, &word);
    if (way < 0 || entry_state(word) != kStateC) {
      Log::get().error("%s: line %09llx not resident and clean after CLEAN", name, ull(line));
    }
  }
  // Clean lines are dropped without a write, so the reads that follow come from memory.
  start_range(tb, IA_LLC_MAINT_OP_INVAL, first, last);
  Done dropped = wait_done(tb, 20000, nullptr, name);
  if (!dropped.seen) return;
  for (size_t i = 0; i < dirty.size(); i++) read_line(tb, static_cast<int>(i % kNumPorts), dirty[i]);
  read_line(tb, 2, asked);
  compare_recount(tb, name);
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
}

const TestTable kTests = {
    {"progress_full_tracker", test_progress_full_tracker},
};

}  // namespace
}  // namespace ia
