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
#include "ia_tb.h"

#ifndef IA_SETS_PER_SLICE
#define IA_SETS_PER_SLICE 256
#endif
#ifndef IA_PA_WIDTH
#define IA_PA_WIDTH 37
#endif

namespace ia {
namespace {

constexpr int kResetCycles = 10;
constexpr uint64_t kInitLimit = 5000;

// HELPERS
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

// Keeps every port busy with random bursts until each has issued its share.
void run_random(Tb& tb, const TrafficCfg& cfg, int bursts_per_port, uint64_t limit, int ports_mask = 0xFF) {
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

// Lines of one set of one slice, to force evictions.
std::vector<uint64_t> set_lines(const Tb& tb, int slice, uint64_t set, int count, uint64_t first_tag) {
  std::vector<uint64_t> lines;
  int bits = tb.build.set_bits();
  for (int t = 0; t < count; t++) lines.push_back(la_of(first_tag + static_cast<uint64_t>(t), set, slice, bits));
  return lines;
}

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

void test_stash(Tb& tb) {
  if (!bring_up(tb)) return;
  TrafficCfg cfg;
  cfg.p_stash = 0.9;
  cfg.region_base = 0x800000;
  cfg.region_lines = 2048;
  // receive engines stash, cores read
  std::array<int, kNumPorts> issued{};
  uint64_t start = tb.cycle;
  while (!tb.stop && (issued[0] < 1500 || issued[4] < 1500)) {
    for (int p = 0; p < kNumPorts; p++) {
      if (issued[p] >= 1500 || tb.client[p]->pending() >= 6) continue;
      bool write = (p < 4);
      tb.client[p]->push(tb.traffic.make(p, write, cfg));
      issued[p]++;
    }
    tb.step();
    if (tb.cycle - start > 200000) {
      Log::get().error("stash traffic did not finish");
      tb.stop = true;
    }
  }
  tb.drain(50000);
}

uint32_t reg_field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

void poison_line(Tb& tb, uint64_t line, bool read_error, int ruser_half) {
  Golden::BaseLine& stored = tb.store.line(line << 6);
  if (read_error) stored.read_error = true;
  if (ruser_half >= 0) stored.poison[ruser_half] = true;
  // either kind poisons both halves
  tb.golden.poison_half(line << 6, 0, true, tb.cycle);
  tb.golden.poison_half(line << 6, 1, true, tb.cycle);
}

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

void test_hit_latency(Tb& tb) {
  if (!bring_up(tb)) return;
  uint64_t worst = 0, best = ~0ULL, samples = 0;
  for (int p = 0; p < kNumPorts; p++) {
    for (int slice = 0; slice < kNumSlices; slice++) {
      uint64_t line = set_lines(tb, slice, static_cast<uint64_t>(p * 4 + 1), 1, 0x77)[0];
      tb.client[p]->push(tb.traffic.full_line(false, line, 2));
      tb.drain(5000);
      tb.steps(40);
      size_t before = tb.client[p]->read_latency.size();
      tb.client[p]->push(tb.traffic.full_line(false, line, 2));
      tb.drain(5000);
      tb.steps(40);
      if (tb.client[p]->read_latency.size() != before + 1) continue;
      uint64_t lat = tb.client[p]->read_latency.back();
      worst = std::max(worst, lat);
      best = std::min(best, lat);
      samples++;
    }
  }
  std::printf("hit_latency: first beat %llu..%llu cycles after AR over %llu hits (target %d)\n",
              static_cast<unsigned long long>(best), static_cast<unsigned long long>(worst),
              static_cast<unsigned long long>(samples), kHitLatencyTarget);
  if (samples != kNumPorts * kNumSlices) Log::get().error("hit_latency: only %llu samples", static_cast<unsigned long long>(samples));
  if (worst > static_cast<uint64_t>(kHitLatencyTarget)) {
    Log::get().error("hit latency %llu cycles exceeds the target of %d", static_cast<unsigned long long>(worst),
                     kHitLatencyTarget);
  }
}

void test_throughput(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint64_t kLines = 2048;
  const uint64_t base = 0x1000000 >> 6;
  for (auto& c : tb.client) c->max_reads = 32;
  // warm the working set
  for (uint64_t i = 0; i < kLines; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, base + i, 1));
  tb.drain(100000);
  tb.steps(100);
  uint64_t mem_reads = 0;
  for (auto& m : tb.mem) mem_reads += m->reads;

  const int kPerPort = 800;
  uint64_t beats_before = 0;
  for (auto& c : tb.client) beats_before += c->r_beats;
  for (int p = 0; p < kNumPorts; p++) {
    for (int i = 0; i < kPerPort; i++) {
      tb.client[p]->push(tb.traffic.full_line(false, base + tb.rng.below(kLines), static_cast<int>(tb.rng.below(16))));
    }
  }
  uint64_t start = tb.cycle;
  // sustained rate: from 64 cycles after the first beat until the first port runs out of reads
  const uint64_t kRamp = 64;
  uint64_t first_beat = 0, window_start = 0, window_end = 0, beats_at_start = 0, beats_at_end = 0;
  uint64_t last_beat = 0, beats = 0;
  while (!tb.stop && !tb.idle()) {
    tb.step();
    uint64_t now_beats = 0;
    bool port_done = false;
    for (auto& c : tb.client) {
      now_beats += c->r_beats;
      if (c->pending() == 0) port_done = true;
    }
    now_beats -= beats_before;
    if (now_beats > beats) {
      if (first_beat == 0) first_beat = tb.cycle;
      last_beat = tb.cycle;
    }
    beats = now_beats;
    if (first_beat != 0 && window_start == 0 && tb.cycle >= first_beat + kRamp) {
      window_start = tb.cycle;
      beats_at_start = beats;
    }
    if (window_start != 0 && window_end == 0 && port_done) {
      window_end = tb.cycle;
      beats_at_end = beats;
    }
    if (tb.cycle - start > 200000) {
      Log::get().error("throughput: reads did not finish");
      tb.stop = true;
    }
  }
  if (tb.stop) return;
  uint64_t mem_after = 0;
  for (auto& m : tb.mem) mem_after += m->reads;
  double overall = (static_cast<double>(beats) / 2.0) / static_cast<double>(last_beat - first_beat + 1);
  double window = static_cast<double>(window_end - window_start);
  double rate = window > 0 ? (static_cast<double>(beats_at_end - beats_at_start) / 2.0) / window : 0.0;
  std::printf("throughput: %.2f lines per cycle sustained over %.0f cycles on 8 ports (target %.1f), %.2f over the "
              "whole run of %.0f lines, %llu misses\n",
              rate, window, kThroughputTarget, overall, static_cast<double>(beats) / 2.0,
              static_cast<unsigned long long>(mem_after - mem_reads));
  if (mem_after != mem_reads) {
    Log::get().error("throughput: %llu reads missed, the run is not all-hit",
                     static_cast<unsigned long long>(mem_after - mem_reads));
  }
  if (rate < kThroughputTarget) Log::get().error("throughput %.2f lines per cycle is below the target", rate);
}

// Occupancy registers against the lines the test allocated; the cache starts empty and no set overflows.
void check_occupancy(Tb& tb, const std::array<uint32_t, 32>& expect) {
  tb.steps(50);
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    uint32_t value = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
    if (value != expect[part]) {
      Log::get().error("occupancy of partition %u reads %u, expected %u", part, value, expect[part]);
    }
  }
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

// BACKDOOR HELPERS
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

struct Capture {
  bool valid;
  uint32_t kind, slice, source, set, way;
  uint64_t addr;
};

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

// The address is the request line where the source knows one and zero otherwise, so zero is also accepted.
// addr ~0 accepts any address.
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

std::array<uint32_t, 32> read_occupancy(Tb& tb) {
  std::array<uint32_t, 32> value{};
  for (uint32_t part = 0; part < IA_LLC_PARTS; part++) {
    value[part] = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
  }
  return value;
}

// Tag writes wait in a write buffer for a few cycles, so the tags are read only on an idle block.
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

std::pair<int, uint64_t> slice_set(const Tb& tb, uint64_t line) {
  uint64_t la = (tb.golden.mask(line << 6) >> 6) & la_mask();
  return {slice_of(la), set_of(la, tb.build.set_bits())};
}

uint64_t line_addr(const Tb& tb, uint64_t line) { return tb.golden.mask(line << 6); }

void read_line(Tb& tb, int port, uint64_t line) {
  tb.client[port]->push(tb.traffic.full_line(false, line, port));
  tb.drain(20000);
}

uint64_t write_line(Tb& tb, int port, uint64_t line, int user = 0) {
  tb.client[port]->push(tb.traffic.full_line(true, line, port, user));
  tb.drain(20000);
  return line;
}

uint64_t slverr_beats(const Tb& tb) { return tb.cover.count("client.read_slverr"); }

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

// Positions of the bits of coded word k of half h in the 578-bit line.
std::vector<int> data_word_bits(int half, int k) {
  std::vector<int> bits;
  int base = half * kBeatCodeBits;
  for (int i = 0; i < 64; i++) bits.push_back(base + 64 * k + i);
  for (int i = 0; i < 8; i++) bits.push_back(base + 256 + 8 * k + i);
  if (k == 0) bits.push_back(base + 288);
  return bits;
}

bool line_bit(const std::vector<uint8_t>& bytes, int pos) { return (bytes[pos / 8] >> (pos % 8)) & 1; }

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

// One port streams full-line write misses into sets full of dirty lines while four ports read.
void test_dr2_write_aggressor(Tb& tb) {
  if (!bring_up(tb)) return;
  std::vector<uint64_t> sets;
  int n = 0;
  for (int slice = 0; slice < kNumSlices; slice++) {
    for (int k = 0; k < 8; k++) {
      uint64_t set = static_cast<uint64_t>(100 + 9 * k);
      for (uint64_t l : set_lines(tb, slice, set, kNumWays, 0x600)) {
        tb.client[n % kNumPorts]->push(tb.traffic.full_line(true, l, n % 4));
        n++;
      }
      sets.push_back(static_cast<uint64_t>(slice) << 16 | set);
    }
  }
  tb.drain(100000);
  const uint64_t read_base = 0x5000000 >> 6;
  for (uint64_t i = 0; i < 1024; i++) tb.client[4 + i % 4]->push(tb.traffic.full_line(false, read_base + i, 1));
  tb.drain(100000);
  tb.steps(200);
  if (tb.stop) return;

  tb.client[0]->max_writes = 32;
  const int kWrites = 3000, kReads = 1500;
  int written = 0;
  std::array<int, kNumPorts> reads{};
  uint64_t start = tb.cycle;
  uint64_t writes_before = tb.client[0]->writes_done;
  uint64_t reads_before = 0;
  for (int p = 4; p < 8; p++) reads_before += tb.client[p]->reads_done;
  uint64_t next_tag = 0x700;
  while (!tb.stop && (written < kWrites || reads[4] < kReads)) {
    if (written < kWrites && tb.client[0]->pending() < 32) {
      uint64_t key = sets[tb.rng.below(sets.size())];
      uint64_t l = set_lines(tb, static_cast<int>(key >> 16), key & 0xFFFF, 1, next_tag++)[0];
      tb.client[0]->push(tb.traffic.full_line(true, l, static_cast<int>(tb.rng.below(4))));
      written++;
    }
    for (int p = 4; p < 8; p++) {
      if (reads[p] < kReads && tb.client[p]->pending() < 8) {
        tb.client[p]->push(tb.traffic.full_line(false, read_base + tb.rng.below(1024), static_cast<int>(tb.rng.below(4))));
        reads[p]++;
      }
    }
    tb.step();
    if (tb.cycle - start > 300000) {
      Log::get().error("dr2_write_aggressor: traffic did not finish");
      tb.stop = true;
    }
  }
  tb.drain(100000);
  if (tb.stop) return;
  uint64_t cycles = tb.cycle - start;
  uint64_t reads_done = 0;
  for (int p = 4; p < 8; p++) reads_done += tb.client[p]->reads_done;
  uint64_t mem_writes = 0;
  for (auto& m : tb.mem) mem_writes += m->writes;
  std::printf("dr2_write_aggressor: %llu write misses at %.3f lines per cycle, %llu reads at %.3f lines per cycle over "
              "%llu cycles, %llu memory writes\n",
              static_cast<unsigned long long>(tb.client[0]->writes_done - writes_before),
              static_cast<double>(tb.client[0]->writes_done - writes_before) / static_cast<double>(cycles),
              static_cast<unsigned long long>(reads_done - reads_before),
              static_cast<double>(reads_done - reads_before) / static_cast<double>(cycles),
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(mem_writes));
}

// Read misses offered at two lines per cycle, about 0.5 per slice, with 45-cycle memory.
void test_pool_bandwidth(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& c : tb.client) c->max_reads = 32;
  for (auto& m : tb.mem) m->latency = 45;
  const uint64_t base = 0x6000000 >> 6;
  const int kLines = 12000;
  const uint64_t kWarm = 300;
  std::array<uint64_t, kNumSlices> offered{}, reads_at_start{}, reads_at_end{};
  uint64_t start = tb.cycle;
  uint64_t window_start = start + kWarm;
  uint64_t window_end = 0;
  int issued = 0;
  int port = 0;
  while (!tb.stop && issued < kLines) {
    if (tb.cycle == window_start) {
      for (int s = 0; s < kNumSlices; s++) reads_at_start[s] = tb.mem[s]->reads;
    }
    for (int k = 0; k < 2 && issued < kLines; k++) {
      uint64_t line = base + static_cast<uint64_t>(issued);
      tb.client[port]->push(tb.traffic.full_line(false, line, issued & 3));
      if (tb.cycle >= window_start) offered[slice_of(line & la_mask())]++;
      port = (port + 1) % kNumPorts;
      issued++;
    }
    tb.step();
  }
  window_end = tb.cycle;
  for (int s = 0; s < kNumSlices; s++) reads_at_end[s] = tb.mem[s]->reads;
  size_t backlog = 0;
  for (auto& c : tb.client) backlog += c->pending();
  tb.drain(100000);
  if (tb.stop) return;
  double window = static_cast<double>(window_end - window_start);
  std::printf("pool_bandwidth: offered 2.0 lines per cycle for %.0f cycles, %zu reads still queued at the end\n", window,
              backlog);
  for (int s = 0; s < kNumSlices; s++) {
    double want = static_cast<double>(offered[s]) / window;
    double got = static_cast<double>(reads_at_end[s] - reads_at_start[s]) / window;
    std::printf("pool_bandwidth: slice %d offered %.3f, memory reads %.3f lines per cycle, %.1f reads outstanding at "
                "memory on average, RREADY low in %llu cycles with RVALID\n",
                s, want, got, static_cast<double>(tb.mem[s]->read_occupancy) / static_cast<double>(tb.cycle - start),
                static_cast<unsigned long long>(tb.mem[s]->r_stalls));
    if (got < 0.95 * want) {
      Log::get().error("slice %d sustains %.3f read misses per cycle of the %.3f offered", s, got, want);
    }
  }
  std::printf("pool_bandwidth: all %d reads done %llu cycles after the first was issued\n", kLines,
              static_cast<unsigned long long>(tb.cycle - start));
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

// Ports 0 and 1 stash header lines back to back; optionally cores on ports 4 to 7 read each one back.
void run_stash_rate(Tb& tb, bool loaded) {
  if (!bring_up(tb)) return;
  const uint32_t kQueue = 77;
  const uint32_t kHeaderPart = 21;
  const int kStash = (1 << kUserStashBit) | static_cast<int>(kQueue);
  const uint64_t kWarm = 2000;
  const uint64_t kWindow = 20000;
  const uint64_t kPacketWindow = 2000;
  const uint64_t kReadSpread = 1900;  // leaves 100 packets for ARREADY
  const int kCoreReads = 32;
  const int kCoreIds = 16;
  const uint64_t kTailLimit = 100000;
  const uint64_t kInterval = 2000;
  const double kTarget = 0.939;
  const uint64_t base = 0x40000000 >> 6;
  const uint64_t kRegion = 1ULL << 24;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(kQueue)), kHeaderPart);
  for (auto& m : tb.mem) m->latency = 45;
  for (int p = 0; p < 2; p++) {
    tb.client[p]->max_writes = 64;
    tb.client[p]->record_writes = loaded;
  }
  for (int p = 4; p < kNumPorts; p++) {
    tb.client[p]->max_reads = kCoreReads;
    tb.client[p]->record_reads = loaded;
  }

