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

const TestTable kTests = {
    {"stash", test_stash},
    {"stash_rate", test_stash_rate},
    {"stash_rate_loaded", test_stash_rate_loaded},
    {"stash_rate_steady", test_stash_rate_steady},
};

}  // namespace
}  // namespace ia
