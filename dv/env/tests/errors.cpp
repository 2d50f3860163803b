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
namespace {

void test_mem_err_read(Tb& tb) {
  if (!bring_up(tb)) return;
  uint64_t base = 0x900000 >> 6;
  uint64_t l0 = base, l1 = base + 7, l2 = base + 13, l3 = base + 21;
  poison_line(tb, l0, true, -1);
  poison_line(tb, l1, false, 0);
  poison_line(tb, l2, false, 1);
  poison_line(tb, l3, true, -1);
  for (int round = 0; round < 2; round++) {
    tb.client[4]->push(tb.traffic.full_line(false, l0, 1));
    tb.client[5]->push(tb.traffic.full_line(false, l1, 1));
    tb.client[6]->push(tb.traffic.full_line(false, l2, 1));
    tb.client[7]->push(tb.traffic.full_line(false, l3, 1));
    tb.drain(10000);
  }
  if (tb.stop) return;
  if (tb.cover.count("client.read_slverr") != 16) {
    Log::get().error("expected 16 SLVERR beats from poisoned fills, saw %llu",
                     static_cast<unsigned long long>(tb.cover.count("client.read_slverr")));
  }

  // a whole-line write clears the poison, a partial one keeps it
  tb.client[0]->push(tb.traffic.full_line(true, l0, 2));
  AxiBurst part;
  part.write = true;
  part.size = 3;
  part.len = 0;
  part.addr = (l1 << 6) + 8;
  tb.traffic.fill_write(part, 0.0);
  tb.client[1]->push(part);
  part.addr = (l3 << 6) + 40;
  tb.traffic.fill_write(part, 0.0);
  tb.client[2]->push(part);
  tb.drain(10000);
  tb.client[4]->push(tb.traffic.full_line(false, l0, 1));
  tb.client[5]->push(tb.traffic.full_line(false, l1, 1));
  tb.client[7]->push(tb.traffic.full_line(false, l3, 1));
  tb.drain(10000);

  // the dirty poisoned line goes to memory with WUSER on both beats and comes back poisoned
  uint64_t la = l3;
  int bits = tb.build.set_bits();
  auto lines = set_lines(tb, slice_of(la), set_of(la, bits), 64, tag_of(la, bits) + 1);
  int n = 0;
  for (uint64_t line : lines) tb.client[(n++) % kNumPorts]->push(tb.traffic.full_line(true, line, 4));
  tb.drain(20000);
  tb.steps(200);
  const Golden::BaseLine& stored = tb.store.line(l3 << 6);
  if (stored.writes == 0) {
    Log::get().error("dirty poisoned line %010llx was not evicted by 64 fills of its set",
                     static_cast<unsigned long long>(l3 << 6));
  } else if (!stored.poison[0] || !stored.poison[1]) {
    Log::get().error("dirty poisoned line %010llx reached memory with WUSER %d%d, expected both beats poisoned",
                     static_cast<unsigned long long>(l3 << 6), stored.poison[0], stored.poison[1]);
  }
  tb.client[6]->push(tb.traffic.full_line(false, l3, 1));
  tb.drain(10000);

  // read errors are logged without interrupt at reset
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (!((status >> IA_LLC_ERR_MEM_READ) & 1)) Log::get().error("ERR_STATUS %08x lacks ErrMemRead", status);
  uint32_t reads = tb.apb_read(static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_MEM_READ))) & IA_LLC_ERR_COUNT_MASK;
  if (reads < 5) Log::get().error("ErrMemRead count %u, expected at least 5", reads);
  uint32_t capture = tb.apb_read(IA_LLC_ERR_CAPTURE_OFFSET);
  if (!(capture & IA_LLC_ERR_CAPTURE_VALID_MASK) ||
      reg_field(capture, IA_LLC_ERR_CAPTURE_KIND_MASK, IA_LLC_ERR_CAPTURE_KIND_SHIFT) != IA_LLC_ERR_MEM_READ) {
    Log::get().error("ERR_CAPTURE %08x, expected a valid ErrMemRead capture", capture);
  }
  if (tb.irq_seen) Log::get().error("irq_o raised for memory read errors, whose interrupt is disabled at reset");
}

void test_mem_err_write(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& m : tb.mem) m->p_write_error = 1.0;
  auto lines = set_lines(tb, 3, 9, 40, 0x31);
  int n = 0;
  for (uint64_t line : lines) tb.client[(n++) % kNumPorts]->push(tb.traffic.full_line(true, line, 4));
  tb.drain(50000);
  for (uint64_t line : lines) tb.client[(n++) % kNumPorts]->push(tb.traffic.full_line(false, line, 4));
  tb.drain(50000);
  tb.steps(200);
  uint64_t errors = 0;
  for (auto& m : tb.mem) errors += m->write_errors;
  std::printf("mem_err_write: %llu write errors returned, interrupt %s\n", static_cast<unsigned long long>(errors),
              tb.irq_seen ? "raised" : "not raised");
  if (errors == 0) Log::get().error("no dirty line was written back, so no write error was returned");

  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (!((status >> IA_LLC_ERR_MEM_WRITE) & 1)) Log::get().error("ERR_STATUS %08x lacks ErrMemWrite", status);
  uint32_t writes = tb.apb_read(static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_MEM_WRITE))) & IA_LLC_ERR_COUNT_MASK;
  if (writes != std::min<uint64_t>(errors, 0xFFFF)) {
    Log::get().error("ErrMemWrite count %u, memory returned %llu write errors", writes,
                     static_cast<unsigned long long>(errors));
  }
  uint32_t capture = tb.apb_read(IA_LLC_ERR_CAPTURE_OFFSET);
  if (!(capture & IA_LLC_ERR_CAPTURE_VALID_MASK) ||
      reg_field(capture, IA_LLC_ERR_CAPTURE_KIND_MASK, IA_LLC_ERR_CAPTURE_KIND_SHIFT) != IA_LLC_ERR_MEM_WRITE ||
      reg_field(capture, IA_LLC_ERR_CAPTURE_SLICE_MASK, IA_LLC_ERR_CAPTURE_SLICE_SHIFT) != 3) {
    Log::get().error("ERR_CAPTURE %08x, expected a valid ErrMemWrite capture from slice 3", capture);
  }
  if (!tb.irq_seen) Log::get().error("irq_o stayed low after memory write errors");

  // write-one-to-clear lowers the interrupt
  for (auto& m : tb.mem) m->p_write_error = 0.0;
  tb.apb_write(IA_LLC_ERR_STATUS_OFFSET, status);
  tb.steps(4);
  if (tb.irq_level()) Log::get().error("irq_o still high after ERR_STATUS was cleared");
  status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != 0) Log::get().error("ERR_STATUS reads %08x after clearing", status);
}

void test_rand_err(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& m : tb.mem) {
    m->p_read_error = 0.03;
    m->p_read_poison = 0.03;
    m->p_write_error = 0.03;
  }
  TrafficCfg cfg;
  cfg.region_lines = 20000;  // more than the reduced cache, so lines are evicted and refetched
  run_random(tb, cfg, 1000, 300000);
}

