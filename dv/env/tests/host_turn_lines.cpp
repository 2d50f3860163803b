#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// CASE
// Eight ports keep full-line writes of line L waiting while agents 0 to 2 take L in turn with RdOwn, and agents 3
// to 5 move the slice's host request passes to three other lines of L's set. The turn of the clients (Slice actions
// under Host coherence port) allows at most one grant of L between two starts of client accesses of L while they
// wait, and a client access with k older accesses of L waiting starts after at most k + 2 grants of L.
constexpr uint64_t kRunCycles = 12000;
constexpr int kSlice = 2;
constexpr uint64_t kSet = 77;
constexpr uint64_t kFirstTag = 0x5100;
constexpr size_t kWritesPerPort = 2;
constexpr int kIds = 4;
constexpr int kUser = (1 << kUserDirectBit) | 1;  // partition 1
constexpr int kTurnAgents = 3;
constexpr int kOtherAgents = 3;
constexpr double kAskOwn = 0.20;
constexpr double kCleanEvict = 0.05;
constexpr double kOtherAction = 0.03;
constexpr int kMostOlder = 15;
// Below these the run does not load the turn as the case needs.
constexpr size_t kMinGrants = 100;
constexpr size_t kMinWrites = 200;

// WRITE TAGS
// Every 32-bit word of a client write of L holds the write's serial above the word index, so the data of a GO names
// the newest client write ordered before its grant.
void tag_write(AxiBurst& b, uint32_t serial) {
  for (int beat = 0; beat < 2; beat++) {
    for (int word = 0; word < 8; word++) {
      uint32_t value = (serial << 8) | static_cast<uint32_t>(beat * 8 + word);
      for (int byte = 0; byte < 4; byte++) b.wdata[beat][4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
    }
    b.wstrb[beat] = 0xFFFFFFFFU;
  }
}

// Serial of the write whose data the line holds, 0 when the words disagree.
uint32_t serial_of(const uint8_t* line_bytes) {
  uint32_t serial = 0;
  for (int word = 0; word < 16; word++) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; byte++) value |= static_cast<uint32_t>(line_bytes[4 * word + byte]) << (8 * byte);
    if ((value & 0xFF) != static_cast<uint32_t>(word)) return 0;
    if (word == 0) serial = value >> 8;
    if (value >> 8 != serial) return 0;
  }
  return serial;
}

struct Write {
  int port = -1;
  int line = 0;     // index of the line it writes
  uint64_t aw = 0;  // AW handshake, 0 until accepted
  uint64_t b = 0;   // B handshake, 0 until returned
};

struct Grant {
  int agent;
  uint64_t go;      // GO at the pins
  uint64_t beat;    // second data beat at the pins
  uint64_t ack;     // GOAck at the pins, 0 until it leaves
  uint32_t newest;  // serial of the client write its data carries
  // Writes accepted before this cycle waited in the slice at this grant, 0 when the grant ahead decides.
  uint64_t settled = 0;
};

struct Judged {
  size_t grants = 0;
  uint64_t quiet_pairs = 0, judged_pairs = 0, failed_pairs = 0;
  int longest_run = 0;
  uint64_t checked = 0, over = 0, most_grants = 0, most_k = 0;
  int64_t least_slack = INT64_MAX;
  uint64_t ack_least = UINT64_MAX, ack_most = 0;
  uint64_t writes_done = 0;
  // second grant of every failed pair, and the failed pairs whose waiting write had its AW a grant earlier still
  std::vector<size_t> failed_at;
  uint64_t failed_early = 0;

  void print(const char* prefix) const {
    std::printf("MEASURED %s grants %zu\n", prefix, grants);
    std::printf("MEASURED %s pairs_without_client_start %llu judged %llu with_write_waiting %llu\n", prefix,
                ull(quiet_pairs), ull(judged_pairs), ull(failed_pairs));
    std::printf("MEASURED %s longest_run_without_client_start %d grants\n", prefix, longest_run);
    std::printf("MEASURED %s writes_checked %llu most_grants_during_write %llu k %llu least_slack %lld "
                "over_bound %llu\n",
                prefix, ull(checked), ull(most_grants), ull(most_k), static_cast<long long>(least_slack), ull(over));
  }
};

