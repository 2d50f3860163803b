#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "Vtb_top__Dpi.h"
#include "ia_llc_regs.h"
#include "ia_test_util.h"
#include "svdpi.h"

namespace ia {
namespace {

// REORDER BUFFER BACKDOOR
constexpr int kRowBits = 512;
constexpr int kRobBanks = 4;

using Row = std::array<svBitVecVal, kRowBits / 32>;

struct RobPlace {
  int bank = -1;
  int row = -1;
  int offset = -1;
};

bool rob_scope() {
  svScope scope = svGetScopeFromName("TOP.tb_top");
  if (!scope) {
    Log::get().error("backdoor: scope TOP.tb_top not found");
    return false;
  }
  svSetScope(scope);
  return true;
}

int beat_offset(const Row& row, const std::array<uint8_t, kBeatBytes>& beat) {
  for (int offset = 0; offset + 256 <= kRowBits; offset++) {
    bool match = true;
    for (int bit = 0; bit < 256 && match; bit++) {
      bool want = (beat[bit / 8] >> (bit % 8)) & 1;
      match = ((row[(offset + bit) / 32] >> ((offset + bit) % 32)) & 1U) == want;
    }
    if (match) return offset;
  }
  return -1;
}

RobPlace find_in_rob(int port, const std::array<uint8_t, kBeatBytes>& beat) {
  if (!rob_scope()) return RobPlace();
  int rows = tb_rob_rows();
  for (int bank = 0; bank < kRobBanks; bank++) {
    for (int row = 0; row < rows; row++) {
      Row value{};
      tb_rob_read(port, bank, row, value.data());
      int offset = beat_offset(value, beat);
      if (offset >= 0) return {bank, row, offset};
    }
  }
  return RobPlace();
}

std::array<uint8_t, kBeatBytes> write_beat(const AxiBurst& write, int beat) {
  std::array<uint8_t, kBeatBytes> data{};
  std::copy(write.wdata[beat].begin(), write.wdata[beat].end(), data.begin());
  return data;
}

// FRONT-END ERROR LATENCY WITH EVERY PORT DAMAGED
// The specification's bound from a damaged reorder buffer beat to its count in ERR_COUNT, in cycles after the
// beat's first cycle on R.
constexpr uint64_t kFeLogCycles = 6;

enum class Damage { kNone, kCorr, kUncorr };

struct FeRoundResult {
  int corr = 0;
  int uncorr = 0;
  int reads = 0;
  int late = 0;
  uint64_t latest_miss = 0;  // cycles from a beat to the latest read that had not yet counted it
};

// Every port reads four lines with RREADY low. Each beat still in a reorder buffer RAM (every beat but the first,
// which is on R already) gets a single-bit error, except one early beat of port 7, which gets a double-bit error.
// RREADY then rises on all ports in one cycle, so the eight ports show damaged beats in the same cycles, and
// ERR_COUNT of the two kinds is read in turn while the beats stream. A read whose setup phase is kFeLogCycles or
// more after a beat's cycle on R must count that beat. Rounds differ in the kind read first and in the cycle of the
// first read, so the reads of each kind fall on every phase of the stream.
bool fe_err_round(Tb& tb, int round, FeRoundResult* result) {
  clear_error_log(tb);
  const uint64_t base = (0x6400000 >> 6) + static_cast<uint64_t>(round) * 8;
  std::array<std::vector<AxiBurst>, kNumPorts> writes;
  for (int port = 0; port < kNumPorts; port++) {
    for (int n = 0; n < 4; n++) {
      uint64_t line = base + static_cast<uint64_t>(port * 64 + n);
      writes[port].push_back(tb.traffic.full_line(true, line, n));
      tb.client[(port + 1 + n) % kNumPorts]->push(writes[port].back());
    }
  }
  tb.drain(40000);
  if (tb.stop) return false;

  for (int port = 0; port < kNumPorts; port++) {
    AxiClient& client = *tb.client[port];
    client.p_r_ready = 0.0;
    client.record_beats = true;
    client.beats.clear();
    AxiBurst read;
    read.write = false;
    read.id = 2;
    read.addr = (base + static_cast<uint64_t>(port * 64)) << 6;
    read.len = 7;
    read.size = 5;
    read.burst = kIncr;
    client.push(read);
  }
  tb.steps(400);

  // damage of each beat, by port and beat number
  std::array<std::array<Damage, 8>, kNumPorts> damage{};
  std::vector<std::pair<uint64_t, int>> poisoned;  // line address and half, for the checker
  int corr_total = 0;
  int uncorr_total = 0;
  for (int port = 0; port < kNumPorts; port++) {
    bool uncorr_done = port != kNumPorts - 1;
    int held = 0;
    // beat 0 is already on R, read out of the RAM, so only later beats can be damaged
    for (int beat = 1; beat < 8; beat++) {
      RobPlace place = find_in_rob(port, write_beat(writes[port][beat / 2], beat % 2));
      if (place.bank < 0) continue;
      held++;
      if (!uncorr_done) {
        uncorr_done = true;
        damage[port][beat] = Damage::kUncorr;
        tb_rob_flip(port, place.bank, place.row, place.offset + 192 + 1);
        tb_rob_flip(port, place.bank, place.row, place.offset + 192 + 17);
        uint64_t line = line_addr(tb, base + static_cast<uint64_t>(port * 64 + beat / 2));
        tb.golden.poison_half(line, beat % 2, false, tb.cycle);
        poisoned.push_back({line, beat % 2});
        uncorr_total++;
      } else {
        damage[port][beat] = Damage::kCorr;
        tb_rob_flip(port, place.bank, place.row, place.offset + 130);
        corr_total++;
      }
    }
    if (held < 6) {
      Log::get().error("fe_err_all_ports: port %d holds %d of its beats 1 to 7 in the reorder buffer, 6 needed", port,
                       held);
    }
  }
  if (uncorr_total != 1) Log::get().error("fe_err_all_ports: no beat of port 7 could take the double-bit error");

  // release every port in one cycle and follow the beats and the counts
  for (auto& c : tb.client) c->p_r_ready = 1.0;
  struct Shown {
    uint64_t cycle;
    Damage kind;
  };
  std::vector<Shown> shown;
  std::array<size_t, kNumPorts> seen{};
  size_t pending = 0;
  bool have_op = false;
  uint32_t op_kind = (round % 2) == 0 ? IA_LLC_ERR_BUF_CORR : IA_LLC_ERR_BUF_UNCORR;
  uint64_t op_setup = 0;
  uint64_t start = tb.cycle;
  uint64_t first_read = start + static_cast<uint64_t>(round / 2);
  uint64_t quiet_from = 0;
  while (!tb.stop && tb.cycle - start < 2000) {
    if (!have_op && tb.cycle >= first_read) {
      pending = tb.apb_driver.push(false, static_cast<uint16_t>(IA_LLC_ERR_COUNT_OFFSET(op_kind)));
      op_setup = tb.cycle + 1;  // the driver shows the setup phase in the next cycle
      have_op = true;
    }
    uint64_t now = tb.cycle;
    tb.step();
    for (int port = 0; port < kNumPorts; port++) {
      AxiClient& client = *tb.client[port];
      while (seen[port] < client.beats.size()) {
        size_t beat = seen[port]++;
        if (beat < 8 && damage[port][beat] != Damage::kNone) shown.push_back({now, damage[port][beat]});
      }
    }
    const ApbDriver::Op* op = have_op ? tb.apb_driver.result(pending) : nullptr;
    if (op && op->done) {
      have_op = false;
      result->reads++;
      Damage kind = op_kind == IA_LLC_ERR_BUF_CORR ? Damage::kCorr : Damage::kUncorr;
      uint32_t count = op->rdata & IA_LLC_ERR_COUNT_MASK;
      uint32_t due = 0;
      uint32_t beats_so_far = 0;
      uint32_t rank = 0;
      for (const Shown& beat : shown) {
        if (beat.kind != kind) continue;
        rank++;
        if (beat.cycle < op_setup) beats_so_far++;
        if (beat.cycle + kFeLogCycles <= op_setup) due++;
        if (rank > count && beat.cycle < op_setup) result->latest_miss = std::max(result->latest_miss, op_setup - beat.cycle);
      }
      if (count < due) {
        result->late++;
        if (result->late <= 5) {
          Log::get().error("fe_err_all_ports round %d: ERR_COUNT[%u] read %u with setup in cycle %llu, but %u damaged "
                           "beats of that kind were on R at least %llu cycles before",
                           round, op_kind, count, static_cast<unsigned long long>(op_setup), due,
                           static_cast<unsigned long long>(kFeLogCycles));
        }
      }
      if (count > beats_so_far) {
        Log::get().error("fe_err_all_ports round %d: ERR_COUNT[%u] read %u with setup in cycle %llu, more than the %u "
                         "damaged beats of that kind shown so far",
                         round, op_kind, count, static_cast<unsigned long long>(op_setup), beats_so_far);
      }
      op_kind = op_kind == IA_LLC_ERR_BUF_CORR ? IA_LLC_ERR_BUF_UNCORR : IA_LLC_ERR_BUF_CORR;
      bool all_shown = true;
      for (int port = 0; port < kNumPorts; port++) all_shown = all_shown && tb.client[port]->beats.size() >= 8;
      if (all_shown && quiet_from == 0) quiet_from = tb.cycle;
      if (quiet_from != 0 && tb.cycle > quiet_from + 4 * kFeLogCycles) break;
    }
  }
  tb.drain(20000);
  if (tb.stop) return false;

  int shown_corr = 0, shown_uncorr = 0;
  for (const Shown& beat : shown) {
    if (beat.kind == Damage::kCorr) shown_corr++;
    if (beat.kind == Damage::kUncorr) shown_uncorr++;
  }
  if (shown_corr != corr_total || shown_uncorr != uncorr_total) {
    Log::get().error("fe_err_all_ports round %d: %d and %d damaged beats shown on R, %d and %d damaged", round,
                     shown_corr, shown_uncorr, corr_total, uncorr_total);
  }
  uint32_t corr = err_count(tb, IA_LLC_ERR_BUF_CORR);
  uint32_t uncorr = err_count(tb, IA_LLC_ERR_BUF_UNCORR);
  if (corr != static_cast<uint32_t>(corr_total) || uncorr != static_cast<uint32_t>(uncorr_total)) {
    Log::get().error("fe_err_all_ports round %d: the log counts %u corrected and %u uncorrectable events, %d and %d "
                     "expected",
                     round, corr, uncorr, corr_total, uncorr_total);
  }
  for (const auto& [line, half] : poisoned) tb.golden.clear_poison(line, tb.cycle);
  for (auto& c : tb.client) c->record_beats = false;
  result->corr += corr_total;
  result->uncorr += uncorr_total;
  return !tb.stop;
}

void test_fe_err_all_ports(Tb& tb) {
  if (!bring_up(tb)) return;
  FeRoundResult result;
  constexpr int kRounds = 6;
  for (int round = 0; round < kRounds; round++) {
    if (!fe_err_round(tb, round, &result)) return;
  }
  std::printf("MEASURED fe_err_all_ports: %d rounds, %d corrected and %d uncorrectable beats on 8 ports, %d reads of "
              "ERR_COUNT, %d late; the latest read that had not yet counted a beat came %llu cycles after it "
              "(bound %llu)\n",
              kRounds, result.corr, result.uncorr, result.reads, result.late,
              static_cast<unsigned long long>(result.latest_miss), static_cast<unsigned long long>(kFeLogCycles));
}

// WRAP READ OF SEVERAL LINES THAT STARTS INSIDE A LINE
// A 256-byte WRAP read starting in the middle of its second line comes back to that line for its last beat. A
// full-line write of that line from another port is started at offsets that sweep across the read. The line read
// must be atomic, so its first and last beats must come from one version of the line.
void test_wrap_read_once(Tb& tb) {
  if (!bring_up(tb)) return;
  const uint64_t container = (0x6800000 >> 6) & ~3ULL;
  const uint64_t first = container + 1;
  std::array<uint8_t, kLineBytes> current{};
  for (int n = 0; n < 4; n++) {
    AxiBurst w = tb.traffic.full_line(true, container + static_cast<uint64_t>(n), 1);
    if (container + static_cast<uint64_t>(n) == first) {
      for (int b = 0; b < 2; b++) std::copy(w.wdata[b].begin(), w.wdata[b].end(), current.begin() + 32 * b);
    }
    tb.client[2]->push(w);
  }
  tb.drain(20000);

  int trials = 0;
  int torn = 0;
  int newer = 0;
  AxiClient& reader = *tb.client[0];
  reader.record_beats = true;
  for (int delay = -6; delay <= 30 && !tb.stop; delay++) {
    for (int repeat = 0; repeat < 2 && !tb.stop; repeat++) {
      AxiBurst w = tb.traffic.full_line(true, first, 3);
      std::array<uint8_t, kLineBytes> next{};
      for (int b = 0; b < 2; b++) std::copy(w.wdata[b].begin(), w.wdata[b].end(), next.begin() + 32 * b);
      AxiBurst read;
      read.write = false;
      read.id = 1;
      read.addr = (first << 6) + 32;
      read.len = 7;
      read.size = 5;
      read.burst = kWrap;
      reader.beats.clear();
      int write_port = 1 + repeat;
      if (delay < 0) {
        tb.client[write_port]->push(w);
        tb.steps(static_cast<uint64_t>(-delay));
        reader.push(read);
      } else {
        reader.push(read);
        tb.steps(static_cast<uint64_t>(delay));
        tb.client[write_port]->push(w);
      }
      tb.drain(20000);
      if (tb.stop) break;
      trials++;
      if (reader.beats.size() != 8) {
        Log::get().error("wrap_read_once: %zu beats returned, 8 expected", reader.beats.size());
        continue;
      }
      // beat 0 is the upper half of the first line, beat 7 its lower half
      auto half_is = [&](const std::array<uint8_t, kLineBytes>& line, int beat, int half) {
        return std::equal(reader.beats[beat].data.begin(), reader.beats[beat].data.end(), line.begin() + 32 * half);
      };
      bool upper_old = half_is(current, 0, 1), upper_new = half_is(next, 0, 1);
      bool lower_old = half_is(current, 7, 0), lower_new = half_is(next, 7, 0);
      if ((upper_old && lower_old) || (upper_new && lower_new)) {
        if (upper_new) newer++;
      } else {
        torn++;
        if (torn <= 5) {
          Log::get().error("wrap_read_once: write %d cycles after the read: the first beat is the %s version and the "
                           "last beat the %s version of line %010llx",
                           delay, upper_old ? "old" : upper_new ? "new" : "unknown",
                           lower_old ? "old" : lower_new ? "new" : "unknown",
                           static_cast<unsigned long long>(first << 6));
        }
      }
      current = next;
    }
  }
  reader.record_beats = false;
  std::printf("MEASURED wrap_read_once: %d reads, %d saw the concurrent write, %d torn between two versions\n", trials,
              newer, torn);
  if (newer == 0 || newer == trials) {
    Log::get().error("wrap_read_once: the sweep never placed the write %s the read, so it did not cross it",
                     newer == 0 ? "before" : "after");
  }
}

const TestTable kTests = {
    {"fe_err_all_ports", test_fe_err_all_ports},
    {"wrap_read_once", test_wrap_read_once},
};

}  // namespace
}  // namespace ia
