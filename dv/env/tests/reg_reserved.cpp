#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "ia_test_util.h"

namespace ia {
namespace {

// REGISTER TABLE
// Masks and reset values follow the field tables of the interface specification. They do not come from the register
// header, so a fault there cannot hide one in the block.
enum Access : int {
  kReadOnly,
  kReadWrite,
  kWriteOneClear,  // W1C bits beside read-only fields
  kWriteOnePulse,
  kWriteClear,
  kMaintCtrl,  // RW fields and the START pulse
};

struct RegSpec {
  std::string name;
  uint16_t addr;
  Access access;
  uint32_t readable;  // bits that may read as one
  uint32_t writable;  // RW bits, which read back as written
  uint32_t reset;
};

constexpr uint32_t kAllOnes = 0xFFFFFFFFu;
constexpr uint32_t kKindBits = 0x00000FFEu;
constexpr uint32_t kCtrlBits = 0xFFFF0001u;
constexpr uint32_t kCtrlReset = 0x04000001u;
constexpr uint32_t kIrqEnReset = 0x000009D4u;
constexpr uint32_t kCaptureBits = 0x83F7FFFFu;
constexpr uint32_t kCaptureValid = 0x80000000u;
constexpr uint32_t kLineAddrLo = 0xFFFFFFC0u;
constexpr uint32_t kAddrHi = 0x000000FFu;
constexpr uint32_t kCount = 0x0000FFFFu;
constexpr uint32_t kPart = 0x0000001Fu;
constexpr uint32_t kLines = 0x0003FFFFu;
constexpr uint32_t kQuotaMaxReset = 131072;
constexpr uint32_t kMaintFields = 0x0000FF13u;  // OP, BY_PART and PART
constexpr uint32_t kMaintStart = 0x80000000u;
constexpr uint32_t kMaintReserved = ~(kMaintFields | kMaintStart);
constexpr uint32_t kMaintStatusBits = 0x00000077u;
constexpr uint32_t kMaintBusy = 0x1u;
constexpr uint32_t kMaintDone = 0x2u;
constexpr uint32_t kMaintRefused = 0x4u;
constexpr uint32_t kMaintReasonShift = 4;
constexpr uint32_t kMaintIrqBits = 0x00000006u;
constexpr uint32_t kReasonBadPart = 4;

uint16_t err_count_addr(uint32_t kind) { return static_cast<uint16_t>(0x0140 + 4 * kind); }
uint16_t quota_min_addr(uint32_t part) { return static_cast<uint16_t>(0x0400 + 4 * part); }
uint16_t quota_max_addr(uint32_t part) { return static_cast<uint16_t>(0x0480 + 4 * part); }
uint16_t occ_addr(uint32_t part) { return static_cast<uint16_t>(0x0300 + 4 * part); }
uint16_t queue_part_addr(uint32_t queue) { return static_cast<uint16_t>(0x1000 + 4 * queue); }
uint16_t agent_part_addr(uint32_t agent) { return static_cast<uint16_t>(0x0200 + 4 * agent); }
uint16_t cnt_lo_addr(uint32_t kind, uint32_t part) { return static_cast<uint16_t>(0x0800 + 0x100 * kind + 8 * part); }

std::string indexed(const char* name, uint32_t index) { return std::string(name) + "[" + std::to_string(index) + "]"; }

std::vector<RegSpec> register_table() {
  std::vector<RegSpec> regs;
  regs.push_back({"ID", 0x0000, kReadOnly, kAllOnes, 0, 0x49414C43u});
  regs.push_back({"VERSION", 0x0004, kReadOnly, 0x0000FFFFu, 0, 0x00000102u});
  // no reset value of its own, so the value after initialization: every slice done, counters exact
  regs.push_back({"STATUS", 0x0008, kReadOnly, 0x0000010Fu, 0, 0x0000000Fu});
  regs.push_back({"CTRL", 0x0010, kReadWrite, kCtrlBits, kCtrlBits, kCtrlReset});
  regs.push_back({"ERRSET_CLEAR", 0x0014, kWriteOnePulse, 0, 0, 0});
  regs.push_back({"ERR_STATUS", 0x0100, kWriteOneClear, kKindBits, 0, 0});
  regs.push_back({"ERR_IRQ_EN", 0x0104, kReadWrite, kKindBits, kKindBits, kIrqEnReset});
  regs.push_back({"ERR_CAPTURE", 0x0108, kWriteOneClear, kCaptureBits, 0, 0});
  // both address registers read zero while VALID is clear
  regs.push_back({"ERR_ADDR_LO", 0x010C, kReadOnly, kLineAddrLo, 0, 0});
  regs.push_back({"ERR_ADDR_HI", 0x0110, kReadOnly, kAddrHi, 0, 0});
  for (uint32_t kind : {1u, 6u, 11u}) {
    regs.push_back({indexed("ERR_COUNT", kind), err_count_addr(kind), kWriteClear, kCount, 0, 0});
  }
  for (uint32_t agent : {0u, 3u, 7u}) {
    regs.push_back({indexed("AGENT_PART", agent), agent_part_addr(agent), kReadWrite, kPart, kPart, 0});
  }
  // the cache starts empty, so every occupancy reads zero
  for (uint32_t part : {0u, 15u, 31u}) {
    regs.push_back({indexed("OCC", part), occ_addr(part), kReadOnly, kLines, 0, 0});
  }
  for (uint32_t part : {0u, 15u, 31u}) {
    regs.push_back({indexed("QUOTA_MIN", part), quota_min_addr(part), kReadWrite, kLines, kLines, 0});
    regs.push_back({indexed("QUOTA_MAX", part), quota_max_addr(part), kReadWrite, kLines, kLines,
                    kQuotaMaxReset});
  }
  regs.push_back({"MAINT_CTRL", 0x0600, kMaintCtrl, kMaintFields, kMaintFields, 0});
  regs.push_back({"MAINT_FIRST_LO", 0x0604, kReadWrite, kLineAddrLo, kLineAddrLo, 0});
  regs.push_back({"MAINT_FIRST_HI", 0x0608, kReadWrite, kAddrHi, kAddrHi, 0});
  regs.push_back({"MAINT_LAST_LO", 0x060C, kReadWrite, kLineAddrLo, kLineAddrLo, 0});
  regs.push_back({"MAINT_LAST_HI", 0x0610, kReadWrite, kAddrHi, kAddrHi, 0});
  regs.push_back({"MAINT_STATUS", 0x0614, kWriteOneClear, kMaintStatusBits, 0, 0});
  regs.push_back({"MAINT_IRQ_EN", 0x0618, kReadWrite, kMaintIrqBits, kMaintIrqBits, 0});
  // CNT_HI follows the CNT_LO of its counter, whose read takes the count
  for (uint32_t kind : {0u, 2u, 4u}) {
    for (uint32_t part : {0u, 15u, 31u}) {
      std::string suffix = "[" + std::to_string(kind) + "][" + std::to_string(part) + "]";
      uint16_t lo = cnt_lo_addr(kind, part);
      regs.push_back({"CNT_LO" + suffix, lo, kReadOnly, kAllOnes, 0, 0});
      regs.push_back({"CNT_HI" + suffix, static_cast<uint16_t>(lo + 4), kReadOnly, kCount, 0, 0});
    }
  }
  regs.push_back({"CNT_CLEAR", 0x0D00, kWriteOnePulse, 0, 0, 0});
  for (uint32_t queue : {0u, 128u, 255u}) {
    regs.push_back({indexed("QUEUE_PART", queue), queue_part_addr(queue), kReadWrite, kPart, kPart, queue % 32});
  }
  return regs;
}

// CHECKS
// Every failed check names its register, and the names are listed once at the end of the run.
struct Checker {
  Tb& tb;
  std::set<std::string> faulty;
  int checks = 0;

