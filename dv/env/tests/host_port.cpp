#include <cstdint>
#include <cstdio>
#include <vector>

#include "ia_host_model.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

// Cycles from a forced cycle until its events are surely in the log.
constexpr uint64_t kLogSettle = 20;
constexpr int kRandomCycles = 300;

struct Drops {
  bool hreq, hwb, hrsp, hdat, dbi_credit, drsp_credit, ddat_credit;
};

int drop_count(const Drops& d) {
  return d.hreq + d.hwb + d.hrsp + d.hdat + d.dbi_credit + d.drsp_credit + d.ddat_credit;
}

// Every message of the cycle has a line of its own, numbered from first.
HostPinsOut pins_of(const Drops& d, uint64_t first) {
  HostPinsOut pins;
  pins.hreq_valid = d.hreq;
  pins.hreq = {1, kRdOwn, first};
  pins.hwb_valid = d.hwb;
  pins.hwb = {2, kCleanEvict, first + 1};
  pins.hrsp_valid = d.hrsp;
  pins.hrsp = {3, kGoAck, first + 2};
  pins.hdat_valid = d.hdat;
  pins.hdat.agent = 4;
  pins.hdat.line = first + 3;
  pins.hdat.half = 1;
  pins.dbi_credit = d.dbi_credit;
  pins.drsp_credit = d.drsp_credit;
  pins.ddat_credit = d.ddat_credit;
  return pins;
}

// The line a batch names: the first dropped message in the order HREQ, HWB, HRSP, HDAT, or none.
uint64_t named_line(const Drops& d, uint64_t first) {
  if (d.hreq) return first;
  if (d.hwb) return first + 1;
  if (d.hrsp) return first + 2;
  if (d.hdat) return first + 3;
  return 0;
}

void check_batch(Tb& tb, const char* what, const Drops& d, uint64_t first) {
  clear_error_log(tb);
  tb.host.force_pins(pins_of(d, first));
  tb.steps(kLogSettle);
  uint32_t count = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  uint32_t capture = tb.apb_read(IA_LLC_ERR_CAPTURE_OFFSET);
  uint64_t addr = (static_cast<uint64_t>(tb.apb_read(IA_LLC_ERR_ADDR_HI_OFFSET) & IA_LLC_ERR_ADDR_HI_MASK) << 32) |
                  tb.apb_read(IA_LLC_ERR_ADDR_LO_OFFSET);
  uint64_t want_addr = named_line(d, first) << 6;
  std::printf("host_drop_counts: %s: %d dropped, ERR_COUNT %u, capture %08x, address %010llx\n", what, drop_count(d),
              count, capture, static_cast<unsigned long long>(addr));
  if (count != static_cast<uint32_t>(drop_count(d))) {
    Log::get().error("%s: ERR_COUNT[HOST_PROTO] %u for %d dropped messages and credits", what, count, drop_count(d));
  }
  if (status != (1U << IA_LLC_ERR_HOST_PROTO)) {
    Log::get().error("%s: ERR_STATUS %08x, expected only HOST_PROTO", what, status);
  }
  if (!(capture & IA_LLC_ERR_CAPTURE_VALID_MASK) ||
      reg_field(capture, IA_LLC_ERR_CAPTURE_KIND_MASK, IA_LLC_ERR_CAPTURE_KIND_SHIFT) != IA_LLC_ERR_HOST_PROTO ||
      reg_field(capture, IA_LLC_ERR_CAPTURE_UNIT_MASK, IA_LLC_ERR_CAPTURE_UNIT_SHIFT) != IA_LLC_ERR_UNIT_HOST) {
    Log::get().error("%s: ERR_CAPTURE %08x is not a HOST_PROTO event of the host port", what, capture);
  }
  if (addr != want_addr) {
    Log::get().error("%s: captured address %010llx, expected %010llx", what, static_cast<unsigned long long>(addr),
                     static_cast<unsigned long long>(want_addr));
  }
}

