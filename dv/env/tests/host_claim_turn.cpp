#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <vector>

#include "ia_host_model.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// HOST AGENTS TAKING A LINE IN TURN
// Three agents ask for one line one after another, each within 0 to 7 cycles of the previous grant, while eight
// ports keep one full-line write of the same line each outstanding. Without a turn of the clients every request
// found the line held by the previous grant and claimed it, so the writes started only when a request happened to
// come late. The test checks the turn's promises (Slice actions under Host coherence port): a client access starts
// between two grants of the line while writes wait, every write completes within k + 3 grants of its push (k + 2
// grants to its start and one that can come between its lock's release and its response), and every grant within
// the host request's bound. The ports reach the slice in any order, so k is taken as the seven writes of the other
// ports, the most that can be older than a write in the slice.
constexpr int kAgents = 3;
constexpr int kGrants = 60;
constexpr int kQuietGrants = 4;  // the probe keeps 64 records
constexpr int kMaxAskGap = 7;
constexpr uint64_t kLimit = 20000;
constexpr int64_t kFirstAndReplay = 52;
constexpr int64_t kSnoopReplay = 34;
constexpr int64_t kTurn = 97;
// The turn starts the oldest waiting write within G + S + W + 60 cycles of the granting pass, 4 of them for the GO
// to leave. The agent has its GO at on_grant and its GOAck reaches the port 2 cycles later, and the link model
// delivers each back-invalidate at once and the agent answers it in the same cycle, so S is at most 4 cycles here.
// W is zero, because the agents never store into the line and so answer without data.
constexpr uint64_t kStartAfterGo = 2 + 4 + 56;

constexpr int kOlder = kNumPorts - 1;

struct Write {
  int port;
  uint64_t pushed;
  int grants;  // grants seen since the push
};

