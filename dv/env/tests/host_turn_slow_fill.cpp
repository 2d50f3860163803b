#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <utility>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// CASE
// Line L of slice 1 is resident and agent 2 holds it modified, while agents 4 to 7 hold 48 other lines of the slice
// modified. From the round's cycle 0 the slice's memory port answers reads 500 to 520 cycles after AR, and ports 2 to
// 7 read 43 missing lines of set X, so the slow fills take the slice's tracker and the rest of the reads wait for
// entries. Agent 0 sends RdShared of L at cycle 100, agent 2 answers the BISnpData 40 cycles after it, and port 0
// reads L in the meantime, so the read waits through agent 0's grant, which begins a turn of L. In the cycle after
// agent 0's GO data, agent 1 sends RdOwn of L and stores into its copy once granted. From cycle 100 agents 4 to 7
// give up one of their lines with DirtyEvict every 8 cycles. A read hit of a line held only in S needs no tracker
// entry, buffer or hold entry, so the turn's bound of Slice actions holds for it whatever the fills do: the read
// starts within G + S + W + 60 cycles of agent 0's grant, returns agent 0's GO data, and agent 1 is granted after it.
constexpr const char* kName = "host_turn_slow_fill";
constexpr int kRounds = 3;
constexpr int kSlice = 1;
constexpr uint64_t kSetL = 20;     // L of round r in set kSetL + r
constexpr uint64_t kSetX = 40;     // X of round r is set kSetX + r
constexpr uint64_t kSetHeld = 64;  // the held lines in sets 64 to 111
constexpr uint64_t kTagL = 0x6000;
constexpr uint64_t kTagX = 0x6100;
constexpr uint64_t kTagHeld = 0x6400;
constexpr int kUser = (1 << kUserDirectBit) | 3;  // partition 3
constexpr int kReads = 43;
constexpr int kFirstReadPort = 2;
constexpr int kReadPorts = 6;
constexpr int kHeldAgents = 4;
constexpr int kFirstHeldAgent = 4;
constexpr int kHeldLines = 48;
constexpr int kReader = 0;  // port of the read of L
constexpr int kAsker = 0;
constexpr int kOwner = 2;
constexpr int kNext = 1;
constexpr uint64_t kAskAt = 100;
constexpr uint64_t kEvictFrom = 100;
constexpr uint64_t kEvictEvery = 8;
constexpr int kSlowRead = 500;
constexpr int kSlowSpread = 20;
constexpr std::pair<int, int> kOwnerAnswer = {40, 40};
constexpr uint64_t kRoundLimit = 4000;
constexpr uint64_t kSetupLimit = 20000;

// START BOUND
// Slice actions: the oldest waiting client access of the line starts within G + S + W + 60 cycles of the grant that
// began the turn, with G from that grant's GO to its GOAck at the port. The granting pass comes 4 cycles or more
// ahead of its GO at the port, so counting from the GO only loosens the bound. S and W are zero, because no agent
// owns L after agent 0's grant, so the read sends no back-invalidate and no answer returns data to be written.
constexpr uint64_t kTurnStart = 60;
// From its start the read still has to reach the port, a stretch the specification gives no figure of its own. The
// hit target of Performance targets (first read-data beat within 14 cycles of the AR handshake, idle block) covers
// it together with the front end and the slice's first stages, so we take 14. The block is not idle here, but nothing
// else uses port 0's R channel or the slice's read data then: the fills' data comes 500 cycles after their AR, and
// agent 1's grant must first invalidate agent 0 after the read starts.
constexpr uint64_t kHitPath = kHitLatencyTarget;

struct Grant {
  int agent;
  uint64_t go;
};

