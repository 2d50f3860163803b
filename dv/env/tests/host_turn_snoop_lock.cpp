#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <utility>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// CASE
// Line L of slice 1 is resident and agent 2 holds it modified, while agents 4 to 7 hold 48 other lines of the slice
// modified. From the round's cycle 0 the slice's memory port answers reads 500 to 520 cycles after AR, and ports 2 to
// 7 read missing lines of set X, so slow fills hold the slice's tracker entries. From cycle 100 agents 4 to 7 give up
// one of their lines with DirtyEvict every 8 cycles, and every 2 cycles from cycle 170 to 240. Agent 0 sends RdShared
// of L at cycle 100, agent 2 answers the BISnpData 40 cycles after it, and port 0 reads L in the cycle after that
// BISnpData, so the read waits through agent 0's grant. Right after agent 0's GO data agent 1 sends RdOwn of L, and
// agent 0 answers the BISnpInv 20 cycles after it. In the cycle after that BISnpInv port 1 reads L (or, in the write
// variant, writes the whole line), so the access waits through agent 1's grant, which begins a turn of L. Agent 1
// stores into its copy once its GOAck has left, and in the cycle after agent 1's GO agent 3 sends RdOwn of L, and
// stores into its copy once granted. Port 1's access must therefore take L from agent 1 (BISnpData for the read,
// BISnpInv for the write, each answered with agent 1's data 1 to 4 cycles later), and agent 1's data is written into
// the line before the access goes on. The turn's rules of Slice actions then hold: the access starts within
// G + S + W + 60 cycles of agent 1's grant, and agent 3 is granted only after it has started, so the read returns
// agent 1's store and the write's data is in agent 3's GO.
constexpr int kRounds = 3;
constexpr int kSlice = 1;
constexpr uint64_t kSetL = 20;     // L of round r in set kSetL + r
constexpr uint64_t kSetX = 40;     // X of round r is set kSetX + r
constexpr uint64_t kSetHeld = 64;  // the held lines in sets 64 to 111
constexpr uint64_t kTagL = 0x6000;
constexpr uint64_t kTagX = 0x6100;
constexpr uint64_t kTagHeld = 0x6400;
constexpr int kUser = (1 << kUserDirectBit) | 3;  // partition 3
// The read variant reads 43 lines of set X: 31 fills take the client entries of the slice's tracker (the last of its
// 32 entries is kept for host data) and the other reads wait in the slice for an entry. A client write takes a tracker
// entry at its start, even a full-line write that hits, and the bound of Slice actions assumes the resources that the
// access needs, so the write variant reads 30 lines and leaves one client entry free for the write of L.
constexpr int kReads = 43;
constexpr int kWriteVariantReads = 30;
constexpr int kFirstReadPort = 2;
constexpr int kReadPorts = 6;
constexpr int kHeldAgents = 4;
constexpr int kFirstHeldAgent = 4;
constexpr int kHeldLines = 48;
constexpr int kFirstPort = 0;   // port of the read of L that waits through agent 0's grant
constexpr int kSecondPort = 1;  // port of the access of L that waits through agent 1's grant
constexpr int kAsker = 0;
constexpr int kOwner = 2;
constexpr int kNext = 1;
constexpr int kLast = 3;
constexpr uint64_t kAskAt = 100;
constexpr uint64_t kEvictFrom = 100;
constexpr uint64_t kEvictEvery = 8;
constexpr uint64_t kBurstFrom = 170;  // from here to kBurstTo one DirtyEvict every kBurstEvery cycles
constexpr uint64_t kBurstTo = 240;
constexpr uint64_t kBurstEvery = 2;
constexpr int kSlowRead = 500;
constexpr int kSlowSpread = 20;
constexpr std::pair<int, int> kOwnerAnswer = {40, 40};  // agent 2's answer to BISnpData
constexpr std::pair<int, int> kAskerAnswer = {20, 20};  // agent 0's answer to BISnpInv
constexpr uint64_t kRoundLimit = 4000;
constexpr uint64_t kSetupLimit = 20000;

