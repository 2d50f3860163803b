#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "ia_count_model.h"
#include "ia_llc_regs.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// MAINTENANCE REGISTERS
constexpr uint16_t kMaintCtrl = IA_LLC_MAINT_CTRL_OFFSET;
constexpr uint16_t kMaintFirstLo = IA_LLC_MAINT_FIRST_LO_OFFSET;
constexpr uint16_t kMaintFirstHi = IA_LLC_MAINT_FIRST_HI_OFFSET;
constexpr uint16_t kMaintLastLo = IA_LLC_MAINT_LAST_LO_OFFSET;
constexpr uint16_t kMaintLastHi = IA_LLC_MAINT_LAST_HI_OFFSET;
constexpr uint16_t kMaintStatus = IA_LLC_MAINT_STATUS_OFFSET;
constexpr uint16_t kMaintIrqEn = IA_LLC_MAINT_IRQ_EN_OFFSET;

constexpr uint32_t kCtrlOpMask = IA_LLC_MAINT_CTRL_OP_MASK;
constexpr uint32_t kCtrlByPart = IA_LLC_MAINT_CTRL_BY_PART_MASK;
constexpr uint32_t kCtrlPartShift = IA_LLC_MAINT_CTRL_PART_SHIFT;
constexpr uint32_t kCtrlPartMask = IA_LLC_MAINT_CTRL_PART_MASK;
constexpr uint32_t kCtrlStart = IA_LLC_MAINT_CTRL_START_MASK;
constexpr uint32_t kAddrLoMask = IA_LLC_MAINT_FIRST_LO_ADDR_MASK;
constexpr uint32_t kAddrHiMask = IA_LLC_MAINT_FIRST_HI_ADDR_MASK;

constexpr uint32_t kStatusBusy = IA_LLC_MAINT_STATUS_BUSY_MASK;
constexpr uint32_t kStatusDone = IA_LLC_MAINT_STATUS_DONE_MASK;
constexpr uint32_t kStatusRefused = IA_LLC_MAINT_STATUS_REFUSED_MASK;
constexpr uint32_t kStatusReasonShift = IA_LLC_MAINT_STATUS_REASON_SHIFT;
constexpr uint32_t kStatusReasonMask = IA_LLC_MAINT_STATUS_REASON_MASK;
constexpr uint32_t kIrqDone = IA_LLC_MAINT_IRQ_EN_DONE_MASK;
constexpr uint32_t kIrqRefused = IA_LLC_MAINT_IRQ_EN_REFUSED_MASK;

enum Op : int { kOpNone = 0, kOpClean = IA_LLC_MAINT_OP_CLEAN, kOpInval = IA_LLC_MAINT_OP_INVAL,
                kOpCleanInv = IA_LLC_MAINT_OP_CLEAN_INV };
enum Refusal : uint32_t { kRefBusy = IA_LLC_MAINT_REASON_BUSY, kRefBadOp = IA_LLC_MAINT_REASON_BAD_OP,
                          kRefBadRange = IA_LLC_MAINT_REASON_BAD_RANGE, kRefBadPart = IA_LLC_MAINT_REASON_BAD_PART };

const char* op_name(int op) {
  switch (op) {
    case kOpClean:
      return "clean";
    case kOpInval:
      return "inval";
    case kOpCleanInv:
      return "clean_inv";
    default:
      return "none";
  }
}

// Share of the walker in S0 while a walk runs, one slot in kWalkShare
constexpr uint64_t kWalkShare = 4;

// Walk of an operation at any load, with nothing to revisit (Maintenance operations)
uint64_t walk_bound(const Tb& tb) { return (kWalkShare + 3) * static_cast<uint64_t>(tb.build.sets_per_slice) + 64; }

// Partitions of the traffic regions
constexpr int kPartA = 5;
constexpr int kPartB = 6;
constexpr int kPartStash = 7;
constexpr int kPartHost = 9;

struct Scope {
  bool by_part = false;
  int part = 0;
  uint64_t first = 0;  // line addresses (PA >> 6), written as they are
  uint64_t last = 0;
};

void write_scope(Tb& tb, const Scope& s) {
  tb.apb_write(kMaintFirstLo, static_cast<uint32_t>(s.first << 6));
  tb.apb_write(kMaintFirstHi, static_cast<uint32_t>((s.first << 6) >> 32) & kAddrHiMask);
  tb.apb_write(kMaintLastLo, static_cast<uint32_t>(s.last << 6));
  tb.apb_write(kMaintLastHi, static_cast<uint32_t>((s.last << 6) >> 32) & kAddrHiMask);
}

uint32_t ctrl_value(int op, const Scope& s, bool start) {
  return static_cast<uint32_t>(op) | (s.by_part ? kCtrlByPart : 0) |
         ((static_cast<uint32_t>(s.part) << kCtrlPartShift) & kCtrlPartMask) | (start ? kCtrlStart : 0);
}

// cover point of the last operation started, hit when its DONE is seen
std::string started;

// Returns the last cycle before the setup phase of the starting write. Writes whose B came at or before it are
// covered by the operation.
uint64_t start_op(Tb& tb, int op, const Scope& s) {
  write_scope(tb, s);
  uint64_t before = tb.cycle;
  tb.apb_write(kMaintCtrl, ctrl_value(op, s, true));
  started = std::string("maint.") + op_name(op) + (s.by_part ? ".part" : ".range");
  return before;
}

uint32_t read_status(Tb& tb) { return tb.apb_read(kMaintStatus); }

uint32_t reason_of(uint32_t status) { return (status & kStatusReasonMask) >> kStatusReasonShift; }

void clear_status(Tb& tb) { tb.apb_write(kMaintStatus, kStatusDone | kStatusRefused); }

// DONE POLLING
// Reads MAINT_STATUS back to back while each_cycle runs before every clock. The cycles are those of the clock edges:
// DONE was set after not_before and no later than at.
struct DoneTime {
  bool seen = false;
  uint64_t at = 0;
  uint64_t not_before = 0;
  uint32_t status = 0;
};

DoneTime wait_done(Tb& tb, uint64_t limit, const std::function<void()>& each_cycle, const char* name) {
  DoneTime d;
  uint64_t start = tb.cycle;
  uint64_t previous = tb.cycle;
  while (!tb.stop) {
    uint64_t pushed = tb.cycle;
    size_t handle = tb.apb_driver.push(false, kMaintStatus);
    const ApbDriver::Op* op = nullptr;
    for (int i = 0; i < 64 && !tb.stop; i++) {
      if (each_cycle) each_cycle();
      tb.step();
      op = tb.apb_driver.result(handle);
      if (op && op->done) break;
    }
    if (!op || !op->done) {
      Log::get().error("%s: a read of MAINT_STATUS did not complete", name);
      return d;
    }
    if (op->slverr) {
      Log::get().error("%s: MAINT_STATUS answered PSLVERR", name);
      tb.stop = true;
      return d;
    }
    if (op->rdata & kStatusDone) {
      if (!started.empty()) tb.cover.hit(started);
      started.clear();
      d.seen = true;
      d.status = op->rdata;
      d.at = pushed + 1;
      d.not_before = previous + 1;
      return d;
    }
    previous = pushed;
    if (tb.cycle - start > limit) {
      Log::get().error("%s: no DONE %llu cycles after the start (MAINT_STATUS %08x)", name, ull(limit), op->rdata);
      tb.stop = true;
      return d;
    }
  }
  return d;
}

// TRAFFIC
// Bursts of each region carry the direct partition of that region, so every line of a region is allocated by one
// partition. Lines of bursts in flight are tracked, so a check can leave out the lines accessed after a cycle.
class Load {
 public:
  struct Region {
    TrafficCfg cfg;
    int part;
    int ports = 0xFF;
    bool on = true;
    double p_write = 0.5;
  };

  explicit Load(Tb& tb) : tb_(tb) {
    for (auto& c : tb.client) {
      c->record_reads = true;
      c->record_writes = true;
    }
  }

  std::vector<Region> regions;
  int max_pending = 6;

  void step() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb_.client[p]->pending() >= static_cast<size_t>(max_pending)) continue;
      std::vector<int> choices;
      for (size_t r = 0; r < regions.size(); r++) {
        if (regions[r].on && ((regions[r].ports >> p) & 1)) choices.push_back(static_cast<int>(r));
      }
      if (choices.empty()) continue;
      int r = choices[tb_.rng.below(choices.size())];
      const Region& region = regions[r];
      AxiBurst b = tb_.traffic.make(p, tb_.rng.chance(region.p_write), region.cfg);
      b.user = (b.user & (1 << kUserStashBit)) | (1 << kUserDirectBit) | region.part;
      push(p, b, r);
    }
    tb_.step();
    retire();
  }

  void push(int port, const AxiBurst& b, int region) {
    std::vector<uint64_t> lines;
    for (const auto& access : line_accesses(b, tb_.build)) lines.push_back(access.first);
    if (marking_) touched_.insert(lines.begin(), lines.end());
    in_flight_[port].insert({{b.write, b.addr}, {lines, region}});
    pushed_++;
    tb_.client[port]->push(b);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !tb_.stop; i++) step();
  }

  // From now on, lines in flight and lines of later bursts count as touched.
  void mark() {
    marking_ = true;
    touched_.clear();
    for (const auto& port : in_flight_) {
      for (const auto& entry : port) touched_.insert(entry.second.lines.begin(), entry.second.lines.end());
    }
  }
  bool touched(uint64_t line) const { return touched_.count(line) > 0; }

  // Waits until no burst of the region is in flight; the region must be off.
  void settle(int region, uint64_t limit) {
    uint64_t start = tb_.cycle;
    while (!tb_.stop && in_region(region) > 0) {
      step();
      if (tb_.cycle - start > limit) {
        Log::get().error("bursts of region %d still in flight after %llu cycles", region, ull(limit));
        tb_.stop = true;
      }
    }
  }

  void drain() {
    tb_.drain(100000);
    retire();
  }

  uint64_t pushed() const { return pushed_; }

 private:
  struct Flight {
    std::vector<uint64_t> lines;
    int region;
  };

  size_t in_region(int region) const {
    size_t n = 0;
    for (const auto& port : in_flight_) {
      for (const auto& entry : port) n += entry.second.region == region;
    }
    return n;
  }

  void retire() {
    for (int p = 0; p < kNumPorts; p++) {
      AxiClient& c = *tb_.client[p];
      auto finish = [&](bool write, uint64_t addr) {
        auto it = in_flight_[p].find({write, addr});
        if (it != in_flight_[p].end()) in_flight_[p].erase(it);
      };
      while (!c.completed_reads.empty()) {
        finish(false, c.completed_reads.front().addr);
        c.completed_reads.pop_front();
      }
      while (!c.completed_writes.empty()) {
        finish(true, c.completed_writes.front().first);
        c.completed_writes.pop_front();
      }
    }
  }

  Tb& tb_;
  std::array<std::multimap<std::pair<bool, uint64_t>, Flight>, kNumPorts> in_flight_;
  std::unordered_set<uint64_t> touched_;
  bool marking_ = false;
  uint64_t pushed_ = 0;
};

