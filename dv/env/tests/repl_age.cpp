#include <algorithm>
#include <array>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "ia_llc_regs.h"
#include "ia_part_model.h"
#include "ia_part_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

int direct(int part) { return (1 << kUserDirectBit) | part; }

constexpr uint64_t kSpareBit = 1;

// REFERENCE OF ONE SET
// Line, partition, re-reference value, spare bit and host hold of every way, by the rules of Replacement and of
// Partitions and quotas. An invalid way keeps the value of the line it last held, and every way is at 0 after
// reset. Every way is usable, because the tests drive one access at a time.
struct WayRef {
  bool valid = false;
  uint64_t line = 0;
  int part = 0;
  int rrpv = 0;
  bool spare = false;
  bool held = false;
  bool dirty = false;
};

class SetRef {
 public:
  std::array<WayRef, kNumWays> ways{};
  std::array<bool, kNumParts> at_max{};
  std::array<bool, kNumParts> protect{};
  int agings = 0;  // allocations that aged the set

  int way_of(uint64_t line) const {
    for (int w = 0; w < kNumWays; w++) {
      if (ways[static_cast<size_t>(w)].valid && ways[static_cast<size_t>(w)].line == line) return w;
    }
    return -1;
  }

  // A miss of partition part that allocates. Returns the victim way and its old contents, or -1 when no way is
  // eligible.
  int allocate(uint64_t line, int part, int insert, bool spare, bool held, WayRef* old) {
    int best = -1;
    std::array<int, 3> best_key{};
    for (int w = 0; w < kNumWays; w++) {
      const WayRef& way = ways[static_cast<size_t>(w)];
      if (!eligible(way, part)) continue;
      int rank = !way.valid ? 1 : (at_max[static_cast<size_t>(way.part)] ? 2 : 3);
      std::array<int, 3> key = {rank, way.held ? 1 : 0, 3 - way.rrpv};
      if (best < 0 || key < best_key) {
        best = w;
        best_key = key;
      }
    }
    if (best < 0) return -1;

    // ageing of the candidates, the eligible ways that hold a line
    if (ways[static_cast<size_t>(best)].valid) {
      int top = 0;
      for (const WayRef& way : ways) {
        if (way.valid && eligible(way, part)) top = std::max(top, way.rrpv);
      }
      if (top < 3) {
        agings++;
        for (WayRef& way : ways) {
          if (way.valid && eligible(way, part)) way.rrpv += 3 - top;
        }
      }
    }
    if (old) *old = ways[static_cast<size_t>(best)];
    // a host fill is clean, client writes and stashes leave the line dirty
    ways[static_cast<size_t>(best)] = {true, line, part, insert, spare, held, !held};
    return best;
  }

  // A client read that hits. The first read of a stashed line ages it to 3 and can move it to the reader.
  void read_hit(uint64_t line, int part) {
    WayRef& way = ways[static_cast<size_t>(way_of(line))];
    if (way.spare) {
      way.spare = false;
      way.rrpv = 3;
      if (way.part != part && !at_max[static_cast<size_t>(part)] && !protect[static_cast<size_t>(way.part)]) {
        way.part = part;
      }
    } else {
      way.rrpv = 0;
    }
  }

  void invalidate(uint64_t line) {
    WayRef& way = ways[static_cast<size_t>(way_of(line))];
    way.valid = false;
    way.held = false;
    way.spare = false;
  }

 private:
  bool eligible(const WayRef& way, int part) const {
    bool below = !at_max[static_cast<size_t>(part)];
    if (!way.valid) return below;
    return way.part == part || (below && !protect[static_cast<size_t>(way.part)]);
  }
};

// BENCH
// Drives one access at a time into one set of one slice, keeps the reference in step, and checks the tag row by
// backdoor and the lines written to memory after every step.
class AgeBench {
 public:
  AgeBench(Tb& tb, const char* name) : tb_(tb), name_(name) {
    slice_ = static_cast<int>(tb.rng.below(kNumSlices));
    set_ = tb.rng.below(static_cast<uint64_t>(tb.build.sets_per_slice));
    first_tag_ = 0x100 + tb.rng.below(0x4000);
    std::printf("%s: slice %d set %llu, first tag %05llx\n", name, slice_, ull(set_), ull(first_tag_));
    tb.store.on_commit = [this](uint64_t addr, const Golden::BaseLine&) { written_.insert(addr); };
  }
  ~AgeBench() { tb_.store.on_commit = nullptr; }

