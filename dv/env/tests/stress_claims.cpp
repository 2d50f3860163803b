#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <utility>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// SPECIFICATION FIGURES
// Host request whose line is resident or pending: its first pass (a slot and 2 cycles to the decision stage) and a
// replay after the last release of a lock (one cycle in flight, the nap of 15 cycles, a slot and 2 cycles)
constexpr uint64_t kHostNap = 15;
constexpr uint64_t kHostSlot = 16;
constexpr uint64_t kFirstPass = kHostSlot + 2;
constexpr uint64_t kReplay = 1 + kHostNap + kHostSlot + 2;
constexpr uint64_t kHitWaitFixed = kFirstPass + kReplay;
constexpr uint64_t kHitWaitSnoopFixed = kHitWaitFixed + kReplay;

// A wait of this many times its bound stops the test, so a design without the bound fails in a short run.
constexpr uint64_t kGiveUp = 10;

constexpr int kAgentPart = 13;

// Grants of its line during one client access: k + 2 while it waits in the slice, with k at most 15, and before it
// enters the slice at most one grant before each of the accesses that enter ahead of it, which the round robin of
// the ports limits to the seven other ports for it and for each older access of its own port. One more grant on
// either side of the window from its handshake to its response is seen at the pins.
uint64_t most_grants(uint64_t own_port_ahead) { return 15 + 2 + kNumPorts * (own_port_ahead + 1) + 2; }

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
  tb.steps(20);
  return !tb.stop;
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

// CLIENT LOAD
// Every port keeps depth accesses to the hot lines queued: reads, full-line and partial writes, and on ports 0 and
// 1 full-line stashes.
struct ClientMix {
  double p_read = 0.3;
  double p_partial = 0.3;
  double p_stash = 0.5;  // of the writes of ports 0 and 1
  size_t depth = 4;
};

struct Hammer {
  std::vector<uint64_t> lines;
  ClientMix mix;
  bool on = true;
  bool writes_only = false;

  void step(Tb& tb) const {
    if (!on) return;
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() >= mix.depth) continue;
      uint64_t line = lines[tb.rng.below(lines.size())];
      int id = static_cast<int>(tb.rng.below(4)) * 8 + p;
      if (!writes_only && tb.rng.chance(mix.p_read)) {
        tb.client[p]->push(tb.traffic.full_line(false, line, id));
      } else if (p < 2 && tb.rng.chance(mix.p_stash)) {
        tb.client[p]->push(tb.traffic.full_line(true, line, id, 1 << kUserStashBit));
      } else if (tb.rng.chance(mix.p_partial)) {
        tb.client[p]->push(partial_write(tb, line, id, 0));
      } else {
        tb.client[p]->push(tb.traffic.full_line(true, line, id));
      }
    }
  }
};

uint64_t count_accesses(Tb& tb) {
  uint64_t n = 0;
  for (auto& c : tb.client) n += c->writes_done + c->reads_done;
  return n;
}

// Every client access of the hot lines, from its address handshake to its last R beat or its B.
struct Access {
  uint64_t line;
  uint64_t handshake;
  uint64_t done;
  int port;
  bool write;
  bool stash;
  bool partial;
};

// QUIET FIGURES
struct Quiet {
  uint64_t hit = 0;    // RdShared of a resident line no agent holds, HREQ to GO at the pins
  uint64_t snoop = 0;  // RdOwn of a resident line another agent holds in M
  uint64_t write = 0;  // full-line write hit, AW to B
  uint64_t read = 0;   // full-line read hit, AR to the last R beat
  uint64_t hold = 0;   // spacing of the writes of eight ports on one line
};

// HREQ to GO of one request of an idle block, zero when it was not granted.
uint64_t quiet_grant(Tb& tb, int agent, uint64_t line, bool own) {
  bool sent = own ? tb.host.read_own(agent, line) : tb.host.read_shared(agent, line);
  if (!sent) return 0;
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.host.busy(agent, line) && tb.cycle - start < 5000) tb.step();
  if (tb.host.busy(agent, line)) return 0;
  return tb.host.go_cycle(agent, line) - tb.host.request_sent(agent, line);
}

bool give_up(Tb& tb, int agent, uint64_t line) {
  if (tb.host.state(agent, line) == HostState::kI) return true;
  tb.host.evict(agent, line);
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.host.busy(agent, line) && tb.cycle - start < 5000) tb.step();
  return !tb.host.busy(agent, line);
}