void test_tag_errors(Tb& tb) {
  if (!bring_up(tb)) return;
  set_scrub(tb, false, 1024);
  const int kLines = 16;
  std::vector<uint64_t> lines;
  for (int i = 0; i < kLines; i++) lines.push_back(set_lines(tb, i % 4, static_cast<uint64_t>(16 + i * 3), 1, 0x40 + i)[0]);
  for (int i = 0; i < kLines; i++) {
    if (i % 2 == 0) {
      write_line(tb, i % kNumPorts, lines[i]);
    } else {
      read_line(tb, i % kNumPorts, lines[i]);
    }
  }
  // hits bring every re-reference value to 0, so a corrected entry must equal its snapshot bit for bit
  for (int i = 0; i < kLines; i++) read_line(tb, (i + 1) % kNumPorts, lines[i]);
  tb.steps(400);
  std::vector<uint64_t> snapshot(kLines);
  std::vector<int> ways(kLines);
  for (int i = 0; i < kLines; i++) {
    ways[i] = tb.find_way(lines[i], &snapshot[i]);
    if (ways[i] < 0) {
      Log::get().error("line %010llx is not resident after its fill", static_cast<unsigned long long>(line_addr(tb, lines[i])));
      return;
    }
  }
  clear_error_log(tb);
  if (tb.stop) return;

  // DEMAND CORRECTION
  for (int i = 0; i < 8 && !tb.stop; i++) {
    auto [slice, set] = slice_set(tb, lines[i]);
    int bit = static_cast<int>(tb.rng.below(kTagWordBits));
    tb.tag_flip(slice, set, ways[i], bit);
    if (tb.tag_row(slice, set)[ways[i]] != (snapshot[i] ^ (1ULL << bit))) {
      Log::get().error("backdoor flip of tag bit %d did not reach the RAM", bit);
      return;
    }
    read_line(tb, 4 + i % 4, lines[i]);
    tb.steps(300);
    uint64_t now = tb.tag_row(slice, set)[ways[i]];
    if (now != snapshot[i]) {
      Log::get().error("tag word of line %010llx after a demand correction of bit %d is %012llx, expected %012llx",
                       static_cast<unsigned long long>(line_addr(tb, lines[i])), bit, static_cast<unsigned long long>(now),
                       static_cast<unsigned long long>(snapshot[i]));
    }
  }
  uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != 8) Log::get().error("ErrTagCorr count %u after 8 corrected flips on demand", count);
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != (1U << IA_LLC_ERR_TAG_CORR)) Log::get().error("ERR_STATUS %08x after correctable tag errors", status);
  {
    auto [slice, set] = slice_set(tb, lines[0]);
    expect_capture(tb, "demand tag correction", IA_LLC_ERR_TAG_CORR, IA_LLC_ERR_SOURCE_TAG, slice, set, ways[0],
                   line_addr(tb, lines[0]));
  }
  if (tb.irq_seen) Log::get().error("irq_o rose for correctable tag errors, whose interrupt is disabled at reset");
  std::printf("tag_errors: %u demand corrections logged\n", count);

  // PATROL SCRUB CORRECTION
  clear_error_log(tb);
  const uint32_t kInterval = 16;
  set_scrub(tb, true, kInterval);
  for (int i = 8; i < kLines; i++) {
    auto [slice, set] = slice_set(tb, lines[i]);
    tb.tag_flip(slice, set, ways[i], static_cast<int>(tb.rng.below(kTagWordBits)));
  }
  const uint64_t kPass = static_cast<uint64_t>(tb.build.sets_per_slice) * kInterval;
  uint64_t start = tb.cycle;
  bool restored = false;
  while (!tb.stop && !restored && tb.cycle - start < 4 * kPass + 4000) {
    tb.steps(128);
    restored = true;
    for (int i = 8; i < kLines; i++) {
      auto [slice, set] = slice_set(tb, lines[i]);
      if (tb.tag_row(slice, set)[ways[i]] != snapshot[i]) restored = false;
    }
  }
  if (!restored) {
    Log::get().error("patrol scrub left tag errors uncorrected after %llu cycles",
                     static_cast<unsigned long long>(tb.cycle - start));
  } else {
    std::printf("tag_errors: patrol scrub corrected 8 entries within %llu cycles\n",
                static_cast<unsigned long long>(tb.cycle - start));
  }
  // another full pass finds nothing new, so the rewritten check bits are valid
  tb.steps(kPass + 1000);
  count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != 8) Log::get().error("ErrTagCorr count %u after 8 flips corrected by the patrol scrub and a further pass", count);
  Capture c = read_capture(tb);
  bool known = false;
  for (int i = 8; i < kLines; i++) {
    auto [slice, set] = slice_set(tb, lines[i]);
    if (c.slice == static_cast<uint32_t>(slice) && c.set == set && c.way == static_cast<uint32_t>(ways[i])) known = true;
  }
  if (!c.valid || c.kind != IA_LLC_ERR_TAG_CORR || c.source != IA_LLC_ERR_SOURCE_TAG || !known) {
    Log::get().error("scrub correction: ERR_CAPTURE valid %d kind %u source %u slice %u set %u way %u names no injected entry",
                     c.valid, c.kind, c.source, c.slice, c.set, c.way);
  }
  set_scrub(tb, false, 1024);
  for (int i = 0; i < kLines; i++) read_line(tb, i % kNumPorts, lines[i]);
  if (tb.stop) return;

  // UNCORRECTABLE ERRORS
  // Sets 0 to 3 fill the error-set table of slice 1 and set 4 overflows it. In each set A is damaged, B is
  // resident and looked up to find the damage, C and D are misses.
  clear_error_log(tb);
  const int kSlice = 1;
  const int kDirect = 1 << kUserDirectBit;
  struct Victim {
    uint64_t set, a, b, c, d;
    int way, part;
  };
  std::vector<Victim> victims;
  for (int k = 0; k < 5; k++) {
    uint64_t set = static_cast<uint64_t>(40 + 9 * k);
    auto l = set_lines(tb, kSlice, set, 4, static_cast<uint64_t>(0x100 + 16 * k));
    Victim v{set, l[0], l[1], l[2], l[3], -1, 3 + k};
    if (k == 0) {
      write_line(tb, 0, v.a, kDirect | v.part);
    } else {
      tb.client[k]->push(tb.traffic.full_line(false, v.a, 1, kDirect | v.part));
      tb.drain(20000);
    }
    read_line(tb, 5, v.b);
    victims.push_back(v);
  }
  tb.steps(400);
  auto occ = read_occupancy(tb);
  uint64_t slverr_before = slverr_beats(tb);
  for (int k = 0; k < 5 && !tb.stop; k++) {
    Victim& v = victims[k];
    uint64_t word = 0;
    v.way = tb.find_way(v.a, &word);
    if (v.way < 0 || entry_part(word) != v.part) {
      Log::get().error("line %010llx is not resident in partition %d", static_cast<unsigned long long>(line_addr(tb, v.a)),
                       v.part);
      return;
    }
    // both bits in the tag field, so the partition the counters decrement is the true one
    int first = 20 + static_cast<int>(tb.rng.below(21));
    int second = 20 + static_cast<int>((static_cast<uint64_t>(first - 20) + 1 + tb.rng.below(20)) % 21);
    tb.tag_flip(kSlice, v.set, v.way, first);
    tb.tag_flip(kSlice, v.set, v.way, second);
    read_line(tb, 6, v.b);
    tb.steps(300);
    uint32_t uncorr = err_count(tb, IA_LLC_ERR_TAG_UNCORR);
    uint32_t full = err_count(tb, IA_LLC_ERR_ERRSET_FULL);
    if (uncorr != static_cast<uint32_t>(k + 1)) Log::get().error("ErrTagUncorr count %u after %d double flips", uncorr, k + 1);
    if (full != (k == 4 ? 1U : 0U)) Log::get().error("ErrErrsetFull count %u after %d uncorrectable sets", full, k + 1);
    uint64_t after = tb.tag_row(kSlice, v.set)[v.way];
    if (!entry_disabled(after)) {
      Log::get().error("way %d of set %llu is not disabled after an uncorrectable tag error (word %012llx)", v.way,
                       static_cast<unsigned long long>(v.set), static_cast<unsigned long long>(after));
    }
    if (tb.find_way(v.a) >= 0) Log::get().error("damaged line is still found in the tags");
    occ[v.part]--;
    uint32_t occ_now = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(v.part))) & IA_LLC_OCC_MASK;
    if (occ_now != occ[v.part]) {
      Log::get().error("OCC[%d] reads %u after the way was disabled, expected %u", v.part, occ_now, occ[v.part]);
    }
    if (k == 0) {
      expect_capture(tb, "uncorrectable tag error", IA_LLC_ERR_TAG_UNCORR, IA_LLC_ERR_SOURCE_TAG, kSlice, v.set, v.way, ~0ULL);
      if (!tb.irq_level()) Log::get().error("irq_o is low after an uncorrectable tag error");
      uint32_t st = tb.apb_read(IA_LLC_STATUS_OFFSET);
      if (!(st & IA_LLC_STATUS_OCC_APPROX_MASK)) Log::get().error("STATUS %08x does not mark the counters approximate", st);
    }
  }
  uint32_t err_status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  uint32_t expect_status = (1U << IA_LLC_ERR_TAG_UNCORR) | (1U << IA_LLC_ERR_ERRSET_FULL);
  if (err_status != expect_status) Log::get().error("ERR_STATUS %08x, expected %08x", err_status, expect_status);
  if (tb.stop) return;

  // misses in a listed set are filled with poison, hits are served
  for (int k = 0; k < 4; k++) {
    for (uint64_t l : {victims[k].a, victims[k].c}) {
      tb.golden.poison_half(l << 6, 0, true, tb.cycle);
      tb.golden.poison_half(l << 6, 1, true, tb.cycle);
      read_line(tb, 7, l);
    }
    read_line(tb, 3, victims[k].b);
  }
  // the overflowing set is not listed, and its damaged line was clean
  read_line(tb, 4, victims[4].a);
  read_line(tb, 4, victims[4].c);
  uint64_t beats = slverr_beats(tb) - slverr_before;
  if (beats != 16) Log::get().error("%llu SLVERR beats from misses in listed sets, expected 16", static_cast<unsigned long long>(beats));

  // ERRSET_CLEAR empties the tables; lines filled with poison stay poisoned
  tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
  tb.steps(10);
  slverr_before = slverr_beats(tb);
  for (int k = 0; k < 4; k++) read_line(tb, 2, victims[k].d);
  read_line(tb, 2, victims[0].c);
  write_line(tb, 1, victims[0].a);
  read_line(tb, 6, victims[0].a);
  beats = slverr_beats(tb) - slverr_before;
  if (beats != 2) {
    Log::get().error("%llu SLVERR beats after ERRSET_CLEAR, expected 2 from the line filled with poison",
                     static_cast<unsigned long long>(beats));
  }

  // the disabled way stays out of use
  auto more = set_lines(tb, kSlice, victims[0].set, 24, 0x400);
  for (size_t i = 0; i < more.size(); i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(true, more[i], 2));
  tb.drain(50000);
  tb.steps(400);
  auto row = tb.tag_row(kSlice, victims[0].set);
  int usable = 0;
  for (uint64_t word : row) usable += entry_counts(word) ? 1 : 0;
  if (!entry_disabled(row[victims[0].way]) || usable > kNumWays - 1) {
    Log::get().error("set %llu after 24 more fills: way %d disabled %d, %d ways in use",
                     static_cast<unsigned long long>(victims[0].set), victims[0].way,
                     entry_disabled(row[victims[0].way]), usable);
  }
  // the damaged entries kept their partition fields, so the counters still match a recount
  compare_recount(tb, "after uncorrectable tag errors");
}