// START BOUND
// Slice actions: the oldest waiting client access of the line starts within G + S + W + 60 cycles of the grant that
// began the turn, with G from that grant's GO to its GOAck at the port, S from the access's back-invalidates to
// their last answer, and W from the pass of that answer to the end of the write of agent 1's data into the line.
// The granting pass comes 4 cycles or more ahead of its GO at the port, so counting from the GO only loosens the
// bound. We take S from the access's back-invalidate of L to agent 1 at the pins to the cycle its answer has left, so
// S holds the link's delays too. The pins do not show W, so we take it as zero, which makes the check tighter than
// the specification's.
constexpr uint64_t kTurnStart = 60;
// From its start the read still has to reach the port, a stretch the specification gives no figure of its own. The
// hit target of Performance targets (first read-data beat within 14 cycles of the AR handshake, idle block) covers
// it together with the front end and the slice's first stages, so we take 14, as host_turn_slow_fill does.
constexpr uint64_t kHitPath = kHitLatencyTarget;
// A write's start comes before its B (Ordering and outcomes: its order point lies before BVALID), but the
// specification gives no figure for the way from its start to its B. Ahead of each round of the write variant port 1
// writes L once more, a hit on an idle block with no agent holding L, and that write's AW to B, which contains the
// way from its start to its B, stands for that way.

struct Grant {
  int agent;
  uint64_t go;
};

struct Round {
  uint64_t zero = 0;
  uint64_t line = 0;
  std::array<uint8_t, kLineBytes> owner_store{};  // agent 2's store
  std::array<uint8_t, kLineBytes> go0_data{};     // data of agent 0's GO
  std::array<uint8_t, kLineBytes> go1_data{};     // data of agent 1's GO
  std::array<uint8_t, kLineBytes> next_store{};   // agent 1's store
  std::array<uint8_t, kLineBytes> go3_data{};     // data of agent 3's GO
  std::array<uint8_t, kLineBytes> last_store{};   // agent 3's store
  std::array<uint8_t, kLineBytes> write_data{};   // port 1's write
  std::array<uint8_t, kLineBytes> first_data{};   // port 0's read
  std::array<uint8_t, kLineBytes> second_data{};  // port 1's read
  bool go0_seen = false, go1_seen = false, go3_seen = false;
  bool next_stored = false, last_stored = false, last_asked = false;
  bool first_done = false, second_done = false;
  uint64_t snoop2 = 0, answer2 = 0;  // BISnpData to agent 2 and its answer at the pins
  uint64_t go0 = 0, ack0 = 0;
  uint64_t inv0 = 0, answer0 = 0;     // BISnpInv to agent 0 and its answer
  uint64_t asked1 = 0, go1 = 0, ack1 = 0;
  uint64_t asked3 = 0, go3 = 0, ack3 = 0;
  uint64_t snoop1 = 0, answer1 = 0;  // port 1's back-invalidate of L to agent 1 and its answer
  uint64_t snoop3 = 0;               // first BISnpData of L to agent 3
  bool snoop1_dirty = false;         // agent 1 gave its data with the answer
  uint64_t ar0 = 0, first_r0 = 0;    // port 0's read
  uint64_t a1 = 0, end1 = 0;         // port 1's AR or AW, and its first R beat or its B
  uint64_t path = 0;                 // write variant: AW to B of the idle write hit of L
  size_t fills = 0;                  // memory reads of the slice outstanding at agent 1's GO
  std::vector<Grant> grants;
};

const char* value_name(const Round& r, const std::array<uint8_t, kLineBytes>& data) {
  if (data == r.next_store) return "agent 1's store";
  if (data == r.last_store) return "agent 3's store";
  if (data == r.owner_store) return "agent 2's store";
  if (data == r.write_data) return "port 1's write";
  return "none of the stores";
}

void copy_line(const AxiBurst& b, std::array<uint8_t, kLineBytes>* out) {
  for (int beat = 0; beat < 2; beat++) std::copy(b.wdata[beat].begin(), b.wdata[beat].end(), out->begin() + 32 * beat);
}