  explicit Checker(Tb& bench) : tb(bench) {}

  void fault(const std::string& reg, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    char text[768];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    faulty.insert(reg);
    Log::get().error("%s: %s", reg.c_str(), text);
  }

  uint32_t read(const std::string& reg, uint16_t addr, bool expect_error = false) {
    uint32_t data = 0;
    bool slverr = false;
    tb.apb(false, addr, 0, &data, &slverr);
    checks++;
    if (slverr != expect_error) fault(reg, "read of %04x answered PSLVERR %d", addr, slverr);
    return data;
  }

  void write(const std::string& reg, uint16_t addr, uint32_t value, uint8_t strb = 0xF, bool expect_error = false) {
    bool slverr = false;
    tb.apb(true, addr, value, nullptr, &slverr, strb);
    checks++;
    if (slverr != expect_error) {
      fault(reg, "write of %08x with PSTRB %x to %04x answered PSLVERR %d, expected %d", value, strb, addr, slverr,
            expect_error);
    }
  }

  // Reserved and write-only bits read zero, and the value is the expected one.
  uint32_t expect(const std::string& reg, uint16_t addr, uint32_t readable, uint32_t want, const char* when) {
    uint32_t value = read(reg, addr);
    checks++;
    if (value & ~readable) {
      fault(reg, "%s: reads %08x, bits %08x are reserved or write-only and must read zero", when, value, value & ~readable);
    }
    if (value != want) fault(reg, "%s: reads %08x, expected %08x", when, value, want);
    return value;
  }

  void expect(const RegSpec& reg, uint32_t want, const char* when) { expect(reg.name, reg.addr, reg.readable, want, when); }

