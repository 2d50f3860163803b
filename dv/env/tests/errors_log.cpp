#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vtb_top__Dpi.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"
#include "svdpi.h"

namespace ia {
namespace {

// BUFFER BACKDOOR
// Rows come back zero-extended to 512 bits. The data of a beat is found by search, so the test does not depend
// on where the buffers place their check bits, strobes or poison.
constexpr int kBufRowBits = 512;
constexpr int kPoolBanks = 4;
constexpr int kRobBanks = 4;

using BufRow = std::array<svBitVecVal, kBufRowBits / 32>;

bool buffer_scope() {
  svScope scope = svGetScopeFromName("TOP.tb_top");
  if (!scope) {
    Log::get().error("backdoor: scope TOP.tb_top not found");
    return false;
  }
  svSetScope(scope);
  return true;
}

bool row_bit(const BufRow& row, int pos) { return (row[pos / 32] >> (pos % 32)) & 1U; }

// Bit offset of the beat's 256 data bits in the row, or -1.
int find_beat(const BufRow& row, const std::array<uint8_t, kBeatBytes>& beat) {
  for (int offset = 0; offset + 256 <= kBufRowBits; offset++) {
    bool match = true;
    for (int bit = 0; bit < 256 && match; bit++) {
      bool want = (beat[bit / 8] >> (bit % 8)) & 1;
      match = row_bit(row, offset + bit) == want;
    }
    if (match) return offset;
  }
  return -1;
}

struct BufHit {
  int bank = -1;
  int row = -1;
  int offset = -1;
};

// Offset of the data in a pool row, once the first full search has found it.
int pool_data_offset = -1;

// Rows of the pool that hold the beat at the known offset, one DPI read a row.
BufHit search_pool_fast(int slice, const std::vector<std::array<uint8_t, kBeatBytes>>& beats, size_t* which) {
  if (pool_data_offset < 0 || pool_data_offset % 8 != 0 || !buffer_scope()) return BufHit();
  int rows = tb_pool_rows();
  for (int bank = 0; bank < kPoolBanks; bank++) {
    for (int row = 0; row < rows; row++) {
      BufRow value{};
      tb_pool_read(slice, bank, row, value.data());
      // DPI words are little-endian on the hosts we build on, so the row reads as bytes in bit order
      const uint8_t* bytes = reinterpret_cast<const uint8_t*>(value.data()) + pool_data_offset / 8;
      for (size_t n = 0; n < beats.size(); n++) {
        if (std::equal(beats[n].begin(), beats[n].end(), bytes)) {
          *which = n;
          return {bank, row, pool_data_offset};
        }
      }
    }
  }
  return BufHit();
}

std::vector<BufHit> search_pool_all(int slice, const std::array<uint8_t, kBeatBytes>& beat) {
  std::vector<BufHit> hits;
  if (!buffer_scope()) return hits;
  int rows = tb_pool_rows();
  for (int bank = 0; bank < kPoolBanks; bank++) {
    for (int row = 0; row < rows; row++) {
      BufRow value{};
      tb_pool_read(slice, bank, row, value.data());
      int offset = find_beat(value, beat);
      if (offset >= 0) hits.push_back({bank, row, offset});
    }
  }
  return hits;
}

BufHit search_pool(int slice, const std::array<uint8_t, kBeatBytes>& beat) {
  auto hits = search_pool_all(slice, beat);
  return hits.empty() ? BufHit() : hits.front();
}

BufHit search_rob(int port, const std::array<uint8_t, kBeatBytes>& beat) {
  BufHit hit;
  if (!buffer_scope()) return hit;
  int rows = tb_rob_rows();
  for (int bank = 0; bank < kRobBanks; bank++) {
    for (int row = 0; row < rows; row++) {
      BufRow value{};
      tb_rob_read(port, bank, row, value.data());
      int offset = find_beat(value, beat);
      if (offset >= 0) return {bank, row, offset};
    }
  }
  return hit;
}

std::array<uint8_t, kBeatBytes> beat_of(const AxiBurst& write, int beat) {
  std::array<uint8_t, kBeatBytes> data{};
  std::copy(write.wdata[beat].begin(), write.wdata[beat].end(), data.begin());
  return data;
}

// ERROR LOG
// Buffer errors have kinds of their own once the register header has them, and the reorder buffers report through
// the front end. Before that, pool errors are data errors and reorder buffer errors are not logged.
#if defined(IA_LLC_ERR_BUF_CORR)
constexpr bool kBufferKinds = true;
constexpr uint32_t kPoolCorr = IA_LLC_ERR_BUF_CORR;
constexpr uint32_t kPoolUncorr = IA_LLC_ERR_BUF_UNCORR;
#else
constexpr bool kBufferKinds = false;
constexpr uint32_t kPoolCorr = IA_LLC_ERR_DATA_CORR;
constexpr uint32_t kPoolUncorr = IA_LLC_ERR_DATA_UNCORR;
#endif

uint32_t capture_unit(Tb& tb) {
#if defined(IA_LLC_ERR_CAPTURE_UNIT_MASK)
  uint32_t value = tb.apb_read(IA_LLC_ERR_CAPTURE_OFFSET);
  return (value & IA_LLC_ERR_CAPTURE_UNIT_MASK) >> IA_LLC_ERR_CAPTURE_UNIT_SHIFT;
#else
  (void)tb;
  return 0;
#endif
}

struct LogState {
  uint32_t status;
  std::array<uint32_t, IA_LLC_ERR_KINDS> count;
};

LogState read_log(Tb& tb) {
  LogState state{};
  state.status = tb.apb_read(IA_LLC_ERR_STATUS_OFFSET) & IA_LLC_ERR_KIND_MASK;
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS; kind++) state.count[kind] = err_count(tb, kind);
  return state;
}

// Every kind other than the expected ones must stay at zero.
void expect_log(Tb& tb, const char* what, const std::array<uint32_t, IA_LLC_ERR_KINDS>& expect) {
  LogState state = read_log(tb);
  for (uint32_t kind = 1; kind < IA_LLC_ERR_KINDS; kind++) {
    bool status = (state.status >> kind) & 1U;
    if (state.count[kind] != expect[kind] || status != (expect[kind] > 0)) {
      Log::get().error("%s: kind %u counted %u with status %d, expected %u", what, kind, state.count[kind], status,
                       expect[kind]);
    }
  }
}

// LINE BUFFER POOL
// A dirty victim is held in its pool entry while the memory port refuses AW and W. The block may stage the first
// beat of a write-back ahead of the W handshake, so the error goes into the second beat, half 1, which is still at
// rest. The two bits of a double-bit error are 16 bits apart within one 64-bit word, so they stay in one code word
// also where a buffer interleaves its code words by two, four, eight or sixteen.
bool pool_case(Tb& tb, int slice, uint64_t set, bool uncorrectable) {
  const int bits = tb.build.set_bits();
  const char* what = uncorrectable ? "double-bit" : "single-bit";
  clear_error_log(tb);

  // a set of sixteen dirty lines
  std::vector<AxiBurst> writes;
  for (int way = 0; way < kNumWays; way++) {
    uint64_t line = la_of(0x300 + static_cast<uint64_t>(way), set, slice, bits);
    writes.push_back(tb.traffic.full_line(true, line, way));
    tb.client[way % 4]->push(writes.back());
  }
  tb.drain(50000);
  tb.steps(200);

  // Free pool rows keep the client data of those writes, so they are spoiled before the victim is read out. A B
  // response can come before the data leaves the pool, so this waits for an idle slice first.
  int stale = 0;
  for (const AxiBurst& write : writes) {
    for (int beat = 0; beat < 2; beat++) {
      for (const BufHit& hit : search_pool_all(slice, beat_of(write, beat))) {
        tb_pool_flip(slice, hit.bank, hit.row, hit.offset);
        stale++;
      }
    }
  }

  // The next miss evicts one of them into the pool. Once the data offset is known the pool is searched every
  // cycle, so the error goes in as soon as the victim is written there, before any read of it.
  MemModel& mem = *tb.mem[slice];
  mem.p_aw_ready = 0.0;
  mem.p_w_ready = 0.0;
  uint64_t newcomer = la_of(0x380, set, slice, bits);
  tb.client[5]->push(tb.traffic.full_line(true, newcomer, 1));
  int target_beat = uncorrectable ? 1 : 0;
  std::vector<std::array<uint8_t, kBeatBytes>> wanted;
  for (const AxiBurst& write : writes) wanted.push_back(beat_of(write, target_beat));
  int victim = -1;
  BufHit held;
  uint64_t searched = tb.cycle;
  uint64_t seen_after = 0;
  for (int n = 0; n < 300 && victim < 0 && pool_data_offset >= 0; n++) {
    tb.step();
    size_t which = 0;
    held = search_pool_fast(slice, wanted, &which);
    if (held.bank >= 0) {
      victim = static_cast<int>(which);
      seen_after = tb.cycle - searched;
    }
  }
  if (victim < 0) {
    mem.p_aw_ready = mem.p_w_ready = 1.0;
    tb.drain(50000);
    Log::get().error("pool case slice %d set %llu: no victim of the set found in the line buffer pool", slice,
                     static_cast<unsigned long long>(set));
    return false;
  }
  uint64_t line = writes[victim].addr >> 6;
  uint64_t addr = line_addr(tb, line);

  tb_pool_flip(slice, held.bank, held.row, held.offset + 64 + 3);
  if (uncorrectable) {
    tb_pool_flip(slice, held.bank, held.row, held.offset + 64 + 19);
    tb.golden.poison_half(addr, target_beat, true, tb.cycle);
  }
  tb.cover.hit(uncorrectable ? "error.pool_uncorr" : "error.pool_corr");

  mem.p_aw_ready = mem.p_w_ready = 1.0;
  uint32_t writes_before = tb.store.line(addr).writes;
  tb.drain(50000);
  for (int n = 0; n < 2000 && !mem.idle(); n++) tb.step();
  tb.steps(20);

  const Golden::BaseLine& stored = tb.store.line(addr);
  if (stored.writes == writes_before) {
    Log::get().error("pool case slice %d: victim %010llx was not written to memory", slice,
                     static_cast<unsigned long long>(addr));
  }
  int wrong[2] = {0, 0};
  for (int byte = 0; byte < kLineBytes; byte++) {
    wrong[byte / kBeatBytes] += stored.data[byte] != writes[victim].wdata[byte / kBeatBytes][byte % kBeatBytes];
  }
  for (int half = 0; half < 2; half++) {
    if (uncorrectable && half == target_beat) {
      if (!stored.poison[half]) {
        Log::get().error("pool case slice %d: half %d of %010llx reached memory without WUSER after a double-bit "
                         "error, %d of its bytes differ from the line",
                         slice, half, static_cast<unsigned long long>(addr), wrong[half]);
      }
    } else if (wrong[half] > 0 || stored.poison[half]) {
      Log::get().error("pool case slice %d: half %d of %010llx reached memory with %d wrong bytes and poison %d (%s "
                       "error in half %d)",
                       slice, half, static_cast<unsigned long long>(addr), wrong[half], stored.poison[half], what,
                       target_beat);
    }
  }

  // The capture address may name the victim or the miss that evicted it.
  uint32_t kind = uncorrectable ? kPoolUncorr : kPoolCorr;
  std::array<uint32_t, IA_LLC_ERR_KINDS> expect{};
  expect[kind] = 1;
  expect_log(tb, uncorrectable ? "pool, double-bit error" : "pool, single-bit error", expect);
  Capture capture = read_capture(tb);
  uint64_t request = line_addr(tb, newcomer);
  if (!capture.valid || capture.kind != kind || capture.slice != static_cast<uint32_t>(slice) ||
      (capture.addr != 0 && capture.addr != addr && capture.addr != request)) {
    Log::get().error("pool case slice %d: ERR_CAPTURE valid %d kind %u slice %u addr %010llx, expected kind %u slice "
                     "%d addr %010llx, %010llx or zero",
                     slice, capture.valid, capture.kind, capture.slice, static_cast<unsigned long long>(capture.addr),
                     kind, slice, static_cast<unsigned long long>(addr), static_cast<unsigned long long>(request));
  }
  if (tb.irq_level() != uncorrectable) {
    Log::get().error("pool case slice %d: irq_o %d after a %s error", slice, tb.irq_level(), what);
  }
  std::printf("error_buffers: %s error in half %d in the pool of slice %d, victim %010llx in bank %d row %d (data at "
              "bit %d, seen %llu cycles after the miss), %d stale rows spoiled first, capture source %u address "
              "%010llx\n",
              what, target_beat, slice, static_cast<unsigned long long>(addr), held.bank, held.row, held.offset,
              static_cast<unsigned long long>(seen_after), stale, capture.source,
              static_cast<unsigned long long>(capture.addr));

  // read back from memory, poisoned on both halves after a double-bit error
  tb.client[6]->push(tb.traffic.full_line(false, line, 2));
  tb.drain(20000);
  return true;
}

// REORDER BUFFER
// Cycles from a beat's last cycle on R until its error is in the log, at most.
constexpr int kRobLogCycles = 8;

// A read of four lines waits in the port while RREADY is low. One beat gets a single-bit error and another a
// double-bit error in one word. The lines in the cache stay good.
bool rob_case(Tb& tb, int port, uint64_t first_line) {
  clear_error_log(tb);
  std::vector<AxiBurst> writes;
  for (int n = 0; n < 4; n++) {
    writes.push_back(tb.traffic.full_line(true, first_line + static_cast<uint64_t>(n), n));
    tb.client[(port + 1 + n) % kNumPorts]->push(writes.back());
  }
  tb.drain(20000);

  AxiClient& client = *tb.client[port];
  client.p_r_ready = 0.0;
  client.record_beats = true;
  client.beats.clear();
  AxiBurst read;
  read.write = false;
  read.id = 3;
  read.addr = first_line << 6;
  read.len = 7;
  read.size = 5;
  read.burst = kIncr;
  client.push(read);
  tb.steps(300);

  std::vector<std::pair<int, BufHit>> held;  // beat number and place
  for (int beat = 0; beat < 8; beat++) {
    BufHit hit = search_rob(port, beat_of(writes[beat / 2], beat % 2));
    if (hit.bank >= 0) held.push_back({beat, hit});
  }
  if (held.size() < 2) {
    client.p_r_ready = 1.0;
    Log::get().error("reorder buffer case port %d: %zu of 8 beats found in the reorder buffer, 2 needed", port,
                     held.size());
    return false;
  }
  auto [single_beat, single] = held[held.size() - 2];
  auto [double_beat, twice] = held.back();
  tb_rob_flip(port, single.bank, single.row, single.offset + 130);
  tb_rob_flip(port, twice.bank, twice.row, twice.offset + 192 + 1);
  tb_rob_flip(port, twice.bank, twice.row, twice.offset + 192 + 17);
  uint64_t damaged = line_addr(tb, first_line + static_cast<uint64_t>(double_beat / 2));
  // the checker must accept SLVERR on that half for this read only
  tb.golden.poison_half(damaged, double_beat % 2, false, tb.cycle);
  tb.cover.hit("error.rob_corr");
  tb.cover.hit("error.rob_uncorr");

  client.p_r_ready = 1.0;
  tb.drain(20000);
  if (tb.stop) return false;
  // The front end reports a beat's error a few cycles after the beat is shown on R, and the log takes two more, so
  // the log is read once that bound has passed.
  tb.steps(kRobLogCycles);
  if (client.beats.size() != 8) {
    Log::get().error("reorder buffer case port %d: %zu R beats, expected 8", port, client.beats.size());
  }
  for (size_t n = 0; n < client.beats.size(); n++) {
    int expect = static_cast<int>(n) == double_beat ? kSlvErr : kOkay;
    if (client.beats[n].resp != expect) {
      Log::get().error("reorder buffer case port %d: beat %zu answered %d, expected %d (single-bit error in beat %d, "
                       "double-bit error in beat %d)",
                       port, n, client.beats[n].resp, expect, single_beat, double_beat);
    }
  }
  client.record_beats = false;
  tb.golden.clear_poison(damaged, tb.cycle);

  std::array<uint32_t, IA_LLC_ERR_KINDS> expect{};
  if (kBufferKinds) {
    expect[kPoolCorr] = 1;
    expect[kPoolUncorr] = 1;
  }
  expect_log(tb, "reorder buffer", expect);
  if (kBufferKinds) {
    Capture capture = read_capture(tb);
    uint32_t unit = capture_unit(tb);
    if (!capture.valid || capture.kind != kPoolCorr || unit != 2) {
      Log::get().error("reorder buffer case port %d: ERR_CAPTURE valid %d kind %u unit %u, expected kind %u from the "
                       "front end (unit 2)",
                       port, capture.valid, capture.kind, unit, kPoolCorr);
    }
    if (!tb.irq_level()) Log::get().error("reorder buffer case port %d: irq_o low after an uncorrectable error", port);
  }
  std::printf("error_buffers: reorder buffer of port %d, single-bit error in beat %d (bank %d row %d), double-bit "
              "error in beat %d (bank %d row %d), %zu beats held\n",
              port, single_beat, single.bank, single.row, double_beat, twice.bank, twice.row, held.size());

  // the cached copy was never damaged
  tb.client[(port + 4) % kNumPorts]->push(tb.traffic.full_line(false, damaged >> 6, 5));
  tb.drain(20000);
  return !tb.stop;
}

// A first eviction, without errors, finds where a pool row keeps its data.
bool find_pool_offset(Tb& tb) {
  const int bits = tb.build.set_bits();
  const uint64_t set = 200;
  std::vector<AxiBurst> writes;
  for (int way = 0; way <= kNumWays; way++) {
    writes.push_back(tb.traffic.full_line(true, la_of(0x3C0 + static_cast<uint64_t>(way), set, 0, bits), way));
  }
  for (int way = 0; way < kNumWays; way++) tb.client[way % 4]->push(writes[static_cast<size_t>(way)]);
  tb.drain(50000);
  tb.steps(200);
  for (const AxiBurst& write : writes) {
    for (const BufHit& hit : search_pool_all(0, beat_of(write, 1))) tb_pool_flip(0, hit.bank, hit.row, hit.offset);
  }
  tb.mem[0]->p_aw_ready = tb.mem[0]->p_w_ready = 0.0;
  tb.client[5]->push(writes.back());
  tb.steps(300);
  for (int n = 0; n < kNumWays && pool_data_offset < 0; n++) {
    BufHit hit = search_pool(0, beat_of(writes[static_cast<size_t>(n)], 1));
    if (hit.bank >= 0) pool_data_offset = hit.offset;
  }
  tb.mem[0]->p_aw_ready = tb.mem[0]->p_w_ready = 1.0;
  tb.drain(50000);
  for (int n = 0; n < 2000 && !tb.mem[0]->idle(); n++) tb.step();
  if (pool_data_offset < 0 || pool_data_offset % 8 != 0) {
    Log::get().error("error_buffers: the victim's data was not found byte-aligned in the pool of slice 0 (offset %d)",
                     pool_data_offset);
    return false;
  }
  return true;
}

void test_error_buffers(Tb& tb) {
  if (!bring_up(tb)) return;
  // every case runs and reads the log after a mismatch
  tb.keep_going = true;
  Log::get().max_print = 200;
  if (!find_pool_offset(tb)) return;
  for (int n = 0; n < 2 * kNumSlices && !tb.stop; n++) {
    pool_case(tb, n % kNumSlices, 9 + static_cast<uint64_t>(n) * 17, n >= kNumSlices);
  }
  for (int port = 0; port < kNumPorts && !tb.stop; port++) {
    rob_case(tb, port, (0x6000000 >> 6) + static_cast<uint64_t>(port) * 64);
  }
}

const TestTable kTests = {
    {"error_buffers", test_error_buffers},
};

}  // namespace
}  // namespace ia
