#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <tuple>
#include <sstream>
#include <string>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

constexpr uint64_t kLinkLimit = 2000;
constexpr uint64_t kHostDrain = 60000;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

const char* state_name(HostState s) {
  switch (s) {
    case HostState::kS:
      return "S";
    case HostState::kE:
      return "E";
    case HostState::kM:
      return "M";
    default:
      return "I";
  }
}

// LINK BRING-UP
// Waits for both link levels and for the initial credits of both directions.
bool wait_link(Tb& tb, uint64_t limit = kLinkLimit) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < limit) tb.step();
  if (!tb.host.link_up()) {
    Log::get().error("host link not up %llu cycles after the client ports were ready (host_link_ready_o never rose)",
                     ull(limit));
    tb.stop = true;
    return false;
  }
  if (!tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("initial host credits incomplete %llu cycles after the link came up", ull(limit));
    tb.stop = true;
    return false;
  }
  return true;
}

bool host_up(Tb& tb) {
  attach_host_checks(tb);
  return bring_up(tb) && wait_link(tb);
}

// Runs until the clients and the host agents have nothing outstanding.
bool host_drain(Tb& tb, uint64_t limit = kHostDrain) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      tb.host.describe(stdout);
      std::printf("host_drain: ErrHostProto %u ErrOrphanWb %u at the time-out\n", err_count(tb, IA_LLC_ERR_HOST_PROTO),
                  err_count(tb, IA_LLC_ERR_ORPHAN_WB));
      tb.host.check_stalled(tb.cycle, 0);
      Log::get().error("host traffic still outstanding %llu cycles after the last request", ull(limit));
      tb.stop = true;
    }
  }
  // credits come back a few cycles after the last message
  tb.steps(40);
  return !tb.stop;
}

// QUIET-POINT CHECKS
// Every host-held line is resident with its sharer bit, and an E or M holder is the only sharer and the owner.
// The walk of the tag arrays also checks the owner flag from the other side.
void check_directory(Tb& tb, const char* when) {
  for (int a = 0; a < kNumAgents && !tb.stop; a++) {
    for (uint64_t line : tb.host.held_lines(a)) {
      uint64_t word = 0;
      HostState s = tb.host.state(a, line);
      int way = tb.find_way(line, &word);
      if (way < 0 || entry_state(word) == kStateP) {
        Log::get().error("%s: agent %d holds line %09llx in %s, but the line is not resident", when, a, ull(line),
                         state_name(s));
        continue;
      }
      uint32_t sharers = entry_sharers(word);
      if (!((sharers >> a) & 1)) {
        Log::get().error("%s: agent %d holds line %09llx in %s, but its sharer bit is clear (sharers %02x)", when, a,
                         ull(line), state_name(s), sharers);
      }
      if ((s == HostState::kE || s == HostState::kM) && (!entry_owner(word) || sharers != (1U << a))) {
        Log::get().error("%s: agent %d holds line %09llx in %s, but the entry has owner %d and sharers %02x", when, a,
                         ull(line), state_name(s), entry_owner(word), sharers);
      }
    }
  }
  int bits = tb.build.set_bits();
  for (int slice = 0; slice < kNumSlices && !tb.stop; slice++) {
    for (int set = 0; set < tb.build.sets_per_slice; set++) {
      auto row = tb.tag_row(slice, static_cast<uint64_t>(set));
      for (int w = 0; w < kNumWays; w++) {
        uint64_t word = row[w];
        if (!entry_counts(word)) continue;
        uint32_t sharers = entry_sharers(word);
        if (!entry_owner(word)) continue;
        uint64_t line = la_of(entry_tag(word), static_cast<uint64_t>(set), slice, bits);
        if (sharers == 0 || (sharers & (sharers - 1)) != 0) {
          Log::get().error("%s: line %09llx (slice %d set %d way %d) has the owner flag with sharers %02x", when,
                           ull(line), slice, set, w, sharers);
          continue;
        }
        int owner = __builtin_ctz(sharers);
        if (tb.host.state(owner, line) == HostState::kS) {
          Log::get().error("%s: line %09llx records agent %d as owner, but the agent holds it in S", when, ull(line),
                           owner);
        }
      }
    }
  }
}

void check_host_quiet(Tb& tb, const char* when) {
  if (tb.stop) return;
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  check_directory(tb, when);
  compare_recount(tb, when);
  if (!tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("%s: the host credits of both directions are not all back", when);
  }
}

void expect_host_errors(Tb& tb, const char* when, uint32_t proto, uint32_t orphan) {
  uint32_t got_proto = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  uint32_t got_orphan = err_count(tb, IA_LLC_ERR_ORPHAN_WB);
  if (got_proto != proto || got_orphan != orphan) {
    Log::get().error("%s: ErrHostProto %u and ErrOrphanWb %u logged, expected %u and %u", when, got_proto, got_orphan,
                     proto, orphan);
  }
}

// RANDOM HOST TRAFFIC
struct HostMix {
  double p_act = 0.04;      // per agent and cycle
  int max_outstanding = 6;  // per agent
  std::vector<uint64_t> lines;
};

int outstanding(const Tb& tb, int agent, const std::vector<uint64_t>& lines) {
  int n = 0;
  for (uint64_t line : lines) n += tb.host.busy(agent, line);
  return n;
}

void host_action(Tb& tb, int agent, uint64_t line) {
  HostModel& host = tb.host;
  Rng& rng = tb.rng;
  switch (host.state(agent, line)) {
    case HostState::kI:
      if (rng.chance(0.5)) {
        host.read_shared(agent, line);
      } else {
        host.read_own(agent, line);
      }
      break;
    case HostState::kS:
      if (rng.chance(0.4)) {
        host.read_own(agent, line);
      } else if (rng.chance(0.5)) {
        host.evict(agent, line, rng.chance(0.4));
      }
      break;
    case HostState::kE:
    case HostState::kM:
      if (rng.chance(0.6)) {
        if (rng.chance(0.3)) {
          host.store_line(agent, line);
        } else {
          for (int k = rng.range(1, 8); k > 0; k--) {
            host.store(agent, (line << 6) + rng.below(64), static_cast<uint8_t>(rng.next()));
          }
        }
      } else {
        host.evict(agent, line, rng.chance(0.2));
      }
      break;
  }
}

void host_mix_step(Tb& tb, const HostMix& mix, std::vector<int>& counts) {
  for (int a = 0; a < kNumAgents; a++) {
    if (!tb.rng.chance(mix.p_act)) continue;
    if (counts[a] >= mix.max_outstanding) {
      counts[a] = outstanding(tb, a, mix.lines);
      if (counts[a] >= mix.max_outstanding) continue;
    }
    uint64_t line = mix.lines[tb.rng.below(mix.lines.size())];
    if (tb.host.busy(a, line)) continue;
    host_action(tb, a, line);
    counts[a] += tb.host.busy(a, line);
  }
}

std::vector<uint64_t> region_lines(const TrafficCfg& cfg, uint64_t count, uint64_t stride) {
  std::vector<uint64_t> lines;
  for (uint64_t k = 0; k < count; k++) lines.push_back((cfg.region_base >> 6) + (k * stride) % cfg.region_lines);
  return lines;
}

// Clients and agents together; every 64 cycles the agents' copies and the single-writer rule are checked.
void run_host_mix(Tb& tb, const TrafficCfg& cfg, int bursts_per_port, const HostMix& mix, uint64_t limit) {
  std::array<int, kNumPorts> issued{};
  std::vector<int> counts(kNumAgents, 0);
  uint64_t start = tb.cycle;
  while (!tb.stop) {
    bool more = false;
    for (int p = 0; p < kNumPorts; p++) {
      if (issued[p] >= bursts_per_port) continue;
      more = true;
      if (tb.client[p]->pending() < 6) {
        tb.client[p]->push(tb.traffic.make(p, tb.rng.chance(cfg.p_write), cfg));
        issued[p]++;
      }
    }
    if (!more) break;
    host_mix_step(tb, mix, counts);
    tb.step();
    if ((tb.cycle & 63) == 0) {
      tb.host.check_single_writer();
      tb.host.check_copies(tb.cycle);
    }
    if (tb.cycle - start > limit) {
      Log::get().error("host and client traffic did not finish in %llu cycles", ull(limit));
      tb.stop = true;
    }
  }
  host_drain(tb);
}

void host_stats(Tb& tb, const char* name) {
  std::printf("%s: %llu host requests, %llu writebacks, %llu back-invalidates answered\n", name,
              ull(tb.host.requests_done), ull(tb.host.writebacks_done), ull(tb.host.snoops_answered));
  if (tb.host.requests_done == 0) Log::get().error("%s: no host request completed", name);
  const HostCheckStats& checks = host_check_stats();
  std::printf("%s: %llu held lines checked while traffic ran, %llu back-invalidates of victims seen, %llu lines "
              "found wrong for a while\n",
              name, ull(checks.lines_checked), ull(checks.missing_bi), ull(checks.missing_seen));
}

void random_link(Tb& tb, bool tight) {
  for (int k = 0; k < 3; k++) tb.host.cfg.outbound_credits[k] = tight ? tb.rng.range(1, 3) : tb.rng.range(2, 16);
  tb.host.cfg.p_deliver = tight ? 0.3 : 0.8;
  tb.host.cfg.p_send = tight ? 0.5 : 0.9;
  tb.host.cfg.beat_gap = tight ? 6 : 2;
}

// Three rounds of host and client traffic, each ending at a quiet point with the directory, copies,
// occupancy and credits checked.
void host_rounds(Tb& tb, TrafficCfg cfg, HostMix mix, int bursts, double client_ready, double mem_ready, bool tight,
                 const char* name) {
  random_link(tb, tight);
  if (!host_up(tb)) return;
  set_backpressure(tb, client_ready, mem_ready);
  for (auto& m : tb.mem) {
    m->latency = 20;
    m->jitter = 30;
  }
  for (int round = 0; round < 3 && !tb.stop; round++) {
    run_host_mix(tb, cfg, bursts, mix, 400000);
    check_host_quiet(tb, name);
  }
  expect_host_errors(tb, name, 0, 0);
  host_stats(tb, name);
}

void test_host_rand_mix(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  HostMix mix;
  mix.lines = region_lines(cfg, 256, 4);
  host_rounds(tb, cfg, mix, 300, 1.0, 1.0, false, "host_rand_mix");
}

void test_host_rand_bp(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  HostMix mix;
  mix.lines = region_lines(cfg, 256, 4);
  host_rounds(tb, cfg, mix, 250, 0.6, 0.5, true, "host_rand_bp");
}

void test_host_rand_hot(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 64;
  cfg.p_stash = 0.1;
  HostMix mix;
  mix.p_act = 0.08;
  mix.lines = region_lines(cfg, 64, 1);
  host_rounds(tb, cfg, mix, 300, 1.0, 0.8, false, "host_rand_hot");
}

// More lines than the reduced cache holds, so host-held lines are evicted with back-invalidates.
void test_host_rand_evict(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 24000;
  cfg.p_full_line = 0.6;
  HostMix mix;
  mix.p_act = 0.06;
  mix.max_outstanding = 8;
  mix.lines = region_lines(cfg, 2048, 11);
  host_rounds(tb, cfg, mix, 400, 1.0, 0.7, false, "host_rand_evict");
}

// CASE FILES
struct CaseEvent {
  int64_t at = 0;
  std::string who;   // host, nic, maint, reset-release
  int index = 0;     // agent or port
  std::string what;  // message, access, operation or block/link
  std::string line;
  std::string last;  // last line of a maintenance range
};

// A client access repeated count times, every cycles apart, on one port or on all of them (port -1).
struct CaseStream {
  int64_t at = 0;
  int port = 0;
  std::string what;
  std::string line;  // or read-new
  int64_t every = 1;
  int count = 0;
};

struct CaseCheck {
  std::string name;
  uint64_t cycles = 0;  // bound of done-within and granted-within
};

struct CaseFile {
  std::map<std::string, std::pair<uint64_t, uint64_t>> lines;  // set, tag
  std::string only_way;
  std::vector<std::pair<std::string, bool>> resident;  // name, dirty
  std::vector<std::tuple<int, std::string, std::string>> held;
  std::vector<CaseEvent> events;
  std::vector<CaseStream> streams;
  std::string deliver_first;
  int sweep_first = 0, sweep_last = 0;
  std::vector<CaseCheck> expects;
  int maint_events = 0;
  bool has(const char* check) const {
    for (const auto& e : expects) {
      if (e.name == check) return true;
    }
    return false;
  }
};

uint32_t maint_op(const std::string& name) {
  if (name == "clean") return IA_LLC_MAINT_OP_CLEAN;
  if (name == "inval") return IA_LLC_MAINT_OP_INVAL;
  if (name == "clean-inv") return IA_LLC_MAINT_OP_CLEAN_INV;
  return 0;
}

bool known_access(const std::string& what) {
  return what == "read" || what == "write" || what == "write-full" || what == "stash";
}

