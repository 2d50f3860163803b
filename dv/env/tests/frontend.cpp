#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "ia_test_util.h"

namespace ia {
namespace {

// WRITE STREAMING
constexpr double kWriteStreamTarget = 0.5;  // one single-line write every two cycles per port
constexpr double kWriteStreamAllPorts = 1.9;  // lines per cycle of all eight ports together
constexpr double kSliceWriteRate = 0.5;       // full-line writes per cycle one slice takes at most
constexpr int kStreamWrites = 400;
constexpr int kStreamSkip = 32;  // handshakes left out at each end of a run
constexpr uint64_t kStreamLines = 4096;

constexpr uint64_t kStreamLatencySlack = 32;  // growth of AW-to-B time allowed over a run

struct StreamRate {
  double aw = 0.0;
  double b = 0.0;
  int64_t latency_growth = 0;  // AW-to-B cycles of the last write counted less those of the first
};

// Rate between handshake kStreamSkip and the one kStreamSkip before the end, so the ramp and the tail stay out.
double handshake_rate(const std::vector<uint64_t>& cycles) {
  if (cycles.size() < 2 * kStreamSkip + 2) return 0.0;
  size_t first = kStreamSkip;
  size_t last = cycles.size() - 1 - kStreamSkip;
  uint64_t span = cycles[last] - cycles[first];
  return span == 0 ? 0.0 : static_cast<double>(last - first) / static_cast<double>(span);
}

// Ports in the mask stream full-line writes to resident lines, so every write hits and the slices have room.
// per_slice counts the writes of the run that go to each slice.
std::vector<StreamRate> stream_writes(Tb& tb, int mask, const std::vector<uint64_t>& lines,
                                      std::array<uint64_t, kNumSlices>* per_slice = nullptr) {
  for (int p = 0; p < kNumPorts; p++) {
    tb.client[p]->aw_handshakes.clear();
    tb.client[p]->b_handshakes.clear();
    if (!((mask >> p) & 1)) continue;
    for (int n = 0; n < kStreamWrites; n++) {
      uint64_t line = lines[tb.rng.below(lines.size())];
      if (per_slice) (*per_slice)[slice_of(line & la_mask())]++;
      tb.client[p]->push(tb.traffic.full_line(true, line, n & 15));
    }
  }
  tb.drain(200000);
  std::vector<StreamRate> rates(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    if (!((mask >> p) & 1)) continue;
    const AxiClient& client = *tb.client[p];
    if (client.aw_handshakes.size() != kStreamWrites || client.b_handshakes.size() != kStreamWrites) {
      Log::get().error("write_stream: port %d made %zu AW and %zu B handshakes for %d writes", p,
                       client.aw_handshakes.size(), client.b_handshakes.size(), kStreamWrites);
    }
    rates[p] = {handshake_rate(client.aw_handshakes), handshake_rate(client.b_handshakes), 0};
    if (client.aw_handshakes.size() == kStreamWrites && client.b_handshakes.size() == kStreamWrites) {
      size_t first = kStreamSkip, last = kStreamWrites - 1 - kStreamSkip;
      rates[p].latency_growth = static_cast<int64_t>(client.b_handshakes[last] - client.aw_handshakes[last]) -
                                static_cast<int64_t>(client.b_handshakes[first] - client.aw_handshakes[first]);
    }
  }
  return rates;
}

void test_write_stream(Tb& tb) {
  if (!bring_up(tb)) return;
  for (auto& c : tb.client) {
    c->max_writes = 64;
    c->record_handshakes = true;
  }

  // resident lines over every slice, written once before the runs
  std::vector<uint64_t> lines;
  const uint64_t base = 0x2000000 >> 6;
  for (uint64_t n = 0; n < kStreamLines; n++) lines.push_back(base + n);
  for (uint64_t n = 0; n < kStreamLines; n++) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(true, lines[n], static_cast<int>(n & 7)));
  }
  tb.drain(200000);
  if (tb.stop) return;

  int below = 0;
  // The rate is judged at AW. B must keep pace, so AW-to-B time may not grow by more than the slack over the run.
  // With all ports writing, the slices limit the sum of the port rates, so only the sums at AW and at B are held to a
  // target. Each port's AW-to-B time then grows while its B queue fills, so it is judged on the runs alone.
  auto judge = [&](const char* run, int port, const StreamRate& rate, double target) {
    std::printf("MEASURED write_stream %s port %d: %.3f lines per cycle at AW, %.3f at B, AW-to-B time grew %lld "
                "cycles (target %.3f)\n",
                run, port, rate.aw, rate.b, static_cast<long long>(rate.latency_growth), target);
    bool alone = target > 0.0;
    if (rate.aw < target || (alone && rate.latency_growth > static_cast<int64_t>(kStreamLatencySlack))) {
      below++;
      Log::get().error("write_stream %s: port %d reached %.3f lines per cycle at AW (target %.3f), and its AW-to-B "
                       "time grew by %lld cycles",
                       run, port, rate.aw, target, static_cast<long long>(rate.latency_growth));
    }
  };

