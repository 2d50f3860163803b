#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Share of the walker in S0 while a walk runs, one slot in kWalkShare
constexpr uint64_t kWalkShare = 4;
// Slot wait and pipeline trip of one walker revisit under a saturating load
constexpr uint64_t kRevisit = kWalkShare + 11;
// Cycles a host request naps after a pass that had to wait
constexpr uint64_t kHostNap = 15;

// LINK AND SETTLING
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

// A RdShared of a resident clean line until the agent holds it
uint64_t host_round_trip(Tb& tb, int agent, uint64_t line) {
  read_line(tb, 0, line);
  tb.drain(20000);
  uint64_t asked = tb.cycle;
  tb.host.read_shared(agent, line);
  while (!tb.stop && tb.host.state(agent, line) != HostState::kS && tb.cycle - asked < 5000) tb.step();
  return tb.cycle - asked;
}

// Cycles from a RdShared until the agent holds the line, or zero after the limit
uint64_t time_grant_shared(Tb& tb, int agent, uint64_t line, uint64_t limit) {
  uint64_t start = tb.cycle;
  if (!tb.host.read_shared(agent, line)) return 0;
  while (!tb.stop && tb.cycle - start < limit) {
    tb.step();
    if (tb.host.state(agent, line) == HostState::kS) return tb.cycle - start;
  }
  return 0;
}

// MAINTENANCE
struct Done {
  bool seen = false;
  uint64_t at = 0;          // DONE was set no later than this cycle
  uint64_t not_before = 0;  // and after this one
};

// Writes the range and the start, then reads MAINT_STATUS back to back while each_cycle runs before every clock.
// Returns the first cycle of the operation.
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

// Reports the time of an operation and fails the test when DONE came after the bound.
void judge(const char* name, const char* what, uint64_t begin, const Done& done, uint64_t bound) {
  if (!done.seen) return;
  uint64_t low = done.not_before > begin ? done.not_before - begin : 0;
  std::printf("%s: %s done between %llu and %llu cycles after its start, bound %llu\n", name, what, ull(low),
              ull(done.at - begin), ull(bound));
  std::printf("MEASURED %s operation_cycles %llu bound %llu\n", name, ull(done.at - begin), ull(bound));
  if (low > bound) Log::get().error("%s: the operation took at least %llu cycles, more than %llu", name, ull(low), ull(bound));
}

// CLIENT WRITES TO A LINE OF THE WALK
// All eight ports write one dirty line of the scope as fast as the slice takes the writes, before and during
// CLEAN_INV. Each write holds the line's way until its data is in the array, and the next one starts at once, so a
// walker that only waits for the way to be free would wait as long as the writes go on. The operation must end
// within the bound of the specification: the idle walk, two revisits of the line's set, the write in flight when
// the walker first sees the line, and the drain of the write-back and of that write.
void test_maint_write_stream_bound(Tb& tb) {
  const char* name = "maint_write_stream_bound";
  if (!bring_up(tb)) return;
  const uint64_t base = 0x2400000 >> 6;
  const uint64_t kLines = 16;
  const uint64_t hot = base + 5;
  for (uint64_t i = 0; i < kLines; i++) write_line(tb, static_cast<int>(i & 7), base + i);
  tb.drain(20000);
  tb.steps(50);

  auto stream = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() < 4) tb.client[p]->push(tb.traffic.full_line(true, hot, p));
    }
  };

  // the time one write holds the way, from the spacing of the writes of the stream
  for (int i = 0; i < 300 && !tb.stop; i++) {
    stream();
    tb.step();
  }
  uint64_t writes_before = 0;
  for (auto& c : tb.client) writes_before += c->writes_done;
  const uint64_t window = 600;
  for (uint64_t i = 0; i < window && !tb.stop; i++) {
    stream();
    tb.step();
  }
  uint64_t writes = 0;
  for (auto& c : tb.client) writes += c->writes_done;
  writes -= writes_before;
  if (writes == 0) {
    Log::get().error("%s: no write of the stream completed in %llu cycles", name, ull(window));
    return;
  }
  const uint64_t hold = (window + writes - 1) / writes;

  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t mem_latency = static_cast<uint64_t>(tb.mem[0]->latency);
  const uint64_t bound = (kWalkShare + 3) * sets + 64 + 2 * kRevisit + 2 * hold + 2 * mem_latency;

  uint64_t begin = start_range(tb, IA_LLC_MAINT_OP_CLEAN_INV, base, base + kLines - 1);
  uint64_t writes_at_start = 0;
  for (auto& c : tb.client) writes_at_start += c->writes_done;
  Done done = wait_done(tb, 20 * bound, stream, name);
  uint64_t writes_during = 0;
  for (auto& c : tb.client) writes_during += c->writes_done;
  writes_during -= writes_at_start;
  std::printf("%s: %llu writes of the stream in %llu cycles before the start (one every %llu cycles), %llu during "
              "the operation\n",
              name, ull(writes), ull(window), ull(hold), ull(writes_during));
  judge(name, "CLEAN_INV of 16 lines, one of them written by all eight ports", begin, done, bound);
  if (writes_during == 0) Log::get().error("%s: invalid load, no write of the stream completed during the operation", name);
  if (!settle(tb, 50000, name)) return;
  for (uint64_t i = 0; i < kLines && done.seen; i++) {
    uint64_t line = base + i;
    if (line != hot && tb.find_way(line) >= 0) {
      Log::get().error("%s: line %09llx still resident after CLEAN_INV", name, ull(line));
    }
  }
  for (uint64_t i = 0; i < kLines; i++) read_line(tb, 1, base + i);
  compare_recount(tb, name);
}

