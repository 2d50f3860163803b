#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "host_checks.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"

namespace ia {
namespace {

constexpr uint64_t kLinkLimit = 2000;
constexpr uint64_t kHostDrain = 60000;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// LINK AND DRAIN
bool gap_host_up(Tb& tb) {
  attach_host_checks(tb);
  if (!bring_up(tb)) return false;
  uint64_t start = tb.cycle;
  while (!tb.stop && !tb.host.credits_full() && tb.cycle - start < kLinkLimit) tb.step();
  if (!tb.host.link_up() || !tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("host link or its initial credits not up %llu cycles after the client ports", ull(kLinkLimit));
    tb.stop = true;
    return false;
  }
  return true;
}

bool gap_drain(Tb& tb) {
  uint64_t start = tb.cycle;
  while (!tb.stop && !(tb.idle() && tb.host.idle())) {
    tb.step();
    if (tb.cycle - start > kHostDrain) {
      tb.host.describe(stdout);
      tb.host.check_stalled(tb.cycle, 0);
      Log::get().error("host traffic still outstanding %llu cycles after the last request", ull(kHostDrain));
      tb.stop = true;
    }
  }
  tb.steps(40);
  return !tb.stop;
}

// Agent copies, single writer, tag recount and every credit back with its owner.
void gap_quiet(Tb& tb, const char* when) {
  if (tb.stop) return;
  tb.host.check_single_writer();
  tb.host.check_copies(tb.cycle);
  compare_recount(tb, when);
  if (!tb.host.credits_full()) {
    tb.host.describe(stdout);
    Log::get().error("%s: the host credits of both directions are not all back", when);
  }
}

void gap_errors(Tb& tb, const char* when, uint32_t proto, uint32_t orphan) {
  uint32_t got_proto = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  uint32_t got_orphan = err_count(tb, IA_LLC_ERR_ORPHAN_WB);
  if (got_proto != proto || got_orphan != orphan) {
    Log::get().error("%s: ErrHostProto %u and ErrOrphanWb %u logged, expected %u and %u", when, got_proto, got_orphan,
                     proto, orphan);
  }
}

// Leaves the line as the only usable way of its set. The other entries are disabled by double-bit tag errors, one at
// a time, each found by a hit in the set.
bool gap_only_way(Tb& tb, uint64_t line) {
  auto [slice, set] = slice_set(tb, line);
  auto fillers = set_lines(tb, slice, set, kNumWays + 1, 0x1E000);
  read_line(tb, 1, line);
  for (uint64_t f : fillers) {
    if (f != line) read_line(tb, 2, f);
  }
  read_line(tb, 1, line);
  tb.steps(100);
  auto row = tb.tag_row(slice, set);
  int keep = tb.find_way(line);
  if (keep < 0) {
    Log::get().error("only-way setup: line %09llx is not resident", ull(line));
    return false;
  }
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
    Log::get().error("only-way setup: %d usable ways in the set of line %09llx", usable, ull(line));
    return false;
  }
  return true;
}

// UNEXPECTED MESSAGES
// Forwards with data that no back-invalidate asked for, clean writebacks of lines that are not resident or not held,
// and HRSP and HDAT traffic while the link level is low.
void test_cov_host_messages(Tb& tb) {
  // response channel traffic before the link rises
  tb.link_offset = 1000000;
  if (!bring_up(tb)) return;
  tb.steps(100);
  clear_error_log(tb);
  HostPinsOut pins;
  pins.hrsp_valid = true;
  pins.hrsp = {2, kRspIFwdM, 0x3200000 >> 6};
  tb.host.force_pins(pins);
  HostPinsOut beat;
  beat.hdat_valid = true;
  beat.hdat.agent = 2;
  beat.hdat.line = 0x3200000 >> 6;
  tb.host.force_pins(beat);
  tb.steps(20);
  uint32_t low = err_count(tb, IA_LLC_ERR_HOST_PROTO);
  if (low != 2) Log::get().error("ErrHostProto %u after an HRSP message and an HDAT beat while the level was low", low);

  tb.link_offset = 0;
  if (!gap_host_up(tb)) return;
  clear_error_log(tb);
  const uint64_t base = 0x3300000 >> 6;
  uint32_t proto = 0, orphan = 0;
  std::array<uint8_t, kLineBytes> junk{};
  junk.fill(0xA5);

  // RspIFwdM of a resident line with no back-invalidate outstanding, its data dropped
  read_line(tb, 0, base);
  tb.host.send_raw_response(1, kRspIFwdM, base, &junk);
  gap_drain(tb);
  gap_errors(tb, "RspIFwdM with no back-invalidate", ++proto, orphan);
  read_line(tb, 1, base);

  // RspSFwdM of a line an agent holds in S, with no back-invalidate outstanding
  tb.host.read_shared(3, base + 1);
  gap_drain(tb);
  tb.host.send_raw_response(3, kRspSFwdM, base + 1, &junk);
  gap_drain(tb);
  gap_errors(tb, "RspSFwdM with no back-invalidate", ++proto, orphan);
  if (tb.host.state(3, base + 1) != HostState::kS) Log::get().error("agent 3 lost its S copy of the line");
  read_line(tb, 2, base + 1);

  // RspIFwdM of a line that is not resident
  tb.host.send_raw_response(4, kRspIFwdM, base + 2, &junk);
  gap_drain(tb);
  gap_errors(tb, "RspIFwdM of a line not resident", ++proto, orphan);
  read_line(tb, 3, base + 2);

  // CleanEvict of a line neither resident nor held is an orphan
  tb.host.send_raw_writeback(5, kCleanEvict, base + 3, nullptr);
  gap_drain(tb);
  gap_errors(tb, "orphan CleanEvict", proto, ++orphan);
  read_line(tb, 4, base + 3);

  // CleanEvict of a resident line from an agent that is not a sharer
  read_line(tb, 5, base + 4);
  tb.host.send_raw_writeback(6, kCleanEvict, base + 4, nullptr);
  gap_drain(tb);
  gap_errors(tb, "CleanEvict of a line the agent does not hold", ++proto, orphan);

  // writebacks of a line two agents share, a CleanEvict from a third agent and a DirtyEvict from a fourth
  tb.host.read_shared(0, base + 5);
  tb.host.read_shared(1, base + 5);
  gap_drain(tb);
  tb.host.send_raw_writeback(7, kCleanEvict, base + 5, nullptr);
  gap_drain(tb);
  gap_errors(tb, "CleanEvict of a held line from an agent that is not a sharer", ++proto, orphan);
  tb.host.send_raw_writeback(2, kDirtyEvict, base + 5, &junk);
  gap_drain(tb);
  gap_errors(tb, "DirtyEvict of a shared line from an agent that is not a sharer", ++proto, orphan);
  if (tb.host.state(0, base + 5) != HostState::kS || tb.host.state(1, base + 5) != HostState::kS) {
    Log::get().error("the sharers of line %09llx lost their copies", ull(base + 5));
  }
  read_line(tb, 6, base + 5);
  read_line(tb, 7, base + 4);

  if (tb.host.writebacks_done != 4) {
    Log::get().error("%llu WbCmp for the four unexpected writebacks", ull(tb.host.writebacks_done));
  }
  gap_quiet(tb, "cov_host_messages");
}

// CLEAN WRITEBACK ABSORBED BY AN EVICTION
// A CleanEvict sent a few cycles around the client miss that chooses its line as the victim, over a sweep of offsets,
// with the line held in E and in S.
void test_cov_clean_wb_evicted(Tb& tb) {
  if (!gap_host_up(tb)) return;
  const uint64_t set = 27;
  int round = 0;
  for (int shared = 0; shared < 2 && !tb.stop; shared++) {
    for (int offset = -2; offset <= 6 && !tb.stop; offset++, round++) {
      uint64_t held = la_of(0x600 + 2 * static_cast<uint64_t>(round), set, 1, tb.build.set_bits());
      uint64_t miss = la_of(0x601 + 2 * static_cast<uint64_t>(round), set, 1, tb.build.set_bits());
      if (!gap_host_up(tb) || !gap_only_way(tb, held)) return;
      int agent = round % kNumAgents;
      if (shared) {
        tb.host.read_shared(agent, held);
      } else {
        tb.host.read_own(agent, held);
      }
      gap_drain(tb);
      uint64_t writebacks = tb.host.writebacks_done;
      for (int t = -2; t <= 6 && !tb.stop; t++) {
        if (t == 0) tb.client[4]->push(tb.traffic.full_line(false, miss, 3));
        if (t == offset && !tb.host.evict(agent, held)) {
          Log::get().error("agent %d could not evict line %09llx", agent, ull(held));
        }
        tb.step();
      }
      gap_drain(tb);
      gap_errors(tb, "cov_clean_wb_evicted", 0, 0);
      if (tb.host.writebacks_done != writebacks + 1) Log::get().error("the CleanEvict got no WbCmp");
      if (tb.host.state(agent, held) != HostState::kI) Log::get().error("agent %d still holds the victim", agent);
      read_line(tb, 5, held);
      gap_quiet(tb, "cov_clean_wb_evicted");
    }
  }
}

// LOCKED LINES
// A back-invalidate held in the link keeps a line locked while a client read of it, a miss that must evict it and a
// host request for it arrive.
void test_cov_locked_line(Tb& tb) {
  const uint64_t set = 41;
  for (int round = 0; round < 4 && !tb.stop; round++) {
    uint64_t line = la_of(0x800 + 2 * static_cast<uint64_t>(round), set, 2, tb.build.set_bits());
    uint64_t miss = la_of(0x801 + 2 * static_cast<uint64_t>(round), set, 2, tb.build.set_bits());
    if (!gap_host_up(tb) || !gap_only_way(tb, line)) return;
    int agent = 1 + round;
    bool modified = round & 1;
    tb.host.read_own(agent, line);
    gap_drain(tb);
    if (modified) tb.host.store_line(agent, line);
    tb.host.hold_delivery[agent] = true;

    // the client write sends BISnpInv, which waits in the link
    tb.client[0]->push(tb.traffic.full_line(true, line, 1));
    tb.steps(60);
    tb.client[4]->push(tb.traffic.full_line(false, line, 2));
    tb.steps(20);
    tb.client[5]->push(tb.traffic.full_line(false, miss, 2));
    tb.steps(20);
    if (round >= 2) tb.host.read_shared(0, line);
    tb.steps(300);
    std::printf("cov_locked_line: round %d, the read of the locked line is %s after 300 cycles\n", round,
                tb.client[4]->pending() ? "waiting" : "done");
    tb.host.hold_delivery[agent] = false;
    gap_drain(tb);
    if (tb.host.state(agent, line) != HostState::kI) {
      Log::get().error("agent %d still holds line %09llx after the client write", agent, ull(line));
    }
    gap_errors(tb, "cov_locked_line", 0, 0);
    read_line(tb, 6, line);
    read_line(tb, 7, miss);
    gap_quiet(tb, "cov_locked_line");
  }
}

// HOST-HELD VICTIMS WITH NO HOST RESOURCES
// Every way of a few sets is held by agents, the agents' back-invalidates wait in the link, and client misses to
// those sets keep choosing host-held victims after the block's DBI credits are gone.
void test_cov_victims_no_credit(Tb& tb) {
  if (!gap_host_up(tb)) return;
  const int kSets = 6;
  std::vector<uint64_t> held, misses;
  for (int k = 0; k < kSets; k++) {
    uint64_t set = static_cast<uint64_t>(60 + 7 * k);
    int slice = k % kNumSlices;
    for (uint64_t l : set_lines(tb, slice, set, kNumWays, 0x900)) held.push_back(l);
    for (uint64_t l : set_lines(tb, slice, set, 3, 0xA00)) misses.push_back(l);
  }
  for (size_t n = 0; n < held.size(); n++) {
    int agent = static_cast<int>(n % kNumAgents);
    if (n % 3 == 0) {
      tb.host.read_own(agent, held[n]);
    } else {
      tb.host.read_shared(agent, held[n]);
    }
    if (n % 16 == 15) gap_drain(tb);
  }
  gap_drain(tb);
  for (size_t n = 0; n < held.size(); n += 3) {
    if (tb.host.state(static_cast<int>(n % kNumAgents), held[n]) == HostState::kE) {
      tb.host.store_line(static_cast<int>(n % kNumAgents), held[n]);
    }
  }
  for (int a = 0; a < kNumAgents; a++) tb.host.hold_delivery[a] = true;

  for (size_t n = 0; n < misses.size(); n++) {
    tb.client[n % kNumPorts]->push(tb.traffic.full_line(n % 2 == 0, misses[n], static_cast<int>(n % 4)));
  }
  tb.steps(800);
  // The specification bounds the DBI credits the block may use, not the number it must use, so this is reported only.
  std::printf("cov_victims_no_credit: %d DBI credits left at the block while %zu misses wait\n",
              tb.host.dbi_credits_at_block(), misses.size());
  for (int a = 0; a < kNumAgents; a++) tb.host.hold_delivery[a] = false;
  gap_drain(tb);
  gap_errors(tb, "cov_victims_no_credit", 0, 0);
  for (uint64_t l : misses) read_line(tb, 2, l);
  for (size_t n = 0; n < held.size(); n += 5) read_line(tb, 3, held[n]);
  gap_quiet(tb, "cov_victims_no_credit");
}

// TAG ENTRY LOST WHILE SNOOPED
// A client write sends BISnpInv to the owner of a dirty line, and the answer waits in the link while the line's tag
// entry takes a double-bit error. In round 1 another agent asks for the line before the answer. The forwarded data
// must reach memory, and nothing may be logged as a host error.
void test_cov_tag_lost_snooped(Tb& tb) {
  for (int round = 0; round < 2 && !tb.stop; round++) {
    if (!gap_host_up(tb)) return;
    clear_error_log(tb);
    const uint64_t line = la_of(0x1250 + static_cast<uint64_t>(round), 52, 3, tb.build.set_bits());
    auto [slice, set] = slice_set(tb, line);
    uint64_t neighbour = set_lines(tb, slice, set, 1, 0x1320)[0];
    read_line(tb, 2, neighbour);
    tb.host.read_own(0, line);
    gap_drain(tb);
    tb.host.store_line(0, line);
    int way = tb.find_way(line);
    if (way < 0) {
      Log::get().error("line %09llx held in M is not resident", ull(line));
      return;
    }
    tb.host.hold_delivery[0] = true;
    tb.client[1]->push(tb.traffic.full_line(true, line, 1));
    tb.steps(100);
    if (!tb.host.bi_outstanding(0, line)) Log::get().error("the client write sent agent 0 no back-invalidate");

    // The entry is destroyed while the back-invalidate is outstanding, and a hit in the set finds it. The client
    // write waits for the answer, so the block is not drained here.
    host_checks_forget(line);
    tb.tag_flip(slice, set, way, 22);
    tb.tag_flip(slice, set, way, 30);
    tb.client[2]->push(tb.traffic.full_line(false, neighbour, 2));
    tb.steps(200);
    if (err_count(tb, IA_LLC_ERR_TAG_UNCORR) != 1) Log::get().error("no ErrTagUncorr for the damaged entry");
    if (round == 1) {
      tb.host.read_shared(1, line);
      tb.steps(100);
    }
    tb.host.hold_delivery[0] = false;
    gap_drain(tb);
    gap_errors(tb, "cov_tag_lost_snooped", 0, 0);
    if (tb.host.state(0, line) != HostState::kI) Log::get().error("agent 0 still holds line %09llx", ull(line));

    // clear the set's listing, then read the line again
    tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
    tb.steps(10);
    read_line(tb, 3, line);
    gap_quiet(tb, "cov_tag_lost_snooped");
  }
}

// REQUEST WHOSE SNOOPED LINE IS LOST
// Agent 1 asks for a line that agent 0 owns, clean in round 0 and dirty in round 1, so the block snoops agent 0 for
// the request. The answer waits in the link while the line's tag entry takes a double-bit error. The request must
// still be granted, with the poisoned data of a miss in a listed set, and only the tag error may be logged.
void test_cov_request_lost_snooped(Tb& tb) {
  for (int round = 0; round < 2 && !tb.stop; round++) {
    if (!gap_host_up(tb)) return;
    clear_error_log(tb);
    const uint64_t line = la_of(0x1270 + static_cast<uint64_t>(round), 54, 1, tb.build.set_bits());
    auto [slice, set] = slice_set(tb, line);
    uint64_t neighbour = set_lines(tb, slice, set, 1, 0x1340)[0];
    read_line(tb, 2, neighbour);
    tb.host.read_own(0, line);
    gap_drain(tb);
    if (round == 1) tb.host.store_line(0, line);
    int way = tb.find_way(line);
    if (way < 0) {
      Log::get().error("line %09llx owned by agent 0 is not resident", ull(line));
      return;
    }
    tb.host.hold_delivery[0] = true;
    tb.host.read_shared(1, line);
    tb.steps(100);
    if (!tb.host.bi_outstanding(0, line)) Log::get().error("the request of agent 1 sent agent 0 no back-invalidate");

    // destroy the entry while the snoop is outstanding, found by a hit in the set
    host_checks_forget(line);
    tb.tag_flip(slice, set, way, 22);
    tb.tag_flip(slice, set, way, 30);
    tb.client[2]->push(tb.traffic.full_line(false, neighbour, 2));
    tb.steps(200);
    if (err_count(tb, IA_LLC_ERR_TAG_UNCORR) != 1) Log::get().error("no ErrTagUncorr for the damaged entry");

    // The set is now listed, so the request allocates the line again filled with poison, and the line stays
    // poisoned after the table is cleared.
    tb.golden.poison_half(line << 6, 0, true, tb.cycle);
    tb.golden.poison_half(line << 6, 1, true, tb.cycle);
    tb.host.hold_delivery[0] = false;
    gap_drain(tb);
    gap_errors(tb, "cov_request_lost_snooped", 0, 0);
    if (tb.host.state(1, line) == HostState::kI) {
      Log::get().error("round %d: agent 1 was not granted line %09llx", round, ull(line));
    }
    if (tb.host.state(0, line) == HostState::kM || tb.host.state(0, line) == HostState::kE) {
      Log::get().error("round %d: agent 0 still owns line %09llx", round, ull(line));
    }

    // Forwarded data goes to memory and leaves the poisoned copy in the cache as it is.
    tb.golden.poison_half(line << 6, 0, true, tb.cycle);
    tb.golden.poison_half(line << 6, 1, true, tb.cycle);
    tb.apb_write(IA_LLC_ERRSET_CLEAR_OFFSET, 1);
    tb.steps(10);
    read_line(tb, 3, line);
    gap_quiet(tb, "cov_request_lost_snooped");
  }
}

// ERROR LOG CLEARS UNDER A STREAM OF EVENTS
// Every memory write answers SLVERR, and write misses over more lines than the cache holds evict a dirty line with
// nearly every write. Software clears the status bit, the capture and the count of ErrMemWrite over and over while
// the events stream in, so clears meet events. The last count clear falls well before the end of the traffic, and
// the count afterwards must equal the errors the memory models answered after it. The window around the clear allows
// for the time from a B response to the log.
constexpr uint64_t kLogLatency = 20;  // cycles allowed from the last W beat of a memory write to the logged event

void test_cov_errlog_clears(Tb& tb) {
  if (!bring_up(tb)) return;
  clear_error_log(tb);
  // The memory models count an error at the last W beat, so B follows at once to keep that count close to the log.
  for (auto& m : tb.mem) {
    m->p_write_error = 1.0;
    m->write_latency = 0;
  }
  std::vector<uint64_t> errors_at;  // memory write errors answered up to each cycle
  const uint64_t start = tb.cycle;
  tb.cycle_hook = [&errors_at, start](Tb& t) {
    uint64_t sum = 0;
    for (auto& m : t.mem) sum += m->write_errors;
    if (t.cycle >= start) {
      errors_at.resize(t.cycle - start + 1, sum);
      errors_at.back() = sum;
    }
  };
  auto errors_by = [&](uint64_t cycle) {
    if (errors_at.empty()) return uint64_t{0};
    uint64_t k = cycle < start ? 0 : std::min<uint64_t>(cycle - start, errors_at.size() - 1);
    return errors_at[k];
  };

  const uint64_t base = 0x4000000 >> 6;
  const uint64_t kLines = 30000;
  const uint64_t kClearUntil = 26000;
  const uint32_t bit = 1U << IA_LLC_ERR_MEM_WRITE;
  const uint16_t count_reg = static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(IA_LLC_ERR_MEM_WRITE));
  uint64_t issued = 0, clears = 0, last_clear_begin = 0, last_clear_end = 0;
  while (!tb.stop && issued < kLines) {
    for (auto& c : tb.client) {
      while (issued < kLines && c->pending() < 16) {
        c->push(tb.traffic.full_line(true, base + issued, static_cast<int>(issued & 3)));
        issued++;
      }
    }
    if (issued < kClearUntil && errors_by(tb.cycle) > 100) {
      tb.apb_write(IA_LLC_ERR_STATUS_OFFSET, bit);
      tb.apb_write(IA_LLC_ERR_CAPTURE_OFFSET, IA_LLC_ERR_CAPTURE_VALID_MASK);
      last_clear_begin = tb.cycle;
      tb.apb_write(count_reg, 0);
      last_clear_end = tb.cycle;
      clears++;
    } else {
      tb.step();
    }
  }
  tb.drain(100000);
  tb.steps(200);
  tb.cycle_hook = nullptr;
  for (auto& m : tb.mem) m->p_write_error = 0.0;
  if (tb.stop) return;

