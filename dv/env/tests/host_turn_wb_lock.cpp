#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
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
// 7 read 43 missing lines of set X, so slow fills hold the slice's tracker entries. Agent 1 sends RdOwn of L at cycle
// 100, agent 2 answers the BISnpInv 40 cycles after it, and port 1 reads L in the cycle after that BISnpInv, so the
// read waits through agent 1's grant, which begins a turn of L. In the cycle after agent 1's GO data agent 3 sends
// RdOwn of L and stores into its copy once granted. Agent 1 stores into its copy once its GOAck has left and gives L
// back with DirtyEvict 0 to 6 cycles later. The read's replay after the GOAck therefore meets either the write of the
// DirtyEvict's data into the line or, when it comes first, agent 1 as owner, whose answer to the BISnpData waits for
// its WbCmp. From cycle 100 agents 4 to 7 give up one of their lines with DirtyEvict every 8 cycles, and agent 1's
// DirtyEvict queues behind those still open.
constexpr const char* kName = "host_turn_wb_lock";
constexpr int kRounds = 4;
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
constexpr int kReader = 1;  // port of the read of L
constexpr int kAsker = 1;
constexpr int kOwner = 2;
constexpr int kNext = 3;
constexpr uint64_t kAskAt = 100;
constexpr uint64_t kEvictFrom = 100;
constexpr uint64_t kEvictEvery = 8;
constexpr int kSlowRead = 500;
constexpr int kSlowSpread = 20;
constexpr std::pair<int, int> kOwnerAnswer = {40, 40};
constexpr int kGiveBackSpan = 7;  // agent 1 gives L back 0 to 6 cycles after its GOAck
constexpr uint64_t kRoundLimit = 4000;
constexpr uint64_t kSetupLimit = 20000;

// START BOUND
// Slice actions: the oldest waiting client access of the line starts within G + S + W + 60 cycles of the grant that
// began the turn. G runs from agent 1's GO to its GOAck at the port, and S from the read's BISnpData to agent 1 to
// its answer, also at the port, and is zero when the read sends none. W runs from the pass of that answer to the end
// of the write of the DirtyEvict's data into the line. The pins do not show it, so we take it as zero, which makes
// the check tighter than the specification's. The granting pass comes 4 cycles or more ahead of its GO at the port,
// so counting from the GO only loosens the bound. For the same reason a GO of agent 3 no later than the read's start
// was granted while the read waited.
constexpr uint64_t kTurnStart = 60;
// The start is taken at the slice from the testbench's probe of the watched line, and the first R beat at the port.
// From its start the read still has to reach the port. The hit target of Performance targets (first beat within 14
// cycles of the AR handshake, idle block) contains that stretch, and nothing else uses port 1's R channel then.
constexpr uint64_t kHitPath = kHitLatencyTarget;

struct Grant {
  int agent;
  uint64_t go;
};

struct Snoop {
  int agent;
  int op;
  uint64_t at;
  uint64_t answer;  // 0 while unanswered
};

struct Round {
  uint64_t zero = 0;
  uint64_t line = 0;
  int give_back = 0;  // cycles from agent 1's GOAck to its DirtyEvict
  std::array<uint8_t, kLineBytes> owner_store{};  // agent 2's store
  std::array<uint8_t, kLineBytes> go_data{};      // data of agent 1's GO
  std::array<uint8_t, kLineBytes> asker_store{};  // agent 1's store
  std::array<uint8_t, kLineBytes> next_store{};   // agent 3's store
  std::array<uint8_t, kLineBytes> read_data{};
  bool go_seen = false, asker_stored = false, next_stored = false, read_pushed = false, read_done = false;
  uint64_t owner_snoop = 0, owner_answer = 0;  // BISnpInv to agent 2 and its answer at the pins
  uint64_t asked = 0, go = 0, ack = 0;         // agent 1
  uint64_t evict = 0, wbcmp = 0;               // agent 1's DirtyEvict queued and its WbCmp at the pins
  int evict_behind = 0;                        // writebacks of agents 4 to 7 still open at agent 1's DirtyEvict
  bool evict_refused = false;
  uint64_t next_asked = 0, next_go = 0;  // agent 3
  uint64_t ar = 0, start = 0, first_r = 0;
  int64_t starts_base = 0;
  size_t fills = 0;  // memory reads of the slice outstanding at agent 1's GO
  std::vector<Grant> grants;
  std::vector<Snoop> snoops;  // back-invalidates of L from agent 1's GO on
};

