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

// TESTS
void test_smoke(Tb& tb) {
  if (!bring_up(tb)) return;
  for (int p = 0; p < kNumPorts; p++) {
    uint64_t line = (0x40000 >> 6) + static_cast<uint64_t>(p) * 5;
    tb.client[p]->push(tb.traffic.full_line(true, line, p));
    tb.drain(5000);
    tb.client[p]->push(tb.traffic.full_line(false, line, p));
    tb.client[(p + 3) % kNumPorts]->push(tb.traffic.full_line(false, line, 7));
    tb.client[p]->push(tb.traffic.full_line(false, line + 1000, 3));
    tb.drain(5000);
  }
  // narrow and unaligned
  for (int p = 0; p < kNumPorts; p++) {
    AxiBurst b;
    b.write = true;
    b.id = 1;
    b.addr = 0x50003 + static_cast<uint64_t>(p) * 0x100;
    b.len = 9;
    b.size = 2;
    tb.traffic.fill_write(b, 0.0);
    tb.client[p]->push(b);
    tb.drain(5000);
    b.write = false;
    tb.client[(p + 1) % kNumPorts]->push(b);
    tb.drain(5000);
  }
}

void test_bursts(Tb& tb) {
  if (!bring_up(tb)) return;
  static const int kLens[] = {0, 1, 2, 3, 7, 15, 31, 255};
  uint64_t base = 0x200000;
  int n = 0;
  for (int type = 0; type < 3; type++) {
    for (int size = 0; size <= 5; size++) {
      for (int len : kLens) {
        if (type == kWrap && len != 1 && len != 3 && len != 7 && len != 15) continue;
        if (type == kFixed && len > 15) continue;
        int port = n % kNumPorts;
        AxiBurst b;
        b.write = true;
        b.id = n & 0xFF;
        b.burst = type;
        b.size = size;
        b.len = len;
        uint64_t nb = 1ULL << size;
        b.addr = base + static_cast<uint64_t>(n) * 0x2000 + 0x40 + static_cast<uint64_t>((n * 7) % 64);
        if (type == kWrap) b.addr &= ~(nb - 1);
        tb.traffic.fill_write(b, (n % 5 == 0) ? 1.0 : 0.0);
        tb.client[port]->push(b);
        tb.drain(20000);
        // read back with the same and with a full-width burst
        b.write = false;
        tb.client[(port + 4) % kNumPorts]->push(b);
        AxiBurst whole;
        whole.id = 3;
        whole.addr = (b.addr & ~63ULL) - 64;
        whole.size = 5;
        whole.len = 15;
        tb.client[(port + 2) % kNumPorts]->push(whole);
        tb.drain(20000);
        tb.cover.hit("bursts.type" + std::to_string(type) + ".size" + std::to_string(size));
        n++;
      }
    }
  }
}

void test_rand(Tb& tb, TrafficCfg cfg, int bursts, double client_ready, double mem_ready, int latency, int jitter) {
  if (!bring_up(tb)) return;
  set_backpressure(tb, client_ready, mem_ready);
  for (auto& m : tb.mem) {
    m->latency = latency;
    m->jitter = jitter;
  }
  run_random(tb, cfg, bursts, 300000);
}

void test_rand_rw(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 2048;
  cfg.p_alias = 0.1;
  test_rand(tb, cfg, 1500, 0.9, 0.9, 45, 0);
}

void test_rand_hot(Tb& tb) {
  TrafficCfg cfg;
  for (int i = 0; i < 8; i++) cfg.hot_lines.push_back((0x300000 >> 6) + static_cast<uint64_t>(i) * 3);
  cfg.p_hot = 0.8;
  cfg.region_lines = 64;
  cfg.max_len = 3;
  cfg.id_count = 2;
  cfg.p_write = 0.6;
  test_rand(tb, cfg, 1500, 0.8, 0.8, 45, 10);
}

void test_rand_bp(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  test_rand(tb, cfg, 600, 0.3, 0.3, 120, 80);
}

void test_set_thrash(Tb& tb) {
  if (!bring_up(tb)) return;
  TrafficCfg cfg;
  auto a = set_lines(tb, 1, 5, 40, 0x11);
  auto b = set_lines(tb, 2, 5 + 8, 24, 0x200);
  cfg.hot_lines = a;
  cfg.hot_lines.insert(cfg.hot_lines.end(), b.begin(), b.end());
  cfg.p_hot = 1.0;
  cfg.p_far = 0.0;
  // fill every line whole, then mix
  int n = 0;
  for (uint64_t line : cfg.hot_lines) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(true, line, n & 7));
    n++;
  }
  tb.drain(50000);
  for (uint64_t line : cfg.hot_lines) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(false, line, n & 7));
    n++;
  }
  tb.drain(50000);
  cfg.p_write = 0.5;
  run_random(tb, cfg, 800, 200000);
}