// Judges the grants of one line (named by letter in messages) against the client writes of that line.
Judged judge_line(const char* name, const char* letter, int line, const std::vector<Grant>& grants,
                  const std::vector<Write>& writes, uint64_t start) {
  Judged j;
  j.grants = grants.size();

  // ONE GRANT BETWEEN TWO STARTS
  // Every client write of the line rewrites all of it, so two consecutive grants whose GOs carry the same newest
  // write have no client start between them. A write waited in the slice across both grants when its AW came before
  // the GO of the grant ahead of the pair, its B came after the second GO, and no GO up to the first carried it. The
  // earlier AW leaves the write a whole grant to reach its slice, which the specification gives no time for, so the
  // first pair of the run is not judged. A test may give the first grant of a pair its own settled cycle instead.
  std::set<uint32_t> carried;
  int run = 1;
  j.longest_run = grants.empty() ? 0 : 1;
  for (size_t i = 0; i < grants.size(); i++) {
    const Grant& second = grants[i];
    if (i > 0 && second.newest == grants[i - 1].newest) {
      const Grant& first = grants[i - 1];
      const uint64_t settled = first.settled != 0 ? first.settled : i >= 2 ? grants[i - 2].go : 0;
      j.quiet_pairs++;
      run++;
      j.longest_run = std::max(j.longest_run, run);
      j.judged_pairs += settled != 0;
      uint32_t waiter = 0;
      for (uint32_t s = 1; s < writes.size() && waiter == 0 && settled != 0; s++) {
        const Write& w = writes[s];
        bool waited = w.line == line && w.aw != 0 && w.aw < settled && (w.b == 0 || w.b > second.go) &&
                      carried.count(s) == 0;
        if (waited) waiter = s;
      }
      if (waiter != 0) {
        j.failed_at.push_back(i);
        j.failed_early += i >= 3 && writes[waiter].aw < grants[i - 3].go;
      }
      if (waiter != 0 && j.failed_pairs++ < 10) {
        const Write& w = writes[waiter];
        Log::get().error("%s: grants %zu and %zu of %s (agents %d and %d, GO at %llu and %llu) both carry write %u, "
                         "while write %u of port %d (AW at %llu, B at %llu) waited",
                         name, i, i + 1, letter, first.agent, second.agent, ull(first.go), ull(second.go),
                         second.newest, waiter, w.port, ull(w.aw), ull(w.b));
      }
    } else {
      run = 1;
    }
    carried.insert(second.newest);
  }

  // GRANTS DURING ONE WRITE
  // k counts the other writes of the line that may be older in the slice: those outstanding at the write's AW (an AW
  // in the same cycle included), and those with a later AW whose B came first, which may have reached the slice ahead
  // of it. It is capped at the specification's 15. Two grants more than k + 2 can show between AW and B at the pins:
  // one granted before the write reached its slice with its GO after the AW, and one granted after the write started
  // with its GO before the B.
  for (uint32_t s = 1; s < writes.size(); s++) {
    const Write& w = writes[s];
    if (w.line != line || w.aw == 0 || w.b == 0 || w.aw < start) continue;
    j.writes_done++;
    uint64_t k = 0;
    for (uint32_t t = 1; t < writes.size(); t++) {
      const Write& o = writes[t];
      if (t == s || o.line != line || o.aw == 0 || o.b == 0) continue;
      if (o.aw <= w.aw && o.b > w.aw) k++;
      if (o.aw > w.aw && o.b < w.b) k++;
    }
    k = std::min<uint64_t>(k, kMostOlder);
    uint64_t seen = 0;
    for (const Grant& g : grants) seen += g.go > w.aw && g.go < w.b;
    uint64_t bound = k + 2 + 2;
    j.checked++;
    if (seen > j.most_grants) {
      j.most_grants = seen;
      j.most_k = k;
    }
    j.least_slack = std::min(j.least_slack, static_cast<int64_t>(bound) - static_cast<int64_t>(seen));
    if (seen > bound && j.over++ < 10) {
      Log::get().error("%s: write %u of port %d (AW at %llu, B at %llu) saw %llu grants of %s, bound %llu with k %llu",
                       name, s, w.port, ull(w.aw), ull(w.b), ull(seen), letter, ull(bound), ull(k));
    }
  }

  for (const Grant& g : grants) {
    if (g.ack == 0) {
      Log::get().error("%s: the GO of %s to agent %d at %llu has no GOAck", name, letter, g.agent, ull(g.go));
      continue;
    }
    j.ack_least = std::min(j.ack_least, g.ack - g.beat);
    j.ack_most = std::max(j.ack_most, g.ack - g.beat);
  }
  return j;
}