void test_host_claim_turn(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint64_t line = 0x2b40000 >> 6;
  write_line(tb, 0, line);
  tb.claim_watch(line);
  const int64_t starts_base = tb.claim_client_starts();
  if (starts_base < 0) {
    Log::get().error("host_claim_turn: the probe of the watched line is not reachable");
    return;
  }

  // ports
  std::vector<Write> open;
  int most_grants = 0;
  std::vector<uint64_t> writes_done(kNumPorts, 0);
  auto push = [&](int port) {
    tb.client[port]->push(tb.traffic.full_line(true, line, 1));
    open.push_back({port, tb.cycle, 0});
  };
  for (int port = 0; port < kNumPorts; port++) {
    writes_done[port] = tb.client[port]->writes_done;
    push(port);
  }

  // agents
  int grants = 0;
  int asked = 0;
  uint64_t ask_at = tb.cycle + 4;
  bool waiting_grant = false;
  int64_t starts_at_grant = -1;
  int turn_misses = 0;
  uint64_t last_grant = 0;
  uint64_t widest_start_gap = 0;
  int64_t last_starts = starts_base;
  uint64_t last_start_cycle = tb.cycle;
  bool start_due = false;
  uint64_t slowest_turn = 0;
  tb.host.on_grant = [&](int, uint64_t granted) {
    if (granted != line) return;
    grants++;
    last_grant = tb.cycle;
    waiting_grant = false;
    ask_at = tb.cycle + static_cast<uint64_t>(tb.rng.below(kMaxAskGap + 1));
    start_due = true;
    for (auto& w : open) w.grants++;
    // clients waited all along, so one of them must have started since the previous grant
    int64_t starts = tb.claim_client_starts();
    if (starts_at_grant >= 0 && starts == starts_at_grant) {
      turn_misses++;
      Log::get().error("host_claim_turn: grant %d of the line came with no client access started since grant %d "
                       "(cycle %llu)",
                       grants, grants - 1, ull(tb.cycle));
    }
    starts_at_grant = starts;
  };

  // completed writes against their grant bound
  std::vector<uint64_t> latencies;
  auto collect = [&]() {
    for (int port = 0; port < kNumPorts; port++) {
      while (tb.client[port]->writes_done > writes_done[port]) {
        writes_done[port]++;
        auto it = std::find_if(open.begin(), open.end(), [port](const Write& w) { return w.port == port; });
        if (it == open.end()) {
          Log::get().error("host_claim_turn: port %d completed a write it did not have", port);
          break;
        }
        uint64_t latency = tb.cycle - it->pushed;
        if (it->grants > kOlder + 3) {
          Log::get().error("host_claim_turn: port %d write pushed at cycle %llu completed after %d grants of the "
                           "line (%llu cycles), bound %d grants",
                           port, ull(it->pushed), it->grants, ull(latency), kOlder + 3);
        }
        latencies.push_back(latency);
        most_grants = std::max(most_grants, it->grants);
        open.erase(it);
        if (grants < kGrants) push(port);
      }
    }
  };

  uint64_t start = tb.cycle;
  while (!tb.stop && tb.cycle - start < kLimit) {
    if (grants >= kGrants && !waiting_grant) break;
    if (!waiting_grant && grants < kGrants && tb.cycle >= ask_at) {
      int agent = asked % kAgents;
      bool ok = (asked % 2 == 0) ? tb.host.read_own(agent, line) : tb.host.read_shared(agent, line);
      if (!ok) ok = tb.host.read_own(agent, line);
      if (ok) {
        waiting_grant = true;
        asked++;
      } else {
        asked++;
        ask_at = tb.cycle + 1;
      }
    }
    tb.step();
    int64_t starts = tb.claim_client_starts();
    if (starts != last_starts) {
      widest_start_gap = std::max(widest_start_gap, tb.cycle - last_start_cycle);
      last_start_cycle = tb.cycle;
      last_starts = starts;
      if (start_due) slowest_turn = std::max(slowest_turn, tb.cycle - last_grant);
      start_due = false;
    } else if (start_due && tb.cycle - last_grant == kStartAfterGo + 1) {
      Log::get().error("host_claim_turn: no client write started within %llu cycles of grant %d reaching its agent",
                       ull(kStartAfterGo), grants);
    }
    collect();
  }
  tb.host.on_grant = nullptr;
  size_t writes_in_run = latencies.size();
  if (tb.stop) return;
  if (grants < kGrants) {
    Log::get().error("host_claim_turn: %d of %d grants in %llu cycles", grants, kGrants, ull(kLimit));
  }

  // drain
  uint64_t drain = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - drain < kLimit) {
    tb.step();
    collect();
  }
  if (!tb.idle() || !tb.host.idle()) Log::get().error("host_claim_turn: traffic still outstanding after the drain");
  if (tb.stop) return;

  // QUIET LINE
  // The last writes waited since the line's last turn began, so the next grant begins a turn that no client
  // takes, and the request after it waits for the turn's count. Their grants are checked with the others.
  int quiet_grants = 0;
  uint64_t quiet_start = tb.cycle;
  for (int k = 0; k < kQuietGrants && !tb.stop; k++) {
    int agent = (asked + k) % kAgents;
    bool ok = (k % 2 == 0) ? tb.host.read_own(agent, line) : tb.host.read_shared(agent, line);
    if (!ok) ok = tb.host.read_own(agent, line);
    if (!ok) {
      Log::get().error("host_claim_turn: agent %d could not ask for the line in the quiet phase", agent);
      break;
    }
    uint64_t asked_at = tb.cycle;
    while (!tb.stop && !tb.host.idle() && tb.cycle - asked_at < kLimit) tb.step();
    quiet_grants++;
    tb.steps(tb.rng.below(kMaxAskGap + 1));
  }
  std::printf("host_claim_turn: %d grants of the quiet line in %llu cycles\n", quiet_grants,
              ull(tb.cycle - quiet_start));

  // host grants against the bound of a request whose line is resident
  int64_t longest = -1;
  int64_t least_slack = -1;
  int met_turn = 0;
  int64_t quiet_longest = -1;
  auto records = tb.claim_records();
  for (size_t i = 0; i < records.size(); i++) {
    const auto& r = records[i];
    int64_t first = r[Tb::kClaimFirst];
    int64_t held = r[Tb::kClaimFree] >= 0 ? r[Tb::kClaimFree] - first : 0;
    bool snooped = r[Tb::kClaimSnoop] >= 0;
    bool turn = r[Tb::kClaimTurn] != 0;
    met_turn += turn ? 1 : 0;
    if (snooped && r[Tb::kClaimAnswer] < 0) {
      Log::get().error("host_claim_turn: a request snooped and was granted with no answer taken");
      continue;
    }
    int64_t answers = snooped ? r[Tb::kClaimAnswer] - r[Tb::kClaimSnoop] : 0;
    int64_t bound = held + kFirstAndReplay + (turn ? kTurn : 0) + (snooped ? answers + kSnoopReplay : 0);
    int64_t wait = r[Tb::kClaimGrant] - r[Tb::kClaimArrive];
    if (wait > bound) {
      Log::get().error("host_claim_turn: granting pass %lld cycles after the request reached its slice (T %lld, R %lld, "
                       "%s), bound %lld",
                       static_cast<long long>(wait), static_cast<long long>(held), static_cast<long long>(answers),
                       turn ? "met a turn" : "no turn", static_cast<long long>(bound));
    }
    if (r[Tb::kClaimStarts] != 0) {
      Log::get().error("host_claim_turn: %lld client transactions started on the line after a request's claiming pass",
                       static_cast<long long>(r[Tb::kClaimStarts]));
    }
    longest = std::max(longest, wait);
    if (i >= static_cast<size_t>(kGrants)) quiet_longest = std::max(quiet_longest, wait);
    if (least_slack < 0 || bound - wait < least_slack) least_slack = bound - wait;
  }
  if (records.size() != static_cast<size_t>(grants + quiet_grants)) {
    Log::get().error("host_claim_turn: the probe recorded %zu grants of the line, %d expected", records.size(),
                     grants + quiet_grants);
  }
  std::printf("MEASURED host_claim_turn quiet line: %d grants, longest granting pass %lld cycles after the request "
              "reached its slice\n",
              quiet_grants, static_cast<long long>(quiet_longest));

  uint64_t slowest = latencies.empty() ? 0 : *std::max_element(latencies.begin(), latencies.end());
  std::printf("MEASURED host_claim_turn: %d grants and %zu client writes in %llu cycles (%zu more in the drain), %d "
              "grants without a client start before them; %zu grants probed (%d met a turn), longest granting pass %lld cycles, least slack "
              "%lld; slowest write %llu cycles over %d grants; first start after a grant at most %llu cycles after the agent had "
              "its GO; widest gap between client starts %llu cycles\n",
              grants, writes_in_run, ull(last_grant - start), latencies.size() - writes_in_run, turn_misses, records.size(), met_turn,
              static_cast<long long>(longest), static_cast<long long>(least_slack), ull(slowest), most_grants,
              ull(slowest_turn), ull(widest_start_gap));
  if (writes_in_run + 1 < static_cast<size_t>(grants)) {
    Log::get().error("host_claim_turn: %zu client writes completed beside %d grants, one a grant expected",
                     writes_in_run, grants);
  }
}

const TestTable kTests = {
    {"host_claim_turn", test_host_claim_turn},
};

}  // namespace
}  // namespace ia