TrafficCfg region_cfg(uint64_t base, uint64_t lines) {
  TrafficCfg cfg;
  cfg.region_base = base;
  cfg.region_lines = lines;
  cfg.p_far = 0.0;
  cfg.p_alias = 0.0;
  cfg.p_long = 0.0;
  cfg.p_cross_page = 0.0;
  cfg.max_len = 7;
  return cfg;
}

// MODEL OF AN OPERATION
// Memory and tag expectations of one operation. Memory is read by backdoor when DONE is seen, the tags and the host
// copies a little later, once the tag write buffer has drained.
class MaintCheck {
 public:
  MaintCheck(Tb& tb, int op, const char* name) : tb_(tb), op_(op), name_(name) {}
  ~MaintCheck() {
    tb_.store.on_commit = nullptr;
    tb_.golden_hold = UINT64_MAX;
  }

  // Call just before the start write, with the lines of the scope.
  void before_start(const std::vector<uint64_t>& scope) {
    scope_ = scope;
    tb_.golden_hold = tb_.cycle;
    if (op_ == kOpInval) {
      for (uint64_t line : scope_) snapshot_[key(line)] = tb_.store.line(key(line)).data;
      tb_.store.on_commit = [this](uint64_t line_addr, const Golden::BaseLine& stored) {
        auto it = snapshot_.find(line_addr);
        if (it != snapshot_.end()) journal_[line_addr].push_back(stored.data);
      };
    }
    dirty_at_start_ = 0;
    for (uint64_t line : scope_) {
      uint64_t word = 0;
      if (tb_.find_way(line, &word) >= 0 && entry_state(word) == kStateD) dirty_at_start_++;
    }
  }

  // Memory must hold, byte by byte, a value that a read placed between the start and now could return. INVAL may
  // also leave the value memory held at the start, or one written to memory while it ran.
  int check_memory(uint64_t start, bool final_only) {
    uint64_t now = tb_.cycle;
    uint64_t floor = final_only ? now : start;
    int wrong = 0;
    std::vector<uint32_t> found;
    for (uint64_t line : scope_) {
      uint64_t la = key(line);
      const auto& data = tb_.store.line(la).data;
      for (int b = 0; b < kLineBytes; b++) {
        tb_.golden.matching_writes(la + static_cast<uint64_t>(b), data[b], floor, now, &found);
        if (!found.empty()) continue;
        if (op_ == kOpInval && inval_allows(la, b, data[b])) continue;
        if (wrong < 8) {
          Log::get().error("%s: after %s, memory byte %010llx holds %02x, which no write ordered before the start "
                           "or since gave it", name_, op_name(op_), ull(la + static_cast<uint64_t>(b)), data[b]);
        }
        wrong++;
        break;
      }
    }
    if (wrong > 0) Log::get().error("%s: %d lines of the scope hold wrong data in memory", name_, wrong);
    tb_.store.on_commit = nullptr;
    return wrong;
  }

  // Lines of the scope that nothing accessed since the start are clean or absent after CLEAN and absent after
  // INVAL and CLEAN_INV, and no agent holds them as owner, or at all.
  int check_tags(const std::function<bool(uint64_t)>& touched) {
    int wrong = 0;
    quiet_ = 0;
    for (uint64_t line : scope_) {
      if (touched && touched(line)) continue;
      quiet_++;
      uint64_t word = 0;
      int way = tb_.find_way(line, &word);
      bool bad = false;
      if (op_ == kOpClean) {
        bad = way >= 0 && entry_state(word) != kStateC;
      } else {
        bad = way >= 0;
      }
      if (bad) {
        if (wrong < 8) {
          Log::get().error("%s: after %s, line %09llx is in way %d in state %d", name_, op_name(op_), ull(line), way,
                           entry_state(word));
        }
        wrong++;
      }
      for (int a = 0; a < kNumAgents; a++) {
        HostState s = tb_.host.state(a, line);
        bool held = op_ == kOpClean ? (s == HostState::kE || s == HostState::kM) : s != HostState::kI;
        if (held) {
          if (wrong < 8) {
            Log::get().error("%s: after %s, agent %d still holds line %09llx in state %d", name_, op_name(op_), a,
                             ull(line), static_cast<int>(s));
          }
          wrong++;
        }
      }
    }
    if (wrong > 0) Log::get().error("%s: %d lines or copies of the scope not handled", name_, wrong);
    return wrong;
  }

  // After INVAL the expected content of every quiet line of the scope is what memory holds.
  void rebase(const std::function<bool(uint64_t)>& touched) {
    for (uint64_t line : scope_) {
      if (touched && touched(line)) continue;
      uint64_t la = key(line);
      const auto data = tb_.store.line(la).data;
      uint32_t wid = tb_.golden.open_write(-1, -1, tb_.cycle);
      for (int b = 0; b < kLineBytes; b++) tb_.golden.write_byte(wid, la + static_cast<uint64_t>(b), data[b]);
      tb_.golden.close_write(wid, tb_.cycle);
    }
  }

  void release() { tb_.golden_hold = UINT64_MAX; }

  int dirty_at_start() const { return dirty_at_start_; }
  int quiet() const { return quiet_; }
  const std::vector<uint64_t>& scope() const { return scope_; }

 private:
  uint64_t key(uint64_t line) const { return tb_.golden.mask(line << 6); }

  bool inval_allows(uint64_t la, int b, uint8_t value) const {
    auto it = snapshot_.find(la);
    if (it != snapshot_.end() && it->second[b] == value) return true;
    auto jt = journal_.find(la);
    if (jt == journal_.end()) return false;
    for (const auto& data : jt->second) {
      if (data[b] == value) return true;
    }
    return false;
  }

  Tb& tb_;
  int op_;
  const char* name_;
  std::vector<uint64_t> scope_;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> snapshot_;
  std::unordered_map<uint64_t, std::vector<std::array<uint8_t, kLineBytes>>> journal_;
  int dirty_at_start_ = 0;
  int quiet_ = 0;
};

void expect_status(Tb& tb, const char* name, const char* when, uint32_t expect, uint32_t mask = 0x77) {
  uint32_t status = read_status(tb);
  if ((status & mask) != (expect & mask)) {
    Log::get().error("%s: %s, MAINT_STATUS reads %08x, expected %08x in the bits %02x", name, when, status, expect,
                     mask);
  }
}

// Reads a sample of the lines back through the clients, each checked against the golden memory.
void read_back(Tb& tb, const std::vector<uint64_t>& lines, size_t count) {
  std::vector<uint64_t> pick = lines;
  for (size_t i = 0; i + 1 < pick.size(); i++) std::swap(pick[i], pick[i + tb.rng.below(pick.size() - i)]);
  if (pick.size() > count) pick.resize(count);
  size_t next = 0;
  uint64_t start = tb.cycle;
  while (!tb.stop && next < pick.size()) {
    for (int p = 0; p < kNumPorts && next < pick.size(); p++) {
      if (tb.client[p]->pending() < 8) tb.client[p]->push(tb.traffic.full_line(false, pick[next++], p));
    }
    tb.step();
    if (tb.cycle - start > 200000) {
      Log::get().error("read-back did not finish");
      tb.stop = true;
    }
  }
  tb.drain(50000);
}

std::vector<uint64_t> lines_of(uint64_t first, uint64_t last) {
  std::vector<uint64_t> lines;
  for (uint64_t line = first; line <= last; line++) lines.push_back(line);
  return lines;
}