  uint64_t start = tb.cycle;
  uint64_t window_start = start + kWarm;
  uint64_t window_end = window_start + kWindow;
  uint64_t done_start = 0, done_end = 0, valid_start = 0, valid_end = 0, beats_start = 0, beats_end = 0;
  uint64_t aw_stall_start = 0, aw_stall_end = 0, b_wait_start = 0, b_wait_end = 0;
  uint64_t mem_writes_start = 0, mem_writes_end = 0;
  auto sum = [&](uint64_t AxiClient::*field) {
    return tb.client[0].get()->*field + tb.client[1].get()->*field;
  };
  auto mem_writes = [&]() {
    uint64_t n = 0;
    for (auto& m : tb.mem) n += m->writes;
    return n;
  };

  // core reads, each header read once
  struct CoreRead {
    uint64_t arrival;        // packet count at the header's B
    uint32_t memory_reads;   // memory reads of the line when the read was handed to its port
  };
  std::unordered_set<uint64_t> stashed;
  std::multimap<uint64_t, std::pair<uint64_t, uint64_t>> due;  // packet count, then line and arrival
  std::array<std::unordered_map<uint64_t, CoreRead>, kNumPorts> in_flight;  // by address
  std::vector<uint64_t> packets_at;  // packets arrived by each cycle from the start
  std::array<int, kNumPorts> next_id{};
  uint64_t arrived = 0, scheduled = 0, core_reads = 0, core_hits = 0, late = 0, max_lag = 0, lag_sum = 0;
  uint64_t outstanding_sum = 0, loaded_cycles = 0;
  std::vector<uint64_t> interval_stashes, interval_reads;
  size_t reads_in_flight = 0;
  std::array<uint64_t, kNumPorts> ar_valid_start{}, ar_stall_start{}, ar_to_last_sum{};
  for (int p = 4; p < kNumPorts; p++) {
    ar_valid_start[p] = tb.client[p]->ar_valid_cycles;
    ar_stall_start[p] = tb.client[p]->ar_stall_cycles;
  }