uint64_t access_time(Tb& tb, int port, const AxiBurst& b) {
  uint64_t got = 0;
  tb.client[port]->on_done = [&](int, const AxiBurst& done, uint64_t cycle) { got = cycle - done.handshake_cycle; };
  tb.client[port]->push(b);
  tb.drain(5000);
  tb.client[port]->on_done = nullptr;
  return got;
}

Quiet quiet_figures(Tb& tb, int slice, const Hammer& load, const char* name) {
  Quiet q;
  const uint64_t hit = set_lines(tb, slice, 60, 1, 0x4700)[0];
  const uint64_t snoop = set_lines(tb, slice, 61, 1, 0x4700)[0];
  const uint64_t busy = set_lines(tb, slice, 62, 1, 0x4700)[0];
  write_line(tb, 0, hit);
  write_line(tb, 0, snoop);
  write_line(tb, 0, busy);
  q.write = access_time(tb, 3, tb.traffic.full_line(true, hit, 3));
  q.read = access_time(tb, 3, tb.traffic.full_line(false, hit, 3));
  q.hit = quiet_grant(tb, 6, hit, false);
  settle(tb, 5000, name);
  quiet_grant(tb, 7, snoop, true);
  tb.host.store(7, snoop << 6, 0x5a);
  settle(tb, 5000, name);
  q.snoop = quiet_grant(tb, 6, snoop, true);
  settle(tb, 5000, name);
  give_up(tb, 6, hit);
  give_up(tb, 6, snoop);
  settle(tb, 5000, name);

  // writes of the test's mix from all eight ports on a line no agent holds
  Hammer writes = load;
  writes.lines = {busy};
  writes.writes_only = true;
  for (int i = 0; i < 200 && !tb.stop; i++) {
    writes.step(tb);
    tb.step();
  }
  const uint64_t window = 400;
  uint64_t before = count_accesses(tb);
  for (uint64_t i = 0; i < window && !tb.stop; i++) {
    writes.step(tb);
    tb.step();
  }
  uint64_t done = count_accesses(tb) - before;
  q.hold = done == 0 ? 0 : (window + done - 1) / done;
  settle(tb, 20000, name);
  if (q.hit == 0 || q.snoop == 0 || q.write == 0 || q.read == 0 || q.hold == 0) {
    Log::get().error("%s: a quiet figure was not measured (hit %llu, snoop %llu, write %llu, read %llu, hold %llu)",
                     name, ull(q.hit), ull(q.snoop), ull(q.write), ull(q.read), ull(q.hold));
    tb.stop = true;
  }
  return q;
}

// HOST AGENTS IN TURN
// The agents of the case take turns: each asks for one of the hot lines with RdShared or RdOwn, giving up its own
// copy first where the agent rules require it, and the next one asks 0 to max_gap cycles after the grant or after
// the GOAck. Agents that hold a hot line and are not asking give it up now and then meanwhile.
struct AgentPlan {
  std::vector<int> agents;
  int max_gap = 10;
  double p_own = 0.5;
  double p_store = 0.7;
  double p_evict = 0.01;  // a holder gives up a line in a cycle
  double p_silent = 0.3;  // of those of clean lines
};

struct Grant {
  int agent;
  uint64_t line;
  bool own;
  bool snoops;     // another agent held the line in a state the request must snoop when it was sent
  uint64_t sent;   // HREQ at the pins
  uint64_t go;     // GO at the pins
  uint64_t ack;    // GOAck at the pins, 0 until it leaves
};

class Agents {
 public:
  Agents(Tb& tb, const AgentPlan& plan, const std::vector<uint64_t>& lines, uint64_t give_up_after,
         const char* name)
      : tb_(tb), plan_(plan), lines_(lines), give_up_after_(give_up_after), name_(name) {
    snoop_since_.assign(kNumAgents * lines_.size(), 0);
  }

  // called from the host model's grant callback
  void grant_seen(int agent, uint64_t line) {
    if (phase_ == kAsking && agent == agent_ && line == line_) granted_ = true;
  }

  bool stopping = false;
  std::vector<Grant> grants;
  uint64_t evictions = 0;
  uint64_t longest_snoop_hold = 0;  // back-invalidate at the pins to its answer

  bool quiet() const { return phase_ == kIdle && stopping; }

