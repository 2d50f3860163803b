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

const TestTable kTests = {
    {"hit_latency", test_hit_latency},
    {"throughput", test_throughput},
    {"pool_bandwidth", test_pool_bandwidth},
    {"dr2_write_aggressor", test_dr2_write_aggressor},
};

}  // namespace
}  // namespace ia
