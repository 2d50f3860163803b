#include <algorithm>
#include <array>
#include <cstdio>

#include "ia_test_util.h"

namespace ia {
namespace {

// ALL-HIT READS OVER A LONG WINDOW
constexpr uint64_t kWindowLines = 2048;  // resident working set
constexpr uint64_t kWindowRamp = 1000;   // cycles from the first AR offered to the window start
constexpr uint64_t kWindowCycles = 20000;
constexpr size_t kWindowQueue = 64;  // reads kept queued or outstanding per port

// Every port is kept topped up with single-line reads for the whole window, so no port runs dry inside it.
void test_perf_window(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& c : tb.client) c->max_reads = 32;
  const uint64_t base = 0x1000000 >> 6;

  // warm
  for (uint64_t i = 0; i < kWindowLines; i++) {
    tb.client[i % kNumPorts]->push(tb.traffic.full_line(false, base + i, 1));
  }
  tb.drain(100000);
  tb.steps(100);
  if (tb.stop) return;
  uint64_t mem_reads_before = 0;
  for (auto& m : tb.mem) mem_reads_before += m->reads;
  uint64_t done_before = 0;
  for (auto& c : tb.client) done_before += c->reads_done;

  // offered reads
  const uint64_t test_start = tb.cycle;
  const uint64_t window_start = test_start + kWindowRamp;
  const uint64_t window_end = window_start + kWindowCycles;
  uint64_t issued = 0, beats_at_start = 0, beats_at_end = 0;
  std::array<uint64_t, kNumPorts> port_beats_start{}, port_beats_end{};
  size_t least_pending = kWindowQueue;
  while (!tb.stop && tb.cycle < window_end) {
    for (auto& c : tb.client) {
      while (c->pending() < kWindowQueue) {
        c->push(tb.traffic.full_line(false, base + tb.rng.below(kWindowLines), static_cast<int>(tb.rng.below(16))));
        issued++;
      }
    }
    tb.step();
    if (tb.cycle == window_start) {
      for (int p = 0; p < kNumPorts; p++) port_beats_start[p] = tb.client[p]->r_beats;
    }
    if (tb.cycle > window_start) {
      for (auto& c : tb.client) least_pending = std::min(least_pending, c->pending());
    }
  }
  for (int p = 0; p < kNumPorts; p++) port_beats_end[p] = tb.client[p]->r_beats;
  tb.drain(100000);
  if (tb.stop) return;

  for (int p = 0; p < kNumPorts; p++) {
    beats_at_start += port_beats_start[p];
    beats_at_end += port_beats_end[p];
  }
  uint64_t mem_reads = 0;
  for (auto& m : tb.mem) mem_reads += m->reads;
  uint64_t done = 0;
  for (auto& c : tb.client) done += c->reads_done;

  double lines = static_cast<double>(beats_at_end - beats_at_start) / 2.0;
  double rate = lines / static_cast<double>(kWindowCycles);
  std::printf("MEASURED perf_window: %.3f lines per cycle on 8 ports over cycles %llu to %llu of the run (%llu "
              "cycles, %.0f lines, target %.1f), %llu reads in all, %llu misses\n",
              rate, static_cast<unsigned long long>(window_start), static_cast<unsigned long long>(window_end),
              static_cast<unsigned long long>(kWindowCycles), lines, kThroughputTarget,
              static_cast<unsigned long long>(done - done_before),
              static_cast<unsigned long long>(mem_reads - mem_reads_before));
  for (int p = 0; p < kNumPorts; p++) {
    std::printf("perf_window: port %d %.3f lines per cycle\n", p,
                static_cast<double>(port_beats_end[p] - port_beats_start[p]) / 2.0 / static_cast<double>(kWindowCycles));
  }

  // checks
  if (done - done_before != issued) {
    Log::get().error("perf_window: %llu reads completed of %llu issued",
                     static_cast<unsigned long long>(done - done_before), static_cast<unsigned long long>(issued));
  }
  if (beats_at_end == beats_at_start) Log::get().error("perf_window: no read data returned in the window");
  if (mem_reads != mem_reads_before) {
    Log::get().error("perf_window: %llu reads missed, the run is not all-hit",
                     static_cast<unsigned long long>(mem_reads - mem_reads_before));
  }
  // A port with nothing queued would make the window measure the offer, not the block.
  if (least_pending <= static_cast<size_t>(tb.client[0]->max_reads)) {
    Log::get().error("perf_window: a port fell to %zu reads pending inside the window", least_pending);
  }
  if (rate < kThroughputTarget) {
    Log::get().error("perf_window: %.3f lines per cycle over the window is below the target of %.1f", rate,
                     kThroughputTarget);
  }
}

const TestTable kTests = {
    {"perf_window", test_perf_window},
};

}  // namespace
}  // namespace ia