void run_turn_lines(Tb& tb, bool other_agents, const char* name) {
  if (!bring_up(tb)) return;
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 6;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;

  const std::vector<uint64_t> lines = set_lines(tb, kSlice, kSet, 1 + kOtherAgents, kFirstTag);
  const uint64_t hot = lines[0];
  const std::vector<uint64_t> others(lines.begin() + 1, lines.end());

  // WRITES OF L
  // Serial 0 stands for data that no write of the test made, so serials start at 1.
  std::vector<Write> writes(1);
  auto push_write = [&](int port) {
    uint32_t serial = static_cast<uint32_t>(writes.size());
    AxiBurst b = tb.traffic.full_line(true, hot, static_cast<int>(tb.rng.below(kIds)), kUser);
    tag_write(b, serial);
    writes.push_back(Write{});
    writes.back().port = port;
    tb.client[port]->push(b);
    return serial;
  };
  push_write(0);
  tb.drain(20000);
  for (size_t i = 0; i < others.size(); i++) write_line(tb, static_cast<int>(i + 1), others[i], kUser);
  if (tb.stop) return;

  std::array<std::deque<uint32_t>, kNumPorts> awaiting_aw;
  std::array<size_t, kNumPorts> aw_seen{};
  for (int p = 0; p < kNumPorts; p++) {
    tb.client[p]->record_handshakes = true;
    aw_seen[p] = tb.client[p]->aw_handshakes.size();
    tb.client[p]->on_done = [&](int port, const AxiBurst& b, uint64_t cycle) {
      if (!b.write) return;
      std::array<uint8_t, kLineBytes> data{};
      std::copy(b.wdata[0].begin(), b.wdata[0].end(), data.begin());
      std::copy(b.wdata[1].begin(), b.wdata[1].end(), data.begin() + kBeatBytes);
      uint32_t serial = serial_of(data.data());
      if (serial == 0 || serial >= writes.size() || writes[serial].port != port) {
        Log::get().error("%s: port %d returned B for a write the test cannot name", name, port);
        return;
      }
      writes[serial].b = cycle;
      if (writes[serial].aw != b.handshake_cycle) {
        Log::get().error("%s: write %u of port %d has its AW at %llu, the test recorded %llu", name, serial, port,
                         ull(b.handshake_cycle), ull(writes[serial].aw));
      }
    };
  }
  auto note_handshakes = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      const auto& seen = tb.client[p]->aw_handshakes;
      while (aw_seen[p] < seen.size() && !awaiting_aw[p].empty()) {
        writes[awaiting_aw[p].front()].aw = seen[aw_seen[p]];
        awaiting_aw[p].pop_front();
        aw_seen[p]++;
      }
    }
  };

  // GRANTS
  std::vector<Grant> grants;
  uint64_t other_grants = 0;
  uint64_t undecoded = 0;
  tb.host.on_grant = [&](int agent, uint64_t line) {
    if (line != hot) {
      other_grants++;
      return;
    }
    std::array<uint8_t, kLineBytes> data{};
    uint32_t newest = tb.host.copy_of(agent, line, &data) ? serial_of(data.data()) : 0;
    if (newest == 0 && undecoded++ < 5) {
      Log::get().error("%s: GO of L to agent %d carries data of no client write of the test", name, agent);
    }
    grants.push_back({agent, tb.host.go_cycle(agent, line), tb.cycle, 0, newest});
  };

  size_t acked = 0;
  auto note_acks = [&]() {
    for (size_t i = acked; i < grants.size(); i++) {
      Grant& g = grants[i];
      if (g.ack == 0 && tb.host.goack_cycle(g.agent, hot) > g.beat) g.ack = tb.host.goack_cycle(g.agent, hot);
    }
    while (acked < grants.size() && grants[acked].ack != 0) acked++;
  };

  // A back-invalidate answered in the next cycle is never seen open between two steps, so only longer holds count.
  std::map<std::pair<int, uint64_t>, uint64_t> open_since;
  uint64_t longest_answer = 1;
  auto note_answers = [&]() {
    const auto& open = tb.host.open_back_invalidates();
    for (auto it = open_since.begin(); it != open_since.end();) {
      if (open.count(it->first) == 0) {
        longest_answer = std::max(longest_answer, tb.cycle - it->second + 1);
        it = open_since.erase(it);
      } else {
        ++it;
      }
    }
    for (const auto& key : open) open_since.emplace(key, tb.cycle);
  };

  // DRIVEN PHASE
  const uint64_t start = tb.cycle;
  auto agents_act = [&]() {
    for (int a = 0; a < kTurnAgents; a++) {
      if (tb.host.busy(a, hot) || tb.host.bi_outstanding(a, hot)) continue;
      HostState s = tb.host.state(a, hot);
      if (s == HostState::kI && tb.rng.chance(kAskOwn)) {
        tb.host.read_own(a, hot);
      } else if (s == HostState::kE && tb.rng.chance(kCleanEvict)) {
        tb.host.evict(a, hot);
      }
    }
    if (!other_agents) return;
    for (int a = kTurnAgents; a < kTurnAgents + kOtherAgents; a++) {
      if (!tb.rng.chance(kOtherAction)) continue;
      uint64_t line = others[tb.rng.below(others.size())];
      if (tb.host.busy(a, line) || tb.host.bi_outstanding(a, line)) continue;
      if (tb.host.state(a, line) != HostState::kI) {
        tb.host.evict(a, line);
      } else if (tb.rng.chance(0.5)) {
        tb.host.read_own(a, line);
      } else {
        tb.host.read_shared(a, line);
      }
    }
  };
  while (!tb.stop && tb.cycle - start < kRunCycles) {
    for (int p = 0; p < kNumPorts; p++) {
      while (tb.client[p]->pending() < kWritesPerPort) awaiting_aw[p].push_back(push_write(p));
    }
    agents_act();
    tb.step();
    note_handshakes();
    note_acks();
    note_answers();
  }
  uint64_t drain_start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - drain_start < 20000) {
    tb.step();
    note_handshakes();
    note_acks();
    note_answers();
  }
  tb.host.on_grant = nullptr;
  for (auto& c : tb.client) {
    c->on_done = nullptr;
    c->record_handshakes = false;
  }
  if (tb.stop) return;
  if (!tb.idle() || !tb.host.idle()) {
    Log::get().error("%s: traffic still outstanding %llu cycles after the driven phase", name,
                     ull(tb.cycle - drain_start));
    return;
  }

  // DATA AND ERRORS
  // Checked ahead of the figures, because the testbench stops at its first error.
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  for (size_t i = 0; i < lines.size(); i++) read_line(tb, static_cast<int>(4 + i), lines[i]);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", name, kind, count);
  }

  const Judged judged = judge_line(name, "L", 0, grants, writes, start);
  std::printf("%s: %zu grants of L and %llu of the other lines, %llu client writes of L in %llu driven cycles\n",
              name, grants.size(), ull(other_grants), ull(judged.writes_done), ull(kRunCycles));
  std::printf("%s: GOAck of L %llu to %llu cycles after the second beat of its GO, answers at most %llu cycles after "
              "their back-invalidate (those held for a WbCmp included)\n",
              name, ull(judged.ack_least), ull(judged.ack_most), ull(longest_answer));
  judged.print(name);

  if (grants.size() < kMinGrants || judged.writes_done < kMinWrites) {
    Log::get().error("%s: invalid load, %zu grants of L and %llu client writes, at least %zu and %zu expected", name,
                     grants.size(), ull(judged.writes_done), kMinGrants, kMinWrites);
  }
  if (other_agents && other_grants == 0) Log::get().error("%s: invalid load, no grant of the other lines", name);
}

