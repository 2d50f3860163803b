#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <unordered_set>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {

// BRING-UP AND TRAFFIC
bool bring_up(Tb& tb) {
  tb.assert_reset(kResetCycles);
  return tb.wait_ready(kInitLimit);
}

void set_backpressure(Tb& tb, double client_ready, double mem_ready) {
  for (auto& c : tb.client) {
    c->p_r_ready = client_ready;
    c->p_b_ready = client_ready;
    c->p_a_valid = std::min(1.0, client_ready + 0.2);
    c->p_w_valid = std::min(1.0, client_ready + 0.2);
  }
  for (auto& m : tb.mem) {
    m->p_ar_ready = mem_ready;
    m->p_aw_ready = mem_ready;
    m->p_w_ready = mem_ready;
    m->p_r_gap = 1.0 - mem_ready;
  }
}

void run_random(Tb& tb, const TrafficCfg& cfg, int bursts_per_port, uint64_t limit, int ports_mask) {
  std::array<int, kNumPorts> issued{};
  uint64_t start = tb.cycle;
  while (!tb.stop) {
    bool more = false;
    for (int p = 0; p < kNumPorts; p++) {
      if (!((ports_mask >> p) & 1) || issued[p] >= bursts_per_port) continue;
      more = true;
      if (tb.client[p]->pending() < 6) {
        tb.client[p]->push(tb.traffic.make(p, tb.rng.chance(cfg.p_write), cfg));
        issued[p]++;
      }
    }
    if (!more) break;
    tb.step();
    if (tb.cycle - start > limit) {
      Log::get().error("random traffic did not finish in %llu cycles", static_cast<unsigned long long>(limit));
      tb.stop = true;
    }
  }
  tb.drain(limit);
}

std::vector<uint64_t> set_lines(const Tb& tb, int slice, uint64_t set, int count, uint64_t first_tag) {
  std::vector<uint64_t> lines;
  int bits = tb.build.set_bits();
  for (int t = 0; t < count; t++) lines.push_back(la_of(first_tag + static_cast<uint64_t>(t), set, slice, bits));
  return lines;
}

// REGISTERS AND MEMORY ERRORS
uint32_t reg_field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

void poison_line(Tb& tb, uint64_t line, bool read_error, int ruser_half) {
  Golden::BaseLine& stored = tb.store.line(line << 6);
  if (read_error) stored.read_error = true;
  if (ruser_half >= 0) stored.poison[ruser_half] = true;
  // either kind poisons both halves
  tb.golden.poison_half(line << 6, 0, true, tb.cycle);
  tb.golden.poison_half(line << 6, 1, true, tb.cycle);
}

void check_occupancy(Tb& tb, const std::array<uint32_t, 32>& expect) {
  tb.steps(50);
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    uint32_t value = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
    if (value != expect[part]) {
      Log::get().error("occupancy of partition %u reads %u, expected %u", part, value, expect[part]);
    }
  }
}

// ERROR LOG
void clear_error_log(Tb& tb) {
  tb.apb_write(IA_LLC_ERR_STATUS_OFFSET, IA_LLC_ERR_KIND_MASK);
  tb.apb_write(IA_LLC_ERR_CAPTURE_OFFSET, IA_LLC_ERR_CAPTURE_VALID_MASK);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS; kind++) {
    tb.apb_write(static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(kind)), 0);
  }
}

uint32_t err_count(Tb& tb, uint32_t kind) {
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(kind))) & IA_LLC_ERR_COUNT_MASK;
}

Capture read_capture(Tb& tb) {
  uint32_t value = tb.apb_read(IA_LLC_ERR_CAPTURE_OFFSET);
  Capture c;
  c.valid = (value & IA_LLC_ERR_CAPTURE_VALID_MASK) != 0;
  c.kind = reg_field(value, IA_LLC_ERR_CAPTURE_KIND_MASK, IA_LLC_ERR_CAPTURE_KIND_SHIFT);
  c.slice = reg_field(value, IA_LLC_ERR_CAPTURE_SLICE_MASK, IA_LLC_ERR_CAPTURE_SLICE_SHIFT);
  c.source = reg_field(value, IA_LLC_ERR_CAPTURE_SOURCE_MASK, IA_LLC_ERR_CAPTURE_SOURCE_SHIFT);
  c.set = reg_field(value, IA_LLC_ERR_CAPTURE_SET_MASK, IA_LLC_ERR_CAPTURE_SET_SHIFT);
  c.way = reg_field(value, IA_LLC_ERR_CAPTURE_WAY_MASK, IA_LLC_ERR_CAPTURE_WAY_SHIFT);
  uint64_t lo = tb.apb_read(IA_LLC_ERR_ADDR_LO_OFFSET);
  uint64_t hi = tb.apb_read(IA_LLC_ERR_ADDR_HI_OFFSET) & IA_LLC_ERR_ADDR_HI_MASK;
  c.addr = (hi << 32) | lo;
  return c;
}