bool known_message(const std::string& what) {
  return what == "RdShared" || what == "RdOwn" || what == "DirtyEvict" || what == "CleanEvict";
}

bool parse_port(const std::string& word, int* port) {
  if (word == "all") {
    *port = -1;
    return true;
  }
  char* end = nullptr;
  long value = std::strtol(word.c_str(), &end, 10);
  *port = static_cast<int>(value);
  return !word.empty() && *end == '\0' && value >= 0 && value < kNumPorts;
}

// Reads one statement into the case; false when the line does not parse.
bool parse_statement(const std::string& op, std::istringstream& words, CaseFile& c, int* at_count) {
  if (op == "line") {
    std::string name, kw1, kw2;
    uint64_t set = 0, tag = 0;
    bool ok = static_cast<bool>(words >> name >> kw1 >> set >> kw2 >> tag) && kw1 == "set" && kw2 == "tag";
    c.lines[name] = {set, tag};
    return ok;
  }
  if (op == "setup") {
    std::string kind;
    words >> kind;
    if (kind == "only-way") return static_cast<bool>(words >> c.only_way);
    if (kind == "resident") {
      std::string n, how;
      bool ok = static_cast<bool>(words >> n >> how) && (how == "clean" || how == "dirty");
      c.resident.push_back({n, how == "dirty"});
      return ok;
    }
    if (kind == "host") {
      int agent = 0;
      std::string st, n;
      bool ok = static_cast<bool>(words >> agent >> st >> n) && agent >= 0 && agent < kNumAgents &&
                (st == "S" || st == "E" || st == "M");
      c.held.emplace_back(agent, st, n);
      return ok;
    }
    return false;
  }
  if (op == "at") {
    CaseEvent e;
    bool ok = static_cast<bool>(words >> e.at >> e.who);
    if (!ok) return false;
    if (e.who == "reset-release") {
      ok = static_cast<bool>(words >> e.what) && (e.what == "block" || e.what == "link");
    } else if (e.who == "maint") {
      ok = static_cast<bool>(words >> e.what >> e.line >> e.last) && maint_op(e.what) != 0;
      c.maint_events++;
    } else if (e.who == "host") {
      ok = static_cast<bool>(words >> e.index >> e.what >> e.line) && e.index >= 0 && e.index < kNumAgents &&
           known_message(e.what);
    } else if (e.who == "nic") {
      ok = static_cast<bool>(words >> e.index >> e.what >> e.line) && e.index >= 0 && e.index < kNumPorts &&
           known_access(e.what);
    } else {
      ok = false;
    }
    c.events.push_back(e);
    (*at_count)++;
    return ok;
  }
  if (op == "stream") {
    CaseStream s;
    std::string who, port, kw1, kw2;
    bool ok = static_cast<bool>(words >> s.at >> who >> port >> s.what);
    // read-new stands for the access and its line
    if (ok && s.what == "read-new") {
      s.what = "read";
      s.line = "read-new";
    } else if (ok) {
      ok = static_cast<bool>(words >> s.line) && s.line != "read-new";
    }
    ok = ok && static_cast<bool>(words >> kw1 >> s.every >> kw2 >> s.count);
    ok = ok && who == "nic" && parse_port(port, &s.port) && known_access(s.what) && kw1 == "every" &&
         kw2 == "count" && s.every > 0 && s.count > 0;
    c.streams.push_back(s);
    return ok;
  }
  if (op == "deliver") {
    std::string first, kw, second;
    bool ok = static_cast<bool>(words >> first >> kw >> second) && kw == "before";
    c.deliver_first = first;
    return ok;
  }
  if (op == "sweep") return static_cast<bool>(words >> c.sweep_first >> c.sweep_last) && c.sweep_first <= c.sweep_last;
  if (op == "expect") {
    CaseCheck check;
    if (!(words >> check.name)) return false;
    if (check.name == "done-within" || check.name == "granted-within") {
      c.expects.push_back(check);
      return static_cast<bool>(words >> c.expects.back().cycles) && c.expects.back().cycles > 0;
    }
    static const char* const kPlain[] = {"no-protocol-error", "inclusion", "single-writer", "data",
                                         "complete",          "credits",   "maint-result", "claim-bound"};
    c.expects.push_back(check);
    for (const char* name : kPlain) {
      if (check.name == name) return true;
    }
    return false;
  }
  return false;
}

// The run script names the folder of the case files with +case_dir.
bool load_case(const std::string& name, CaseFile& c) {
  const char* arg = Verilated::threadContextp()->commandArgsPlusMatch("case_dir=");
  std::string dir = (arg && *arg) ? std::string(arg).substr(std::strlen("+case_dir=")) : std::string();
  if (dir.empty()) {
    Log::get().error("no +case_dir given for case %s", name.c_str());
    return false;
  }
  std::string path = dir + "/" + name + ".txt";
  std::ifstream in(path);
  if (!in) {
    Log::get().error("case file %s not found", path.c_str());
    return false;
  }
  std::string text;
  int at_count = 0;
  while (std::getline(in, text)) {
    auto hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream words(text);
    std::string op, extra;
    if (!(words >> op)) continue;
    if (!parse_statement(op, words, c, &at_count) || (words >> extra)) {
      Log::get().error("case %s: cannot read the line '%s'", name.c_str(), text.c_str());
      return false;
    }
  }
  if (at_count < 2) {
    Log::get().error("case %s: fewer than two timed statements", name.c_str());
    return false;
  }

  // every name used is declared, and the maintenance checks have an operation to judge
  std::vector<std::string> used;
  if (!c.only_way.empty()) used.push_back(c.only_way);
  for (const auto& r : c.resident) used.push_back(r.first);
  for (const auto& h : c.held) used.push_back(std::get<2>(h));
  for (const auto& e : c.events) {
    if (!e.line.empty()) used.push_back(e.line);
    if (!e.last.empty()) used.push_back(e.last);
  }
  for (const auto& s : c.streams) {
    if (s.line != "read-new") used.push_back(s.line);
  }
  for (const auto& n : used) {
    if (!c.lines.count(n)) {
      Log::get().error("case %s: line %s is not declared", name.c_str(), n.c_str());
      return false;
    }
  }
  if (c.maint_events > 1) {
    Log::get().error("case %s: more than one maintenance operation", name.c_str());
    return false;
  }
  if (c.maint_events == 0 && (c.has("done-within") || c.has("maint-result"))) {
    Log::get().error("case %s: a maintenance check without a maintenance operation", name.c_str());
    return false;
  }
  return true;
}

uint64_t case_line(const Tb& tb, const CaseFile& c, const std::string& name) {
  auto it = c.lines.find(name);
  if (it == c.lines.end()) {
    Log::get().error("case: line %s is not declared", name.c_str());
    return 0;
  }
  return la_of(it->second.second, it->second.first, 0, tb.build.set_bits());
}
// Leaves line the only usable way of its set. The set is filled, the other fifteen ways are disabled by
// double-bit tag errors, and the error-set table and the error log are cleared again.
bool only_way(Tb& tb, uint64_t line) {
  auto [slice, set] = slice_set(tb, line);
  auto fillers = set_lines(tb, slice, set, kNumWays + 1, 0x1F000);
  read_line(tb, 1, line);
  for (uint64_t f : fillers) {
    if (f != line) read_line(tb, 2, f);
  }
  read_line(tb, 1, line);
  // the hit's row write waits in the tag write buffer and would undo the flips
  tb.steps(100);
  auto row = tb.tag_row(slice, set);
  int keep = tb.find_way(line);
  if (keep < 0) {
    Log::get().error("only-way setup: line %09llx is not resident", ull(line));
    return false;
  }
  // One entry at a time, each found by a hit in the set, because the hit's row read reports the damaged entries.
  for (int w = 0; w < kNumWays && !tb.stop; w++) {
    if (w == keep || !entry_counts(row[w])) continue;
    tb.tag_flip(slice, set, w, 20);
    tb.tag_flip(slice, set, w, 21);
    read_line(tb, 3, line);
    tb.steps(100);
  }
  row = tb.tag_row(slice, set);
  int usable = 0;
  for (int w = 0; w < kNumWays; w++) usable += !entry_disabled(row[w]);
  tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
  tb.steps(10);
  clear_error_log(tb);
  tb.irq_seen = false;
  if (usable != 1 || tb.find_way(line) != keep) {
    Log::get().error("only-way setup: %d usable ways in the set of line %09llx, way %d holds it", usable, ull(line),
                     tb.find_way(line));
    return false;
  }
  return true;
}

// A partial write of eight bytes at a random place in the line.
AxiBurst partial_write(Tb& tb, uint64_t line, int id) {
  AxiBurst b;
  b.write = true;
  b.id = id;
  b.addr = (line << 6) + 8 * tb.rng.below(8);
  b.len = 0;
  b.size = 3;
  tb.traffic.fill_write(b, 0.0);
  return b;
}

// One run of a case: the operation it started, its host requests and its client writes.
struct CaseRun {
  const CaseFile* c = nullptr;
  const char* name = "";
  int shift = 0;

  // maintenance
  uint32_t op = 0;
  uint64_t first = 0, last = 0;
  int64_t named_at = 0;
  size_t ctrl = 0;
  bool pushed = false;
  bool started = false;
  uint64_t start = 0;        // first cycle of the operation
  bool polling = false;
  size_t poll = 0;
  uint64_t poll_at = 0;      // cycle the read was pushed
  uint64_t clear_seen = 0;   // DONE was still clear in this cycle
  bool done = false;
  uint64_t done_by = 0;      // DONE was set no later than this cycle
  bool late_done = false;

  struct Request {
    int agent;
    uint64_t line;
    std::string name;
    bool own;
    uint64_t issued;
    uint64_t granted = 0;
    bool late = false;
  };
  std::vector<Request> requests;
  std::map<uint64_t, int> writes;  // client writes and stashes the case issued, per line
  uint64_t fresh = 0;              // read-new lines issued so far
  std::vector<uint64_t> fresh_sets;
};

constexpr int64_t kMaintLead = 11;  // five back-to-back register writes, then the first cycle of the operation
constexpr uint64_t kFreshTag = 0x40000;
constexpr int kStreamId = 16;

uint64_t fresh_line(Tb& tb, CaseRun& run) {
  uint64_t n = run.fresh++;
  uint64_t sets = run.fresh_sets.size();
  return la_of(kFreshTag + n / sets, run.fresh_sets[n % sets], 0, tb.build.set_bits());
}

void issue_access(Tb& tb, CaseRun& run, int port, const std::string& what, uint64_t line, int id) {
  if (what == "read") {
    tb.client[port]->push(tb.traffic.full_line(false, line, id));
    return;
  }
  run.writes[line]++;
  if (what == "write") {
    tb.client[port]->push(partial_write(tb, line, id));
  } else if (what == "write-full") {
    tb.client[port]->push(tb.traffic.full_line(true, line, id));
  } else {
    tb.client[port]->push(tb.traffic.full_line(true, line, id, 1 << kUserStashBit));
  }
}

void issue_event(Tb& tb, CaseRun& run, const CaseEvent& e) {
  const CaseFile& c = *run.c;
  uint64_t line = case_line(tb, c, e.line);
  if (e.who == "host") {
    bool ok = false;
    if (e.what == "RdShared" || e.what == "RdOwn") {
      bool own = e.what == "RdOwn";
      ok = own ? tb.host.read_own(e.index, line) : tb.host.read_shared(e.index, line);
      if (ok) run.requests.push_back({e.index, line, e.line, own, tb.cycle});
    }
    if (e.what == "DirtyEvict" || e.what == "CleanEvict") {
      // a back-invalidate that arrived first has taken the line, and at this shift the writeback does not cross it
      if (tb.host.state(e.index, line) == HostState::kI && !tb.host.busy(e.index, line)) {
        std::printf("case: agent %d no longer holds %s at cycle %llu, so it sends no %s\n", e.index, e.line.c_str(),
                    ull(tb.cycle), e.what.c_str());
        return;
      }
      ok = tb.host.evict(e.index, line);
    }
    if (!ok) Log::get().error("case: agent %d cannot send %s for %s in its state", e.index, e.what.c_str(), e.line.c_str());
  } else if (e.who == "nic") {
    issue_access(tb, run, e.index, e.what, line, 9);
  } else if (e.who == "maint") {
    run.op = maint_op(e.what);
    run.first = line;
    run.last = case_line(tb, c, e.last);
    run.named_at = e.at;
    tb.apb_driver.push(true, IA_LLC_MAINT_FIRST_LO_OFFSET, static_cast<uint32_t>(run.first << 6));
    tb.apb_driver.push(true, IA_LLC_MAINT_FIRST_HI_OFFSET,
                       static_cast<uint32_t>((run.first << 6) >> 32) & IA_LLC_MAINT_FIRST_HI_ADDR_MASK);
    tb.apb_driver.push(true, IA_LLC_MAINT_LAST_LO_OFFSET, static_cast<uint32_t>(run.last << 6));
    tb.apb_driver.push(true, IA_LLC_MAINT_LAST_HI_OFFSET,
                       static_cast<uint32_t>((run.last << 6) >> 32) & IA_LLC_MAINT_LAST_HI_ADDR_MASK);
    run.ctrl = tb.apb_driver.push(true, IA_LLC_MAINT_CTRL_OFFSET,
                                  (run.op << IA_LLC_MAINT_CTRL_OP_SHIFT) | IA_LLC_MAINT_CTRL_START_MASK);
    run.pushed = true;
  }
}

