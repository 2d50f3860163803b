#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// SPECIFICATION FIGURES
// Host request after a pass that had to wait: its nap, its wait for a pipeline slot and its trip
constexpr uint64_t kHostNap = 15;
constexpr uint64_t kHostSlot = 16;
constexpr uint64_t kPipeTrip = 8;
// Host request whose line is resident or pending: its first pass (a slot and 2 cycles to the decision stage) and
// a replay after the last release of a lock (one cycle in flight, the nap, a slot and 2 cycles)
constexpr uint64_t kFirstPass = kHostSlot + 2;
constexpr uint64_t kReplay = 1 + kHostNap + kHostSlot + 2;
constexpr uint64_t kHitWaitFixed = kFirstPass + kReplay;
constexpr uint64_t kHitWaitSnoopFixed = kHitWaitFixed + kReplay;
// The walker's share of pipeline slots while a walk runs, one in kWalkShare
constexpr uint64_t kWalkShare = 4;
// Walk of an operation at any load: (kWalkShare + 3) x SetsPerSlice + kWalkFixed cycles
constexpr uint64_t kWalkFixed = 64;
// Revisit that starts work: its slot and its trip back to the walker
constexpr uint64_t kRevisit = kWalkShare + 11;
// Wait of an owed write-back beyond the transaction that holds its entry: one revisit and the pass of a host
// request that goes first
constexpr uint64_t kOwedWait = kRevisit + kHostNap + kHostSlot + kPipeTrip;
constexpr uint64_t kTrackerEntries = 32;

// Grants and operations that miss their bound by this factor stop the test, so a design without the bound fails in
// a short run.
constexpr uint64_t kGiveUp = 10;

// Partitions
constexpr int kScopePart = 11;
constexpr int kLoadPart = 12;
constexpr int kAgentPart = 13;
constexpr int kOtherPart = 14;
constexpr int kControlPart = 15;

int direct(int part) { return (1 << kUserDirectBit) | part; }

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

// Cycles from a request handed to the agent until its grant, zero when none came within the limit.
uint64_t time_grant(Tb& tb, int agent, uint64_t line, bool own, uint64_t limit) {
  uint64_t start = tb.cycle;
  bool sent = own ? tb.host.read_own(agent, line) : tb.host.read_shared(agent, line);
  if (!sent) return 0;
  HostState want = own ? HostState::kE : HostState::kS;
  while (!tb.stop && tb.cycle - start < limit) {
    tb.step();
    if (tb.host.state(agent, line) == want && !tb.host.busy(agent, line)) return tb.cycle - start;
  }
  return 0;
}

// An agent gives up its copy and waits for WbCmp.
bool give_up(Tb& tb, int agent, uint64_t line, const std::function<void()>& each_cycle) {
  if (tb.host.state(agent, line) == HostState::kI) return true;
  tb.host.evict(agent, line);
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.host.busy(agent, line) && tb.cycle - start < 20000) {
    if (each_cycle) each_cycle();
    tb.step();
  }
  return !tb.host.busy(agent, line);
}

uint64_t count_writes(Tb& tb) {
  uint64_t n = 0;
  for (auto& c : tb.client) n += c->writes_done;
  return n;
}

uint64_t count_accesses(Tb& tb) {
  uint64_t n = count_writes(tb);
  for (auto& c : tb.client) n += c->reads_done;
  return n;
}

// An 8-byte write at a random place in the line, which the slice merges into the line.
AxiBurst partial_write(Tb& tb, uint64_t line, int id, int user) {
  AxiBurst b;
  b.write = true;
  b.id = id;
  b.addr = (line << 6) + 8 * tb.rng.below(8);
  b.len = 0;
  b.size = 3;
  b.user = user;
  tb.traffic.fill_write(b, 0.0);
  return b;
}

// CLIENT ACCESSES THAT KEEP LINES BUSY
// Each port keeps a few accesses to the given lines queued: full-line writes, partial writes and reads in the
// proportions set.
struct Hammer {
  std::vector<uint64_t> lines;
  double p_partial = 0.0;
  double p_read = 0.0;
  int user = 0;
  int ports = 0xFF;
  size_t depth = 4;
  bool on = true;

  void step(Tb& tb) const {
    if (!on || lines.empty()) return;
    for (int p = 0; p < kNumPorts; p++) {
      if (!((ports >> p) & 1) || tb.client[p]->pending() >= depth) continue;
      uint64_t line = lines[tb.rng.below(lines.size())];
      int id = static_cast<int>(tb.rng.below(4)) * 8 + p;
      if (tb.rng.chance(p_read)) {
        tb.client[p]->push(tb.traffic.full_line(false, line, id, user));
      } else if (tb.rng.chance(p_partial)) {
        tb.client[p]->push(partial_write(tb, line, id, user));
      } else {
        tb.client[p]->push(tb.traffic.full_line(true, line, id, user));
      }
    }
  }
};

// Cycles one write holds its line, from the spacing of the writes of a write-only hammer.
uint64_t write_hold(Tb& tb, Hammer hammer, const char* name) {
  hammer.p_read = 0.0;
  for (int i = 0; i < 300 && !tb.stop; i++) {
    hammer.step(tb);
    tb.step();
  }
  const uint64_t window = 600;
  uint64_t before = count_writes(tb);
  for (uint64_t i = 0; i < window && !tb.stop; i++) {
    hammer.step(tb);
    tb.step();
  }
  uint64_t writes = count_writes(tb) - before;
  if (writes == 0) {
    Log::get().error("%s: no write of the hammer completed in %llu cycles", name, ull(window));
    tb.stop = true;
    return 0;
  }
  return (window + writes - 1) / writes;
}

// QUIET FIGURES
struct Quiet {
  uint64_t hit = 0;    // RdShared of a resident line that no agent holds
  uint64_t snoop = 0;  // RdOwn of a resident line that another agent holds in M
  uint64_t round_trip() const { return hit; }
};

Quiet quiet_figures(Tb& tb, uint64_t line_hit, uint64_t line_snoop, const char* name) {
  Quiet q;
  write_line(tb, 0, line_hit);
  write_line(tb, 0, line_snoop);
  settle(tb, 20000, name);
  q.hit = time_grant(tb, 6, line_hit, false, 5000);
  settle(tb, 20000, name);
  time_grant(tb, 7, line_snoop, true, 5000);
  tb.host.store(7, line_snoop << 6, 0x3c);
  settle(tb, 20000, name);
  q.snoop = time_grant(tb, 6, line_snoop, true, 5000);
  settle(tb, 20000, name);
  give_up(tb, 6, line_hit, nullptr);
  give_up(tb, 6, line_snoop, nullptr);
  settle(tb, 20000, name);
  if (q.hit == 0 || q.snoop == 0) {
    Log::get().error("%s: a quiet host request was not granted (hit %llu, snoop %llu)", name, ull(q.hit),
                     ull(q.snoop));
    tb.stop = true;
  }
  return q;
}

// HOST REQUESTS IN TURN
// Agents take turns asking for one line, each request sent once the one before it is granted. A request that finds
// another agent holding the line must snoop it. Each wait is checked against its bound, given by bound_of, and the
// longest is reported.
struct TurnResult {
  uint64_t grants = 0;
  uint64_t snooped = 0;  // requests sent while another agent held the line in a state they must snoop
  uint64_t longest = 0;
  uint64_t longest_bound = 0;
  bool failed = false;
};