  // Call once a cycle, before the clock.
  void step() {
    watch();
    background();
    switch (phase_) {
      case kIdle:
        if (gap_ > 0) {
          gap_--;
        } else if (!stopping) {
          begin_turn();
        }
        break;
      case kGivingUp:
        if (!tb_.host.busy(agent_, line_)) ask();
        break;
      case kAsking:
        if (granted_) {
          granted();
        } else if (tb_.cycle - asked_ > give_up_after_) {
          tb_.host.describe(stdout);
          Log::get().error("%s: request %zu, agent %d %s of line %09llx not granted %llu cycles after it was "
                           "handed to the agent",
                           name_, grants.size() + 1, agent_, own_ ? "RdOwn" : "RdShared", ull(line_),
                           ull(tb_.cycle - asked_));
          tb_.stop = true;
        }
        break;
      case kAcking:
        if (!tb_.host.busy(agent_, line_)) rest();
        break;
    }
  }

 private:
  enum Phase { kIdle, kGivingUp, kAsking, kAcking };

  // GOAck of each grant and the time agents take to answer back-invalidates
  void watch() {
    for (size_t i = acked_; i < grants.size(); i++) {
      Grant& g = grants[i];
      if (g.ack == 0 && tb_.host.goack_cycle(g.agent, g.line) > g.go) g.ack = tb_.host.goack_cycle(g.agent, g.line);
    }
    while (acked_ < grants.size() && grants[acked_].ack != 0) acked_++;
    for (int a : plan_.agents) {
      for (size_t l = 0; l < lines_.size(); l++) {
        uint64_t& since = snoop_since_[a * lines_.size() + l];
        bool open = tb_.host.bi_outstanding(a, lines_[l]);
        if (open && since == 0) since = tb_.cycle;
        if (!open && since != 0) {
          longest_snoop_hold = std::max(longest_snoop_hold, tb_.cycle - since);
          since = 0;
        }
      }
    }
  }

  void background() {
    if (!tb_.rng.chance(plan_.p_evict * static_cast<double>(plan_.agents.size()))) return;
    int agent = plan_.agents[tb_.rng.below(plan_.agents.size())];
    uint64_t line = lines_[tb_.rng.below(lines_.size())];
    if (phase_ != kIdle && agent == agent_) return;
    HostState s = tb_.host.state(agent, line);
    if (s == HostState::kI || tb_.host.busy(agent, line)) return;
    bool silent = s != HostState::kM && tb_.rng.chance(plan_.p_silent);
    if (tb_.host.evict(agent, line, silent)) evictions++;
  }

  void begin_turn() {
    int agent = plan_.agents[turn_ % plan_.agents.size()];
    uint64_t line = lines_[tb_.rng.below(lines_.size())];
    if (tb_.host.busy(agent, line)) return;
    turn_++;
    agent_ = agent;
    line_ = line;
    HostState s = tb_.host.state(agent, line);
    if (s == HostState::kE || s == HostState::kM) {
      tb_.host.evict(agent, line);
      evictions++;
      phase_ = kGivingUp;
      return;
    }
    ask();
  }

  void ask() {
    HostState s = tb_.host.state(agent_, line_);
    own_ = s == HostState::kS || tb_.rng.chance(plan_.p_own);
    // RdOwn snoops every other holder, RdShared only an owner
    snoops_ = false;
    for (int a = 0; a < kNumAgents; a++) {
      HostState other = tb_.host.state(a, line_);
      if (a == agent_ || other == HostState::kI) continue;
      snoops_ = snoops_ || own_ || other == HostState::kE || other == HostState::kM;
    }
    bool sent = own_ ? tb_.host.read_own(agent_, line_) : tb_.host.read_shared(agent_, line_);
    if (!sent) {
      Log::get().error("%s: the host model refused agent %d's request of line %09llx", name_, agent_, ull(line_));
      tb_.stop = true;
      return;
    }
    granted_ = false;
    asked_ = tb_.cycle;
    phase_ = kAsking;
  }

  void granted() {
    grants.push_back({agent_, line_, own_, snoops_, tb_.host.request_sent(agent_, line_),
                      tb_.host.go_cycle(agent_, line_), 0});
    if (own_ && tb_.rng.chance(plan_.p_store)) {
      tb_.host.store(agent_, (line_ << 6) + tb_.rng.below(64), static_cast<uint8_t>(tb_.rng.below(256)));
    }
    if (tb_.rng.chance(0.5)) {
      phase_ = kAcking;
    } else {
      rest();
    }
  }