  void expect_irq(const char* when, bool level) {
    tb.steps(3);
    checks++;
    if (tb.irq_level() != level) fault("irq_o", "%s: irq_o is %d, expected %d", when, tb.irq_level(), level);
  }
};

constexpr int kDirect = 1 << kUserDirectBit;

// RESET VALUES
void check_reset(Checker& c, const std::vector<RegSpec>& regs) {
  for (const RegSpec& reg : regs) {
    uint32_t value = c.read(reg.name, reg.addr);
    c.checks++;
    if (value & ~reg.readable) {
      c.fault(reg.name, "after reset reads %08x, bits %08x are reserved or write-only and must read zero", value,
              value & ~reg.readable);
    }
    if (value != reg.reset) c.fault(reg.name, "after reset reads %08x, expected %08x", value, reg.reset);
  }
  // the two low address bits are ignored
  c.expect("ERR_IRQ_EN", 0x0107, kKindBits, kIrqEnReset, "read at 0107");
  c.read("ERR_COUNT[0]", 0x0140, true);
}

// WRITES OF ALL ONES AND ZEROS
void check_all_ones(Checker& c, const std::vector<RegSpec>& regs) {
  Tb& tb = c.tb;

  // all ones under every strobe, before any other write
  c.write("ERR_IRQ_EN", 0x0104, kAllOnes, 0xF);
  c.expect("ERR_IRQ_EN", 0x0104, kKindBits, 0x00000FFEu, "after a write of ffffffff with PSTRB f");
  c.expect_irq("ERR_IRQ_EN all ones with ERR_STATUS clear", false);
  c.write("ERR_IRQ_EN", 0x0104, kIrqEnReset);

  for (const RegSpec& reg : regs) {
    switch (reg.access) {
      case kReadOnly: {
        uint32_t before = c.read(reg.name, reg.addr);
        c.write(reg.name, reg.addr, kAllOnes, 0xF, true);
        c.expect(reg, before, "after a refused write of ffffffff");
        break;
      }
      case kReadWrite:
        c.write(reg.name, reg.addr, kAllOnes);
        c.expect(reg, reg.writable, "after a write of ffffffff");
        c.expect_irq((reg.name + " all ones with nothing pending").c_str(), false);
        c.write(reg.name, reg.addr, 0);
        c.expect(reg, 0, "after a write of zero");
        c.write(reg.name, reg.addr, reg.reset);
        c.expect(reg, reg.reset, "after the reset value was written back");
        break;
      case kWriteOneClear:
      case kWriteOnePulse:
      case kWriteClear:
        // nothing is pending, so the register reads zero after it
        c.write(reg.name, reg.addr, kAllOnes);
        c.expect(reg, 0, "after a write of ffffffff with nothing pending");
        c.write(reg.name, reg.addr, 0);
        c.expect(reg, 0, "after a write of zero");
        break;
      case kMaintCtrl:
        // started with all ones in the maintenance checks, where the refusal is expected
        break;
    }
  }
  tb.steps(20);
  c.expect("MAINT_STATUS", 0x0614, kMaintStatusBits, 0, "after the writes of ones and zeros");
  c.expect_irq("after the writes of ones and zeros", false);
}

// BYTE STROBES
void check_strobes(Checker& c) {
  const std::string reg = "ERR_IRQ_EN";
  c.write(reg, 0x0104, 0);
  c.write(reg, 0x0104, kAllOnes, 0x1);
  c.expect(reg, 0x0104, kKindBits, 0x000000FEu, "after ffffffff with PSTRB 1");
  c.write(reg, 0x0104, kAllOnes, 0xC);
  c.expect(reg, 0x0104, kKindBits, 0x000000FEu, "after ffffffff with PSTRB c");
  c.write(reg, 0x0104, kAllOnes, 0x2);
  c.expect(reg, 0x0104, kKindBits, 0x00000FFEu, "after ffffffff with PSTRB 2");
  c.write(reg, 0x0104, 0, 0x1);
  c.expect(reg, 0x0104, kKindBits, 0x00000F00u, "after zero with PSTRB 1");
  c.write(reg, 0x0104, 0, 0x0);
  c.expect(reg, 0x0104, kKindBits, 0x00000F00u, "after zero with PSTRB 0");
  c.write(reg, 0x0104, kIrqEnReset);
  c.expect(reg, 0x0104, kKindBits, kIrqEnReset, "after the reset value was written back");
}

// ERROR LOG
// A single-bit flip in the tag entry of a resident line is corrected by the lookup of a read, which logs one TAG_CORR
// event. Its interrupt is disabled at reset.
void check_error_log(Checker& c) {
  Tb& tb = c.tb;
  uint64_t line = set_lines(tb, 1, 21, 1, 0x210)[0];
  write_line(tb, 0, line);
  tb.steps(100);
  int way = tb.find_way(line);
  if (way < 0) {
    Log::get().error("line %010llx is not resident after its write", static_cast<unsigned long long>(line_addr(tb, line)));
    return;
  }
  auto [slice, set] = slice_set(tb, line);
  tb.tag_flip(slice, set, way, 25);
  read_line(tb, 3, line);
  tb.steps(20);
  const uint32_t kTagCorr = 1u << 1;
  c.expect("ERR_STATUS", 0x0100, kKindBits, kTagCorr, "after one correctable tag error");
  c.expect("ERR_COUNT[1]", err_count_addr(1), kCount, 1, "after one correctable tag error");
  c.expect_irq("TAG_CORR with its reset enable", false);

  // interrupt enable: reserved bits raise nothing
  c.write("ERR_IRQ_EN", 0x0104, ~kKindBits);
  c.expect("ERR_IRQ_EN", 0x0104, kKindBits, 0, "after a write of the reserved bits alone");
  c.expect_irq("TAG_CORR set, ERR_IRQ_EN written with only its reserved bits", false);
  c.write("ERR_IRQ_EN", 0x0104, 0x1);
  c.expect_irq("TAG_CORR set, ERR_IRQ_EN bit 0", false);
  c.write("ERR_IRQ_EN", 0x0104, kTagCorr | ~kKindBits);
  c.expect_irq("TAG_CORR set and enabled", true);
  c.write("ERR_IRQ_EN", 0x0104, kIrqEnReset);
  c.expect_irq("TAG_CORR set, reset enables", false);

  // capture: only a write of VALID under its strobe clears it
  uint32_t capture = c.read("ERR_CAPTURE", 0x0108);
  uint32_t addr_lo = c.read("ERR_ADDR_LO", 0x010C);
  uint32_t addr_hi = c.read("ERR_ADDR_HI", 0x0110);
  if (!(capture & kCaptureValid) || (capture & 0xF) != 1) {
    c.fault("ERR_CAPTURE", "reads %08x after one TAG_CORR event, expected VALID and kind 1", capture);
  }
  c.write("ERR_CAPTURE", 0x0108, ~kCaptureValid);
  c.expect("ERR_CAPTURE", 0x0108, kCaptureBits, capture, "after a write of every bit but VALID");
  c.write("ERR_CAPTURE", 0x0108, kAllOnes, 0x7);
  c.expect("ERR_CAPTURE", 0x0108, kCaptureBits, capture, "after ffffffff with PSTRB 7");
  c.expect("ERR_ADDR_LO", 0x010C, kLineAddrLo, addr_lo, "while the capture is held");
  c.expect("ERR_ADDR_HI", 0x0110, kAddrHi, addr_hi, "while the capture is held");
  c.write("ERR_CAPTURE", 0x0108, kAllOnes);
  c.expect("ERR_CAPTURE", 0x0108, kCaptureBits, 0, "after ffffffff");
  c.expect("ERR_ADDR_LO", 0x010C, kLineAddrLo, 0, "with VALID clear");
  c.expect("ERR_ADDR_HI", 0x0110, kAddrHi, 0, "with VALID clear");

  // status: reserved bits and an unset strobe clear nothing
  c.write("ERR_STATUS", 0x0100, ~kKindBits);
  c.expect("ERR_STATUS", 0x0100, kKindBits, kTagCorr, "after a write of the reserved bits alone");
  c.write("ERR_STATUS", 0x0100, kAllOnes, 0xE);
  c.expect("ERR_STATUS", 0x0100, kKindBits, kTagCorr, "after ffffffff with PSTRB e");
  c.write("ERR_STATUS", 0x0100, kAllOnes);
  c.expect("ERR_STATUS", 0x0100, kKindBits, 0, "after ffffffff");

  // count: cleared by a write whose strobes cover byte 0 or 1, whatever the data
  c.write("ERR_COUNT[1]", err_count_addr(1), kAllOnes, 0xC);
  c.expect("ERR_COUNT[1]", err_count_addr(1), kCount, 1, "after ffffffff with PSTRB c");
  c.write("ERR_COUNT[1]", err_count_addr(1), kAllOnes);
  c.expect("ERR_COUNT[1]", err_count_addr(1), kCount, 0, "after ffffffff");
}

// TABLES
// An entry written with its reserved bits set still maps to the partition in its field.
void check_queue_part(Checker& c) {
  Tb& tb = c.tb;
  const uint32_t queue = 128;
  const uint32_t part = 11;
  const std::string reg = indexed("QUEUE_PART", queue);
  c.write(reg, queue_part_addr(queue), ~kPart | part);
  c.expect(reg, queue_part_addr(queue), kPart, part, "after a write with the reserved bits set");
  c.write(reg, queue_part_addr(queue), kAllOnes, 0xE);
  c.expect(reg, queue_part_addr(queue), kPart, part, "after ffffffff with PSTRB e");
  uint32_t occ_before = c.read(indexed("OCC", part), occ_addr(part));
  uint64_t line = set_lines(tb, 2, 33, 1, 0x220)[0];
  write_line(tb, 1, line, static_cast<int>(queue));
  tb.steps(50);
  uint64_t word = 0;
  c.checks++;
  if (tb.find_way(line, &word) < 0) {
    c.fault(reg, "the line written through queue %u is not resident", queue);
  } else if (entry_part(word) != static_cast<int>(part)) {
    c.fault(reg, "the line written through queue %u is in partition %d, the entry maps it to %u", queue, entry_part(word),
            part);
  }
  c.expect(indexed("OCC", part), occ_addr(part), kLines, occ_before + 1, "after one line of the partition");
  c.write(reg, queue_part_addr(queue), queue % 32);
}

// The link comes up after initialization, so the test waits for the host agents' initial credits.
void check_agent_part(Checker& c) {
  Tb& tb = c.tb;
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.link_up() || !tb.host.credits_full()) {
    Log::get().error("host link not up with its initial credits 2000 cycles after the client ports were ready");
    return;
  }
  const int agent = 3;
  const uint32_t part = 13;
  const std::string reg = indexed("AGENT_PART", agent);
  c.write(reg, agent_part_addr(agent), ~kPart | part);
  c.expect(reg, agent_part_addr(agent), kPart, part, "after a write with the reserved bits set");
  uint64_t line = set_lines(tb, 3, 45, 1, 0x230)[0];
  tb.host.read_shared(agent, line);
  start = tb.cycle;
  while (!tb.stop && !tb.host.idle() && tb.cycle - start < 5000) tb.step();
  if (!tb.host.idle()) Log::get().error("RdShared of agent %d not completed within 5000 cycles", agent);
  tb.steps(50);
  uint64_t word = 0;
  c.checks++;
  if (tb.find_way(line, &word) < 0) {
    c.fault(reg, "the line read by agent %d is not resident", agent);
  } else if (entry_part(word) != static_cast<int>(part)) {
    c.fault(reg, "the line read by agent %d is in partition %d, the entry maps it to %u", agent, entry_part(word), part);
  }
  tb.host.evict(agent, line);
  start = tb.cycle;
  while (!tb.stop && !tb.host.idle() && tb.cycle - start < 5000) tb.step();
  if (!tb.host.idle()) Log::get().error("CleanEvict of agent %d not completed within 5000 cycles", agent);
  c.write(reg, agent_part_addr(agent), 0);
}

// QUOTAS
// A maximum of zero written with the reserved bits set keeps the partition at its maximum, so a write miss to an
// empty set is written through. A minimum of zero written with the reserved bits set protects nothing.
void check_quotas(Checker& c) {
  Tb& tb = c.tb;
  const uint32_t part = 21;
  const uint32_t other = 20;
  const std::string max_reg = indexed("QUOTA_MAX", part);
  const std::string min_reg = indexed("QUOTA_MIN", other);

  // maximum
  c.write(max_reg, quota_max_addr(part), ~kLines);
  c.expect(max_reg, quota_max_addr(part), kLines, 0, "after a write of the reserved bits alone");
  uint64_t through = set_lines(tb, 0, 60, 1, 0x240)[0];
  write_line(tb, 2, through, kDirect | static_cast<int>(part));
  tb.steps(50);
  c.checks++;
  if (tb.find_way(through) >= 0) {
    c.fault(max_reg, "a write miss of the partition allocated with QUOTA_MAX written as %08x", ~kLines);
  }
  c.expect(indexed("OCC", part), occ_addr(part), kLines, 0, "with the maximum at zero");
  c.write(max_reg, quota_max_addr(part), ~kLines | kQuotaMaxReset);
  c.expect(max_reg, quota_max_addr(part), kLines, kQuotaMaxReset, "after the reset value with the reserved bits set");
  uint64_t kept = set_lines(tb, 0, 61, 1, 0x241)[0];
  write_line(tb, 2, kept, kDirect | static_cast<int>(part));
  tb.steps(50);
  c.checks++;
  if (tb.find_way(kept) < 0) c.fault(max_reg, "a write miss did not allocate with the maximum back at its reset value");
  c.expect(indexed("OCC", part), occ_addr(part), kLines, 1, "after one allocation");

  // minimum, with one set filled by the other partition
  c.write(min_reg, quota_min_addr(other), ~kLines | 16);
  c.expect(min_reg, quota_min_addr(other), kLines, 16, "after 16 with the reserved bits set");
  auto lines = set_lines(tb, 2, 70, kNumWays + 2, 0x250);
  for (int way = 0; way < kNumWays; way++) write_line(tb, way % kNumPorts, lines[way], kDirect | static_cast<int>(other));
  tb.steps(50);
  c.expect(indexed("OCC", other), occ_addr(other), kLines, kNumWays, "after filling one set");
  write_line(tb, 4, lines[kNumWays], kDirect | static_cast<int>(part));
  tb.steps(50);
  c.checks++;
  if (tb.find_way(lines[kNumWays]) >= 0) {
    c.fault(min_reg, "a client write miss took a way of a partition protected by its minimum");
  }
  c.write(min_reg, quota_min_addr(other), ~kLines);
  c.expect(min_reg, quota_min_addr(other), kLines, 0, "after a write of the reserved bits alone");
  write_line(tb, 5, lines[kNumWays + 1], kDirect | static_cast<int>(part));
  tb.steps(50);
  c.checks++;
  if (tb.find_way(lines[kNumWays + 1]) < 0) {
    c.fault(min_reg, "a write miss found no way in a set of a partition whose minimum was written as %08x", ~kLines);
  }
  c.expect(indexed("OCC", other), occ_addr(other), kLines, kNumWays - 1, "after one of its lines was replaced");
  for (uint64_t line : lines) read_line(tb, 6, line);
  read_line(tb, 6, through);
  read_line(tb, 6, kept);
}

// EVENT COUNTERS
// The writes above counted misses of partition 20, and no traffic runs while the clear is tried.
void check_counter_clear(Checker& c) {
  const uint32_t kMiss = 1;
  const uint32_t part = 20;
  const std::string lo = "CNT_LO[1][20]";
  uint32_t misses = c.read(lo, cnt_lo_addr(kMiss, part));
  c.checks++;
  if (misses == 0) Log::get().error("CNT_LO[1][20] reads zero after the misses of partition 20");
  c.write("CNT_CLEAR", 0x0D00, ~1u);
  c.expect(lo, cnt_lo_addr(kMiss, part), kAllOnes, misses, "after CNT_CLEAR written with the reserved bits alone");
  c.write("CNT_CLEAR", 0x0D00, kAllOnes, 0xE);
  c.expect(lo, cnt_lo_addr(kMiss, part), kAllOnes, misses, "after CNT_CLEAR written ffffffff with PSTRB e");
  c.expect("CNT_CLEAR", 0x0D00, 0, 0, "after a write");
  c.write("CNT_CLEAR", 0x0D00, kAllOnes);
  c.expect(lo, cnt_lo_addr(kMiss, part), kAllOnes, 0, "after CNT_CLEAR written ffffffff");
  c.expect("CNT_HI[1][20]", static_cast<uint16_t>(cnt_lo_addr(kMiss, part) + 4), kCount, 0, "after CNT_CLEAR");
}

// MAINTENANCE
uint32_t maint_status(Checker& c, uint32_t want, const char* when) {
  return c.expect("MAINT_STATUS", 0x0614, kMaintStatusBits, want, when);
}

void check_maintenance(Checker& c) {
  Tb& tb = c.tb;
  const std::string ctrl = "MAINT_CTRL";
  uint64_t target = set_lines(tb, 1, 90, 1, 0x260)[0];
  uint64_t neighbour = target + 1;
  write_line(tb, 0, target);
  write_line(tb, 1, neighbour);
  tb.steps(50);

  // scope of one line, with the line offset and upper bits set
  uint64_t addr = target << 6;
  uint32_t lo = static_cast<uint32_t>(addr);
  uint32_t hi = static_cast<uint32_t>(addr >> 32) & kAddrHi;
  for (uint16_t reg : {uint16_t{0x0604}, uint16_t{0x060C}}) {
    const char* name = reg == 0x0604 ? "MAINT_FIRST_LO" : "MAINT_LAST_LO";
    c.write(name, reg, lo | ~kLineAddrLo);
    c.expect(name, reg, kLineAddrLo, lo, "after the line address with the offset bits set");
  }
  for (uint16_t reg : {uint16_t{0x0608}, uint16_t{0x0610}}) {
    const char* name = reg == 0x0608 ? "MAINT_FIRST_HI" : "MAINT_LAST_HI";
    c.write(name, reg, hi | ~kAddrHi);
    c.expect(name, reg, kAddrHi, hi, "after the upper address with the reserved bits set");
  }

  // reserved bits beside a valid OP start nothing, nor does START without its strobe
  c.write(ctrl, 0x0600, kMaintReserved | 1u);
  c.expect(ctrl, 0x0600, kMaintFields, 1, "after OP 1 with every reserved bit set");
  tb.steps(50);
  maint_status(c, 0, "after a write of the reserved bits of MAINT_CTRL with START clear");
  c.write(ctrl, 0x0600, kMaintStart | 1u, 0x7);
  c.expect(ctrl, 0x0600, kMaintFields, 1, "after START and OP 1 with PSTRB 7");
  tb.steps(50);
  maint_status(c, 0, "after START written without the strobe of its byte");
  c.checks++;
  if (tb.find_way(target) < 0) c.fault(ctrl, "the line in the scope left the cache though no operation was started");

  // all ones: a partition operation of partition 255, refused as BAD_PART with the fields taken
  c.write(ctrl, 0x0600, kAllOnes);
  c.expect(ctrl, 0x0600, kMaintFields, kMaintFields, "after a write of ffffffff");
  const uint32_t refused = kMaintRefused | (kReasonBadPart << kMaintReasonShift);
  maint_status(c, refused, "after MAINT_CTRL written ffffffff");

  // status: reserved bits, BUSY and an unset strobe clear nothing
  c.write("MAINT_STATUS", 0x0614, ~(kMaintDone | kMaintRefused));
  maint_status(c, refused, "after a write of every bit but DONE and REFUSED");
  c.write("MAINT_STATUS", 0x0614, kAllOnes, 0xE);
  maint_status(c, refused, "after ffffffff with PSTRB e");

  // interrupt enables: only DONE and REFUSED raise irq_o
  c.write("MAINT_IRQ_EN", 0x0618, ~kMaintIrqBits);
  c.expect("MAINT_IRQ_EN", 0x0618, kMaintIrqBits, 0, "after a write of the reserved bits alone");
  c.expect_irq("REFUSED set, MAINT_IRQ_EN written with only its reserved bits", false);
  c.write("MAINT_IRQ_EN", 0x0618, ~kMaintIrqBits | kMaintRefused);
  c.expect_irq("REFUSED set and enabled", true);
  c.write("MAINT_IRQ_EN", 0x0618, ~kMaintIrqBits | kMaintDone);
  c.expect_irq("REFUSED set, only DONE enabled", false);
  c.write("MAINT_STATUS", 0x0614, kAllOnes);
  maint_status(c, kReasonBadPart << kMaintReasonShift, "after ffffffff, REASON kept");

  // a start with every reserved bit set, and bit 0 of MAINT_IRQ_EN set beside BUSY
  c.write("MAINT_IRQ_EN", 0x0618, ~kMaintIrqBits);
  c.write(ctrl, 0x0600, 0);
  tb.irq_seen = false;
  const uint32_t kCleanInv = 3;
  c.write(ctrl, 0x0600, kMaintStart | kMaintReserved | kCleanInv);
  uint32_t status = maint_status(c, kMaintBusy | (kReasonBadPart << kMaintReasonShift), "in the cycle after the start");
  c.expect(ctrl, 0x0600, kMaintFields, kCleanInv, "after the start with every reserved bit set");
  uint64_t start = tb.cycle;
  const uint64_t limit = 7 * static_cast<uint64_t>(tb.build.sets_per_slice) + 64 + 2000;
  while (!tb.stop && !(status & kMaintDone) && tb.cycle - start < limit) status = c.read("MAINT_STATUS", 0x0614);
  c.checks++;
  if (!(status & kMaintDone)) {
    c.fault(ctrl, "the operation started with the reserved bits set did not set DONE within %llu cycles",
            static_cast<unsigned long long>(limit));
    return;
  }
  std::printf("reg_reserved: CLEAN_INV of one line set DONE within %llu cycles of its start\n",
              static_cast<unsigned long long>(tb.cycle - start));
  maint_status(c, kMaintDone | (kReasonBadPart << kMaintReasonShift), "after DONE");
  c.expect_irq("DONE set, MAINT_IRQ_EN with only its reserved bits", false);
  c.checks++;
  if (tb.irq_seen) c.fault("MAINT_IRQ_EN", "irq_o rose while the operation ran with only reserved enable bits set");
  c.checks++;
  if (tb.find_way(target) >= 0) c.fault(ctrl, "CLEAN_INV of a one-line range left the line resident");
  c.checks++;
  if (tb.find_way(neighbour) < 0) c.fault(ctrl, "CLEAN_INV of a one-line range removed the next line");
  c.write("MAINT_IRQ_EN", 0x0618, kMaintDone);
  c.expect_irq("DONE set and enabled", true);
  c.write("MAINT_STATUS", 0x0614, kMaintDone);
  c.expect_irq("DONE cleared", false);
  maint_status(c, kReasonBadPart << kMaintReasonShift, "after DONE cleared");
  c.write("MAINT_IRQ_EN", 0x0618, 0);
  c.write(ctrl, 0x0600, 0);
  c.expect(ctrl, 0x0600, kMaintFields, 0, "after a write of zero");
  read_line(tb, 2, target);
  read_line(tb, 2, neighbour);
}

// ERROR-SET TABLE
// A double-bit flip in the entry of a resident line lists its set, so a miss there is filled with poison until the
// table is cleared. Left to the end because the way stays disabled until reset.
void check_errset_clear(Checker& c) {
  Tb& tb = c.tb;
  const std::string reg = "ERRSET_CLEAR";
  auto lines = set_lines(tb, 3, 100, 6, 0x270);
  write_line(tb, 0, lines[0]);
  write_line(tb, 1, lines[1]);
  tb.steps(100);
  int way = tb.find_way(lines[0]);
  if (way < 0) {
    Log::get().error("line %010llx is not resident after its write", static_cast<unsigned long long>(line_addr(tb, lines[0])));
    return;
  }
  tb.tag_flip(3, 100, way, 22);
  tb.tag_flip(3, 100, way, 31);
  read_line(tb, 2, lines[1]);
  tb.steps(50);
  const uint32_t kTagUncorr = 1u << 2;
  c.expect("ERR_STATUS", 0x0100, kKindBits, kTagUncorr, "after one uncorrectable tag error");
  c.expect_irq("TAG_UNCORR with its reset enable", true);
  c.write("ERR_IRQ_EN", 0x0104, ~kKindBits);
  c.expect_irq("TAG_UNCORR set, ERR_IRQ_EN written with only its reserved bits", false);
  c.write("ERR_IRQ_EN", 0x0104, kIrqEnReset);
  c.expect_irq("TAG_UNCORR set, reset enables", true);
  uint32_t status = c.read("STATUS", 0x0008);
  c.checks++;
  if (status & ~0x0000010Fu) c.fault("STATUS", "reads %08x, bits %08x are reserved", status, status & ~0x0000010Fu);
  c.write("STATUS", 0x0008, kAllOnes, 0xF, true);

  // the miss in the listed set is poisoned after a clear written with the reserved bits or without the strobe
  auto expect_poison = [&](uint64_t line, bool poison, const char* when) {
    if (poison) {
      tb.golden.poison_half(line << 6, 0, true, tb.cycle);
      tb.golden.poison_half(line << 6, 1, true, tb.cycle);
    }
    uint64_t before = slverr_beats(tb);
    read_line(tb, 4, line);
    uint64_t beats = slverr_beats(tb) - before;
    c.checks++;
    if (beats != (poison ? 2u : 0u)) {
      c.fault(reg, "%s: a miss in the listed set gave %llu SLVERR beats, expected %d", when,
              static_cast<unsigned long long>(beats), poison ? 2 : 0);
    }
  };
  expect_poison(lines[2], true, "before any clear");
  c.write(reg, 0x0014, ~1u);
  tb.steps(10);
  expect_poison(lines[3], true, "after a write of the reserved bits alone");
  c.write(reg, 0x0014, kAllOnes, 0xE);
  tb.steps(10);
  expect_poison(lines[4], true, "after ffffffff with PSTRB e");
  c.write(reg, 0x0014, kAllOnes);
  c.expect(reg, 0x0014, 0, 0, "after ffffffff");
  tb.steps(10);
  expect_poison(lines[5], false, "after ffffffff");
  c.write("ERR_STATUS", 0x0100, kAllOnes);
  c.write("ERR_CAPTURE", 0x0108, kAllOnes);
  c.expect_irq("error log cleared", false);
}

// TESTS
// Reset values, reserved and write-only bits of every register, and writes of the reserved bits of the registers
// whose writes act on the block.
void test_reg_reserved(Tb& tb) {
  if (!bring_up(tb)) return;
  // run on after a mismatch, so that one run lists every register found wrong
  tb.keep_going = true;
  Log::get().max_print = 200;
  Checker c(tb);
  const std::vector<RegSpec> regs = register_table();

  check_reset(c, regs);
  check_all_ones(c, regs);
  check_strobes(c);
  set_scrub(tb, false, 1024);
  if (!tb.stop) check_error_log(c);
  if (!tb.stop) check_queue_part(c);
  if (!tb.stop) check_agent_part(c);
  if (!tb.stop) check_quotas(c);
  if (!tb.stop) check_counter_clear(c);
  if (!tb.stop) check_maintenance(c);
  if (!tb.stop) check_errset_clear(c);

  std::string names;
  for (const std::string& name : c.faulty) names += " " + name;
  std::printf("reg_reserved: %d checks, %zu registers with faults%s\n", c.checks, c.faulty.size(), names.c_str());
}

const TestTable kTests = {
    {"reg_reserved", test_reg_reserved},
};

}  // namespace
}  // namespace ia