void test_data_errors(Tb& tb) {
  if (!bring_up(tb)) return;
  set_scrub(tb, false, 1024);
  // CORRECTABLE
  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; i++) lines.push_back(set_lines(tb, i % 4, static_cast<uint64_t>(60 + 5 * i), 1, 0x80 + i)[0]);
  for (int i = 0; i < 6; i++) {
    if (i < 3) {
      write_line(tb, i, lines[i]);
    } else {
      read_line(tb, i, lines[i]);
    }
  }
  tb.steps(400);
  clear_error_log(tb);
  std::vector<int> ways;
  for (int i = 0; i < 6 && !tb.stop; i++) {
    auto [slice, set] = slice_set(tb, lines[i]);
    int way = tb.find_way(lines[i]);
    ways.push_back(way);
    if (way < 0) {
      Log::get().error("line %010llx is not resident", static_cast<unsigned long long>(line_addr(tb, lines[i])));
      return;
    }
    int pos = static_cast<int>(tb.rng.below(kLineCodeBits));
    auto before = tb.data_line(slice, set, way);
    tb.data_flip(slice, set, way, pos);
    read_line(tb, 4 + i % 4, lines[i]);
    read_line(tb, i % 4, lines[i]);
    tb.steps(50);
    auto after = tb.data_line(slice, set, way);
    if (line_bit(after, pos) == line_bit(before, pos)) {
      Log::get().error("data line bit %d was rewritten by a read; the specification leaves the stored line as it is", pos);
    }
  }
  tb.steps(100);
  uint32_t count = err_count(tb, IA_LLC_ERR_DATA_CORR);
  if (count != 12) Log::get().error("ErrDataCorr count %u after 12 reads of lines with one flipped bit", count);
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != (1U << IA_LLC_ERR_DATA_CORR)) Log::get().error("ERR_STATUS %08x after correctable data errors", status);
  {
    auto [slice, set] = slice_set(tb, lines[0]);
    expect_capture(tb, "correctable data error", IA_LLC_ERR_DATA_CORR, IA_LLC_ERR_SOURCE_DATA, slice, set, ways[0],
                   line_addr(tb, lines[0]));
  }
  if (tb.irq_seen) Log::get().error("irq_o rose for correctable data errors, whose interrupt is disabled at reset");
  // a full-line write replaces the damaged line
  for (int i = 0; i < 6; i++) write_line(tb, i % 4, lines[i]);
  for (int i = 0; i < 6; i++) read_line(tb, 4 + i % 4, lines[i]);
  tb.steps(100);
  count = err_count(tb, IA_LLC_ERR_DATA_CORR);
  if (count != 12) Log::get().error("ErrDataCorr count %u after the lines were rewritten, expected it to stay 12", count);
  if (tb.stop) return;

  // UNCORRECTABLE
  clear_error_log(tb);
  struct Damaged {
    uint64_t line;
    int half;
    bool dirty;
    bool read_first;
    AxiBurst data;
  };
  std::vector<Damaged> damaged;
  for (int j = 0; j < 6; j++) {
    Damaged d;
    d.line = set_lines(tb, j % 4, static_cast<uint64_t>(100 + 7 * j), 1, 0x90 + j)[0];
    d.half = j & 1;
    d.dirty = j < 4;
    d.read_first = (j % 4) < 2;
    if (d.dirty) {
      d.data = tb.traffic.full_line(true, d.line, 1);
      tb.client[j]->push(d.data);
      tb.drain(20000);
    } else {
      read_line(tb, j, d.line);
    }
    damaged.push_back(d);
  }
  tb.steps(400);
  uint64_t slverr_before = slverr_beats(tb);
  int reads = 0;
  for (size_t j = 0; j < damaged.size() && !tb.stop; j++) {
    Damaged& d = damaged[j];
    auto [slice, set] = slice_set(tb, d.line);
    int way = tb.find_way(d.line);
    if (way < 0) {
      Log::get().error("line %010llx is not resident", static_cast<unsigned long long>(line_addr(tb, d.line)));
      return;
    }
    auto bits = data_word_bits(d.half, static_cast<int>(tb.rng.below(4)));
    size_t first = tb.rng.below(bits.size());
    size_t second = (first + 1 + tb.rng.below(bits.size() - 1)) % bits.size();
    tb.data_flip(slice, set, way, bits[first]);
    tb.data_flip(slice, set, way, bits[second]);
    tb.golden.poison_half(d.line << 6, d.half, true, tb.cycle);
    if (!d.read_first) continue;
    read_line(tb, 4, d.line);
    // a narrow read of the other half stays OKAY
    AxiBurst narrow;
    narrow.addr = (d.line << 6) + static_cast<uint64_t>(32 * (1 - d.half) + 8);
    narrow.size = 3;
    narrow.len = 1;
    tb.client[5]->push(narrow);
    // four narrow beats inside the damaged half are each SLVERR
    AxiBurst inside;
    inside.addr = (d.line << 6) + static_cast<uint64_t>(32 * d.half);
    inside.size = 3;
    inside.len = 3;
    tb.client[6]->push(inside);
    tb.drain(20000);
    reads++;
    if (j == 0) {
      tb.steps(20);
      expect_capture(tb, "uncorrectable data error", IA_LLC_ERR_DATA_UNCORR, IA_LLC_ERR_SOURCE_DATA, slice, set, way,
                     line_addr(tb, d.line));
      if (!tb.irq_level()) Log::get().error("irq_o is low after an uncorrectable data error");
    }
  }
  uint64_t beats = slverr_beats(tb) - slverr_before;
  if (beats != static_cast<uint64_t>(5 * reads)) {
    Log::get().error("%llu SLVERR beats from %d sets of reads of lines with one damaged half, expected five each",
                     static_cast<unsigned long long>(beats), reads);
  }
  std::printf("data_errors: %d damaged halves read, %llu SLVERR beats\n", reads, static_cast<unsigned long long>(beats));
  tb.steps(50);
  count = err_count(tb, IA_LLC_ERR_DATA_UNCORR);
  if (count < static_cast<uint32_t>(reads)) Log::get().error("ErrDataUncorr count %u after %d reads", count, reads);
  status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (!((status >> IA_LLC_ERR_DATA_UNCORR) & 1)) Log::get().error("ERR_STATUS %08x lacks ErrDataUncorr", status);
  if (tb.stop) return;

  // EVICTION OF DAMAGED LINES
  std::vector<uint32_t> writes_before;
  for (const Damaged& d : damaged) writes_before.push_back(tb.store.line(line_addr(tb, d.line)).writes);
  int n = 0;
  for (const Damaged& d : damaged) {
    auto [slice, set] = slice_set(tb, d.line);
    for (uint64_t l : set_lines(tb, slice, set, 64, 0x500 + static_cast<uint64_t>(n) * 64)) {
      tb.client[n % kNumPorts]->push(tb.traffic.full_line(true, l, 3));
    }
    n++;
  }
  tb.drain(100000);
  tb.steps(500);
  for (size_t j = 0; j < damaged.size() && !tb.stop; j++) {
    const Damaged& d = damaged[j];
    uint64_t addr = line_addr(tb, d.line);
    if (tb.find_way(d.line) >= 0) {
      auto [slice, set] = slice_set(tb, d.line);
      auto row = tb.tag_row(slice, set);
      std::string states;
      for (uint64_t word : row) states += "IPCD"[entry_state(word)];
      Log::get().error("line %010llx (%s, half %d damaged) was not evicted by 64 fills of its set, way states %s, "
                       "memory writes of the set's lines %llu",
                       static_cast<unsigned long long>(addr), d.dirty ? "dirty" : "clean", d.half, states.c_str(),
                       static_cast<unsigned long long>(tb.mem[slice]->writes));
      continue;
    }
    const Golden::BaseLine& stored = tb.store.line(addr);
    if (d.dirty) {
      if (stored.writes == writes_before[j]) {
        Log::get().error("dirty damaged line %010llx was evicted without a write-back", static_cast<unsigned long long>(addr));
        continue;
      }
      if (!stored.poison[d.half] || stored.poison[1 - d.half]) {
        Log::get().error("dirty line %010llx with half %d damaged reached memory with WUSER %d%d",
                         static_cast<unsigned long long>(addr), d.half, stored.poison[0], stored.poison[1]);
      }
      int other = 1 - d.half;
      for (int b = 0; b < kBeatBytes; b++) {
        if (stored.data[32 * other + b] != d.data.wdata[other][b]) {
          Log::get().error("dirty line %010llx: byte %d of the good half reached memory as %02x, written %02x",
                           static_cast<unsigned long long>(addr), 32 * other + b, stored.data[32 * other + b],
                           d.data.wdata[other][b]);
          break;
        }
      }
    } else {
      if (stored.writes != writes_before[j]) {
        Log::get().error("clean damaged line %010llx was written to memory", static_cast<unsigned long long>(addr));
      }
      // the clean victim was dropped, so the next read gets memory data
      tb.golden.clear_poison(d.line << 6, tb.cycle);
      read_line(tb, 6, d.line);
    }
  }
}