// A case write to the line whose B had not come before the setup phase of the starting write.
bool written_since_start(Tb& tb, const CaseRun& run, uint64_t line) {
  auto it = run.writes.find(line);
  if (it == run.writes.end()) return false;
  int before = 0;
  for (const auto& client : tb.client) {
    for (const auto& w : client->completed_writes) {
      if (w.first >> 6 == line && w.second < run.start - 2) before++;
    }
  }
  return it->second > before;
}

bool requested_since_start(const CaseRun& run, int agent, uint64_t line, bool own_only) {
  for (const auto& r : run.requests) {
    if (r.agent == agent && r.line == line && (r.own || !own_only) && r.issued + 1 >= run.start) return true;
  }
  return false;
}

// Judged in the cycle the status read that found DONE returns, two cycles after the register was sampled.
void check_maint_result(Tb& tb, const CaseRun& run) {
  const CaseFile& c = *run.c;
  bool cleans = run.op != IA_LLC_MAINT_OP_INVAL;
  bool invalidates = run.op != IA_LLC_MAINT_OP_CLEAN;
  int judged = 0;
  for (const auto& kv : c.lines) {
    uint64_t line = case_line(tb, c, kv.first);
    if (line < run.first || line > run.last) continue;
    if (written_since_start(tb, run, line)) {
      std::printf("%s: shift %d, line %s was written after the start, so its result is free\n", run.name, run.shift,
                  kv.first.c_str());
      continue;
    }
    judged++;
    if (cleans) {
      const Golden::BaseLine& stored = tb.store.line(line_addr(tb, line));
      std::vector<uint32_t> found;
      for (int b = 0; b < kLineBytes; b++) {
        tb.golden.matching_writes(line_addr(tb, line) + static_cast<uint64_t>(b), stored.data[b], run.start,
                                  run.start, &found);
        if (found.empty()) {
          Log::get().error("%s: shift %d, memory byte %d of line %s reads %02x at DONE, not the data the line held at "
                           "the start",
                           run.name, run.shift, b, kv.first.c_str(), stored.data[b]);
          break;
        }
      }
    }
    for (int a = 0; a < kNumAgents; a++) {
      HostState s = tb.host.state(a, line);
      if (s == HostState::kI) continue;
      bool owner = s == HostState::kE || s == HostState::kM;
      if (invalidates && !requested_since_start(run, a, line, false)) {
        Log::get().error("%s: shift %d, agent %d holds line %s in %s at DONE of %s without a request after the start",
                         run.name, run.shift, a, kv.first.c_str(), state_name(s), invalidates && cleans ? "CLEAN_INV" : "INVAL");
      } else if (!invalidates && owner && !requested_since_start(run, a, line, true)) {
        Log::get().error("%s: shift %d, agent %d owns line %s in %s at DONE of CLEAN without a RdOwn after the start",
                         run.name, run.shift, a, kv.first.c_str(), state_name(s));
      }
    }
  }
  if (judged == 0) Log::get().error("%s: shift %d, maint-result found no line of the scope to judge", run.name, run.shift);
}

// Follows the starting write and reads MAINT_STATUS one read after the other.
void poll_maint(Tb& tb, CaseRun& run) {
  const CaseFile& c = *run.c;
  if (run.pushed && !run.started) {
    const ApbDriver::Op* op = tb.apb_driver.result(run.ctrl);
    if (!op || !op->done) return;
    run.started = true;
    run.start = tb.cycle;
    run.clear_seen = run.start;
  }
  if (!run.started || run.done) return;
  if (run.polling) {
    const ApbDriver::Op* op = tb.apb_driver.result(run.poll);
    if (!op || !op->done) return;
    run.polling = false;
    // read data is sampled in the setup phase
    uint64_t sampled = run.poll_at + 1;
    if (op->rdata & IA_LLC_MAINT_STATUS_REFUSED_MASK) {
      Log::get().error("%s: shift %d, the maintenance start was refused with reason %u", run.name, run.shift,
                       reg_field(op->rdata, IA_LLC_MAINT_STATUS_REASON_MASK, IA_LLC_MAINT_STATUS_REASON_SHIFT));
      run.done = true;
      return;
    }
    if (op->rdata & IA_LLC_MAINT_STATUS_DONE_MASK) {
      run.done = true;
      run.done_by = sampled;
      if (c.has("maint-result")) check_maint_result(tb, run);
    } else {
      run.clear_seen = sampled;
      for (const auto& check : c.expects) {
        if (check.name == "done-within" && !run.late_done && sampled > run.start + check.cycles) {
          run.late_done = true;
          Log::get().error("%s: shift %d, MAINT_STATUS.DONE still clear %llu cycles after the start, bound %llu",
                           run.name, run.shift, ull(sampled - run.start), ull(check.cycles));
        }
      }
    }
  }
  if (!run.polling && !run.done) {
    run.poll_at = tb.cycle;
    run.poll = tb.apb_driver.push(false, IA_LLC_MAINT_STATUS_OFFSET);
    run.polling = true;
  }
}

// A request counts as sent in the cycle after the test hands it to its agent, and as granted once the agent has its
// GO and both data beats, so the time taken is a few cycles longer than from the request at the pins to its GO.
void check_grants(Tb& tb, CaseRun& run, uint64_t bound) {
  for (auto& r : run.requests) {
    if (r.granted || r.late || tb.cycle <= r.issued + 1 + bound) continue;
    r.late = true;
    tb.host.describe(stdout);
    Log::get().error("%s: shift %d, agent %d %s of line %s not granted %llu cycles after it was sent, bound %llu",
                     run.name, run.shift, r.agent, r.own ? "RdOwn" : "RdShared", r.name.c_str(),
                     ull(tb.cycle - r.issued - 1), ull(bound));
  }
}

struct StreamRun {
  const CaseStream* stream;
  int port;
  int issued;
};

// One run of a case at one shift of its second timed statement.
// Longest wait of the host requests of a case against the claim bound, over all shifts.
struct ClaimSummary {
  int64_t wait = -1;
  int64_t bound = 0;
  int64_t held = 0;
  int64_t answers = 0;
  int shift = 0;
  int64_t most_slack = -1;
  int grants = 0;
};

ClaimSummary claim_summary;

// The wait bound of a host request whose line is resident or pending (Slice actions under Host coherence
// port): T + 52 cycles from reaching its slice to its granting pass, and R + 34 more when it snoops. A request that
// meets a turn of the clients may wait 97 cycles longer, and claims only from its first pass after the turn.
void check_claim_bound(Tb& tb, const char* name, int shift) {
  constexpr int64_t kFirstAndReplay = 52;
  constexpr int64_t kSnoopReplay = 34;
  constexpr int64_t kTurn = 97;
  for (const auto& r : tb.claim_records()) {
    int64_t first = r[Tb::kClaimFirst];
    int64_t held = r[Tb::kClaimFree] >= 0 ? r[Tb::kClaimFree] - first : 0;
    bool snooped = r[Tb::kClaimSnoop] >= 0;
    bool turn = r[Tb::kClaimTurn] != 0;
    if (snooped && r[Tb::kClaimAnswer] < 0) {
      Log::get().error("%s: shift %d, a request snooped and was granted with no answer taken", name, shift);
      continue;
    }
    int64_t answers = snooped ? r[Tb::kClaimAnswer] - r[Tb::kClaimSnoop] : 0;
    int64_t bound = held + kFirstAndReplay + (turn ? kTurn : 0) + (snooped ? answers + kSnoopReplay : 0);
    int64_t wait = r[Tb::kClaimGrant] - r[Tb::kClaimArrive];
    std::printf("%s: shift %d, granting pass %lld cycles after the request reached its slice (first pass at %lld, "
                "T %lld, R %lld, %s, %s, bound %lld, client starts %lld)\n",
                name, shift, static_cast<long long>(wait), static_cast<long long>(first - r[Tb::kClaimArrive]),
                static_cast<long long>(held), static_cast<long long>(answers), snooped ? "snooped" : "no snoop",
                turn ? "met a turn" : "no turn", static_cast<long long>(bound),
                static_cast<long long>(r[Tb::kClaimStarts]));
    if (r[Tb::kClaimStarts] != 0) {
      Log::get().error("%s: shift %d, %lld client transactions started on the line after the request's claiming pass",
                       name, shift, static_cast<long long>(r[Tb::kClaimStarts]));
    }
    if (wait > bound) {
      Log::get().error("%s: shift %d, granting pass %lld cycles after the request reached its slice, bound %lld",
                       name, shift, static_cast<long long>(wait), static_cast<long long>(bound));
    }
    claim_summary.grants++;
    if (wait > claim_summary.wait) {
      claim_summary.wait = wait;
      claim_summary.bound = bound;
      claim_summary.held = held;
      claim_summary.answers = answers;
      claim_summary.shift = shift;
    }
    if (claim_summary.most_slack < 0 || bound - wait < claim_summary.most_slack) claim_summary.most_slack = bound - wait;
  }
}