  void rest() {
    gap_ = static_cast<int>(tb_.rng.below(static_cast<uint64_t>(plan_.max_gap) + 1));
    phase_ = kIdle;
  }

  Tb& tb_;
  AgentPlan plan_;
  std::vector<uint64_t> lines_;
  uint64_t give_up_after_;
  const char* name_;

  Phase phase_ = kIdle;
  uint64_t turn_ = 0;
  int gap_ = 0;
  int agent_ = -1;
  uint64_t line_ = 0;
  bool own_ = false;
  bool snoops_ = false;
  bool granted_ = false;
  uint64_t asked_ = 0;
  size_t acked_ = 0;
  std::vector<uint64_t> snoop_since_;
};

// BOUNDS
// Figures of the run from which the bounds of Slice actions are built, in cycles.
struct Figures {
  Quiet quiet;
  uint64_t go_to_ack = 0;    // G, the longest GO to GOAck at the pins
  uint64_t snoop_hold = 0;   // longest back-invalidate to answer at the pins
  uint64_t snoop() const { return quiet.hit + snoop_hold; }  // S and the extra R, with the trip through the slice
  // T: the turn that the previous grant of the slice may have begun ends within G + S + W + 60 cycles of that grant,
  // the request claims at its first pass after that, within a replay, and the last client access that started
  // before that pass releases the line within a write of the mix and its back-invalidate.
  uint64_t lock_time() const { return go_to_ack + snoop() + 60 + kReplay + quiet.hold + snoop(); }
  // Granting pass of a request that meets a turn, from the request reaching its slice: T + 149, or T + R + 183 when
  // it must snoop. R is the quiet snoop's extra time over a quiet hit and the longest hold of a back-invalidate, and
  // the pass that takes the answer may wait for its slot under load.
  uint64_t host_in_slice(bool snoops) const {
    if (!snoops) return lock_time() + kHitWaitFixed + kReplay + 63;
    return lock_time() + quiet.snoop - quiet.hit + snoop_hold + kHitWaitSnoopFixed + kReplay + 63 + kHostSlot;
  }
  // The same from HREQ to GO at the pins: the quiet grant of the same kind adds the link and the GO.
  uint64_t host(bool snoops) const { return quiet.hit + host_in_slice(snoops); }
  // A client access with k older accesses of its line ahead of it starts after at most k + 2 grants of its line,
  // and each of the k + 1 turns that follow ends within G + S + W + 60 cycles of its grant. The quiet access of its
  // kind adds the trips from the port to the slice and back. W, the write of dirty data that an answer returned, is
  // not seen at the pins and is taken as zero here and in T although agents store, so these bounds are tighter than
  // the specification's. They are loose anyway, and the grant counts are the checks that catch a held-back line.
  uint64_t client(bool write, uint64_t ahead) const {
    uint64_t quiet_access = write ? quiet.write : quiet.read;
    return quiet_access + (ahead + 2) * host_in_slice(true) + (ahead + 1) * (go_to_ack + snoop() + 60);
  }
};

const char* kind_name(const Access& a) {
  if (!a.write) return "read";
  if (a.stash) return "stash";
  return a.partial ? "partial write" : "write";
}

// Accesses of the same line that may start before a: those outstanding at its handshake and those handshaken later
// that complete before it.
uint64_t accesses_ahead(const std::vector<Access>& all, size_t index) {
  const Access& a = all[index];
  uint64_t ahead = 0;
  for (size_t i = 0; i < all.size(); i++) {
    const Access& b = all[i];
    if (i == index || b.line != a.line) continue;
    if (b.handshake <= a.handshake && b.done > a.handshake) ahead++;
    if (b.handshake > a.handshake && b.done < a.done) ahead++;
  }
  return ahead;
}

// STRESS CASES
struct ClaimCase {
  int slice = 1;
  uint64_t set = 33;
  int lines = 1;
  ClientMix mix;
  bool writes_only = false;
  // chains of agents that ask in turn, side by side
  std::vector<AgentPlan> chains;
  uint64_t grants = 60;
  uint64_t cycle_budget = 16000;  // of the stress phase
};

