#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// APB TIMING
// Cycles of one transfer as the pins showed them: the setup phase and the last cycle of the access phase.
struct ApbWindow {
  uint64_t setup = 0;
  uint64_t end = 0;
  uint64_t waits = 0;
  uint32_t rdata = 0;
  bool slverr = false;
};

ApbWindow timed_apb(Tb& tb, bool write, uint16_t addr, uint32_t wdata) {
  ApbWindow window;
  uint64_t waits = tb.apb_driver.wait_states;
  window.setup = tb.cycle + 1;
  tb.apb(write, addr, wdata, &window.rdata, &window.slverr);
  window.end = tb.cycle - 1;
  window.waits = tb.apb_driver.wait_states - waits;
  return window;
}

// HIT TRAFFIC OF ONE PARTITION
// Every port reads resident lines of the partition, one line a burst, so each burst is one hit event.
constexpr int kHitPart = 5;
constexpr int kHitLines = 64;
constexpr uint64_t kHitBase = 0x3000000 >> 6;

int direct_user(int part) { return (1 << kUserDirectBit) | part; }

bool place_hit_lines(Tb& tb, std::vector<uint64_t>* lines) {
  for (int n = 0; n < kHitLines; n++) lines->push_back(kHitBase + static_cast<uint64_t>(n) * 5);
  for (int n = 0; n < kHitLines; n++) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(true, (*lines)[n], n & 7, direct_user(kHitPart)));
  }
  tb.drain(50000);
  tb.steps(50);
  for (auto& c : tb.client) {
    c->record_reads = true;
    c->completed_reads.clear();
  }
  return !tb.stop;
}

void keep_reading(Tb& tb, const std::vector<uint64_t>& lines) {
  for (int p = 0; p < kNumPorts; p++) {
    while (tb.client[p]->pending() < 6) {
      uint64_t line = lines[tb.rng.below(lines.size())];
      tb.client[p]->push(tb.traffic.full_line(false, line, static_cast<int>(tb.rng.below(4)), direct_user(kHitPart)));
    }
  }
}

std::vector<AxiClient::ReadRecord> all_reads(Tb& tb) {
  std::vector<AxiClient::ReadRecord> reads;
  for (auto& c : tb.client) reads.insert(reads.end(), c->completed_reads.begin(), c->completed_reads.end());
  return reads;
}

