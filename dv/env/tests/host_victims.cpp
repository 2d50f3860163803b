#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// The crowded sets start here. Each holds more host lines than ways, so that host requests and client accesses
// evict lines that agents hold.
constexpr uint64_t kFirstSet = 100;
constexpr double kActionChance = 0.08;  // per agent and cycle while agents act

struct VictimCfg {
  const char* name = "";
  double p_poison = 0.0;  // chance that an action of an E or M holder first corrupts one half of its copy
  bool tight = false;     // few outbound credits and a slow link
  // Clients access the host lines themselves, or only other lines of the same sets. The golden model poisons a
  // half when the agent's write closes, so a client read of that half already on its way could rightly return the
  // older data with OKAY and would be flagged. Runs with poison keep the clients off the host lines until the
  // read-back.
  bool clients_on_host_lines = true;
  int rounds = 2;
  int bursts = 180;
  int sets_per_slice = 6;  // crowded sets, each with more host lines than ways
  int lines_per_set = 22;
  // Agents act only in the first active_cycles of every period_cycles of a round, or in every cycle with a period
  // of 0.
  int active_cycles = 0;
  int period_cycles = 0;
  double p_store_exclusive = 0.5;  // chance that an agent writes a line as soon as it holds it in E
  double p_join_shared = 0.0;      // chance that a GO_S is followed by a RdShared of the line from another agent
  int min_poisoned_halves = 0;
  int min_hreq_in_use = 0;  // HREQ credits that the block must hold at once at some point
};

struct VictimStats {
  uint64_t victims = 0;
  uint64_t victims_shared = 0;    // back-invalidates to two agents or more for one victim
  uint64_t victims_modified = 0;  // a holder in M when the back-invalidate arrived
  uint64_t poison_actions = 0;
  uint64_t lines_compared = 0;
  uint64_t poisoned_halves = 0;   // halves found poisoned in memory as the golden model expects
  uint64_t requests_queued = 0;
  uint64_t stores_on_grant = 0;
  uint64_t shared_joins = 0;
  int hreq_in_use_peak = 0;
  uint64_t cycles_hreq_full = 0;  // cycles with 7 or 8 HREQ credits at the block
  uint64_t longest_wait = 0;      // a host request from its queueing at the link, sampled every 64 cycles
};

// LINK
bool wait_link(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.link_up() || !tb.host.credits_full()) {
    Log::get().error("host link not up with its initial credits 2000 cycles after the client ports were ready");
    tb.stop = true;
    return false;
  }
  return true;
}