// TWO AGENTS ASKING FOR A LINE OF THE WALK
// Agents 0 and 1 take a modified line from each other with RdOwn, each asking again as soon as it has lost the line,
// while CLEAN_INV runs over it. Every grant to one agent snoops the other, so the line is held by a host request
// almost all the time. The operation must end within the bound: the idle walk, two revisits, the host request in
// flight when the walker first sees the line (its back-invalidate and its grant), the walker's own back-invalidate,
// and the drain of the write-back.
void test_maint_agents_bound(Tb& tb) {
  const char* name = "maint_agents_bound";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  const int kPart = 9;
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kPart);
  const uint64_t base = 0x4c00000 >> 6;
  const uint64_t kLines = 8;
  const uint64_t hot = base + 3;
  const uint64_t round_trip = host_round_trip(tb, 2, base + 4096);
  if (!settle(tb, 20000, name)) return;
  for (uint64_t i = 0; i < kLines; i++) {
    if (base + i != hot) write_line(tb, static_cast<int>(i & 7), base + i);
  }
  tb.host.read_own(0, hot);
  if (!settle(tb, 20000, name)) return;
  tb.host.store(0, hot << 6, 0x5a);

  std::array<uint64_t, 2> grants{};
  auto ask = [&]() {
    for (int a = 0; a < 2; a++) {
      if (tb.host.state(a, hot) == HostState::kI && !tb.host.busy(a, hot)) {
        if (tb.host.read_own(a, hot)) grants[static_cast<size_t>(a)]++;
      } else if (tb.host.state(a, hot) == HostState::kE) {
        tb.host.store(a, (hot << 6) + static_cast<uint64_t>(a), static_cast<uint8_t>(tb.rng.below(256)));
      }
    }
  };
  for (int i = 0; i < 400 && !tb.stop; i++) {
    ask();
    tb.step();
  }
  uint64_t asked_before = grants[0] + grants[1];

  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t mem_latency = static_cast<uint64_t>(tb.mem[0]->latency);
  const uint64_t bound = (kWalkShare + 3) * sets + 64 + 2 * kRevisit + 3 * round_trip + 2 * mem_latency;

  uint64_t begin = start_range(tb, IA_LLC_MAINT_OP_CLEAN_INV, base, base + kLines - 1);
  uint64_t asked_at_start = grants[0] + grants[1];
  Done done = wait_done(tb, 20 * bound, ask, name);
  uint64_t asked_during = grants[0] + grants[1] - asked_at_start;
  std::printf("%s: %llu RdOwn in the 400 cycles before the start, %llu during the operation, host round trip %llu "
              "cycles\n",
              name, ull(asked_before), ull(asked_during), ull(round_trip));
  judge(name, "CLEAN_INV of 8 lines, one of them taken back and forth by two agents", begin, done, bound);
  if (asked_before < 4) Log::get().error("%s: invalid load, only %llu RdOwn before the start", name, ull(asked_before));
  if (!settle(tb, 50000, name)) return;
  for (uint64_t i = 0; i < kLines && done.seen; i++) {
    uint64_t line = base + i;
    if (line != hot && tb.find_way(line) >= 0) {
      Log::get().error("%s: line %09llx still resident after CLEAN_INV", name, ull(line));
    }
  }
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (uint64_t i = 0; i < kLines; i++) {
    if (base + i != hot) read_line(tb, 1, base + i);
  }
  compare_recount(tb, name);
}