void run_claims(Tb& tb, const ClaimCase& cc, const char* name) {
  if (!bring_up(tb) || !link_up(tb)) return;
  attach_host_checks(tb);
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kAgentPart);

  Hammer hammer;
  hammer.mix = cc.mix;
  hammer.writes_only = cc.writes_only;
  Figures fig;
  fig.quiet = quiet_figures(tb, cc.slice, hammer, name);
  if (tb.stop) return;

  const std::vector<uint64_t> lines = set_lines(tb, cc.slice, cc.set, cc.lines, 0x4800);
  for (size_t i = 0; i < lines.size(); i++) write_line(tb, static_cast<int>(i % kNumPorts), lines[i]);
  hammer.lines = lines;

  std::vector<Access> accesses;
  bool recording = false;
  for (auto& c : tb.client) {
    c->on_done = [&](int port, const AxiBurst& b, uint64_t cycle) {
      if (!recording) return;
      accesses.push_back({(b.addr & tb.build.pa_mask()) >> 6, b.handshake_cycle, cycle, port, b.write,
                          b.write && ((b.user >> kUserStashBit) & 1) != 0, b.write && b.size < 5});
    };
  }

  // A request not granted within ten times its bound from quiet figures, with a generous G and S, stops the run.
  // With several chains a request reaches its slice only after the earlier requests of the other chains there.
  const uint64_t chains = cc.chains.size();
  Figures loose = fig;
  loose.go_to_ack = 4 * fig.quiet.hit;
  loose.snoop_hold = 4 * fig.quiet.hit;
  std::vector<std::unique_ptr<Agents>> agents;
  for (const AgentPlan& plan : cc.chains) {
    agents.push_back(std::make_unique<Agents>(tb, plan, lines, kGiveUp * chains * loose.host(true), name));
  }
  // one grant callback serves every chain
  tb.host.on_grant = [&](int agent, uint64_t line) {
    for (auto& chain : agents) chain->grant_seen(agent, line);
  };
  auto granted = [&]() {
    uint64_t n = 0;
    for (auto& chain : agents) n += chain->grants.size();
    return n;
  };
  auto step_agents = [&]() {
    for (auto& chain : agents) chain->step();
  };
  auto agents_quiet = [&]() {
    bool quiet = true;
    for (auto& chain : agents) quiet = quiet && chain->quiet();
    return quiet;
  };
  const uint64_t client_give_up = kGiveUp * loose.client(true, 4 * kNumPorts);
  recording = true;
  const uint64_t start = tb.cycle;
  uint64_t stalled_since = tb.cycle;
  uint64_t progress = count_accesses(tb);
  while (!tb.stop && granted() < cc.grants && tb.cycle - start < cc.cycle_budget) {
    hammer.step(tb);
    step_agents();
    tb.step();
    uint64_t now = count_accesses(tb);
    if (now != progress) {
      progress = now;
      stalled_since = tb.cycle;
    }
    if (tb.cycle - stalled_since > client_give_up) {
      Log::get().error("%s: no client access of the hot lines completed in %llu cycles", name,
                       ull(tb.cycle - stalled_since));
      tb.stop = true;
    }
  }
  const uint64_t stress_cycles = tb.cycle - start;
  for (auto& chain : agents) chain->stopping = true;
  while (!tb.stop && !agents_quiet() && tb.cycle - start < cc.cycle_budget + 5000) {
    hammer.step(tb);
    step_agents();
    tb.step();
  }
  hammer.on = false;
  while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - start < cc.cycle_budget + 25000) {
    step_agents();
    tb.step();
  }
  tb.host.on_grant = nullptr;
  recording = false;
  for (auto& c : tb.client) c->on_done = nullptr;
  if (!tb.stop) settle(tb, 5000, name);

  std::vector<Grant> grants;
  uint64_t evictions = 0;
  for (auto& chain : agents) {
    fig.snoop_hold = std::max(fig.snoop_hold, chain->longest_snoop_hold);
    grants.insert(grants.end(), chain->grants.begin(), chain->grants.end());
    evictions += chain->evictions;
  }
  for (const Grant& g : grants) fig.go_to_ack = std::max(fig.go_to_ack, g.ack > g.go ? g.ack - g.go : 0);

  // host requests
  uint64_t host_longest = 0, host_longest_bound = 0, host_over = 0, snooped = 0;
  for (size_t i = 0; i < grants.size(); i++) {
    const Grant& g = grants[i];
    uint64_t wait = g.go - g.sent;
    // with several chains another agent may take the line after the request was sent
    uint64_t bound = chains == 1 ? fig.host(g.snoops) : chains * fig.host(true);
    snooped += g.snoops;
    if (wait > host_longest) {
      host_longest = wait;
      host_longest_bound = bound;
    }
    if (wait > bound && host_over++ < 5) {
      Log::get().error("%s: grant %zu, agent %d %s of line %09llx took %llu cycles from HREQ at %llu to GO at %llu, "
                       "bound %llu",
                       name, i + 1, g.agent, g.own ? "RdOwn" : "RdShared", ull(g.line), ull(wait), ull(g.sent),
                       ull(g.go), ull(bound));
    }
  }

  // client accesses
  uint64_t client_longest = 0, client_longest_bound = 0, client_over = 0, turn_over = 0, count_over = 0, reads = 0;
  size_t client_longest_index = 0;
  uint64_t most_grants_seen = 0;
  const uint64_t response = std::max(fig.quiet.write, fig.quiet.read) + fig.snoop();
  for (size_t i = 0; i < accesses.size(); i++) {
    const Access& a = accesses[i];
    reads += !a.write;
    uint64_t wait = a.done - a.handshake;
    uint64_t ahead = accesses_ahead(accesses, i);
    uint64_t bound = fig.client(a.write, ahead);
    if (wait > client_longest) {
      client_longest = wait;
      client_longest_bound = bound;
      client_longest_index = i;
    }
    if (wait > bound && client_over++ < 5) {
      Log::get().error("%s: client %s of port %d to line %09llx took %llu cycles from its handshake at %llu, bound "
                       "%llu with %llu accesses of the line ahead of it",
                       name, kind_name(a), a.port, ull(a.line), ull(wait), ull(a.handshake),
                       ull(bound), ull(ahead));
    }
    // At most one grant of the line between two starts of its client accesses while they wait. A start shows at
    // the pins as a response within a quiet access and a back-invalidate of its own, and one grant on either side of
    // the wait may fall inside the handshake-to-response window.
    uint64_t grants_seen = 0;
    for (const Grant& g : grants) grants_seen += g.line == a.line && g.go > a.handshake && g.go < a.done;
    uint64_t starts_seen = 0;
    for (size_t j = 0; j < accesses.size(); j++) {
      const Access& b = accesses[j];
      starts_seen += j != i && b.line == a.line && b.done > a.handshake && b.done <= a.done + response;
    }
    most_grants_seen = std::max(most_grants_seen, grants_seen);
    uint64_t own_port_ahead = 0;
    for (const Access& b : accesses) {
      own_port_ahead += b.port == a.port && b.handshake < a.handshake && b.done > a.handshake;
    }
    if (grants_seen > most_grants(own_port_ahead) && count_over++ < 5) {
      uint64_t overtaken = 0, own_port_overtaken = 0;
      for (const Access& b : accesses) {
        bool later = b.line == a.line && b.handshake > a.handshake && b.done < a.done;
        overtaken += later;
        own_port_overtaken += later && b.port == a.port;
      }
      Log::get().error("%s: client %s of port %d to line %09llx waited from %llu to %llu through %llu grants of the "
                       "line, at most %llu with %llu older accesses of its port outstanding, while %llu accesses "
                       "of the line handshaken after it completed (%llu of its own port)",
                       name, kind_name(a), a.port, ull(a.line), ull(a.handshake), ull(a.done),
                       ull(grants_seen), ull(most_grants(own_port_ahead)), ull(own_port_ahead), ull(overtaken),
                       ull(own_port_overtaken));
    }
    if (grants_seen > starts_seen + 3 && turn_over++ < 5) {
      Log::get().error("%s: client %s of port %d to line %09llx waited from %llu to %llu through %llu grants of the "
                       "line while %llu other accesses of it completed, at most one grant between two starts",
                       name, kind_name(a), a.port, ull(a.line), ull(a.handshake), ull(a.done),
                       ull(grants_seen), ull(starts_seen));
    }
  }
  // longest wait of each kind of access
  std::array<uint64_t, 4> kind_longest{};
  std::array<uint64_t, 4> kind_count{};
  for (const Access& a : accesses) {
    int kind = !a.write ? 0 : a.stash ? 3 : a.partial ? 2 : 1;
    kind_longest[kind] = std::max(kind_longest[kind], a.done - a.handshake);
    kind_count[kind]++;
  }
  std::printf("%s: longest wait of %llu reads %llu, %llu full writes %llu, %llu partial writes %llu, %llu stashes "
              "%llu\n",
              name, ull(kind_count[0]), ull(kind_longest[0]), ull(kind_count[1]), ull(kind_longest[1]),
              ull(kind_count[2]), ull(kind_longest[2]), ull(kind_count[3]), ull(kind_longest[3]));
  uint64_t longest_gap = 0;
  {
    std::vector<uint64_t> done;
    for (const Access& a : accesses) done.push_back(a.done);
    std::sort(done.begin(), done.end());
    for (size_t i = 1; i < done.size(); i++) longest_gap = std::max(longest_gap, done[i] - done[i - 1]);
  }

  std::printf("%s: quiet grant %llu (hit) and %llu (snoop), quiet write %llu and read %llu, write spacing %llu; "
              "longest GO to GOAck %llu, longest back-invalidate held %llu, T taken as %llu\n",
              name, ull(fig.quiet.hit), ull(fig.quiet.snoop), ull(fig.quiet.write), ull(fig.quiet.read),
              ull(fig.quiet.hold), ull(fig.go_to_ack), ull(fig.snoop_hold), ull(fig.lock_time()));
  std::printf("%s: %zu grants (%llu snooping) and %llu evictions in %llu cycles; longest grant %llu cycles against "
              "its bound of %llu, %llu over their bound\n",
              name, grants.size(), ull(snooped), ull(evictions), ull(stress_cycles), ull(host_longest),
              ull(host_longest_bound), ull(host_over));
  if (!accesses.empty()) {
    const Access& a = accesses[client_longest_index];
    std::printf("%s: %zu client accesses (%llu reads); longest %llu cycles (port %d %s, handshake at %llu) against "
                "its bound of %llu, %llu over their bound; most grants of a line during one access %llu, %llu "
                "accesses through more than one grant between two starts, %llu through too many grants; longest gap between completions %llu\n",
                name, accesses.size(), ull(reads), ull(client_longest), a.port, kind_name(a),
                ull(a.handshake), ull(client_longest_bound), ull(client_over), ull(most_grants_seen), ull(turn_over), ull(count_over),
                ull(longest_gap));
  }
  std::printf("MEASURED %s grant_cycles %llu bound %llu\n", name, ull(host_longest), ull(host_longest_bound));
  std::printf("MEASURED %s client_cycles %llu bound %llu\n", name, ull(client_longest), ull(client_longest_bound));
  std::printf("MEASURED %s grants_during_access %llu\n", name, ull(most_grants_seen));
  if (tb.stop) return;
  if (grants.size() < cc.grants) {
    Log::get().error("%s: invalid load, %zu of %llu grants in %llu cycles", name, grants.size(),
                     ull(cc.grants), ull(cc.cycle_budget));
  }
  if (accesses.empty()) Log::get().error("%s: invalid load, no client access completed", name);

  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (uint64_t line : lines) read_line(tb, 5, line);
  compare_recount(tb, name);
}

AgentPlan chain(std::vector<int> agents) {
  AgentPlan plan;
  plan.agents = std::move(agents);
  return plan;
}

void test_claim_stress_line(Tb& tb) {
  ClaimCase cc;
  cc.chains = {chain({0, 1, 2})};
  cc.grants = 150;
  run_claims(tb, cc, "claim_stress_line");
}

void test_claim_stress_writes(Tb& tb) {
  ClaimCase cc;
  cc.writes_only = true;
  cc.chains = {chain({3, 4, 5})};
  cc.grants = 150;
  cc.slice = 2;
  run_claims(tb, cc, "claim_stress_writes");
}

void test_claim_stress_set(Tb& tb) {
  ClaimCase cc;
  cc.lines = 4;
  cc.chains = {chain({0, 1, 2}), chain({4, 5, 6})};
  cc.slice = 3;
  cc.grants = 200;
  run_claims(tb, cc, "claim_stress_set");
}

const TestTable kTests = {
    {"claim_stress_line", test_claim_stress_line},
    {"claim_stress_writes", test_claim_stress_writes},
    {"claim_stress_set", test_claim_stress_set},
};

}  // namespace
}  // namespace ia