// Two partial writes to one resident line from two ports a cycle apart, then reads.
void test_dr3_partial_pair(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint64_t base = 0x3000000 >> 6;
  for (int iter = 0; iter < 300 && !tb.stop; iter++) {
    uint64_t line = base + static_cast<uint64_t>(iter % 40) * 7;
    int a = iter % kNumPorts;
    int b = (iter + 1 + static_cast<int>(tb.rng.below(kNumPorts - 1))) % kNumPorts;
    if (iter < 40) {
      if (iter % 2) {
        write_line(tb, a, line);
      } else {
        read_line(tb, a, line);
      }
    }
    AxiBurst first, second;
    for (AxiBurst* w : {&first, &second}) {
      w->write = true;
      w->id = static_cast<int>(tb.rng.below(4));
      w->size = static_cast<int>(tb.rng.below(4));
      int span = 64 >> w->size;
      int start = static_cast<int>(tb.rng.below(static_cast<uint64_t>(span)));
      w->len = static_cast<int>(tb.rng.below(static_cast<uint64_t>(std::min(span - start, 8))));
      w->addr = (line << 6) + (static_cast<uint64_t>(start) << w->size);
      tb.traffic.fill_write(*w, 0.2);
    }
    tb.client[a]->push(first);
    tb.step();
    tb.client[b]->push(second);
    tb.step();
    // a read right behind them, and one after both are done
    tb.client[(b + 1) % kNumPorts]->push(tb.traffic.full_line(false, line, 5));
    tb.drain(20000);
    tb.client[(b + 2) % kNumPorts]->push(tb.traffic.full_line(false, line, 6));
    tb.drain(20000);
  }
  if (tb.stop) return;
  // a write and a read of one line from two ports a cycle apart, in both orders
  for (int iter = 0; iter < 400 && !tb.stop; iter++) {
    uint64_t line = base + static_cast<uint64_t>(iter % 40) * 7;
    int a = static_cast<int>(tb.rng.below(kNumPorts));
    int b = (a + 1 + static_cast<int>(tb.rng.below(kNumPorts - 1))) % kNumPorts;
    AxiBurst w;
    w.write = true;
    w.id = 1;
    if (tb.rng.chance(0.5)) {
      w = tb.traffic.full_line(true, line, 1);
    } else {
      w.size = 3;
      w.len = static_cast<int>(tb.rng.below(8));
      w.addr = (line << 6);
      tb.traffic.fill_write(w, 0.0);
    }
    AxiBurst r = tb.traffic.full_line(false, line, 2);
    bool write_first = (iter % 2) == 0;
    tb.client[a]->push(write_first ? w : r);
    tb.step();
    tb.client[b]->push(write_first ? r : w);
    tb.drain(20000);
  }
}

// TESTS OF BURSTS OVER POISON AND SCRUB UNDER LOAD
struct LineWrite {
  int size, len, burst, offset;
};

// Fills the line from memory with RUSER poison on both beats and checks SLVERR on both read beats.
bool fill_poisoned(Tb& tb, int port, uint64_t line) {
  Golden::BaseLine& stored = tb.store.line(line << 6);
  stored.poison[0] = true;
  stored.poison[1] = true;
  tb.golden.poison_half(line << 6, 0, true, tb.cycle);
  tb.golden.poison_half(line << 6, 1, true, tb.cycle);
  uint64_t before = slverr_beats(tb);
  read_line(tb, port, line);
  uint64_t beats = slverr_beats(tb) - before;
  if (beats != 2) {
    Log::get().error("poisoned fill of line %010llx gave %llu SLVERR beats, expected 2",
                     static_cast<unsigned long long>(line_addr(tb, line)), static_cast<unsigned long long>(beats));
    return false;
  }
  return true;
}