// TESTS
// Reads of CNT_LO[HIT] of a partition that hits on every port, so its row is written back every other cycle and
// many reads meet the write-back of their own row. Each read must take one or two wait states and return a count
// between the reads that had their data before its setup phase and those whose AR came before the last two cycles
// of its access phase, since a slice counts a line access when it looks the line up, after the AR and before the
// data. CNT_HI reads zero for these small counts. Then CNT_CLEAR is written at random times under the same load, and
// after the last clear the count holds the reads whose AR came after it and none that had their data before it.
// The partition sees no miss after the first clear.
void test_cov_counter_busy(Tb& tb) {
  if (!bring_up(tb)) return;
  std::vector<uint64_t> lines;
  if (!place_hit_lines(tb, &lines)) return;
  tb.apb_write(IA_LLC_CNT_CLEAR_OFFSET, 1);
  uint64_t quiet = read_counter(tb, kCountHit, kHitPart);
  if (quiet != 0) Log::get().error("cov_counter_busy: HIT[%d] reads %llu on an idle block after a clear", kHitPart, ull(quiet));

  // reads under load
  struct Sample {
    ApbWindow window;
    uint32_t high;
  };
  std::vector<Sample> samples;
  constexpr int kReads = 150;
  int two_waits = 0;
  uint16_t lo = static_cast<uint16_t>(IA_LLC_CNT_LO_OFFSET(kCountHit, kHitPart));
  uint16_t hi = static_cast<uint16_t>(IA_LLC_CNT_HI_OFFSET(kCountHit, kHitPart));
  tb.cycle_hook = [&lines](Tb& t) { keep_reading(t, lines); };
  tb.steps(200);
  for (int n = 0; n < kReads && !tb.stop; n++) {
    ApbWindow window = timed_apb(tb, false, lo, 0);
    ApbWindow high = timed_apb(tb, false, hi, 0);
    samples.push_back({window, high.rdata});
    if (window.waits < 1 || window.waits > 2 || window.slverr) {
      Log::get().error("cov_counter_busy: CNT_LO read %d took %llu wait states (PSLVERR %d), expected one or two", n,
                       ull(window.waits), window.slverr);
    }
    if (window.waits == 2) two_waits++;
    tb.steps(tb.rng.below(3));
  }

  // clears under load
  constexpr int kClears = 24;
  ApbWindow last_clear;
  for (int n = 0; n < kClears && !tb.stop; n++) {
    tb.steps(20 + tb.rng.below(7));
    last_clear = timed_apb(tb, true, IA_LLC_CNT_CLEAR_OFFSET, 1);
    if (last_clear.waits != 0 || last_clear.slverr) {
      Log::get().error("cov_counter_busy: CNT_CLEAR write took %llu wait states (PSLVERR %d)", ull(last_clear.waits),
                       last_clear.slverr);
    }
  }
  tb.steps(300);
  tb.cycle_hook = nullptr;
  tb.drain(50000);
  tb.steps(50);
  if (tb.stop) return;

  std::vector<AxiClient::ReadRecord> reads = all_reads(tb);
  tb.keep_going = true;
  for (size_t n = 0; n < samples.size(); n++) {
    const Sample& s = samples[n];
    uint64_t low = 0, high = 0;
    for (const auto& r : reads) {
      if (r.last_cycle < s.window.setup) low++;
      if (r.ar_cycle + 2 < s.window.end) high++;
    }
    if (s.window.rdata < low || s.window.rdata > high || s.high != 0) {
      Log::get().error("cov_counter_busy: CNT_LO read %zu (setup cycle %llu, access phase to %llu) returned %u and "
                       "CNT_HI %u, expected between %llu and %llu with CNT_HI 0",
                       n, ull(s.window.setup), ull(s.window.end), s.window.rdata, s.high, ull(low), ull(high));
    }
  }

  uint64_t after = 0, unfinished = 0;
  for (const auto& r : reads) {
    if (r.ar_cycle >= last_clear.end) after++;
    if (r.last_cycle >= last_clear.end) unfinished++;
  }
  uint64_t hits = read_counter(tb, kCountHit, kHitPart);
  uint64_t misses = read_counter(tb, kCountMiss, kHitPart);
  if (hits < after || hits > unfinished) {
    Log::get().error("cov_counter_busy: HIT[%d] reads %llu after the last clear (access phase at cycle %llu), expected "
                     "between %llu reads with AR after it and %llu without data before it",
                     kHitPart, ull(hits), ull(last_clear.end), ull(after), ull(unfinished));
  }
  if (misses != 0) Log::get().error("cov_counter_busy: MISS[%d] reads %llu for reads of resident lines", kHitPart, ull(misses));
  if (two_waits > 0) {
    tb.cover.hit("counter.read_two_waits");
  } else {
    Log::get().error("cov_counter_busy: no CNT_LO read met the write-back of its row and took two wait states");
  }
  std::printf("cov_counter_busy: %zu CNT_LO reads under load, %d with two wait states, %zu line reads, %llu hits "
              "counted after the last of %d clears (bounds %llu to %llu)\n",
              samples.size(), two_waits, reads.size(), ull(hits), kClears, ull(after), ull(unfinished));
}