  // the least loaded core port takes the next read
  auto issue_due = [&]() {
    while (!due.empty() && due.begin()->first <= arrived) {
      int port = 4;
      for (int p = 5; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < tb.client[port]->pending()) port = p;
      }
      if (tb.client[port]->pending() >= static_cast<size_t>(kCoreReads)) break;
      auto [line, when] = due.begin()->second;
      due.erase(due.begin());
      int id = next_id[port];
      next_id[port] = (next_id[port] + 1) % kCoreIds;
      AxiBurst read = tb.traffic.full_line(false, line, id);
      in_flight[port][read.addr] = {when, tb.store.line(line_addr(tb, line)).reads};
      reads_in_flight++;
      tb.client[port]->push(read);
    }
  };

  // a read hits when no memory read of its line came between its hand-over and its last R beat
  auto retire_reads = [&]() {
    for (int p = 4; p < kNumPorts; p++) {
      auto& done = tb.client[p]->completed_reads;
      while (!done.empty()) {
        AxiClient::ReadRecord record = done.front();
        done.pop_front();
        auto it = in_flight[p].find(record.addr);
        if (it == in_flight[p].end()) {
          Log::get().error("stash_rate: port %d completed a read of %010llx that was not issued", p,
                           static_cast<unsigned long long>(record.addr));
          continue;
        }
        uint64_t issued = packets_at[std::min(record.ar_cycle - start, packets_at.size() - 1)];
        uint64_t lag = issued - it->second.arrival;
        max_lag = std::max(max_lag, lag);
        lag_sum += lag;
        if (lag > kPacketWindow) late++;
        if (tb.store.line(line_addr(tb, record.addr >> 6)).reads == it->second.memory_reads) core_hits++;
        ar_to_last_sum[p] += record.last_cycle - record.ar_cycle;
        core_reads++;
        in_flight[p].erase(it);
        reads_in_flight--;
      }
    }
  };

  // stashes and core AR handshakes at each interval
  auto sample_interval = [&]() {
    uint64_t accepted = 0;
    for (int p = 4; p < kNumPorts; p++) accepted += tb.client[p]->ar_valid_cycles - tb.client[p]->ar_stall_cycles;
    interval_stashes.push_back(sum(&AxiClient::writes_done));
    interval_reads.push_back(accepted);
  };
  sample_interval();

  // headers arriving after the window are not read, and stashing goes on until every scheduled read is done
  // so that late reads still meet eviction pressure
  while (!tb.stop && (tb.cycle < window_end + 100 || (loaded && (!due.empty() || reads_in_flight > 0)))) {
    if (tb.cycle > window_end + kTailLimit) {
      Log::get().error("stash_rate: %llu core reads still waiting %llu cycles after the window",
                       static_cast<unsigned long long>(due.size() + reads_in_flight),
                       static_cast<unsigned long long>(kTailLimit));
      break;
    }
    for (int p = 0; p < 2; p++) {
      while (tb.client[p]->pending() < 48) {
        uint64_t line = base + tb.rng.below(kRegion);
        if (!stashed.insert(line).second) continue;
        tb.client[p]->push(tb.traffic.full_line(true, line, static_cast<int>(tb.rng.below(4)), kStash));
      }
    }
    tb.step();
    if (tb.cycle == window_start) {
      done_start = sum(&AxiClient::writes_done);
      valid_start = sum(&AxiClient::w_valid_cycles);
      beats_start = sum(&AxiClient::w_beats);
      aw_stall_start = sum(&AxiClient::aw_stall_cycles);
      b_wait_start = sum(&AxiClient::b_wait_sum);
      mem_writes_start = mem_writes();
    }
    if (tb.cycle == window_end) {
      done_end = sum(&AxiClient::writes_done);
      valid_end = sum(&AxiClient::w_valid_cycles);
      beats_end = sum(&AxiClient::w_beats);
      aw_stall_end = sum(&AxiClient::aw_stall_cycles);
      b_wait_end = sum(&AxiClient::b_wait_sum);
      mem_writes_end = mem_writes();
    }
    if (loaded) {
      for (int p = 0; p < 2; p++) {
        auto& done = tb.client[p]->completed_writes;
        while (!done.empty()) {
          arrived++;
          if (tb.cycle < window_end) {
            due.insert({arrived + tb.rng.below(kReadSpread), {done.front().first >> 6, arrived}});
            scheduled++;
          }
          done.pop_front();
        }
      }
      while (packets_at.size() <= tb.cycle - start) packets_at.push_back(arrived);
      retire_reads();
      issue_due();
      for (int p = 4; p < kNumPorts; p++) outstanding_sum += tb.client[p]->pending();
      loaded_cycles++;
      if ((tb.cycle - start) % kInterval == 0) sample_interval();
    }
  }
  tb.drain(100000);
  if (tb.stop) return;

  double window = static_cast<double>(kWindow);
  double rate = static_cast<double>(done_end - done_start) / window;
  std::printf("stash_rate: %.3f lines per cycle (target %.3f) on ports 0 and 1 over %llu cycles after %llu of warm-up, "
              "%s\n",
              rate, kTarget, static_cast<unsigned long long>(kWindow), static_cast<unsigned long long>(kWarm),
              loaded ? "cores on ports 4 to 7 reading each header" : "six ports idle");
  std::printf("stash_rate: WVALID high in %.1f%% of port-cycles, %.3f W beats per cycle, %llu memory writes in the "
              "window, partition %u through queue %u\n",
              100.0 * static_cast<double>(valid_end - valid_start) / (2.0 * window),
              static_cast<double>(beats_end - beats_start) / window,
              static_cast<unsigned long long>(mem_writes_end - mem_writes_start), kHeaderPart, kQueue);
  std::printf("stash_rate: AWVALID waiting for AWREADY in %.1f%% of port-cycles, %.1f cycles from AW to B on average\n",
              100.0 * static_cast<double>(aw_stall_end - aw_stall_start) / (2.0 * window),
              done_end > done_start ? static_cast<double>(b_wait_end - b_wait_start) / static_cast<double>(done_end - done_start)
                                    : 0.0);
  if (!loaded) {
    if (rate < kTarget) Log::get().error("stash rate %.3f lines per cycle is below the target of %.3f", rate, kTarget);
    return;
  }

  retire_reads();
  uint64_t mem_reads = 0;
  for (auto& m : tb.mem) mem_reads += m->reads;
  for (int p = 4; p < kNumPorts; p++) {
    const AxiClient& client = *tb.client[p];
    uint64_t first_sum = 0, first_max = 0;
    for (uint64_t latency : client.read_latency) {
      first_sum += latency;
      first_max = std::max(first_max, latency);
    }
    double n = std::max<double>(1.0, static_cast<double>(client.read_latency.size()));
    uint64_t valid = client.ar_valid_cycles - ar_valid_start[p];
    uint64_t stall = client.ar_stall_cycles - ar_stall_start[p];
    std::printf("stash_rate: port %d %llu reads, ARVALID waiting for ARREADY in %llu of %llu cycles, first R beat "
                "%.1f cycles after AR on average (max %llu), last beat %.1f\n",
                p, static_cast<unsigned long long>(client.read_latency.size()), static_cast<unsigned long long>(stall),
                static_cast<unsigned long long>(valid), static_cast<double>(first_sum) / n,
                static_cast<unsigned long long>(first_max), static_cast<double>(ar_to_last_sum[p]) / n);
  }
  std::string stashes_text, reads_text;
  for (size_t i = 1; i < interval_reads.size(); i++) {
    stashes_text += " " + std::to_string(interval_stashes[i] - interval_stashes[i - 1]);
    reads_text += " " + std::to_string(interval_reads[i] - interval_reads[i - 1]);
  }
  std::printf("stash_rate: per %llu cycles from the start, stashes completed%s\n",
              static_cast<unsigned long long>(kInterval), stashes_text.c_str());
  std::printf("stash_rate: per %llu cycles from the start, core reads accepted%s\n",
              static_cast<unsigned long long>(kInterval), reads_text.c_str());
  std::printf("stash_rate: %.1f reads pending per core port on average (limit %d, %d IDs)\n",
              static_cast<double>(outstanding_sum) / (4.0 * std::max<double>(1.0, static_cast<double>(loaded_cycles))),
              kCoreReads, kCoreIds);
  double hits = core_reads ? static_cast<double>(core_hits) / static_cast<double>(core_reads) : 0.0;
  std::printf("stash_rate: %.1f%% of %llu core reads hit (%llu missed, %llu memory reads in all), AR within %llu packets "
              "of the header's B (%.0f on average, %llu later than %llu), the 95%% target is not enforced in this build\n",
              100.0 * hits, static_cast<unsigned long long>(core_reads),
              static_cast<unsigned long long>(core_reads - core_hits), static_cast<unsigned long long>(mem_reads),
              static_cast<unsigned long long>(max_lag),
              core_reads ? static_cast<double>(lag_sum) / static_cast<double>(core_reads) : 0.0,
              static_cast<unsigned long long>(late), static_cast<unsigned long long>(kPacketWindow));
  if (core_reads == 0) Log::get().error("stash_rate: no core read was issued");
  if (core_reads != scheduled) {
    Log::get().error("stash_rate: %llu headers arrived before the end of the window and %llu were read",
                     static_cast<unsigned long long>(scheduled), static_cast<unsigned long long>(core_reads));
  }
  if (late > 0) {
    Log::get().error("stash_rate: %llu core reads issued more than %llu packets after their header's B, so the hit "
                     "share is not measured under the stated condition",
                     static_cast<unsigned long long>(late), static_cast<unsigned long long>(kPacketWindow));
  }
  if (rate < kTarget) Log::get().error("stash rate %.3f lines per cycle is below the target of %.3f", rate, kTarget);
}