  std::vector<uint64_t> lines(int count) {
    auto result = set_lines(tb_, slice_, set_, count, first_tag_ + next_tag_);
    next_tag_ += static_cast<uint64_t>(count);
    return result;
  }

  // CLIENT ACCESSES
  void write(uint64_t line, int part, int port = 5) {
    int hit = ref.way_of(line);
    tb_.client[port]->push(tb_.traffic.full_line(true, line, 3, direct(part)));
    settle();
    if (hit >= 0) {
      WayRef& way = ref.ways[static_cast<size_t>(hit)];
      way.rrpv = 0;
      way.spare = false;
      way.dirty = true;
      expect_written({});
      return;
    }
    WayRef old;
    int victim = ref.allocate(line, part, 2, false, false, &old);
    expect_victim(line, victim, old);
  }

  void stash(uint64_t line, int part) {
    tb_.client[0]->push(tb_.traffic.full_line(true, line, 1, (1 << kUserStashBit) | direct(part)));
    settle();
    WayRef old;
    int victim = ref.allocate(line, part, 1, true, false, &old);
    expect_victim(line, victim, old);
  }

  void read(uint64_t line, int part, int port) {
    tb_.client[port]->push(tb_.traffic.full_line(false, line, 2, direct(part)));
    settle();
    ref.read_hit(line, part);
    expect_written({});
  }

  // HOST REQUESTS
  // A RdShared that misses allocates for the agent's partition, and its grant sets the value to 0.
  void host_read(int agent, uint64_t line, int part) {
    if (!tb_.host.read_shared(agent, line)) {
      Log::get().error("%s: the host model refused a RdShared of line %09llx by agent %d", name_, ull(line), agent);
      return;
    }
    settle();
    if (tb_.host.state(agent, line) != HostState::kS) {
      Log::get().error("%s: agent %d holds line %09llx in state %d after its RdShared, expected S", name_, agent,
                       ull(line), static_cast<int>(tb_.host.state(agent, line)));
    }
    WayRef old;
    int victim = ref.allocate(line, part, 0, false, true, &old);
    expect_victim(line, victim, old);
  }

  // MAINTENANCE
  // CLEAN_INV of a range of line addresses, which takes every line of the range out of the cache after writing its
  // dirty data to memory.
  void clean_inv(uint64_t first, uint64_t last, const std::vector<uint64_t>& leaving) {
    tb_.apb_write(IA_LLC_MAINT_FIRST_LO_OFFSET, static_cast<uint32_t>(first << 6));
    tb_.apb_write(IA_LLC_MAINT_FIRST_HI_OFFSET,
                  static_cast<uint32_t>((first << 6) >> 32) & IA_LLC_MAINT_FIRST_HI_ADDR_MASK);
    tb_.apb_write(IA_LLC_MAINT_LAST_LO_OFFSET, static_cast<uint32_t>(last << 6));
    tb_.apb_write(IA_LLC_MAINT_LAST_HI_OFFSET,
                  static_cast<uint32_t>((last << 6) >> 32) & IA_LLC_MAINT_LAST_HI_ADDR_MASK);
    tb_.apb_write(IA_LLC_MAINT_CTRL_OFFSET, IA_LLC_MAINT_OP_CLEAN_INV | IA_LLC_MAINT_CTRL_START_MASK);
    uint64_t limit = 2 * (7 * static_cast<uint64_t>(tb_.build.sets_per_slice) + 64);
    uint64_t start = tb_.cycle;
    uint32_t status = 0;
    while (!tb_.stop && !(status & IA_LLC_MAINT_STATUS_DONE_MASK)) {
      status = tb_.apb_read(IA_LLC_MAINT_STATUS_OFFSET);
      if (tb_.cycle - start > limit) {
        Log::get().error("%s: CLEAN_INV not done %llu cycles after its start (status %08x)", name_, ull(limit),
                         status);
        tb_.stop = true;
        return;
      }
    }
    tb_.apb_write(IA_LLC_MAINT_STATUS_OFFSET, IA_LLC_MAINT_STATUS_DONE_MASK);
    settle();
    std::set<uint64_t> expect;
    for (uint64_t line : leaving) {
      ref.invalidate(line);
      expect.insert(line_addr(tb_, line));
    }
    expect_written(expect);
  }