struct TurnPlan {
  std::vector<int> agents;
  uint64_t turns = 0;
  uint64_t line = 0;
  bool rd_own_only = false;
  // client accesses that must complete after a grant before the next request, so that each request finds the line
  // busy with them
  uint64_t accesses_between = 0;
};

// Cycles allowed for the client accesses between two requests
constexpr uint64_t kResumeLimit = 3000;

TurnResult run_turns(Tb& tb, const TurnPlan& plan, const Quiet& quiet,
                     const std::function<uint64_t(bool snoops, uint64_t sent)>& bound_of,
                     const std::function<void()>& each_cycle, const char* name) {
  TurnResult result;
  bool granted = false;
  int waiting_agent = -1;
  tb.host.on_grant = [&](int agent, uint64_t line) {
    if (agent == waiting_agent && line == plan.line) granted = true;
  };
  for (uint64_t t = 0; t < plan.turns && !tb.stop; t++) {
    int agent = plan.agents[t % plan.agents.size()];
    HostState s = tb.host.state(agent, plan.line);
    if (s == HostState::kE || s == HostState::kM || tb.host.busy(agent, plan.line)) {
      if (!give_up(tb, agent, plan.line, each_cycle)) {
        Log::get().error("%s: agent %d could not give up line %09llx", name, agent, ull(plan.line));
        tb.stop = true;
        break;
      }
      s = tb.host.state(agent, plan.line);
    }
    bool own = plan.rd_own_only || (t & 1) || s == HostState::kS;
    // RdOwn snoops every other holder, RdShared only an owner
    bool snoops = false;
    for (int a = 0; a < kNumAgents; a++) {
      HostState other = tb.host.state(a, plan.line);
      if (a == agent || other == HostState::kI) continue;
      snoops = snoops || own || other == HostState::kE || other == HostState::kM;
    }
    granted = false;
    waiting_agent = agent;
    uint64_t sent = tb.cycle;
    if (!(own ? tb.host.read_own(agent, plan.line) : tb.host.read_shared(agent, plan.line))) {
      Log::get().error("%s: the host model refused agent %d's request", name, agent);
      tb.stop = true;
      break;
    }
    uint64_t bound = bound_of(snoops, sent);
    while (!tb.stop && !granted && tb.cycle - sent <= kGiveUp * bound) {
      if (each_cycle) each_cycle();
      tb.step();
    }
    // the bound of a request whose wait overlapped an operation is known once it is granted
    bound = bound_of(snoops, sent);
    uint64_t wait = tb.cycle - sent;
    if (!granted) {
      tb.host.describe(stdout);
      Log::get().error("%s: grant %llu, agent %d %s of line %09llx not granted within %llu cycles, bound %llu", name,
                       ull(t), agent, own ? "RdOwn" : "RdShared", ull(plan.line), ull(wait), ull(bound));
      result.failed = true;
      result.longest = wait;
      result.longest_bound = bound;
      tb.stop = true;
      break;
    }
    result.grants++;
    result.snooped += snoops;
    if (wait > result.longest) {
      result.longest = wait;
      result.longest_bound = bound;
    }
    if (wait > bound) {
      Log::get().error("%s: grant %llu, agent %d %s of line %09llx took %llu cycles, bound %llu", name, ull(t), agent,
                       own ? "RdOwn" : "RdShared", ull(plan.line), ull(wait), ull(bound));
      result.failed = true;
    }
    if (own && tb.host.state(agent, plan.line) == HostState::kE) {
      tb.host.store(agent, (plan.line << 6) + tb.rng.below(64), static_cast<uint8_t>(tb.rng.below(256)));
    }
    uint64_t resumed = tb.cycle;
    uint64_t accesses = count_accesses(tb);
    while (!tb.stop && count_accesses(tb) < accesses + plan.accesses_between) {
      if (each_cycle) each_cycle();
      tb.step();
      if (tb.cycle - resumed > kResumeLimit) {
        Log::get().error("%s: invalid load, %llu of %llu client accesses completed in the %llu cycles after grant "
                         "%llu",
                         name, ull(count_accesses(tb) - accesses), ull(plan.accesses_between), ull(kResumeLimit),
                         ull(t));
        tb.stop = true;
      }
    }
    for (uint64_t i = 0, gap = tb.rng.below(8); i < gap && !tb.stop; i++) {
      if (each_cycle) each_cycle();
      tb.step();
    }
  }
  tb.host.on_grant = nullptr;
  return result;
}

void report_turns(const char* name, const char* what, const TurnResult& r) {
  std::printf("%s: %s, %llu grants (%llu that must snoop another agent), longest wait %llu cycles against "
              "its bound of %llu\n",
              name, what, ull(r.grants), ull(r.snooped), ull(r.longest), ull(r.longest_bound));
  std::printf("MEASURED %s grant_cycles %llu bound %llu\n", name, ull(r.longest), ull(r.longest_bound));
}

// Quiet checks after a hit-wait test: data of the line and of the agents' copies, directory, occupancy.
void close_checks(Tb& tb, const std::vector<uint64_t>& lines, const char* name) {
  if (!settle(tb, 50000, name)) return;
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (uint64_t line : lines) read_line(tb, 5, line);
  compare_recount(tb, name);
}

// HIT-WAIT BOUND
// The granting pass of a request whose line is resident or pending reaches the decision stage within T + 52 cycles
// of the request reaching its slice, or T + R + 86 when it must snoop. T, the last release of a lock that the
// transactions in flight at its first pass hold, is given as the longest of them. The pins add the link and the GO
// with its data, which the quiet grant of the same kind contains, and the quiet snoop's grant also contains R. Under
// load the pass that takes the answer may wait for its slot as well.
uint64_t hit_wait_bound(const Quiet& quiet, bool snoops, uint64_t longest) {
  if (snoops) return quiet.snoop + longest + kHitWaitSnoopFixed + kHostSlot;
  return quiet.hit + longest + kHitWaitFixed;
}

struct HitWaitCase {
  double p_partial = 0.0;
  double p_read = 0.0;
  std::vector<int> agents;
  uint64_t turns = 24;
  uint64_t min_snooped = 0;  // requests that must find another agent holding the line
  bool own_only = false;
  bool keep_shared = false;  // an owner downgraded by a client read always keeps a shared copy
};