// MAINTENANCE DONE AND A CLEAR OF IT
// CLEAN operations on an idle block, with MAINT_STATUS.DONE written to clear it back to back from the start, and
// the DONE interrupt enabled so that irq_o shows DONE in every cycle. The operation ends when DONE is set, so a
// clear whose access phase ends as the operation completes must leave DONE set, and a clear after that must lower
// it. Every other operation waits one cycle after its start before the first clear, so that the clears of one of
// the two kinds of operation meet the completion.
void test_cov_maint_done_clear(Tb& tb) {
  if (!bring_up(tb)) return;
  std::vector<int> irq;  // irq_o by cycle
  tb.cycle_hook = [&irq](Tb& t) {
    if (irq.size() < t.cycle) irq.resize(t.cycle, 0);
    irq[t.cycle - 1] = t.irq_level();
  };
  auto level = [&irq](uint64_t cycle) { return cycle < irq.size() && irq[cycle]; };
  tb.apb_write(IA_LLC_MAINT_IRQ_EN_OFFSET, IA_LLC_MAINT_IRQ_EN_DONE_MASK);
  tb.apb_write(IA_LLC_MAINT_FIRST_LO_OFFSET, 0);
  tb.apb_write(IA_LLC_MAINT_FIRST_HI_OFFSET, 0);
  tb.apb_write(IA_LLC_MAINT_LAST_LO_OFFSET, 0x40u * 63u);
  tb.apb_write(IA_LLC_MAINT_LAST_HI_OFFSET, 0);

  constexpr int kOperations = 8;
  const uint64_t limit = 2 * static_cast<uint64_t>(tb.build.sets_per_slice) + 64 + 200;
  int meets = 0;
  for (int op = 0; op < kOperations && !tb.stop; op++) {
    uint32_t ctrl = (IA_LLC_MAINT_OP_CLEAN << IA_LLC_MAINT_CTRL_OP_SHIFT) | IA_LLC_MAINT_CTRL_START_MASK;
    ApbWindow start = timed_apb(tb, true, IA_LLC_MAINT_CTRL_OFFSET, ctrl);
    tb.steps(static_cast<uint64_t>(op & 1));
    std::vector<uint64_t> clears;
    uint64_t rise = 0;
    while (!tb.stop && tb.cycle - start.end < limit) {
      ApbWindow clear = timed_apb(tb, true, IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK);
      clears.push_back(clear.end);
      for (uint64_t c = start.end + 1; c <= clear.end && !rise; c++) {
        if (level(c)) rise = c;
      }
      if (rise) break;
    }
    tb.steps(4);
    if (!rise) {
      Log::get().error("cov_maint_done_clear: operation %d did not raise DONE within %llu cycles", op, ull(limit));
      break;
    }
    // the clears around the completion
    bool met = std::find(clears.begin(), clears.end(), rise - 1) != clears.end();
    uint64_t next_clear = 0;
    for (uint64_t c : clears) {
      if (c >= rise) {
        next_clear = c;
        break;
      }
    }
    if (met) {
      meets++;
      if (!level(rise)) {
        Log::get().error("cov_maint_done_clear: operation %d completed as a clear ended at cycle %llu and DONE was lost",
                         op, ull(rise - 1));
      }
    }
    for (uint64_t c = rise; c < tb.cycle - 1; c++) {
      bool want = next_clear == 0 || c <= next_clear;
      if (level(c) != want) {
        Log::get().error("cov_maint_done_clear: operation %d set DONE at cycle %llu and the next clear ended at %llu, "
                         "but irq_o was %d at cycle %llu",
                         op, ull(rise), ull(next_clear), level(c), ull(c));
        break;
      }
    }
    uint32_t status = tb.apb_read(IA_LLC_MAINT_STATUS_OFFSET);
    bool done = status & IA_LLC_MAINT_STATUS_DONE_MASK;
    if ((status & IA_LLC_MAINT_STATUS_BUSY_MASK) || done != (next_clear == 0)) {
      Log::get().error("cov_maint_done_clear: MAINT_STATUS reads %08x after operation %d, expected BUSY clear and DONE "
                       "%d",
                       status, op, next_clear == 0);
    }
    if (done) tb.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK);
    tb.steps(2);
    if (tb.irq_level()) Log::get().error("cov_maint_done_clear: irq_o high after DONE was cleared");
  }
  tb.cycle_hook = nullptr;
  if (meets > 0) {
    tb.cover.hit("maint.done_meets_clear");
  } else if (!tb.stop) {
    Log::get().error("cov_maint_done_clear: no clear of DONE ended as an operation completed");
  }
  std::printf("cov_maint_done_clear: %d operations, %d completed as a clear of DONE ended\n", kOperations, meets);
}

// READ QUEUE AT ITS LIMIT
// Port 0 holds RREADY low while it issues two-beat reads of one line each, so every line takes a reorder slot and
// the port stops taking AR once its slots are full. The reads then complete in order with the data the golden model
// holds once R is taken again. Lines of every slice are read, written first by other ports.
void test_cov_read_queue_full(Tb& tb) {
  if (!bring_up(tb)) return;
  constexpr int kReads = 80;
  constexpr uint64_t kBase = 0x5000000 >> 6;
  for (int n = 0; n < kReads; n++) tb.client[1 + n % 7]->push(tb.traffic.full_line(true, kBase + n * 3, n & 7));
  tb.drain(50000);
  if (tb.stop) return;

  AxiClient& port = *tb.client[0];
  port.max_reads = kReads + 8;
  port.p_r_ready = 0.0;
  port.record_reads = true;
  port.completed_reads.clear();
  for (int n = 0; n < kReads; n++) port.push(tb.traffic.full_line(false, kBase + n * 3, n & 3));
  // AR stops once the slots are full; count the bursts taken until then
  uint64_t last_change = tb.cycle;
  uint64_t taken = 0;
  while (!tb.stop && tb.cycle - last_change < 400) {
    tb.step();
    uint64_t shown = port.ar_valid_cycles - port.ar_stall_cycles;
    if (shown != taken) {
      taken = shown;
      last_change = tb.cycle;
    }
  }
  if (port.r_beats != 0 || port.reads_done != 0) {
    Log::get().error("cov_read_queue_full: %llu R beats taken while RREADY was low", ull(port.r_beats));
  }
  port.p_r_ready = 1.0;
  tb.drain(50000);
  if (tb.stop) return;
  if (port.completed_reads.size() != static_cast<size_t>(kReads)) {
    Log::get().error("cov_read_queue_full: %zu of %d reads completed", port.completed_reads.size(), kReads);
  }
  if (taken >= static_cast<uint64_t>(kReads)) {
    Log::get().error("cov_read_queue_full: all %llu reads were taken while R was held, so the slots never filled",
                     ull(taken));
  }
  std::printf("cov_read_queue_full: %llu of %d reads taken at AR while RREADY was low\n", ull(taken), kReads);
}