void run_case_once(Tb& tb, const CaseFile& c, int shift, const char* name) {
  int64_t block_at = 0, link_at = 0;
  bool link_case = false;
  std::vector<CaseEvent> events = c.events;
  int timed = 0;
  for (auto& e : events) {
    if (timed++ == 1) e.at += shift;
    if (e.who == "reset-release") {
      link_case = true;
      (e.what == "block" ? block_at : link_at) = e.at;
    }
  }
  tb.host.cfg = HostLinkCfg();
  tb.host.cfg.dbi_first = c.deliver_first == "DBI";
  tb.host.cfg.drsp_first = c.deliver_first == "DRSP" || c.deliver_first == "DDAT";
  tb.link_offset = link_case ? link_at - block_at : 0;
  if (!host_up(tb)) return;
  uint64_t reset_release = tb.reset_release;

  if (!c.only_way.empty() && !only_way(tb, case_line(tb, c, c.only_way))) return;
  for (const auto& r : c.resident) {
    uint64_t line = case_line(tb, c, r.first);
    if (r.second) {
      write_line(tb, 2, line);
    } else {
      read_line(tb, 2, line);
    }
  }
  for (const auto& h : c.held) {
    int agent = std::get<0>(h);
    uint64_t line = case_line(tb, c, std::get<2>(h));
    const std::string& st = std::get<1>(h);
    bool ok = st == "S" ? tb.host.read_shared(agent, line) : tb.host.read_own(agent, line);
    host_drain(tb);
    if (st == "M") ok = ok && tb.host.store_line(agent, line);
    HostState want = st == "S" ? HostState::kS : st == "E" ? HostState::kE : HostState::kM;
    if (!ok || tb.host.state(agent, line) != want) {
      Log::get().error("case setup: agent %d holds %s in %s, expected %s", agent, std::get<2>(h).c_str(),
                       state_name(tb.host.state(agent, line)), st.c_str());
      return;
    }
  }
  if (tb.stop) return;

  CaseRun run;
  run.c = &c;
  run.name = name;
  run.shift = shift;
  std::vector<uint64_t> case_sets;
  for (const auto& kv : c.lines) case_sets.push_back(kv.second.first);
  for (uint64_t set = 0; set < static_cast<uint64_t>(tb.build.sets_per_slice); set++) {
    if (std::find(case_sets.begin(), case_sets.end(), set) == case_sets.end()) run.fresh_sets.push_back(set);
  }
  uint64_t granted_bound = 0;
  for (const auto& check : c.expects) {
    if (check.name == "granted-within") granted_bound = check.cycles;
  }
  tb.host.on_grant = [&run, &tb](int agent, uint64_t line) {
    for (auto& r : run.requests) {
      if (r.agent == agent && r.line == line && !r.granted) {
        r.granted = tb.cycle;
        break;
      }
    }
  };
  for (auto& client : tb.client) {
    client->record_writes = true;
    client->completed_writes.clear();
  }
  // +claim_trace also arms the probe, which then prints every event of the line
  const char* trace = Verilated::threadContextp()->commandArgsPlusMatch("claim_trace");
  if (c.has("claim-bound") || (trace && *trace)) {
    for (const auto& e : events) {
      if (e.who == "host") {
        tb.claim_watch(case_line(tb, c, e.line));
        break;
      }
    }
  }

  // Timed statements count from one base. Those of a link case count from the block's reset release, the others
  // start in the next cycle, or later when a shift or the lead of a maintenance start places one before cycle 0.
  auto issue_time = [](const CaseEvent& e) { return e.who == "maint" ? e.at - kMaintLead : e.at; };
  int64_t earliest = 0;
  for (const auto& e : events) {
    if (e.who != "reset-release") earliest = std::min(earliest, issue_time(e));
  }
  for (const auto& s : c.streams) earliest = std::min(earliest, s.at);
  int64_t base = link_case ? static_cast<int64_t>(reset_release) - block_at
                           : static_cast<int64_t>(tb.cycle) + 1 - earliest;
  std::stable_sort(events.begin(), events.end(),
                   [&](const CaseEvent& a, const CaseEvent& b) { return issue_time(a) < issue_time(b); });
  std::vector<StreamRun> streams;
  uint64_t stream_accesses = 0;
  for (const auto& s : c.streams) {
    for (int p = 0; p < kNumPorts; p++) {
      if (s.port >= 0 && p != s.port) continue;
      streams.push_back({&s, p, 0});
      stream_accesses += static_cast<uint64_t>(s.count);
    }
  }

  // the cycle watchdog counts per run, and a long stream drains for longer
  tb.max_cycles = tb.cycle + 400000 + 8 * stream_accesses;
  uint64_t drain_limit = kHostDrain + 8 * stream_accesses;
  size_t next = 0;
  uint64_t last_issue = 0;
  while (!tb.stop) {
    int64_t now = static_cast<int64_t>(tb.cycle) - base;
    while (next < events.size() && issue_time(events[next]) <= now) {
      if (events[next].who != "reset-release") issue_event(tb, run, events[next]);
      next++;
      last_issue = tb.cycle;
    }
    bool streaming = false;
    for (auto& s : streams) {
      const CaseStream& cs = *s.stream;
      while (s.issued < cs.count && cs.at + cs.every * s.issued <= now) {
        uint64_t line = cs.line == "read-new" ? fresh_line(tb, run) : case_line(tb, c, cs.line);
        issue_access(tb, run, s.port, cs.what, line, kStreamId + (s.issued & 7));
        s.issued++;
        last_issue = tb.cycle;
      }
      streaming = streaming || s.issued < cs.count;
    }
    poll_maint(tb, run);
    if (granted_bound) check_grants(tb, run, granted_bound);
    bool waiting = run.pushed && !run.done;
    if (next >= events.size() && !streaming && !waiting) break;
    if (next >= events.size() && !streaming && tb.cycle > last_issue + drain_limit) {
      Log::get().error("%s: shift %d, no MAINT_STATUS.DONE %llu cycles after the last statement", name, shift,
                       ull(drain_limit));
      break;
    }
    tb.step();
  }
  // the clients and agents drain with the grant bound still checked
  uint64_t drain_start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle()) && tb.cycle - drain_start < drain_limit) {
    tb.step();
    if (granted_bound) check_grants(tb, run, granted_bound);
  }
  host_drain(tb, drain_limit);
  tb.host.on_grant = nullptr;
  for (auto& client : tb.client) {
    client->record_writes = false;
    client->completed_writes.clear();
  }
  if (run.started && run.done_by) {
    std::printf("%s: shift %d, operation started at case cycle %lld (named %lld), DONE set %llu to %llu cycles "
                "after its start\n",
                name, shift, static_cast<long long>(static_cast<int64_t>(run.start) - base),
                static_cast<long long>(run.named_at), ull(run.clear_seen - run.start + 1),
                ull(run.done_by - run.start));
  } else if (run.started) {
    std::printf("%s: shift %d, operation started at case cycle %lld (named %lld), no DONE seen\n", name, shift,
                static_cast<long long>(static_cast<int64_t>(run.start) - base), static_cast<long long>(run.named_at));
  }
  for (const auto& r : run.requests) {
    if (r.granted) {
      std::printf("%s: shift %d, agent %d %s of line %s granted %llu cycles after it was sent\n", name, shift, r.agent,
                  r.own ? "RdOwn" : "RdShared", r.name.c_str(), ull(r.granted - r.issued - 1));
    }
  }
  if (tb.stop) return;
  if (run.done) tb.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK | IA_LLC_MAINT_STATUS_REFUSED_MASK);

  for (const auto& check : c.expects) {
    if (check.name == "no-protocol-error") {
      expect_host_errors(tb, name, 0, 0);
    } else if (check.name == "inclusion") {
      check_directory(tb, name);
    } else if (check.name == "single-writer") {
      tb.host.check_single_writer();
    } else if (check.name == "data") {
      tb.host.check_copies(tb.cycle);
      for (const auto& kv : c.lines) read_line(tb, 6, case_line(tb, c, kv.first));
    } else if (check.name == "credits") {
      if (!tb.host.credits_full()) {
        tb.host.describe(stdout);
        Log::get().error("%s: host credits not all back at the end", name);
      }
    } else if (check.name == "granted-within") {
      for (const auto& r : run.requests) {
        if (!r.granted) Log::get().error("%s: shift %d, agent %d request of %s never granted", name, shift, r.agent, r.name.c_str());
      }
    } else if (check.name == "done-within" || check.name == "maint-result") {
      if (!run.done) Log::get().error("%s: shift %d, the operation never set DONE", name, shift);
    } else if (check.name == "claim-bound") {
      check_claim_bound(tb, name, shift);
    }
  }
}

// The arbiter cycle of a statement is not visible at the pins, so the sweep is widened by four cycles on each side
// to cover the path difference between the host and client inputs.
void run_case(Tb& tb, const char* file, const char* name) {
  CaseFile c;
  if (!load_case(file, c)) return;
  claim_summary = ClaimSummary();
  for (int shift = c.sweep_first - 4; shift <= c.sweep_last + 4 && !tb.stop; shift++) {
    run_case_once(tb, c, shift, name);
    tb.cover.hit(std::string("host.case.") + file);
    // a long case shows its progress even when the run is stopped from outside
    std::printf("%s: shift %d ended at cycle %llu\n", name, shift, ull(tb.cycle));
    std::fflush(stdout);
  }
  if (c.has("claim-bound") && !tb.stop) {
    if (claim_summary.grants == 0) {
      Log::get().error("%s: the probe saw no grant of the watched line", name);
      return;
    }
    std::printf("MEASURED %s: %d grants, longest granting pass %lld cycles after the request reached its slice "
                "(shift %d, T %lld, R %lld, bound %lld), least slack %lld cycles\n",
                name, claim_summary.grants, static_cast<long long>(claim_summary.wait), claim_summary.shift,
                static_cast<long long>(claim_summary.held), static_cast<long long>(claim_summary.answers),
                static_cast<long long>(claim_summary.bound), static_cast<long long>(claim_summary.most_slack));
  }
}

void test_host_case_victim_older_pass(Tb& tb) { run_case(tb, "model_victim_older_pass", "host_case_victim_older_pass"); }
void test_host_case_victim_merge(Tb& tb) { run_case(tb, "model_victim_merge", "host_case_victim_merge"); }
void test_host_case_wb_behind_victim(Tb& tb) {
  run_case(tb, "model_writeback_behind_victim", "host_case_wb_behind_victim");
}
void test_host_case_link_credits_reset(Tb& tb) {
  run_case(tb, "model_link_credits_reset", "host_case_link_credits_reset");
}
void test_host_case_walker_lock(Tb& tb) { run_case(tb, "model_walker_lock", "host_case_walker_lock"); }
void test_host_case_host_claim(Tb& tb) { run_case(tb, "model_host_claim", "host_case_host_claim"); }
void test_host_case_hit_wait(Tb& tb) { run_case(tb, "model_host_hit_wait", "host_case_hit_wait"); }
void test_host_hit_claim_eight(Tb& tb) { run_case(tb, "hit_claim_eight", "host_hit_claim_eight"); }
void test_host_hit_claim_turns(Tb& tb) { run_case(tb, "hit_claim_turns", "host_hit_claim_turns"); }
void test_host_case_tracker_owed(Tb& tb) { run_case(tb, "model_tracker_owed", "host_case_tracker_owed"); }
void test_host_case_clean_rdown(Tb& tb) { run_case(tb, "model_clean_rdown", "host_case_clean_rdown"); }

// DIRECTED TESTS
// A client write back-invalidates an M holder whose DirtyEvict of the line is on its way, at offsets of
// -6 to 6 cycles. The writeback is absorbed and answered, and the agent answers RspI after WbCmp.
void test_host_bi_cross_wb(Tb& tb) {
  tb.host.cfg.p_deliver = 1.0;
  if (!host_up(tb)) return;
  const uint64_t base = 0x2400000 >> 6;
  for (int offset = -6; offset <= 6 && !tb.stop; offset++) {
    uint64_t line = base + static_cast<uint64_t>(offset + 6) * 13;
    int agent = (offset + 6) % kNumAgents;
    tb.host.read_own(agent, line);
    host_drain(tb);
    tb.host.store_line(agent, line);
    bool full = (offset & 1) != 0;
    for (int t = -6; t <= 6 && !tb.stop; t++) {
      if (t == 0) tb.client[offset & 7]->push(full ? tb.traffic.full_line(true, line, 3) : partial_write(tb, line, 3));
      if (t == offset) tb.host.evict(agent, line);
      tb.step();
    }
    host_drain(tb);
    read_line(tb, 5, line);
  }
  check_host_quiet(tb, "host_bi_cross_wb");
  expect_host_errors(tb, "host_bi_cross_wb", 0, 0);
  if (tb.cover.count("host.bi_crosses_writeback") == 0 && tb.cover.count("host.bi_held_for_wbcmp") == 0) {
    std::printf("host_bi_cross_wb: no back-invalidate met an outstanding writeback\n");
  }
}

// A stash from port 0 or 1 to a line that an agent holds modified.
void test_host_stash_modified(Tb& tb) {
  if (!host_up(tb)) return;
  const uint64_t base = 0x2800000 >> 6;
  for (int k = 0; k < 16 && !tb.stop; k++) {
    uint64_t line = base + static_cast<uint64_t>(k) * 37;
    int agent = k % kNumAgents;
    tb.host.read_own(agent, line);
    host_drain(tb);
    if (k & 1) {
      tb.host.store_line(agent, line);
    } else {
      tb.host.store(agent, (line << 6) + static_cast<uint64_t>(k), 0x5A);
    }
    tb.client[k & 1]->push(tb.traffic.full_line(true, line, 4, 1 << kUserStashBit));
    host_drain(tb);
    if (tb.host.state(agent, line) != HostState::kI) {
      Log::get().error("agent %d still holds line %09llx in %s after a stash to it", agent, ull(line),
                       state_name(tb.host.state(agent, line)));
    }
    read_line(tb, 4 + (k & 3), line);
  }
  check_host_quiet(tb, "host_stash_modified");
  expect_host_errors(tb, "host_stash_modified", 0, 0);
}

// Four same-ID FIXED read bursts of 16 beats on port 3 read a line that is not resident, and a RdOwn of the line
// is started at an offset that sweeps across them. The agent stores the whole line as soon as it is granted and
// gives it back with DirtyEvict. Beats that come after the fill data wait for the install, and the host request
// waits for it too, so replays, new beats and the request meet at the install. Same-ID reads of one line are placed
// in issue order, so once a beat returns the agent's data no later beat may return the data from before it.
void test_host_fixed_read_own(Tb& tb) {
  if (!host_up(tb)) return;
  constexpr int kBursts = 4;
  constexpr int kBeats = 16;
  const uint64_t base = 0x2c00000 >> 6;
  std::vector<std::pair<int, uint64_t>> granted;
  tb.host.on_grant = [&granted](int agent, uint64_t line) { granted.push_back({agent, line}); };
  AxiClient& reader = *tb.client[3];
  reader.record_beats = true;
  int trials = 0;
  int crossed = 0;
  int went_back = 0;
  for (int offset = 0; offset <= 120 && !tb.stop; offset += 3) {
    uint64_t line = base + static_cast<uint64_t>(offset) * 7;
    int agent = (offset / 3) % kNumAgents;
    reader.beats.clear();
    granted.clear();
    for (int b = 0; b < kBursts; b++) {
      AxiBurst read;
      read.write = false;
      read.id = 77;
      read.addr = line << 6;
      read.len = kBeats - 1;
      read.size = 5;
      read.burst = kFixed;
      reader.push(read);
    }
    std::array<uint8_t, kLineBytes> stored{};
    bool have_store = false;
    for (int t = 0; t < 400 && !tb.stop; t++) {
      if (t == offset) tb.host.read_own(agent, line);
      for (auto it = granted.begin(); it != granted.end();) {
        if (!have_store && it->first == agent && it->second == line && tb.host.store_line(agent, line)) {
          tb.host.copy_of(agent, line, &stored);
          have_store = true;
          tb.host.evict(agent, line);
        }
        it = granted.erase(it);
      }
      tb.step();
    }
    host_drain(tb);
    if (tb.stop) break;
    trials++;
    if (!have_store) {
      Log::get().error("host_fixed_read_own: offset %d: agent %d was not granted line %09llx", offset, agent, ull(line));
      continue;
    }
    if (reader.beats.size() != static_cast<size_t>(kBursts * kBeats)) {
      Log::get().error("host_fixed_read_own: offset %d: %zu beats returned, %d expected", offset, reader.beats.size(),
                       kBursts * kBeats);
      continue;
    }
    // every beat is the lower half of the line
    auto is_new = [&](const AxiClient::BeatRecord& beat) {
      return std::equal(beat.data.begin(), beat.data.end(), stored.begin());
    };
    int first_new = -1;
    for (int n = 0; n < kBursts * kBeats; n++) {
      bool fresh = is_new(reader.beats[static_cast<size_t>(n)]);
      if (fresh && first_new < 0) first_new = n;
      if (!fresh && first_new >= 0) {
        went_back++;
        Log::get().error("host_fixed_read_own: offset %d: beat %d of line %09llx returned the data from before the "
                         "agent's store, after beat %d had returned the agent's data",
                         offset, n, ull(line), first_new);
        break;
      }
    }
    if (first_new > 0) crossed++;
  }
  tb.host.on_grant = nullptr;
  reader.record_beats = false;
  std::printf("MEASURED host_fixed_read_own: %d trials, %d with the store between the first and the last beat, %d "
              "with a beat back to older data\n",
              trials, crossed, went_back);
  if (crossed == 0) Log::get().error("host_fixed_read_own: the sweep never placed the agent's store inside the reads");
  check_host_quiet(tb, "host_fixed_read_own");
  expect_host_errors(tb, "host_fixed_read_own", 0, 0);
}