// RANDOM TRAFFIC AND ONE OPERATION
// Region A (partition 5) holds the scope, region B (partition 6) the rest. Clients run at full rate with memory
// backpressure. INVAL may drop writes ordered after its start, so its traffic leaves region A before the start.
void run_op_under_load(Tb& tb, int op, bool by_part, const char* name) {
  if (!bring_up(tb)) return;
  set_backpressure(tb, 1.0, 0.6);
  for (auto& m : tb.mem) {
    m->latency = 45;
    m->jitter = 20;
  }
  const uint64_t kLinesA = 2048;
  const uint64_t kLinesB = 2048;
  Load load(tb);
  load.regions.push_back({region_cfg(0x2000000, kLinesA), kPartA});
  load.regions.push_back({region_cfg(0x3000000, kLinesB), kPartB});
  load.regions[0].cfg.p_full_line = 0.5;
  load.run(6000);

  uint64_t base = 0x2000000 >> 6;
  Scope scope;
  std::vector<uint64_t> lines;
  if (by_part) {
    scope.by_part = true;
    scope.part = kPartA;
    // the range registers are ignored by a partition operation
    scope.first = base + kLinesA;
    scope.last = base;
    lines = lines_of(base, base + kLinesA - 1);
  } else {
    scope.first = base + 100 + tb.rng.below(200);
    scope.last = scope.first + 600 + tb.rng.below(600);
    lines = lines_of(scope.first, scope.last);
  }
  if (op == kOpInval) {
    load.regions[0].on = false;
    load.settle(0, 50000);
  }

  MaintCheck check(tb, op, name);
  check.before_start(lines);
  load.mark();
  uint64_t start = start_op(tb, op, scope);
  DoneTime done = wait_done(tb, 40000, [&]() { load.step(); }, name);
  if (!done.seen) return;
  if (done.status & (kStatusBusy | kStatusRefused)) {
    Log::get().error("%s: MAINT_STATUS reads %08x with DONE", name, done.status);
  }
  check.check_memory(start, false);
  load.run(64);
  check.check_tags([&](uint64_t line) { return load.touched(line); });
  std::printf("%s: %s of %zu lines, %d dirty at the start, %d left untouched, done within %llu cycles\n", name,
              op_name(op), lines.size(), check.dirty_at_start(), check.quiet(), ull(done.at - start));
  if (check.dirty_at_start() == 0) Log::get().error("%s: no line of the scope was dirty at the start", name);
  if (check.quiet() == 0) Log::get().error("%s: every line of the scope was accessed during the operation", name);
  if (op == kOpInval) check.rebase([&](uint64_t line) { return load.touched(line); });
  check.release();
  clear_status(tb);
  expect_status(tb, name, "after clearing DONE", 0);

  load.run(2000);
  load.regions[0].on = true;
  load.run(2000);
  load.drain();
  read_back(tb, lines, 512);
  compare_recount(tb, name);
}

void test_maint_clean_range(Tb& tb) { run_op_under_load(tb, kOpClean, false, "maint_clean_range"); }
void test_maint_inval_range(Tb& tb) { run_op_under_load(tb, kOpInval, false, "maint_inval_range"); }
void test_maint_clean_inv_range(Tb& tb) { run_op_under_load(tb, kOpCleanInv, false, "maint_clean_inv_range"); }
void test_maint_clean_part(Tb& tb) { run_op_under_load(tb, kOpClean, true, "maint_clean_part"); }
void test_maint_inval_part(Tb& tb) { run_op_under_load(tb, kOpInval, true, "maint_inval_part"); }
void test_maint_clean_inv_part(Tb& tb) { run_op_under_load(tb, kOpCleanInv, true, "maint_clean_inv_part"); }

// STASH FLUSH
// Ports 0 and 1 stash into partition 7 and ports 4 to 7 read those lines while the partition is flushed.
void test_maint_stash_flush(Tb& tb) {
  const char* name = "maint_stash_flush";
  if (!bring_up(tb)) return;
  for (auto& m : tb.mem) m->latency = 45;
  const uint64_t kLines = 4096;
  const uint64_t base = 0x1000000 >> 6;
  Load load(tb);
  TrafficCfg stash = region_cfg(base << 6, kLines);
  stash.p_stash = 1.0;
  load.regions.push_back({stash, kPartStash, 0x03, true, 1.0});
  load.regions.push_back({region_cfg(base << 6, kLines), kPartStash, 0xF0, true, 0.0});
  load.regions.push_back({region_cfg(0x3000000, 2048), kPartB, 0x0C, true, 0.5});
  for (int p = 0; p < 2; p++) tb.client[p]->max_writes = 16;
  load.run(5000);

  Scope scope;
  scope.by_part = true;
  scope.part = kPartStash;
  std::vector<uint64_t> lines = lines_of(base, base + kLines - 1);
  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start(lines);
  load.mark();
  uint64_t start = start_op(tb, kOpCleanInv, scope);
  DoneTime done = wait_done(tb, 40000, [&]() { load.step(); }, name);
  if (!done.seen) return;
  check.check_memory(start, false);
  load.run(64);
  check.check_tags([&](uint64_t line) { return load.touched(line); });
  std::printf("%s: %d dirty lines at the start, %d untouched during the flush, done within %llu cycles\n", name,
              check.dirty_at_start(), check.quiet(), ull(done.at - start));
  if (check.dirty_at_start() == 0 || check.quiet() == 0) {
    Log::get().error("%s: the flush found no dirty line or left no line untouched", name);
  }
  check.release();
  load.run(2000);
  load.drain();
  read_back(tb, lines, 512);
  compare_recount(tb, name);
}

// HOST-HELD LINES
bool link_up(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("host link or credits not up");
    tb.stop = true;
    return false;
  }
  return true;
}

bool host_settle(Tb& tb, uint64_t limit) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > limit) {
      tb.host.describe(stdout);
      Log::get().error("host traffic still outstanding after %llu cycles", ull(limit));
      tb.stop = true;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

void host_act(Tb& tb, int agent, uint64_t line) {
  HostModel& host = tb.host;
  switch (host.state(agent, line)) {
    case HostState::kI:
      if (tb.rng.chance(0.4)) {
        host.read_shared(agent, line);
      } else {
        host.read_own(agent, line);
      }
      break;
    case HostState::kS:
      if (tb.rng.chance(0.4)) {
        host.read_own(agent, line);
      } else if (tb.rng.chance(0.3)) {
        host.evict(agent, line, tb.rng.chance(0.4));
      }
      break;
    default:
      if (tb.rng.chance(0.8)) {
        if (tb.rng.chance(0.3)) {
          host.store_line(agent, line);
        } else {
          for (int k = tb.rng.range(1, 8); k > 0; k--) {
            host.store(agent, (line << 6) + tb.rng.below(64), static_cast<uint8_t>(tb.rng.next()));
          }
        }
      } else {
        host.evict(agent, line, tb.rng.chance(0.2));
      }
      break;
  }
}

// Agents take, store to and give up lines of the host region while the clients access it too. Before each
// operation the agents stop acting and the traffic settles, so the agents hold their lines through the operation
// and answer its back-invalidates.
void test_maint_host(Tb& tb) {
  const char* name = "maint_host";
  if (!bring_up(tb) || !link_up(tb)) return;
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kPartHost);
  set_backpressure(tb, 1.0, 0.7);
  const uint64_t base = 0x4000000 >> 6;
  const uint64_t kLines = 256;
  std::vector<uint64_t> lines = lines_of(base, base + kLines - 1);
  Load load(tb);
  load.regions.push_back({region_cfg(base << 6, kLines), kPartHost});
  load.regions.push_back({region_cfg(0x3000000, 2048), kPartB});
  load.regions[0].cfg.max_len = 1;

  struct Round {
    int op;
    bool by_part;
  };
  const Round rounds[] = {{kOpClean, false}, {kOpCleanInv, true}, {kOpInval, false}, {kOpClean, true}};
  for (const Round& round : rounds) {
    if (tb.stop) break;
    load.regions[0].on = true;
    for (int i = 0; i < 4000 && !tb.stop; i++) {
      for (int a = 0; a < kNumAgents; a++) {
        if (!tb.rng.chance(0.05)) continue;
        uint64_t line = lines[tb.rng.below(lines.size())];
        if (!tb.host.busy(a, line)) host_act(tb, a, line);
      }
      load.step();
    }
    load.regions[0].on = false;
    load.settle(0, 50000);
    if (!host_settle(tb, 60000)) return;
    // client writes back-invalidate most owners, so the owners left store to their copies now
    for (uint64_t line : lines) {
      for (int a = 0; a < kNumAgents; a++) {
        if (tb.host.state(a, line) == HostState::kE && tb.rng.chance(0.7)) {
          tb.host.store(a, (line << 6) + tb.rng.below(64), static_cast<uint8_t>(tb.rng.next()));
        }
      }
    }

    int owned = 0, modified = 0, shared = 0;
    for (uint64_t line : lines) {
      for (int a = 0; a < kNumAgents; a++) {
        HostState s = tb.host.state(a, line);
        owned += s == HostState::kE;
        modified += s == HostState::kM;
        shared += s == HostState::kS;
      }
    }
    Scope scope;
    std::vector<uint64_t> in_scope;
    if (round.by_part) {
      scope.by_part = true;
      scope.part = kPartHost;
      in_scope = lines;
    } else {
      scope.first = base + tb.rng.below(64);
      scope.last = scope.first + 64 + tb.rng.below(128);
      in_scope = lines_of(scope.first, scope.last);
    }
    int held_in_scope = 0;
    for (uint64_t line : in_scope) {
      for (int a = 0; a < kNumAgents; a++) held_in_scope += tb.host.state(a, line) == HostState::kM;
    }
    if (held_in_scope == 0) Log::get().error("%s: no agent holds a line of the scope in M", name);

    MaintCheck check(tb, round.op, name);
    check.before_start(in_scope);
    load.mark();
    uint64_t start = start_op(tb, round.op, scope);
    DoneTime done = wait_done(tb, 40000, [&]() { load.step(); }, name);
    if (!done.seen) return;
    // every write to the scope closed before the start or through the operation's own back-invalidates
    check.check_memory(start, round.op != kOpInval);
    load.run(64);
    if (check.check_tags(nullptr) == 0 && held_in_scope > 0) tb.cover.hit("maint.host_modified");
    std::printf("%s: %s%s over %zu lines, agents held %d E, %d M and %d S copies of the region, %d M in the scope, "
                "%d dirty lines in the cache, done within %llu cycles\n",
                name, op_name(round.op), round.by_part ? " by partition" : "", in_scope.size(), owned, modified, shared,
                held_in_scope, check.dirty_at_start(), ull(done.at - start));
    if (round.op == kOpInval) check.rebase(nullptr);
    check.release();
    clear_status(tb);
    if (!host_settle(tb, 60000)) return;
    tb.host.check_single_writer();
    tb.host.check_copies(tb.cycle);
  }
  load.drain();
  read_back(tb, lines, lines.size());
  compare_recount(tb, name);
}