void test_exclusive(Tb& tb) {
  TrafficCfg cfg;
  cfg.p_exclusive = 0.6;
  cfg.region_lines = 256;
  test_rand(tb, cfg, 400, 0.9, 0.9, 45, 0);
}

void test_mem_interleave(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& m : tb.mem) {
    m->interleave = true;
    m->jitter = 30;
  }
  TrafficCfg cfg;
  cfg.region_lines = 30000;
  run_random(tb, cfg, 800, 200000);
}

void test_reset_mid(Tb& tb) {
  tb.strict_reset = true;
  if (!bring_up(tb)) return;
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  cfg.p_write = 0.6;
  for (int round = 0; round < 3 && !tb.stop; round++) {
    uint64_t run_for = 300 + tb.rng.below(1500);
    uint64_t start = tb.cycle;
    while (!tb.stop && tb.cycle - start < run_for) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < 6) tb.client[p]->push(tb.traffic.make(p, tb.rng.chance(cfg.p_write), cfg));
      }
      tb.step();
    }
    tb.assert_reset(2 + static_cast<int>(tb.rng.below(20)));
    // an access on every port from the first cycle after reset
    for (int p = 0; p < kNumPorts; p++) {
      uint64_t line = (cfg.region_base >> 6) + tb.rng.below(cfg.region_lines);
      tb.client[p]->push(tb.traffic.full_line(p & 1, line, p));
    }
    tb.wait_ready(kInitLimit);
    std::printf("reset_mid: round %d, first ready %llu cycles after reset\n", round,
                static_cast<unsigned long long>(tb.first_ready - tb.reset_release));
    tb.drain(20000);
  }
  run_random(tb, cfg, 60, 100000);
}

void test_occupancy(Tb& tb) {
  if (!bring_up(tb)) return;
  std::array<uint32_t, 32> expect{};
  check_occupancy(tb, expect);
  std::vector<uint64_t> lines;
  while (lines.size() < 120) {
    uint64_t line = (0x2000000 >> 6) + tb.rng.below(1 << 16);
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  const int kDirect = 1 << kUserDirectBit;

  // full-line writes with a direct partition allocate without a fill
  for (int i = 0; i < 40; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(true, lines[i], 1, kDirect | 3));
  tb.drain(20000);
  expect[3] = 40;
  check_occupancy(tb, expect);

  // read misses through the queue table
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(17)), 9);
  for (int i = 40; i < 70; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, lines[i], 2, 17));
  tb.drain(20000);
  expect[9] = 30;
  check_occupancy(tb, expect);

  // hits keep the partition the line was allocated to
  for (int i = 0; i < 70; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, lines[i], 3, kDirect | 5));
  tb.drain(20000);
  check_occupancy(tb, expect);

  // partial write misses fill and allocate
  for (int i = 70; i < 90; i++) {
    AxiBurst b;
    b.write = true;
    b.addr = (lines[i] << 6) + 8;
    b.size = 3;
    b.len = 1;
    b.user = kDirect | 12;
    tb.traffic.fill_write(b, 0.0);
    tb.client[i % kNumPorts]->push(b);
  }
  tb.drain(20000);
  expect[12] = 20;
  check_occupancy(tb, expect);

  // stashes on ports 0 and 1 allocate to their partition
  for (int i = 90; i < 120; i++) {
    tb.client[i & 1]->push(tb.traffic.full_line(true, lines[i], 4, kDirect | 30 | (1 << kUserStashBit)));
  }
  tb.drain(20000);
  expect[30] = 30;
  check_occupancy(tb, expect);
}