  // CHECKS
  // Every way of the row against the reference. The first message of a step gives the values of the whole row.
  bool expect_row(const char* step) {
    auto row = tb_.tag_row(slice_, set_);
    int bits = tb_.build.set_bits();
    std::string got_values, want_values;
    std::vector<std::string> details;
    for (int w = 0; w < kNumWays; w++) {
      const WayRef& want = ref.ways[static_cast<size_t>(w)];
      uint64_t word = row[static_cast<size_t>(w)];
      bool valid = entry_counts(word) && entry_state(word) != kStateP;
      uint64_t line = valid ? la_of(entry_tag(word), set_, slice_, bits) : 0;
      bool spare = (word & kSpareBit) != 0;
      bool held = entry_sharers(word) != 0;
      got_values += valid ? static_cast<char>('0' + entry_rrpv(word)) : '-';
      want_values += want.valid ? static_cast<char>('0' + want.rrpv) : '-';
      if (valid != want.valid || (valid && (line != want.line || entry_part(word) != want.part ||
                                            entry_rrpv(word) != want.rrpv || spare != want.spare ||
                                            held != want.held))) {
        char text[320];
        std::snprintf(text, sizeof(text),
                      "way %d holds line %09llx (valid %d) partition %d value %d spare %d held %d, expected line "
                      "%09llx (valid %d) partition %d value %d spare %d held %d",
                      w, ull(line), valid, entry_part(word), entry_rrpv(word), spare, held, ull(want.line), want.valid,
                      want.part, want.rrpv, want.spare, want.held);
        details.push_back(text);
      }
    }
    checks++;
    if (details.empty()) return true;
    Log::get().error("%s: %s: slice %d set %llu re-reference values of ways 0 to 15 are %s, expected %s", name_, step,
                     slice_, ull(set_), got_values.c_str(), want_values.c_str());
    for (const auto& text : details) Log::get().error("%s: %s: %s", name_, step, text.c_str());
    return false;
  }

  int slice() const { return slice_; }
  uint64_t set() const { return set_; }

  SetRef ref;
  int checks = 0;
  uint64_t write_backs = 0;  // lines written to memory and checked against the golden model

 private:
  void settle() {
    tb_.drain(20000);
    uint64_t start = tb_.cycle;
    auto quiet = [&] {
      if (!tb_.host.idle()) return false;
      for (const auto& mem : tb_.mem) {
        if (!mem->idle()) return false;
      }
      return true;
    };
    while (!tb_.stop && !quiet()) {
      tb_.step();
      if (tb_.cycle - start > 20000) {
        Log::get().error("%s: memory or host traffic still outstanding 20000 cycles after the clients were idle",
                         name_);
        tb_.stop = true;
      }
    }
    // the quota flags follow a counter change one cycle later, and tag writes wait in a buffer
    tb_.steps(40);
  }

  void expect_victim(uint64_t line, int victim, const WayRef& old) {
    if (victim < 0) {
      Log::get().error("%s: the reference has no eligible way for line %09llx", name_, ull(line));
      return;
    }
    std::set<uint64_t> expect;
    if (old.valid && old.dirty) expect.insert(line_addr(tb_, old.line));
    expect_written(expect);
  }

  // Lines written to memory since the last step, each with the data that the golden model gives it.
  void expect_written(const std::set<uint64_t>& expect) {
    if (written_ != expect) {
      std::string got, want;
      for (uint64_t addr : written_) got += " " + hex(addr >> 6);
      for (uint64_t addr : expect) want += " " + hex(addr >> 6);
      Log::get().error("%s: memory port %d wrote back lines {%s }, expected {%s }", name_, slice_, got.c_str(),
                       want.c_str());
    }
    for (uint64_t addr : written_) {
      const Golden::BaseLine& stored = tb_.store.line(addr);
      int wrong = 0;
      uint8_t first_got = 0, first_want = 0;
      int first_byte = -1;
      for (int b = 0; b < kLineBytes; b++) {
        uint8_t want = 0;
        if (!tb_.golden.check_byte(addr + static_cast<uint64_t>(b), stored.data[static_cast<size_t>(b)], tb_.cycle,
                                   tb_.cycle, &want)) {
          if (wrong++ == 0) {
            first_byte = b;
            first_got = stored.data[static_cast<size_t>(b)];
            first_want = want;
          }
        }
      }
      if (wrong > 0) {
        Log::get().error("%s: write-back of line %09llx carries %d bytes that the golden model does not give, first "
                         "byte %d is %02x, expected %02x",
                         name_, ull(addr >> 6), wrong, first_byte, first_got, first_want);
      }
      write_backs++;
    }
    written_.clear();
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof(text), "%09llx", ull(value));
    return text;
  }

  Tb& tb_;
  const char* name_;
  int slice_ = 0;
  uint64_t set_ = 0;
  uint64_t first_tag_ = 0;
  uint64_t next_tag_ = 0;
  std::set<uint64_t> written_;
};