// DRAIN BEFORE DONE
// A dirty line of the scope is evicted just before the start and its write-back is held at memory, either before
// AW and W or before B. DONE may only be set once memory has the data.
void run_drain(Tb& tb, bool hold_b, const char* name) {
  if (!bring_up(tb)) return;
  const int slice = 1;
  const uint64_t set = 9;
  MemModel& mem = *tb.mem[slice];
  auto lines = set_lines(tb, slice, set, 48, 0x300);
  uint64_t target = lines[0];
  write_line(tb, 2, target);
  if (hold_b) {
    mem.commit_at_b = true;
    mem.write_latency = 3000;
  } else {
    mem.p_aw_ready = 0.0;
    mem.p_w_ready = 0.0;
  }
  for (size_t i = 1; i < lines.size() && tb.find_way(target) >= 0 && !tb.stop; i++) {
    read_line(tb, 3, lines[i]);
    tb.steps(20);
  }
  if (tb.find_way(target) >= 0) {
    Log::get().error("%s: line %09llx was not evicted by %zu reads of its set", name, ull(target), lines.size() - 1);
    return;
  }
  Scope scope;
  scope.first = target;
  scope.last = target;
  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start({target});
  std::vector<uint32_t> found;
  const auto& held = tb.store.line(tb.golden.mask(target << 6)).data;
  bool in_memory = true;
  for (int b = 0; b < kLineBytes; b++) {
    tb.golden.matching_writes(tb.golden.mask(target << 6) + static_cast<uint64_t>(b), held[b], tb.cycle, tb.cycle,
                              &found);
    in_memory = in_memory && !found.empty();
  }
  if (in_memory || (hold_b && mem.idle())) {
    Log::get().error("%s: the write-back of line %09llx is not held at memory at the start", name, ull(target));
    return;
  }
  tb.cover.hit(hold_b ? "maint.drain_b" : "maint.drain_aw");

  uint64_t start = start_op(tb, kOpCleanInv, scope);
  uint64_t release = start + 2000;
  DoneTime done = wait_done(
      tb, 20000,
      [&]() {
        if (!hold_b && tb.cycle == release) {
          mem.p_aw_ready = 1.0;
          mem.p_w_ready = 1.0;
        }
      },
      name);
  if (!done.seen) return;
  int wrong = check.check_memory(start, true);
  std::printf("%s: DONE %llu cycles after the start, memory %s\n", name, ull(done.at - start),
              wrong ? "lacks the evicted data" : "holds the evicted data");
  if (!hold_b && done.at <= release) {
    Log::get().error("%s: DONE at %llu while memory held AW and W until %llu", name, ull(done.at), ull(release));
  }
  tb.steps(64);
  check.check_tags(nullptr);
  check.release();
  mem.commit_at_b = false;
  mem.write_latency = -1;
  read_line(tb, 4, target);
}

void test_maint_drain_aw(Tb& tb) { run_drain(tb, false, "maint_drain_aw"); }
void test_maint_drain_b(Tb& tb) { run_drain(tb, true, "maint_drain_b"); }

// DRAIN OF SEVERAL SLICES
// Three dirty lines in each of three slices are evicted just before the start. Slices 0 and 1 hold AW and W of
// their write-backs until 2,000 cycles after the start, and slice 2 holds B for 12,000 cycles with the data stored
// only at B. Slice 3 runs free. DONE may come only after every write-back is in memory.
void test_maint_drain_multi(Tb& tb) {
  const char* name = "maint_drain_multi";
  if (!bring_up(tb)) return;
  const int kPerSlice = 3;
  std::vector<uint64_t> targets;
  std::vector<std::vector<uint64_t>> fillers;
  for (int slice = 0; slice < 3; slice++) {
    for (int n = 0; n < kPerSlice; n++) {
      auto lines = set_lines(tb, slice, static_cast<uint64_t>(17 + 5 * n), 40, 0x340);
      targets.push_back(lines[0]);
      fillers.emplace_back(lines.begin() + 1, lines.end());
    }
  }
  for (size_t k = 0; k < targets.size(); k++) tb.client[k % 4]->push(tb.traffic.full_line(true, targets[k], 1));
  tb.drain(20000);
  for (int slice = 0; slice < 2; slice++) {
    tb.mem[slice]->p_aw_ready = 0.0;
    tb.mem[slice]->p_w_ready = 0.0;
  }
  tb.mem[2]->commit_at_b = true;
  tb.mem[2]->write_latency = 12000;

  // reads of each target's set until the target leaves it
  for (size_t k = 0; k < targets.size() && !tb.stop; k++) {
    for (size_t i = 0; i < fillers[k].size() && tb.find_way(targets[k]) >= 0 && !tb.stop; i++) {
      read_line(tb, 4 + static_cast<int>(k % 4), fillers[k][i]);
      tb.steps(10);
    }
    if (tb.find_way(targets[k]) >= 0) {
      Log::get().error("%s: line %09llx was not evicted by %zu reads of its set", name, ull(targets[k]),
                       fillers[k].size());
      return;
    }
  }
  int held = 0;
  std::vector<uint32_t> found;
  for (uint64_t target : targets) {
    uint64_t la = tb.golden.mask(target << 6);
    const auto& data = tb.store.line(la).data;
    bool in_memory = true;
    for (int b = 0; b < kLineBytes; b++) {
      tb.golden.matching_writes(la + static_cast<uint64_t>(b), data[b], tb.cycle, tb.cycle, &found);
      in_memory = in_memory && !found.empty();
    }
    held += !in_memory;
  }
  if (held != static_cast<int>(targets.size())) {
    Log::get().error("%s: %d of %zu write-backs are held at memory at the start", name, held, targets.size());
    return;
  }
  tb.cover.hit("maint.drain_multi");

  Scope scope;
  scope.first = *std::min_element(targets.begin(), targets.end());
  scope.last = *std::max_element(targets.begin(), targets.end());
  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start(targets);
  uint64_t start = start_op(tb, kOpCleanInv, scope);
  uint64_t release = start + 2000;
  DoneTime done = wait_done(
      tb, 30000,
      [&]() {
        if (tb.cycle != release) return;
        for (int slice = 0; slice < 2; slice++) {
          tb.mem[slice]->p_aw_ready = 1.0;
          tb.mem[slice]->p_w_ready = 1.0;
        }
      },
      name);
  if (!done.seen) return;
  int wrong = check.check_memory(start, true);
  std::printf("%s: %zu write-backs held in three slices, DONE %llu cycles after the start, %d lines wrong in memory\n",
              name, targets.size(), ull(done.at - start), wrong);
  if (done.at <= release) {
    Log::get().error("%s: DONE at %llu while slices 0 and 1 held AW and W until %llu", name, ull(done.at),
                     ull(release));
  }
  tb.steps(64);
  check.check_tags(nullptr);
  check.release();
  tb.mem[2]->commit_at_b = false;
  tb.mem[2]->write_latency = -1;
  read_back(tb, targets, targets.size());
  compare_recount(tb, name);
}

// HOST RDOWN JUST AFTER THE WALKER'S PASS
// A dirty line A is cleaned by a range CLEAN while agent 0 asks for it with RdOwn. A first round finds the cycle at
// which the walker's write-back of A reaches memory, and later rounds send the RdOwn at offsets around it, so that it
// reaches the slice just before or just after the pass over A's set. The RdOwn is ordered after the start, so at
// DONE agent 0 may own A, and no other agent may. Memory must hold the data written before the start in every round.
void test_maint_clean_rdown_after_walk(Tb& tb) {
  const char* name = "maint_clean_rdown_after_walk";
  const uint64_t line = set_lines(tb, 0, 40, 1, 0x380).front();
  const std::vector<int64_t> offsets = {-48, -32, -24, -16, -12, -8, -6, -4, -2, 0, 2, 4, 8, 16};
  int64_t write_back = -1;
  int owned_at_done = 0, written_back = 0;
  for (int round = -1; round < static_cast<int>(offsets.size()) && !tb.stop; round++) {
    if (!bring_up(tb) || !link_up(tb)) return;
    write_line(tb, 2, line);
    tb.steps(100);
    int64_t commit = -1;
    tb.store.on_commit = [&](uint64_t line_addr, const Golden::BaseLine&) {
      if (line_addr == tb.golden.mask(line << 6) && commit < 0) commit = static_cast<int64_t>(tb.cycle);
    };
    Scope scope;
    scope.first = line;
    scope.last = line;
    MaintCheck check(tb, kOpClean, name);
    check.before_start({line});
    uint64_t start = start_op(tb, kOpClean, scope);
    uint64_t send = round < 0 ? 0 : static_cast<uint64_t>(static_cast<int64_t>(start) + write_back + offsets[round]);
    bool sent = false;
    DoneTime done = wait_done(
        tb, 20000,
        [&]() {
          if (round >= 0 && !sent && tb.cycle >= send) sent = tb.host.read_own(0, line);
        },
        name);
    if (!done.seen) return;
    if (round >= 0 && !sent) {
      Log::get().error("%s: offset %lld, the RdOwn was not sent before DONE", name,
                       static_cast<long long>(offsets[round]));
    }
    tb.store.on_commit = nullptr;
    check.check_memory(start, false);
    HostState owner = tb.host.state(0, line);
    bool owns = owner == HostState::kE || owner == HostState::kM;
    for (int a = 1; a < kNumAgents; a++) {
      if (tb.host.state(a, line) != HostState::kI) {
        Log::get().error("%s: agent %d holds line %09llx at DONE without asking for it", name, a, ull(line));
      }
    }
    if (round < 0) {
      if (commit < 0) {
        Log::get().error("%s: the dirty line was not written back before DONE", name);
        return;
      }
      write_back = commit - static_cast<int64_t>(start);
      std::printf("%s: write-back reached memory %lld cycles after the start, DONE %llu cycles after it\n", name,
                  static_cast<long long>(write_back), ull(done.at - start));
    } else {
      owned_at_done += owns;
      written_back += commit >= 0;
      std::printf("%s: RdOwn at offset %lld, write-back at memory %s, agent 0 %s the line at DONE\n", name,
                  static_cast<long long>(offsets[round]), commit >= 0 ? "before DONE" : "not seen",
                  owns ? "owns" : "does not own");
    }
    check.release();
    clear_status(tb);
    if (!host_settle(tb, 20000)) return;
    tb.host.check_single_writer();
    tb.host.check_copies(tb.cycle);
    tb.host.evict(0, line);
    if (!host_settle(tb, 20000)) return;
    read_line(tb, 4, line);
  }
  std::printf("%s: %zu offsets, agent 0 owned the line at DONE in %d, the walker wrote it back in %d\n", name,
              offsets.size(), owned_at_done, written_back);
  if (owned_at_done > 0) tb.cover.hit("maint.clean_owner_after_walk");
}