// CASE WITH TWO HOT LINES
// Lines L and M of one slice, each kept waiting by full-line writes of four ports, while agents 0 to 2 take L in turn
// with RdOwn and agents 3 to 5 take M. The host request passes of the slice often move between L and M, and the slice
// keeps one turn of the clients at a time, so a grant of one line can come while a turn of the other lasts. Both lines
// are judged by the rule of the single line above.
constexpr uint64_t kOtherSet = 141;
constexpr int kPortsPerLine = kNumPorts / 2;
constexpr int kAgentsPerLine = 3;
// A grant of one line this close to a grant of the other counts as interleaved.
constexpr uint64_t kNearCycles = 100;
constexpr size_t kMinWritesPerLine = 100;
constexpr size_t kMinNear = 50;

// RECORD OF TWO LINES
// Ports 0 to 3 write line 0 and ports 4 to 7 line 1. Every write is tagged with its serial, and every GO of either
// line is kept with the newest write it carries, for judge_line.
class TwoLineRecord {
 public:
  TwoLineRecord(Tb& tb, const char* name, const std::array<uint64_t, 2>& hot) : tb_(tb), name_(name), hot_(hot) {}

  // Serial 0 stands for data that no write of the test made, so serials start at 1.
  uint32_t push_write(int port) {
    int line = port / kPortsPerLine;
    uint32_t serial = static_cast<uint32_t>(writes.size());
    AxiBurst b = tb_.traffic.full_line(true, hot_[line], static_cast<int>(tb_.rng.below(kIds)), kUser);
    tag_write(b, serial);
    writes.push_back(Write{});
    writes.back().port = port;
    writes.back().line = line;
    tb_.client[port]->push(b);
    return serial;
  }

  void keep_writes() {
    for (int p = 0; p < kNumPorts; p++) {
      while (tb_.client[p]->pending() < kWritesPerPort) awaiting_aw_[p].push_back(push_write(p));
    }
  }

  void start() {
    for (int p = 0; p < kNumPorts; p++) {
      tb_.client[p]->record_handshakes = true;
      aw_seen_[p] = tb_.client[p]->aw_handshakes.size();
      tb_.client[p]->on_done = [this](int port, const AxiBurst& b, uint64_t cycle) { done(port, b, cycle); };
    }
    tb_.host.on_grant = [this](int agent, uint64_t granted) { granted_to(agent, granted); };
  }

