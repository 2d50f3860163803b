#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// CASE
// Each round uses fresh lines of slice 1. Agent 3 holds line L modified, and agent 0 asks for it with RdShared, so
// the slice sends BISnpData to agent 3, which answers 110 to 130 cycles later. Once that snoop is at the pins, ports
// 1 to 7 write seven lines that agents 4 to 7 share, and those agents answer BISnpInv 150 to 300 cycles late, so the
// snoop of L and the seven writes hold the slice's eight host holds (Slice actions). Twelve more writes of shared
// lines of one set follow and wait for a hold, and then port 0 reads L, which waits on the snoop. Agent 0's grant
// therefore begins a turn of L. In the cycle after its GO data agent 1 sends RdOwn of L, and it stores into its copy
// after its GOAck. From the round's start agents 4 to 7 give up one modified line every 8 cycles with DirtyEvict, so
// releases keep coming while the writes wait.
constexpr int kSlice = 1;
constexpr int kRounds = 4;
constexpr int kReader = 0;
constexpr int kWriter = 1;
constexpr int kOwner = 3;
constexpr int kFirstSlow = 4;
constexpr int kSlowAgents = 4;
constexpr int kHolds = 8;
constexpr int kOccupiers = kHolds - 1;
constexpr int kWaiting = 12;
constexpr int kSharersPerLine = 2;
constexpr int kOwnedPerAgent = 20;
constexpr int kOwnedPerSet = 8;
constexpr uint64_t kEvictPeriod = 8;
constexpr std::pair<int, int> kSlowAnswer = {150, 300};
constexpr std::pair<int, int> kOwnerAnswer = {110, 130};
constexpr int kBiCredits = 32;
constexpr uint64_t kSetsPerRound = 16;
constexpr uint64_t kFirstSet = 40;
constexpr uint64_t kFirstTag = 0x3a0;
constexpr uint64_t kPushGap = 8;     // cycles from the last AW of the waiting writes to the read's push
constexpr uint64_t kFullWait = 60;   // cycles the waiting writes wait for the holds to fill
constexpr uint64_t kRoundLimit = 8000;
constexpr uint64_t kSettleLimit = 20000;

// BOUND OF THE READ
// Slice actions: the oldest waiting client access of the line starts within G + S + W + 60 cycles of the grant that
// began the turn. We count from agent 0's GO at the port, which leaves at least 4 cycles after the granting pass, so
// the bound ends no earlier than the specification's. G is agent 0's GOAck at the port less its GO. S and W are 0,
// because a read of a line that agents hold only in S sends no back-invalidate, so no answer returns data.
constexpr uint64_t kTurnCycles = 60;
// From its start the read still goes through the data array to R. Performance targets give the first beat of a hit
// at most 14 cycles after the AR handshake on an idle block, which contains this path. Port 0 has no other read in
// flight and keeps RREADY high, and no other client reads the slice during the round.
constexpr uint64_t kReadPath = kHitLatencyTarget;

struct TrackedWrite {
  int port = 0;
  uint64_t line = 0;
  bool waiting = false;  // pushed once the holds were full
  uint64_t aw = 0, b = 0;
};

struct Round {
  uint64_t start = 0;
  uint64_t line = 0;
  uint64_t snoop = 0, answer = 0;  // BISnpData of L to agent 3 and its answer, at the pins
  uint64_t full = 0;               // first cycle with eight holds seen at the pins
  uint64_t waiting_pushed = 0, read_pushed = 0;
  uint64_t ar = 0, first_r = 0, last_r = 0;
  uint64_t go0 = 0, beat0 = 0, ack0 = 0, hreq1 = 0, go1 = 0, ack1 = 0, store1 = 0;
  std::array<uint8_t, kLineBytes> go0_data{}, store1_data{}, read_data{};
  int read_beats = 0;
  std::vector<uint64_t> gos;  // GOs of L at the pins
  std::vector<TrackedWrite> writes;
  std::map<uint64_t, uint64_t> first_bi;  // first back-invalidate of each line at the pins
  std::vector<uint8_t> holds;             // lines of the slice with a snoop or grant open at the pins, per cycle
  std::vector<uint8_t> releases;          // answers, GOAcks and WbCmps at the pins, per cycle
  std::vector<uint64_t> hold_ends;        // cycles of answers and GOAcks of the slice at the pins
  // back-invalidate to answer at the pins, of agent 3 and of agents 4 to 7
  uint64_t owner_least = UINT64_MAX, owner_most = 0, slow_least = UINT64_MAX, slow_most = 0, slow_count = 0;
  uint64_t evictions = 0;
  bool completed = false;
};