void test_stash_rate(Tb& tb) { run_stash_rate(tb, false); }

void test_stash_rate_loaded(Tb& tb) { run_stash_rate(tb, true); }

// Ports 0 and 1 stash header lines into a cache already full of stashed dirty lines, so every stash evicts one.
void test_stash_rate_steady(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint32_t kQueue = 77;
  const uint32_t kHeaderPart = 21;
  const int kStash = (1 << kUserStashBit) | static_cast<int>(kQueue);
  const uint64_t kWindow = 20000;
  const uint64_t kFillLimit = 120000;
  const double kTarget = 0.939;
  const double kMinWriteBacks = 0.9;  // memory writes per stash in the window
  const int kReadBack = 64;
  const uint64_t base = 0x40000000 >> 6;
  const uint64_t kRegion = 1ULL << 24;
  const uint64_t sets_per_slice = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t cache_lines = sets_per_slice * kNumSlices * kNumWays;
  const uint64_t fill_stashes = cache_lines + cache_lines / 4;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUEUE_PART_OFFSET(kQueue)), kHeaderPart);
  for (auto& m : tb.mem) m->latency = 45;
  for (int p = 0; p < 2; p++) {
    tb.client[p]->max_writes = 64;
    tb.client[p]->record_writes = true;
  }

  auto sum = [&](uint64_t AxiClient::*field) {
    return tb.client[0].get()->*field + tb.client[1].get()->*field;
  };
  auto mem_writes = [&]() {
    uint64_t n = 0;
    for (auto& m : tb.mem) n += m->writes;
    return n;
  };
  struct Snapshot {
    uint64_t cycle, done, beats, aw_stall, b_wait, mem_writes;
  };
  auto snapshot = [&]() {
    return Snapshot{tb.cycle,
                    sum(&AxiClient::writes_done),
                    sum(&AxiClient::w_beats),
                    sum(&AxiClient::aw_stall_cycles),
                    sum(&AxiClient::b_wait_sum),
                    mem_writes()};
  };

  // The window opens once every set has seen a B for as many stashes as it has ways, because a stash takes an
  // invalid way whenever its set has one. From then on each stash replaces a dirty stashed line.
  std::vector<uint64_t> order;  // stashed lines in issue order
  std::unordered_set<uint64_t> stashed;
  std::vector<int> set_stashes(sets_per_slice * kNumSlices, 0);
  uint64_t sets_short = set_stashes.size();
  uint64_t completed = 0;
  uint64_t start = tb.cycle;
  bool full = false;
  Snapshot first{}, last{};
  while (!tb.stop) {
    for (int p = 0; p < 2; p++) {
      while (tb.client[p]->pending() < 48) {
        uint64_t line = base + tb.rng.below(kRegion);
        if (!stashed.insert(line).second) continue;
        order.push_back(line);
        tb.client[p]->push(tb.traffic.full_line(true, line, static_cast<int>(tb.rng.below(4)), kStash));
      }
    }
    tb.step();
    for (int p = 0; p < 2; p++) {
      auto& done = tb.client[p]->completed_writes;
      while (!done.empty()) {
        auto [slice, set] = slice_set(tb, done.front().first >> 6);
        if (++set_stashes[static_cast<uint64_t>(slice) * sets_per_slice + set] == kNumWays) sets_short--;
        completed++;
        done.pop_front();
      }
    }
    if (!full && sets_short == 0 && completed >= fill_stashes) {
      full = true;
      first = snapshot();
    }
    if (full && tb.cycle == first.cycle + kWindow) {
      last = snapshot();
      break;
    }
    if (!full && tb.cycle - start > kFillLimit) {
      Log::get().error("stash_rate: %llu sets still short of %d stashes after %llu cycles (%llu stashes done)",
                       static_cast<unsigned long long>(sets_short), kNumWays,
                       static_cast<unsigned long long>(kFillLimit), static_cast<unsigned long long>(completed));
      break;
    }
  }
  tb.drain(100000);
  if (tb.stop || !full) return;

  // write-backs still in flight settle before the totals are compared
  uint64_t settle = tb.cycle;
  while (!tb.stop && tb.cycle - settle < 20000) {
    bool quiet = true;
    for (auto& m : tb.mem) quiet = quiet && m->idle();
    if (quiet) break;
    tb.step();
  }

  double window = static_cast<double>(kWindow);
  uint64_t stashes = last.done - first.done;
  uint64_t written = last.mem_writes - first.mem_writes;
  double rate = static_cast<double>(stashes) / window;
  std::printf("stash_rate: %.3f lines per cycle (target %.3f) on ports 0 and 1 over cycles %llu to %llu, cache full "
              "of stashed dirty lines, six ports idle\n",
              rate, kTarget, static_cast<unsigned long long>(first.cycle - start),
              static_cast<unsigned long long>(last.cycle - start));
  std::printf("stash_rate: the window opened after %llu stashes (%.2f times the %llu lines), with every set at %d or "
              "more\n",
              static_cast<unsigned long long>(first.done),
              static_cast<double>(first.done) / static_cast<double>(cache_lines),
              static_cast<unsigned long long>(cache_lines), kNumWays);
  std::printf("stash_rate: %.3f W beats per cycle, AWVALID waiting for AWREADY in %.1f%% of port-cycles, %.1f cycles "
              "from AW to B on average\n",
              static_cast<double>(last.beats - first.beats) / window,
              100.0 * static_cast<double>(last.aw_stall - first.aw_stall) / (2.0 * window),
              stashes ? static_cast<double>(last.b_wait - first.b_wait) / static_cast<double>(stashes) : 0.0);
  std::printf("stash_rate: %.3f memory writes per cycle in the window (%llu for %llu stashes)\n",
              static_cast<double>(written) / window, static_cast<unsigned long long>(written),
              static_cast<unsigned long long>(stashes));
  if (static_cast<double>(written) < kMinWriteBacks * static_cast<double>(stashes)) {
    Log::get().error("stash_rate: %llu memory writes for %llu stashes in the window, so it is not in steady state",
                     static_cast<unsigned long long>(written), static_cast<unsigned long long>(stashes));
  }

  // Each line is stashed once, so it is either still in the cache or has been written to memory exactly once.
  uint32_t resident = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kHeaderPart))) & IA_LLC_OCC_MASK;
  uint64_t total = sum(&AxiClient::writes_done);
  uint64_t total_written = mem_writes();
  std::printf("stash_rate: %llu stashes in all, %u lines of partition %u resident, %llu memory writes\n",
              static_cast<unsigned long long>(total), resident, kHeaderPart,
              static_cast<unsigned long long>(total_written));
  if (resident != cache_lines) {
    Log::get().error("stash_rate: partition %u holds %u lines at the end, expected the whole cache of %llu",
                     kHeaderPart, resident, static_cast<unsigned long long>(cache_lines));
  }
  if (total_written + resident != total) {
    Log::get().error("stash_rate: %llu memory writes and %u resident lines do not account for %llu stashes",
                     static_cast<unsigned long long>(total_written), resident, static_cast<unsigned long long>(total));
  }

  uint64_t twice = 0;
  for (uint64_t line : order) twice += tb.store.line(line_addr(tb, line)).writes > 1 ? 1 : 0;
  if (twice > 0) {
    Log::get().error("stash_rate: %llu stashed lines were written to memory more than once",
                     static_cast<unsigned long long>(twice));
  }

  // evicted headers come back from memory with their stashed data
  auto mem_reads = [&]() {
    uint64_t n = 0;
    for (auto& m : tb.mem) n += m->reads;
    return n;
  };
  uint64_t reads_before = mem_reads();
  int evicted = 0;
  for (size_t i = 0; i < order.size() && evicted < kReadBack; i++) {
    if (tb.store.line(line_addr(tb, order[i])).writes == 0) continue;
    tb.client[4]->push(tb.traffic.full_line(false, order[i], evicted % 16));
    evicted++;
  }
  tb.drain(100000);
  uint64_t reads_back = mem_reads() - reads_before;
  std::printf("stash_rate: %d evicted headers read back on port 4, %llu memory reads\n", evicted,
              static_cast<unsigned long long>(reads_back));
  if (evicted < kReadBack || reads_back != static_cast<uint64_t>(evicted)) {
    Log::get().error("stash_rate: %d evicted headers read back with %llu memory reads, expected %d of each", evicted,
                     static_cast<unsigned long long>(reads_back), kReadBack);
  }

  if (rate < kTarget) Log::get().error("stash rate %.3f lines per cycle is below the target of %.3f", rate, kTarget);
}

}  // namespace
}  // namespace ia