// Messages and credit pulses while the link level is low are dropped and each is logged as one ErrHostProto
// event, up to seven in one cycle.
void test_host_drop_counts(Tb& tb) {
  tb.link_offset = 1000000;
  if (!bring_up(tb)) return;
  tb.steps(50);
  if (tb.host.link_up()) {
    Log::get().error("the link came up, so no drop can be forced");
    return;
  }

  const uint64_t base = 0x3400000 >> 6;
  check_batch(tb, "all four channels and three credits", {true, true, true, true, true, true, true}, base);
  check_batch(tb, "HWB, HRSP and HDAT", {false, true, true, true, false, false, false}, base + 16);
  check_batch(tb, "HRSP, HDAT and a DBI credit", {false, false, true, true, true, false, false}, base + 32);
  check_batch(tb, "HDAT and a DDAT credit", {false, false, false, true, false, false, true}, base + 48);
  check_batch(tb, "three credits", {false, false, false, false, true, true, true}, base + 64);
  check_batch(tb, "HREQ alone", {true, false, false, false, false, false, false}, base + 80);

  // back-to-back cycles of random drops
  clear_error_log(tb);
  uint32_t sent = 0;
  int several = 0;
  for (int n = 0; n < kRandomCycles && !tb.stop; n++) {
    Drops d{tb.rng.chance(0.5), tb.rng.chance(0.5), tb.rng.chance(0.5), tb.rng.chance(0.5),
            tb.rng.chance(0.5), tb.rng.chance(0.5), tb.rng.chance(0.5)};
    sent += static_cast<uint32_t>(drop_count(d));
    if (drop_count(d) > 1) several++;
    tb.host.force_pins(pins_of(d, base + 256 + 4 * static_cast<uint64_t>(n)));
  }
  tb.steps(kRandomCycles + kLogSettle);
  uint32_t count = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  std::printf("host_drop_counts: %d cycles in a row, %d of them with several drops: %u sent, ERR_COUNT %u\n",
              kRandomCycles, several, sent, count);
  if (count != sent) {
    Log::get().error("ERR_COUNT[HOST_PROTO] %u after %u dropped messages and credits in %d cycles", count, sent,
                     kRandomCycles);
  }
  tb.link_offset = 0;
}

// Runs until the clients and the host agents have nothing outstanding.
bool settle(Tb& tb, uint64_t limit) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      Log::get().error("traffic still outstanding after %llu cycles", static_cast<unsigned long long>(limit));
      return false;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

// A client write to a line that all eight agents share makes its slice send eight BISnpInv. With credits to
// spare, the host port takes them from that one slice in eight consecutive cycles.
void test_host_dbi_stream(Tb& tb) {
  tb.host.cfg.outbound_credits = {kMaxLinkCredits, 16, 16};
  if (!bring_up(tb)) return;
  const uint64_t base = 0x3600000 >> 6;
  int rounds_ok = 0;
  for (int round = 0; round < 4 && !tb.stop; round++) {
    uint64_t line = base + static_cast<uint64_t>(round) * 97;
    for (int agent = 0; agent < kNumAgents; agent++) tb.host.read_shared(agent, line);
    if (!settle(tb, 20000)) return;
    for (int agent = 0; agent < kNumAgents; agent++) {
      if (tb.host.state(agent, line) != HostState::kS) {
        Log::get().error("agent %d does not hold line %09llx shared", agent, static_cast<unsigned long long>(line));
        return;
      }
    }

    // Messages reach the agents in the cycle they leave the block, so the count of delivered BISnpInv
    // rises in the cycles of the link.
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
    uint64_t span = arrivals.back() - arrivals.front() + 1;
    std::printf("host_dbi_stream: round %d, %zu BISnpInv from one slice in %llu cycles\n", round, arrivals.size(),
                static_cast<unsigned long long>(span));
    if (span != static_cast<uint64_t>(kNumAgents)) {
      Log::get().error("round %d: %d BISnpInv of one slice took %llu cycles on the link, one a cycle expected", round,
                       kNumAgents, static_cast<unsigned long long>(span));
    } else {
      rounds_ok++;
    }
  }
  std::printf("host_dbi_stream: %d of 4 rounds at one message a cycle\n", rounds_ok);
}

const TestTable kTests = {
    {"host_drop_counts", test_host_drop_counts},
    {"host_dbi_stream", test_host_dbi_stream},
};

}  // namespace
}  // namespace ia