struct Round {
  uint64_t zero = 0;
  uint64_t line = 0;
  std::array<uint8_t, kLineBytes> owner_store{};  // agent 2's store
  std::array<uint8_t, kLineBytes> go_data{};      // data of agent 0's GO
  std::array<uint8_t, kLineBytes> next_store{};   // agent 1's store
  std::array<uint8_t, kLineBytes> read_data{};
  bool go_seen = false, next_stored = false, read_done = false;
  uint64_t snoop = 0, answer = 0;  // BISnpData to agent 2 and its answer at the pins
  uint64_t go = 0, ack = 0;        // agent 0
  uint64_t asked = 0, next_go = 0, inv = 0;  // agent 1's RdOwn and GO, the BISnpInv of L to agent 0
  uint64_t ar = 0, first_r = 0;
  size_t fills = 0;  // memory reads of the slice outstanding at agent 0's GO
  std::vector<Grant> grants;
};

const char* value_name(const Round& r) {
  if (r.read_data == r.owner_store) return "agent 2's store";
  if (r.read_data == r.next_store) return "agent 1's store";
  return "neither store";
}

void test_host_turn_slow_fill(Tb& tb) {
  if (!bring_up(tb)) return;
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 4;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;
  MemModel& memory = *tb.mem[kSlice];
  AxiClient& reader = *tb.client[kReader];

  std::vector<Round> rounds;
  tb.host.on_grant = [&](int agent, uint64_t line) {
    if (rounds.empty() || line != rounds.back().line) return;
    Round& r = rounds.back();
    r.grants.push_back({agent, tb.host.go_cycle(agent, line)});
    if (agent != kAsker || r.go_seen) return;
    r.go_seen = true;
    r.go = tb.host.go_cycle(agent, line);
    r.fills = memory.outstanding_reads();
    tb.host.copy_of(agent, line, &r.go_data);
    if (!tb.host.read_own(kNext, line)) Log::get().error("%s: agent %d could not ask for L", kName, kNext);
  };
  // The read of L leaves in the cycle after the BISnpData to agent 2, because the host model samples the pins
  // ahead of the clients' drive.
  tb.host.on_back_invalidate = [&](const HostMsg& snoop, uint64_t cycle) {
    if (rounds.empty() || snoop.line != rounds.back().line) return;
    Round& r = rounds.back();
    if (snoop.agent == kOwner && snoop.op == kSnpData && r.snoop == 0) {
      r.snoop = cycle;
      reader.push(tb.traffic.full_line(false, r.line, 0, kUser));
    }
    if (snoop.agent == kAsker && snoop.op == kSnpInv && r.go_seen && r.inv == 0) r.inv = cycle;
  };
  reader.on_done = [&](int, const AxiBurst& b, uint64_t) {
    if (rounds.empty() || b.write || (b.addr >> 6) != rounds.back().line) return;
    Round& r = rounds.back();
    r.read_done = true;
    r.ar = b.handshake_cycle;
    r.first_r = b.first_data_cycle;
    for (const auto& beat : reader.beats) {
      if ((beat.addr >> 6) != r.line) continue;
      std::copy(beat.data.begin(), beat.data.end(), r.read_data.begin() + 32 * ((beat.addr >> 5) & 1));
    }
  };

  auto run_until = [&](const std::function<bool()>& done, const char* what) {
    const uint64_t start = tb.cycle;
    while (!tb.stop && !done()) {
      if (tb.cycle - start > kSetupLimit) {
        Log::get().error("%s: %s not done after %llu cycles", kName, what, ull(kSetupLimit));
        return false;
      }
      tb.step();
    }
    return !tb.stop;
  };
  auto settled = [&]() { return tb.idle() && tb.host.idle(); };

  for (int index = 0; index < kRounds && !tb.stop; index++) {
    const uint64_t line = set_lines(tb, kSlice, kSetL + index, 1, kTagL)[0];
    const std::vector<uint64_t> misses = set_lines(tb, kSlice, kSetX + index, kReads, kTagX);
    std::vector<uint64_t> held;
    for (int i = 0; i < kHeldLines; i++) {
      held.push_back(set_lines(tb, kSlice, kSetHeld + i, 1, kTagHeld + index)[0]);
    }

    // SETUP
    write_line(tb, kReader, line, kUser);
    if (tb.stop) break;
    bool asked = tb.host.read_own(kOwner, line);
    for (int i = 0; i < kHeldLines; i++) asked = tb.host.read_own(kFirstHeldAgent + i % kHeldAgents, held[i]) && asked;
    if (!asked) {
      Log::get().error("%s: agents could not take their lines in round %d", kName, index + 1);
      break;
    }
    if (!run_until(settled, "setup grants")) break;
    bool stored = tb.host.store_line(kOwner, line);
    for (int i = 0; i < kHeldLines; i++) {
      stored = tb.host.store_line(kFirstHeldAgent + i % kHeldAgents, held[i]) && stored;
    }
    if (!stored) {
      Log::get().error("%s: agents could not store into their lines in round %d", kName, index + 1);
      break;
    }

    rounds.push_back({});
    Round& r = rounds.back();
    r.line = line;
    tb.host.copy_of(kOwner, line, &r.owner_store);
    memory.read_latency = kSlowRead;
    memory.read_jitter = kSlowSpread;
    tb.host.cfg.agent_snoop_data_delay[kOwner] = kOwnerAnswer;
    reader.record_beats = true;
    reader.beats.clear();

    // ROUND
    r.zero = tb.cycle;
    for (int i = 0; i < kReads; i++) {
      int port = kFirstReadPort + i % kReadPorts;
      tb.client[port]->push(tb.traffic.full_line(false, misses[i], (i / kReadPorts) & 3, kUser));
    }
    int evicted = 0;
    while (!tb.stop) {
      const uint64_t now = tb.cycle - r.zero;
      if (now == kAskAt && !tb.host.read_shared(kAsker, line)) {
        Log::get().error("%s: agent %d could not ask for L in round %d", kName, kAsker, index + 1);
      }
      if (now >= kEvictFrom && (now - kEvictFrom) % kEvictEvery == 0 && evicted < kHeldLines) {
        if (!tb.host.evict(kFirstHeldAgent + evicted % kHeldAgents, held[evicted])) {
          Log::get().error("%s: agent %d could not give up its line in round %d", kName,
                           kFirstHeldAgent + evicted % kHeldAgents, index + 1);
        }
        evicted++;
      }
      bool done = r.read_done && r.next_stored && evicted == kHeldLines && settled();
      if (done) break;
      if (now >= kRoundLimit) {
        Log::get().error("%s: round %d not done after %llu cycles (read of L %s, agent 1 %s)", kName, index + 1,
                         ull(kRoundLimit), r.read_done ? "done" : "open", r.next_stored ? "stored" : "not stored");
        break;
      }

      tb.step();

      // the pins, as the step left them
      if (r.snoop != 0 && r.answer == 0 && !tb.host.bi_outstanding(kOwner, line)) r.answer = tb.cycle;
      if (r.go_seen && r.ack == 0) r.ack = tb.host.goack_cycle(kAsker, line);
      if (r.go_seen && r.asked == 0) r.asked = tb.host.request_sent(kNext, line);
      if (r.next_go == 0 && tb.host.goack_cycle(kNext, line) != 0) r.next_go = tb.host.go_cycle(kNext, line);
      if (r.next_go != 0 && !r.next_stored && !tb.host.busy(kNext, line) &&
          tb.host.state(kNext, line) == HostState::kE) {
        r.next_stored = tb.host.store_line(kNext, line);
        tb.host.copy_of(kNext, line, &r.next_store);
      }
    }
    memory.read_latency = -1;
    memory.read_jitter = -1;
    tb.host.cfg.agent_snoop_data_delay[kOwner] = {};
    reader.record_beats = false;
    if (tb.stop || !r.read_done) break;

    // agents give up their copies, so the next round starts afresh
    for (int agent = 0; agent < kNumAgents; agent++) {
      if (tb.host.state(agent, line) != HostState::kI) tb.host.evict(agent, line);
    }
    if (!run_until(settled, "the round's drain")) break;
  }
  tb.host.on_grant = nullptr;
  tb.host.on_back_invalidate = nullptr;
  reader.on_done = nullptr;
  if (tb.stop) return;

  // DATA AND ERRORS
  // Checked ahead of the rounds' figures, because the testbench stops at its first error.
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (const Round& r : rounds) read_line(tb, kReader, r.line);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", kName, kind, count);
  }
  if (tb.stop) return;

  // ROUND FIGURES
  // Cycles are counted from the round's cycle 0, -1 where the event did not happen.
  for (size_t i = 0; i < rounds.size(); i++) {
    const Round& r = rounds[i];
    auto at = [&](uint64_t cycle) { return cycle == 0 ? -1LL : static_cast<long long>(cycle - r.zero); };
    const uint64_t g = r.ack > r.go ? r.ack - r.go : 0;
    const uint64_t bound = r.go + g + kTurnStart + kHitPath;
    // A grant whose GO leaves more than kHitPath cycles before the first R beat came while the read waited.
    int waited_through = 0;
    for (const Grant& grant : r.grants) waited_through += grant.go > r.ar && grant.go + kHitPath < r.first_r;
    std::printf("MEASURED %s round %zu BISnpData %lld answer %lld, read of L AR %lld first R %lld, agent 0 GO %lld "
                "GOAck %lld (G %llu), agent 1 RdOwn %lld GO %lld, BISnpInv to agent 0 %lld, fills outstanding at "
                "agent 0's GO %zu, start bound %lld (%lld to spare), grants of L while the read waited %d, read "
                "returned %s\n",
                kName, i + 1, at(r.snoop), at(r.answer), at(r.ar), at(r.first_r), at(r.go), at(r.ack), ull(g),
                at(r.asked), at(r.next_go), at(r.inv), r.fills, at(bound),
                static_cast<long long>(bound) - static_cast<long long>(r.first_r), waited_through, value_name(r));

    // the round as the case needs it
    if (!r.go_seen || r.ack == 0 || r.next_go == 0 || r.answer == 0 || r.ar == 0 || r.ar >= r.answer ||
        r.fills == 0 || r.owner_store == r.next_store) {
      Log::get().error("%s: invalid load in round %zu: the read of L must have its AR while agent 2's snoop is open "
                       "(AR %lld, answer %lld), slow fills outstanding at agent 0's GO (%zu) and agents 0 and 1 "
                       "granted with distinct stores",
                       kName, i + 1, at(r.ar), at(r.answer), r.fills);
      continue;
    }
    if (r.go_data != r.owner_store) {
      Log::get().error("%s: round %zu: agent 0's GO of L carries other data than agent 2's store", kName, i + 1);
    }
    if (r.read_data != r.go_data) {
      Log::get().error("%s: round %zu: the read of L (AR %lld, first R %lld) returned %s, expected agent 0's GO data "
                       "(agent 2's store), because agent 1 asked for L at %lld after the read had waited through "
                       "agent 0's grant",
                       kName, i + 1, at(r.ar), at(r.first_r), value_name(r), at(r.asked));
    }
    if (r.first_r > bound) {
      Log::get().error("%s: round %zu: the read of L had its first R beat at %lld, %llu cycles after agent 0's GO at "
                       "%lld, bound G + 60 + %llu = %llu with G %llu",
                       kName, i + 1, at(r.first_r), ull(r.first_r - r.go), at(r.go), ull(kHitPath),
                       ull(g + kTurnStart + kHitPath), ull(g));
    }
    if (waited_through > 1) {
      Log::get().error("%s: round %zu: %d grants of L reached the port between the read's AR at %lld and %llu cycles "
                       "before its first R beat at %lld, at most one while it waits",
                       kName, i + 1, waited_through, at(r.ar), ull(kHitPath), at(r.first_r));
    }
  }
  if (rounds.size() != static_cast<size_t>(kRounds)) {
    Log::get().error("%s: %zu of %d rounds ran", kName, rounds.size(), kRounds);
  }
}

const TestTable kTests = {
    {"host_turn_slow_fill", test_host_turn_slow_fill},
};

}  // namespace
}  // namespace ia
