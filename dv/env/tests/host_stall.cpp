#include <cstdint>
#include <cstdio>
#include <vector>

#include "ia_host_model.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Runs until the clients and the host agents have nothing outstanding.
bool settle(Tb& tb, uint64_t limit) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      Log::get().error("traffic still outstanding after %llu cycles", ull(limit));
      return false;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

// A LINK THAT GRANTS ONE CREDIT AT A TIME
// host_victims_tight stopped on its host request watchdog when the link held one DDAT credit: every GO needs two
// beats, so the grants of the whole block ran at the pace of that credit's round trip, and the requests that the
// agents queued at the link waited behind them. The block used a returned credit two cycles after its pulse, a
// cycle later than the interface lets it. Here each outbound channel has one credit, and the link model delivers
// every message in the cycle it arrives and returns its credit in the next cycle. A message that waits only for
// the credit must then leave in the cycle after the pulse, so one slice's back-invalidates come every second
// cycle, and grants that only the DDAT credit holds back take four cycles each, two beats at two cycles.
constexpr int kGrants = 48;
constexpr uint64_t kCyclesPerGrant = 4;
constexpr uint64_t kGrantSlack = 24;  // the first GO's pass and the last GOAck

void test_host_stall_one_credit(Tb& tb) {
  tb.host.cfg.outbound_credits = {1, 1, 1};
  tb.host.cfg.p_deliver = 1.0;
  if (!bring_up(tb)) return;
  const uint64_t base = 0x3a00000 >> 6;

  // BACK-INVALIDATES OF ONE SLICE
  // Eight agents share a line and a client write makes its slice send them eight BISnpInv.
  int bi_rounds_ok = 0;
  for (int round = 0; round < 4 && !tb.stop; round++) {
    uint64_t line = base + static_cast<uint64_t>(round) * 89;
    for (int agent = 0; agent < kNumAgents; agent++) tb.host.read_shared(agent, line);
    if (!settle(tb, 20000)) return;
    std::vector<uint64_t> arrivals;
    uint64_t seen = tb.cover.count("host.snoop_inv");
    tb.cycle_hook = [&arrivals, &seen](Tb& t) {
      uint64_t now = t.cover.count("host.snoop_inv");
      for (; seen < now; seen++) arrivals.push_back(t.cycle);
    };
    tb.client[round & 7]->push(tb.traffic.full_line(true, line, 2));
    bool settled = settle(tb, 20000);
    tb.cycle_hook = nullptr;
    if (!settled) return;
    if (arrivals.size() != static_cast<size_t>(kNumAgents)) {
      Log::get().error("round %d: %zu BISnpInv for %d sharers", round, arrivals.size(), kNumAgents);
      continue;
    }
    uint64_t widest = 0;
    for (size_t k = 1; k < arrivals.size(); k++) {
      uint64_t gap = arrivals[k] - arrivals[k - 1];
      if (gap > widest) widest = gap;
    }
    std::printf("host_stall_one_credit: round %d, %d BISnpInv on one DBI credit in %llu cycles, widest gap %llu\n",
                round, kNumAgents, ull(arrivals.back() - arrivals.front() + 1), ull(widest));
    if (widest != 2) {
      Log::get().error("round %d: a BISnpInv that waited only for the DBI credit left %llu cycles after its "
                       "predecessor, 2 expected (the credit returns in the cycle after the delivery)",
                       round, ull(widest));
    } else {
      bi_rounds_ok++;
    }
  }
  std::printf("host_stall_one_credit: %d of 4 rounds at one BISnpInv every second cycle\n", bi_rounds_ok);

  // GRANTS OF EVERY SLICE
  // Resident clean lines of all four slices, read shared by agents that do not hold them, so every request hits
  // and needs no snoop.
  std::vector<uint64_t> lines;
  for (int k = 0; k < kGrants; k++) lines.push_back(base + 0x1000 + static_cast<uint64_t>(k) * 7);
  for (size_t k = 0; k < lines.size() && !tb.stop; k++) read_line(tb, 4 + static_cast<int>(k % 4), lines[k]);
  if (!settle(tb, 20000)) return;
  std::vector<uint64_t> grants;
  tb.host.on_grant = [&tb, &grants](int, uint64_t) { grants.push_back(tb.cycle); };
  for (size_t k = 0; k < lines.size(); k++) tb.host.read_shared(static_cast<int>(k % kNumAgents), lines[k]);
  bool settled = settle(tb, 20000);
  tb.host.on_grant = nullptr;
  if (!settled) return;
  if (grants.size() != lines.size()) {
    Log::get().error("%zu grants for %zu requests", grants.size(), lines.size());
    return;
  }
  uint64_t span = grants.back() - grants.front();
  uint64_t bound = kCyclesPerGrant * (kGrants - 1) + kGrantSlack;
  std::printf("host_stall_one_credit: %d grants on one DRSP and one DDAT credit in %llu cycles (%.2f a grant), "
              "bound %llu\n",
              kGrants, ull(span), static_cast<double>(span) / (kGrants - 1), ull(bound));
  if (span > bound) {
    Log::get().error("%d grants took %llu cycles on a link with one DDAT credit, more than %llu (two beats a grant, "
                     "each in the cycle after the credit pulse)",
                     kGrants, ull(span), ull(bound));
  }
}

const TestTable kTests = {
    {"host_stall_one_credit", test_host_stall_one_credit},
};

}  // namespace
}  // namespace ia