uint32_t occupancy(Tb& tb, int part) {
  return tb.apb_read(static_cast<uint16_t>(IA_LLC_OCC_OFFSET(part))) & IA_LLC_OCC_MASK;
}

// The setup is checked before the step that relies on it, so that a wrong setup is told apart from a wrong result.
bool expect_occupancy(Tb& tb, const char* name, const char* step, int part, uint32_t lines) {
  uint32_t got = occupancy(tb, part);
  if (got == lines) return true;
  Log::get().error("%s: %s: OCC[%d] reads %u, the test needs %u", name, step, part, got, lines);
  return false;
}

void summary(const char* name, const AgeBench& bench) {
  std::printf("%s: slice %d set %llu, %d row checks, %llu write-backs checked, %d allocations aged the set\n", name,
              bench.slice(), ull(bench.set()), bench.checks, ull(bench.write_backs), bench.ref.agings);
}

// READ HEADER IN A FULL SET
// Four lines of P and eleven of Q fill the set around a stashed header H of Q. P's lines are hit to 0 and H is read
// once, which puts it at 3. With P at its maximum a miss of Q takes a way of P, the second class, while H is at 3,
// so no way ages. With P protected the next miss of Q has only Q's ways to choose from, and H, the only line at 3,
// is the victim.
void test_repl_age_header(Tb& tb) {
  const char* name = "repl_age_header";
  const int kP = 9;
  const int kQ = 10;
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 60;
  AgeBench bench(tb, name);

  // FILL
  auto p_lines = bench.lines(4);
  auto q_lines = bench.lines(11);
  uint64_t header = bench.lines(1).front();
  for (uint64_t line : p_lines) bench.write(line, kP);
  for (int n = 0; n < 10; n++) bench.write(q_lines[static_cast<size_t>(n)], kQ);
  bench.stash(header, kQ);
  bench.write(q_lines[10], kQ);
  bench.expect_row("set full");

  // HITS
  for (uint64_t line : p_lines) bench.read(line, kP, static_cast<int>(tb.rng.below(kNumPorts)));
  bench.read(header, kQ, 6);
  bench.expect_row("P hit and H read once");

  // P AT ITS MAXIMUM
  expect_occupancy(tb, name, "before P reaches its maximum", kP, 4);
  write_quota(tb, kP, 0, 4);
  tb.steps(4);
  bench.ref.at_max[kP] = true;
  int header_way = bench.ref.way_of(header);
  uint64_t taken = bench.lines(1).front();
  bench.write(taken, kQ);
  bench.expect_row("miss of Q with P at its maximum");
  if (bench.ref.way_of(p_lines[0]) >= 0 || bench.ref.way_of(header) != header_way) {
    Log::get().error("%s: the reference did not take P's first way with P at its maximum", name);
  }

  // P PROTECTED
  write_quota(tb, kP, 64, PartModel::kQuotaMaxReset);
  tb.steps(4);
  bench.ref.at_max[kP] = false;
  bench.ref.protect[kP] = true;
  expect_occupancy(tb, name, "P protected", kP, 3);
  bench.write(bench.lines(1).front(), kQ);
  bench.expect_row("miss of Q with P protected");
  if (bench.ref.way_of(header) >= 0) Log::get().error("%s: the reference did not evict H", name);
  if (bench.ref.agings != 0) Log::get().error("%s: the reference aged the set %d times", name, bench.ref.agings);
  tb.cover.hit("repl_age.header_victim");
  compare_recount(tb, name);
  summary(name, bench);
}