  // after every step
  void note() {
    for (int p = 0; p < kNumPorts; p++) {
      const auto& seen = tb_.client[p]->aw_handshakes;
      while (aw_seen_[p] < seen.size() && !awaiting_aw_[p].empty()) {
        writes[awaiting_aw_[p].front()].aw = seen[aw_seen_[p]];
        awaiting_aw_[p].pop_front();
        aw_seen_[p]++;
      }
    }
    for (int line = 0; line < 2; line++) {
      for (size_t i = acked_[line]; i < grants[line].size(); i++) {
        Grant& g = grants[line][i];
        uint64_t ack = tb_.host.goack_cycle(g.agent, hot_[line]);
        if (g.ack == 0 && ack > g.beat) g.ack = ack;
      }
      while (acked_[line] < grants[line].size() && grants[line][acked_[line]].ack != 0) acked_[line]++;
    }
  }

  void finish() {
    tb_.host.on_grant = nullptr;
    for (auto& c : tb_.client) {
      c->on_done = nullptr;
      c->record_handshakes = false;
    }
  }

  std::vector<Write> writes = std::vector<Write>(1);
  std::array<std::vector<Grant>, 2> grants;
  // sees every grant of either line once it is recorded
  std::function<void(int agent, int line)> after_grant;

 private:
  void done(int port, const AxiBurst& b, uint64_t cycle) {
    if (!b.write) return;
    std::array<uint8_t, kLineBytes> data{};
    std::copy(b.wdata[0].begin(), b.wdata[0].end(), data.begin());
    std::copy(b.wdata[1].begin(), b.wdata[1].end(), data.begin() + kBeatBytes);
    uint32_t serial = serial_of(data.data());
    if (serial == 0 || serial >= writes.size() || writes[serial].port != port) {
      Log::get().error("%s: port %d returned B for a write the test cannot name", name_, port);
      return;
    }
    writes[serial].b = cycle;
    if (writes[serial].aw != b.handshake_cycle) {
      Log::get().error("%s: write %u of port %d has its AW at %llu, the test recorded %llu", name_, serial, port,
                       ull(b.handshake_cycle), ull(writes[serial].aw));
    }
  }

  void granted_to(int agent, uint64_t granted) {
    const char* letters[2] = {"L", "M"};
    int line = granted == hot_[0] ? 0 : granted == hot_[1] ? 1 : -1;
    if (line < 0) {
      Log::get().error("%s: agent %d was granted line %09llx, which no agent asked for", name_, agent, ull(granted));
      return;
    }
    std::array<uint8_t, kLineBytes> data{};
    uint32_t newest = tb_.host.copy_of(agent, granted, &data) ? serial_of(data.data()) : 0;
    if (newest != 0 && (newest >= writes.size() || writes[newest].line != line)) newest = 0;
    if (newest == 0 && undecoded_++ < 5) {
      Log::get().error("%s: GO of %s to agent %d carries data of no client write of the line", name_, letters[line],
                       agent);
    }
    grants[line].push_back({agent, tb_.host.go_cycle(agent, granted), tb_.cycle, 0, newest});
    if (after_grant) after_grant(agent, line);
  }

  Tb& tb_;
  const char* name_;
  const std::array<uint64_t, 2> hot_;
  std::array<std::deque<uint32_t>, kNumPorts> awaiting_aw_;
  std::array<size_t, kNumPorts> aw_seen_{};
  std::array<size_t, 2> acked_{};
  uint64_t undecoded_ = 0;
};