// HOST REQUEST AT ITS MAXIMUM WAITING FOR ITS OWN LINE
// The agent's partition holds one dirty line, its maximum, and that line sits in the set of the request. All eight
// ports write that line as fast as the slice takes the writes, each write holding its way, so the line is never free
// when the request looks at it. The request must be granted within the time of a request that replaces its
// partition's one dirty line in a quiet set, the write in flight when it first waits, one nap of the host pass and
// the pipeline trip of one more pass.
void test_host_at_max_wait_bound(Tb& tb) {
  const char* name = "host_at_max_wait_bound";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  const int kAgentPart = 9;
  const int kControlPart = 10;
  const int kStreamPart = 12;
  const int slice = 1;
  const uint64_t set = 40;
  const uint64_t control_set = 41;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(0)), kAgentPart);
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(1)), kControlPart);
  write_quota(tb, kAgentPart, 0, 1);
  write_quota(tb, kControlPart, 0, 1);
  auto lines = set_lines(tb, slice, set, 2, 0x6600);
  auto control = set_lines(tb, slice, control_set, 2, 0x6600);
  const uint64_t own = lines[0];
  const uint64_t asked = lines[1];
  write_line(tb, 0, own, (1 << kUserDirectBit) | kAgentPart);
  write_line(tb, 0, control[0], (1 << kUserDirectBit) | kControlPart);
  tb.steps(100);
  uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
  if (occ != 1) {
    Log::get().error("%s: OCC[%d] reads %u before the request, expected 1", name, kAgentPart, occ);
    return;
  }

  // the control request replaces its partition's one dirty line in a quiet set
  const uint64_t kLimit = 5000;
  uint64_t control_time = time_grant_shared(tb, 1, control[1], kLimit);
  if (!settle(tb, 20000, name)) return;

  auto stream = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() < 4) {
        tb.client[p]->push(tb.traffic.full_line(true, own, p, (1 << kUserDirectBit) | kStreamPart));
      }
    }
  };
  uint64_t writes_before = 0;
  for (int i = 0; i < 300 && !tb.stop; i++) {
    stream();
    tb.step();
  }
  for (auto& c : tb.client) writes_before += c->writes_done;
  const uint64_t window = 600;
  for (uint64_t i = 0; i < window && !tb.stop; i++) {
    stream();
    tb.step();
  }
  uint64_t writes = 0;
  for (auto& c : tb.client) writes += c->writes_done;
  writes -= writes_before;
  if (writes == 0) {
    Log::get().error("%s: no write of the stream completed in %llu cycles", name, ull(window));
    return;
  }
  const uint64_t hold = (window + writes - 1) / writes;
  const uint64_t bound = control_time + hold + kHostNap + 8;

  uint64_t overrides = read_quota_override(tb);
  uint64_t start = tb.cycle;
  uint64_t at_max_time = 0;
  if (!tb.host.read_shared(0, asked)) {
    Log::get().error("%s: the host model refused the RdShared", name);
    return;
  }
  while (!tb.stop && tb.cycle - start < 20 * bound) {
    stream();
    tb.step();
    if (tb.host.state(0, asked) == HostState::kS) {
      at_max_time = tb.cycle - start;
      break;
    }
  }
  std::printf("%s: granted after %llu cycles at the maximum with its line written by eight ports (one write every "
              "%llu cycles), %llu cycles for a plain miss, bound %llu\n",
              name, ull(at_max_time), ull(hold), ull(control_time), ull(bound));
  std::printf("MEASURED %s grant_cycles %llu bound %llu\n", name, ull(at_max_time), ull(bound));
  if (control_time == 0) Log::get().error("%s: the control request was not granted", name);
  if (at_max_time == 0) {
    Log::get().error("%s: the request at its maximum was not granted within %llu cycles", name, ull(20 * bound));
  } else if (at_max_time > bound) {
    Log::get().error("%s: the request at its maximum took %llu cycles, more than %llu", name, ull(at_max_time),
                     ull(bound));
  }
  if (!settle(tb, 50000, name)) return;
  tb.steps(100);
  if (read_quota_override(tb) != overrides) {
    Log::get().error("%s: the request replaced its partition's own line but counted an override", name);
  }
  occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
  if (occ != 1) Log::get().error("%s: OCC[%d] reads %u after the request, expected 1", name, kAgentPart, occ);
  read_line(tb, 2, own);
  compare_recount(tb, name);
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
}