// REFUSALS
struct LineSnap {
  uint64_t line;
  int way;
  int state;
  std::array<uint8_t, kLineBytes> memory;
};

std::vector<LineSnap> snap_lines(Tb& tb, const std::vector<uint64_t>& lines) {
  std::vector<LineSnap> snaps;
  for (uint64_t line : lines) {
    uint64_t word = 0;
    int way = tb.find_way(line, &word);
    snaps.push_back({line, way, way >= 0 ? entry_state(word) : -1, tb.store.line(tb.golden.mask(line << 6)).data});
  }
  return snaps;
}

void expect_unchanged(Tb& tb, const char* name, const char* when, const std::vector<LineSnap>& before) {
  auto after = snap_lines(tb, [&]() {
    std::vector<uint64_t> lines;
    for (const auto& s : before) lines.push_back(s.line);
    return lines;
  }());
  for (size_t i = 0; i < before.size(); i++) {
    if (after[i].way != before[i].way || after[i].state != before[i].state || after[i].memory != before[i].memory) {
      Log::get().error("%s: %s, line %09llx changed (way %d state %d before, way %d state %d after, memory %s)", name,
                       when, ull(before[i].line), before[i].way, before[i].state, after[i].way, after[i].state,
                       after[i].memory == before[i].memory ? "same" : "changed");
    }
  }
}

void expect_refused(Tb& tb, const char* name, const char* what, uint32_t ctrl, uint32_t reason, uint32_t keep) {
  tb.apb_write(kMaintCtrl, ctrl);
  uint32_t status = read_status(tb);
  uint32_t expect = kStatusRefused | (reason << kStatusReasonShift) | keep;
  if ((status & 0x77) != expect) {
    Log::get().error("%s: %s, MAINT_STATUS reads %08x, expected %08x", name, what, status, expect);
  } else {
    tb.cover.hit("maint.refused.reason" + std::to_string(reason));
  }
  // REASON stays until the next refusal
  tb.apb_write(kMaintStatus, kStatusRefused);
  status = read_status(tb);
  if ((status & 0x77) != ((reason << kStatusReasonShift) | keep)) {
    Log::get().error("%s: %s, after clearing REFUSED MAINT_STATUS reads %08x", name, what, status);
  }
}

void test_maint_refuse(Tb& tb) {
  const char* name = "maint_refuse";
  if (!bring_up(tb)) return;
  const uint64_t base = 0x2000000 >> 6;
  std::vector<uint64_t> lines = lines_of(base, base + 15);
  for (uint64_t line : lines) write_line(tb, static_cast<int>(line & 7), line, (1 << kUserDirectBit) | kPartA);
  tb.steps(100);
  auto before = snap_lines(tb, lines);
  int dirty = 0;
  for (const auto& s : before) dirty += s.state == kStateD;
  if (dirty != static_cast<int>(lines.size())) Log::get().error("%s: %d of 16 lines dirty after the writes", name, dirty);

  Scope range;
  range.first = base;
  range.last = base + 7;
  range.part = 40;
  write_scope(tb, range);
  expect_refused(tb, name, "OP 0", ctrl_value(kOpNone, range, true), kRefBadOp, 0);
  Scope part_bad = range;
  part_bad.by_part = true;
  expect_refused(tb, name, "OP 0 by partition 40", ctrl_value(kOpNone, part_bad, true), kRefBadOp, 0);
  Scope backwards = range;
  backwards.first = base + 7;
  backwards.last = base;
  write_scope(tb, backwards);
  expect_refused(tb, name, "LAST below FIRST", ctrl_value(kOpCleanInv, backwards, true), kRefBadRange, 0);
  Scope part32 = backwards;
  part32.by_part = true;
  part32.part = 32;
  expect_refused(tb, name, "partition 32", ctrl_value(kOpInval, part32, true), kRefBadPart, 0);
  part32.part = 255;
  expect_refused(tb, name, "partition 255", ctrl_value(kOpCleanInv, part32, true), kRefBadPart, 0);
  uint32_t ctrl = tb.apb_read(kMaintCtrl);
  if (ctrl != ctrl_value(kOpCleanInv, part32, false)) {
    Log::get().error("%s: MAINT_CTRL reads %08x after the last write, expected %08x", name, ctrl,
                     ctrl_value(kOpCleanInv, part32, false));
  }
  tb.steps(2 * static_cast<uint64_t>(tb.build.sets_per_slice) + 200);
  expect_unchanged(tb, name, "after the refusals", before);
  expect_status(tb, name, "after the refusals", kRefBadPart << kStatusReasonShift);

  // BUSY: memory takes no write, so CLEAN of the first eight lines cannot finish
  for (auto& m : tb.mem) {
    m->p_aw_ready = 0.0;
    m->p_w_ready = 0.0;
  }
  Scope first_half = range;
  first_half.part = 0;
  uint64_t start = start_op(tb, kOpClean, first_half);
  tb.steps(300);
  expect_status(tb, name, "while CLEAN waits for memory", kStatusBusy, kStatusBusy | kStatusDone | kStatusRefused);
  Scope all;
  all.first = 0;
  all.last = ~0ULL >> 6;
  write_scope(tb, all);
  expect_refused(tb, name, "INVAL of everything while busy", ctrl_value(kOpInval, all, true), kRefBusy, kStatusBusy);
  Scope zero;
  expect_refused(tb, name, "OP 0 while busy", ctrl_value(kOpNone, zero, true), kRefBusy, kStatusBusy);
  Scope part_busy;
  part_busy.by_part = true;
  part_busy.part = 99;
  expect_refused(tb, name, "partition 99 while busy", ctrl_value(kOpInval, part_busy, true), kRefBusy, kStatusBusy);
  for (auto& m : tb.mem) {
    m->p_aw_ready = 1.0;
    m->p_w_ready = 1.0;
  }
  DoneTime done = wait_done(tb, 20000, nullptr, name);
  if (!done.seen) return;
  if (reason_of(done.status) != kRefBusy || (done.status & kStatusBusy)) {
    Log::get().error("%s: MAINT_STATUS reads %08x at DONE", name, done.status);
  }
  tb.steps(64);
  // the running CLEAN kept its scope: its lines are clean and resident, the others still dirty
  for (uint64_t line : lines) {
    uint64_t word = 0;
    int way = tb.find_way(line, &word);
    int expect = line <= base + 7 ? kStateC : kStateD;
    if (way < 0 || entry_state(word) != expect) {
      Log::get().error("%s: line %09llx is in way %d state %d after the CLEAN, expected state %d", name, ull(line), way,
                       way >= 0 ? entry_state(word) : -1, expect);
    }
  }
  (void)start;

  // a refusal leaves DONE set
  expect_refused(tb, name, "OP 0 after DONE", ctrl_value(kOpNone, zero, true), kRefBadOp, kStatusDone);
  clear_status(tb);
  expect_status(tb, name, "after clearing DONE and REFUSED", kRefBadOp << kStatusReasonShift);
  for (uint64_t line : lines) read_line(tb, 5, line);
}

// STATUS AND INTERRUPT
bool expect_irq(Tb& tb, const char* name, const char* when, bool level) {
  tb.steps(3);
  if (tb.irq_level() == level) return true;
  Log::get().error("%s: %s, irq_o is %d, expected %d", name, when, tb.irq_level(), level);
  return false;
}