void test_apb(Tb& tb) {
  tb.strict_reset = true;
  tb.assert_reset(kResetCycles);
  // the block leaves reset at the second clock edge after the release, and the configuration port works from
  // then on, so the setup phase of this read is the first cycle out of reset
  tb.step();
  uint32_t id = tb.apb_read(IA_LLC_ID_OFFSET);
  if (id != IA_LLC_ID_VALUE) Log::get().error("ID reads %08x, expected %08x", id, IA_LLC_ID_VALUE);
  tb.apb_driver.wait_states = 0;
  uint32_t version = tb.apb_read(IA_LLC_VERSION_OFFSET);
  if (version != IA_LLC_VERSION_VALUE) Log::get().error("VERSION reads %08x, expected %08x", version, IA_LLC_VERSION_VALUE);
  uint32_t ctrl = tb.apb_read(IA_LLC_CTRL_OFFSET);
  if (ctrl != IA_LLC_CTRL_RESET) Log::get().error("CTRL reads %08x after reset, expected %08x", ctrl, IA_LLC_CTRL_RESET);
  uint32_t irq_en = tb.apb_read(IA_LLC_ERR_IRQ_EN_OFFSET);
  if (irq_en != IA_LLC_ERR_IRQ_EN_RESET) {
    Log::get().error("ERR_IRQ_EN reads %08x after reset, expected %08x", irq_en, IA_LLC_ERR_IRQ_EN_RESET);
  }
  if (!tb.wait_ready(kInitLimit)) return;
  uint32_t status = tb.apb_read(IA_LLC_STATUS_OFFSET);
  if ((status & IA_LLC_STATUS_INIT_DONE_MASK) != IA_LLC_STATUS_INIT_DONE_MASK) {
    Log::get().error("STATUS reads %08x after initialization, expected every slice done", status);
  }
  uint32_t status_err = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (status_err != 0) Log::get().error("ERR_STATUS reads %08x after reset", status_err);

  // read-write registers
  tb.apb_write(IA_LLC_CTRL_OFFSET, 0x12340000u);
  ctrl = tb.apb_read(IA_LLC_CTRL_OFFSET);
  if (ctrl != 0x12340000u) Log::get().error("CTRL reads %08x, wrote 12340000", ctrl);
  bool slverr = false;
  tb.apb(true, IA_LLC_CTRL_OFFSET, 0xFFFFFFFFu, nullptr, &slverr, 0x4);
  ctrl = tb.apb_read(IA_LLC_CTRL_OFFSET);
  if (ctrl != 0x12FF0000u) Log::get().error("CTRL reads %08x after a write with PSTRB 0100, expected 12ff0000", ctrl);
  tb.apb_write(IA_LLC_CTRL_OFFSET, IA_LLC_CTRL_RESET);

  std::array<uint32_t, IA_LLC_QUEUES> table{};
  for (uint32_t q = 0; q < IA_LLC_QUEUES; q += 7) {
    table[q] = static_cast<uint32_t>(tb.rng.next());
    tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(q)), table[q]);
  }
  for (uint32_t q = 0; q < IA_LLC_QUEUES; q += 7) {
    uint32_t value = tb.apb_read(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(q)));
    if (value != (table[q] & IA_LLC_QUEUE_PART_MASK)) {
      Log::get().error("queue %u partition reads %08x, wrote %08x", q, value, table[q]);
    }
  }
  for (uint32_t a = 0; a < IA_LLC_AGENTS; a++) {
    tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), a * 3 + 1);
  }
  for (uint32_t a = 0; a < IA_LLC_AGENTS; a++) {
    uint32_t value = tb.apb_read(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)));
    if (value != ((a * 3 + 1) & IA_LLC_AGENT_PART_MASK)) Log::get().error("agent %u partition reads %08x", a, value);
  }

  // unmapped addresses and read-only registers
  uint32_t rdata = 0xDEADBEEF;
  tb.apb(false, 0x0FFC, 0, &rdata, &slverr);
  if (!slverr || rdata != 0) Log::get().error("read of unmapped 0ffc: PSLVERR %d data %08x, expected 1 and 0", slverr, rdata);
  tb.apb(true, IA_LLC_ID_OFFSET, 0x1234, nullptr, &slverr);
  if (!slverr) Log::get().error("write to read-only ID completed without PSLVERR");
  id = tb.apb_read(IA_LLC_ID_OFFSET);
  if (id != IA_LLC_ID_VALUE) Log::get().error("ID reads %08x after a refused write", id);
  if (tb.apb_driver.wait_states != 0) {
    Log::get().error("%llu APB wait states after reset, expected none",
                     static_cast<unsigned long long>(tb.apb_driver.wait_states));
  }

  // a second reset is checked from the moment rst_ni falls, apb_pready_o included
  tb.apb_write(IA_LLC_CTRL_OFFSET, 0x12340000u);
  tb.assert_reset(kResetCycles);
  tb.step();
  id = tb.apb_read(IA_LLC_ID_OFFSET);
  if (id != IA_LLC_ID_VALUE) Log::get().error("ID reads %08x after the second reset", id);
  ctrl = tb.apb_read(IA_LLC_CTRL_OFFSET);
  if (ctrl != IA_LLC_CTRL_RESET) Log::get().error("CTRL reads %08x after the second reset", ctrl);
}