// A dirty line that agents hold in S takes an uncorrectable data error in half 0 and is then evicted. The
// back-invalidates are answered, the victim goes to memory with that half poisoned, and reads get SLVERR there.
void test_host_dirty_victim_uncorr(Tb& tb) {
  if (!host_up(tb)) return;
  clear_error_log(tb);
  const int slice = 1;
  const uint64_t set = 77;
  auto lines = set_lines(tb, slice, set, 4, 0x2200);
  uint64_t victim = lines[0];
  // host-held lines are evicted last, so the line is left the only way of its set
  if (!only_way(tb, victim)) return;
  write_line(tb, 0, victim);
  tb.host.read_shared(2, victim);
  tb.host.read_shared(5, victim);
  host_drain(tb);
  int way = tb.find_way(victim);
  if (way < 0) {
    Log::get().error("line %09llx is not resident after its write", ull(victim));
    return;
  }
  auto bits = data_word_bits(0, 1);
  tb.data_flip(slice, set, way, bits[3]);
  tb.data_flip(slice, set, way, bits[9]);
  tb.golden.poison_half(victim << 6, 0, true, tb.cycle);
  tb.steps(100);
  for (size_t k = 1; k < lines.size() && !tb.stop && tb.find_way(victim) >= 0; k++) {
    tb.client[k % kNumPorts]->push(tb.traffic.full_line(true, lines[k], 2));
    host_drain(tb);
  }
  if (tb.find_way(victim) >= 0) {
    Log::get().error("line %09llx was not evicted by %zu misses in its set", ull(victim), lines.size() - 1);
    return;
  }
  for (int a : {2, 5}) {
    if (tb.host.state(a, victim) != HostState::kI) Log::get().error("agent %d kept the evicted line", a);
  }
  uint64_t slverr_before = slverr_beats(tb);
  read_line(tb, 6, victim);
  uint64_t beats = slverr_beats(tb) - slverr_before;
  if (beats == 0) Log::get().error("no SLVERR on a read of the evicted line with a poisoned half");
  if (err_count(tb, IA_LLC_ERR_DATA_UNCORR) == 0) Log::get().error("no ErrDataUncorr for the dirty victim");
  check_host_quiet(tb, "host_dirty_victim_uncorr");
  expect_host_errors(tb, "host_dirty_victim_uncorr", 0, 0);
}

// Every way of one set is held by agents, and sixteen client write misses to the set evict them all while the
// link delivers slowly, so every way waits for its back-invalidates at once. The reserved entries let it drain.
void test_host_set_all_bi(Tb& tb) {
  tb.host.cfg.outbound_credits = {kMaxLinkCredits, 8, 8};
  if (!host_up(tb)) return;
  const int slice = 2;
  const uint64_t set = 140;
  auto held = set_lines(tb, slice, set, kNumWays, 0x3300);
  auto misses = set_lines(tb, slice, set, kNumWays, 0x3400);
  for (int w = 0; w < kNumWays; w++) {
    int agent = w % kNumAgents;
    if (w & 1) {
      tb.host.read_own(agent, held[w]);
    } else {
      tb.host.read_shared(agent, held[w]);
      tb.host.read_shared((agent + 3) % kNumAgents, held[w]);
    }
  }
  host_drain(tb);
  for (int w = 1; w < kNumWays; w += 2) tb.host.store_line(w % kNumAgents, held[w]);
  // hold every back-invalidate until all misses are in, with host requests to the set behind them
  tb.host.hold_delivery.fill(true);
  for (int w = 0; w < kNumWays; w++) tb.client[w % kNumPorts]->push(tb.traffic.full_line(true, misses[w], 6));
  tb.steps(600);
  tb.host.hold_delivery.fill(false);
  host_drain(tb);
  for (int w = 0; w < kNumWays; w++) {
    for (int a = 0; a < kNumAgents; a++) {
      if (tb.host.state(a, held[w]) != HostState::kI && tb.find_way(held[w]) < 0) {
        Log::get().error("agent %d holds line %09llx that is no longer resident", a, ull(held[w]));
      }
    }
  }
  for (int w = 0; w < kNumWays; w++) read_line(tb, w % kNumPorts, held[w]);
  // host requests to the set while every way is locked
  for (int w = 0; w < 8; w++) tb.host.read_shared(w, misses[w]);
  tb.host.hold_delivery.fill(true);
  for (int w = 8; w < kNumWays; w++) tb.client[w % kNumPorts]->push(tb.traffic.full_line(true, held[w], 7));
  tb.steps(300);
  tb.host.hold_delivery.fill(false);
  host_drain(tb);
  check_host_quiet(tb, "host_set_all_bi");
  expect_host_errors(tb, "host_set_all_bi", 0, 0);
  if (tb.cover.count("host.snoop_inv") < kNumWays) {
    Log::get().error("%llu back-invalidates answered, expected at least %d", ull(tb.cover.count("host.snoop_inv")),
                     kNumWays);
  }
}

// The link level rises before, with and after the block's, and requests move at once.
void test_host_link_order(Tb& tb) {
  const uint64_t line = 0x2C00000 >> 6;
  uint64_t block_after = 0;
  std::vector<int64_t> offsets = {-8, -1, 0, 1, 8};
  for (size_t k = 0; k < offsets.size() + 3 && !tb.stop; k++) {
    // the last three runs place the link level around the block's, measured in the first run
    int64_t offset = k < offsets.size() ? offsets[k] : static_cast<int64_t>(block_after) - 1 + static_cast<int64_t>(k - offsets.size());
    tb.link_offset = offset;
    tb.host.cfg = HostLinkCfg();
    tb.host.cfg.outbound_credits = {1 + static_cast<int>(k), kMaxLinkCredits, 2};
    tb.assert_reset(kResetCycles);
    // a request waits in the agent before the link is up and goes out in the first cycle it can
    tb.host.read_own(static_cast<int>(k) % kNumAgents, line + k);
    tb.wait_ready(kInitLimit);
    if (!wait_link(tb)) return;
    if (k == 0) block_after = tb.host.block_rise_cycle() - tb.reset_release;
    uint64_t init = static_cast<uint64_t>(tb.build.sets_per_slice / 8);
    if (tb.host.block_rise_cycle() < tb.reset_release + init) {
      Log::get().error("host_link_ready_o rose %llu cycles after reset, before the %llu-cycle tag initialization",
                       ull(tb.host.block_rise_cycle() - tb.reset_release), ull(init));
    }
    host_drain(tb);
    tb.client[2]->push(tb.traffic.full_line(false, line + k, 1));
    host_drain(tb);
    check_host_quiet(tb, "host_link_order");
    expect_host_errors(tb, "host_link_order", 0, 0);
  }
  std::printf("host_link_order: the block raised its level %llu cycles after reset\n", ull(block_after));
}

// Block reset in mid-traffic with agents active; the link model is reset with it.
void test_host_reset_mid(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  HostMix mix;
  mix.lines = region_lines(cfg, 256, 4);
  random_link(tb, false);
  if (!host_up(tb)) return;
  std::vector<int> counts(kNumAgents, 0);
  for (int round = 0; round < 3 && !tb.stop; round++) {
    uint64_t stop_at = tb.cycle + 1500 + tb.rng.below(1500);
    while (!tb.stop && tb.cycle < stop_at) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < 6) tb.client[p]->push(tb.traffic.make(p, tb.rng.chance(0.5), cfg));
      }
      host_mix_step(tb, mix, counts);
      tb.step();
    }
    std::fill(counts.begin(), counts.end(), 0);
    if (!host_up(tb)) return;
    tb.cover.hit("host.reset_mid_traffic");
  }
  run_host_mix(tb, cfg, 100, mix, 200000);
  check_host_quiet(tb, "host_reset_mid");
  expect_host_errors(tb, "host_reset_mid", 0, 0);
  host_stats(tb, "host_reset_mid");
}

// Each kind of unexpected message is logged, dropped, and writebacks are still answered.
void test_host_unexpected(Tb& tb) {
  // messages and a credit while the link level is low
  tb.link_offset = 1000000;
  if (!bring_up(tb)) return;
  tb.steps(100);
  clear_error_log(tb);
  HostPinsOut pins;
  pins.hreq_valid = true;
  pins.hreq = {1, kRdShared, 0x3000000 >> 6};
  tb.host.force_pins(pins);
  HostPinsOut credit;
  credit.ddat_credit = true;
  tb.host.force_pins(credit);
  tb.steps(20);
  uint32_t low = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  if (low < 2) Log::get().error("ErrHostProto %u after a message and a credit while the link level was low", low);
  tb.cover.hit("host.unexpected.level_low");

  tb.link_offset = 0;
  if (!host_up(tb)) return;
  clear_error_log(tb);
  const uint64_t base = 0x3100000 >> 6;
  uint32_t proto = 0, orphan = 0;

  // GOAck with no grant pending
  tb.host.send_raw_response(0, kGoAck, base);
  host_drain(tb);
  expect_host_errors(tb, "GOAck with no grant", ++proto, orphan);
  tb.cover.hit("host.unexpected.goack");

  // a response with no back-invalidate outstanding
  read_line(tb, 0, base + 1);
  tb.host.send_raw_response(1, kRspI, base + 1);
  host_drain(tb);
  expect_host_errors(tb, "RspI with no back-invalidate", ++proto, orphan);
  tb.cover.hit("host.unexpected.response");

  // RspS to a BISnpInv, followed by the right answer
  tb.host.read_shared(2, base + 2);
  host_drain(tb);
  tb.host.wrong_answer_once = true;
  write_line(tb, 3, base + 2);
  host_drain(tb);
  if (tb.host.wrong_answers_sent != 1) Log::get().error("the agent sent no RspS to a BISnpInv");
  expect_host_errors(tb, "RspS to BISnpInv", ++proto, orphan);
  tb.cover.hit("host.unexpected.rsps_to_inv");

  // an orphan DirtyEvict of a line neither resident nor held is written to memory and answered
  std::array<uint8_t, kLineBytes> data{};
  for (auto& b : data) b = static_cast<uint8_t>(tb.rng.next());
  uint64_t orphan_line = base + 3;
  uint32_t wid = tb.golden.open_write(-10, 0, tb.cycle);
  for (int b = 0; b < kLineBytes; b++) tb.golden.write_byte(wid, (orphan_line << 6) + b, data[b]);
  tb.host.send_raw_writeback(4, kDirtyEvict, orphan_line, &data);
  host_drain(tb);
  tb.golden.close_write(wid, tb.cycle);
  expect_host_errors(tb, "orphan DirtyEvict", proto, ++orphan);
  read_line(tb, 1, orphan_line);
  tb.cover.hit("host.unexpected.orphan_wb");

  // a writeback of a resident line the agent does not hold is dropped, and its data discarded
  read_line(tb, 0, base + 4);
  std::array<uint8_t, kLineBytes> junk{};
  junk.fill(0xEE);
  tb.host.send_raw_writeback(5, kDirtyEvict, base + 4, &junk);
  host_drain(tb);
  expect_host_errors(tb, "DirtyEvict of a line the agent does not hold", ++proto, orphan);
  read_line(tb, 2, base + 4);
  tb.cover.hit("host.unexpected.writeback");

  if (tb.host.writebacks_done != 2) {
    Log::get().error("%llu WbCmp for the two unexpected writebacks", ull(tb.host.writebacks_done));
  }
  check_host_quiet(tb, "host_unexpected");
}

