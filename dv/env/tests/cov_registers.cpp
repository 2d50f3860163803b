#include <cstdint>
#include <cstdio>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

// ACCESS HELPERS
struct Reply {
  uint32_t data = 0;
  bool slverr = false;
};

Reply read_reg(Tb& tb, uint16_t addr) {
  Reply reply;
  tb.apb(false, addr, 0, &reply.data, &reply.slverr);
  return reply;
}

bool write_reg(Tb& tb, uint16_t addr, uint32_t value, uint8_t strb = 0xF) {
  bool slverr = false;
  tb.apb(true, addr, value, nullptr, &slverr, strb);
  return slverr;
}

void expect_read(Tb& tb, const char* what, uint16_t addr, uint32_t expect) {
  Reply reply = read_reg(tb, addr);
  if (reply.slverr) Log::get().error("%s (%04x): read answered PSLVERR", what, addr);
  if (reply.data != expect) Log::get().error("%s (%04x) reads %08x, expected %08x", what, addr, reply.data, expect);
}

void expect_refused_read(Tb& tb, uint16_t addr) {
  Reply reply = read_reg(tb, addr);
  if (!reply.slverr || reply.data != 0) {
    Log::get().error("read of unmapped %04x: PSLVERR %d data %08x, expected 1 and 0", addr, reply.slverr,
                     reply.data);
  }
}

void expect_refused_write(Tb& tb, const char* what, uint16_t addr, uint32_t value) {
  if (!write_reg(tb, addr, value)) Log::get().error("write to %s (%04x) completed without PSLVERR", what, addr);
}

// Writes one byte lane at a time and checks that only the fields of that lane change. Bits of keep_clear are never
// written as ones.
void check_strobes(Tb& tb, const char* what, uint16_t addr, uint32_t mask, uint32_t start, uint32_t keep_clear = 0) {
  uint32_t expect = start & mask;
  write_reg(tb, addr, start);
  expect_read(tb, what, addr, expect);
  for (int lane = 0; lane < 4; lane++) {
    uint32_t value = (0xA5C3E187u ^ (0x11111111u * static_cast<uint32_t>(lane + 1))) & ~keep_clear;
    uint32_t lane_mask = 0xFFu << (8 * lane);
    if (write_reg(tb, addr, value, static_cast<uint8_t>(1u << lane))) {
      Log::get().error("%s (%04x): write with PSTRB lane %d answered PSLVERR", what, addr, lane);
    }
    expect = (expect & ~(lane_mask & mask)) | (value & lane_mask & mask);
    expect_read(tb, what, addr, expect);
  }
  write_reg(tb, addr, start);
}