  uint64_t total = errors_by(tb.cycle);
  uint64_t after_most = total - errors_by(last_clear_begin > kLogLatency ? last_clear_begin - kLogLatency : 0);
  uint64_t after_least = total - errors_by(last_clear_end + kLogLatency);
  uint32_t status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET);
  uint32_t count = tb.apb_read(count_reg);
  Capture capture = read_capture(tb);
  std::printf("cov_errlog_clears: %llu clears of status, capture and count among %llu memory write errors, count %u "
              "after the last clear, %llu to %llu errors answered after it\n",
              ull(clears), ull(total), count, ull(after_least), ull(after_most));
  if (clears < 100) Log::get().error("only %llu clears met the stream of events", ull(clears));
  if (after_least < 1000) Log::get().error("only %llu events followed the last clear", ull(after_least));
  if (!(status & bit)) Log::get().error("ERR_STATUS.MEM_WRITE clear after %llu later events", ull(after_least));
  if (count < after_least || count > after_most) {
    Log::get().error("ERR_COUNT of ErrMemWrite is %u, expected %llu to %llu", count, ull(after_least), ull(after_most));
  }
  if (!capture.valid || capture.kind != IA_LLC_ERR_MEM_WRITE) {
    Log::get().error("ERR_CAPTURE valid %d kind %u after the last clear, expected an ErrMemWrite", capture.valid,
                     capture.kind);
  }
  if ((status & IA_LLC_ERR_KIND_MASK & ~bit) != 0) Log::get().error("ERR_STATUS %08x shows other kinds", status);
}

const TestTable kTests = {
    {"cov_host_messages", test_cov_host_messages},
    {"cov_clean_wb_evicted", test_cov_clean_wb_evicted},
    {"cov_locked_line", test_cov_locked_line},
    {"cov_victims_no_credit", test_cov_victims_no_credit},
    {"cov_tag_lost_snooped", test_cov_tag_lost_snooped},
    {"cov_request_lost_snooped", test_cov_request_lost_snooped},
    {"cov_errlog_clears", test_cov_errlog_clears},
};

}  // namespace
}  // namespace ia