// An answer from an agent whose back-invalidate the block has decided but not yet sent is unexpected. The only
// DBI credit is held by a snoop that the link keeps from agent 0, so the BISnpInv of a client write to a line that
// agent 1 shares waits in its slice while agent 1 answers it early. The early RspI is logged and dropped, the
// line stays locked, and the write completes only after the proper answer to the BISnpInv when it is sent.
void test_host_early_answer(Tb& tb) {
  tb.host.cfg.outbound_credits = {1, 8, 8};
  if (!host_up(tb)) return;
  clear_error_log(tb);
  const uint64_t base = 0x3200000 >> 6;
  const uint64_t blocker = base;
  const uint64_t line = base + 1;
  tb.host.read_shared(0, blocker);
  tb.host.read_shared(1, line);
  host_drain(tb);
  if (tb.host.state(0, blocker) != HostState::kS || tb.host.state(1, line) != HostState::kS) {
    Log::get().error("host_early_answer: agents 0 and 1 did not get their shared copies");
    return;
  }

  // the snoop of the blocker takes the only DBI credit and stays in the link
  tb.host.hold_delivery[0] = true;
  tb.client[0]->push(tb.traffic.full_line(true, blocker, 1));
  uint64_t start = tb.cycle;
  while (!tb.stop && tb.host.dbi_credits_at_block() != 0 && tb.cycle - start < 500) tb.step();
  if (tb.host.dbi_credits_at_block() != 0) {
    Log::get().error("host_early_answer: the block kept its DBI credit, so the blocker's BISnpInv was never sent");
    return;
  }

  // the write's BISnpInv to agent 1 is decided and cannot be sent
  tb.client[4]->push(tb.traffic.full_line(true, line, 2));
  tb.steps(200);
  if (tb.host.bi_outstanding(1, line)) {
    Log::get().error("host_early_answer: the BISnpInv of line %09llx reached agent 1 without a DBI credit", ull(line));
    return;
  }
  if (tb.client[4]->pending() == 0) {
    Log::get().error("host_early_answer: the write of line %09llx completed before agent 1 answered", ull(line));
  }

  // the early answer
  tb.host.send_raw_response(1, kRspI, line);
  tb.steps(200);
  expect_host_errors(tb, "early RspI", 1, 0);
  if (tb.client[4]->pending() == 0) {
    Log::get().error("host_early_answer: the early RspI let the write of line %09llx complete", ull(line));
  }
  tb.cover.hit("host.unexpected.early_answer");

  // the snoops are delivered and answered as the rules say
  tb.host.hold_delivery[0] = false;
  host_drain(tb);
  if (tb.host.state(0, blocker) != HostState::kI || tb.host.state(1, line) != HostState::kI) {
    Log::get().error("host_early_answer: the agents still hold the written lines");
  }
  read_line(tb, 2, line);
  check_host_quiet(tb, "host_early_answer");
  expect_host_errors(tb, "host_early_answer", 1, 0);
}

// DR4: a host RdShared meets a client read of the same line that is served without allocation. The host request
// must not join that fill; it allocates in its own pass once the only way of the set is free again.
void test_host_no_join_fill(Tb& tb) {
  if (!host_up(tb)) return;
  const uint64_t set = 9;
  for (int round = 0; round < 6 && !tb.stop; round++) {
    uint64_t lock = la_of(0x500 + 2 * static_cast<uint64_t>(round), set, 0, tb.build.set_bits());
    uint64_t line = la_of(0x501 + 2 * static_cast<uint64_t>(round), set, 0, tb.build.set_bits());
    if (!host_up(tb) || !only_way(tb, lock)) return;
    // the only way is locked by a back-invalidate that the link holds back
    tb.host.read_shared(3, lock);
    host_drain(tb);
    tb.host.hold_delivery[3] = true;
    tb.client[0]->push(tb.traffic.full_line(true, lock, 1));
    tb.steps(60);
    tb.client[4]->push(tb.traffic.full_line(false, line, 2));
    tb.steps(static_cast<uint64_t>(round));
    tb.host.read_shared(6, line);
    tb.steps(300);
    tb.host.hold_delivery[3] = false;
    host_drain(tb);
    if (tb.host.state(6, line) != HostState::kS) {
      Log::get().error("agent 6 did not get line %09llx", ull(line));
    }
    check_host_quiet(tb, "host_no_join_fill");
    write_line(tb, 5, line);
    host_drain(tb);
    if (tb.host.state(6, line) != HostState::kI) {
      Log::get().error("a client write left agent 6 holding line %09llx without a back-invalidate", ull(line));
    }
    expect_host_errors(tb, "host_no_join_fill", 0, 0);
  }
}

// R2-2: a DirtyEvict one cycle behind the client miss that chose its line as the victim, over a sweep of offsets.
void test_host_wb_behind_miss(Tb& tb) {
  if (!host_up(tb)) return;
  const uint64_t set = 21;
  for (int offset = -2; offset <= 6 && !tb.stop; offset++) {
    uint64_t held = la_of(0x700 + 2 * static_cast<uint64_t>(offset + 2), set, 0, tb.build.set_bits());
    uint64_t miss = la_of(0x701 + 2 * static_cast<uint64_t>(offset + 2), set, 0, tb.build.set_bits());
    if (!host_up(tb) || !only_way(tb, held)) return;
    tb.host.read_own(1, held);
    host_drain(tb);
    tb.host.store_line(1, held);
    for (int t = -2; t <= 6 && !tb.stop; t++) {
      if (t == 0) tb.client[4]->push(tb.traffic.full_line(false, miss, 3));
      if (t == offset) tb.host.evict(1, held);
      tb.step();
    }
    host_drain(tb);
    expect_host_errors(tb, "host_wb_behind_miss", 0, 0);
    read_line(tb, 5, held);
    check_host_quiet(tb, "host_wb_behind_miss");
  }
}

// DR1, host half: a host RdOwn and a client write of one line reach the block a few cycles apart, and a host-held
// victim is read again at once.
void test_host_dr1(Tb& tb) {
  if (!host_up(tb)) return;
  const uint64_t base = 0x3400000 >> 6;
  for (int offset = -4; offset <= 4 && !tb.stop; offset++) {
    uint64_t line = base + static_cast<uint64_t>(offset + 4) * 19;
    read_line(tb, 0, line);
    int agent = (offset + 4) % kNumAgents;
    for (int t = -4; t <= 4 && !tb.stop; t++) {
      if (t == 0) tb.client[offset & 7]->push(partial_write(tb, line, 5));
      if (t == offset) tb.host.read_own(agent, line);
      tb.step();
    }
    host_drain(tb);
    tb.host.store_line(agent, line);
    read_line(tb, 3, line);
  }
  // a host-held victim read again by the host at once
  const uint64_t set = 33;
  for (int offset = 0; offset <= 4 && !tb.stop; offset++) {
    uint64_t held = la_of(0x900 + 2 * static_cast<uint64_t>(offset), set, 0, tb.build.set_bits());
    uint64_t miss = la_of(0x901 + 2 * static_cast<uint64_t>(offset), set, 0, tb.build.set_bits());
    if (!host_up(tb) || !only_way(tb, held)) return;
    tb.host.read_own(2, held);
    host_drain(tb);
    tb.host.store_line(2, held);
    tb.client[1]->push(tb.traffic.full_line(false, miss, 3));
    tb.steps(static_cast<uint64_t>(offset));
    tb.host.read_shared(4, held);
    host_drain(tb);
    read_line(tb, 7, held);
    check_host_quiet(tb, "host_dr1");
  }
  expect_host_errors(tb, "host_dr1", 0, 0);
}

// DR7, host half: the tag entry of a line an agent holds modified is lost to an uncorrectable error. The agent's
// DirtyEvict is then an orphan, written to memory and answered, and the set's misses are poisoned until cleared.
void test_host_dr7(Tb& tb) {
  if (!host_up(tb)) return;
  clear_error_log(tb);
  const uint64_t line = la_of(0x1234, 50, 3, tb.build.set_bits());
  auto [slice, set] = slice_set(tb, line);
  uint64_t neighbour = set_lines(tb, slice, set, 1, 0x1300)[0];
  read_line(tb, 2, neighbour);
  tb.host.read_own(0, line);
  host_drain(tb);
  tb.host.store_line(0, line);
  int way = tb.find_way(line);
  if (way < 0) {
    Log::get().error("line %09llx held in M is not resident", ull(line));
    return;
  }
  tb.steps(100);
  host_checks_forget(line);
  tb.tag_flip(slice, set, way, 22);
  tb.tag_flip(slice, set, way, 30);
  // a hit in the set finds the damaged entry
  read_line(tb, 2, neighbour);
  tb.steps(200);
  if (err_count(tb, IA_LLC_ERR_TAG_UNCORR) != 1) Log::get().error("no ErrTagUncorr for the damaged entry");
  tb.host.evict(0, line);
  host_drain(tb);
  expect_host_errors(tb, "host_dr7", 0, 1);
  if (tb.host.writebacks_done != 1) Log::get().error("the orphan DirtyEvict got no WbCmp");
  // the set is listed, so the miss is filled with poison
  tb.golden.poison_half(line << 6, 0, true, tb.cycle);
  tb.golden.poison_half(line << 6, 1, true, tb.cycle);
  uint64_t slverr_before = slverr_beats(tb);
  read_line(tb, 4, line);
  if (slverr_beats(tb) - slverr_before != 2) Log::get().error("a miss in the listed set did not return poison");
  // after the table is cleared and the poisoned copy evicted, memory holds the agent's data
  tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
  for (uint64_t filler : set_lines(tb, slice, set, kNumWays + 2, 0x1400)) write_line(tb, filler % kNumPorts, filler);
  if (tb.find_way(line) < 0) {
    tb.golden.clear_poison(line << 6, tb.cycle);
    read_line(tb, 5, line);
  }
  check_host_quiet(tb, "host_dr7");
}

// Data-carrying messages to one slice at once (DirtyEvicts and forwarding answers), each with its second beat
// held back. With the link keeping to eight open messages per slice every message must complete without
// ErrHostProto. With no limit the slice holds sixteen first beats, which the credits allow.
void run_hdat_interleave(Tb& tb, int open_limit) {
  tb.host.cfg.outbound_credits = {16, 16, 16};
  if (!host_up(tb)) return;
  tb.host.cfg.max_open_per_slice = open_limit;
  const int slice = 0;
  for (int round = 0; round < 3 && !tb.stop; round++) {
    std::vector<uint64_t> evicted, snooped;
    for (int k = 0; k < kNumAgents; k++) {
      uint64_t set = 10 + 13 * static_cast<uint64_t>(k) + static_cast<uint64_t>(round);
      evicted.push_back(set_lines(tb, slice, set, 1, 0x5500)[0]);
      snooped.push_back(set_lines(tb, slice, set, 1, 0x5600)[0]);
    }
    for (int k = 0; k < kNumAgents; k++) {
      tb.host.read_own(k, evicted[k]);
      tb.host.read_own(k, snooped[k]);
    }
    host_drain(tb);
    for (int k = 0; k < kNumAgents; k++) {
      tb.host.store_line(k, evicted[k]);
      tb.host.store_line(k, snooped[k]);
    }
    tb.host.cfg.second_beat_delay = 60 + 40 * round;
    tb.host.cfg.p_beat_swap = 0.5;
    for (int k = 0; k < kNumAgents; k++) {
      tb.host.evict(k, evicted[k]);
      tb.client[k]->push(tb.traffic.full_line(true, snooped[k], 2));
    }
    host_drain(tb, 8000);
    tb.host.cfg.second_beat_delay = 0;
    for (int k = 0; k < kNumAgents; k++) {
      read_line(tb, k, evicted[k]);
      read_line(tb, k, snooped[k]);
    }
    check_host_quiet(tb, "host_hdat_interleave");
    expect_host_errors(tb, "host_hdat_interleave", 0, 0);
  }
  if (open_limit == 0) tb.cover.hit("host.hdat_sixteen_open");
}

void test_host_hdat_interleave(Tb& tb) { run_hdat_interleave(tb, 8); }

void test_host_hdat_sixteen(Tb& tb) { run_hdat_interleave(tb, 0); }

// POISON FROM THE AGENTS
// An agent in M finds one half of its copy corrupt and gives the line up with poison on that half, by DirtyEvict,
// by RspIFwdM to a client write, and by a forwarding answer to a client read or another agent's RdShared. The line
// must be stored poisoned: client reads get SLVERR on that half only, and GO data to another agent carries the
// poison bit. A full write of the half clears it.
uint64_t poisoned_beats(Tb& tb, int port, uint64_t line) {
  uint64_t before = slverr_beats(tb);
  read_line(tb, port, line);
  return slverr_beats(tb) - before;
}