// VICTIM BY HOLDER
// Host agents hold six lines of the set and clients ten. All sixteen are brought to 0 and one client miss ages them
// to 3. The clients' lines are hit again, so the next miss finds host-held lines at 3 and takes the line that no
// host holds with the highest value, at 2, without ageing the others.
void test_repl_age_holder(Tb& tb) {
  const char* name = "repl_age_holder";
  const int kClient = 4;
  const int kHostPart = 0;
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 60;
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < 2000) tb.step();
  if (!tb.host.credits_full()) {
    Log::get().error("%s: host link not up with its initial credits 2000 cycles after the client ports were ready",
                     name);
    return;
  }
  AgeBench bench(tb, name);

  // FILL
  auto host_lines = bench.lines(6);
  auto client_lines = bench.lines(10);
  for (size_t n = 0; n < host_lines.size(); n++) bench.host_read(static_cast<int>(n % 4), host_lines[n], kHostPart);
  for (uint64_t line : client_lines) bench.write(line, kClient);
  bench.expect_row("set full, six lines held");
  for (uint64_t line : client_lines) bench.read(line, kClient, 7);
  bench.expect_row("every way at 0");

  // FIRST MISS, THE SET AGES
  bench.write(bench.lines(1).front(), kClient);
  bench.expect_row("first miss ages the set to 3");
  int aged = bench.ref.agings;

  // SECOND MISS, HELD LINES AT 3
  for (size_t n = 1; n < client_lines.size(); n++) bench.read(client_lines[n], kClient, 3);
  bench.expect_row("clients' lines hit again");
  bench.write(bench.lines(1).front(), kClient);
  bench.expect_row("miss takes the line no host holds");
  if (aged != 1 || bench.ref.agings != 1) {
    Log::get().error("%s: the reference aged the set %d times, the test needs one ageing at the first miss only", name,
                     bench.ref.agings);
  }
  tb.cover.hit("repl_age.holder_victim");
  compare_recount(tb, name);
  summary(name, bench);
}

// INVALID WAYS
// Eight lines at 0 and eight at 2 fill the set, each into an invalid way. CLEAN_INV takes out a line at 0 and a
// line at 2, whose ways keep those values. The next two misses take these invalid ways, the one at 2 first, and age
// nothing. A third miss finds no line at 3 and ages the whole set by one.
void test_repl_age_invalid(Tb& tb) {
  const char* name = "repl_age_invalid";
  const int kPart = 3;
  if (!bring_up(tb)) return;
  tb.keep_going = true;
  Log::get().max_print = 60;
  AgeBench bench(tb, name);

  // FILL
  auto fill = bench.lines(16);
  for (int n = 0; n < 8; n++) bench.write(fill[static_cast<size_t>(n)], kPart);
  for (int n = 0; n < 8; n++) bench.read(fill[static_cast<size_t>(n)], kPart, 2);
  bench.expect_row("half the set at 0");
  for (int n = 8; n < 16; n++) bench.write(fill[static_cast<size_t>(n)], kPart);
  bench.expect_row("set full");

  // TWO WAYS INVALID
  int low_way = bench.ref.way_of(fill[7]);
  int high_way = bench.ref.way_of(fill[8]);
  bench.clean_inv(fill[7], fill[8], {fill[7], fill[8]});
  bench.expect_row("two lines cleaned and invalidated");

  // MISSES INTO INVALID WAYS
  auto news = bench.lines(3);
  bench.write(news[0], kPart);
  bench.expect_row("first miss takes the invalid way at 2");
  if (bench.ref.way_of(news[0]) != high_way) Log::get().error("%s: the reference did not take way %d", name, high_way);
  bench.write(news[1], kPart);
  bench.expect_row("second miss takes the invalid way at 0");
  if (bench.ref.way_of(news[1]) != low_way) Log::get().error("%s: the reference did not take way %d", name, low_way);
  if (bench.ref.agings != 0) Log::get().error("%s: the reference aged the set before the set was full", name);

  // FULL SET AGES
  bench.write(news[2], kPart);
  bench.expect_row("miss in the full set ages it by one");
  if (bench.ref.agings != 1) Log::get().error("%s: the reference did not age the full set", name);
  tb.cover.hit("repl_age.invalid_ways");
  compare_recount(tb, name);
  summary(name, bench);
}

const TestTable kTests = {
    {"repl_age_header", test_repl_age_header},
    {"repl_age_holder", test_repl_age_holder},
    {"repl_age_invalid", test_repl_age_invalid},
};

}  // namespace
}  // namespace ia