void run_turn_two_lines(Tb& tb, bool same_set, const char* name) {
  if (!bring_up(tb)) return;
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 6;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;

  const std::vector<uint64_t> first_set = set_lines(tb, kSlice, kSet, 2, kFirstTag);
  const std::array<uint64_t, 2> hot = {
      first_set[0], same_set ? first_set[1] : set_lines(tb, kSlice, kOtherSet, 1, kFirstTag + 1)[0]};
  const char* letters[2] = {"L", "M"};

  TwoLineRecord record(tb, name, hot);
  record.push_write(0);
  record.push_write(kPortsPerLine);
  tb.drain(20000);
  if (tb.stop) return;
  record.start();
  const std::vector<Write>& writes = record.writes;
  const std::array<std::vector<Grant>, 2>& grants = record.grants;

  // DRIVEN PHASE
  const uint64_t start = tb.cycle;
  auto agents_act = [&]() {
    for (int a = 0; a < 2 * kAgentsPerLine; a++) {
      uint64_t line = hot[a / kAgentsPerLine];
      if (tb.host.busy(a, line) || tb.host.bi_outstanding(a, line)) continue;
      HostState s = tb.host.state(a, line);
      if (s == HostState::kI && tb.rng.chance(kAskOwn)) {
        tb.host.read_own(a, line);
      } else if (s == HostState::kE && tb.rng.chance(kCleanEvict)) {
        tb.host.evict(a, line);
      }
    }
  };
  while (!tb.stop && tb.cycle - start < kRunCycles) {
    record.keep_writes();
    agents_act();
    tb.step();
    record.note();
  }
  uint64_t drain_start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - drain_start < 20000) {
    tb.step();
    record.note();
  }
  record.finish();
  if (tb.stop) return;
  if (!tb.idle() || !tb.host.idle()) {
    Log::get().error("%s: traffic still outstanding %llu cycles after the driven phase", name,
                     ull(tb.cycle - drain_start));
    return;
  }

  // DATA AND ERRORS
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  read_line(tb, 0, hot[0]);
  read_line(tb, kPortsPerLine, hot[1]);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", name, kind, count);
  }

  // INTERLEAVING
  std::array<size_t, 2> near{};
  for (int line = 0; line < 2; line++) {
    for (const Grant& g : grants[line]) {
      for (const Grant& o : grants[1 - line]) {
        if (o.go + kNearCycles >= g.go && o.go <= g.go + kNearCycles) {
          near[line]++;
          break;
        }
      }
    }
  }

  // Consecutive grants of the slice, in GO order, that move from one line to the other.
  std::vector<std::pair<uint64_t, int>> order;
  for (int line = 0; line < 2; line++) {
    for (const Grant& g : grants[line]) order.emplace_back(g.go, line);
  }
  std::sort(order.begin(), order.end());
  uint64_t switches = 0;
  for (size_t i = 1; i < order.size(); i++) switches += order[i].second != order[i - 1].second;

  std::array<Judged, 2> judged;
  for (int line = 0; line < 2; line++) {
    judged[line] = judge_line(name, letters[line], line, grants[line], writes, start);
    std::printf("%s: %zu grants of %s, %zu of them within %llu cycles of a grant of %s, %llu client writes of %s in "
                "%llu driven cycles, GOAck %llu to %llu cycles after the second beat of its GO\n",
                name, grants[line].size(), letters[line], near[line], ull(kNearCycles), letters[1 - line],
                ull(judged[line].writes_done), letters[line], ull(kRunCycles), ull(judged[line].ack_least),
                ull(judged[line].ack_most));
  }

  // A failed pair whose first grant came shortly after a grant of the other line fits a turn of the other line that
  // was still open at that grant.
  for (int line = 0; line < 2; line++) {
    uint64_t after_other = 0;
    for (size_t i : judged[line].failed_at) {
      const Grant& first = grants[line][i - 1];
      for (const Grant& o : grants[1 - line]) {
        if (o.go <= first.go && first.go - o.go <= kNearCycles) {
          after_other++;
          break;
        }
      }
    }
    std::string prefix = std::string(name) + " " + letters[line];
    judged[line].print(prefix.c_str());
    std::printf("MEASURED %s grants_near_other_line %zu within %llu cycles\n", prefix.c_str(), near[line],
                ull(kNearCycles));
    std::printf("MEASURED %s failed_pairs %zu first_grant_after_other_line %llu waiter_two_grants_early %llu\n",
                prefix.c_str(), judged[line].failed_at.size(), ull(after_other), ull(judged[line].failed_early));
  }
  std::printf("MEASURED %s line_switches %llu of %zu consecutive grants\n", name, ull(switches),
              order.empty() ? size_t{0} : order.size() - 1);

  for (int line = 0; line < 2; line++) {
    if (grants[line].size() < kMinGrants || judged[line].writes_done < kMinWritesPerLine ||
        near[line] < kMinNear) {
      Log::get().error("%s: invalid load, %zu grants of %s (%zu near a grant of %s) and %llu client writes, at least "
                       "%zu (%zu) and %zu expected",
                       name, grants[line].size(), letters[line], near[line], letters[1 - line],
                       ull(judged[line].writes_done), kMinGrants, kMinNear, kMinWritesPerLine);
    }
  }
}

// CASE OF THE GO LOCK
// Lines L and M of slice 2, in sets 77 and 141, are resident and held by no agent when a round begins. From the
// round's first cycle ports 0 to 3 keep two writes of L in flight and ports 4 to 7 two of M. Agent 3 asks for M with
// RdShared at once and holds its GOAck 130 to 260 cycles, so the writes of M wait on its GO lock. 30 cycles in, agent
// 0 asks for L with RdOwn and holds its GOAck 350 to 700 cycles. In the cycle after agent 0's GO and data arrive,
// agent 2 sends RdShared of M and then agent 1 RdOwn of L, so agent 1's request reaches the slice only once agent 2's
// is granted. The writes of L wait through agent 0's grant, so one of them must start before agent 1 is granted
// (Slice actions, at most one grant between two client starts).
constexpr int kGoLockRounds = 6;
constexpr int kHolderL = 0;
constexpr int kNextL = 1;
constexpr int kNextM = 2;
constexpr int kHolderM = 3;
constexpr uint64_t kAskL = 30;
// The host model counts a GOAck delay from the second beat of the GO, which follows the GO within a few cycles.
constexpr std::pair<int, int> kHoldM = {130, 260};
constexpr std::pair<int, int> kHoldL = {350, 700};
constexpr uint64_t kRoundLimit = 4000;
// When writes of M had reached the slice at agent 3's grant, that grant begins a turn of M, which holds agent 0 off
// until a write of M starts. The writes of L known to wait may then all have started before agent 0's grant, and the
// round's pair of L is not judged.
constexpr int kMinWaitedRounds = kGoLockRounds / 2;