void test_maint_status_irq(Tb& tb) {
  const char* name = "maint_status_irq";
  if (!bring_up(tb)) return;
  uint32_t err = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  if (err != 0) Log::get().error("%s: ERR_STATUS reads %08x on a fresh block", name, err);
  expect_irq(tb, name, "after reset", false);

  // fields and reserved bits
  const struct {
    uint16_t addr;
    uint32_t mask;
  } regs[] = {{kMaintFirstLo, kAddrLoMask},
              {kMaintFirstHi, kAddrHiMask},
              {kMaintLastLo, kAddrLoMask},
              {kMaintLastHi, kAddrHiMask},
              {kMaintIrqEn, kIrqDone | kIrqRefused}};
  for (const auto& r : regs) {
    uint32_t value = tb.apb_read(r.addr);
    if (value != 0) Log::get().error("%s: register %04x reads %08x after reset", name, r.addr, value);
    tb.apb_write(r.addr, 0xFFFFFFFFu);
    value = tb.apb_read(r.addr);
    if (value != r.mask) Log::get().error("%s: register %04x reads %08x after writing ones", name, r.addr, value);
    tb.apb_write(r.addr, 0);
  }
  tb.apb_write(kMaintCtrl, 0x7FFFFFFFu);
  uint32_t ctrl = tb.apb_read(kMaintCtrl);
  if (ctrl != (kCtrlOpMask | kCtrlByPart | kCtrlPartMask)) {
    Log::get().error("%s: MAINT_CTRL reads %08x after writing ones without START", name, ctrl);
  }
  expect_status(tb, name, "after writing MAINT_CTRL without START", 0);
  tb.apb_write(kMaintCtrl, 0);

  const uint64_t base = 0x2000000 >> 6;
  std::vector<uint64_t> lines = lines_of(base, base + 7);
  for (uint64_t line : lines) write_line(tb, 1, line);
  Scope range;
  range.first = base;
  range.last = base + 7;

  // DONE without its enable
  start_op(tb, kOpClean, range);
  DoneTime done = wait_done(tb, 20000, nullptr, name);
  if (!done.seen) return;
  expect_status(tb, name, "after CLEAN", kStatusDone);
  expect_irq(tb, name, "DONE with no enable", false);
  tb.apb_write(kMaintIrqEn, kIrqDone);
  if (expect_irq(tb, name, "DONE enabled", true)) tb.cover.hit("maint.done_irq");
  tb.apb_write(kMaintIrqEn, kIrqRefused);
  expect_irq(tb, name, "DONE set, only REFUSED enabled", false);
  tb.apb_write(kMaintIrqEn, kIrqDone);
  expect_irq(tb, name, "DONE enabled again", true);
  tb.apb_write(kMaintStatus, kStatusDone);
  expect_irq(tb, name, "DONE cleared", false);
  expect_status(tb, name, "after clearing DONE", 0);

  // REFUSED with and without its enable
  Scope zero;
  tb.apb_write(kMaintCtrl, ctrl_value(kOpNone, zero, true));
  expect_irq(tb, name, "REFUSED, only DONE enabled", false);
  tb.apb_write(kMaintIrqEn, kIrqRefused);
  if (expect_irq(tb, name, "REFUSED enabled", true)) tb.cover.hit("maint.refused_irq");
  tb.apb_write(kMaintStatus, kStatusRefused);
  expect_irq(tb, name, "REFUSED cleared", false);
  tb.apb_write(kMaintIrqEn, kIrqDone | kIrqRefused);
  tb.apb_write(kMaintCtrl, ctrl_value(kOpNone, zero, true));
  expect_irq(tb, name, "REFUSED with both enabled", true);
  tb.apb_write(kMaintIrqEn, 0);
  expect_irq(tb, name, "REFUSED set, enables cleared", false);
  tb.apb_write(kMaintStatus, kStatusRefused);

  // BUSY from the cycle after the start, DONE raising irq_o once memory takes the data
  for (uint64_t line : lines) write_line(tb, 2, line);
  for (auto& m : tb.mem) {
    m->p_aw_ready = 0.0;
    m->p_w_ready = 0.0;
  }
  tb.apb_write(kMaintIrqEn, kIrqDone);
  start_op(tb, kOpCleanInv, range);
  expect_status(tb, name, "just after the start", kStatusBusy, kStatusBusy | kStatusDone | kStatusRefused);
  expect_irq(tb, name, "while busy", false);
  tb.steps(500);
  expect_status(tb, name, "while memory holds the write-backs", kStatusBusy, kStatusBusy | kStatusDone);
  for (auto& m : tb.mem) {
    m->p_aw_ready = 1.0;
    m->p_w_ready = 1.0;
  }
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.irq_level() && tb.cycle - start < 20000) tb.step();
  if (!tb.irq_level()) Log::get().error("%s: irq_o did not rise at DONE", name);
  expect_status(tb, name, "after irq_o rose", kStatusDone, kStatusBusy | kStatusDone | kStatusRefused);
  tb.apb_write(kMaintStatus, kStatusDone);
  expect_irq(tb, name, "DONE cleared at the end", false);
  for (uint64_t line : lines) {
    if (tb.find_way(line) >= 0) Log::get().error("%s: line %09llx still resident after CLEAN_INV", name, ull(line));
  }
  for (uint64_t line : lines) read_line(tb, 3, line);
}

// IDLE BOUND AND SATURATING LOAD
std::vector<uint64_t> read_counters(Tb& tb) {
  std::vector<uint64_t> values;
  for (int part = 0; part < kNumParts; part++) {
    values.push_back(read_counter(tb, kCountHit, part));
    values.push_back(read_counter(tb, kCountMiss, part));
  }
  return values;
}

uint64_t timed_op(Tb& tb, int op, const Scope& scope, uint64_t limit, const std::function<void()>& each_cycle,
                  const char* name, const char* what) {
  uint64_t start = start_op(tb, op, scope);
  // the operation starts three clock edges after the write was handed to the driver
  uint64_t begin = start + 3;
  DoneTime done = wait_done(tb, 4 * limit + 1000, each_cycle, name);
  if (!done.seen) return 0;
  uint64_t low = done.not_before > begin ? done.not_before - begin : 0;
  uint64_t high = done.at - begin;
  std::printf("%s: %s done between %llu and %llu cycles after its start, bound %llu\n", name, what, ull(low), ull(high),
              ull(limit));
  if (low > limit) Log::get().error("%s: %s took at least %llu cycles, more than %llu", name, what, ull(low), ull(limit));
  clear_status(tb);
  return high;
}

void test_maint_idle_bound(Tb& tb) {
  const char* name = "maint_idle_bound";
  if (!bring_up(tb)) return;
  const uint64_t bound = 2 * static_cast<uint64_t>(tb.build.sets_per_slice) + 64;
  const uint64_t base = 0x2000000 >> 6;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 512; i++) lines.push_back(base + tb.rng.below(16384));
  for (size_t i = 0; i < lines.size(); i++) {
    int port = static_cast<int>(i % kNumPorts);
    if (tb.client[port]->pending() >= 8) tb.drain(20000);
    tb.client[port]->push(tb.traffic.full_line(false, lines[i], port, (1 << kUserDirectBit) | 3));
  }
  tb.drain(50000);
  tb.steps(200);
  auto counts_before = read_counters(tb);

  Scope all;
  all.first = 0;
  all.last = ~0ULL >> 6;
  timed_op(tb, kOpClean, all, bound, nullptr, name, "CLEAN of the whole address space with clean lines");
  Scope empty;
  empty.first = 0x7000000 >> 6;
  empty.last = empty.first + 4096;
  timed_op(tb, kOpCleanInv, empty, bound, nullptr, name, "CLEAN_INV of a range not in the cache");
  Scope part;
  part.by_part = true;
  part.part = 3;
  timed_op(tb, kOpInval, part, bound, nullptr, name, "INVAL of the partition of the clean lines");
  tb.steps(64);
  auto counts_after = read_counters(tb);
  for (size_t i = 0; i < counts_before.size(); i++) {
    if (counts_before[i] != counts_after[i]) {
      Log::get().error("%s: the %s counter of partition %zu went from %llu to %llu over the operations", name,
                       (i & 1) ? "MISS" : "HIT", i / 2, ull(counts_before[i]), ull(counts_after[i]));
    }
  }
  for (uint64_t line : lines) {
    if (tb.find_way(line) >= 0) Log::get().error("%s: line %09llx still resident after INVAL of its partition", name, ull(line));
  }
  uint32_t occ = tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(3))) & IA_LLC_OCC_MASK;
  if (occ != 0) Log::get().error("%s: OCC[3] reads %u after INVAL of partition 3", name, occ);
  compare_recount(tb, name);
}

// All eight ports read resident lines at full rate while CLEAN walks the whole cache. With nothing to write back
// every set takes one pass, so DONE must come within the walk of the specification at any load.
void test_maint_saturated(Tb& tb) {
  const char* name = "maint_saturated";
  if (!bring_up(tb)) return;
  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const uint64_t bound = walk_bound(tb);
  const uint64_t base = 0x2000000 >> 6;
  const uint64_t kLines = 4096;
  for (uint64_t i = 0; i < kLines; i++) {
    int port = static_cast<int>(i % kNumPorts);
    while (tb.client[port]->pending() >= 8 && !tb.stop) tb.step();
    tb.client[port]->push(tb.traffic.full_line(false, base + i, port));
  }
  tb.drain(50000);
  for (auto& c : tb.client) c->max_reads = 32;
  auto load = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() < 24) {
        tb.client[p]->push(tb.traffic.full_line(false, base + tb.rng.below(kLines), static_cast<int>(tb.rng.below(16))));
      }
    }
  };
  for (int i = 0; i < 2000 && !tb.stop; i++) {
    load();
    tb.step();
  }
  uint64_t lines_before = 0;
  for (auto& c : tb.client) lines_before += c->r_beats;
  uint64_t cycle_before = tb.cycle;
  Scope all;
  all.first = 0;
  all.last = ~0ULL >> 6;
  uint64_t took = timed_op(tb, kOpClean, all, bound, load, name, "CLEAN of the whole address space under all-hit reads");
  uint64_t lines_after = 0;
  for (auto& c : tb.client) lines_after += c->r_beats;
  if (took > 0) {
    std::printf("%s: %.2f lines per cycle read while the walk ran\n", name,
                static_cast<double>(lines_after - lines_before) / 2.0 / static_cast<double>(tb.cycle - cycle_before));
    std::printf("MEASURED %s cycles_per_set %.2f operation_cycles %llu bound %llu\n", name,
                static_cast<double>(took) / static_cast<double>(sets), ull(took), ull(bound));
  }
  tb.drain(50000);
}