void test_wrap_poison(Tb& tb) {
  if (!bring_up(tb)) return;
  // Every case uses a line of its own, so all cases run and are listed even after a failure.
  tb.keep_going = true;
  Log::get().max_print = 60;
  static const LineWrite kCases[] = {
      {3, 7, kWrap, 0x30}, {3, 7, kWrap, 0x08}, {3, 7, kWrap, 0x18}, {3, 7, kWrap, 0x28}, {3, 7, kWrap, 0x38},
      {3, 7, kWrap, 0x20}, {2, 15, kWrap, 0x34}, {2, 15, kWrap, 0x0C}, {4, 3, kWrap, 0x30}, {4, 3, kWrap, 0x10},
      {3, 7, kIncr, 0x00}, {2, 15, kIncr, 0x00}, {4, 3, kIncr, 0x00}, {5, 1, kIncr, 0x00},
  };
  const int kRounds = 2;
  int failed = 0, total = 0;
  for (int round = 0; round < kRounds && !tb.stop; round++) {
    int index = 0;
    for (const LineWrite& c : kCases) {
      if (tb.stop) break;
      int slice = (index + round) % kNumSlices;
      uint64_t set = static_cast<uint64_t>(8 + 11 * index + 3 * round) % static_cast<uint64_t>(tb.build.sets_per_slice);
      uint64_t line = set_lines(tb, slice, set, 1, static_cast<uint64_t>(0x200 + 0x20 * round + index))[0];
      int fill_port = (index + 3 * round) % kNumPorts;
      int write_port = (index + 3 * round + 1) % kNumPorts;
      int read_port = (index + 3 * round + 5) % kNumPorts;
      index++;
      total++;
      if (!fill_poisoned(tb, fill_port, line)) {
        failed++;
        continue;
      }

      AxiBurst w;
      w.write = true;
      w.id = write_port;
      w.size = c.size;
      w.len = c.len;
      w.burst = c.burst;
      w.addr = (line << 6) + static_cast<uint64_t>(c.offset);
      tb.traffic.fill_write(w, 0.0);
      tb.client[write_port]->push(w);
      tb.drain(20000);

      // the golden memory fails any OKAY beat with stale data and any SLVERR after the write closed
      int errors_before = Log::get().errors;
      uint64_t before = slverr_beats(tb);
      read_line(tb, read_port, line);
      uint64_t beats = slverr_beats(tb) - before;
      if (beats != 0) {
        Log::get().error("%s size %d len %d from offset 0x%02x over poisoned line %010llx (slice %d, port %d): %llu "
                         "SLVERR beats on the read that follows, expected none",
                         c.burst == kWrap ? "WRAP" : "INCR", c.size, c.len, c.offset,
                         static_cast<unsigned long long>(line_addr(tb, line)), slice, write_port,
                         static_cast<unsigned long long>(beats));
      }
      bool ok = beats == 0 && Log::get().errors == errors_before;
      if (!ok) failed++;
      std::printf("wrap_poison: %s size %d len %2d offset 0x%02x slice %d port %d: %s\n",
                  c.burst == kWrap ? "WRAP" : "INCR", c.size, c.len, c.offset, slice, write_port,
                  ok ? "poison cleared" : "poison kept or data wrong");
    }
  }
  std::printf("wrap_poison: %d of %d line writes cleared the poison of both halves\n", total - failed, total);
}

// First line of a container aligned to 16 lines, placed in the given slice. Needs at least 16 sets per slice.
uint64_t container_base(const Tb& tb, int first_slice, uint64_t group, uint64_t tag) {
  int bits = tb.build.set_bits();
  uint64_t la = (tag << (2 + bits)) | (group << 6);
  la |= static_cast<uint64_t>((first_slice ^ slice_of(la)) & 3) << 4;
  return la;
}

void test_wrap_poison_multi(Tb& tb) {
  if (!bring_up(tb)) return;
  // Every case uses lines of its own, so all cases run and are listed even after a failure.
  tb.keep_going = true;
  Log::get().max_print = 40;

  // offsets from the container base
  static const LineWrite kCases[] = {
      {3, 15, kWrap, 0x008}, {3, 15, kWrap, 0x038}, {3, 15, kWrap, 0x048}, {3, 15, kWrap, 0x068},
      {3, 15, kWrap, 0x000}, {4, 7, kWrap, 0x010},  {4, 7, kWrap, 0x030},  {4, 7, kWrap, 0x050},
      {4, 7, kWrap, 0x070},  {5, 3, kWrap, 0x020},  {5, 3, kWrap, 0x060},  {4, 15, kWrap, 0x010},
      {4, 15, kWrap, 0x030}, {4, 15, kWrap, 0x050}, {4, 15, kWrap, 0x0B0}, {4, 15, kWrap, 0x0D0},
      {4, 15, kWrap, 0x040}, {5, 7, kWrap, 0x020},  {5, 7, kWrap, 0x060},  {5, 7, kWrap, 0x0A0},
      {5, 7, kWrap, 0x0E0},  {5, 15, kWrap, 0x020}, {5, 15, kWrap, 0x0E0}, {5, 15, kWrap, 0x1A0},
      {5, 15, kWrap, 0x1E0}, {5, 15, kWrap, 0x100},
  };
  static const char* const kVariants[] = {"poisoned", "clean hit", "clean miss"};
  const uint64_t groups = static_cast<uint64_t>(tb.build.sets_per_slice) >> 4;
  int total = 0, passed = 0, kept = 0, wrong = 0;

  for (int variant = 0; variant < 3 && !tb.stop; variant++) {
    int index = 0;
    for (const LineWrite& c : kCases) {
      if (tb.stop) break;
      int lines = ((1 << c.size) * (c.len + 1)) >> 6;
      int slice = (index + variant) % kNumSlices;
      uint64_t group = static_cast<uint64_t>(5 * index + 3 * variant) % groups;
      uint64_t first = container_base(tb, slice, group, static_cast<uint64_t>(0x300 + 0x40 * variant + index));
      int fill_port = (index + 3 * variant) % kNumPorts;
      int write_port = (fill_port + 1) % kNumPorts;
      int read_port = (fill_port + 5) % kNumPorts;
      index++;
      total++;
      char name[96];
      std::snprintf(name, sizeof(name), "%-10s size %d len %2d offset 0x%03x (line %d of %d, half %d) slice %d port %d",
                    kVariants[variant], c.size, c.len, c.offset, c.offset >> 6, lines, (c.offset >> 5) & 1, slice,
                    write_port);

      // poison or warm every line of the container
      bool ready = true;
      for (int k = 0; k < lines; k++) {
        int port = (fill_port + k) % kNumPorts;
        uint64_t line = first + static_cast<uint64_t>(k);
        if (variant == 0) {
          ready = fill_poisoned(tb, port, line) && ready;
        } else if (variant == 1) {
          read_line(tb, port, line);
        }
      }
      if (!ready) {
        std::printf("wrap_poison_multi: %s: poisoned fill failed\n", name);
        continue;
      }

      AxiBurst w;
      w.write = true;
      w.id = write_port;
      w.size = c.size;
      w.len = c.len;
      w.burst = c.burst;
      w.addr = (first << 6) + static_cast<uint64_t>(c.offset);
      tb.traffic.fill_write(w, 0.0);
      tb.client[write_port]->push(w);
      tb.drain(20000);

      // The golden memory logs one error for each SLVERR beat after the write closed and one for each beat
      // with a wrong byte, so the beats with wrong data are the errors left after the SLVERR beats.
      std::string faults;
      int slverr_total = 0, wrong_total = 0;
      for (int k = 0; k < lines; k++) {
        uint64_t line = first + static_cast<uint64_t>(k);
        int errors_before = Log::get().errors;
        uint64_t slverr_before = slverr_beats(tb);
        read_line(tb, (read_port + k) % kNumPorts, line);
        int slverr = static_cast<int>(slverr_beats(tb) - slverr_before);
        int bad = std::max(0, Log::get().errors - errors_before - slverr);
        slverr_total += slverr;
        wrong_total += bad;
        if (slverr == 0 && bad == 0) continue;
        char text[64];
        std::snprintf(text, sizeof(text), "%sline %d %d SLVERR %d wrong", faults.empty() ? "" : ", ", k, slverr, bad);
        faults += text;
      }

      if (slverr_total != 0 || wrong_total != 0) {
        Log::get().error("WRAP %s over container %010llx: %d SLVERR beats and %d beats with wrong data on the reads "
                         "that follow (%s)",
                         name, static_cast<unsigned long long>(line_addr(tb, first)), slverr_total, wrong_total,
                         faults.c_str());
      }
      const char* verdict = "passed";
      if (slverr_total != 0 && wrong_total != 0) {
        verdict = "poison kept, data wrong";
      } else if (slverr_total != 0) {
        verdict = "poison kept";
      } else if (wrong_total != 0) {
        verdict = "data wrong";
      }
      if (slverr_total != 0) kept++;
      if (wrong_total != 0) wrong++;
      if (slverr_total == 0 && wrong_total == 0) passed++;
      std::printf("wrap_poison_multi: %s: %s%s%s%s\n", name, verdict, faults.empty() ? "" : " (", faults.c_str(),
                  faults.empty() ? "" : ")");
    }
  }
  std::printf("wrap_poison_multi: %d of %d cases passed, %d kept poison, %d read wrong data\n", passed, total, kept,
              wrong);
}