// All eight ports access one dirty line while agents take turns asking for it.
void run_hit_wait(Tb& tb, const HitWaitCase& hc, const char* name) {
  if (hc.keep_shared) tb.host.cfg.p_keep = 1.0;
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kAgentPart);
  const int slice = 2;
  const uint64_t line = set_lines(tb, slice, 21, 1, 0x4400)[0];
  Quiet quiet = quiet_figures(tb, set_lines(tb, slice, 22, 1, 0x4400)[0], set_lines(tb, slice, 23, 1, 0x4400)[0], name);
  if (tb.stop) return;
  write_line(tb, 1, line);

  Hammer hammer;
  hammer.lines = {line};
  hammer.p_partial = hc.p_partial;
  hammer.p_read = hc.p_read;
  const uint64_t hold = write_hold(tb, hammer, name);
  if (!settle(tb, 20000, name)) return;
  // a write to a line an agent holds first back-invalidates it
  const uint64_t longest = hold + quiet.round_trip();
  auto each_cycle = [&]() { hammer.step(tb); };
  TurnPlan plan;
  plan.agents = hc.agents;
  plan.turns = hc.turns;
  plan.line = line;
  plan.accesses_between = 2;
  plan.rd_own_only = hc.own_only;
  uint64_t writes_before = count_writes(tb);
  TurnResult r = run_turns(
      tb, plan, quiet, [&](bool snoops, uint64_t) { return hit_wait_bound(quiet, snoops, longest); },
      each_cycle, name);
  uint64_t writes = count_writes(tb) - writes_before;
  std::printf("%s: write hold %llu cycles, quiet grant %llu (hit) and %llu (snoop), %llu client writes during the "
              "requests\n",
              name, ull(hold), ull(quiet.hit), ull(quiet.snoop), ull(writes));
  report_turns(name, "requests hitting a line that eight ports access", r);
  if (!r.failed && writes == 0 && hc.p_read < 1.0) {
    Log::get().error("%s: invalid load, no client write during %llu grants", name, ull(r.grants));
  }
  if (!r.failed && r.snooped < hc.min_snooped) {
    Log::get().error("%s: invalid load, %llu requests had to snoop another agent, at least %llu needed", name,
                     ull(r.snooped), ull(hc.min_snooped));
  }
  hammer.on = false;
  close_checks(tb, {line}, name);
}

void test_host_hit_wait_writes(Tb& tb) {
  HitWaitCase hc;
  hc.agents = {0, 1, 2};
  run_hit_wait(tb, hc, "host_hit_wait_writes");
}

void test_host_hit_wait_partial(Tb& tb) {
  HitWaitCase hc;
  hc.p_partial = 0.6;
  hc.agents = {0, 1};
  run_hit_wait(tb, hc, "host_hit_wait_partial");
}

void test_host_hit_wait_mixed(Tb& tb) {
  HitWaitCase hc;
  hc.p_partial = 0.3;
  hc.p_read = 0.5;
  hc.turns = 30;
  hc.agents = {3, 4, 5};
  run_hit_wait(tb, hc, "host_hit_wait_mixed");
}

// Reads only and RdOwn only, so the agent granted last still holds the line when the next one asks and most requests
// must snoop it, while each read of an owned line downgrades the owner first.
void test_host_hit_wait_snoop(Tb& tb) {
  HitWaitCase hc;
  hc.p_read = 1.0;
  hc.turns = 30;
  hc.agents = {0, 1, 2};
  hc.own_only = true;
  hc.keep_shared = true;
  hc.min_snooped = 20;
  run_hit_wait(tb, hc, "host_hit_wait_snoop");
}

// Each round starts a client read of a line that is not resident, and seven ports start writing the line, so writes
// queue behind the fill. A request for the line follows a few cycles later. It waits for the fill with a write merged
// into it, then for the claim to take hold.
void test_host_hit_wait_fill(Tb& tb) {
  const char* name = "host_hit_wait_fill";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kAgentPart);
  const int slice = 3;
  const int kSlowFill = 300;
  const uint64_t kRounds = 8;
  Quiet quiet = quiet_figures(tb, set_lines(tb, slice, 40, 1, 0x4500)[0], set_lines(tb, slice, 41, 1, 0x4500)[0], name);
  if (tb.stop) return;
  const uint64_t hot = set_lines(tb, slice, 42, 1, 0x4500)[0];
  write_line(tb, 0, hot);
  Hammer hammer;
  hammer.lines = {hot};
  hammer.p_partial = 0.5;
  const uint64_t hold = write_hold(tb, hammer, name);
  if (!settle(tb, 20000, name)) return;

  tb.mem[slice]->latency = kSlowFill;
  tb.mem[slice]->jitter = 0;
  const uint64_t miss_line = set_lines(tb, slice, 43, 1, 0x4500)[0];
  uint64_t start = tb.cycle;
  uint64_t reads_before = tb.client[4]->reads_done;
  tb.client[4]->push(tb.traffic.full_line(false, miss_line, 4));
  while (!tb.stop && tb.client[4]->reads_done == reads_before && tb.cycle - start < 20000) tb.step();
  const uint64_t quiet_miss = tb.cycle - start;
  if (!settle(tb, 20000, name)) return;
  // the fill in flight with one write merged into it, or a write with its back-invalidate
  const uint64_t longest = std::max(quiet_miss + hold, hold + quiet.round_trip());

  TurnResult all;
  std::vector<uint64_t> lines;
  for (uint64_t round = 0; round < kRounds && !tb.stop; round++) {
    const uint64_t line = set_lines(tb, slice, 50 + round, 1, 0x4600)[0];
    lines.push_back(line);
    hammer.lines = {line};
    tb.client[7]->push(tb.traffic.full_line(false, line, 7));
    hammer.ports = 0x7F;
    // the read's AR is taken first, then the writes start and queue behind the fill, then the request is sent
    uint64_t lead = 4 + tb.rng.below(8);
    for (uint64_t i = 0; i < lead && !tb.stop; i++) tb.step();
    uint64_t head_start = 4 + tb.rng.below(20);
    for (uint64_t i = 0; i < head_start && !tb.stop; i++) {
      hammer.step(tb);
      tb.step();
    }
    TurnPlan plan;
    plan.agents = {static_cast<int>(round % 3)};
    plan.turns = 1;
    plan.line = line;
    plan.rd_own_only = (round & 1) != 0;
    TurnResult r = run_turns(
        tb, plan, quiet, [&](bool snoops, uint64_t) { return hit_wait_bound(quiet, snoops, longest); },
        [&]() { hammer.step(tb); }, name);
    all.grants += r.grants;
    all.snooped += r.snooped;
    all.failed = all.failed || r.failed;
    if (r.longest > all.longest) {
      all.longest = r.longest;
      all.longest_bound = r.longest_bound;
    }
    for (int i = 0; i < 100 && !tb.stop; i++) {
      hammer.step(tb);
      tb.step();
    }
    hammer.on = false;
    if (!settle(tb, 50000, name)) return;
    hammer.on = true;
  }
  std::printf("%s: quiet miss %llu cycles with memory reads of %d cycles, write hold %llu, quiet grant %llu and %llu\n",
              name, ull(quiet_miss), kSlowFill, ull(hold), ull(quiet.hit), ull(quiet.snoop));
  report_turns(name, "requests for lines whose fill was in flight, written by seven ports", all);
  hammer.on = false;
  tb.mem[slice]->latency = 45;
  close_checks(tb, lines, name);
}

// MAINTENANCE
uint64_t start_op(Tb& tb, int op, bool by_part, int part, uint64_t first, uint64_t last) {
  tb.apb_write(IA_LLC_MAINT_FIRST_LO_OFFSET, static_cast<uint32_t>(first << 6));
  tb.apb_write(IA_LLC_MAINT_FIRST_HI_OFFSET, static_cast<uint32_t>((first << 6) >> 32) & IA_LLC_MAINT_FIRST_HI_ADDR_MASK);
  tb.apb_write(IA_LLC_MAINT_LAST_LO_OFFSET, static_cast<uint32_t>(last << 6));
  tb.apb_write(IA_LLC_MAINT_LAST_HI_OFFSET, static_cast<uint32_t>((last << 6) >> 32) & IA_LLC_MAINT_LAST_HI_ADDR_MASK);
  uint64_t before = tb.cycle;
  uint32_t ctrl = static_cast<uint32_t>(op) | IA_LLC_MAINT_CTRL_START_MASK;
  if (by_part) {
    ctrl |= IA_LLC_MAINT_CTRL_BY_PART_MASK |
            ((static_cast<uint32_t>(part) << IA_LLC_MAINT_CTRL_PART_SHIFT) & IA_LLC_MAINT_CTRL_PART_MASK);
  }
  tb.apb_write(IA_LLC_MAINT_CTRL_OFFSET, ctrl);
  return before;
}

