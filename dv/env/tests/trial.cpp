#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

// The layout's trial block places slice 0 only, and the other slices never answer.
constexpr int kTrialSlice = 0;
constexpr uint64_t kLinkLimit = 2000;
constexpr uint64_t kDrainLimit = 5000;
constexpr int kSetWays = kNumWays + 4;  // full-line writes into one set, four more than it holds
constexpr uint32_t kAgentPart = 9;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// LINES
// Each line has a set of its own in slice 0, unless the test asks for a set.
class TrialLines {
 public:
  explicit TrialLines(const Tb& tb) : tb_(tb) {}

  uint64_t fresh() { return in_set(next_set_++ % static_cast<uint64_t>(tb_.build.sets_per_slice)); }

  uint64_t in_set(uint64_t set) {
    uint64_t line = la_of(next_tag_++, set, kTrialSlice, tb_.build.set_bits());
    if (slice_set(tb_, line).first != kTrialSlice) {
      Log::get().error("trial_smoke: line %09llx is not in slice %d", ull(line), kTrialSlice);
    }
    return line;
  }

 private:
  const Tb& tb_;
  uint64_t next_set_ = 3;
  uint64_t next_tag_ = 0x51;
};

uint32_t mem_reads(Tb& tb, uint64_t line) { return tb.store.line(line_addr(tb, line)).reads; }

uint32_t mem_writes(Tb& tb, uint64_t line) { return tb.store.line(line_addr(tb, line)).writes; }

AxiBurst narrow_write(Tb& tb, uint64_t addr, int id, int size, int len, int burst, double p_sparse) {
  AxiBurst b;
  b.write = true;
  b.id = id;
  b.addr = addr;
  b.size = size;
  b.len = len;
  b.burst = burst;
  tb.traffic.fill_write(b, p_sparse);
  return b;
}

AxiBurst as_read(AxiBurst b) {
  b.write = false;
  b.wdata.clear();
  b.wstrb.clear();
  return b;
}

bool wait_link(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < kLinkLimit) tb.step();
  if (!tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("trial_smoke: host link without its initial credits %llu cycles after the client ports were ready",
                     ull(kLinkLimit));
    tb.stop = true;
  }
  return !tb.stop;
}

bool settle(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > kDrainLimit) {
      tb.host.describe(stdout);
      Log::get().error("trial_smoke: traffic still outstanding %llu cycles after the last request", ull(kDrainLimit));
      tb.stop = true;
    }
  }
  // credits come back a few cycles after the last message
  tb.steps(20);
  return !tb.stop;
}