AxiBurst half_write(Tb& tb, uint64_t line, int half, int id) {
  AxiBurst b;
  b.write = true;
  b.id = id;
  b.addr = (line << 6) + 32 * static_cast<uint64_t>(half) + 8 * tb.rng.below(4);
  b.len = 0;
  b.size = 3;
  tb.traffic.fill_write(b, 0.0);
  return b;
}

bool hold_poisoned(Tb& tb, int agent, uint64_t line, int half) {
  bool ok = tb.host.read_own(agent, line);
  host_drain(tb);
  ok = ok && tb.host.store_line(agent, line) && tb.host.poison_half(agent, line, half);
  if (!ok || tb.host.state(agent, line) != HostState::kM) {
    Log::get().error("host_poison: agent %d could not take line %09llx to M (state %s)", agent, ull(line),
                     state_name(tb.host.state(agent, line)));
    return false;
  }
  return true;
}

void expect_beats(const char* what, uint64_t line, uint64_t got, uint64_t want) {
  if (got != want) {
    Log::get().error("host_poison: %s of line %09llx: %llu SLVERR beats on a line read, expected %llu", what, ull(line),
                     ull(got), ull(want));
  }
}

void test_host_poison(Tb& tb) {
  if (!host_up(tb)) return;
  clear_error_log(tb);
  const uint64_t base = 0x3800000 >> 6;
  uint64_t go_poisoned = tb.cover.count("host.go_poisoned");
  uint64_t go_expected = 0;
  for (int k = 0; k < 16 && !tb.stop; k++) {
    uint64_t line = base + static_cast<uint64_t>(k) * 29;
    int agent = k % kNumAgents;
    int other = (agent + 3) % kNumAgents;
    int half = (k >> 1) & 1;
    int port = k % kNumPorts;
    if (!hold_poisoned(tb, agent, line, half)) return;
    switch (k % 4) {
      case 0:
        // DirtyEvict with one poisoned beat
        tb.host.evict(agent, line);
        host_drain(tb);
        expect_beats("after a DirtyEvict", line, poisoned_beats(tb, port, line), 1);
        break;
      case 1:
        // a client write to the other half takes RspIFwdM with the poisoned beat and merges into the clean half
        tb.client[port]->push(half_write(tb, line, 1 - half, 4));
        tb.drain(20000);
        host_drain(tb);
        if (tb.host.state(agent, line) != HostState::kI) Log::get().error("host_poison: agent %d kept its copy", agent);
        expect_beats("after RspIFwdM to a client write", line, poisoned_beats(tb, port, line), 1);
        break;
      case 2:
        // a client read downgrades the owner, whose forwarding answer carries the poison
        expect_beats("read through a forwarding answer", line, poisoned_beats(tb, port, line), 1);
        host_drain(tb);
        break;
      default:
        // another agent's RdShared forwards the poisoned line, and its GO data must carry the poison
        tb.host.read_shared(other, line);
        host_drain(tb);
        go_expected++;
        if (tb.host.state(other, line) != HostState::kS) {
          Log::get().error("host_poison: agent %d did not get line %09llx in S", other, ull(line));
        }
        expect_beats("after a forward to another agent", line, poisoned_beats(tb, port, line), 1);
        break;
    }
    // every poisoned line also goes to an agent that reads it afresh
    int reader = (agent + 5) % kNumAgents;
    if (tb.host.state(reader, line) == HostState::kI && !tb.host.busy(reader, line)) {
      tb.host.read_shared(reader, line);
      host_drain(tb);
      go_expected++;
    }
    // a full write of the poisoned half clears it
    AxiBurst full = tb.traffic.full_line(true, line, 5);
    tb.client[(port + 1) % kNumPorts]->push(full);
    tb.drain(20000);
    host_drain(tb);
    expect_beats("after a full write", line, poisoned_beats(tb, port, line), 0);
  }
  uint64_t seen = tb.cover.count("host.go_poisoned") - go_poisoned;
  std::printf("host_poison: %llu poisoned GO data beats seen, %llu grants of poisoned lines\n", ull(seen),
              ull(go_expected));
  if (seen != go_expected) {
    Log::get().error("host_poison: %llu poisoned GO data beats for %llu grants of a line with one poisoned half",
                     ull(seen), ull(go_expected));
  }
  check_host_quiet(tb, "host_poison");
  expect_host_errors(tb, "host_poison", 0, 0);
}

// HOST-AGENT PARTITION MAP
// Agents 2g and 2g+1 are mapped to partition kAgentParts[g] and work on lines of their own, while the clients
// use partitions 1 to 8 directly on a region that overflows the cache. Every resident line of a group must carry
// the group's partition, and no other line may carry it. The first group is held to a maximum below its line
// count, and its lines share a few sets, so at its maximum it replaces its own lines there.
constexpr int kAgentGroups = 4;
constexpr uint32_t kAgentParts[kAgentGroups] = {21, 13, 30, 9};
constexpr uint64_t kGroupBase = 0x6000000 >> 6;
constexpr uint64_t kGroupSpan = 0x10000;
constexpr uint32_t kHostMax = 64;
constexpr uint32_t kGuardBand = 7;

using GroupMap = std::map<uint64_t, int>;

void check_partitions_in_tags(Tb& tb, const GroupMap& groups, const char* when) {
  int bits = tb.build.set_bits();
  std::array<uint32_t, kAgentGroups> found{};
  int reported = 0;
  for (int slice = 0; slice < kNumSlices && !tb.stop; slice++) {
    for (int set = 0; set < tb.build.sets_per_slice; set++) {
      auto row = tb.tag_row(slice, static_cast<uint64_t>(set));
      for (int w = 0; w < kNumWays; w++) {
        if (!entry_counts(row[w])) continue;
        uint64_t line = la_of(entry_tag(row[w]), static_cast<uint64_t>(set), slice, bits);
        auto found_group = groups.find(line);
        int group = found_group == groups.end() ? -1 : found_group->second;
        uint32_t part = static_cast<uint32_t>(entry_part(row[w]));
        bool ok = group >= 0 ? part == kAgentParts[group] : (part >= 1 && part <= 8);
        if (group >= 0) found[group]++;
        if (!ok && reported++ < 8) {
          Log::get().error("%s: line %09llx (slice %d set %d way %d) is in partition %u, expected %s", when, ull(line),
                           slice, set, w, part, group >= 0 ? "its agents' mapped partition" : "a client partition 1 to 8");
        }
      }
    }
  }
  std::printf("%s: host lines resident per group %u %u %u %u\n", when, found[0], found[1], found[2], found[3]);
  for (int g = 0; g < kAgentGroups; g++) {
    if (found[g] == 0) Log::get().error("%s: no line of group %d is resident", when, g);
  }
}

void test_host_part_map(Tb& tb) {
  random_link(tb, false);
  if (!host_up(tb)) return;
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kAgentParts[a / 2]);
  for (int a = 0; a < kNumAgents; a++) {
    uint32_t value = tb.apb_read(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a))) & IA_LLC_AGENT_PART_MASK;
    if (value != kAgentParts[a / 2]) Log::get().error("AGENT_PART[%d] reads %u, written %u", a, value, kAgentParts[a / 2]);
  }
  tb.apb_write(static_cast<uint16_t>(IA_LLC_QUOTA_MAX_OFFSET(kAgentParts[0])), kHostMax);
  set_backpressure(tb, 1.0, 0.8);

  const int lines_per_group = 96;
  const int crowded_sets = 8;
  std::array<std::vector<uint64_t>, kAgentGroups> lines;
  GroupMap groups;
  for (int set = 0; set < crowded_sets; set++) {
    auto l = set_lines(tb, set % kNumSlices, 40 + 16 * static_cast<uint64_t>(set), lines_per_group / crowded_sets,
                       0x7000 + 0x40 * static_cast<uint64_t>(set));
    lines[0].insert(lines[0].end(), l.begin(), l.end());
  }
  for (int g = 1; g < kAgentGroups; g++) {
    for (int k = 0; k < lines_per_group; k++) {
      lines[g].push_back(kGroupBase + static_cast<uint64_t>(g) * kGroupSpan + static_cast<uint64_t>(k) * 5);
    }
  }
  for (int g = 0; g < kAgentGroups; g++) {
    for (uint64_t line : lines[g]) groups[line] = g;
  }
  TrafficCfg cfg;
  cfg.region_lines = 24000;
  cfg.p_full_line = 0.6;
  cfg.p_far = 0.0;
  auto client_burst = [&](int port) {
    AxiBurst b = tb.traffic.make(port, tb.rng.chance(cfg.p_write), cfg);
    b.user = (b.user & (1 << kUserStashBit)) | (1 << kUserDirectBit) | static_cast<int>(1 + tb.rng.below(8));
    return b;
  };

  uint32_t highest = 0;
  for (int round = 0; round < 2 && !tb.stop; round++) {
    // host and client traffic, then clients alone until every host request is answered
    uint64_t start = tb.cycle;
    uint64_t next_sample = tb.cycle + 256;
    bool host_phase = true;
    while (!tb.stop) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < 4) tb.client[p]->push(client_burst(p));
      }
      if (host_phase) {
        for (int a = 0; a < kNumAgents; a++) {
          if (!tb.rng.chance(0.05)) continue;
          const auto& group = lines[a / 2];
          uint64_t line = group[tb.rng.below(group.size())];
          if (!tb.host.busy(a, line)) host_action(tb, a, line);
        }
        host_phase = tb.cycle - start < 3000;
      } else if (tb.host.idle()) {
        break;
      }
      tb.step();
      if ((tb.cycle & 63) == 0) tb.host.check_copies(tb.cycle);
      if (tb.cycle >= next_sample) {
        uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentParts[0]))) & IA_LLC_OCC_MASK;
        highest = std::max(highest, occ);
        if (occ > kHostMax + kGuardBand) {
          Log::get().error("host_part_map: OCC[%u] reads %u, above its maximum of %u plus the guard band", kAgentParts[0],
                           occ, kHostMax);
        }
        next_sample = tb.cycle + 256;
      }
      if (tb.cycle - start > 200000) {
        Log::get().error("host_part_map: host requests still outstanding %llu cycles into round %d", ull(tb.cycle - start),
                         round);
        tb.stop = true;
      }
    }
    std::printf("host_part_map: round %d took %llu cycles until every host request was answered\n", round,
                ull(tb.cycle - start));
    tb.drain(40000);
    host_drain(tb);
    check_host_quiet(tb, "host_part_map");
    check_partitions_in_tags(tb, groups, "host_part_map");
  }
  std::printf("host_part_map: OCC[%u] peaked at %u against a maximum of %u\n", kAgentParts[0], highest, kHostMax);
  if (highest < kHostMax) {
    Log::get().error("host_part_map: invalid load, partition %u never reached its maximum of %u (peak %u)",
                     kAgentParts[0], kHostMax, highest);
  }
  expect_host_errors(tb, "host_part_map", 0, 0);
  host_stats(tb, "host_part_map");
}

// FULL BUILD
// Two rounds of host_rand_mix with a tight link and address bits that only the full build keeps.
void test_host_rand_full(Tb& tb) {
  TrafficCfg cfg;
  cfg.region_lines = 1024;
  cfg.region_base = 0xA040000000ULL;
  HostMix mix;
  mix.lines = region_lines(cfg, 256, 4);
  random_link(tb, true);
  if (!host_up(tb)) return;
  for (int round = 0; round < 2 && !tb.stop; round++) {
    run_host_mix(tb, cfg, 300, mix, 400000);
    check_host_quiet(tb, "host_rand_full");
  }
  expect_host_errors(tb, "host_rand_full", 0, 0);
  host_stats(tb, "host_rand_full");
}