void expect_capture(Tb& tb, const char* what, uint32_t kind, uint32_t source, int slice, uint64_t set, int way,
                    uint64_t addr) {
  Capture c = read_capture(tb);
  if (!c.valid || c.kind != kind || c.source != source || c.slice != static_cast<uint32_t>(slice) ||
      c.set != static_cast<uint32_t>(set) || c.way != static_cast<uint32_t>(way) ||
      (addr != ~0ULL && c.addr != addr && c.addr != 0)) {
    Log::get().error("%s: ERR_CAPTURE valid %d kind %u source %u slice %u set %u way %u addr %010llx, expected kind %u "
                     "source %u slice %d set %llu way %d addr %010llx",
                     what, c.valid, c.kind, c.source, c.slice, c.set, c.way, static_cast<unsigned long long>(c.addr), kind,
                     source, slice, static_cast<unsigned long long>(set), way, static_cast<unsigned long long>(addr));
  }
}

void set_scrub(Tb& tb, bool enable, uint32_t interval) {
  tb.apb_write(IA_LLC_CTRL_OFFSET, (interval << IA_LLC_CTRL_SCRUB_INTERVAL_SHIFT) | (enable ? 1U : 0U));
}

// OCCUPANCY
std::array<uint32_t, 32> read_occupancy(Tb& tb) {
  std::array<uint32_t, 32> value{};
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    value[part] = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
  }
  return value;
}

bool compare_recount(Tb& tb, const char* when) {
  tb.steps(400);
  if (tb.stop) return false;
  auto counted = tb.recount_occupancy();
  auto regs = read_occupancy(tb);
  uint32_t total = 0;
  bool ok = true;
  for (int part = 0; part < kNumParts; part++) {
    total += counted[part];
    if (regs[part] != counted[part]) {
      Log::get().error("%s: OCC[%d] reads %u, the tag arrays hold %u lines of it", when, part, regs[part], counted[part]);
      ok = false;
    }
  }
  std::printf("occupancy: %s, %u lines in the tag arrays, registers %s\n", when, total, ok ? "agree" : "differ");
  return ok;
}

// LINES
std::pair<int, uint64_t> slice_set(const Tb& tb, uint64_t line) {
  uint64_t la = (tb.golden.mask(line << 6) >> 6) & la_mask();
  return {slice_of(la), set_of(la, tb.build.set_bits())};
}

uint64_t line_addr(const Tb& tb, uint64_t line) { return tb.golden.mask(line << 6); }

void read_line(Tb& tb, int port, uint64_t line) {
  tb.client[port]->push(tb.traffic.full_line(false, line, port));
  tb.drain(20000);
}

uint64_t write_line(Tb& tb, int port, uint64_t line, int user) {
  tb.client[port]->push(tb.traffic.full_line(true, line, port, user));
  tb.drain(20000);
  return line;
}

uint64_t slverr_beats(const Tb& tb) { return tb.cover.count("client.read_slverr"); }

// DATA BACKDOOR
std::vector<int> data_word_bits(int half, int k) {
  std::vector<int> bits;
  int base = half * kBeatCodeBits;
  for (int i = 0; i < 64; i++) bits.push_back(base + 64 * k + i);
  for (int i = 0; i < 8; i++) bits.push_back(base + 256 + 8 * k + i);
  if (k == 0) bits.push_back(base + 288);
  return bits;
}

bool line_bit(const std::vector<uint8_t>& bytes, int pos) { return (bytes[pos / 8] >> (pos % 8)) & 1; }

}  // namespace ia