const char* op_name(int op) {
  return op == IA_LLC_MAINT_OP_CLEAN ? "CLEAN" : op == IA_LLC_MAINT_OP_INVAL ? "INVAL" : "CLEAN_INV";
}

// Follows MAINT_STATUS with one read after the other while each_cycle runs before every clock.
class DonePoll {
 public:
  explicit DonePoll(Tb& tb) : tb_(tb) {}
  void begin(uint64_t first_cycle) {
    first_ = first_cycle;
    seen_ = false;
    polling_ = false;
    clear_at_ = first_cycle;
  }
  // Call once a cycle, before the clock.
  void poll() {
    if (seen_) return;
    if (polling_) {
      const ApbDriver::Op* op = tb_.apb_driver.result(handle_);
      if (!op || !op->done) return;
      polling_ = false;
      if (op->slverr) {
        Log::get().error("MAINT_STATUS answered PSLVERR");
        tb_.stop = true;
        return;
      }
      // read data is sampled in the setup phase
      if (op->rdata & IA_LLC_MAINT_STATUS_REFUSED_MASK) {
        Log::get().error("the maintenance start was refused, MAINT_STATUS %08x", op->rdata);
        tb_.stop = true;
        return;
      }
      if (op->rdata & IA_LLC_MAINT_STATUS_DONE_MASK) {
        seen_ = true;
        done_by_ = pushed_ + 1;
        return;
      }
      clear_at_ = pushed_ + 1;
    }
    pushed_ = tb_.cycle;
    handle_ = tb_.apb_driver.push(false, IA_LLC_MAINT_STATUS_OFFSET);
    polling_ = true;
  }
  bool seen() const { return seen_; }
  // DONE was still clear after this many cycles of the operation
  uint64_t at_least() const { return clear_at_ > first_ ? clear_at_ - first_ : 0; }
  uint64_t at_most() const { return done_by_ - first_; }
  uint64_t elapsed() const { return tb_.cycle - first_; }
  void clear() {
    if (tb_.stop) return;
    tb_.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK | IA_LLC_MAINT_STATUS_REFUSED_MASK);
  }

 private:
  Tb& tb_;
  uint64_t first_ = 0;
  uint64_t pushed_ = 0;
  size_t handle_ = 0;
  bool polling_ = false;
  bool seen_ = false;
  uint64_t clear_at_ = 0;
  uint64_t done_by_ = 0;
};

// Walk of the sets of a slice under a saturating load
uint64_t walk_bound(const Tb& tb) {
  return (kWalkShare + 3) * static_cast<uint64_t>(tb.build.sets_per_slice) + kWalkFixed;
}

// A request for a line in the range of a running CLEAN, while eight ports write the line and agents take turns.
// Requests that overlap an operation may also wait for the walker's work on the set of the line: the slot of its
// first pass, two revisits, the transaction in flight, the walker's own back-invalidate and the write-back's
// response from memory.
void test_host_hit_wait_walk(Tb& tb) {
  const char* name = "host_hit_wait_walk";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kAgentPart);
  const int bits = tb.build.set_bits();
  const uint64_t kLines = 16;
  const uint64_t first = la_of(0x4700, 24, 0, bits) & ~3ULL;
  const uint64_t last = first + kLines - 1;
  const uint64_t hot = first + 6;
  const int slice = slice_of(hot);
  Quiet quiet = quiet_figures(tb, set_lines(tb, slice, 60, 1, 0x4700)[0], set_lines(tb, slice, 61, 1, 0x4700)[0], name);
  if (tb.stop) return;
  for (uint64_t i = 0; i < kLines; i++) write_line(tb, static_cast<int>(i & 7), first + i);
  Hammer hammer;
  hammer.lines = {hot};
  hammer.p_partial = 0.5;
  const uint64_t hold = write_hold(tb, hammer, name);
  if (!settle(tb, 20000, name)) return;
  const uint64_t mem_latency = static_cast<uint64_t>(tb.mem[slice]->latency);
  const uint64_t longest = hold + quiet.round_trip();
  const uint64_t walker_work = (kWalkShare + 3) + 2 * kRevisit + longest + quiet.round_trip() + mem_latency;
  const uint64_t per_slice = kLines / kNumSlices;
  const uint64_t op_bound = walk_bound(tb) + per_slice * (2 * kRevisit + longest + quiet.round_trip()) + 2 * mem_latency;

  DonePoll done(tb);
  bool running = false;
  uint64_t op_first = 0;
  uint64_t ops = 0;
  const uint64_t kOps = 3;
  uint64_t longest_op = 0;
  // intervals of the operations, to give a request that overlapped one the walker's work on top
  std::vector<std::pair<uint64_t, uint64_t>> op_spans;
  auto each_cycle = [&]() {
    hammer.step(tb);
    if (!running) return;
    done.poll();
    if (done.seen()) {
      running = false;
      op_spans.back().second = tb.cycle;
      longest_op = std::max(longest_op, done.at_most());
      std::printf("%s: CLEAN %llu done between %llu and %llu cycles after its start, bound %llu\n", name, ull(ops),
                  ull(done.at_least()), ull(done.at_most()), ull(op_bound));
      if (done.at_least() > op_bound) {
        Log::get().error("%s: CLEAN %llu took at least %llu cycles, bound %llu", name, ull(ops), ull(done.at_least()),
                         ull(op_bound));
      }
    } else if (done.elapsed() > kGiveUp * op_bound) {
      Log::get().error("%s: CLEAN %llu not done after %llu cycles, bound %llu", name, ull(ops), ull(done.elapsed()),
                       ull(op_bound));
      tb.stop = true;
    }
  };
  auto bound_of = [&](bool snoops, uint64_t sent) {
    uint64_t bound = hit_wait_bound(quiet, snoops, longest);
    for (const auto& span : op_spans) {
      if (span.first <= tb.cycle && span.second >= sent) return bound + walker_work;
    }
    return bound;
  };

  TurnPlan plan;
  plan.agents = {0, 1, 2};
  plan.turns = 6;
  plan.line = hot;
  plan.accesses_between = 1;
  TurnResult all;
  while (ops < kOps && !tb.stop) {
    // the writes stop for the register writes of the start, which take a few cycles
    uint64_t before = start_op(tb, IA_LLC_MAINT_OP_CLEAN, false, 0, first, last);
    op_first = before + 3;
    done.begin(op_first);
    running = true;
    ops++;
    op_spans.push_back({op_first, UINT64_MAX});
    TurnResult r = run_turns(tb, plan, quiet, bound_of, each_cycle, name);
    all.grants += r.grants;
    all.snooped += r.snooped;
    all.failed = all.failed || r.failed;
    if (r.longest > all.longest) {
      all.longest = r.longest;
      all.longest_bound = r.longest_bound;
    }
    while (!tb.stop && running) {
      each_cycle();
      tb.step();
    }
    if (!tb.stop) done.clear();
  }
  std::printf("%s: write hold %llu cycles, quiet grant %llu and %llu, walker work on a set %llu, longest CLEAN %llu\n",
              name, ull(hold), ull(quiet.hit), ull(quiet.snoop), ull(walker_work), ull(longest_op));
  std::printf("MEASURED %s operation_cycles %llu bound %llu\n", name, ull(longest_op), ull(op_bound));
  report_turns(name, "requests for a line of a running CLEAN that eight ports write", all);
  hammer.on = false;
  std::vector<uint64_t> lines;
  for (uint64_t i = 0; i < kLines; i++) lines.push_back(first + i);
  close_checks(tb, lines, name);
}