void test_host_turn_hold_churn(Tb& tb) {
  const char* name = "host_turn_hold_churn";
  tb.host.cfg.outbound_credits[0] = kBiCredits;
  if (!bring_up(tb)) return;
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 4;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;
  tb.host.cfg.agent_answer_delay[kOwner] = kOwnerAnswer;
  for (int a = kFirstSlow; a < kFirstSlow + kSlowAgents; a++) tb.host.cfg.agent_answer_delay[a] = kSlowAnswer;

  std::vector<Round> rounds;
  auto in_slice = [](uint64_t line) { return slice_of(line & la_mask()) == kSlice; };
  auto settle = [&](const char* what) {
    uint64_t from = tb.cycle;
    while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - from < kSettleLimit) tb.step();
    if (!tb.stop && (!tb.idle() || !tb.host.idle())) {
      Log::get().error("%s: traffic still outstanding %llu cycles after %s of round %zu", name, ull(kSettleLimit),
                       what, rounds.size());
    }
    return !tb.stop;
  };

  // PINS
  std::set<std::pair<int, uint64_t>> last_bis, last_gos;
  std::map<std::pair<int, uint64_t>, uint64_t> bi_since;
  uint64_t last_wbs = 0;
  auto observe = [&](Round& r) {
    const auto& bis = tb.host.open_back_invalidates();
    const auto& gos = tb.host.open_grants();
    uint8_t released = static_cast<uint8_t>(tb.host.writebacks_done - last_wbs);
    for (const auto& key : last_bis) {
      if (bis.count(key) != 0) continue;
      released++;
      if (in_slice(key.second)) r.hold_ends.push_back(tb.cycle);
      if (key.first == kOwner && key.second == r.line && r.answer == 0) r.answer = tb.cycle;
      auto since = bi_since.find(key);
      if (since == bi_since.end()) continue;
      uint64_t took = tb.cycle - since->second;
      if (key.first == kOwner) {
        r.owner_least = std::min(r.owner_least, took);
        r.owner_most = std::max(r.owner_most, took);
      } else if (key.first >= kFirstSlow) {
        r.slow_least = std::min(r.slow_least, took);
        r.slow_most = std::max(r.slow_most, took);
        r.slow_count++;
      }
      bi_since.erase(since);
    }
    for (const auto& key : last_gos) {
      if (gos.count(key) != 0) continue;
      released++;
      if (in_slice(key.second)) r.hold_ends.push_back(tb.cycle);
    }
    std::set<uint64_t> held;
    for (const auto& key : bis) {
      if (!in_slice(key.second)) continue;
      held.insert(key.second);
      r.first_bi.emplace(key.second, tb.cycle);
      bi_since.emplace(key, tb.cycle);
    }
    for (const auto& key : gos) {
      if (in_slice(key.second)) held.insert(key.second);
    }
    r.holds.push_back(static_cast<uint8_t>(held.size()));
    r.releases.push_back(released);
    if (held.size() >= static_cast<size_t>(kHolds) && r.full == 0) r.full = tb.cycle;
    last_bis = bis;
    last_gos = gos;
    last_wbs = tb.host.writebacks_done;
  };

  // CLIENT RECORDS
  for (int p = 0; p < kNumPorts; p++) {
    tb.client[p]->record_handshakes = true;
    tb.client[p]->on_done = [&](int port, const AxiBurst& b, uint64_t cycle) {
      if (rounds.empty()) return;
      Round& r = rounds.back();
      uint64_t line = b.addr >> 6;
      if (!b.write) {
        if (port != 0 || line != r.line) return;
        r.ar = b.handshake_cycle;
        r.first_r = b.first_data_cycle;
        r.last_r = cycle;
        return;
      }
      for (auto& w : r.writes) {
        if (w.line == line && w.port == port) {
          w.aw = b.handshake_cycle;
          w.b = cycle;
        }
      }
    };
  }
  tb.client[0]->record_beats = true;

  for (int round_index = 0; round_index < kRounds && !tb.stop; round_index++) {
    const uint64_t base = kFirstSet + kSetsPerRound * static_cast<uint64_t>(round_index);
    const uint64_t tag = kFirstTag + static_cast<uint64_t>(round_index);
    const uint64_t hot = set_lines(tb, kSlice, base, 1, tag)[0];
    const std::vector<uint64_t> occupied = set_lines(tb, kSlice, base + 1, kOccupiers, tag);
    const std::vector<uint64_t> waited = set_lines(tb, kSlice, base + 2, kWaiting, tag);
    std::vector<std::vector<uint64_t>> owned(kSlowAgents);
    for (int i = 0; i < kSlowAgents * kOwnedPerAgent; i++) {
      uint64_t set = base + 3 + static_cast<uint64_t>(i / kOwnedPerSet);
      uint64_t line = set_lines(tb, kSlice, set, 1, tag + static_cast<uint64_t>(i % kOwnedPerSet) * 16)[0];
      owned[static_cast<size_t>(i % kSlowAgents)].push_back(line);
    }

    // SETUP
    // Agent 3 owns L, two of agents 4 to 7 share every line that the ports write, and agents 4 to 7 own the lines
    // they give up during the round.
    bool asked = tb.host.read_own(kOwner, hot);
    std::vector<uint64_t> shared = occupied;
    shared.insert(shared.end(), waited.begin(), waited.end());
    for (size_t i = 0; i < shared.size(); i++) {
      for (int k = 0; k < kSharersPerLine; k++) {
        asked = tb.host.read_shared(kFirstSlow + static_cast<int>((i + static_cast<size_t>(k)) % kSlowAgents),
                                    shared[i]) && asked;
      }
    }
    for (int a = 0; a < kSlowAgents; a++) {
      for (uint64_t line : owned[static_cast<size_t>(a)]) asked = tb.host.read_own(kFirstSlow + a, line) && asked;
    }
    if (!asked) {
      Log::get().error("%s: an agent could not ask for its line in the setup of round %d", name, round_index + 1);
      break;
    }
    if (!settle("the setup")) break;
    bool stored = tb.host.store_line(kOwner, hot);
    for (int a = 0; a < kSlowAgents; a++) {
      for (uint64_t line : owned[static_cast<size_t>(a)]) stored = tb.host.store_line(kFirstSlow + a, line) && stored;
    }
    if (!stored) {
      Log::get().error("%s: an agent could not store into its line in the setup of round %d", name, round_index + 1);
      break;
    }

    rounds.push_back({});
    Round& r = rounds.back();
    r.start = tb.cycle;
    r.line = hot;
    tb.client[0]->beats.clear();
    last_bis = tb.host.open_back_invalidates();
    last_gos = tb.host.open_grants();
    last_wbs = tb.host.writebacks_done;
    bi_since.clear();
    std::array<size_t, kNumPorts> aw_base{};
    for (int p = 0; p < kNumPorts; p++) aw_base[static_cast<size_t>(p)] = tb.client[p]->aw_handshakes.size();

    tb.host.on_grant = [&](int agent, uint64_t line) {
      if (line != r.line) return;
      r.gos.push_back(tb.host.go_cycle(agent, line));
      if (agent == kReader && r.go0 == 0) {
        r.go0 = tb.host.go_cycle(agent, line);
        r.beat0 = tb.cycle;
        tb.host.copy_of(agent, line, &r.go0_data);
        if (!tb.host.read_own(kWriter, line)) {
          Log::get().error("%s: agent %d could not ask for L in round %zu", name, kWriter, rounds.size());
        }
      } else if (agent == kWriter && r.go1 == 0) {
        r.go1 = tb.host.go_cycle(agent, line);
      }
    };

    // DRIVEN PHASE
    if (!tb.host.read_shared(kReader, hot)) {
      Log::get().error("%s: agent %d could not ask for L in round %zu", name, kReader, rounds.size());
      break;
    }
    int phase = 0;
    size_t next_agent = 0;
    std::array<size_t, kSlowAgents> next_owned{};
    uint64_t last_aw = 0;
    while (!tb.stop) {
      const uint64_t now = tb.cycle - r.start;

      // releases
      bool evicting = r.first_r == 0 || r.store1 == 0;
      if (evicting && now % kEvictPeriod == 0) {
        for (int tries = 0; tries < kSlowAgents; tries++) {
          size_t a = next_agent++ % kSlowAgents;
          if (next_owned[a] >= owned[a].size()) continue;
          if (tb.host.evict(kFirstSlow + static_cast<int>(a), owned[a][next_owned[a]])) {
            next_owned[a]++;
            r.evictions++;
            break;
          }
        }
      }

      // writes and the read
      if (phase == 0 && tb.host.bi_outstanding(kOwner, hot)) {
        r.snoop = tb.cycle;
        for (int i = 0; i < kOccupiers; i++) {
          int port = 1 + i % (kNumPorts - 1);
          tb.client[port]->push(tb.traffic.full_line(true, occupied[static_cast<size_t>(i)], i));
          r.writes.push_back({port, occupied[static_cast<size_t>(i)], false});
        }
        phase = 1;
      } else if (phase == 1 && (r.full != 0 || tb.cycle - r.snoop >= kFullWait)) {
        for (int i = 0; i < kWaiting; i++) {
          int port = 1 + i % (kNumPorts - 1);
          tb.client[port]->push(tb.traffic.full_line(true, waited[static_cast<size_t>(i)], kOccupiers + i));
          r.writes.push_back({port, waited[static_cast<size_t>(i)], true});
        }
        r.waiting_pushed = tb.cycle;
        phase = 2;
      } else if (phase == 2) {
        size_t seen = 0;
        for (int p = 0; p < kNumPorts; p++) {
          const auto& aw = tb.client[p]->aw_handshakes;
          for (size_t i = aw_base[static_cast<size_t>(p)]; i < aw.size(); i++) last_aw = std::max(last_aw, aw[i]);
          seen += aw.size() - aw_base[static_cast<size_t>(p)];
        }
        if (seen >= static_cast<size_t>(kOccupiers + kWaiting) && tb.cycle >= last_aw + kPushGap) {
          tb.client[0]->push(tb.traffic.full_line(false, hot, 0));
          r.read_pushed = tb.cycle;
          phase = 3;
        }
      }

      // agent 1 stores once its GOAck has left
      if (r.go1 != 0 && r.store1 == 0 && tb.host.state(kWriter, hot) == HostState::kE && !tb.host.busy(kWriter, hot)) {
        tb.host.store_line(kWriter, hot);
        tb.host.copy_of(kWriter, hot, &r.store1_data);
        r.store1 = tb.cycle;
      }

      if (phase == 3 && r.last_r != 0 && r.store1 != 0) break;
      if (now >= kRoundLimit) {
        Log::get().error("%s: round %zu not complete after %llu cycles (phase %d, read first beat %llu, agent 1 store "
                         "%llu)",
                         name, rounds.size(), ull(kRoundLimit), phase, ull(r.first_r), ull(r.store1));
        break;
      }
      tb.step();
      observe(r);
      if (r.ack0 == 0 && r.go0 != 0 && tb.host.goack_cycle(kReader, hot) > r.beat0) {
        r.ack0 = tb.host.goack_cycle(kReader, hot);
      }
      if (r.hreq1 == 0 && r.go0 != 0) r.hreq1 = tb.host.request_sent(kWriter, hot);
    }
    if (tb.stop) break;
    while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - r.start < kRoundLimit + kSettleLimit) {
      tb.step();
      observe(r);
    }
    r.ack1 = tb.host.goack_cycle(kWriter, hot);
    r.completed = r.last_r != 0 && r.store1 != 0;
    tb.host.on_grant = nullptr;
    if (!settle("the driven phase")) break;

    // read data of L
    const auto& beats = tb.client[0]->beats;
    for (const auto& beat : beats) {
      if ((beat.addr >> 6) != hot) continue;
      int half = static_cast<int>((beat.addr >> 5) & 1);
      std::copy(beat.data.begin(), beat.data.end(), r.read_data.begin() + kBeatBytes * half);
      r.read_beats++;
    }

    // agents give up their copies, so the next round starts afresh
    for (int agent = 0; agent < kNumAgents; agent++) {
      for (uint64_t line : tb.host.held_lines(agent)) tb.host.evict(agent, line);
    }
    if (!settle("the clean-up")) break;
  }
  for (auto& c : tb.client) {
    c->on_done = nullptr;
    c->record_handshakes = false;
  }
  tb.client[0]->record_beats = false;
  if (tb.stop) return;

  // DATA AND ERRORS
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (const Round& r : rounds) read_line(tb, 0, r.line);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", name, kind, count);
  }

  // ROUNDS
  // Cycles are counted from the start of the round. A write waits for a hold from its AW until the first
  // back-invalidate of its line, because every line it writes is shared.
  for (size_t index = 0; index < rounds.size(); index++) {
    const Round& r = rounds[index];
    const size_t n = index + 1;
    if (!r.completed || r.go0 == 0 || r.ack0 == 0 || r.ar == 0) {
      Log::get().error("%s: round %zu did not complete (GO %llu, GOAck %llu, AR %llu)", name, n, ull(r.go0),
                       ull(r.ack0), ull(r.ar));
      continue;
    }
    auto at = [&](uint64_t cycle) { return static_cast<long long>(cycle) - static_cast<long long>(r.start); };
    auto holds_at = [&](uint64_t cycle) {
      size_t i = cycle > r.start ? static_cast<size_t>(cycle - r.start - 1) : 0;
      return i < r.holds.size() ? static_cast<int>(r.holds[i]) : -1;
    };
    auto first_bi = [&](uint64_t line) {
      auto it = r.first_bi.find(line);
      return it == r.first_bi.end() ? UINT64_MAX : it->second;
    };
    auto waiting_at = [&](uint64_t cycle) {
      int count = 0;
      for (const auto& w : r.writes) count += w.waiting && w.aw != 0 && w.aw <= cycle && first_bi(w.line) > cycle;
      return count;
    };

    // holds and waiting writes
    // A write that waited for a hold sends its back-invalidates soon after a hold of the slice ends at the pins.
    uint64_t wait_least = UINT64_MAX, wait_most = 0, after_end = 0;
    int older = 0;
    for (const auto& w : r.writes) {
      if (!w.waiting || w.aw == 0) continue;
      uint64_t bi = first_bi(w.line);
      if (bi == UINT64_MAX) continue;
      wait_least = std::min(wait_least, bi - w.aw);
      wait_most = std::max(wait_most, bi - w.aw);
      older += w.aw < r.ar;
      uint64_t last_end = 0;
      for (uint64_t end : r.hold_ends) {
        if (end <= bi) last_end = std::max(last_end, end);
      }
      after_end = std::max(after_end, last_end == 0 ? bi - r.start : bi - last_end);
    }
    const uint64_t start_bound = r.go0 + (r.ack0 - r.go0) + kTurnCycles;
    const uint64_t beat_bound = start_bound + kReadPath;
    // Every release from agent 0's GOAck to the read's first beat could wake each write then waiting.
    int waiting_ack = waiting_at(r.ack0);
    int waiting_least = waiting_ack;
    uint64_t full_cycles = 0, released = 0, wakes = 0, released_turn = 0;
    for (uint64_t c = r.ack0; c <= r.first_r; c++) {
      int waiting = waiting_at(c);
      waiting_least = std::min(waiting_least, waiting);
      full_cycles += holds_at(c) >= kHolds;
      size_t i = c > r.start ? static_cast<size_t>(c - r.start - 1) : 0;
      if (i >= r.releases.size()) continue;
      released += r.releases[i];
      wakes += static_cast<uint64_t>(r.releases[i]) * static_cast<uint64_t>(waiting);
      released_turn += c <= r.go0 + (r.ack0 - r.go0) + kTurnCycles ? r.releases[i] : 0;
    }
    uint64_t full_until = r.full;
    while (full_until != 0 && holds_at(full_until + 1) >= kHolds) full_until++;
    int grants_between = 0;
    for (uint64_t go : r.gos) grants_between += go > r.ar && go < r.first_r;
    bool before = r.read_data == r.go0_data && r.read_beats == 2;
    bool after = r.read_data == r.store1_data;
    const char* value = before ? "agent 0's GO data" : after ? "agent 1's store" : "neither";

    std::printf("MEASURED %s round %zu snoop of L %lld answer %lld, holds full at the pins from %lld (%lld to %lld "
                "unbroken), writes pushed %lld, read AR %lld, agent 0 GO %lld GOAck %lld (G %llu), agent 1 HREQ %lld GO "
                "%lld GOAck %lld store %lld, read first beat %lld bound %lld slack %lld, first beat %llu after "
                "agent 0's GOAck, grants of L in the read's wait %d, value %s\n",
                name, n, at(r.snoop), at(r.answer), at(r.full), at(r.full), at(full_until), at(r.waiting_pushed),
                at(r.ar), at(r.go0), at(r.ack0), ull(r.ack0 - r.go0), at(r.hreq1), at(r.go1), at(r.ack1), at(r.store1),
                at(r.first_r), at(beat_bound),
                static_cast<long long>(beat_bound) - static_cast<long long>(r.first_r), ull(r.first_r - r.ack0),
                grants_between, value);
    std::printf("MEASURED %s round %zu waiting writes older than the read %d, waiting at agent 0's GOAck %d, least "
                "while the read waited %d, AW to first back-invalidate %llu to %llu cycles and at most %llu cycles "
                "after a hold ended at the pins; from agent 0's GOAck to "
                "the read's first beat %llu of %llu cycles with eight holds at the pins, %llu releases (%llu within "
                "G + 60 of the GO) that could wake a waiting write %llu times; %llu DirtyEvicts in the round; answers at the "
                "pins %llu to %llu cycles after the back-invalidate for agent 3 and %llu to %llu for agents 4 to 7 "
                "(%llu answers)\n",
                name, n, older, waiting_ack, waiting_least, ull(wait_least == UINT64_MAX ? 0 : wait_least),
                ull(wait_most), ull(after_end), ull(full_cycles), ull(r.first_r - r.ack0 + 1), ull(released), ull(released_turn),
                ull(wakes), ull(r.evictions), ull(r.owner_least == UINT64_MAX ? 0 : r.owner_least), ull(r.owner_most),
                ull(r.slow_least == UINT64_MAX ? 0 : r.slow_least), ull(r.slow_most), ull(r.slow_count));

    // checks
    if (!before) {
      Log::get().error("%s: round %zu read of L (AR at %lld, first beat at %lld) returned %s, not the line before "
                       "agent 1's store (agent 0's GO data)",
                       name, n, at(r.ar), at(r.first_r), value);
    }
    if (r.first_r > beat_bound) {
      Log::get().error("%s: round %zu read of L had its first beat at %lld, %llu cycles after agent 0's GO at %lld, "
                       "bound G %llu + S 0 + %llu + read path %llu = %llu",
                       name, n, at(r.first_r), ull(r.first_r - r.go0), at(r.go0), ull(r.ack0 - r.go0),
                       ull(kTurnCycles), ull(kReadPath), ull(beat_bound - r.go0));
    }
    if (grants_between > 1) {
      Log::get().error("%s: round %zu saw %d grants of L between the read's AR at %lld and its first beat at %lld",
                       name, n, grants_between, at(r.ar), at(r.first_r));
    }

    // load
    // The read must wait at agent 0's granting pass, which follows agent 3's answer, so its AR comes at least a hit
    // path before that answer leaves. Writes must still wait for a hold when agent 0's GOAck frees the line.
    if (r.answer == 0 || r.ar + kReadPath > r.answer || r.full == 0 || r.full > r.ar || waiting_ack == 0) {
      Log::get().error("%s: invalid load in round %zu: read AR %lld, answer of agent 3 %lld, holds full from %lld, "
                       "writes waiting at agent 0's GOAck %d",
                       name, n, at(r.ar), at(r.answer), at(r.full), waiting_ack);
    }
  }
  if (rounds.size() != static_cast<size_t>(kRounds)) {
    Log::get().error("%s: %zu of %d rounds ran", name, rounds.size(), kRounds);
  }
}

const TestTable kTests = {
    {"host_turn_hold_churn", test_host_turn_hold_churn},
};

}  // namespace
}  // namespace ia