void test_scrub_under_load(Tb& tb) {
  if (!bring_up(tb)) return;
  set_scrub(tb, false, 1024);
  const int kHotSets = 16;
  const int kHotPerSet = 2;
  const int kFlips = 12;
  const uint32_t kInterval = 16;
  const int kDepth = 8;

  // hot lines in sets 0 to 15 of every slice, flipped entries in sets above
  std::vector<uint64_t> hot;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (int set = 0; set < kHotSets; set++) {
      auto l = set_lines(tb, slice, static_cast<uint64_t>(set), kHotPerSet, static_cast<uint64_t>(0x60 + set));
      hot.insert(hot.end(), l.begin(), l.end());
    }
  }
  std::vector<uint64_t> targets;
  for (int i = 0; i < kFlips; i++) {
    uint64_t span = static_cast<uint64_t>(tb.build.sets_per_slice - 2 * kHotSets);
    uint64_t set = static_cast<uint64_t>(2 * kHotSets) + (static_cast<uint64_t>(i) * span) / kFlips + tb.rng.below(span / kFlips);
    targets.push_back(set_lines(tb, i % kNumSlices, set, 1, static_cast<uint64_t>(0x300 + i))[0]);
  }
  for (size_t i = 0; i < hot.size(); i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(i % 3 == 0, hot[i], static_cast<int>(i % 4)));
  }
  for (size_t i = 0; i < targets.size(); i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(i % 2 == 0, targets[i], 1));
  }
  tb.drain(50000);
  // a hit sets the re-reference value to 0, so a corrected entry equals its snapshot
  for (size_t i = 0; i < targets.size(); i++) tb.client[(i + 3) % kNumPorts]->push(tb.traffic.full_line(false, targets[i], 2));
  tb.drain(20000);
  tb.steps(400);
  if (tb.stop) return;
  std::vector<uint64_t> snapshot(kFlips);
  std::vector<int> ways(kFlips);
  for (int i = 0; i < kFlips; i++) {
    ways[i] = tb.find_way(targets[i], &snapshot[i]);
    if (ways[i] < 0) {
      Log::get().error("line %010llx is not resident after its fill", static_cast<unsigned long long>(line_addr(tb, targets[i])));
      return;
    }
  }
  for (uint64_t l : hot) {
    if (tb.find_way(l) < 0) {
      Log::get().error("hot line %010llx is not resident after its fill", static_cast<unsigned long long>(line_addr(tb, l)));
      return;
    }
  }
  clear_error_log(tb);
  set_scrub(tb, true, kInterval);
  for (int i = 0; i < kFlips; i++) {
    auto [slice, set] = slice_set(tb, targets[i]);
    int bit = static_cast<int>(tb.rng.below(kTagWordBits));
    tb.tag_flip(slice, set, ways[i], bit);
    if (tb.tag_row(slice, set)[ways[i]] != (snapshot[i] ^ (1ULL << bit))) {
      Log::get().error("backdoor flip of tag bit %d did not reach the RAM", bit);
      return;
    }
  }

  // SATURATING HITS
  const uint64_t kBound = static_cast<uint64_t>(tb.build.sets_per_slice) * (kInterval + 64) * 3 / 2;
  uint64_t mem_reads = 0;
  for (auto& m : tb.mem) mem_reads += m->reads;
  std::array<uint64_t, kNumPorts> beats_before{};
  for (int p = 0; p < kNumPorts; p++) beats_before[p] = tb.client[p]->r_beats;
  std::vector<uint64_t> restored_at(kFlips, 0);
  std::vector<std::pair<uint64_t, uint32_t>> arrivals;
  uint32_t logged = 0;
  uint64_t starved = 0;
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.cycle - start < kBound) {
    for (int p = 0; p < kNumPorts; p++) {
      while (tb.client[p]->pending() < static_cast<size_t>(kDepth)) {
        uint64_t line = hot[tb.rng.below(hot.size())];
        tb.client[p]->push(tb.traffic.full_line(false, line, static_cast<int>(tb.rng.below(4)) * 8 + p));
      }
    }
    tb.step();
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() == 0) starved++;
    }
    uint64_t now = tb.cycle - start;
    if (now % 16 == 0) {
      for (int i = 0; i < kFlips; i++) {
        if (restored_at[i] != 0) continue;
        auto [slice, set] = slice_set(tb, targets[i]);
        if (tb.tag_row(slice, set)[ways[i]] == snapshot[i]) restored_at[i] = now;
      }
    }
    // the register read takes a few cycles in which the queues only drain
    if (now % 512 == 0) {
      uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
      if (count != logged) {
        arrivals.push_back({tb.cycle - start, count});
        logged = count;
      }
    }
  }
  if (tb.stop) return;
  uint64_t cycles = tb.cycle - start;
  uint64_t mem_after = 0;
  for (auto& m : tb.mem) mem_after += m->reads;
  uint64_t beats = 0;
  for (int p = 0; p < kNumPorts; p++) beats += tb.client[p]->r_beats - beats_before[p];
  std::printf("scrub_under_load: %llu cycles of hits (bound %llu), %.2f read beats per cycle on 8 ports, %llu port-cycles "
              "without a queued request, %llu memory reads\n",
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(kBound),
              static_cast<double>(beats) / static_cast<double>(cycles), static_cast<unsigned long long>(starved),
              static_cast<unsigned long long>(mem_after - mem_reads));
  if (mem_after != mem_reads) Log::get().error("%llu memory reads during the all-hit traffic", static_cast<unsigned long long>(mem_after - mem_reads));

  // every entry restored within the bound
  int missing = 0;
  for (int i = 0; i < kFlips; i++) {
    auto [slice, set] = slice_set(tb, targets[i]);
    if (restored_at[i] == 0 && tb.tag_row(slice, set)[ways[i]] == snapshot[i]) restored_at[i] = cycles;
    if (restored_at[i] == 0) {
      missing++;
      Log::get().error("tag entry slice %d set %llu way %d still differs from its snapshot %llu cycles after the flip "
                       "(word %012llx, expected %012llx)",
                       slice, static_cast<unsigned long long>(set), ways[i], static_cast<unsigned long long>(cycles),
                       static_cast<unsigned long long>(tb.tag_row(slice, set)[ways[i]]),
                       static_cast<unsigned long long>(snapshot[i]));
    } else {
      std::printf("scrub_under_load: slice %d set %3llu way %2d restored by cycle %llu\n", slice,
                  static_cast<unsigned long long>(set), ways[i], static_cast<unsigned long long>(restored_at[i]));
    }
  }
  for (const auto& a : arrivals) {
    std::printf("scrub_under_load: ErrTagCorr reads %u at cycle %llu\n", a.second, static_cast<unsigned long long>(a.first));
  }
  uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  std::printf("scrub_under_load: %u scrub corrections logged for %d flips, %d entries not restored within %llu cycles\n",
              count, kFlips, kFlips - missing == kFlips ? 0 : missing, static_cast<unsigned long long>(kBound));
  if (count != static_cast<uint32_t>(kFlips)) Log::get().error("ErrTagCorr count %u after %d flips and the scrub bound", count, kFlips);
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != (1U << IA_LLC_ERR_TAG_CORR)) Log::get().error("ERR_STATUS %08x after correctable tag errors", status);
  set_scrub(tb, false, 1024);
  tb.drain(20000);
  for (int i = 0; i < kFlips; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, targets[i], 3));
  tb.drain(20000);
}

// Patrol scrub of one slice that all eight ports keep busy with hits.
struct SaturatedRound {
  int slice;
  int control_slice;
  uint32_t interval;
};

struct FlipTarget {
  uint64_t line;
  int slice;
  uint64_t set;
  int way;
  uint64_t word;
  uint64_t seen;         // last word read while it differed
  uint64_t restored_at;  // cycles after the CTRL write, 0 while the entry differs
};