// All eight ports write and read resident lines of every set of slice 0, half of the bursts each, as fast as the
// ports take them, while CLEAN_INV walks a range that holds no line. Writes alone do not fill the pipeline of a
// slice (about 0.5 whole-line or 0.4 half-line writes a cycle reached it), so the reads take the slots they leave.
// Slice 0 gets more passes than its pipeline can take, so each of its walker
// passes waits for the walker's share and finds nothing to do. DONE must come within the walk of the specification
// and the drain of the writes in flight, taken as the mean AW-to-B time of a write under the same load. Under this
// load the walker can take no more than its share, so the walk of slice 0 must take at least kWalkShare - 1 cycles
// a set. A faster walk means that the walker took more slots than its share or that the load did not saturate
// the slice, and the test then shows nothing of the walker's worst case.
void test_maint_saturated_writes(Tb& tb) {
  const char* name = "maint_saturated_writes";
  if (!bring_up(tb)) return;
  const uint64_t sets = static_cast<uint64_t>(tb.build.sets_per_slice);
  const int bits = tb.build.set_bits();
  const uint64_t base = 0x2000000 >> 6;
  const uint64_t kPerSet = 4;

  // four lines in every set of slice 0
  std::vector<uint64_t> lines;
  std::vector<uint64_t> per_set(sets, 0);
  for (uint64_t la = base; lines.size() < kPerSet * sets; la++) {
    if (slice_of(la) != 0 || per_set[set_of(la, bits)] >= kPerSet) continue;
    per_set[set_of(la, bits)]++;
    lines.push_back(la);
  }
  for (size_t i = 0; i < lines.size(); i++) {
    int port = static_cast<int>(i % kNumPorts);
    while (tb.client[port]->pending() >= 8 && !tb.stop) tb.step();
    tb.client[port]->push(tb.traffic.full_line(false, lines[i], port));
  }
  tb.drain(50000);
  for (uint64_t la : lines) {
    if (tb.find_way(la) < 0) Log::get().error("%s: line %09llx not resident after the fill", name, ull(la));
  }

  for (auto& c : tb.client) c->max_writes = 32;
  for (auto& c : tb.client) c->max_reads = 32;
  auto load = [&]() {
    for (int p = 0; p < kNumPorts; p++) {
      if (tb.client[p]->pending() < 24) {
        uint64_t la = lines[tb.rng.below(lines.size())];
        int id = static_cast<int>(tb.rng.below(16));
        if (tb.rng.chance(0.5)) {
          tb.client[p]->push(tb.traffic.full_line(false, la, id));
          continue;
        }
        AxiBurst b;
        b.write = true;
        b.id = id;
        b.addr = (la << 6) + kBeatBytes * tb.rng.below(2);
        b.len = 0;
        b.size = 5;
        tb.traffic.fill_write(b, 0.0);
        tb.client[p]->push(b);
      }
    }
  };
  auto writes = [&]() {
    uint64_t done = 0;
    for (auto& c : tb.client) done += c->writes_done;
    return done;
  };
  auto reads = [&]() {
    uint64_t done = 0;
    for (auto& c : tb.client) done += c->reads_done;
    return done;
  };
  auto waited = [&]() {
    uint64_t sum = 0;
    for (auto& c : tb.client) sum += c->b_wait_sum;
    return sum;
  };
  for (int i = 0; i < 1000 && !tb.stop; i++) {
    load();
    tb.step();
  }
  uint64_t writes_warm = writes();
  uint64_t waited_warm = waited();
  for (int i = 0; i < 2000 && !tb.stop; i++) {
    load();
    tb.step();
  }
  uint64_t writes_before = writes();
  uint64_t reads_before = reads();
  if (writes_before == writes_warm) {
    Log::get().error("%s: no write completed under the load", name);
    return;
  }
  const uint64_t drain = (waited() - waited_warm + (writes_before - writes_warm) - 1) / (writes_before - writes_warm);
  const uint64_t bound = walk_bound(tb) + drain;
  uint64_t cycle_before = tb.cycle;

  Scope empty;
  empty.first = 0x7000000 >> 6;
  empty.last = empty.first + 4096;
  uint64_t took = timed_op(tb, kOpCleanInv, empty, bound, load, name,
                           "CLEAN_INV of a range not in the cache under writes and reads of every set of slice 0");
  if (took > 0) {
    double per_set_cycles = static_cast<double>(took) / static_cast<double>(sets);
    double cycles = static_cast<double>(tb.cycle - cycle_before);
    std::printf("%s: %.2f half-line writes and %.2f line reads per cycle while the walk ran, mean write time %llu "
                "cycles\n", name, static_cast<double>(writes() - writes_before) / cycles,
                static_cast<double>(reads() - reads_before) / cycles, ull(drain));
    std::printf("MEASURED %s cycles_per_set %.2f operation_cycles %llu bound %llu\n", name, per_set_cycles, ull(took),
                ull(bound));
    if (per_set_cycles < static_cast<double>(kWalkShare - 1)) {
      Log::get().error("%s: the walk took %.2f cycles a set, under %llu, so either the walker took more than its share "
                       "or the writes did not saturate slice 0", name, per_set_cycles, ull(kWalkShare - 1));
    }
  }
  tb.drain(50000);
  compare_recount(tb, name);
}

// RESET
void test_maint_reset_mid(Tb& tb) {
  const char* name = "maint_reset_mid";
  if (!bring_up(tb)) return;
  Load load(tb);
  load.regions.push_back({region_cfg(0x2000000, 2048), kPartA});
  load.run(4000);
  for (auto& m : tb.mem) {
    m->p_aw_ready = 0.0;
    m->p_w_ready = 0.0;
  }
  tb.apb_write(kMaintIrqEn, kIrqDone | kIrqRefused);
  Scope part;
  part.by_part = true;
  part.part = kPartA;
  start_op(tb, kOpCleanInv, part);
  load.run(300);
  uint32_t status = read_status(tb);
  if (!(status & kStatusBusy)) {
    Log::get().error("%s: no operation running before the reset (MAINT_STATUS %08x)", name, status);
    return;
  }
  tb.cover.hit("maint.reset_busy");
  for (auto& m : tb.mem) {
    m->p_aw_ready = 1.0;
    m->p_w_ready = 1.0;
  }
  tb.assert_reset(kResetCycles);
  if (!tb.wait_ready(kInitLimit)) return;
  const uint16_t regs[] = {kMaintCtrl, kMaintFirstLo, kMaintFirstHi, kMaintLastLo, kMaintLastHi, kMaintStatus,
                           kMaintIrqEn};
  for (uint16_t r : regs) {
    uint32_t value = tb.apb_read(r);
    if (value != 0) Log::get().error("%s: register %04x reads %08x after the reset", name, r, value);
  }
  expect_irq(tb, name, "after the reset", false);

  // the block works on: traffic and a complete operation
  Load again(tb);
  again.regions.push_back({region_cfg(0x2000000, 2048), kPartA});
  again.run(3000);
  std::vector<uint64_t> lines = lines_of(0x2000000 >> 6, (0x2000000 >> 6) + 2047);
  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start(lines);
  again.mark();
  uint64_t start = start_op(tb, kOpCleanInv, part);
  DoneTime done = wait_done(tb, 40000, [&]() { again.step(); }, name);
  if (!done.seen) return;
  check.check_memory(start, false);
  again.run(64);
  check.check_tags([&](uint64_t line) { return again.touched(line); });
  check.release();
  again.drain();
  read_back(tb, lines, 256);
}

// An APB access and a start in the first cycle after reset, with client accesses pushed in that cycle too.
void test_maint_reset_start(Tb& tb) {
  const char* name = "maint_reset_start";
  if (!bring_up(tb)) return;
  const uint64_t base = 0x2000000 >> 6;
  for (int i = 0; i < 16; i++) write_line(tb, i & 7, base + static_cast<uint64_t>(i));
  tb.assert_reset(kResetCycles);
  size_t first = tb.apb_driver.push(false, kMaintStatus);
  tb.apb_driver.push(true, kMaintLastLo, 0xFFFFFFC0u);
  tb.apb_driver.push(true, kMaintLastHi, 0xFFu);
  size_t start = tb.apb_driver.push(true, kMaintCtrl, kOpCleanInv | kCtrlStart);
  tb.client[0]->push(tb.traffic.full_line(false, base, 1));
  tb.client[1]->push(tb.traffic.full_line(true, base + 1, 1));
  uint64_t released = tb.cycle;
  while (!tb.stop && tb.cycle - released < 200) {
    tb.step();
    const ApbDriver::Op* op = tb.apb_driver.result(start);
    if (op && op->done) break;
  }
  const ApbDriver::Op* status = tb.apb_driver.result(first);
  const ApbDriver::Op* write = tb.apb_driver.result(start);
  if (!status || !status->done || !write || !write->done) {
    Log::get().error("%s: the APB accesses after reset did not complete in 200 cycles", name);
    return;
  }
  if (status->rdata != 0 || status->slverr || write->slverr) {
    Log::get().error("%s: first MAINT_STATUS read after reset %08x (PSLVERR %d), start write PSLVERR %d", name,
                     status->rdata, status->slverr, write->slverr);
  }
  std::printf("%s: start write completed %llu cycles after the reset release\n", name, ull(tb.cycle - released));
  DoneTime done = wait_done(tb, 20000, nullptr, name);
  if (!done.seen) return;
  std::printf("%s: DONE %llu cycles after the reset release\n", name, ull(done.at - released));
  tb.drain(20000);
  for (int i = 0; i < 16; i++) read_line(tb, 2, base + static_cast<uint64_t>(i));
}