// WALKER UNDER A SATURATING LOAD
enum class LoadKind { kReadMiss, kWriteHit, kStash };

// All eight ports keep one slice busy: read misses of new lines, writes that hit resident lines, or stashes of new
// lines on ports 0 and 1 with write hits on the others. New lines go to sets 64 and up, away from the scope.
class SliceLoad {
 public:
  SliceLoad(Tb& tb, LoadKind kind) : tb_(tb), kind_(kind) {}

  int slice = 0;
  bool on = false;
  std::vector<uint64_t> hit_lines;     // resident lines outside the scope
  std::vector<uint64_t> scope_lines;   // lines of the scope that writes may hit, empty when none may
  std::set<uint64_t>* touched = nullptr;

  void step() {
    if (!on) return;
    for (int p = 0; p < kNumPorts; p++) {
      AxiClient& c = *tb_.client[p];
      if (c.pending() >= 8) continue;
      int id = static_cast<int>(tb_.rng.below(8)) * 8 + p;
      if (kind_ == LoadKind::kReadMiss) {
        c.push(tb_.traffic.full_line(false, fresh(), id, direct(kLoadPart)));
      } else if (kind_ == LoadKind::kStash && p < 2) {
        c.push(tb_.traffic.full_line(true, fresh(), id, direct(kLoadPart) | (1 << kUserStashBit)));
      } else {
        uint64_t line = pick_hit();
        if (touched) touched->insert(line);
        if (tb_.rng.chance(0.6)) {
          c.push(partial_write(tb_, line, id, direct(kLoadPart)));
        } else {
          c.push(tb_.traffic.full_line(true, line, id, direct(kLoadPart)));
        }
      }
      pushed_++;
    }
  }

  uint64_t pushed() const { return pushed_; }

 private:
  uint64_t fresh() {
    uint64_t line = la_of(next_tag_, next_set_, slice, tb_.build.set_bits());
    if (++next_set_ == static_cast<uint64_t>(tb_.build.sets_per_slice)) {
      next_set_ = 64;
      next_tag_++;
    }
    return line;
  }
  uint64_t pick_hit() {
    if (!scope_lines.empty() && tb_.rng.chance(0.25)) return scope_lines[tb_.rng.below(scope_lines.size())];
    return hit_lines[tb_.rng.below(hit_lines.size())];
  }

  Tb& tb_;
  LoadKind kind_;
  uint64_t next_set_ = 64;
  uint64_t next_tag_ = 0x20000;
  uint64_t pushed_ = 0;
};

// Agents ask for lines of the scope: RdShared and RdOwn with stores and evictions, or, while INVAL runs, only
// RdShared of lines that are clean, because INVAL may drop dirty data.
class ScopeAgents {
 public:
  explicit ScopeAgents(Tb& tb) : tb_(tb) {}

  std::vector<int> agents = {5, 6, 7};
  std::vector<uint64_t> lines;
  bool shared_only = false;
  bool on = false;
  std::set<uint64_t>* touched = nullptr;
  uint64_t asked = 0;

  void step() {
    if (!on || lines.empty()) return;
    for (int agent : agents) {
      if (!tb_.rng.chance(0.12)) continue;
      uint64_t line = lines[tb_.rng.below(lines.size())];
      if (tb_.host.busy(agent, line)) continue;
      HostState s = tb_.host.state(agent, line);
      bool acted = false;
      if (s == HostState::kI) {
        acted = (shared_only || tb_.rng.chance(0.5)) ? tb_.host.read_shared(agent, line) : tb_.host.read_own(agent, line);
        asked += acted;
      } else if (shared_only) {
        continue;
      } else if (s == HostState::kE || (s == HostState::kM && tb_.rng.chance(0.5))) {
        acted = tb_.host.store(agent, (line << 6) + tb_.rng.below(64), static_cast<uint8_t>(tb_.rng.below(256)));
      } else {
        acted = tb_.host.evict(agent, line);
      }
      if (acted && touched) touched->insert(line);
    }
  }

 private:
  Tb& tb_;
};

// Memory expectations of one operation, read by backdoor at DONE: each byte of the scope holds a value that a read
// with its AR at the start and its data at DONE could return. INVAL may also leave what memory held at the start
// or anything written to memory while it ran.
class MemoryCheck {
 public:
  MemoryCheck(Tb& tb, int op, const std::vector<uint64_t>& lines) : tb_(tb), op_(op), lines_(lines) {}
  ~MemoryCheck() {
    tb_.store.on_commit = nullptr;
    tb_.golden_hold = UINT64_MAX;
  }

  void at_start(uint64_t before) {
    start_ = before;
    tb_.golden_hold = before;
    if (op_ == IA_LLC_MAINT_OP_INVAL) {
      for (uint64_t line : lines_) snapshot_[key(line)] = tb_.store.line(key(line)).data;
      tb_.store.on_commit = [this](uint64_t line_addr, const Golden::BaseLine& stored) {
        if (snapshot_.count(line_addr)) journal_[line_addr].push_back(stored.data);
      };
    }
  }

  int at_done(const char* name) {
    std::vector<uint32_t> found;
    int wrong = 0;
    for (uint64_t line : lines_) {
      uint64_t la = key(line);
      const auto& data = tb_.store.line(la).data;
      for (int b = 0; b < kLineBytes; b++) {
        tb_.golden.matching_writes(la + static_cast<uint64_t>(b), data[b], start_, tb_.cycle, &found);
        if (!found.empty() || allowed(la, b, data[b])) continue;
        if (wrong < 4) {
          Log::get().error("%s: at DONE of %s, memory byte %010llx holds %02x, which no write ordered before the "
                           "start or since gave it",
                           name, op_name(op_), ull(la + static_cast<uint64_t>(b)), data[b]);
        }
        wrong++;
        break;
      }
    }
    tb_.store.on_commit = nullptr;
    tb_.golden_hold = UINT64_MAX;
    return wrong;
  }

 private:
  uint64_t key(uint64_t line) const { return tb_.golden.mask(line << 6); }
  bool allowed(uint64_t la, int b, uint8_t value) const {
    if (op_ != IA_LLC_MAINT_OP_INVAL) return false;
    auto it = snapshot_.find(la);
    if (it != snapshot_.end() && it->second[b] == value) return true;
    auto jt = journal_.find(la);
    if (jt == journal_.end()) return false;
    for (const auto& data : jt->second) {
      if (data[b] == value) return true;
    }
    return false;
  }