int main(int argc, char** argv) {
  using namespace ia;
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);

  std::string test = "smoke";
  uint64_t seed = 1;
  if (const char* arg = ctx->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::string(arg).substr(std::strlen("+test="));
  }
  if (const char* arg = ctx->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + std::strlen("+seed="), nullptr, 10);
  }

  std::map<std::string, std::function<void(Tb&)>> tests = {
      {"smoke", test_smoke},
      {"bursts", test_bursts},
      {"rand_rw", test_rand_rw},
      {"rand_hot", test_rand_hot},
      {"rand_bp", test_rand_bp},
      {"set_thrash", test_set_thrash},
      {"exclusive", test_exclusive},
      {"stash", test_stash},
      {"mem_err_read", test_mem_err_read},
      {"mem_err_write", test_mem_err_write},
      {"rand_err", test_rand_err},
      {"mem_interleave", test_mem_interleave},
      {"reset_mid", test_reset_mid},
      {"hit_latency", test_hit_latency},
      {"throughput", test_throughput},
      {"occupancy", test_occupancy},
      {"occupancy_backdoor", test_occupancy_backdoor},
      {"tag_errors", test_tag_errors},
      {"data_errors", test_data_errors},
      {"dr3_partial_pair", test_dr3_partial_pair},
      {"dr2_write_aggressor", test_dr2_write_aggressor},
      {"pool_bandwidth", test_pool_bandwidth},
      {"wrap_poison", test_wrap_poison},
      {"wrap_poison_multi", test_wrap_poison_multi},
      {"scrub_under_load", test_scrub_under_load},
      {"scrub_saturated", test_scrub_saturated},
      {"rand_mix", test_rand_mix},
      {"wb_then_read", test_wb_then_read},
      {"stash_rate", test_stash_rate},
      {"stash_rate_loaded", test_stash_rate_loaded},
      {"stash_rate_steady", test_stash_rate_steady},
      {"apb", test_apb},
      {"full_smoke", test_full_smoke},
  };
  auto it = tests.find(test);
  BuildCfg build;
  build.sets_per_slice = IA_SETS_PER_SLICE;
  build.pa_width = IA_PA_WIDTH;
  if (it == tests.end()) {
    std::printf("TEST %s seed %llu build %d/%d: FAIL unknown test\n", test.c_str(),
                static_cast<unsigned long long>(seed), build.sets_per_slice, build.pa_width);
    return 2;
  }

  int status;
  {
    Tb tb(ctx.get(), build, seed);
    if (const char* arg = ctx->commandArgsPlusMatch("trace_addr=")) {
      if (*arg) tb.golden.trace_addr = std::strtoull(arg + std::strlen("+trace_addr="), nullptr, 16);
    }
    if (const char* arg = ctx->commandArgsPlusMatch("keep_going")) {
      tb.keep_going = (*arg != 0);
      if (tb.keep_going) Log::get().max_print = 500;
    }
    it->second(tb);
    if (!tb.stop) tb.drain(20000);
    tb.cover.dump(stdout, test);
    status = Log::get().errors == 0 ? 0 : 1;
    std::printf("TEST %s seed %llu build %d/%d: %s cycles %llu errors %d%s%s\n", test.c_str(),
                static_cast<unsigned long long>(seed), build.sets_per_slice, build.pa_width,
                status == 0 ? "PASS" : "FAIL", static_cast<unsigned long long>(tb.cycle), Log::get().errors,
                status == 0 ? "" : " first: ", Log::get().first.c_str());
  }
  return status;
}