bool scrub_saturated_round(Tb& tb, int round, const SaturatedRound& cfg) {
  const int kHotSetStep = 4;
  const int kHotPerSet = 2;
  const int kFlips = 16;
  const int kControlFlips = 4;
  const size_t kDepth = 48;
  const uint64_t kRamp = 256;
  const uint64_t kPoll = 8;
  const double kMinWaiting = 0.95;
  const uint64_t tag_base = 0x500 + static_cast<uint64_t>(round) * 0x400;
  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t bound = sets * (cfg.interval + 64);

  set_scrub(tb, false, 1024);

  // hot lines in sets 1, 5, 9 and so on, flipped entries in sets 3, 7, 11 and so on
  std::vector<uint64_t> hot;
  for (uint64_t set = 1; set < sets; set += kHotSetStep) {
    auto l = set_lines(tb, cfg.slice, set, kHotPerSet, tag_base + set);
    hot.insert(hot.end(), l.begin(), l.end());
  }
  std::vector<FlipTarget> targets;
  for (int i = 0; i < kFlips + kControlFlips; i++) {
    bool control = i >= kFlips;
    int slice = control ? cfg.control_slice : cfg.slice;
    int groups = control ? kControlFlips : kFlips;
    int group = control ? i - kFlips : i;
    uint64_t span = sets / static_cast<uint64_t>(groups);
    uint64_t set = static_cast<uint64_t>(group) * span + 3 + kHotSetStep * tb.rng.below(span / kHotSetStep);
    FlipTarget t{};
    t.line = set_lines(tb, slice, set, 1, tag_base + 0x300 + static_cast<uint64_t>(i))[0];
    t.slice = slice;
    t.set = set;
    targets.push_back(t);
  }

  // FILL
  for (size_t i = 0; i < hot.size(); i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(i % 3 == 0, hot[i], static_cast<int>(i % 4)));
  }
  for (size_t i = 0; i < targets.size(); i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(i % 2 == 0, targets[i].line, 1));
  }
  tb.drain(50000);
  // a hit sets the re-reference value to 0, so a corrected entry equals its snapshot
  for (size_t i = 0; i < targets.size(); i++) {
    tb.client[(i + 3) % kNumPorts]->push(tb.traffic.full_line(false, targets[i].line, 2));
  }
  tb.drain(20000);
  tb.steps(400);
  if (tb.stop) return false;
  for (auto& t : targets) {
    t.way = tb.find_way(t.line, &t.word);
    if (t.way < 0) {
      Log::get().error("line %010llx is not resident after its fill", static_cast<unsigned long long>(line_addr(tb, t.line)));
      return false;
    }
  }
  for (uint64_t l : hot) {
    if (tb.find_way(l) < 0) {
      Log::get().error("hot line %010llx is not resident after its fill", static_cast<unsigned long long>(line_addr(tb, l)));
      return false;
    }
  }
  clear_error_log(tb);
  tb.steps(20);
  if (tb.stop || !tb.idle()) return false;

  // SATURATING LOAD
  // Every port is given far more reads than the slice can take, and the client's own limit is lifted, so
  // its read queue never runs dry and ARVALID stays high. The harness cannot see ARVALID or ARREADY, so
  // both are rebuilt afterwards from the cycles reads were pushed and the latency of every first beat.
  std::array<int, kNumPorts> max_reads{};
  std::array<uint64_t, kNumPorts> pushed{}, issued{};
  std::array<std::vector<uint64_t>, kNumPorts> issue_cycles, handshakes;
  std::array<size_t, kNumPorts> latency_seen{};
  for (int p = 0; p < kNumPorts; p++) {
    max_reads[p] = tb.client[p]->max_reads;
    tb.client[p]->max_reads = 1 << 20;
    tb.client[p]->p_a_valid = 1.0;
    tb.client[p]->p_r_ready = 1.0;
    latency_seen[p] = tb.client[p]->read_latency.size();
  }
  uint64_t mem_reads = 0;
  for (auto& m : tb.mem) mem_reads += m->reads;

  auto refill = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      while (tb.client[p]->pending() < kDepth) {
        uint64_t line = hot[tb.rng.below(hot.size())];
        tb.client[p]->push(tb.traffic.full_line(false, line, static_cast<int>(tb.rng.below(4)) * 8 + p));
        pushed[p]++;
      }
    }
  };
  // the next drive moves one read per port from its queue to the AR channel; its first beat gives the AR cycle
  auto advance = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (pushed[p] > issued[p]) {
        issued[p]++;
        issue_cycles[p].push_back(tb.cycle + 1);
      }
    }
    tb.step();
    for (int p = 0; p < kNumPorts; p++) {
      const auto& latency = tb.client[p]->read_latency;
      for (; latency_seen[p] < latency.size(); latency_seen[p]++) {
        handshakes[p].push_back(tb.cycle - 1 - latency[latency_seen[p]]);
      }
    }
  };

  for (uint64_t i = 0; i < kRamp && !tb.stop; i++) {
    refill();
    advance();
  }
  for (auto& t : targets) {
    int bit = static_cast<int>(tb.rng.below(kTagWordBits));
    tb.tag_flip(t.slice, t.set, t.way, bit);
    if (tb.tag_row(t.slice, t.set)[t.way] != (t.word ^ (1ULL << bit))) {
      Log::get().error("backdoor flip of tag bit %d did not reach the RAM", bit);
      return false;
    }
  }

  // ENABLE AND WAIT FOR THE BOUND
  // The bound is counted from the clock edge that completes the CTRL write, so CTRL holds the enable from
  // the first counted cycle. The write's setup and access cycles before that edge are not counted.
  uint64_t write_start = tb.cycle;
  size_t handle = tb.apb_driver.push(true, IA_LLC_CTRL_OFFSET, (cfg.interval << IA_LLC_CTRL_SCRUB_INTERVAL_SHIFT) | 1U);
  for (;;) {
    refill();
    advance();
    const ApbDriver::Op* op = tb.apb_driver.result(handle);
    if (tb.stop) return false;
    if (op && op->done) {
      if (op->slverr) Log::get().error("APB write of CTRL answered PSLVERR");
      break;
    }
    if (tb.cycle - write_start > 64) {
      Log::get().error("APB write of CTRL did not complete in 64 cycles");
      return false;
    }
  }
  const uint64_t enabled = tb.cycle;
  const uint64_t deadline = enabled + bound;
  uint64_t beats_at_enable = 0;
  for (auto& c : tb.client) beats_at_enable += c->r_beats;

  auto poll_entries = [&]() {
    for (auto& t : targets) {
      if (t.restored_at != 0) continue;
      t.seen = tb.tag_row(t.slice, t.set)[t.way];
      if (t.seen == t.word) t.restored_at = tb.cycle - enabled;
    }
  };
  // ERR_COUNT is read back to back. A read pushed at or before the deadline still counts, which adds the two
  // cycles of its own transfer to the bound.
  size_t count_handle = 0;
  bool count_pending = false;
  uint32_t count_in_bound = 0;
  uint64_t count_complete_at = 0;
  auto poll_count = [&](bool may_push) {
    if (count_pending) {
      const ApbDriver::Op* op = tb.apb_driver.result(count_handle);
      if (op && op->done) {
        count_pending = false;
        if (op->slverr) Log::get().error("APB read of ERR_COUNT answered PSLVERR");
        count_in_bound = op->rdata & IA_LLC_ERR_COUNT_MASK;
        if (count_complete_at == 0 && count_in_bound >= static_cast<uint32_t>(targets.size())) {
          count_complete_at = tb.cycle - enabled;
        }
      }
    }
    if (!count_pending && may_push && tb.apb_driver.idle()) {
      count_handle = tb.apb_driver.push(false, static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_TAG_CORR)));
      count_pending = true;
    }
  };

  while (!tb.stop && tb.cycle < deadline) {
    poll_count(true);
    refill();
    advance();
    if ((tb.cycle - enabled) % kPoll == 0 || tb.cycle == deadline) poll_entries();
  }
  if (tb.stop) return false;
  uint64_t beats_at_deadline = 0;
  for (auto& c : tb.client) beats_at_deadline += c->r_beats;
  poll_entries();
  poll_count(false);
  while (!tb.stop && count_pending) {
    advance();
    poll_count(false);
  }

  // DRAIN
  uint64_t drain_start = tb.cycle;
  while (!tb.stop && !tb.idle()) {
    advance();
    if (tb.cycle - drain_start > 20000) {
      Log::get().error("scrub_saturated: reads still outstanding 20000 cycles after the load stopped");
      tb.stop = true;
    }
  }
  for (int p = 0; p < kNumPorts; p++) tb.client[p]->max_reads = max_reads[p];
  if (tb.stop) return false;
  uint64_t mem_after = 0;
  for (auto& m : tb.mem) mem_after += m->reads;

  // REBUILT AR CHANNEL
  // ARVALID is high in cycle c when more reads were moved to the channel by the drive of c than were
  // accepted before c. Every AR handshake must fall in such a cycle, which checks the rebuild itself.
  uint64_t window = deadline - enabled;
  std::vector<uint8_t> valid_ports(window, 0), accepted(window, 0);
  for (int p = 0; p < kNumPorts; p++) {
    auto& hs = handshakes[p];
    std::sort(hs.begin(), hs.end());
    if (hs.size() != issued[p]) {
      Log::get().error("scrub_saturated: port %d issued %llu reads and %llu first beats came back", p,
                       static_cast<unsigned long long>(issued[p]), static_cast<unsigned long long>(hs.size()));
    }
    size_t issue_index = 0;
    for (size_t k = 0; k < hs.size(); k++) {
      if (k > 0 && hs[k] == hs[k - 1]) {
        Log::get().error("scrub_saturated: port %d rebuilt two AR handshakes in cycle %llu", p,
                         static_cast<unsigned long long>(hs[k]));
        break;
      }
      while (issue_index < issue_cycles[p].size() && issue_cycles[p][issue_index] <= hs[k]) issue_index++;
      if (issue_index <= k) {
        Log::get().error("scrub_saturated: port %d AR handshake %zu in cycle %llu with no read on the channel", p, k,
                         static_cast<unsigned long long>(hs[k]));
        break;
      }
    }
    size_t issued_by = 0, accepted_before = 0;
    for (uint64_t c = enabled; c < deadline; c++) {
      while (issued_by < issue_cycles[p].size() && issue_cycles[p][issued_by] <= c) issued_by++;
      while (accepted_before < hs.size() && hs[accepted_before] < c) accepted_before++;
      if (issued_by > accepted_before) valid_ports[c - enabled]++;
      if (accepted_before < hs.size() && hs[accepted_before] == c) accepted[c - enabled]++;
    }
  }
  uint64_t waiting = 0, offered_none = 0, accepted_window = 0;
  for (uint64_t i = 0; i < window; i++) {
    if (valid_ports[i] > accepted[i]) waiting++;
    if (valid_ports[i] == 0) offered_none++;
    accepted_window += accepted[i];
  }
  double accept_rate = static_cast<double>(accepted_window) / static_cast<double>(window);
  double beat_rate = static_cast<double>(beats_at_deadline - beats_at_enable) / static_cast<double>(window);
  double waiting_share = static_cast<double>(waiting) / static_cast<double>(window);
  std::printf("scrub_saturated: round %d slice %d: %.3f reads accepted and %.3f read beats per cycle over %llu "
              "cycles, a read held on the AR channel in %.1f%% of cycles, none offered in %llu\n",
              round, cfg.slice, accept_rate, beat_rate, static_cast<unsigned long long>(window), 100.0 * waiting_share,
              static_cast<unsigned long long>(offered_none));
  if (waiting_share < kMinWaiting) {
    Log::get().error("scrub_saturated: invalid load, a read waited on the AR channel in only %.1f%% of cycles",
                     100.0 * waiting_share);
  }
  if (mem_after != mem_reads) {
    Log::get().error("scrub_saturated: %llu memory reads during the all-hit load",
                     static_cast<unsigned long long>(mem_after - mem_reads));
  }

  // RESULTS WITHIN THE BOUND
  int missing = 0;
  uint64_t last_loaded = 0, last_control = 0;
  for (size_t i = 0; i < targets.size(); i++) {
    const auto& t = targets[i];
    bool control = static_cast<int>(i) >= kFlips;
    if (t.restored_at == 0) {
      missing++;
      Log::get().error("scrub_saturated: slice %d set %llu way %d still differed %llu cycles after the CTRL write "
                       "(word %012llx, expected %012llx)",
                       t.slice, static_cast<unsigned long long>(t.set), t.way, static_cast<unsigned long long>(bound),
                       static_cast<unsigned long long>(t.seen), static_cast<unsigned long long>(t.word));
      continue;
    }
    std::printf("scrub_saturated: round %d %s slice %d set %3llu way %2d restored by cycle %llu\n", round,
                control ? "idle" : "loaded", t.slice, static_cast<unsigned long long>(t.set), t.way,
                static_cast<unsigned long long>(t.restored_at));
    uint64_t& last = control ? last_control : last_loaded;
    last = std::max(last, t.restored_at);
  }
  std::printf("scrub_saturated: round %d interval %u bound %llu cycles (CTRL write took %llu more): last entry "
              "restored by cycle %llu in slice %d and %llu in idle slice %d, %d not restored, ErrTagCorr %u of %zu "
              "within the bound (all counted by cycle %llu)\n",
              round, cfg.interval, static_cast<unsigned long long>(bound),
              static_cast<unsigned long long>(enabled - write_start), static_cast<unsigned long long>(last_loaded),
              cfg.slice, static_cast<unsigned long long>(last_control), cfg.control_slice, missing, count_in_bound,
              targets.size(), static_cast<unsigned long long>(count_complete_at));
  if (count_in_bound != static_cast<uint32_t>(targets.size())) {
    Log::get().error("scrub_saturated: ErrTagCorr reads %u at the bound after %zu flips", count_in_bound, targets.size());
  }

  // AFTER THE BOUND
  // the next clock stops the test on any error above, and APB accesses would then only add timeouts
  if (tb.stop || (Log::get().errors > 0 && !tb.keep_going)) return false;
  set_scrub(tb, false, 1024);
  uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != static_cast<uint32_t>(targets.size())) {
    Log::get().error("scrub_saturated: ErrTagCorr reads %u after the scrub was stopped, %zu flips", count, targets.size());
  }
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status != (1U << IA_LLC_ERR_TAG_CORR)) Log::get().error("ERR_STATUS %08x after correctable tag errors", status);
  for (size_t i = 0; i < targets.size(); i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, targets[i].line, 3));
  }
  tb.drain(20000);
  uint64_t mem_final = 0;
  for (auto& m : tb.mem) mem_final += m->reads;
  if (mem_final != mem_after) {
    Log::get().error("scrub_saturated: %llu of the corrected lines missed", static_cast<unsigned long long>(mem_final - mem_after));
  }
  return !tb.stop;
}

void test_scrub_saturated(Tb& tb) {
  if (!bring_up(tb)) return;
  int first = static_cast<int>(tb.rng.below(kNumSlices));
  int second = (first + 1 + static_cast<int>(tb.rng.below(kNumSlices - 1))) % kNumSlices;
  const SaturatedRound rounds[] = {
      {first, (first + 2) % kNumSlices, 16},
      {second, (second + 2) % kNumSlices, 4},
  };
  int round = 0;
  for (const auto& cfg : rounds) {
    if (!scrub_saturated_round(tb, round, cfg)) return;
    round++;
  }
}

const TestTable kTests = {
    {"mem_err_read", test_mem_err_read},
    {"mem_err_write", test_mem_err_write},
    {"rand_err", test_rand_err},
    {"tag_errors", test_tag_errors},
    {"data_errors", test_data_errors},
    {"dr3_partial_pair", test_dr3_partial_pair},
    {"wrap_poison", test_wrap_poison},
    {"wrap_poison_multi", test_wrap_poison_multi},
    {"scrub_under_load", test_scrub_under_load},
    {"scrub_saturated", test_scrub_saturated},
};

}  // namespace
}  // namespace ia