// RANGE EDGES
void expect_state(Tb& tb, const char* name, uint64_t line, int state) {
  uint64_t word = 0;
  int way = tb.find_way(line, &word);
  int got = way >= 0 ? entry_state(word) : -1;
  if (got != state) Log::get().error("%s: line %09llx in state %d, expected %d", name, ull(line), got, state);
}

bool one_line_op(Tb& tb, const char* name, int op, uint64_t written, uint64_t first, uint64_t last,
                 const std::vector<uint64_t>& neighbours) {
  write_line(tb, 0, written);
  for (uint64_t n : neighbours) write_line(tb, 1, n);
  tb.steps(50);
  Scope scope;
  scope.first = first;
  scope.last = last;
  MaintCheck check(tb, op, name);
  check.before_start({written});
  uint64_t start = start_op(tb, op, scope);
  DoneTime done = wait_done(tb, 20000, nullptr, name);
  if (!done.seen) return false;
  int wrong = check.check_memory(start, true);
  tb.steps(64);
  wrong += check.check_tags(nullptr);
  check.release();
  for (uint64_t n : neighbours) expect_state(tb, name, n, kStateD);
  clear_status(tb);
  return wrong == 0;
}

void test_maint_range_edges(Tb& tb) {
  const char* name = "maint_range_edges";
  if (!bring_up(tb)) return;
  const uint64_t line = (0x2000000 >> 6) + 77;
  one_line_op(tb, name, kOpCleanInv, line, line, line, {line - 1, line + 1});
  one_line_op(tb, name, kOpClean, 0, 0, 0, {1, 2});
  const uint64_t top = (1ULL << (tb.build.pa_width - 6)) - 1;
  one_line_op(tb, name, kOpCleanInv, top, top, top, {top - 1});
  if (tb.build.pa_width < 40) {
    // address bits above the build's width are ignored in FIRST and LAST
    uint64_t alias = line + 5 + (5ULL << (tb.build.pa_width - 6));
    if (one_line_op(tb, name, kOpCleanInv, line + 5, alias, alias, {line + 4, line + 6})) {
      tb.cover.hit("maint.range_alias");
    }
  }

  // the whole address space
  std::vector<uint64_t> lines;
  for (int i = 0; i < 256; i++) lines.push_back((0x2000000 >> 6) + tb.rng.below(1 << 20));
  for (size_t i = 0; i < lines.size(); i++) {
    int port = static_cast<int>(i % kNumPorts);
    if (tb.client[port]->pending() >= 8) tb.drain(20000);
    tb.client[port]->push(tb.traffic.full_line(i % 3 != 0, lines[i], port));
  }
  tb.drain(50000);
  tb.steps(50);
  Scope all;
  all.first = 0;
  all.last = ~0ULL >> 6;
  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start(lines);
  uint64_t start = start_op(tb, kOpCleanInv, all);
  DoneTime done = wait_done(tb, 40000, nullptr, name);
  if (!done.seen) return;
  check.check_memory(start, true);
  tb.steps(64);
  check.check_tags(nullptr);
  check.release();
  auto occupancy = tb.recount_occupancy();
  for (int part = 0; part < kNumParts; part++) {
    if (occupancy[part] != 0) Log::get().error("%s: %u lines of partition %d left after CLEAN_INV of everything", name,
                                               occupancy[part], part);
  }
  compare_recount(tb, name);
  read_back(tb, lines, lines.size());
}

// HOST RE-REQUESTS
// Agent 0 asks for each line of its group again as soon as the walker's BISnpInv has taken it away, while CLEAN_INV
// runs over the range. Each set then costs the walker at most two revisits besides its waits for the back-invalidate
// and for one grant of the line again, so DONE comes within the bound of the specification. Lines that agent 1 holds
// and does not ask for again leave the cache as usual.
void test_maint_rerequest_bound(Tb& tb) {
  const char* name = "maint_rerequest_bound";
  if (!bring_up(tb) || !link_up(tb)) return;
  for (int a = 0; a < kNumAgents; a++) tb.apb_write(static_cast<uint16_t>(IA_LLC_AGENT_PART_OFFSET(a)), kPartHost);
  const uint64_t base = 0x4800000 >> 6;
  const int kAsked = 12;
  const int kLines = 16;
  std::vector<uint64_t> lines = lines_of(base, base + kLines - 1);

  // a host round trip: RdShared of a resident clean line until the agent holds it
  const uint64_t probe = base + 4096;
  read_line(tb, 0, probe);
  tb.drain(20000);
  uint64_t asked = tb.cycle;
  tb.host.read_shared(2, probe);
  while (!tb.stop && tb.host.state(2, probe) != HostState::kS && tb.cycle - asked < 5000) tb.step();
  const uint64_t round_trip = tb.cycle - asked;
  if (!host_settle(tb, 20000)) return;

  for (int i = 0; i < kLines; i++) {
    uint64_t line = lines[static_cast<size_t>(i)];
    int agent = i < kAsked ? 0 : 1;
    if (i % 3 == 0) {
      tb.host.read_own(agent, line);
      if (!host_settle(tb, 20000)) return;
      tb.host.store(agent, (line << 6) + static_cast<uint64_t>(i), static_cast<uint8_t>(0x40 + i));
    } else {
      if (i % 3 == 1) {
        write_line(tb, 1, line);
      } else {
        read_line(tb, 1, line);
      }
      tb.drain(20000);
      tb.host.read_shared(agent, line);
    }
  }
  if (!host_settle(tb, 20000)) return;

  std::array<int, kNumSlices> per_slice{};
  for (int i = 0; i < kLines; i++) per_slice[static_cast<size_t>(slice_of(lines[static_cast<size_t>(i)]))]++;
  const int busiest = *std::max_element(per_slice.begin(), per_slice.end());
  const uint64_t mem_latency = static_cast<uint64_t>(tb.mem[0]->latency);
  // two revisits a line, waits for the snoop, the grant and its GOAck, and the drain of a write-back
  const uint64_t revisit = kWalkShare + 11;
  const uint64_t bound =
      walk_bound(tb) + static_cast<uint64_t>(busiest) * (2 * revisit + 3 * round_trip) + 2 * mem_latency;

  MaintCheck check(tb, kOpCleanInv, name);
  check.before_start(lines);
  Scope scope;
  scope.first = base;
  scope.last = base + kLines - 1;
  std::vector<int> again(kAsked, 0);
  auto ask_again = [&]() {
    for (int i = 0; i < kAsked; i++) {
      uint64_t line = lines[static_cast<size_t>(i)];
      if (tb.host.state(0, line) == HostState::kI && !tb.host.busy(0, line)) {
        if (tb.host.read_shared(0, line)) again[static_cast<size_t>(i)]++;
      }
    }
  };
  uint64_t start = start_op(tb, kOpCleanInv, scope);
  const uint64_t begin = start + 3;
  DoneTime done = wait_done(tb, 8 * bound + 20000, ask_again, name);
  if (!done.seen) return;
  uint64_t low = done.not_before > begin ? done.not_before - begin : 0;
  std::printf("%s: CLEAN_INV over %d lines (%d asked for again, up to %d in a slice) done between %llu and %llu cycles "
              "after its start, bound %llu with a host round trip of %llu cycles\n",
              name, kLines, kAsked, busiest, ull(low), ull(done.at - begin), ull(bound), ull(round_trip));
  if (low > bound) {
    Log::get().error("%s: the operation took at least %llu cycles, more than %llu", name, ull(low), ull(bound));
  }
  int asked_lines = 0;
  for (int n : again) asked_lines += n > 0;
  if (asked_lines != kAsked) {
    Log::get().error("%s: invalid load, only %d of %d lines were back-invalidated and asked for again", name,
                     asked_lines, kAsked);
  }
  check.check_memory(start, true);
  if (!host_settle(tb, 20000)) return;
  std::unordered_set<uint64_t> kept(lines.begin(), lines.begin() + kAsked);
  check.check_tags([&](uint64_t line) { return kept.count(line) > 0; });
  check.release();
  clear_status(tb);
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  tb.cover.hit("maint.rerequest_bound");
  read_back(tb, lines, lines.size());
  compare_recount(tb, name);
}

}  // namespace

const TestTable kMaintTests = {
    {"maint_clean_range", test_maint_clean_range},
    {"maint_inval_range", test_maint_inval_range},
    {"maint_clean_inv_range", test_maint_clean_inv_range},
    {"maint_clean_part", test_maint_clean_part},
    {"maint_inval_part", test_maint_inval_part},
    {"maint_clean_inv_part", test_maint_clean_inv_part},
    {"maint_stash_flush", test_maint_stash_flush},
    {"maint_host", test_maint_host},
    {"maint_drain_aw", test_maint_drain_aw},
    {"maint_drain_b", test_maint_drain_b},
    {"maint_drain_multi", test_maint_drain_multi},
    {"maint_clean_rdown_after_walk", test_maint_clean_rdown_after_walk},
    {"maint_refuse", test_maint_refuse},
    {"maint_status_irq", test_maint_status_irq},
    {"maint_idle_bound", test_maint_idle_bound},
    {"maint_saturated", test_maint_saturated},
    {"maint_saturated_writes", test_maint_saturated_writes},
    {"maint_reset_mid", test_maint_reset_mid},
    {"maint_reset_start", test_maint_reset_start},
    {"maint_range_edges", test_maint_range_edges},
    {"maint_rerequest_bound", test_maint_rerequest_bound},
};

}  // namespace ia