void test_full_smoke(Tb& tb) {
  test_smoke(tb);
  if (tb.stop) return;
  TrafficCfg cfg;
  cfg.region_lines = 512;
  run_random(tb, cfg, 40, 50000);
}

// TESTS WITH THE RAM BACKDOOR
void test_occupancy_backdoor(Tb& tb) {
  if (!bring_up(tb)) return;
  compare_recount(tb, "after reset");
  TrafficCfg cfg;
  cfg.p_stash = 0.3;
  cfg.p_alias = 0.05;
  static const uint64_t kRegions[] = {3000, 9000, 30000, 30000, 6000, 40000};
  int round = 0;
  for (uint64_t region : kRegions) {
    if (tb.stop) break;
    // queue-mapped partitions change between rounds, direct ones come from AxUSER bit 8
    for (uint32_t q = 0; q < IA_LLC_QUEUES; q += 1 + static_cast<uint32_t>(tb.rng.below(5))) {
      tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(q)), static_cast<uint32_t>(tb.rng.below(32)));
    }
    cfg.region_lines = region;
    cfg.region_base = 0x0100000 + static_cast<uint64_t>(round) * 0x40000;
    run_random(tb, cfg, 300, 300000);
    std::string when = "round " + std::to_string(round) + " over " + std::to_string(region) + " lines";
    compare_recount(tb, when.c_str());
    uint32_t status = tb.apb_read(IA_LLC_STATUS_OFFSET);
    if (status & IA_LLC_STATUS_OCC_APPROX_MASK) Log::get().error("STATUS %08x marks the counters approximate", status);
    round++;
  }
}

// TESTS OF MIXED TRAFFIC, EVICTION ORDER AND STASH RATE
// Hits on a resident region and misses on lines crowding a few sets, with slow, reordering memory.
void test_rand_mix(Tb& tb) {
  if (!bring_up(tb)) return;
  set_backpressure(tb, 0.85, 0.75);
  for (auto& m : tb.mem) {
    m->latency = 45;
    m->jitter = 60;
  }
  TrafficCfg cfg;
  cfg.region_base = 0x4000000;
  cfg.region_lines = 1536;
  cfg.id_count = 6;
  cfg.p_alias = 0.1;
  cfg.p_far = 0.05;
  cfg.p_hot = 0.45;
  cfg.p_write = 0.5;
  // 40 lines on each of three sets per slice, with tags up to the top of the build's address range
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (int k = 0; k < 3; k++) {
      uint64_t set = tb.rng.below(static_cast<uint64_t>(tb.build.sets_per_slice));
      uint64_t first = tb.rng.below((1ULL << 21) - 64);
      auto lines = set_lines(tb, slice, set, 40, first);
      cfg.hot_lines.insert(cfg.hot_lines.end(), lines.begin(), lines.end());
    }
  }
  const int kBursts = 900;
  uint64_t start = tb.cycle;
  run_random(tb, cfg, kBursts, 300000);
  if (tb.stop) return;
  uint64_t random_cycles = tb.cycle - start;

  // An older write waits for the fill of its line while a younger write of another ID on the same port hits
  // elsewhere. The younger B may come first, and the golden memory scores both.
  set_backpressure(tb, 1.0, 1.0);
  for (auto& m : tb.mem) {
    m->latency = 300;
    m->jitter = 0;
  }
  const uint64_t pair_base = 0x7000000 >> 6;
  for (int i = 0; i < kNumPorts; i++) write_line(tb, i, pair_base + 64 + static_cast<uint64_t>(i));
  uint64_t reordered_before = tb.cover.count("client.write_reordered_across_ids");
  const int kPairs = 8;
  for (int k = 0; k < kPairs && !tb.stop; k++) {
    int port = k % kNumPorts;
    uint64_t held = pair_base + static_cast<uint64_t>(k);
    tb.client[(port + 4) % kNumPorts]->push(tb.traffic.full_line(false, held, 3));
    tb.steps(20);
    AxiBurst older;
    older.write = true;
    older.id = 1;
    older.size = 2;
    older.addr = (held << 6) + 8;
    tb.traffic.fill_write(older, 0.0);
    tb.client[port]->push(older);
    tb.client[port]->push(tb.traffic.full_line(true, pair_base + 64 + static_cast<uint64_t>(k), 2));
    tb.drain(20000);
  }
  if (tb.stop) return;
  uint64_t reads = 0, writes = 0;
  for (auto& m : tb.mem) {
    reads += m->reads;
    writes += m->writes;
  }
  std::printf("rand_mix: %d bursts on 8 ports in %llu cycles, %llu memory reads, %llu memory writes, %llu reads and "
              "%llu writes completed out of order across IDs\n",
              kBursts * kNumPorts, static_cast<unsigned long long>(random_cycles),
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes),
              static_cast<unsigned long long>(tb.cover.count("client.read_reordered_across_ids")),
              static_cast<unsigned long long>(reordered_before));
  std::printf("rand_mix: %llu of %d younger writes answered before an older write of another ID held behind a fill\n",
              static_cast<unsigned long long>(tb.cover.count("client.write_reordered_across_ids") - reordered_before),
              kPairs);
  if (reads == 0 || writes == 0) Log::get().error("rand_mix: no miss or no write-back reached memory");
}