// HOST REQUEST CLAIMING ITS PARTITION'S BUSY LINE
// The agent's partition is at its maximum of one line, and all eight ports write that line, so a RdShared of
// another line of its set finds no usable way while a write holds it and claims the line's way. A client write
// that then passes the line must wait for the claim. Each round uses its own set, partition and phase of the
// request against the writes. The request must be granted within the limit, replacing its partition's own line
// with no quota override counted, and the host inclusion and directory checks run throughout. The written line
// is read back at the end of each round.
void test_cov_claim_wait(Tb& tb) {
  if (!bring_up(tb)) return;
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("cov_claim_wait: host link or credits not up");
    return;
  }
  attach_host_checks(tb);
  constexpr int kRounds = 6;
  constexpr int kStreamPart = 20;
  constexpr int kSlice = 1;
  constexpr uint64_t kGrantLimit = 5000;
  uint64_t longest = 0;
  for (int round = 0; round < kRounds && !tb.stop; round++) {
    const int part = 9 + round;
    const uint64_t set = 40 + static_cast<uint64_t>(round) * 3;
    tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(0)), static_cast<uint32_t>(part));
    write_quota(tb, part, 0, 1);
    auto lines = set_lines(tb, kSlice, set, 2, 0x6600);
    const uint64_t own = lines[0];
    const uint64_t asked = lines[1];
    write_line(tb, 0, own, (1 << kUserDirectBit) | part);
    tb.steps(100);
    uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
    if (occ != 1) {
      Log::get().error("cov_claim_wait: OCC[%d] reads %u before round %d, expected 1", part, occ, round);
      return;
    }

    auto stream = [&]() {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < 4) {
          tb.client[p]->push(tb.traffic.full_line(true, own, p, (1 << kUserDirectBit) | kStreamPart));
        }
      }
    };
    for (int i = 0; i < 200 + round && !tb.stop; i++) {
      stream();
      tb.step();
    }
    uint64_t overrides = read_quota_override(tb);
    uint64_t asked_at = tb.cycle;
    uint64_t granted = 0;
    if (!tb.host.read_shared(0, asked)) {
      Log::get().error("cov_claim_wait: the host model refused the RdShared of round %d", round);
      return;
    }
    while (!tb.stop && tb.cycle - asked_at < kGrantLimit) {
      stream();
      tb.step();
      if (tb.host.state(0, asked) == HostState::kS) {
        granted = tb.cycle - asked_at;
        break;
      }
    }
    if (granted == 0) {
      Log::get().error("cov_claim_wait: round %d: the RdShared at the maximum was not granted in %llu cycles", round,
                       ull(kGrantLimit));
      return;
    }
    longest = std::max(longest, granted);
    uint64_t settle_start = tb.cycle;
    while (!tb.stop && !(tb.idle() && tb.host.idle())) {
      tb.step();
      if (tb.cycle - settle_start > 50000) {
        Log::get().error("cov_claim_wait: round %d: traffic still outstanding after 50,000 cycles", round);
        return;
      }
    }
    tb.steps(100);
    if (read_quota_override(tb) != overrides) {
      Log::get().error("cov_claim_wait: round %d: the request replaced its partition's own line but counted an "
                       "override",
                       round);
    }
    read_line(tb, 2, own);
  }
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  compare_recount(tb, "cov_claim_wait");
  std::printf("cov_claim_wait: %d requests at the maximum granted, the longest after %llu cycles\n", kRounds,
              ull(longest));
}

const TestTable kTests = {
    {"cov_counter_busy", test_cov_counter_busy},
    {"cov_maint_done_clear", test_cov_maint_done_clear},
    {"cov_read_queue_full", test_cov_read_queue_full},
    {"cov_claim_wait", test_cov_claim_wait},
};

}  // namespace
}  // namespace ia