  Tb& tb_;
  int op_;
  std::vector<uint64_t> lines_;
  uint64_t start_ = 0;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> snapshot_;
  std::unordered_map<uint64_t, std::vector<std::array<uint8_t, kLineBytes>>> journal_;
};

struct OpPlan {
  int op;
  bool by_part;
};

// Sixteen lines of tag 0x2100 in sets 8 to 11 of every slice form the range, and with sixteen lines of tag 0x2101
// in the same sets they are the lines of the scope partition. Before each operation the even lines are written and
// the odd ones read, agents take a few of them, and the load runs for a while on the operation's slice.
void run_walker_load(Tb& tb, LoadKind kind, const std::vector<OpPlan>& plans, const char* name) {
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kScopePart);
  tb.max_cycles = 2000000;
  const int bits = tb.build.set_bits();
  const uint64_t kRangeLines = 16;
  const uint64_t first = la_of(0x2100, 8, 0, bits) & ~3ULL;
  const uint64_t last = first + kRangeLines - 1;
  const uint64_t second = la_of(0x2101, 8, 0, bits) & ~3ULL;
  std::vector<uint64_t> range_lines, part_lines;
  for (uint64_t i = 0; i < kRangeLines; i++) {
    range_lines.push_back(first + i);
    part_lines.push_back(first + i);
    part_lines.push_back(second + i);
  }

  // quiet figures of the load's slice, from slice 0
  Quiet quiet = quiet_figures(tb, set_lines(tb, 0, 200, 1, 0x4800)[0], set_lines(tb, 0, 201, 1, 0x4800)[0], name);
  if (tb.stop) return;
  uint64_t start = tb.cycle;
  uint64_t reads_before = tb.client[3]->reads_done;
  tb.client[3]->push(tb.traffic.full_line(false, set_lines(tb, 0, 202, 1, 0x4800)[0], 3));
  while (!tb.stop && tb.client[3]->reads_done == reads_before && tb.cycle - start < 20000) tb.step();
  const uint64_t quiet_miss = tb.cycle - start;

  // resident lines for the write hits, sets 64 to 127 of every slice
  std::array<std::vector<uint64_t>, kNumSlices> hits;
  for (int s = 0; s < kNumSlices; s++) {
    for (uint64_t set = 64; set < 128; set++) hits[static_cast<size_t>(s)].push_back(set_lines(tb, s, set, 1, 0x4900)[0]);
  }
  if (kind != LoadKind::kReadMiss) {
    for (int s = 0; s < kNumSlices; s++) {
      for (size_t i = 0; i < hits[static_cast<size_t>(s)].size(); i++) {
        int port = static_cast<int>(i % kNumPorts);
        while (!tb.stop && tb.client[port]->pending() >= 8) tb.step();
        tb.client[port]->push(tb.traffic.full_line(true, hits[static_cast<size_t>(s)][i], port, direct(kLoadPart)));
      }
    }
    if (!settle(tb, 50000, name)) return;
  }
  uint64_t hold = 0;
  if (kind != LoadKind::kReadMiss) {
    Hammer hammer;
    hammer.lines = {hits[0][0]};
    hammer.p_partial = 0.3;
    hold = write_hold(tb, hammer, name);
    if (!settle(tb, 20000, name)) return;
  }
  for (auto& c : tb.client) c->max_reads = 16;

  // The longest transaction in flight on a recorded way or holding a tracker entry: a read miss under load, which can
  // wait for the AR and R beats of every other entry, a write with its back-invalidate, or a host request that snoops.
  const uint64_t longest = std::max({quiet_miss + 3 * kTrackerEntries, hold + quiet.round_trip(), quiet.snoop});
  const uint64_t mem_latency = static_cast<uint64_t>(tb.mem[0]->latency);

  uint64_t worst = 0, worst_bound = 0;
  for (size_t n = 0; n < plans.size() && !tb.stop; n++) {
    const OpPlan& plan = plans[n];
    const bool inval = plan.op == IA_LLC_MAINT_OP_INVAL;
    const int slice = static_cast<int>(n % kNumSlices);
    const std::vector<uint64_t>& scope_lines = plan.by_part ? part_lines : range_lines;

    // scope lines: even ones dirty, odd ones clean, all of the scope partition
    for (uint64_t line : part_lines) {
      for (int a = 0; a < kNumAgents; a++) give_up(tb, a, line, nullptr);
    }
    if (!settle(tb, 20000, name)) return;
    for (size_t i = 0; i < part_lines.size(); i++) {
      int port = static_cast<int>(i % kNumPorts);
      while (!tb.stop && tb.client[port]->pending() >= 8) tb.step();
      uint64_t line = part_lines[i];
      bool even = ((line - first) & 1) == 0;
      tb.client[port]->push(tb.traffic.full_line(even, line, port, direct(kScopePart)));
    }
    if (!settle(tb, 20000, name)) return;
    // A line that an agent allocated while it was out of the cache is not in the scope of a partition operation.
    std::vector<uint64_t> scope;
    for (uint64_t line : scope_lines) {
      uint64_t word = 0;
      if (!plan.by_part || tb.find_way(line, &word) < 0 || entry_part(word) == kScopePart) scope.push_back(line);
    }
    // Odd lines left dirty by the last operation are counted dirty too.
    std::vector<uint64_t> clean;
    std::set<uint64_t> dirty;
    for (uint64_t line : scope) {
      uint64_t word = 0;
      int way = tb.find_way(line, &word);
      if (way >= 0 && entry_state(word) == kStateD) {
        dirty.insert(line);
      } else {
        clean.push_back(line);
      }
    }
    // agents hold some lines of the load's slice at the start, in M except before INVAL
    std::vector<uint64_t> slice_scope;
    for (uint64_t line : scope) {
      if (slice_of(line) == slice) slice_scope.push_back(line);
    }
    for (size_t i = 0; i < 3 && i < slice_scope.size(); i++) {
      uint64_t line = slice_scope[i];
      int agent = 5 + static_cast<int>(i);
      if (inval) {
        if (!dirty.count(line)) tb.host.read_shared(agent, line);
      } else {
        tb.host.read_own(agent, line);
      }
    }
    if (!settle(tb, 20000, name)) return;
    for (size_t i = 0; i < 3 && i < slice_scope.size() && !inval; i++) {
      tb.host.store(5 + static_cast<int>(i), slice_scope[i] << 6, static_cast<uint8_t>(0x40 + n));
    }

    std::set<uint64_t> touched;
    SliceLoad load(tb, kind);
    load.slice = slice;
    load.hit_lines = hits[static_cast<size_t>(slice)];
    // The writes of the load hit every line of the scope in the loaded slice, the agents half of the scope, so
    // that the other half in the other slices is left untouched for the checks.
    std::vector<uint64_t> busy_half;
    for (uint64_t line : scope) {
      if (((line - first) & 2) == 0) busy_half.push_back(line);
    }
    if (!inval) {
      for (uint64_t line : scope) {
        if (slice_of(line) == slice) load.scope_lines.push_back(line);
      }
    }
    load.touched = &touched;
    load.on = true;
    ScopeAgents agents(tb);
    for (uint64_t line : inval ? clean : busy_half) {
      if (((line - first) & 2) == 0) agents.lines.push_back(line);
    }
    agents.shared_only = inval;
    agents.touched = &touched;
    agents.on = true;
    for (int i = 0; i < 1000 && !tb.stop; i++) {
      load.step();
      agents.step();
      tb.step();
    }
    uint64_t pushed_before = load.pushed();
    uint64_t asked_before = agents.asked;

    // bound of the operation on the load's slice
    uint64_t sets_with_work = 0, ways_with_work = 0, write_backs = 0;
    {
      std::set<uint64_t> sets;
      for (uint64_t line : scope) {
        if (slice_of(line) != slice) continue;
        uint64_t word = 0;
        if (tb.find_way(line, &word) < 0) continue;
        bool held = false;
        for (int a = 0; a < kNumAgents; a++) held = held || tb.host.state(a, line) != HostState::kI;
        if (entry_state(word) == kStateD || held || plan.op != IA_LLC_MAINT_OP_CLEAN) {
          sets.insert(set_of(line, bits));
          ways_with_work++;
        }
        if (entry_state(word) == kStateD || held) write_backs++;
      }
      sets_with_work = sets.size();
    }
    // every way with work takes at most two passes that start work, every set with work waits for the transaction
    // in flight on it and one host round trip, every write-back may be owed an entry, and the drain follows
    const uint64_t bound = walk_bound(tb) + 2 * ways_with_work * kRevisit +
                           sets_with_work * (longest + quiet.round_trip()) + write_backs * (longest + kOwedWait) +
                           longest + mem_latency;

    MemoryCheck memory(tb, plan.op, scope);
    uint64_t before = start_op(tb, plan.op, plan.by_part, kScopePart, first, last);
    memory.at_start(before);
    const uint64_t op_first = before + 3;
    DonePoll done(tb);
    done.begin(op_first);
    while (!tb.stop && !done.seen()) {
      load.step();
      agents.step();
      done.poll();
      tb.step();
      if (done.elapsed() > kGiveUp * bound) {
        std::printf("MEASURED %s %s_%s_cycles %llu bound %llu (not done)\n", name, op_name(plan.op),
                    plan.by_part ? "part" : "range", ull(done.elapsed()), ull(bound));
        Log::get().error("%s: %s %s on slice %d not done after %llu cycles, bound %llu", name, op_name(plan.op),
                         plan.by_part ? "by partition" : "by range", slice, ull(done.elapsed()), ull(bound));
        tb.stop = true;
      }
    }
    if (!done.seen()) break;
    uint64_t load_pushed = load.pushed() - pushed_before;
    std::printf("%s: %s %s, load on slice %d, done between %llu and %llu cycles after its start, bound %llu (%llu "
                "sets and %llu ways with work, %llu write-backs), %llu accesses pushed, %llu host requests\n",
                name, op_name(plan.op), plan.by_part ? "by partition" : "by range", slice, ull(done.at_least()),
                ull(done.at_most()), ull(bound), ull(sets_with_work), ull(ways_with_work), ull(write_backs),
                ull(load_pushed), ull(agents.asked - asked_before));
    std::printf("MEASURED %s %s_%s_cycles %llu bound %llu\n", name, op_name(plan.op), plan.by_part ? "part" : "range",
                ull(done.at_most()), ull(bound));
    if (done.at_most() > worst) {
      worst = done.at_most();
      worst_bound = bound;
    }
    if (done.at_least() > bound) {
      Log::get().error("%s: %s %s under load on slice %d took at least %llu cycles, bound %llu", name, op_name(plan.op),
                       plan.by_part ? "by partition" : "by range", slice, ull(done.at_least()), ull(bound));
    }
    memory.at_done(name);
    done.clear();

    // quiet checks of the lines that nothing touched since the start
    load.on = false;
    agents.on = false;
    if (!settle(tb, 100000, name)) return;
    tb.steps(64);
    int quiet_lines = 0;
    for (uint64_t line : scope) {
      if (touched.count(line)) continue;
      quiet_lines++;
      uint64_t word = 0;
      int way = tb.find_way(line, &word);
      bool bad = plan.op == IA_LLC_MAINT_OP_CLEAN ? (way >= 0 && entry_state(word) != kStateC) : way >= 0;
      if (bad) {
        Log::get().error("%s: after %s, untouched line %09llx is in way %d in state %d", name, op_name(plan.op),
                         ull(line), way, entry_state(word));
      }
      for (int a = 0; a < kNumAgents; a++) {
        HostState s = tb.host.state(a, line);
        bool held = plan.op == IA_LLC_MAINT_OP_CLEAN ? (s == HostState::kE || s == HostState::kM) : s != HostState::kI;
        if (held) {
          Log::get().error("%s: after %s, agent %d still holds untouched line %09llx in state %d", name,
                           op_name(plan.op), a, ull(line), static_cast<int>(s));
        }
      }
    }
    if (quiet_lines == 0) Log::get().error("%s: every line of the scope was touched during %s", name, op_name(plan.op));
    if (load_pushed < 8) Log::get().error("%s: invalid load, %llu accesses during the operation", name, ull(load_pushed));
    if (inval) {
      // after INVAL the expected content of the untouched lines is what memory holds
      for (uint64_t line : scope) {
        if (touched.count(line)) continue;
        uint64_t la = tb.golden.mask(line << 6);
        const auto data = tb.store.line(la).data;
        uint32_t wid = tb.golden.open_write(-1, -1, tb.cycle);
        for (int b = 0; b < kLineBytes; b++) tb.golden.write_byte(wid, la + static_cast<uint64_t>(b), data[b]);
        tb.golden.close_write(wid, tb.cycle);
      }
    }
    for (size_t i = 0; i < scope.size(); i += 3) tb.client[static_cast<int>(i % kNumPorts)]->push(tb.traffic.full_line(false, scope[i], 40));
    if (!settle(tb, 20000, name)) return;
    compare_recount(tb, name);
  }
  std::printf("%s: longest operation %llu cycles against its bound of %llu\n", name, ull(worst), ull(worst_bound));
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
}