// TESTS
// Reset values, access types, byte strobes and the unmapped windows of the register map.
void test_cov_registers(Tb& tb) {
  if (!bring_up(tb)) return;

  // reset values
  expect_read(tb, "ERR_STATUS", IA_LLC_ERR_STATUS_OFFSET, 0);
  expect_read(tb, "ERR_IRQ_EN", IA_LLC_ERR_IRQ_EN_OFFSET, IA_LLC_ERR_IRQ_EN_RESET);
  expect_read(tb, "ERR_CAPTURE", IA_LLC_ERR_CAPTURE_OFFSET, 0);
  expect_read(tb, "ERR_ADDR_LO", IA_LLC_ERR_ADDR_LO_OFFSET, 0);
  expect_read(tb, "ERR_ADDR_HI", IA_LLC_ERR_ADDR_HI_OFFSET, 0);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS; kind++) {
    expect_read(tb, "ERR_COUNT", static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(kind)), 0);
  }
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    expect_read(tb, "OCC", static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part)), 0);
    expect_read(tb, "QUOTA_MIN", static_cast<uint16_t>(IA_LLC_QUOTA_MIN_OFFSET(part)), IA_LLC_QUOTA_MIN_RESET);
    expect_read(tb, "QUOTA_MAX", static_cast<uint16_t>(IA_LLC_QUOTA_MAX_OFFSET(part)), IA_LLC_QUOTA_MAX_RESET);
  }
  for (uint32_t agent = 0; agent < IA_LLC_AGENTS; agent++) {
    expect_read(tb, "AGENT_PART", static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(agent)), 0);
  }
  for (uint32_t queue = 0; queue < IA_LLC_QUEUES; queue += 5) {
    expect_read(tb, "QUEUE_PART", static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(queue)), queue % 32);
  }
  static const uint16_t kMaintRegs[] = {IA_LLC_MAINT_CTRL_OFFSET,    IA_LLC_MAINT_FIRST_LO_OFFSET,
                                        IA_LLC_MAINT_FIRST_HI_OFFSET, IA_LLC_MAINT_LAST_LO_OFFSET,
                                        IA_LLC_MAINT_LAST_HI_OFFSET,  IA_LLC_MAINT_STATUS_OFFSET,
                                        IA_LLC_MAINT_IRQ_EN_OFFSET};
  for (uint16_t addr : kMaintRegs) expect_read(tb, "maintenance register", addr, 0);
  for (uint32_t kind = 0; kind < IA_LLC_CNT_KINDS; kind++) {
    for (uint32_t part = 0; part < IA_LLC_PARTS; part += 9) {
      expect_read(tb, "CNT_LO", static_cast<uint16_t>(IA_LLC_CNT_LO_OFFSET(kind, part)), 0);
      expect_read(tb, "CNT_HI", static_cast<uint16_t>(IA_LLC_CNT_HI_OFFSET(kind, part)), 0);
    }
  }
  expect_read(tb, "ERRSET_CLEAR", IA_LLC_ERRSET_CLEAR_OFFSET, 0);
  expect_read(tb, "CNT_CLEAR", IA_LLC_CNT_CLEAR_OFFSET, 0);

  // unmapped addresses, reserved windows included
  static const uint16_t kUnmapped[] = {0x000C, 0x0018, 0x0080, 0x00FC, 0x0114, 0x0130, 0x0140, 0x0170,
                                       0x01FC, 0x0220, 0x02FC, 0x0380, 0x03FC, 0x0500, 0x05FC, 0x061C,
                                       0x07FC, 0x0D04, 0x0FFC, 0x1400, 0x8000, 0xFFFC};
  for (uint16_t addr : kUnmapped) expect_refused_read(tb, addr);
  for (uint16_t addr : kUnmapped) expect_refused_write(tb, "an unmapped address", addr, 0xFFFFFFFFu);

  // read-only registers refuse writes and keep their values
  expect_refused_write(tb, "ID", IA_LLC_ID_OFFSET, 0);
  expect_refused_write(tb, "VERSION", IA_LLC_VERSION_OFFSET, 0);
  expect_refused_write(tb, "STATUS", IA_LLC_STATUS_OFFSET, 0);
  expect_refused_write(tb, "ERR_ADDR_LO", IA_LLC_ERR_ADDR_LO_OFFSET, 0xFFFFFFFFu);
  expect_refused_write(tb, "ERR_ADDR_HI", IA_LLC_ERR_ADDR_HI_OFFSET, 0xFFFFFFFFu);
  expect_refused_write(tb, "OCC[3]", static_cast<uint16_t>(IA_LLC_OCC_OFFSET(3)), 0x1234);
  expect_refused_write(tb, "CNT_LO", static_cast<uint16_t>(IA_LLC_CNT_LO_OFFSET(1, 4)), 0x1234);
  expect_refused_write(tb, "CNT_HI", static_cast<uint16_t>(IA_LLC_CNT_HI_OFFSET(2, 5)), 0x1234);
  expect_read(tb, "ID", IA_LLC_ID_OFFSET, IA_LLC_ID_VALUE);
  expect_read(tb, "VERSION", IA_LLC_VERSION_OFFSET, IA_LLC_VERSION_VALUE);
  expect_read(tb, "OCC[3]", static_cast<uint16_t>(IA_LLC_OCC_OFFSET(3)), 0);
  expect_read(tb, "CNT_LO", static_cast<uint16_t>(IA_LLC_CNT_LO_OFFSET(1, 4)), 0);
  expect_read(tb, "CNT_HI", static_cast<uint16_t>(IA_LLC_CNT_HI_OFFSET(2, 5)), 0);
  expect_read(tb, "STATUS", IA_LLC_STATUS_OFFSET, IA_LLC_STATUS_INIT_DONE_MASK);

  // byte strobes of every read-write register
  check_strobes(tb, "CTRL", IA_LLC_CTRL_OFFSET, IA_LLC_CTRL_SCRUB_EN_MASK | IA_LLC_CTRL_SCRUB_INTERVAL_MASK,
                IA_LLC_CTRL_RESET);
  check_strobes(tb, "ERR_IRQ_EN", IA_LLC_ERR_IRQ_EN_OFFSET, IA_LLC_ERR_KIND_MASK, IA_LLC_ERR_IRQ_EN_RESET);
  for (uint32_t part : {0u, 17u, 31u}) {
    check_strobes(tb, "QUOTA_MIN", static_cast<uint16_t>(IA_LLC_QUOTA_MIN_OFFSET(part)), IA_LLC_QUOTA_MASK,
                  IA_LLC_QUOTA_MIN_RESET);
    check_strobes(tb, "QUOTA_MAX", static_cast<uint16_t>(IA_LLC_QUOTA_MAX_OFFSET(part)), IA_LLC_QUOTA_MASK,
                  IA_LLC_QUOTA_MAX_RESET);
  }
  check_strobes(tb, "AGENT_PART[6]", static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(6)), IA_LLC_AGENT_PART_MASK, 0);
  check_strobes(tb, "QUEUE_PART[200]", static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(200)), IA_LLC_QUEUE_PART_MASK,
                200 % 32);
  check_strobes(tb, "MAINT_FIRST_LO", IA_LLC_MAINT_FIRST_LO_OFFSET, IA_LLC_MAINT_FIRST_LO_ADDR_MASK, 0);
  check_strobes(tb, "MAINT_FIRST_HI", IA_LLC_MAINT_FIRST_HI_OFFSET, IA_LLC_MAINT_FIRST_HI_ADDR_MASK, 0);
  check_strobes(tb, "MAINT_LAST_LO", IA_LLC_MAINT_LAST_LO_OFFSET, IA_LLC_MAINT_LAST_LO_ADDR_MASK, 0);
  check_strobes(tb, "MAINT_LAST_HI", IA_LLC_MAINT_LAST_HI_OFFSET, IA_LLC_MAINT_LAST_HI_ADDR_MASK, 0);
  check_strobes(tb, "MAINT_IRQ_EN", IA_LLC_MAINT_IRQ_EN_OFFSET,
                IA_LLC_MAINT_IRQ_EN_DONE_MASK | IA_LLC_MAINT_IRQ_EN_REFUSED_MASK, 0);
  // START stays clear, so these writes start nothing
  check_strobes(tb, "MAINT_CTRL", IA_LLC_MAINT_CTRL_OFFSET,
                IA_LLC_MAINT_CTRL_OP_MASK | IA_LLC_MAINT_CTRL_BY_PART_MASK | IA_LLC_MAINT_CTRL_PART_MASK, 0,
                IA_LLC_MAINT_CTRL_START_MASK);
  expect_read(tb, "MAINT_STATUS", IA_LLC_MAINT_STATUS_OFFSET, 0);

  // an interrupt enable without a status bit raises nothing
  write_reg(tb, IA_LLC_ERR_IRQ_EN_OFFSET, IA_LLC_ERR_KIND_MASK);
  tb.step();
  if (tb.irq_level()) Log::get().error("irq_o is high with ERR_STATUS clear");
  write_reg(tb, IA_LLC_ERR_IRQ_EN_OFFSET, IA_LLC_ERR_IRQ_EN_RESET);

  // W1C and WC registers with nothing to clear stay zero, and W1P registers read zero after a pulse
  write_reg(tb, IA_LLC_ERR_STATUS_OFFSET, IA_LLC_ERR_KIND_MASK);
  expect_read(tb, "ERR_STATUS", IA_LLC_ERR_STATUS_OFFSET, 0);
  write_reg(tb, IA_LLC_ERR_CAPTURE_OFFSET, IA_LLC_ERR_CAPTURE_VALID_MASK);
  expect_read(tb, "ERR_CAPTURE", IA_LLC_ERR_CAPTURE_OFFSET, 0);
  write_reg(tb, IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK | IA_LLC_MAINT_STATUS_REFUSED_MASK);
  expect_read(tb, "MAINT_STATUS", IA_LLC_MAINT_STATUS_OFFSET, 0);
  write_reg(tb, IA_LLC_ERRSET_CLEAR_OFFSET, IA_LLC_ERRSET_CLEAR_MASK);
  expect_read(tb, "ERRSET_CLEAR", IA_LLC_ERRSET_CLEAR_OFFSET, 0);
  write_reg(tb, IA_LLC_CNT_CLEAR_OFFSET, IA_LLC_CNT_CLEAR_MASK);
  expect_read(tb, "CNT_CLEAR", IA_LLC_CNT_CLEAR_OFFSET, 0);
  for (uint8_t strb : {0x1, 0x2, 0x4, 0x8}) {
    write_reg(tb, static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(5)), 0, strb);
    expect_read(tb, "ERR_COUNT[5]", static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(5)), 0);
  }

  // registers still work after traffic, and OCC reflects the lines written
  for (int port = 0; port < kNumPorts; port++) write_line(tb, port, 0x3000 + static_cast<uint64_t>(port) * 17, 0);
  tb.drain(20000);
  uint32_t lines = 0;
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    lines += read_reg(tb, static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))).data & IA_LLC_OCC_MASK;
  }
  if (lines != kNumPorts) Log::get().error("OCC adds up to %u lines after %d single-line writes", lines, kNumPorts);
}

const TestTable kTests = {
    {"cov_registers", test_cov_registers},
};

}  // namespace
}  // namespace ia