// TESTS
// Client reads and writes on all eight ports, stash writes on ports 0 and 1, host requests of three agents and a
// few register accesses, every line in slice 0 so that the trial block answers them all.
void test_trial_smoke(Tb& tb) {
  if (!bring_up(tb) || !wait_link(tb)) return;
  TrialLines lines(tb);

  // REGISTERS
  uint32_t id = tb.apb_read(IA_LLC_ID_OFFSET);
  if (id != IA_LLC_ID_VALUE) Log::get().error("trial_smoke: ID reads %08x, expected %08x", id, IA_LLC_ID_VALUE);
  std::printf("trial_smoke: STATUS reads %08x\n", tb.apb_read(IA_LLC_STATUS_OFFSET));
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(2)), kAgentPart);
  uint32_t part = tb.apb_read(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(2))) & IA_LLC_AGENT_PART_MASK;
  if (part != kAgentPart) Log::get().error("trial_smoke: AGENT_PART[2] reads %u after a write of %u", part, kAgentPart);

  // READ MISSES AND HITS
  // One miss per port, then each line read again from another port, which must not reach memory.
  std::array<uint64_t, kNumPorts> filled{};
  for (int p = 0; p < kNumPorts; p++) {
    filled[p] = lines.fresh();
    tb.client[p]->push(tb.traffic.full_line(false, filled[p], p));
  }
  if (!settle(tb)) return;
  std::array<uint32_t, kNumPorts> reads_after_miss{};
  for (int p = 0; p < kNumPorts; p++) {
    reads_after_miss[p] = mem_reads(tb, filled[p]);
    if (reads_after_miss[p] != 1) {
      Log::get().error("trial_smoke: read miss of line %09llx on port %d made %u memory reads, expected 1",
                       ull(filled[p]), p, reads_after_miss[p]);
    }
  }
  for (int p = 0; p < kNumPorts; p++) tb.client[(p + 3) % kNumPorts]->push(tb.traffic.full_line(false, filled[p], 16 + p));
  if (!settle(tb)) return;
  for (int p = 0; p < kNumPorts; p++) {
    if (mem_reads(tb, filled[p]) != reads_after_miss[p]) {
      Log::get().error("trial_smoke: read hit of line %09llx went to memory", ull(filled[p]));
    }
  }

  // PARTIAL WRITES
  // Narrow and sparse writes into the resident lines, then read back whole, as a WRAP and as a FIXED burst.
  for (int p = 0; p < kNumPorts; p++) {
    uint64_t base = line_addr(tb, filled[p]);
    tb.client[p]->push(narrow_write(tb, base + 3 + static_cast<uint64_t>(p), 32 + p, 2, 9, kIncr, 0.0));
  }
  if (!settle(tb)) return;
  for (int p = 0; p < kNumPorts; p++) {
    uint64_t base = line_addr(tb, filled[p]);
    tb.client[(p + 1) % kNumPorts]->push(tb.traffic.full_line(false, filled[p], 48 + p));
    AxiBurst wrap;
    wrap.id = 64 + p;
    wrap.addr = base + 0x20;
    wrap.size = 4;
    wrap.len = 3;
    wrap.burst = kWrap;
    tb.client[(p + 2) % kNumPorts]->push(wrap);
  }
  if (!settle(tb)) return;
  AxiBurst fixed = narrow_write(tb, line_addr(tb, filled[6]) + 0x18, 80, 3, 3, kFixed, 0.0);
  tb.client[6]->push(fixed);
  if (!settle(tb)) return;
  tb.client[2]->push(as_read(fixed));
  if (!settle(tb)) return;

  // Sparse writes to lines that are not resident merge with memory data.
  std::array<uint64_t, kNumPorts> merged{};
  for (int p = 0; p < kNumPorts; p++) {
    merged[p] = lines.fresh();
    tb.client[p]->push(narrow_write(tb, line_addr(tb, merged[p]) + 8, 96 + p, 5, 1, kIncr, 1.0));
  }
  if (!settle(tb)) return;
  for (int p = 0; p < kNumPorts; p++) tb.client[(p + 5) % kNumPorts]->push(tb.traffic.full_line(false, merged[p], 112 + p));
  if (!settle(tb)) return;

  // FULL-LINE WRITES
  std::array<uint64_t, kNumPorts> written{};
  for (int p = 0; p < kNumPorts; p++) {
    written[p] = lines.fresh();
    tb.client[p]->push(tb.traffic.full_line(true, written[p], 128 + p));
  }
  if (!settle(tb)) return;
  for (int p = 0; p < kNumPorts; p++) tb.client[(p + 4) % kNumPorts]->push(tb.traffic.full_line(false, written[p], 144 + p));
  if (!settle(tb)) return;

  // STASH
  // Full-line stashes allocate without a memory read and are not written through, so the reads of cores on
  // ports 4 to 7 hit. A stash with one strobe clear is performed as a plain write.
  std::vector<uint64_t> stashed;
  for (int i = 0; i < 6; i++) {
    uint64_t line = lines.fresh();
    stashed.push_back(line);
    tb.client[i & 1]->push(tb.traffic.full_line(true, line, 160 + i, 1 << kUserStashBit));
  }
  uint64_t partial_stash = lines.fresh();
  AxiBurst partial = tb.traffic.full_line(true, partial_stash, 170, 1 << kUserStashBit);
  partial.wstrb[1] &= 0x7FFFFFFFU;
  tb.client[0]->push(partial);
  if (!settle(tb)) return;
  std::vector<uint32_t> stash_reads;
  for (uint64_t line : stashed) {
    stash_reads.push_back(mem_reads(tb, line));
    if (mem_reads(tb, line) != 0 || mem_writes(tb, line) != 0) {
      Log::get().error("trial_smoke: stash of line %09llx made %u memory reads and %u memory writes, expected none",
                       ull(line), mem_reads(tb, line), mem_writes(tb, line));
    }
  }
  for (size_t i = 0; i < stashed.size(); i++) {
    tb.client[4 + static_cast<int>(i % 4)]->push(tb.traffic.full_line(false, stashed[i], 176 + static_cast<int>(i)));
  }
  tb.client[7]->push(tb.traffic.full_line(false, partial_stash, 190));
  if (!settle(tb)) return;
  for (size_t i = 0; i < stashed.size(); i++) {
    if (mem_reads(tb, stashed[i]) != stash_reads[i]) {
      Log::get().error("trial_smoke: read of stashed line %09llx went to memory", ull(stashed[i]));
    }
  }
  if (tb.cover.count("client.stash") == 0) Log::get().error("trial_smoke: no stash write was issued");

  // HOST REQUESTS
  // RdShared of a dirty line, RdOwn of another, RdShared of a line that misses. The host model checks the GO data
  // against the golden memory and answers each GO with GOAck.
  uint64_t shared_line = written[0];
  uint64_t own_line = written[1];
  uint64_t host_miss = lines.fresh();
  uint64_t requests = tb.host.requests_done;
  if (!tb.host.read_shared(1, shared_line) || !tb.host.read_own(2, own_line) || !tb.host.read_shared(3, host_miss)) {
    Log::get().error("trial_smoke: the host model refused a request");
    return;
  }
  if (!settle(tb)) return;
  if (tb.host.requests_done != requests + 3) {
    Log::get().error("trial_smoke: %llu host requests granted, expected 3", ull(tb.host.requests_done - requests));
  }
  if (tb.host.state(1, shared_line) != HostState::kS || tb.host.state(2, own_line) != HostState::kE ||
      tb.host.state(3, host_miss) != HostState::kS) {
    Log::get().error("trial_smoke: host states after the grants are %d %d %d, expected S E S",
                     static_cast<int>(tb.host.state(1, shared_line)), static_cast<int>(tb.host.state(2, own_line)),
                     static_cast<int>(tb.host.state(3, host_miss)));
  }
  if (tb.host.goack_cycle(2, own_line) == 0) Log::get().error("trial_smoke: no GOAck left for the RdOwn");
  if (mem_reads(tb, host_miss) != 1) {
    Log::get().error("trial_smoke: host miss of line %09llx made %u memory reads, expected 1", ull(host_miss),
                     mem_reads(tb, host_miss));
  }

  // The owner stores the whole line and writes it back, and a client reads the agent's data. A client write to
  // the shared line back-invalidates its sharer.
  uint64_t writebacks = tb.host.writebacks_done;
  uint64_t snoops = tb.host.snoops_answered;
  if (!tb.host.store_line(2, own_line) || !tb.host.evict(2, own_line)) {
    Log::get().error("trial_smoke: the host model refused the store or the writeback");
    return;
  }
  if (!settle(tb)) return;
  if (tb.host.writebacks_done != writebacks + 1) {
    Log::get().error("trial_smoke: %llu WbCmp for one DirtyEvict", ull(tb.host.writebacks_done - writebacks));
  }
  tb.client[5]->push(tb.traffic.full_line(false, own_line, 200));
  tb.client[4]->push(tb.traffic.full_line(true, shared_line, 201));
  if (!settle(tb)) return;
  tb.client[6]->push(tb.traffic.full_line(false, shared_line, 202));
  if (!settle(tb)) return;
  if (tb.host.snoops_answered == snoops || tb.host.state(1, shared_line) != HostState::kI) {
    Log::get().error("trial_smoke: the client write did not back-invalidate the sharer of line %09llx (%llu answers)",
                     ull(shared_line), ull(tb.host.snoops_answered - snoops));
  }

  // EVICTIONS
  // More full-line writes into one set than it has ways, so dirty victims go to memory, and reads of all of
  // them, of which at least the evicted ones miss.
  uint64_t set = 200;
  std::vector<uint64_t> crowd;
  for (int i = 0; i < kSetWays; i++) crowd.push_back(lines.in_set(set));
  for (int i = 0; i < kSetWays; i++) tb.client[i % kNumPorts]->push(tb.traffic.full_line(true, crowd[i], 208 + i % 8));
  if (!settle(tb)) return;
  uint32_t crowd_writes = 0;
  std::vector<uint32_t> crowd_reads;
  for (uint64_t line : crowd) {
    crowd_writes += mem_writes(tb, line);
    crowd_reads.push_back(mem_reads(tb, line));
  }
  for (int i = 0; i < kSetWays; i++) {
    tb.client[(i + 2) % kNumPorts]->push(tb.traffic.full_line(false, crowd[i], 224 + i % 8));
  }
  if (!settle(tb)) return;
  uint32_t crowd_misses = 0;
  for (int i = 0; i < kSetWays; i++) crowd_misses += mem_reads(tb, crowd[i]) - crowd_reads[i];
  if (crowd_writes < kSetWays - kNumWays || crowd_misses < kSetWays - kNumWays) {
    Log::get().error("trial_smoke: %d lines written into one set of %d ways gave %u memory writes and %u read misses, "
                     "expected at least %d of each",
                     kSetWays, kNumWays, crowd_writes, crowd_misses, kSetWays - kNumWays);
  }

  // QUIET POINT
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  if (!tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("trial_smoke: host credits are not all back at the end");
  }
  uint32_t err_status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (err_status != 0 || tb.irq_level()) {
    Log::get().error("trial_smoke: ERR_STATUS reads %08x and irq_o is %d after clean traffic", err_status,
                     tb.irq_level());
  }
  for (int s = 0; s < kNumSlices; s++) {
    if (s != kTrialSlice && (tb.mem[s]->reads != 0 || tb.mem[s]->writes != 0)) {
      Log::get().error("trial_smoke: memory port %d made %llu reads and %llu writes for lines of slice %d", s,
                       ull(tb.mem[s]->reads), ull(tb.mem[s]->writes), kTrialSlice);
    }
  }
  uint64_t beats = 0, writes = 0;
  for (const auto& c : tb.client) {
    beats += c->r_beats;
    writes += c->writes_done;
  }
  std::printf("trial_smoke: %llu R beats, %llu writes, %llu memory reads, %llu memory writes, %llu host grants, "
              "%llu writebacks, %llu back-invalidates answered\n",
              ull(beats), ull(writes), ull(tb.mem[kTrialSlice]->reads), ull(tb.mem[kTrialSlice]->writes),
              ull(tb.host.requests_done), ull(tb.host.writebacks_done), ull(tb.host.snoops_answered));
}

const TestTable kTests = {
    {"trial_smoke", test_trial_smoke},
};

}  // namespace
}  // namespace ia