const std::vector<OpPlan> kAllOps = {
    {IA_LLC_MAINT_OP_CLEAN, false},     {IA_LLC_MAINT_OP_CLEAN_INV, true}, {IA_LLC_MAINT_OP_INVAL, false},
    {IA_LLC_MAINT_OP_CLEAN, true},      {IA_LLC_MAINT_OP_CLEAN_INV, false}, {IA_LLC_MAINT_OP_INVAL, true},
};

void test_maint_load_read_miss(Tb& tb) { run_walker_load(tb, LoadKind::kReadMiss, kAllOps, "maint_load_read_miss"); }
void test_maint_load_write_hit(Tb& tb) { run_walker_load(tb, LoadKind::kWriteHit, kAllOps, "maint_load_write_hit"); }
void test_maint_load_stash(Tb& tb) { run_walker_load(tb, LoadKind::kStash, kAllOps, "maint_load_stash"); }

// HOST REQUEST AT ITS MAXIMUM WITH ITS LINES BUSY
// In each round the agent's partition holds four lines of one set and is at its maximum: two dirty lines that all
// eight ports write, full lines and partial, and two lines whose fills from slow memory are in flight, which the
// ports write too. Twelve lines of another partition fill the rest of the set and are written as well. The request
// claims its partition's four ways and must be granted within the time of a request that replaces its partition's
// one dirty line in a quiet set, the longest transaction in flight on the claimed ways (a fill with a write merged
// into it, or a write), its nap, its slot and one more pass.
void test_host_at_max_claim_busy(Tb& tb) {
  const char* name = "host_at_max_claim_busy";
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  const int slice = 1;
  const int kSlowFill = 250;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(0)), kAgentPart);
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(1)), kControlPart);
  tb.mem[slice]->jitter = 0;

  // quiet figures with the slow memory: a read miss, and a request that replaces its partition's one line
  write_quota(tb, kControlPart, 0, 1);
  auto control = set_lines(tb, slice, 90, 2, 0x5600);
  write_line(tb, 0, control[0], direct(kControlPart));
  if (!settle(tb, 20000, name)) return;
  tb.mem[slice]->latency = kSlowFill;
  uint64_t start = tb.cycle;
  uint64_t reads_before = tb.client[3]->reads_done;
  tb.client[3]->push(tb.traffic.full_line(false, set_lines(tb, slice, 91, 1, 0x5600)[0], 3));
  while (!tb.stop && tb.client[3]->reads_done == reads_before && tb.cycle - start < 20000) tb.step();
  const uint64_t quiet_miss = tb.cycle - start;
  if (!settle(tb, 20000, name)) return;
  const uint64_t control_time = time_grant(tb, 1, control[1], false, 20000);
  if (control_time == 0) {
    Log::get().error("%s: the control request was not granted", name);
    return;
  }
  if (!settle(tb, 20000, name)) return;
  tb.mem[slice]->latency = 45;

  Hammer hammer;
  hammer.p_partial = 0.4;
  hammer.user = direct(kOtherPart);
  hammer.lines = {set_lines(tb, slice, 92, 1, 0x5600)[0]};
  write_line(tb, 0, hammer.lines[0]);
  const uint64_t hold = write_hold(tb, hammer, name);
  if (!settle(tb, 20000, name)) return;
  // a fill in flight with a write merged into it
  const uint64_t longest = quiet_miss + hold;
  const uint64_t bound = control_time + longest + kHostNap + kHostSlot + kPipeTrip;

  const uint64_t kRounds = 3;
  uint64_t worst = 0;
  std::vector<uint64_t> checked;
  for (uint64_t round = 0; round < kRounds && !tb.stop; round++) {
    const uint64_t set = 100 + round;
    auto others = set_lines(tb, slice, set, 12, 0x5700);
    auto own = set_lines(tb, slice, set, 5, 0x5800);
    write_quota(tb, kAgentPart, 0, 0x3FFFF);
    tb.mem[slice]->latency = 45;
    for (size_t i = 0; i < others.size(); i++) {
      tb.client[i % kNumPorts]->push(tb.traffic.full_line(true, others[i], static_cast<int>(i), direct(kOtherPart)));
    }
    tb.client[0]->push(tb.traffic.full_line(true, own[0], 1, direct(kAgentPart)));
    tb.client[1]->push(tb.traffic.full_line(true, own[1], 1, direct(kAgentPart)));
    if (!settle(tb, 20000, name)) return;

    // two fills in flight from slow memory, then the partition's maximum set to what it holds
    tb.mem[slice]->latency = kSlowFill;
    tb.client[6]->push(tb.traffic.full_line(false, own[2], 6, direct(kAgentPart)));
    tb.client[7]->push(tb.traffic.full_line(false, own[3], 7, direct(kAgentPart)));
    tb.steps(30);
    uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
    write_quota(tb, kAgentPart, 0, occ);
    uint64_t overrides = read_quota_override(tb);
    int pending = 0;
    for (int i = 2; i < 4; i++) {
      uint64_t word = 0;
      if (tb.find_way(own[static_cast<size_t>(i)], &word) >= 0 && entry_state(word) == kStateP) pending++;
    }
    if (pending != 2) {
      Log::get().error("%s: round %llu, %d of the two fills pending when the request starts", name, ull(round), pending);
    }

    hammer.lines = {own[0], own[1], own[2], own[3], others[0], others[5]};
    hammer.user = direct(kOtherPart);
    hammer.ports = 0xFF;
    hammer.on = true;
    for (int i = 0; i < 4 && !tb.stop; i++) {
      hammer.step(tb);
      tb.step();
    }
    uint64_t sent = tb.cycle;
    uint64_t wait = 0;
    if (!tb.host.read_shared(0, own[4])) {
      Log::get().error("%s: the host model refused the RdShared", name);
      return;
    }
    while (!tb.stop && tb.cycle - sent <= kGiveUp * bound) {
      hammer.step(tb);
      tb.step();
      if (tb.host.state(0, own[4]) == HostState::kS && !tb.host.busy(0, own[4])) {
        wait = tb.cycle - sent;
        break;
      }
    }
    std::printf("%s: round %llu, OCC %u at the maximum, granted after %llu cycles, bound %llu\n", name, ull(round),
                occ, ull(wait), ull(bound));
    if (wait == 0) {
      tb.host.describe(stdout);
      Log::get().error("%s: round %llu, the request at its maximum was not granted within %llu cycles, bound %llu",
                       name, ull(round), ull(kGiveUp * bound), ull(bound));
      tb.stop = true;
      break;
    }
    worst = std::max(worst, wait);
    if (wait > bound) {
      Log::get().error("%s: round %llu, the request at its maximum took %llu cycles, bound %llu", name, ull(round),
                       ull(wait), ull(bound));
    }
    hammer.on = false;
    if (!settle(tb, 50000, name)) return;
    tb.mem[slice]->latency = 45;
    tb.steps(100);
    // Writes still in flight at the grant can allocate the replaced line for the other partition and take a
    // further line of the agent's partition, so only growth is an error.
    uint32_t occ_after = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
    if (occ_after > occ) {
      Log::get().error("%s: round %llu, OCC went from %u to %u, the request must replace its own line", name,
                       ull(round), occ, occ_after);
    }
    uint64_t word = 0;
    if (tb.find_way(own[4], &word) < 0 || entry_part(word) != kAgentPart) {
      Log::get().error("%s: round %llu, the granted line is not resident in partition %d", name, ull(round),
                       kAgentPart);
    }
    if (read_quota_override(tb) != overrides) {
      Log::get().error("%s: round %llu, the request replaced its partition's own line but counted an override", name,
                       ull(round));
    }
    checked.insert(checked.end(), own.begin(), own.end());
  }
  std::printf("%s: quiet miss %llu cycles with memory reads of %d cycles, control grant %llu, write hold %llu\n", name,
              ull(quiet_miss), kSlowFill, ull(control_time), ull(hold));
  std::printf("MEASURED %s grant_cycles %llu bound %llu\n", name, ull(worst), ull(bound));
  close_checks(tb, checked, name);
}

const TestTable kTests = {
    {"host_hit_wait_writes", test_host_hit_wait_writes},
    {"host_hit_wait_partial", test_host_hit_wait_partial},
    {"host_hit_wait_mixed", test_host_hit_wait_mixed},
    {"host_hit_wait_snoop", test_host_hit_wait_snoop},
    {"host_hit_wait_fill", test_host_hit_wait_fill},
    {"host_hit_wait_walk", test_host_hit_wait_walk},
    {"maint_load_read_miss", test_maint_load_read_miss},
    {"maint_load_write_hit", test_maint_load_write_hit},
    {"maint_load_stash", test_maint_load_stash},
    {"host_at_max_claim_busy", test_host_at_max_claim_busy},
};

}  // namespace
}  // namespace ia
