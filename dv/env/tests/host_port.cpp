#include <cstdint>
#include <cstdio>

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

const TestTable kTests = {
    {"host_drop_counts", test_host_drop_counts},
};

}  // namespace
}  // namespace ia
