#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>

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

void test_occupancy_backdoor(Tb& tb) {
  (void)tb;
  Log::get().error("not run: the hierarchy path of the tag arrays for the recount is not known yet");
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
}

void test_full_smoke(Tb& tb) {
  test_smoke(tb);
  if (tb.stop) return;
  TrafficCfg cfg;
  cfg.region_lines = 512;
  run_random(tb, cfg, 40, 50000);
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