struct LockRound {
  uint64_t start = 0;
  size_t first[2] = {0, 0};  // index of the round's first grant of L and of M
  uint64_t asked[2] = {0, 0};  // HREQ of agent 1 (L) and agent 2 (M)
};

void test_host_turn_go_lock(Tb& tb) {
  const char* name = "host_turn_go_lock";
  if (!bring_up(tb)) return;
  tb.host.cfg.answer_delay_min = 1;
  tb.host.cfg.answer_delay_max = 4;
  tb.host.cfg.goack_delay_min = 1;
  tb.host.cfg.goack_delay_max = 4;

  const std::array<uint64_t, 2> hot = {set_lines(tb, kSlice, kSet, 1, kFirstTag)[0],
                                       set_lines(tb, kSlice, kOtherSet, 1, kFirstTag + 1)[0]};
  TwoLineRecord record(tb, name, hot);
  record.push_write(0);
  record.push_write(kPortsPerLine);
  tb.drain(20000);
  if (tb.stop) return;
  record.start();
  const std::vector<Write>& writes = record.writes;
  const std::array<std::vector<Grant>, 2>& grants = record.grants;

  // The specification gives a write no time to reach its slice. A write of L accepted before agent 0's request left
  // counts as waiting at agent 0's grant, and the request's way to its GO stands in for the grant ahead that
  // judge_line takes elsewhere.
  std::vector<LockRound> rounds;
  record.after_grant = [&](int agent, int line) {
    LockRound& round = rounds.back();
    if (line == 0 && agent == kHolderL) {
      record.grants[0].back().settled = tb.host.request_sent(agent, hot[0]);
      if (!tb.host.read_shared(kNextM, hot[1]) || !tb.host.read_own(kNextL, hot[0])) {
        Log::get().error("%s: agents %d and %d could not ask for M and L", name, kNextM, kNextL);
      }
    } else if (line == 0 && agent == kNextL) {
      round.asked[0] = tb.host.request_sent(agent, hot[0]);
    } else if (line == 1 && agent == kNextM) {
      round.asked[1] = tb.host.request_sent(agent, hot[1]);
    }
  };

  auto settle = [&]() {
    uint64_t drain_start = tb.cycle;
    while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - drain_start < 20000) {
      tb.step();
      record.note();
    }
    if (!tb.stop && (!tb.idle() || !tb.host.idle())) {
      Log::get().error("%s: traffic still outstanding %llu cycles after round %zu", name, ull(tb.cycle - drain_start),
                       rounds.size());
    }
    return !tb.stop;
  };

  // ROUNDS
  const uint64_t start = tb.cycle;
  for (int r = 0; r < kGoLockRounds && !tb.stop; r++) {
    rounds.push_back({});
    LockRound& round = rounds.back();
    round.start = tb.cycle;
    round.first[0] = grants[0].size();
    round.first[1] = grants[1].size();
    tb.host.cfg.agent_goack_delay[kHolderM] = kHoldM;
    tb.host.cfg.agent_goack_delay[kHolderL] = kHoldL;
    if (!tb.host.read_shared(kHolderM, hot[1])) {
      Log::get().error("%s: agent %d could not ask for M in round %d", name, kHolderM, r + 1);
      break;
    }
    while (!tb.stop) {
      const uint64_t now = tb.cycle - round.start;
      if (now == kAskL && !tb.host.read_own(kHolderL, hot[0])) {
        Log::get().error("%s: agent %d could not ask for L in round %d", name, kHolderL, r + 1);
      }
      bool granted = true;
      for (int line = 0; line < 2; line++) {
        granted = granted && grants[line].size() >= round.first[line] + 2;
        for (size_t i = round.first[line]; i < grants[line].size(); i++) granted = granted && grants[line][i].ack != 0;
      }
      if (granted) break;
      if (now >= kRoundLimit) {
        Log::get().error("%s: round %d has %zu grants of L and %zu of M after %llu cycles, two of each expected", name,
                         r + 1, grants[0].size() - round.first[0], grants[1].size() - round.first[1],
                         ull(kRoundLimit));
        break;
      }
      record.keep_writes();
      tb.step();
      record.note();
    }
    if (!settle()) break;

    // agents give up their copies, so the next round starts afresh
    for (int agent = 0; agent <= kHolderM; agent++) {
      for (uint64_t line : hot) {
        if (tb.host.state(agent, line) != HostState::kI) tb.host.evict(agent, line);
      }
    }
    if (!settle()) break;
  }
  tb.host.cfg.agent_goack_delay = {};
  record.finish();
  if (tb.stop) return;

  // DATA AND ERRORS
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  read_line(tb, 0, hot[0]);
  read_line(tb, kPortsPerLine, hot[1]);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS && !tb.stop; kind++) {
    uint32_t count = err_count(tb, kind);
    if (count != 0) Log::get().error("%s: error kind %u logged %u times", name, kind, count);
  }

  // ROUND FIGURES
  // Cycles are counted from the start of the round.
  int started_between = 0;
  int waited_rounds = 0;
  for (size_t r = 0; r < rounds.size(); r++) {
    const LockRound& round = rounds[r];
    if (grants[0].size() < round.first[0] + 2 || grants[1].size() < round.first[1] + 2) continue;
    const Grant& holder_m = grants[1][round.first[1]];
    const Grant& holder_l = grants[0][round.first[0]];
    const Grant& next_l = grants[0][round.first[0] + 1];
    if (holder_m.agent != kHolderM || holder_l.agent != kHolderL || next_l.agent != kNextL ||
        grants[1][round.first[1] + 1].agent != kNextM) {
      Log::get().error("%s: round %zu granted L to agents %d and %d and M to agents %d and %d", name, r + 1,
                       holder_l.agent, next_l.agent, holder_m.agent, grants[1][round.first[1] + 1].agent);
      continue;
    }
    uint64_t waiting = 0;
    for (uint32_t s = 1; s < writes.size(); s++) {
      const Write& w = writes[s];
      waiting += w.line == 0 && w.aw != 0 && w.aw < holder_l.settled && w.b > holder_l.go && s != holder_l.newest;
    }
    bool started = next_l.newest != holder_l.newest;
    started_between += started;
    auto at = [&](uint64_t cycle) { return ull(cycle - round.start); };
    std::printf("MEASURED %s round %zu M agent %d GO %llu GOAck %llu, L agent %d HREQ %llu GO %llu GOAck %llu, "
                "HREQ of agent %d (M) %llu and agent %d (L) %llu, L agent %d GO %llu, writes of L waiting %llu, "
                "client start between %s\n",
                name, r + 1, kHolderM, at(holder_m.go), at(holder_m.ack), kHolderL, at(holder_l.settled),
                at(holder_l.go), at(holder_l.ack), kNextM, at(round.asked[1]), kNextL, at(round.asked[0]), kNextL,
                at(next_l.go), ull(waiting), started ? "yes" : "no");
    waited_rounds += waiting != 0;
  }

  // The writes of M begin with agent 3's request, so none is known to wait at its grant, and M's pairs cannot fail
  // here. Both lines are held to the k + 2 bound.
  const char* letters[2] = {"L", "M"};
  for (int line = 0; line < 2; line++) {
    Judged judged = judge_line(name, letters[line], line, grants[line], writes, start);
    std::string prefix = std::string(name) + " " + letters[line];
    judged.print(prefix.c_str());
    std::printf("%s: %zu grants of %s, %llu client writes of %s, GOAck %llu to %llu cycles after the second beat of "
                "its GO\n",
                name, grants[line].size(), letters[line], ull(judged.writes_done), letters[line],
                ull(judged.ack_least), ull(judged.ack_most));
  }
  std::printf("MEASURED %s rounds %zu with_write_of_L_waiting_at_first_grant %d "
              "with_client_start_between_grants_of_L %d\n",
              name, rounds.size(), waited_rounds, started_between);
  if (rounds.size() != static_cast<size_t>(kGoLockRounds) || waited_rounds < kMinWaitedRounds) {
    Log::get().error("%s: invalid load, %zu rounds ran and %d had a write of L waiting at the grant to agent %d, "
                     "%d and at least %d expected",
                     name, rounds.size(), waited_rounds, kHolderL, kGoLockRounds, kMinWaitedRounds);
  }
}

void test_host_turn_lines(Tb& tb) { run_turn_lines(tb, true, "host_turn_lines"); }

void test_host_turn_lines_idle(Tb& tb) { run_turn_lines(tb, false, "host_turn_lines_idle"); }

void test_host_turn_two_lines(Tb& tb) { run_turn_two_lines(tb, false, "host_turn_two_lines"); }

void test_host_turn_two_lines_set(Tb& tb) { run_turn_two_lines(tb, true, "host_turn_two_lines_set"); }

const TestTable kTests = {
    {"host_turn_lines", test_host_turn_lines},
    {"host_turn_lines_idle", test_host_turn_lines_idle},
    {"host_turn_two_lines", test_host_turn_two_lines},
    {"host_turn_two_lines_set", test_host_turn_two_lines_set},
    {"host_turn_go_lock", test_host_turn_go_lock},
};

}  // namespace
}  // namespace ia