void run_snoop_lock(Tb& tb, bool write, const char* name) {
  if (!bring_up(tb)) return;
  attach_host_checks(tb);
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 4;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;
  MemModel& memory = *tb.mem[kSlice];
  AxiClient& first = *tb.client[kFirstPort];
  AxiClient& second = *tb.client[kSecondPort];
  const int reads = write ? kWriteVariantReads : kReads;

  std::vector<Round> rounds;
  tb.host.on_grant = [&](int agent, uint64_t line) {
    if (rounds.empty() || line != rounds.back().line) return;
    Round& r = rounds.back();
    r.grants.push_back({agent, tb.host.go_cycle(agent, line)});
    if (agent == kAsker && !r.go0_seen) {
      r.go0_seen = true;
      r.go0 = tb.host.go_cycle(agent, line);
      tb.host.copy_of(agent, line, &r.go0_data);
      if (!tb.host.read_own(kNext, line)) Log::get().error("%s: agent %d could not ask for L", name, kNext);
    } else if (agent == kNext && !r.go1_seen) {
      r.go1_seen = true;
      r.go1 = tb.host.go_cycle(agent, line);
      r.fills = memory.outstanding_reads();
      tb.host.copy_of(agent, line, &r.go1_data);
    } else if (agent == kLast && !r.go3_seen) {
      r.go3_seen = true;
      r.go3 = tb.host.go_cycle(agent, line);
      tb.host.copy_of(agent, line, &r.go3_data);
    }
  };
  // A port's access leaves in the cycle after the back-invalidate, because the host model samples the pins ahead of
  // the clients' drive.
  tb.host.on_back_invalidate = [&](const HostMsg& snoop, uint64_t cycle) {
    if (rounds.empty() || snoop.line != rounds.back().line) return;
    Round& r = rounds.back();
    if (snoop.agent == kOwner && snoop.op == kSnpData && r.snoop2 == 0) {
      r.snoop2 = cycle;
      first.push(tb.traffic.full_line(false, r.line, 0, kUser));
    }
    if (snoop.agent == kAsker && snoop.op == kSnpInv && r.go0_seen && r.inv0 == 0) {
      r.inv0 = cycle;
      AxiBurst b = tb.traffic.full_line(write, r.line, 0, kUser);
      if (write) copy_line(b, &r.write_data);
      second.push(b);
    }
    // Port 1's access takes L from agent 1: BISnpData for the read, BISnpInv for the write. Agent 3's request sends
    // BISnpInv to agent 1 as well when it comes first, and then the write's order check below fails.
    if (snoop.agent == kNext && snoop.op == (write ? kSnpInv : kSnpData) && r.go1_seen && r.snoop1 == 0) {
      r.snoop1 = cycle;
    }
    // Only a client read of L sends BISnpData to agent 3, when agent 3 owns L.
    if (snoop.agent == kLast && snoop.op == kSnpData && r.snoop3 == 0) r.snoop3 = cycle;
  };
  tb.host.on_snoop = [&](int agent, uint64_t line, bool dirty) {
    if (rounds.empty() || line != rounds.back().line) return;
    Round& r = rounds.back();
    if (agent == kNext && r.snoop1 != 0 && r.answer1 == 0) r.snoop1_dirty = dirty;
  };
  first.on_done = [&](int, const AxiBurst& b, uint64_t) {
    if (rounds.empty() || b.write || (b.addr >> 6) != rounds.back().line) return;
    Round& r = rounds.back();
    r.first_done = true;
    r.ar0 = b.handshake_cycle;
    r.first_r0 = b.first_data_cycle;
  };
  const std::function<void(int, const AxiBurst&, uint64_t)> second_done = [&](int, const AxiBurst& b,
                                                                                uint64_t cycle) {
    if (rounds.empty() || b.write != write || (b.addr >> 6) != rounds.back().line) return;
    Round& r = rounds.back();
    r.second_done = true;
    r.a1 = b.handshake_cycle;
    r.end1 = write ? cycle : b.first_data_cycle;
  };
  second.on_done = second_done;

  auto run_until = [&](const std::function<bool()>& done, const char* what) {
    const uint64_t start = tb.cycle;
    while (!tb.stop && !done()) {
      if (tb.cycle - start > kSetupLimit) {
        Log::get().error("%s: %s not done after %llu cycles", name, what, ull(kSetupLimit));
        return false;
      }
      tb.step();
    }
    return !tb.stop;
  };
  auto settled = [&]() { return tb.idle() && tb.host.idle(); };
  auto take_beats = [](AxiClient& client, uint64_t line, std::array<uint8_t, kLineBytes>* out) {
    for (const auto& beat : client.beats) {
      if ((beat.addr >> 6) != line) continue;
      std::copy(beat.data.begin(), beat.data.end(), out->begin() + 32 * ((beat.addr >> 5) & 1));
    }
  };

  for (int index = 0; index < kRounds && !tb.stop; index++) {
    const uint64_t line = set_lines(tb, kSlice, kSetL + index, 1, kTagL)[0];
    const std::vector<uint64_t> misses = set_lines(tb, kSlice, kSetX + index, reads, kTagX);
    std::vector<uint64_t> held;
    for (int i = 0; i < kHeldLines; i++) {
      held.push_back(set_lines(tb, kSlice, kSetHeld + i, 1, kTagHeld + index)[0]);
    }

    // SETUP
    write_line(tb, kFirstPort, line, kUser);
    if (tb.stop) break;
    uint64_t path = 0;
    if (write) {
      // the idle write hit whose AW to B stands for the write's way from its start to its B
      uint64_t aw = 0, b = 0;
      second.on_done = [&](int, const AxiBurst& burst, uint64_t cycle) {
        aw = burst.handshake_cycle;
        b = cycle;
      };
      write_line(tb, kSecondPort, line, kUser);
      second.on_done = second_done;
      if (tb.stop) break;
      path = b > aw ? b - aw : 0;
    }
    bool asked = tb.host.read_own(kOwner, line);
    for (int i = 0; i < kHeldLines; i++) asked = tb.host.read_own(kFirstHeldAgent + i % kHeldAgents, held[i]) && asked;
    if (!asked) {
      Log::get().error("%s: agents could not take their lines in round %d", name, index + 1);
      break;
    }
    if (!run_until(settled, "setup grants")) break;
    bool stored = tb.host.store_line(kOwner, line);
    for (int i = 0; i < kHeldLines; i++) {
      stored = tb.host.store_line(kFirstHeldAgent + i % kHeldAgents, held[i]) && stored;
    }
    if (!stored) {
      Log::get().error("%s: agents could not store into their lines in round %d", name, index + 1);
      break;
    }

    rounds.push_back({});
    Round& r = rounds.back();
    r.line = line;
    r.path = path;
    tb.host.copy_of(kOwner, line, &r.owner_store);
    memory.read_latency = kSlowRead;
    memory.read_jitter = kSlowSpread;
    tb.host.cfg.agent_snoop_data_delay[kOwner] = kOwnerAnswer;
    tb.host.cfg.agent_answer_delay[kAsker] = kAskerAnswer;
    first.record_beats = true;
    first.beats.clear();
    second.record_beats = true;
    second.beats.clear();

    // ROUND
    r.zero = tb.cycle;
    for (int i = 0; i < reads; i++) {
      int port = kFirstReadPort + i % kReadPorts;
      tb.client[port]->push(tb.traffic.full_line(false, misses[i], (i / kReadPorts) & 3, kUser));
    }
    int evicted = 0;
    uint64_t next_evict = kEvictFrom;
    while (!tb.stop) {
      const uint64_t now = tb.cycle - r.zero;
      if (now == kAskAt && !tb.host.read_shared(kAsker, line)) {
        Log::get().error("%s: agent %d could not ask for L in round %d", name, kAsker, index + 1);
      }
      if (now == next_evict && evicted < kHeldLines) {
        if (!tb.host.evict(kFirstHeldAgent + evicted % kHeldAgents, held[evicted])) {
          Log::get().error("%s: agent %d could not give up its line in round %d", name,
                           kFirstHeldAgent + evicted % kHeldAgents, index + 1);
        }
        evicted++;
        const uint64_t step = now + kBurstEvery >= kBurstFrom && now + kBurstEvery <= kBurstTo ? kBurstEvery
                                                                                               : kEvictEvery;
        next_evict = now < kBurstFrom && now + step > kBurstFrom ? kBurstFrom : now + step;
      }
      bool done = r.first_done && r.second_done && r.next_stored && r.last_stored && evicted == kHeldLines &&
                  settled();
      if (done) break;
      if (now >= kRoundLimit) {
        Log::get().error("%s: round %d not done after %llu cycles (port 0's read %s, port 1's %s %s, agent 1 %s, "
                         "agent 3 %s)",
                         name, index + 1, ull(kRoundLimit), r.first_done ? "done" : "open", write ? "write" : "read",
                         r.second_done ? "done" : "open", r.next_stored ? "stored" : "not stored",
                         r.last_stored ? "stored" : "not stored");
        break;
      }

      tb.step();

      // the pins, as the step left them
      if (r.snoop2 != 0 && r.answer2 == 0 && !tb.host.bi_outstanding(kOwner, line)) r.answer2 = tb.cycle;
      if (r.inv0 != 0 && r.answer0 == 0 && !tb.host.bi_outstanding(kAsker, line)) r.answer0 = tb.cycle;
      if (r.snoop1 != 0 && r.answer1 == 0 && !tb.host.bi_outstanding(kNext, line)) r.answer1 = tb.cycle;
      if (r.go0_seen && r.ack0 == 0) r.ack0 = tb.host.goack_cycle(kAsker, line);
      if (r.go0_seen && r.asked1 == 0) r.asked1 = tb.host.request_sent(kNext, line);
      if (r.go1_seen && r.ack1 == 0) r.ack1 = tb.host.goack_cycle(kNext, line);
      if (r.go3_seen && r.ack3 == 0) r.ack3 = tb.host.goack_cycle(kLast, line);
      // agent 3 asks in the cycle after agent 1's GO reached the pins
      if (!r.last_asked && tb.host.go_cycle(kNext, line) != 0) {
        r.last_asked = true;
        if (!tb.host.read_own(kLast, line)) {
          Log::get().error("%s: agent %d could not ask for L in round %d", name, kLast, index + 1);
        }
      }
      if (r.last_asked && r.asked3 == 0) r.asked3 = tb.host.request_sent(kLast, line);
      if (r.ack1 != 0 && !r.next_stored && !tb.host.busy(kNext, line) &&
          tb.host.state(kNext, line) == HostState::kE) {
        r.next_stored = tb.host.store_line(kNext, line);
        tb.host.copy_of(kNext, line, &r.next_store);
      }
      if (r.ack3 != 0 && !r.last_stored && !tb.host.busy(kLast, line) &&
          tb.host.state(kLast, line) == HostState::kE) {
        r.last_stored = tb.host.store_line(kLast, line);
        tb.host.copy_of(kLast, line, &r.last_store);
      }
    }
    memory.read_latency = -1;
    memory.read_jitter = -1;
    tb.host.cfg.agent_snoop_data_delay[kOwner] = {};
    tb.host.cfg.agent_answer_delay[kAsker] = {};
    take_beats(first, line, &r.first_data);
    take_beats(second, line, &r.second_data);
    first.record_beats = false;
    second.record_beats = false;
    if (tb.stop || !r.first_done || !r.second_done) break;

    // agents give up their copies, so the next round starts afresh
    for (int agent = 0; agent < kNumAgents; agent++) {
      if (tb.host.state(agent, line) != HostState::kI) tb.host.evict(agent, line);
    }
    if (!run_until(settled, "the round's drain")) break;
  }
  tb.host.on_grant = nullptr;
  tb.host.on_back_invalidate = nullptr;
  tb.host.on_snoop = nullptr;
  first.on_done = nullptr;
  second.on_done = nullptr;
  if (tb.stop) return;

  // DATA AND ERRORS
  // Checked ahead of the rounds' figures, because the testbench stops at its first error. The golden model checks
  // every read and GO as it comes; the read-back of each L checks the line as the rounds left it.
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (const Round& r : rounds) read_line(tb, kFirstPort, r.line);
  if (!tb.host.open_back_invalidates().empty() || !tb.host.open_grants().empty() || !tb.host.idle()) {
    Log::get().error("%s: %zu back-invalidates and %zu grants still unanswered at the end", name,
                     tb.host.open_back_invalidates().size(), tb.host.open_grants().size());
  }
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", name, kind, count);
  }
  if (tb.stop) return;

  // ROUND FIGURES
  // Cycles are counted from the round's cycle 0, -1 where the event did not happen.
  const char* access = write ? "write" : "read";
  for (size_t i = 0; i < rounds.size(); i++) {
    const Round& r = rounds[i];
    auto at = [&](uint64_t cycle) { return cycle == 0 ? -1LL : static_cast<long long>(cycle - r.zero); };
    const uint64_t g = r.ack1 > r.go1 ? r.ack1 - r.go1 : 0;
    const uint64_t s = r.answer1 > r.snoop1 ? r.answer1 - r.snoop1 : 0;
    const uint64_t tail = write ? r.path : kHitPath;
    const uint64_t bound = r.go1 + g + s + kTurnStart + tail;
    int waited_through = 0;  // GOs of L at the port after port 1's AR or AW and before its first R beat or B
    for (const Grant& grant : r.grants) waited_through += grant.go > r.a1 && grant.go < r.end1;
    std::printf("MEASURED %s round %zu agent 2 BISnpData %lld answer %lld, port 0 read AR %lld first R %lld, agent 0 "
                "GO %lld GOAck %lld, agent 1 RdOwn %lld, BISnpInv to agent 0 %lld answer %lld, port 1 %s %s %lld, "
                "agent 1 GO %lld GOAck %lld (G %llu), fills outstanding %zu, port 1's %s to agent 1 %lld answer "
                "%lld (S %llu, %s), port 1 %s %lld, bound %lld (%lld to spare, way to the port %llu), agent 3 RdOwn "
                "%lld GO %lld GOAck %lld, BISnpData to agent 3 %lld, GOs of L between port 1's %s and %s %d\n",
                name, i + 1, at(r.snoop2), at(r.answer2), at(r.ar0), at(r.first_r0), at(r.go0), at(r.ack0),
                at(r.asked1), at(r.inv0), at(r.answer0), access, write ? "AW" : "AR", at(r.a1), at(r.go1), at(r.ack1),
                ull(g), r.fills, write ? "BISnpInv" : "BISnpData", at(r.snoop1), at(r.answer1), ull(s),
                r.snoop1_dirty ? "with data" : "without data", write ? "B" : "first R", at(r.end1), at(bound),
                static_cast<long long>(bound) - static_cast<long long>(r.end1), ull(tail), at(r.asked3), at(r.go3),
                at(r.ack3), at(r.snoop3), write ? "AW" : "AR", write ? "B" : "first R beat", waited_through);
    std::printf("MEASURED %s round %zu port 0 read returned %s, port 1 %s, agent 3's GO carried %s\n", name, i + 1,
                value_name(r, r.first_data), write ? "wrote" : value_name(r, r.second_data),
                value_name(r, r.go3_data));

    // the round as the case needs it
    if (!r.go0_seen || !r.go1_seen || !r.go3_seen || r.ack1 == 0 || r.inv0 == 0 || r.a1 <= r.inv0 ||
        r.a1 >= r.go1 || r.fills == 0 || r.snoop1 == 0 || r.answer1 == 0 || !r.snoop1_dirty ||
        r.next_store == r.owner_store || r.last_store == r.next_store || (write && r.go1_data == r.write_data) ||
        (write && r.path == 0)) {
      Log::get().error("%s: invalid load in round %zu: port 1's %s must have its %s after the BISnpInv to agent 0 "
                       "(%lld) and before agent 1's GO (%s at %lld, GO at %lld), slow fills outstanding at agent "
                       "1's GO (%zu), agent 1 must be snooped by it and answer with its data (%lld, %lld, %s), agents "
                       "0, 1 and 3 granted (%d %d %d) with distinct stores",
                       name, i + 1, access, write ? "AW" : "AR", at(r.inv0), write ? "AW" : "AR", at(r.a1), at(r.go1), r.fills, at(r.snoop1), at(r.answer1), r.snoop1_dirty ? "with data" : "without",
                       r.go0_seen, r.go1_seen, r.go3_seen);
      continue;
    }
    if (r.go0_data != r.owner_store) {
      Log::get().error("%s: round %zu: agent 0's GO of L carries other data than agent 2's store", name, i + 1);
    }
    if (r.first_data != r.go0_data) {
      Log::get().error("%s: round %zu: port 0's read of L (AR %lld, first R %lld) returned %s, expected agent 0's GO "
                       "data (agent 2's store)",
                       name, i + 1, at(r.ar0), at(r.first_r0), value_name(r, r.first_data));
    }
    if (!write && r.second_data != r.next_store) {
      Log::get().error("%s: round %zu: port 1's read of L (AR %lld, first R %lld) returned %s, expected agent 1's "
                       "store, which its BISnpData to agent 1 at %lld brought back ahead of agent 3's grant",
                       name, i + 1, at(r.a1), at(r.end1), value_name(r, r.second_data), at(r.snoop1));
    }
    if (r.end1 > bound) {
      Log::get().error("%s: round %zu: port 1's %s of L had its %s at %lld, %llu cycles after agent 1's GO at %lld, "
                       "bound G + S + 60 + %llu = %llu with G %llu and S %llu",
                       name, i + 1, access, write ? "B" : "first R beat", at(r.end1), ull(r.end1 - r.go1), at(r.go1),
                       ull(tail), ull(g + s + kTurnStart + tail), ull(g), ull(s));
    }
    // At most one host request of L is granted between two starts of client accesses of L while they wait. Agent 1's
    // grant came while port 1's access waited, so agent 3's must follow that access's start. A read that starts after
    // agent 3's grant finds agent 3 owning L and downgrades it with BISnpData first, and one that starts before it
    // sends agent 3 nothing, as nothing else in the round does. A write that starts before agent 3's grant is in the
    // data of agent 3's GO, and one that starts after it is not.
    if (!write && r.snoop3 != 0) {
      Log::get().error("%s: round %zu: port 1's read of L (AR %lld, first R %lld) sent BISnpData to agent 3 at %lld, "
                       "so it started after agent 3's grant (GO %lld), and agents 1 (GO %lld) and 3 were both "
                       "granted while it waited",
                       name, i + 1, at(r.a1), at(r.end1), at(r.snoop3), at(r.go3), at(r.go1));
    }
    if (write && r.go3_data != r.write_data) {
      Log::get().error("%s: round %zu: agent 3's GO of L at %lld carries %s, not port 1's write (AW %lld, B %lld), so "
                       "agents 1 (GO %lld) and 3 were both granted while the write waited",
                       name, i + 1, at(r.go3), value_name(r, r.go3_data), at(r.a1), at(r.end1), at(r.go1));
    }
  }
  if (rounds.size() != static_cast<size_t>(kRounds)) {
    Log::get().error("%s: %zu of %d rounds ran", name, rounds.size(), kRounds);
  }
}

void test_host_turn_snoop_lock(Tb& tb) { run_snoop_lock(tb, false, "host_turn_snoop_lock"); }

void test_host_turn_snoop_lock_write(Tb& tb) { run_snoop_lock(tb, true, "host_turn_snoop_lock_write"); }

const TestTable kTests = {
    {"host_turn_snoop_lock", test_host_turn_snoop_lock},
    {"host_turn_snoop_lock_write", test_host_turn_snoop_lock_write},
};

}  // namespace
}  // namespace ia