const char* value_name(const Round& r, const std::array<uint8_t, kLineBytes>& data) {
  if (data == r.asker_store) return "agent 1's store";
  if (data == r.next_store) return "agent 3's store";
  if (data == r.owner_store) return "agent 2's store";
  return "none of the stores";
}

// The read's own back-invalidate is the BISnpData to agent 1, the only holder of L after agent 1's grant.
const Snoop* read_snoop(const Round& r) {
  for (const Snoop& s : r.snoops) {
    if (s.agent == kAsker && s.op == kSnpData) return &s;
  }
  return nullptr;
}

const char* window_name(const Round& r) {
  if (r.start == 0) return "no start";
  return read_snoop(r) != nullptr ? "the read snooped agent 1 before the slice took the DirtyEvict"
                                  : "the read sent no back-invalidate";
}

void test_host_turn_wb_lock(Tb& tb) {
  if (!bring_up(tb)) return;
  attach_host_checks(tb);
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 4;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;
  MemModel& memory = *tb.mem[kSlice];
  AxiClient& reader = *tb.client[kReader];
  const uint64_t writebacks_base = tb.host.writebacks_done;
  uint64_t writebacks_sent = 0;
  const int first_give_back = tb.rng.range(0, kGiveBackSpan - 1);

  auto give_back = [&](int agent, uint64_t line) {
    if (!tb.host.evict(agent, line)) return false;
    writebacks_sent++;
    return true;
  };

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
  // The read of L leaves in the cycle after the BISnpInv to agent 2, because the host model samples the pins ahead
  // of the clients' drive.
  tb.host.on_back_invalidate = [&](const HostMsg& snoop, uint64_t cycle) {
    if (rounds.empty() || snoop.line != rounds.back().line) return;
    Round& r = rounds.back();
    if (snoop.agent == kOwner && snoop.op == kSnpInv && !r.read_pushed) {
      r.owner_snoop = cycle;
      r.read_pushed = true;
      reader.push(tb.traffic.full_line(false, r.line, 0, kUser));
    }
    if (r.go_seen) r.snoops.push_back({snoop.agent, snoop.op, cycle, 0});
  };
  // A back-invalidate that reached agent 1 while its DirtyEvict was open is answered when the WbCmp arrives, so an
  // answer of agent 1 with the writeback still open marks the cycle of the WbCmp.
  tb.host.on_snoop = [&](int agent, uint64_t line, bool) {
    if (rounds.empty() || line != rounds.back().line || agent != kAsker) return;
    Round& r = rounds.back();
    if (r.evict != 0 && r.wbcmp == 0) r.wbcmp = tb.cycle;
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
    r.give_back = (first_give_back + 2 * index) % kGiveBackSpan;
    tb.host.copy_of(kOwner, line, &r.owner_store);
    memory.read_latency = kSlowRead;
    memory.read_jitter = kSlowSpread;
    tb.host.cfg.agent_answer_delay[kOwner] = kOwnerAnswer;
    reader.record_beats = true;
    reader.beats.clear();
    tb.claim_watch(line);
    r.starts_base = tb.claim_client_starts();
    if (r.starts_base < 0) {
      Log::get().error("%s: the probe of the watched line is not reachable", kName);
      break;
    }

    // ROUND
    r.zero = tb.cycle;
    for (int i = 0; i < kReads; i++) {
      int port = kFirstReadPort + i % kReadPorts;
      tb.client[port]->push(tb.traffic.full_line(false, misses[i], (i / kReadPorts) & 3, kUser));
    }
    int evicted = 0;
    std::vector<bool> held_open(kHeldLines, false);
    while (!tb.stop) {
      const uint64_t now = tb.cycle - r.zero;
      if (now == kAskAt && !tb.host.read_own(kAsker, line)) {
        Log::get().error("%s: agent %d could not ask for L in round %d", kName, kAsker, index + 1);
      }
      if (now >= kEvictFrom && (now - kEvictFrom) % kEvictEvery == 0 && evicted < kHeldLines) {
        if (give_back(kFirstHeldAgent + evicted % kHeldAgents, held[evicted])) {
          held_open[evicted] = true;
        } else {
          Log::get().error("%s: agent %d could not give up its line in round %d", kName,
                           kFirstHeldAgent + evicted % kHeldAgents, index + 1);
        }
        evicted++;
      }
      const bool asker_done = r.wbcmp != 0 || r.evict_refused;
      bool done = r.read_done && r.next_stored && asker_done && evicted == kHeldLines && settled();
      if (done) break;
      if (now >= kRoundLimit) {
        Log::get().error("%s: round %d not done after %llu cycles (read of L %s, agent 1 %s, agent 3 %s)", kName,
                         index + 1, ull(kRoundLimit), r.read_done ? "done" : "open",
                         r.wbcmp != 0 ? "has its WbCmp" : "has no WbCmp", r.next_stored ? "stored" : "not stored");
        break;
      }

      tb.step();

      // the pins, as the step left them
      if (r.owner_snoop != 0 && r.owner_answer == 0 && !tb.host.bi_outstanding(kOwner, line)) {
        r.owner_answer = tb.cycle;
      }
      for (Snoop& s : r.snoops) {
        if (s.answer == 0 && !tb.host.bi_outstanding(s.agent, line)) s.answer = tb.cycle;
      }
      if (r.asked == 0) r.asked = tb.host.request_sent(kAsker, line);
      if (r.go_seen && r.ack == 0) r.ack = tb.host.goack_cycle(kAsker, line);
      if (r.go_seen && r.next_asked == 0) r.next_asked = tb.host.request_sent(kNext, line);
      if (r.start == 0 && tb.claim_client_starts() > r.starts_base) r.start = tb.cycle - 1;
      for (int i = 0; i < evicted; i++) {
        if (held_open[i] && !tb.host.busy(kFirstHeldAgent + i % kHeldAgents, held[i])) held_open[i] = false;
      }

      // agent 1 stores once its GOAck has left and gives L back a few cycles later
      if (r.ack != 0 && !r.asker_stored) {
        r.asker_stored = tb.host.store_line(kAsker, line);
        tb.host.copy_of(kAsker, line, &r.asker_store);
        if (!r.asker_stored) {
          Log::get().error("%s: agent 1 could not store into L in round %d", kName, index + 1);
          r.evict_refused = true;
        }
      }
      if (r.asker_stored && r.evict == 0 && !r.evict_refused && tb.cycle >= r.ack + r.give_back) {
        if (give_back(kAsker, line)) {
          r.evict = tb.cycle;
          r.evict_behind = static_cast<int>(std::count(held_open.begin(), held_open.end(), true));
        } else {
          r.evict_refused = true;
          Log::get().error("%s: agent 1 could not give L back in round %d (state %d)", kName, index + 1,
                           static_cast<int>(tb.host.state(kAsker, line)));
        }
      }
      if (r.evict != 0 && r.wbcmp == 0 && !tb.host.busy(kAsker, line)) r.wbcmp = tb.cycle - 1;

      // agent 3 stores once its GOAck has left
      if (r.next_go == 0 && tb.host.goack_cycle(kNext, line) != 0) r.next_go = tb.host.go_cycle(kNext, line);
      if (r.next_go != 0 && !r.next_stored && !tb.host.busy(kNext, line) &&
          tb.host.state(kNext, line) == HostState::kE) {
        r.next_stored = tb.host.store_line(kNext, line);
        tb.host.copy_of(kNext, line, &r.next_store);
      }
    }
    memory.read_latency = -1;
    memory.read_jitter = -1;
    tb.host.cfg.agent_answer_delay[kOwner] = {};
    reader.record_beats = false;
    if (tb.stop || !r.read_done) break;

    // agents give up their copies, so the next round starts afresh
    for (int agent = 0; agent < kNumAgents; agent++) {
      if (tb.host.state(agent, line) != HostState::kI) give_back(agent, line);
    }
    if (!run_until(settled, "the round's drain")) break;
  }
  tb.host.on_grant = nullptr;
  tb.host.on_back_invalidate = nullptr;
  tb.host.on_snoop = nullptr;
  reader.on_done = nullptr;

  // DATA AND ERRORS
  // Checked ahead of the rounds' figures, because the testbench stops at its first error.
  if (!tb.stop) {
    const uint64_t writebacks_answered = tb.host.writebacks_done - writebacks_base;
    if (writebacks_answered != writebacks_sent) {
      Log::get().error("%s: %llu writebacks sent, %llu WbCmps received", kName, ull(writebacks_sent),
                       ull(writebacks_answered));
    }
    tb.host.check_single_writer();
    tb.host.check_copies(tb.cycle);
    for (const Round& r : rounds) read_line(tb, kReader, r.line);
    for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
      uint32_t count = err_count(tb, kind);
      if (count == 0) continue;
      const char* what = kind == IA_LLC_ERR_HOST_PROTO ? " (ErrHostProto)"
                         : kind == IA_LLC_ERR_ORPHAN_WB ? " (ErrOrphanWb)"
                                                        : "";
      Log::get().error("%s: error kind %u%s logged %u times", kName, kind, what, count);
    }
  } else {
    std::printf("%s: the run stopped at its first error, so the WbCmp count, the read-back and the error counters "
                "were not checked\n",
                kName);
  }

  // ROUND FIGURES
  // Cycles are counted from the round's cycle 0, -1 where the event did not happen.
  for (size_t i = 0; i < rounds.size(); i++) {
    const Round& r = rounds[i];
    auto at = [&](uint64_t cycle) { return cycle == 0 ? -1LL : static_cast<long long>(cycle - r.zero); };
    const uint64_t g = r.ack > r.go ? r.ack - r.go : 0;
    const Snoop* own = read_snoop(r);
    const uint64_t s = own != nullptr && own->answer > own->at ? own->answer - own->at : 0;
    const uint64_t start_bound = r.go + g + s + kTurnStart;
    const uint64_t beat_bound = start_bound + kHitPath;
    std::string snoops;
    for (const Snoop& snoop : r.snoops) {
      char text[96];
      std::snprintf(text, sizeof(text), "%s%s to agent %d at %lld answered %lld", snoops.empty() ? "" : ", ",
                    snoop.op == kSnpData ? "BISnpData" : "BISnpInv", snoop.agent, at(snoop.at), at(snoop.answer));
      snoops += text;
    }
    if (snoops.empty()) snoops = "none";
    // GOs that reached the port after the read's AR and no later than its start
    int waited_through = 0;
    for (const Grant& grant : r.grants) waited_through += grant.go > r.ar && r.start != 0 && grant.go <= r.start;
    std::printf("MEASURED %s round %zu BISnpInv to agent 2 %lld answer %lld, read of L AR %lld; agent 1 RdOwn %lld "
                "GO %lld GOAck %lld (G %llu), DirtyEvict queued %lld (GOAck + %d, %d writebacks of agents 4 to 7 "
                "open) WbCmp %lld; back-invalidates of L after agent 1's GO: %s (S %llu); read start %lld first R "
                "%lld, bounds %lld and %lld (%lld to spare at the start); agent 3 RdOwn %lld GO %lld; GOs of L "
                "between the read's AR and its start %d; fills outstanding at agent 1's GO %zu; %s; read returned "
                "%s\n",
                kName, i + 1, at(r.owner_snoop), at(r.owner_answer), at(r.ar), at(r.asked), at(r.go), at(r.ack),
                ull(g), at(r.evict), r.give_back, r.evict_behind, at(r.wbcmp), snoops.c_str(), ull(s), at(r.start),
                at(r.first_r), at(start_bound), at(beat_bound),
                static_cast<long long>(start_bound) - static_cast<long long>(r.start), at(r.next_asked),
                at(r.next_go), waited_through, r.fills, window_name(r), value_name(r, r.read_data));

    // the round as the case needs it
    if (!r.go_seen || r.ack == 0 || r.evict == 0 || r.next_go == 0 || !r.next_stored || r.owner_answer == 0 ||
        r.ar == 0 || r.ar + kHitPath > r.owner_answer || r.fills == 0 || r.asker_store == r.owner_store ||
        r.asker_store == r.next_store) {
      Log::get().error("%s: invalid load in round %zu: the read of L must have its AR at least %llu cycles before "
                       "agent 2's answer (AR %lld, answer %lld), slow fills outstanding at agent 1's GO (%zu), agent "
                       "1 granted and giving L back with DirtyEvict, and agent 3 granted, with distinct stores",
                       kName, i + 1, ull(kHitPath), at(r.ar), at(r.owner_answer), r.fills);
      continue;
    }
    if (r.wbcmp == 0) {
      Log::get().error("%s: round %zu: agent 1's DirtyEvict of L queued at %lld got no WbCmp", kName, i + 1,
                       at(r.evict));
    }
    if (r.start == 0) {
      Log::get().error("%s: round %zu: the probe saw no start of the read of L (first R %lld)", kName, i + 1,
                       at(r.first_r));
      continue;
    }
    if (r.go_data != r.owner_store) {
      Log::get().error("%s: round %zu: agent 1's GO of L carries %s, expected agent 2's store", kName, i + 1,
                       value_name(r, r.go_data));
    }
    if (r.read_data != r.asker_store) {
      Log::get().error("%s: round %zu: the read of L (AR %lld, start %lld, first R %lld) returned %s, expected agent "
                       "1's store, because the read waited through agent 1's grant and agent 3 asked for L at %lld",
                       kName, i + 1, at(r.ar), at(r.start), at(r.first_r), value_name(r, r.read_data),
                       at(r.next_asked));
    }
    if (r.start > start_bound) {
      Log::get().error("%s: round %zu: the read of L started at %lld, %llu cycles after agent 1's GO at %lld, bound G "
                       "+ S + 60 = %llu with G %llu and S %llu (%s)",
                       kName, i + 1, at(r.start), ull(r.start - r.go), at(r.go), ull(g + s + kTurnStart), ull(g),
                       ull(s), window_name(r));
    }
    if (r.first_r > beat_bound) {
      Log::get().error("%s: round %zu: the read of L had its first R beat at %lld, %llu cycles after agent 1's GO at "
                       "%lld, bound G + S + 60 + %llu = %llu with G %llu and S %llu (%s)",
                       kName, i + 1, at(r.first_r), ull(r.first_r - r.go), at(r.go), ull(kHitPath),
                       ull(g + s + kTurnStart + kHitPath), ull(g), ull(s), window_name(r));
    }
    if (r.next_go <= r.start || r.next_go + kHitPath < r.first_r) {
      Log::get().error("%s: round %zu: agent 3's GO of L at %lld came before the read's start at %lld or more than "
                       "%llu cycles before its first R beat at %lld, so two grants of L came while the read waited",
                       kName, i + 1, at(r.next_go), at(r.start), ull(kHitPath), at(r.first_r));
    }
  }
  if (rounds.size() != static_cast<size_t>(kRounds)) {
    Log::get().error("%s: %zu of %d rounds ran", kName, rounds.size(), kRounds);
  }
}

const TestTable kTests = {
    {"host_turn_wb_lock", test_host_turn_wb_lock},
};

}  // namespace
}  // namespace ia
