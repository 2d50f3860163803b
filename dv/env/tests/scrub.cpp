#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// PATROL SCRUB WITH EVERY PIPELINE SLOT WANTED
// All eight ports keep their AR and AW channels full with hits to one slice, and the eight host agents keep
// RdShared requests for lines of the same slice waiting for HREQ credits, so client reads, client writes and host
// requests all compete for the slice's pipeline in every cycle. Flipped tag entries in that slice must still be
// corrected within SetsPerSlice x (SCRUB_INTERVAL + 64) cycles of the write that enables the scrub.
struct ScrubTarget {
  uint64_t line;
  uint64_t set;
  int way;
  uint64_t word;
  uint64_t restored_at;
};

void host_link_up(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("scrub_full_slots: the host link did not come up with all its credits");
    tb.stop = true;
  }
}

void test_scrub_full_slots(Tb& tb) {
  const uint32_t kInterval = 4;
  const int kTargets = 32;
  const size_t kReadDepth = 96;
  const size_t kWriteDepth = 12;
  const int kHostLinesPerAgent = 12;
  const uint64_t kPoll = 8;

  tb.host.cfg.outbound_credits = {16, 32, 32};
  if (!bring_up(tb)) return;
  host_link_up(tb);
  if (tb.stop) return;
  set_scrub(tb, false, 1024);
  const int slice = static_cast<int>(tb.rng.below(kNumSlices));
  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t bound = sets * (kInterval + 64);

  // client hot lines in sets 1, 5, 9 and so on, host lines in sets 2, 6, 10, flipped entries in sets 3, 7, 11
  std::vector<uint64_t> hot, host_lines;
  for (uint64_t set = 1; set < sets; set += 4) {
    auto l = set_lines(tb, slice, set, 2, 0x900 + set);
    hot.insert(hot.end(), l.begin(), l.end());
  }
  for (int k = 0; k < kNumAgents * kHostLinesPerAgent; k++) {
    uint64_t set = 2 + 4 * (static_cast<uint64_t>(k) % (sets / 4));
    host_lines.push_back(set_lines(tb, slice, set, 1, 0xA00 + static_cast<uint64_t>(k))[0]);
  }
  std::vector<ScrubTarget> targets;
  for (int i = 0; i < kTargets; i++) {
    uint64_t span = sets / kTargets;
    uint64_t set = static_cast<uint64_t>(i) * span + 3 + 4 * tb.rng.below(span / 4);
    targets.push_back({set_lines(tb, slice, set, 1, 0xB00 + static_cast<uint64_t>(i))[0], set, -1, 0, 0});
  }

  // FILL
  size_t n = 0;
  for (uint64_t l : hot) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(n % 3 == 0, l, 1));
    n++;
  }
  for (uint64_t l : host_lines) tb.client[n++ % kNumPorts]->push(tb.traffic.full_line(false, l, 1));
  for (auto& t : targets) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(n % 2 == 0, t.line, 1));
    n++;
  }
  tb.drain(50000);
  // a hit sets the re-reference value to 0, so a corrected entry equals its snapshot
  for (auto& t : targets) tb.client[n++ % kNumPorts]->push(tb.traffic.full_line(false, t.line, 2));
  tb.drain(20000);
  tb.steps(400);
  if (tb.stop) return;
  for (auto& t : targets) {
    t.way = tb.find_way(t.line, &t.word);
    if (t.way < 0) {
      Log::get().error("scrub_full_slots: line %010llx is not resident after its fill", ull(line_addr(tb, t.line)));
      return;
    }
  }
  for (uint64_t l : host_lines) {
    if (tb.find_way(l) < 0) {
      Log::get().error("scrub_full_slots: host line %010llx is not resident after its fill", ull(line_addr(tb, l)));
      return;
    }
  }
  clear_error_log(tb);

  // LOAD
  for (auto& c : tb.client) {
    c->max_reads = 1 << 20;
    c->max_writes = 1 << 20;
    c->p_a_valid = 1.0;
    c->p_w_valid = 1.0;
    c->p_r_ready = 1.0;
    c->p_b_ready = 1.0;
  }
  std::array<size_t, kNumPorts> writes_queued{};
  auto refill = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      auto& c = *tb.client[p];
      while (c.pending() < kReadDepth + kWriteDepth) {
        bool write = writes_queued[p] < kWriteDepth && c.pending() >= kReadDepth / 2;
        uint64_t line = hot[tb.rng.below(hot.size())];
        c.push(tb.traffic.full_line(write, line, static_cast<int>(tb.rng.below(4)) * 8 + p));
        if (write) writes_queued[p]++;
      }
    }
    for (int a = 0; a < kNumAgents; a++) {
      for (int k = 0; k < kHostLinesPerAgent; k++) {
        uint64_t line = host_lines[static_cast<size_t>(a * kHostLinesPerAgent + k)];
        if (tb.host.busy(a, line)) continue;
        if (tb.host.state(a, line) == HostState::kS) {
          tb.host.evict(a, line, true);
        } else if (tb.host.state(a, line) == HostState::kI) {
          tb.host.read_shared(a, line);
        }
      }
    }
  };
  uint64_t writes_before = 0, reads_before = 0;
  auto client_totals = [&](uint64_t* reads, uint64_t* writes) {
    *reads = 0;
    *writes = 0;
    for (auto& c : tb.client) {
      *reads += c->reads_done;
      *writes += c->writes_done;
    }
  };
  // the write counter of each port counts completed writes, so the queue is refilled as they complete
  std::array<uint64_t, kNumPorts> writes_seen{};
  auto step = [&]() {
    refill();
    tb.step();
    for (int p = 0; p < kNumPorts; p++) {
      uint64_t done = tb.client[p]->writes_done;
      writes_queued[p] -= std::min<uint64_t>(writes_queued[p], done - writes_seen[p]);
      writes_seen[p] = done;
    }
  };
  for (int p = 0; p < kNumPorts; p++) writes_seen[p] = tb.client[p]->writes_done;
  for (int i = 0; i < 512 && !tb.stop; i++) step();
  for (auto& t : targets) {
    int bit = static_cast<int>(tb.rng.below(kTagWordBits));
    tb.tag_flip(slice, t.set, t.way, bit);
    if (tb.tag_row(slice, t.set)[t.way] != (t.word ^ (1ULL << bit))) {
      Log::get().error("scrub_full_slots: backdoor flip of tag bit %d did not reach the RAM", bit);
      return;
    }
  }

  // ENABLE AND WAIT FOR THE BOUND
  size_t handle = tb.apb_driver.push(true, IA_LLC_CTRL_OFFSET, (kInterval << IA_LLC_CTRL_SCRUB_INTERVAL_SHIFT) | 1U);
  uint64_t write_start = tb.cycle;
  for (;;) {
    step();
    const ApbDriver::Op* op = tb.apb_driver.result(handle);
    if (tb.stop) return;
    if (op && op->done) break;
    if (tb.cycle - write_start > 64) {
      Log::get().error("scrub_full_slots: APB write of CTRL did not complete in 64 cycles");
      return;
    }
  }
  const uint64_t enabled = tb.cycle;
  client_totals(&reads_before, &writes_before);
  uint64_t host_before = tb.host.requests_done;
  uint64_t ar_valid_before = 0, ar_stall_before = 0;
  for (auto& c : tb.client) {
    ar_valid_before += c->ar_valid_cycles;
    ar_stall_before += c->ar_stall_cycles;
  }
  // a cycle counts as loaded when a host request waits for a credit and some port's read waits on ARREADY
  uint64_t host_waiting = 0, ar_waiting = 0, stalls_so_far = ar_stall_before;
  while (!tb.stop && tb.cycle < enabled + bound) {
    step();
    if (tb.host.requests_waiting() > 0) host_waiting++;
    uint64_t stalls = 0;
    for (auto& c : tb.client) stalls += c->ar_stall_cycles;
    if (stalls > stalls_so_far) ar_waiting++;
    stalls_so_far = stalls;
    if ((tb.cycle - enabled) % kPoll == 0) {
      for (auto& t : targets) {
        if (t.restored_at == 0 && tb.tag_row(slice, t.set)[t.way] == t.word) t.restored_at = tb.cycle - enabled;
      }
    }
  }
  if (tb.stop) return;
  for (auto& t : targets) {
    if (t.restored_at == 0 && tb.tag_row(slice, t.set)[t.way] == t.word) t.restored_at = tb.cycle - enabled;
  }
  uint64_t reads_after = 0, writes_after = 0;
  client_totals(&reads_after, &writes_after);
  uint64_t ar_valid = 0, ar_stall = 0;
  for (auto& c : tb.client) {
    ar_valid += c->ar_valid_cycles;
    ar_stall += c->ar_stall_cycles;
  }
  double window = static_cast<double>(bound);
  double reads_rate = static_cast<double>(reads_after - reads_before) / window;
  double writes_rate = static_cast<double>(writes_after - writes_before) / window;
  double host_rate = static_cast<double>(tb.host.requests_done - host_before) / window;
  std::printf("scrub_full_slots: slice %d over %llu cycles: %.3f client reads, %.3f client writes and %.3f host "
              "requests completed per cycle (%.3f in all); a host request waited for a credit in %.1f%% of cycles "
              "and a read waited on ARREADY in %.1f%%, ARVALID stalled in %.1f%% of port cycles\n",
              slice, ull(bound), reads_rate, writes_rate, host_rate, reads_rate + writes_rate + host_rate,
              100.0 * static_cast<double>(host_waiting) / window, 100.0 * static_cast<double>(ar_waiting) / window,
              100.0 * static_cast<double>(ar_stall - ar_stall_before) /
                  std::max(1.0, static_cast<double>(ar_valid - ar_valid_before)));
  if (host_waiting < bound * 95 / 100 || ar_waiting < bound * 95 / 100) {
    Log::get().error("scrub_full_slots: invalid load, a host request waited in %llu and a read in %llu of %llu cycles, "
                     "below 95%%",
                     ull(host_waiting), ull(ar_waiting), ull(bound));
  }

  // RESULTS
  uint64_t last = 0;
  int missing = 0;
  for (const auto& t : targets) {
    if (t.restored_at == 0) {
      missing++;
      Log::get().error("scrub_full_slots: slice %d set %llu way %d not corrected %llu cycles after the scrub was "
                       "enabled at interval %u",
                       slice, ull(t.set), t.way, ull(bound), kInterval);
      continue;
    }
    last = std::max(last, t.restored_at);
  }
  std::printf("scrub_full_slots: interval %u, bound %llu cycles: %d of %d entries corrected, the last by cycle %llu\n",
              kInterval, ull(bound), kTargets - missing, kTargets, ull(last));

  // DRAIN
  uint64_t drain_start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    for (int a = 0; a < kNumAgents; a++) {
      for (uint64_t line : tb.host.held_lines(a)) {
        if (!tb.host.busy(a, line)) tb.host.evict(a, line, true);
      }
    }
    tb.step();
    if (tb.cycle - drain_start > 40000) {
      Log::get().error("scrub_full_slots: traffic still outstanding 40000 cycles after the load stopped");
      tb.stop = true;
    }
  }
  if (tb.stop || Log::get().errors > 0) return;
  set_scrub(tb, false, 1024);
  uint32_t count = err_count(tb, IA_LLC_ERR_TAG_CORR);
  if (count != static_cast<uint32_t>(kTargets)) {
    Log::get().error("scrub_full_slots: ErrTagCorr reads %u after %d flips", count, kTargets);
  }
}

const TestTable kTests = {
    {"scrub_full_slots", test_scrub_full_slots},
};

}  // namespace
}  // namespace ia