bool host_drain(Tb& tb, const char* name) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > 60000) {
      tb.host.describe(stdout);
      Log::get().error("%s: host traffic still outstanding 60000 cycles after the last request", name);
      tb.stop = true;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

// AGENT ACTIONS
void agent_store(Tb& tb, int agent, uint64_t line) {
  if (tb.rng.chance(0.3)) {
    tb.host.store_line(agent, line);
    return;
  }
  for (int k = tb.rng.range(1, 8); k > 0; k--) {
    tb.host.store(agent, (line << 6) + tb.rng.below(64), static_cast<uint8_t>(tb.rng.next()));
  }
}

void agent_action(Tb& tb, int agent, uint64_t line, double p_poison, VictimStats& stats) {
  HostModel& host = tb.host;
  Rng& rng = tb.rng;
  switch (host.state(agent, line)) {
    case HostState::kI:
      if (rng.chance(0.6) ? host.read_shared(agent, line) : host.read_own(agent, line)) stats.requests_queued++;
      break;
    case HostState::kS:
      if (rng.chance(0.3)) {
        if (host.read_own(agent, line)) stats.requests_queued++;
      } else if (rng.chance(0.3)) {
        host.evict(agent, line, rng.chance(0.4));
      }
      break;
    case HostState::kE:
    case HostState::kM:
      if (rng.chance(p_poison) && host.poison_half(agent, line, static_cast<int>(rng.below(2)))) {
        stats.poison_actions++;
      } else if (rng.chance(0.5)) {
        agent_store(tb, agent, line);
      } else if (rng.chance(0.3)) {
        host.evict(agent, line, rng.chance(0.2));
      }
      break;
  }
}

// ACTIONS AFTER A GRANT
// An agent that gets a line in E writes it once its GOAck has gone. Left to random actions alone, a line is
// written only when an action picks it again, and a run can then end without a single victim held modified. A GO_S
// can also bring a second reader of the line, so that some victims are held by several agents.
class GrantActions {
 public:
  GrantActions(Tb& tb, const VictimCfg& v) : tb_(tb), v_(v) {
    tb.host.on_grant = [this](int agent, uint64_t line) {
      HostState state = tb_.host.state(agent, line);
      if (state == HostState::kE && tb_.rng.chance(v_.p_store_exclusive)) granted_.push_back({agent, line});
      // a second reader's own grant brings no third
      if (state == HostState::kS && v_.p_join_shared > 0.0 && joiners_.erase({agent, line}) == 0 &&
          tb_.rng.chance(v_.p_join_shared)) {
        joined_.push_back(line);
      }
    };
  }
  ~GrantActions() { tb_.host.on_grant = nullptr; }

  void on_cycle(VictimStats& stats) {
    for (auto it = granted_.begin(); it != granted_.end();) {
      int agent = it->first;
      uint64_t line = it->second;
      bool exclusive = tb_.host.state(agent, line) == HostState::kE;
      if (exclusive && tb_.host.busy(agent, line)) {
        ++it;
        continue;
      }
      if (exclusive) {
        if (tb_.rng.chance(v_.p_poison) && tb_.host.poison_half(agent, line, static_cast<int>(tb_.rng.below(2)))) {
          stats.poison_actions++;
        } else {
          agent_store(tb_, agent, line);
        }
        stats.stores_on_grant++;
      }
      it = granted_.erase(it);
    }

    // a second reader, when the agent drawn holds nothing of the line
    for (uint64_t line : joined_) {
      int agent = static_cast<int>(tb_.rng.below(kNumAgents));
      if (tb_.host.read_shared(agent, line)) {
        joiners_.insert({agent, line});
        stats.requests_queued++;
        stats.shared_joins++;
      }
    }
    joined_.clear();
  }

 private:
  Tb& tb_;
  const VictimCfg& v_;
  std::vector<std::pair<int, uint64_t>> granted_;
  std::vector<uint64_t> joined_;
  std::set<std::pair<int, uint64_t>> joiners_;
};

// HREQ credits at the block and the longest wait of a host request, counted from its queueing at the link
void watch_link(Tb& tb, VictimStats& stats) {
  int in_use = tb.host.hreq_credits_at_block();
  stats.hreq_in_use_peak = std::max(stats.hreq_in_use_peak, in_use);
  if (in_use >= kHreqCredits - 1) stats.cycles_hreq_full++;
  if ((tb.cycle & 63) == 0) {
    stats.longest_wait = std::max(stats.longest_wait, tb.cycle - tb.host.oldest_pending(tb.cycle));
  }
}

// VICTIMS
// A back-invalidate that reaches an agent for a line no longer in the tag arrays belongs to an eviction. Each victim
// is recorded once, when none of its back-invalidates is left open, with the number of agents snooped and whether one
// of them gave up modified data.
class VictimWatch {
 public:
  explicit VictimWatch(Tb& tb) : tb_(tb) {
    tb.host.on_snoop = [this](int agent, uint64_t line, bool dirty) {
      (void)agent;
      if (tb_.find_way(line) >= 0) return;
      auto& victim = open_[line];
      victim.first++;
      victim.second = victim.second || dirty;
    };
  }
  ~VictimWatch() { tb_.host.on_snoop = nullptr; }

  void on_cycle(VictimStats& stats) {
    for (auto it = open_.begin(); it != open_.end();) {
      bool any = false;
      for (int a = 0; a < kNumAgents && !any; a++) any = tb_.host.bi_outstanding(a, it->first);
      if (any) {
        ++it;
        continue;
      }
      stats.victims++;
      if (it->second.first > 1) stats.victims_shared++;
      if (it->second.second) stats.victims_modified++;
      it = open_.erase(it);
    }
  }

 private:
  Tb& tb_;
  std::map<uint64_t, std::pair<int, bool>> open_;  // agents snooped, modified data given up
};

// MEMORY AGAINST THE GOLDEN MODEL
// At a quiet point a line that is not in the tag arrays is held by no agent, so memory holds its newest data. Each
// byte must be the golden model's last write, and each half must carry poison exactly when the golden model knows
// it poisoned. Halves whose poison is uncertain and bytes whose data poison may have destroyed are left out.
void check_memory(Tb& tb, const std::vector<uint64_t>& lines, const char* when, VictimStats& stats) {
  tb.golden.host_reading = true;
  int reported = 0;
  for (uint64_t line : lines) {
    if (tb.stop) break;
    if (tb.find_way(line) >= 0) continue;
    uint64_t base = line_addr(tb, line);
    const Golden::BaseLine& stored = tb.store.line(base);
    stats.lines_compared++;
    for (int half = 0; half < 2; half++) {
      Poison expect = tb.golden.poison_of(base + 32 * static_cast<uint64_t>(half));
      bool wrong = (expect == Poison::kSure && !stored.poison[half]) ||
                   (expect == Poison::kClean && stored.poison[half]);
      if (expect == Poison::kSure && stored.poison[half]) stats.poisoned_halves++;
      if (wrong && reported++ < 10) {
        Log::get().error("%s: line %09llx is not cached and memory holds half %d %s poison, which the golden model "
                         "has %s",
                         when, ull(line), half, stored.poison[half] ? "with" : "without",
                         expect == Poison::kSure ? "poisoned" : "clean");
      }
    }
    for (int b = 0; b < kLineBytes; b++) {
      uint64_t addr = base + static_cast<uint64_t>(b);
      if (tb.golden.tainted(addr)) continue;
      uint8_t expect = 0;
      if (!tb.golden.check_byte(addr, stored.data[b], tb.cycle, tb.cycle, &expect)) {
        if (reported++ < 10) {
          Log::get().error("%s: line %09llx is not cached and memory holds byte %d as %02x, the last write was %02x",
                           when, ull(line), b, stored.data[b], expect);
        }
        break;
      }
    }
  }
  tb.golden.host_reading = false;
}

// BURSTS IN FLIGHT
// Kept so that a stalled run can name the lines it waits for.
class Flight {
 public:
  explicit Flight(Tb& tb) : tb_(tb) {
    for (auto& c : tb.client) {
      c->record_reads = true;
      c->record_writes = true;
    }
  }
  void push(int port, const AxiBurst& b) {
    open_[port].insert({b.write, b.addr});
    tb_.client[port]->push(b);
  }
  void retire() {
    for (int p = 0; p < kNumPorts; p++) {
      AxiClient& c = *tb_.client[p];
      for (; !c.completed_reads.empty(); c.completed_reads.pop_front()) erase(p, false, c.completed_reads.front().addr);
      for (; !c.completed_writes.empty(); c.completed_writes.pop_front()) {
        erase(p, true, c.completed_writes.front().first);
      }
    }
  }
  const std::array<std::multiset<std::pair<bool, uint64_t>>, kNumPorts>& open() const { return open_; }

 private:
  void erase(int port, bool write, uint64_t addr) {
    auto it = open_[port].find({write, addr});
    if (it != open_[port].end()) open_[port].erase(it);
  }
  Tb& tb_;
  std::array<std::multiset<std::pair<bool, uint64_t>>, kNumPorts> open_;
};

void describe_stall(Tb& tb, const Flight& flight, const std::vector<uint64_t>& host_lines, const char* name) {
  for (uint64_t line : host_lines) {
    for (int a = 0; a < kNumAgents; a++) {
      if (!tb.host.busy(a, line)) continue;
      auto where = slice_set(tb, line);
      uint64_t word = 0;
      int way = tb.find_way(line, &word);
      std::printf("%s: agent %d busy on line %09llx in state %d, slice %d set %llu, way %d state %d sharers %02x\n",
                  name, a, ull(line), static_cast<int>(tb.host.state(a, line)), where.first, ull(where.second), way,
                  way >= 0 ? entry_state(word) : -1, way >= 0 ? entry_sharers(word) : 0);
      for (int other = 0; other < kNumAgents; other++) {
        if (other == a) continue;
        std::printf("%s:   agent %d state %d busy %d back-invalidate open %d\n", name, other,
                    static_cast<int>(tb.host.state(other, line)), tb.host.busy(other, line),
                    tb.host.bi_outstanding(other, line));
      }
    }
  }
  for (int p = 0; p < kNumPorts; p++) {
    for (const auto& burst : flight.open()[p]) {
      uint64_t line = burst.second >> 6;
      auto where = slice_set(tb, line);
      uint64_t word = 0;
      int way = tb.find_way(line, &word);
      std::printf("%s: port %d %s %010llx, slice %d set %llu, way %d state %d sharers %02x owner %d\n", name, p,
                  burst.first ? "write" : "read", ull(burst.second), where.first, ull(where.second), way,
                  way >= 0 ? entry_state(word) : -1, way >= 0 ? entry_sharers(word) : 0, way >= 0 ? entry_owner(word) : 0);
      for (int a = 0; a < kNumAgents; a++) {
        if (tb.host.state(a, line) != HostState::kI || tb.host.busy(a, line)) {
          std::printf("%s:   agent %d state %d busy %d\n", name, a, static_cast<int>(tb.host.state(a, line)),
                      tb.host.busy(a, line));
        }
      }
    }
  }
  tb.host.describe(stdout);
}

// RANDOM HOST AND CLIENT TRAFFIC OVER CROWDED SETS
// Agents request, store to, poison and give up lines of a few crowded sets while every client port reads and writes
// the same lines and others around them. Each round ends at a quiet point where memory is compared with the golden
// model, and the run ends by reading every line back through the client ports.
void run_victims(Tb& tb, const VictimCfg& v) {
  for (int k = 0; k < 3; k++) tb.host.cfg.outbound_credits[k] = v.tight ? tb.rng.range(1, 3) : tb.rng.range(2, 12);
  tb.host.cfg.p_deliver = v.tight ? 0.3 : 0.8;
  tb.host.cfg.p_send = v.tight ? 0.5 : 0.9;
  tb.host.cfg.beat_gap = v.tight ? 6 : 2;
  attach_host_checks(tb);
  if (!bring_up(tb) || !wait_link(tb)) return;
  set_backpressure(tb, 0.9, v.tight ? 0.5 : 0.8);
  for (auto& m : tb.mem) {
    m->latency = 20;
    m->jitter = 30;
  }

  std::vector<uint64_t> host_lines;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (int n = 0; n < v.sets_per_slice; n++) {
      auto some = set_lines(tb, slice, kFirstSet + static_cast<uint64_t>(n), v.lines_per_set, 0x100);
      host_lines.insert(host_lines.end(), some.begin(), some.end());
    }
  }
  TrafficCfg cfg;
  cfg.region_lines = 2048;
  cfg.p_far = 0.0;
  cfg.p_long = 0.0;
  cfg.p_cross_page = 0.0;
  cfg.p_stash = 0.05;
  std::vector<uint64_t> neighbours;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (int n = 0; n < v.sets_per_slice; n++) {
      auto some = set_lines(tb, slice, kFirstSet + static_cast<uint64_t>(n), 8, 0x200);
      neighbours.insert(neighbours.end(), some.begin(), some.end());
    }
  }
  cfg.hot_lines = v.clients_on_host_lines ? host_lines : neighbours;
  cfg.p_hot = 0.6;
  std::vector<uint64_t> checked = host_lines;
  checked.insert(checked.end(), neighbours.begin(), neighbours.end());
  for (uint64_t k = 0; k < cfg.region_lines; k++) checked.push_back((cfg.region_base >> 6) + k);

  VictimStats stats;
  VictimWatch watch(tb);
  GrantActions after_grant(tb, v);
  Flight flight(tb);
  for (int round = 0; round < v.rounds && !tb.stop; round++) {
    std::array<int, kNumPorts> issued{};
    uint64_t start = tb.cycle;
    uint64_t queued_before = stats.requests_queued;
    uint64_t done_before = tb.host.requests_done;
    while (!tb.stop) {
      bool more = false;
      for (int p = 0; p < kNumPorts; p++) {
        if (issued[p] >= v.bursts) continue;
        more = true;
        if (tb.client[p]->pending() < 6) {
          flight.push(p, tb.traffic.make(p, tb.rng.chance(0.5), cfg));
          issued[p]++;
        }
      }
      if (!more) break;
      bool active = v.period_cycles == 0 || (tb.cycle - start) % static_cast<uint64_t>(v.period_cycles) <
                                                 static_cast<uint64_t>(v.active_cycles);
      for (int a = 0; a < kNumAgents && active; a++) {
        if (!tb.rng.chance(kActionChance)) continue;
        uint64_t line = host_lines[tb.rng.below(host_lines.size())];
        if (tb.host.busy(a, line)) continue;
        agent_action(tb, a, line, v.p_poison, stats);
      }
      tb.step();
      watch.on_cycle(stats);
      after_grant.on_cycle(stats);
      watch_link(tb, stats);
      flight.retire();
      if ((tb.cycle & 63) == 0) tb.host.check_single_writer();
      if (tb.cycle - start > 400000) {
        Log::get().error("%s: round %d did not finish in 400000 cycles", v.name, round);
        tb.stop = true;
      }
    }
    uint64_t traffic_end = tb.cycle;
    while (!tb.stop && !(tb.idle() && tb.host.idle())) {
      tb.step();
      watch.on_cycle(stats);
      after_grant.on_cycle(stats);
      watch_link(tb, stats);
      if (tb.cycle - start > 460000) {
        tb.host.describe(stdout);
        Log::get().error("%s: round %d did not drain", v.name, round);
        tb.stop = true;
      }
    }
    std::printf("%s: round %d, %llu cycles of traffic and %llu to drain, %llu host requests queued, %llu granted\n",
                v.name, round, ull(traffic_end - start), ull(tb.cycle - traffic_end),
                ull(stats.requests_queued - queued_before), ull(tb.host.requests_done - done_before));
    host_drain(tb, v.name);
    tb.host.check_single_writer();
    tb.host.check_copies(tb.cycle);
    check_memory(tb, checked, v.name, stats);
    compare_recount(tb, v.name);
    if (!tb.host.credits_full()) {
      tb.host.describe(stdout);
      Log::get().error("%s: round %d, the host credits of both directions are not all back at the quiet point",
                       v.name, round);
    }
  }

  // READ BACK
  // Every host line is read by a client, which back-invalidates owners and checks the data and poison it gets.
  size_t next = 0;
  while (!tb.stop && next < host_lines.size()) {
    for (int p = 4; p < kNumPorts && next < host_lines.size(); p++) {
      if (tb.client[p]->pending() < 6) flight.push(p, tb.traffic.full_line(false, host_lines[next++], p));
    }
    tb.step();
    watch.on_cycle(stats);
    flight.retire();
  }
  host_drain(tb, v.name);
  tb.host.check_single_writer();
  check_memory(tb, checked, v.name, stats);

  if (tb.stop) describe_stall(tb, flight, host_lines, v.name);
  uint32_t proto = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  uint32_t orphan = err_count(tb, IA_LLC_ERR_ORPHAN_WB);
  if (proto != 0 || orphan != 0) {
    Log::get().error("%s: ErrHostProto %u and ErrOrphanWb %u logged by agents that keep the rules", v.name, proto,
                     orphan);
  }
  std::printf("%s: %llu host requests, %llu writebacks, %llu back-invalidates answered\n", v.name,
              ull(tb.host.requests_done), ull(tb.host.writebacks_done), ull(tb.host.snoops_answered));
  std::printf("%s: %llu victims of held lines (%llu held by several agents, %llu modified), %llu poison actions, "
              "%llu line comparisons with memory, %llu poisoned halves found in memory\n",
              v.name, ull(stats.victims), ull(stats.victims_shared), ull(stats.victims_modified),
              ull(stats.poison_actions), ull(stats.lines_compared), ull(stats.poisoned_halves));
  std::printf("%s: outbound credits %d %d %d, %llu stores at a grant in E, %llu second readers, at most %d HREQ "
              "credits at the block (7 or more in %llu cycles), longest wait of a host request %llu cycles\n",
              v.name, tb.host.cfg.outbound_credits[0], tb.host.cfg.outbound_credits[1], tb.host.cfg.outbound_credits[2],
              ull(stats.stores_on_grant), ull(stats.shared_joins), stats.hreq_in_use_peak, ull(stats.cycles_hreq_full),
              ull(stats.longest_wait));

  // traffic minimums, so that a run that forced no victims cannot pass
  if (stats.victims < 50 || stats.victims_shared == 0 || stats.victims_modified == 0) {
    Log::get().error("%s: too few victims of held lines (%llu, %llu shared, %llu modified; need 50, 1 and 1)", v.name,
                     ull(stats.victims), ull(stats.victims_shared), ull(stats.victims_modified));
  }
  if (stats.poisoned_halves < static_cast<uint64_t>(v.min_poisoned_halves)) {
    Log::get().error("%s: %llu poisoned halves reached memory, the test needs %d", v.name, ull(stats.poisoned_halves),
                     v.min_poisoned_halves);
  }
  if (stats.hreq_in_use_peak < v.min_hreq_in_use) {
    Log::get().error("%s: at most %d HREQ credits were at the block at once, the test needs %d", v.name,
                     stats.hreq_in_use_peak, v.min_hreq_in_use);
  }
  if (stats.victims_shared > 0) tb.cover.hit("host.victim_shared");
  if (stats.victims_modified > 0) tb.cover.hit("host.victim_modified");
  if (stats.poisoned_halves > 0) tb.cover.hit("host.poison_to_memory");
}

void test_host_victims(Tb& tb) {
  VictimCfg v;
  v.name = "host_victims";
  run_victims(tb, v);
}

// The agents act in short windows, so that the requests of a window are granted before the next one opens even at
// the grant rate of one DDAT credit. One crowded set per slice still fills with held lines at that rate.
void test_host_victims_tight(Tb& tb) {
  VictimCfg v;
  v.name = "host_victims_tight";
  v.tight = true;
  v.rounds = 4;
  v.bursts = 200;
  v.sets_per_slice = 1;
  v.lines_per_set = 32;
  v.active_cycles = 150;
  v.period_cycles = 3000;
  v.p_join_shared = 0.5;
  v.min_hreq_in_use = kHreqCredits - 1;
  run_victims(tb, v);
}

void test_host_victims_poison(Tb& tb) {
  VictimCfg v;
  v.name = "host_victims_poison";
  v.p_poison = 0.25;
  v.clients_on_host_lines = false;
  v.min_poisoned_halves = 4;
  run_victims(tb, v);
}

const TestTable kTests = {
    {"host_victims", test_host_victims},
    {"host_victims_tight", test_host_victims_tight},
    {"host_victims_poison", test_host_victims_poison},
};

}  // namespace
}  // namespace ia