// EXCESS OF A PARTITION AT ITS MAXIMUM
// The agents' partition has a maximum of zero, so it is at its maximum from the start, and every set of the cache
// holds none of its lines. One RdShared into every set takes a way in each, so the partition ends exactly one line
// per set above its maximum, the excess the specification allows besides the guard band. A second RdShared into
// every set replaces the partition's own line and adds nothing.
void test_host_at_max_excess(Tb& tb) {
  const char* name = "host_at_max_excess";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  const int kPart = 9;
  const uint32_t kMax = 0;
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kPart);
  write_quota(tb, kPart, 0, kMax);
  tb.steps(20);
  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t all_sets = kNumSlices * sets;
  const uint64_t bound = kMax + 7 + all_sets;
  uint32_t peak = 0;

  for (int round = 0; round < 2 && !tb.stop; round++) {
    uint64_t overrides = read_quota_override(tb);
    std::vector<uint64_t> asked;
    for (int slice = 0; slice < kNumSlices; slice++) {
      for (uint64_t set = 0; set < sets; set++) {
        asked.push_back(set_lines(tb, slice, set, 1, 0x7100 + static_cast<uint64_t>(round))[0]);
      }
    }
    size_t next = 0;
    uint64_t start = tb.cycle;
    while (!tb.stop && (next < asked.size() || !tb.host.idle())) {
      for (int a = 0; a < kNumAgents && next < asked.size(); a++) {
        if (tb.host.requests_waiting() < 16) {
          tb.host.read_shared(a, asked[next]);
          next++;
        }
      }
      tb.step();
      if ((tb.cycle & 255) == 0) {
        peak = std::max(peak, tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kPart))) & IA_LLC_OCC_MASK);
      }
      if (tb.cycle - start > 300000) {
        Log::get().error("%s: round %d not done after 300000 cycles", name, round);
        tb.stop = true;
      }
    }
    if (!settle(tb, 50000, name)) return;
    tb.steps(100);
    uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kPart))) & IA_LLC_OCC_MASK;
    peak = std::max(peak, occ);
    uint64_t counted = read_quota_override(tb) - overrides;
    std::printf("%s: round %d, %zu requests in %llu cycles, OCC[%d] %u, %llu overrides, bound %llu\n", name, round,
                asked.size(), ull(tb.cycle - start), kPart, occ, ull(counted), ull(bound));
    if (occ != kMax + all_sets) {
      Log::get().error("%s: round %d left OCC[%d] at %u, expected %llu (one line in each of %llu sets)", name, round,
                       kPart, occ, ull(kMax + all_sets), ull(all_sets));
    }
    uint64_t want_overrides = round == 0 ? all_sets : 0;
    if (counted != want_overrides) {
      Log::get().error("%s: round %d counted %llu quota overrides, expected %llu", name, round, ull(counted),
                       ull(want_overrides));
    }
    for (uint64_t line : asked) {
      if (tb.find_way(line) < 0) Log::get().error("%s: line %09llx asked for in round %d is not resident", name, ull(line), round);
    }
    compare_recount(tb, name);
  }
  std::printf("MEASURED %s peak_occupancy %u bound %llu\n", name, peak, ull(bound));
  if (peak > bound) Log::get().error("%s: OCC[%d] reached %u, above the bound %llu", name, kPart, peak, ull(bound));
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
}