  // one port at a time, then all together
  bool keep = tb.keep_going;
  tb.keep_going = true;
  int64_t idle_latency = -1;  // AW-to-B time of the first write of port 0 alone, on an idle block
  for (int p = 0; p < kNumPorts && !tb.stop; p++) {
    auto rates = stream_writes(tb, 1 << p, lines);
    if (p == 0 && !tb.client[0]->b_handshakes.empty()) {
      idle_latency = static_cast<int64_t>(tb.client[0]->b_handshakes[0] - tb.client[0]->aw_handshakes[0]);
    }
    judge("alone", p, rates[p], kWriteStreamTarget);
  }
  if (!tb.stop) {
    std::array<uint64_t, kNumSlices> per_slice{};
    auto rates = stream_writes(tb, 0xFF, lines, &per_slice);

    // Slice bound. The busiest slice takes its writes at no more than one every two cycles, so the run lasts at least
    // that long. The idle AW-to-B time is allowed once on top, for the first write to reach its slice and the last B
    // to return.
    uint64_t busiest = *std::max_element(per_slice.begin(), per_slice.end());
    uint64_t first_aw = ~0ULL, last_b = 0, all_writes = 0;
    for (int p = 0; p < kNumPorts; p++) {
      const AxiClient& client = *tb.client[p];
      all_writes += client.b_handshakes.size();
      if (!client.aw_handshakes.empty()) first_aw = std::min(first_aw, client.aw_handshakes.front());
      if (!client.b_handshakes.empty()) last_b = std::max(last_b, client.b_handshakes.back());
    }
    double slice_cycles = static_cast<double>(busiest) / kSliceWriteRate;
    double bound = slice_cycles + static_cast<double>(idle_latency);
    double run = last_b >= first_aw ? static_cast<double>(last_b - first_aw + 1) : 0.0;
    double floor = static_cast<double>(all_writes) / bound;
    std::printf("MEASURED write_stream slice bound: writes per slice %llu %llu %llu %llu, busiest slice needs %.0f "
                "cycles at %.1f lines per cycle, idle AW-to-B %lld cycles, bound %.0f cycles, run took %.0f cycles "
                "from first AW to last B (%.3f lines per cycle against a floor of %.3f)\n",
                static_cast<unsigned long long>(per_slice[0]), static_cast<unsigned long long>(per_slice[1]),
                static_cast<unsigned long long>(per_slice[2]), static_cast<unsigned long long>(per_slice[3]),
                slice_cycles, kSliceWriteRate, static_cast<long long>(idle_latency), bound, run,
                run > 0.0 ? static_cast<double>(all_writes) / run : 0.0, floor);
    if (idle_latency <= 0 || all_writes != static_cast<uint64_t>(kNumPorts) * kStreamWrites || run <= 0.0 ||
        run > bound) {
      below++;
      Log::get().error("write_stream slice bound: %llu writes took %.0f cycles from first AW to last B, the busiest "
                       "slice's %llu writes bound the run at %.0f cycles",
                       static_cast<unsigned long long>(all_writes), run, static_cast<unsigned long long>(busiest),
                       bound);
    }

    double total_aw = 0.0, total_b = 0.0;
    for (int p = 0; p < kNumPorts; p++) {
      judge("all ports", p, rates[p], 0.0);
      total_aw += rates[p].aw;
      total_b += rates[p].b;
    }
    std::printf("MEASURED write_stream all ports: %.3f lines per cycle together at AW, %.3f at B (target %.3f)\n",
                total_aw, total_b, kWriteStreamAllPorts);
    if (total_aw < kWriteStreamAllPorts || total_b < kWriteStreamAllPorts) {
      below++;
      Log::get().error("write_stream all ports: %.3f lines per cycle together at AW and %.3f at B (target %.3f)",
                       total_aw, total_b, kWriteStreamAllPorts);
    }
  }
  tb.keep_going = keep;
  std::printf("write_stream: %d of 10 judged runs missed their target\n", below);
}

// SAME-ID READS OF ONE LINE
// Cores read a few lines with one ID back to back while packet engines rewrite them, so every read of a line can
// return a newer write than the one before it. The response checker judges each read against the last one of its
// ID and line. Reads go to lines in different slices so their data returns out of issue order across lines.
void test_read_order(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint64_t base = 0x5000000 >> 6;
  std::vector<uint64_t> lines;
  for (uint64_t n = 0; n < 4; n++) lines.push_back(base + n);
  for (auto& m : tb.mem) m->jitter = 20;
  const int kRounds = 1500;
  uint64_t start = tb.cycle;
  int written = 0, read = 0;
  while (!tb.stop && (written < kRounds || read < kRounds)) {
    for (int p = 0; p < 4 && written < kRounds; p++) {
      if (tb.client[p]->pending() >= 4) continue;
      uint64_t line = lines[tb.rng.below(lines.size())];
      AxiBurst b = tb.traffic.full_line(true, line, p);
      if (tb.rng.chance(0.5)) {
        // a narrow write of a few bytes
        b.size = 2;
        b.len = 0;
        b.addr = (line << 6) + 4 * tb.rng.below(16);
        tb.traffic.fill_write(b, 0.0);
      }
      tb.client[p]->push(b);
      written++;
    }
    for (int p = 4; p < kNumPorts && read < kRounds; p++) {
      if (tb.client[p]->pending() >= 8) continue;
      AxiBurst b = tb.traffic.full_line(false, lines[tb.rng.below(lines.size())], 7);
      if (tb.rng.chance(0.3)) b.len = 3;  // two lines
      tb.client[p]->push(b);
      read++;
    }
    tb.step();
    if (tb.cycle - start > 300000) {
      Log::get().error("read_order: traffic did not finish in 300,000 cycles");
      tb.stop = true;
    }
  }
  tb.drain(50000);
  uint64_t compared = tb.cover.count("client.read_order_compared");
  std::printf("read_order: %d writes and %d reads of one ID per port over %zu lines, %llu bytes compared with the "
              "read before them\n",
              written, read, lines.size(), static_cast<unsigned long long>(compared));
  if (compared == 0) Log::get().error("read_order: no byte was compared with an earlier read of its ID");
}

const TestTable kTests = {
    {"write_stream", test_write_stream},
    {"read_order", test_read_order},
};

}  // namespace
}  // namespace ia