// A RdOwn must snoop two sharers whose back-invalidates are held in the link for 400 cycles, while all eight client
// ports write the line and two other agents ask for it. The snoop keeps the line for the request through the answers,
// so once they are delivered the request is granted within a few replays, ahead of the clients and the other agents.
void test_host_snoop_bound(Tb& tb) {
  if (!host_up(tb)) return;
  // the answers cross the link, wake the request, and its replay reads the line for the GO
  const uint64_t kGrantLimit = 150;
  const int slice = 1;
  for (int round = 0; round < 3 && !tb.stop; round++) {
    const uint64_t line = set_lines(tb, slice, 70 + static_cast<uint64_t>(round), 1, 0x6600)[0];
    tb.host.read_shared(1, line);
    tb.host.read_shared(6, line);
    host_drain(tb);
    tb.host.hold_delivery[1] = true;
    tb.host.hold_delivery[6] = true;
    if (!tb.host.read_own(2, line)) Log::get().error("host_snoop_bound: the host model refused the RdOwn");
    tb.steps(20);
    tb.host.read_shared(3, line);
    tb.host.read_own(4, line);
    uint64_t hold_end = tb.cycle + 400;
    uint64_t released = 0;
    uint64_t granted = 0;
    uint64_t limit = tb.cycle + 20000;
    int writes = 0;
    while (!tb.stop && tb.cycle < limit) {
      for (int p = 0; p < kNumPorts; p++) {
        if (tb.client[p]->pending() < 2) {
          tb.client[p]->push(tb.traffic.full_line(true, line, p + 1));
          writes++;
        }
      }
      if (!released && tb.cycle >= hold_end) {
        tb.host.hold_delivery[1] = false;
        tb.host.hold_delivery[6] = false;
        released = tb.cycle;
      }
      tb.step();
      if (released && tb.host.state(2, line) == HostState::kE) {
        granted = tb.cycle;
        break;
      }
      if (!released && tb.host.state(2, line) != HostState::kI) {
        Log::get().error("host_snoop_bound: agent 2 was granted before the snoops were answered");
        break;
      }
    }
    for (int a : {3, 4}) {
      if (granted && tb.host.state(a, line) != HostState::kI) {
        Log::get().error("host_snoop_bound: agent %d got the line ahead of the snooping request", a);
      }
    }
    if (!granted) {
      Log::get().error("host_snoop_bound: round %d, agent 2 not granted %llu cycles after the answers were released",
                       round, ull(tb.cycle - released));
    } else {
      std::printf("host_snoop_bound: round %d, granted %llu cycles after the answers were released, %d client writes\n",
                  round, ull(granted - released), writes);
      if (granted - released > kGrantLimit) {
        Log::get().error("host_snoop_bound: round %d, grant %llu cycles after the answers were released, limit %llu",
                         round, ull(granted - released), ull(kGrantLimit));
      }
    }
    host_drain(tb);
    read_line(tb, 0, line);
    check_host_quiet(tb, "host_snoop_bound");
  }
  tb.cover.hit("host.snoop_bound");
  expect_host_errors(tb, "host_snoop_bound", 0, 0);
}

// Cycles from a RdShared to the agent's S copy, or 0 when the agent holds nothing after limit cycles.
uint64_t time_grant(Tb& tb, int agent, uint64_t line, uint64_t limit, const char* name) {
  uint64_t start = tb.cycle;
  if (!tb.host.read_shared(agent, line)) {
    Log::get().error("%s: the host model refused the RdShared of agent %d", name, agent);
    return 0;
  }
  while (!tb.stop && tb.cycle - start < limit) {
    tb.step();
    if (tb.host.state(agent, line) == HostState::kS) return tb.cycle - start;
  }
  return 0;
}

// An agent's partition is at its maximum and holds no line in a set whose sixteen ways belong to a protected
// partition. With no other traffic the request overrides the protected partition on its first pass, so it is
// granted as fast as a host miss of a partition below its maximum in a set of the same shape, and one protected line
// leaves the set.
void test_host_override_at_max(Tb& tb) {
  const char* name = "host_override_at_max";
  if (!host_up(tb)) return;
  const int kAgentPart = 9;
  const int kControlPart = 10;
  const int kProtected = 7;
  const int slice = 3;
  const uint64_t set = 44;
  const uint64_t control_set = 45;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(0)), kAgentPart);
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(1)), kControlPart);
  write_quota(tb, kProtected, 2 * kNumWays, PartModel::kQuotaMaxReset);
  write_quota(tb, kAgentPart, 0, 0);
  auto lines = set_lines(tb, slice, set, kNumWays + 1, 0x7700);
  auto control = set_lines(tb, slice, control_set, kNumWays + 1, 0x7700);
  for (int w = 0; w < kNumWays; w++) {
    tb.client[w % 4]->push(tb.traffic.full_line(false, lines[w], 1, (1 << kUserDirectBit) | kProtected));
    tb.client[4 + w % 4]->push(tb.traffic.full_line(false, control[w], 1, (1 << kUserDirectBit) | kProtected));
  }
  tb.drain(50000);
  tb.steps(100);
  uint64_t overrides = read_quota_override(tb);

  // the control request takes a protected way through the override below the maximum
  const uint64_t kLimit = 5000;
  uint64_t control_time = time_grant(tb, 1, control[kNumWays], kLimit, name);
  host_drain(tb);
  tb.steps(100);
  uint64_t after_control = read_quota_override(tb);
  uint64_t at_max_time = time_grant(tb, 0, lines[kNumWays], kLimit, name);
  std::printf("%s: granted after %llu cycles at the maximum, %llu cycles for the control request below it\n", name,
              ull(at_max_time), ull(control_time));
  if (control_time == 0) Log::get().error("%s: the control request was not granted within %llu cycles", name, ull(kLimit));
  if (at_max_time == 0) {
    Log::get().error("%s: the request of a partition at its maximum was not granted within %llu cycles", name,
                     ull(kLimit));
  } else if (control_time != 0 && at_max_time > control_time) {
    Log::get().error("%s: the request at its maximum took %llu cycles, more than the %llu of a plain override", name,
                     ull(at_max_time), ull(control_time));
  }
  host_drain(tb);
  if (tb.find_way(lines[kNumWays]) < 0) Log::get().error("%s: the request did not allocate its line", name);
  if (after_control != overrides + 1 || read_quota_override(tb) != overrides + 2) {
    Log::get().error("%s: the override counters went from %llu to %llu and %llu for two overriding requests", name,
                     ull(overrides), ull(after_control), ull(read_quota_override(tb)));
  }
  int kept = 0;
  for (int w = 0; w < kNumWays; w++) kept += tb.find_way(lines[w]) >= 0;
  if (kept != kNumWays - 1) Log::get().error("%s: %d protected lines left the set, expected 1", name, kNumWays - kept);
  uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
  if (occ != 1) Log::get().error("%s: OCC[%d] reads %u with a maximum of 0, expected 1", name, kAgentPart, occ);
  tb.cover.hit("host.override_at_max_protected");
  check_host_quiet(tb, name);
  expect_host_errors(tb, name, 0, 0);
}

// An agent's partition is at its maximum and the set holds none of its lines. The set holds lines of a partition at
// its maximum, of one below it and of a protected one. With no other traffic the request takes a way of the
// partition at its maximum on its first pass and is granted as fast as a host miss below its maximum in a set of the
// same shape. A second request of the agent in that set then replaces the agent's own line and counts no override.
void test_host_at_max_bound(Tb& tb) {
  const char* name = "host_at_max_bound";
  if (!host_up(tb)) return;
  const int kAgentPart = 9;
  const int kControlPart = 10;
  const int kFullPart = 4;       // at its maximum
  const int kOpenPart = 5;       // below its maximum
  const int kProtected = 7;
  const int kFullLines = 6;
  const int kProtectedLines = 4;
  const int slice = 2;
  const uint64_t set = 30;
  const uint64_t control_set = 31;
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(0)), kAgentPart);
  tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(1)), kControlPart);
  write_quota(tb, kAgentPart, 0, 0);
  write_quota(tb, kProtected, 2 * kNumWays, PartModel::kQuotaMaxReset);
  auto lines = set_lines(tb, slice, set, kNumWays + 2, 0x5500);
  auto control = set_lines(tb, slice, control_set, kNumWays + 1, 0x5500);
  std::vector<int> part_of(kNumWays);
  for (int w = 0; w < kNumWays; w++) {
    part_of[w] = w < kFullLines ? kFullPart : (w < kFullLines + kProtectedLines ? kProtected : kOpenPart);
    tb.client[w % 4]->push(tb.traffic.full_line(false, lines[w], 1, (1 << kUserDirectBit) | part_of[w]));
    tb.client[4 + w % 4]->push(tb.traffic.full_line(false, control[w], 1, (1 << kUserDirectBit) | part_of[w]));
  }
  tb.drain(50000);
  // partition 4 holds 12 lines, above its maximum, and stays at it after the control request takes one
  write_quota(tb, kFullPart, 0, 2 * kFullLines - 1);
  tb.steps(100);
  uint64_t overrides = read_quota_override(tb);

  const uint64_t kLimit = 5000;
  uint64_t control_time = time_grant(tb, 1, control[kNumWays], kLimit, name);
  host_drain(tb);
  tb.steps(100);
  if (read_quota_override(tb) != overrides) {
    Log::get().error("%s: the control request below its maximum counted an override", name);
  }
  uint64_t at_max_time = time_grant(tb, 0, lines[kNumWays], kLimit, name);
  std::printf("%s: granted after %llu cycles at the maximum, %llu cycles for the control request below it\n", name,
              ull(at_max_time), ull(control_time));
  if (control_time == 0) Log::get().error("%s: the control request was not granted within %llu cycles", name, ull(kLimit));
  if (at_max_time == 0) {
    Log::get().error("%s: the request of a partition at its maximum was not granted within %llu cycles", name,
                     ull(kLimit));
  } else if (control_time != 0 && at_max_time > control_time) {
    Log::get().error("%s: the request at its maximum took %llu cycles, more than the %llu of a plain miss", name,
                     ull(at_max_time), ull(control_time));
  }
  host_drain(tb);
  tb.steps(100);
  if (read_quota_override(tb) != overrides + 1) {
    Log::get().error("%s: the override counters went from %llu to %llu for one request at its maximum", name,
                     ull(overrides), ull(read_quota_override(tb)));
  }
  int left = -1;
  for (int w = 0; w < kNumWays; w++) {
    if (tb.find_way(lines[w]) >= 0) continue;
    if (left >= 0) Log::get().error("%s: lines %d and %d both left the set", name, left, w);
    left = w;
  }
  if (left < 0) {
    Log::get().error("%s: no line left the set for the request", name);
  } else if (part_of[left] != kFullPart) {
    Log::get().error("%s: the victim was a line of partition %d, expected one of partition %d at its maximum", name,
                     part_of[left], kFullPart);
  }
  uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
  if (occ != 1) Log::get().error("%s: OCC[%d] reads %u with a maximum of 0, expected 1", name, kAgentPart, occ);

  // the set now holds a line of the agent's partition, which the next request replaces
  uint64_t again_time = time_grant(tb, 0, lines[kNumWays + 1], kLimit, name);
  if (again_time == 0) Log::get().error("%s: the second request was not granted within %llu cycles", name, ull(kLimit));
  host_drain(tb);
  tb.steps(100);
  if (read_quota_override(tb) != overrides + 1) {
    Log::get().error("%s: the second request counted an override although the set held its partition's line", name);
  }
  if (tb.find_way(lines[kNumWays]) >= 0 || tb.host.state(0, lines[kNumWays]) != HostState::kI) {
    Log::get().error("%s: the second request did not replace the partition's own line", name);
  }
  occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(kAgentPart))) & IA_LLC_OCC_MASK;
  if (occ != 1) Log::get().error("%s: OCC[%d] reads %u after the second request, expected 1", name, kAgentPart, occ);
  tb.cover.hit("host.at_max_bound");
  check_host_quiet(tb, name);
  expect_host_errors(tb, name, 0, 0);
}

const TestTable kTests = {
    {"host_rand_mix", test_host_rand_mix},
    {"host_rand_bp", test_host_rand_bp},
    {"host_rand_hot", test_host_rand_hot},
    {"host_rand_evict", test_host_rand_evict},
    {"host_case_victim_older_pass", test_host_case_victim_older_pass},
    {"host_case_victim_merge", test_host_case_victim_merge},
    {"host_case_wb_behind_victim", test_host_case_wb_behind_victim},
    {"host_case_link_credits_reset", test_host_case_link_credits_reset},
    {"host_case_walker_lock", test_host_case_walker_lock},
    {"host_case_host_claim", test_host_case_host_claim},
    {"host_case_hit_wait", test_host_case_hit_wait},
    {"host_hit_claim_eight", test_host_hit_claim_eight},
    {"host_hit_claim_turns", test_host_hit_claim_turns},
    {"host_case_tracker_owed", test_host_case_tracker_owed},
    {"host_case_clean_rdown", test_host_case_clean_rdown},
    {"host_bi_cross_wb", test_host_bi_cross_wb},
    {"host_stash_modified", test_host_stash_modified},
    {"host_fixed_read_own", test_host_fixed_read_own},
    {"host_dirty_victim_uncorr", test_host_dirty_victim_uncorr},
    {"host_set_all_bi", test_host_set_all_bi},
    {"host_link_order", test_host_link_order},
    {"host_reset_mid", test_host_reset_mid},
    {"host_unexpected", test_host_unexpected},
    {"host_early_answer", test_host_early_answer},
    {"host_no_join_fill", test_host_no_join_fill},
    {"host_wb_behind_miss", test_host_wb_behind_miss},
    {"host_dr1", test_host_dr1},
    {"host_dr7", test_host_dr7},
    {"host_hdat_interleave", test_host_hdat_interleave},
    {"host_hdat_sixteen", test_host_hdat_sixteen},
    {"host_poison", test_host_poison},
    {"host_part_map", test_host_part_map},
    {"host_rand_full", test_host_rand_full},
    {"host_snoop_bound", test_host_snoop_bound},
    {"host_override_at_max", test_host_override_at_max},
    {"host_at_max_bound", test_host_at_max_bound},
};

}  // namespace
}  // namespace ia