// A dirty line is evicted by a miss and read at once from another port, with memory writes slower than reads.
void test_wb_then_read(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& m : tb.mem) {
    m->latency = 20;
    m->write_latency = 160;
    m->jitter = 8;
    m->commit_at_b = true;
    m->p_aw_ready = 0.5;
  }
  const int kCases = 48;
  int written_back = 0, behind = 0;
  for (int k = 0; k < kCases && !tb.stop; k++) {
    int slice = k % kNumSlices;
    uint64_t set = static_cast<uint64_t>(3 + 7 * k) % static_cast<uint64_t>(tb.build.sets_per_slice);
    auto lines = set_lines(tb, slice, set, kNumWays + 1, static_cast<uint64_t>(0x100 + 32 * k));
    uint64_t dirty = lines[0];
    uint64_t trigger = lines[kNumWays];
    int gap = k % 2;
    bool write_trigger = (k / 2) % 2 == 1;
    int miss_port = k % kNumPorts;
    int read_port = (k + 3) % kNumPorts;
    int late_port = (k + 5) % kNumPorts;

    // the dirty line goes in first and the other fifteen are hit again, so it holds the only way not at 0
    if ((k / 4) % 2 == 0) {
      write_line(tb, miss_port, dirty);
    } else {
      AxiBurst part;
      part.write = true;
      part.id = 1;
      part.size = 2;
      part.len = 5;
      part.addr = (dirty << 6) + 4 * tb.rng.below(10);
      tb.traffic.fill_write(part, 0.0);
      tb.client[miss_port]->push(part);
      tb.drain(20000);
    }
    for (int i = 1; i < kNumWays; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, lines[i], i & 3));
    tb.drain(20000);
    for (int i = 1; i < kNumWays; i++) tb.client[(i + 1) % kNumPorts]->push(tb.traffic.full_line(false, lines[i], i & 3));
    tb.drain(20000);
    tb.steps(300);
    if (tb.stop) break;

    const Golden::BaseLine& stored = tb.store.line(line_addr(tb, dirty));
    uint32_t writes_before = stored.writes;
    uint32_t reads_before = stored.reads;
    tb.client[miss_port]->push(tb.traffic.full_line(write_trigger, trigger, 2));
    if (gap) tb.step();
    tb.client[read_port]->push(tb.traffic.full_line(false, dirty, 3));
    tb.steps(12);
    tb.client[late_port]->push(tb.traffic.full_line(false, dirty, 4));
    tb.drain(20000);
    tb.steps(400);
    const Golden::BaseLine& after = tb.store.line(line_addr(tb, dirty));
    bool evicted = after.writes > writes_before;
    bool refetched = after.reads > reads_before;
    written_back += evicted ? 1 : 0;
    behind += (evicted && refetched) ? 1 : 0;
  }
  if (tb.stop) return;
  std::printf("wb_then_read: %d cases over 4 slices, %d dirty lines written back, %d read again from memory behind "
              "their write-back (read latency 20, write latency 160)\n",
              kCases, written_back, behind);
  if (written_back == 0) Log::get().error("wb_then_read: no dirty line was evicted by the miss");
  if (behind == 0) Log::get().error("wb_then_read: no read of an evicted line reached memory behind its write-back");
}

const TestTable kTests = {
    {"smoke", test_smoke},
    {"bursts", test_bursts},
    {"rand_rw", test_rand_rw},
    {"rand_hot", test_rand_hot},
    {"rand_bp", test_rand_bp},
    {"set_thrash", test_set_thrash},
    {"exclusive", test_exclusive},
    {"mem_interleave", test_mem_interleave},
    {"reset_mid", test_reset_mid},
    {"occupancy", test_occupancy},
    {"occupancy_backdoor", test_occupancy_backdoor},
    {"apb", test_apb},
    {"full_smoke", test_full_smoke},
    {"rand_mix", test_rand_mix},
    {"wb_then_read", test_wb_then_read},
};

}  // namespace
}  // namespace ia