// GO STREAMS
// Eight agents ask for resident lines with RdShared, all hits, with DRSP and DDAT credits to spare. Each GO with its
// two DDAT beats reaches the agents in the cycles it leaves the block, so the cycles in which agents complete their
// requests are those of the second beats. Spacing of the completions in the middle half of a stream, or zero after a
// failure.
double go_spacing(Tb& tb, const std::vector<uint64_t>& lines, uint64_t* closest, const char* name) {
  for (size_t i = 0; i < lines.size(); i++) {
    int port = static_cast<int>(i % kNumPorts);
    if (tb.client[port]->pending() >= 8) tb.drain(20000);
    tb.client[port]->push(tb.traffic.full_line(true, lines[i], port));
  }
  tb.drain(20000);
  tb.steps(100);
  std::vector<uint64_t> grants;
  uint64_t seen = tb.cover.count("host.go_s");
  tb.cycle_hook = [&grants, &seen](Tb& t) {
    uint64_t now = t.cover.count("host.go_s");
    for (; seen < now; seen++) grants.push_back(t.cycle);
  };
  const size_t per_agent = lines.size() / kNumAgents;
  for (int a = 0; a < kNumAgents; a++) {
    for (size_t k = 0; k < per_agent; k++) tb.host.read_shared(a, lines[static_cast<size_t>(a) * per_agent + k]);
  }
  bool settled = settle(tb, 20000, name);
  tb.cycle_hook = nullptr;
  if (!settled) return 0.0;
  if (grants.size() != lines.size()) {
    Log::get().error("%s: %zu grants for %zu requests", name, grants.size(), lines.size());
    return 0.0;
  }
  *closest = UINT64_MAX;
  for (size_t i = 1; i < grants.size(); i++) *closest = std::min(*closest, grants[i] - grants[i - 1]);
  size_t from = grants.size() / 4;
  size_t to = 3 * grants.size() / 4;
  return static_cast<double>(grants[to] - grants[from]) / static_cast<double>(to - from);
}

// One slice sends a GO every five cycles while requests wait, and four slices together fill the DDAT channel, one
// GO every two cycles.
void test_host_go_stream(Tb& tb) {
  const char* name = "host_go_stream";
  tb.host.cfg.outbound_credits = {16, kMaxLinkCredits, kMaxLinkCredits};
  if (!bring_up(tb) || !link_up(tb)) return;
  const size_t kLines = 192;
  std::vector<uint64_t> one;
  for (uint64_t set = 0; one.size() < kLines; set++) one.push_back(set_lines(tb, 3, set, 1, 0x3300)[0]);
  uint64_t closest = 0;
  double spacing = go_spacing(tb, one, &closest, name);
  if (spacing == 0.0) return;
  std::printf("%s: %zu GO_S from slice 3, closest two %llu cycles apart, %.2f cycles apart in the middle half\n", name,
              one.size(), ull(closest), spacing);
  std::printf("MEASURED %s one_slice_spacing %.2f closest %llu\n", name, spacing, ull(closest));
  if (closest < 5) Log::get().error("%s: two GOs of one slice %llu cycles apart, at least 5 expected", name, ull(closest));
  if (spacing > 5.0) Log::get().error("%s: GOs of one slice %.2f cycles apart with requests waiting, 5 expected", name, spacing);

  std::vector<uint64_t> four;
  for (uint64_t set = 0; four.size() < kLines; set++) {
    for (int slice = 0; slice < kNumSlices; slice++) four.push_back(set_lines(tb, slice, set, 1, 0x3400)[0]);
  }
  spacing = go_spacing(tb, four, &closest, name);
  if (spacing == 0.0) return;
  std::printf("%s: %zu GO_S from four slices, closest two %llu cycles apart, %.2f cycles apart in the middle half\n",
              name, four.size(), ull(closest), spacing);
  std::printf("MEASURED %s four_slice_spacing %.2f\n", name, spacing);
  if (spacing > 2.0) Log::get().error("%s: GOs of four slices %.2f cycles apart, one every 2 expected", name, spacing);
  tb.host.check_single_writer();
}

const TestTable kTests = {
    {"maint_write_stream_bound", test_maint_write_stream_bound},
    {"maint_agents_bound", test_maint_agents_bound},
    {"host_at_max_wait_bound", test_host_at_max_wait_bound},
    {"host_at_max_excess", test_host_at_max_excess},
    {"host_go_stream", test_host_go_stream},
};

}  // namespace
}  // namespace ia
