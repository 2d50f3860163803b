#include "ia_golden.h"

#include <algorithm>
#include <limits>

namespace ia {

namespace {
constexpr uint64_t kOpen = std::numeric_limits<uint64_t>::max();
}

Golden::LineState& Golden::line(uint64_t line_addr) {
  auto it = lines_.find(line_addr);
  if (it != lines_.end()) return it->second;
  LineState& state = lines_[line_addr];
  for (int b = 0; b < kLineBytes; b++) state.versions[b].push_back({base_byte(line_addr + b), true, 0});
  auto bit = base_.find(line_addr);
  if (bit != base_.end()) {
    for (int h = 0; h < 2; h++) {
      if (bit->second.poison[h] || bit->second.read_error) {
        state.poison[h] = Poison::kSure;
        state.taint |= (0xFFFFFFFFULL << (32 * h));
      }
    }
  }
  return state;
}

uint8_t Golden::base_byte(uint64_t addr) const {
  auto it = base_.find(addr & ~63ULL);
  if (it != base_.end()) return it->second.data[addr & 63];
  return init_byte(addr);
}

void Golden::reset_base(const std::unordered_map<uint64_t, BaseLine>& base) {
  lines_.clear();
  base_ = base;
  writes_.clear();
  closed_.clear();
  // write 0 is the base image, complete before time starts
  writes_.push_back({-1, -1, 0, 0, {}, {}});
  open_count_ = 0;
}

uint32_t Golden::open_write(int port, int axi_id, uint64_t cycle) {
  writes_.push_back({port, axi_id, cycle, kOpen, {}, {}});
  open_count_++;
  return static_cast<uint32_t>(writes_.size() - 1);
}

void Golden::write_byte(uint32_t wid, uint64_t addr, uint8_t value) {
  addr = mask(addr);
  LineState& state = line(addr & ~63ULL);
  auto& list = state.versions[addr & 63];
  // a byte written twice in one burst keeps the earlier value as a transient
  for (auto& v : list) {
    if (v.wid == wid) v.final_value = false;
  }
  list.push_back({value, true, wid});
  writes_[wid].bytes.push_back(addr);
  if (addr == trace_addr) {
    Log::get().info("trace %010llx: write %u port %d id %d presented at %llu value %02x",
                    static_cast<unsigned long long>(addr), wid, writes_[wid].port, writes_[wid].axi_id,
                    static_cast<unsigned long long>(writes_[wid].issue), value);
  }
}

void Golden::write_full_half(uint32_t wid, uint64_t addr) {
  addr = mask(addr) & ~31ULL;
  writes_[wid].full_halves.push_back(addr);
  // the half is rewritten somewhere in the write's window
  LineState& state = line(addr & ~63ULL);
  int half = static_cast<int>((addr >> 5) & 1);
  if (state.poison[half] == Poison::kSure) state.poison[half] = Poison::kMaybe;
}

bool Golden::superseded(const WriteRec& older, const WriteRec& newer) const {
  if (older.done <= newer.issue) return true;
  return older.port >= 0 && older.port == newer.port && older.axi_id == newer.axi_id &&
         older.issue < newer.issue;
}

void Golden::close_write(uint32_t wid, uint64_t cycle) {
  WriteRec& rec = writes_[wid];
  rec.done = cycle;
  open_count_--;
  std::sort(rec.bytes.begin(), rec.bytes.end());
  rec.bytes.erase(std::unique(rec.bytes.begin(), rec.bytes.end()), rec.bytes.end());
  if (rec.port >= 0 && !holders_.empty()) check_holders_write(rec, cycle);
  for (uint64_t addr : rec.bytes) {
    if (addr == trace_addr) {
      Log::get().info("trace %010llx: write %u closed at %llu", static_cast<unsigned long long>(addr), wid,
                      static_cast<unsigned long long>(cycle));
    }
    line(addr & ~63ULL).taint &= ~(1ULL << (addr & 63));
  }

  // a half written whole by one line access is no longer poisoned
  for (uint64_t addr : rec.full_halves) {
    LineState& state = line(addr & ~63ULL);
    int half = static_cast<int>((addr >> 5) & 1);
    if (state.poison[half] != Poison::kClean) {
      state.poison[half] = Poison::kClean;
      state.unclean_cycle[half] = cycle;
    }
    if ((addr & ~63ULL) == (trace_addr & ~63ULL)) {
      Log::get().info("trace %010llx: half %d clean after write %u", static_cast<unsigned long long>(trace_addr), half,
                      wid);
    }
  }
  rec.full_halves.clear();
  closed_.push_back(wid);
}

void Golden::prune(uint64_t horizon) {
  while (!closed_.empty() && writes_[closed_.front()].done <= horizon) {
    uint32_t wid = closed_.front();
    closed_.pop_front();
    WriteRec& rec = writes_[wid];
    for (uint64_t addr : rec.bytes) {
      auto& list = line(addr & ~63ULL).versions[addr & 63];
      list.erase(std::remove_if(list.begin(), list.end(),
                                [&](const Version& v) {
                                  if (v.wid == wid) return !v.final_value;
                                  return superseded(writes_[v.wid], rec);
                                }),
                 list.end());
    }
    rec.bytes.clear();
    rec.bytes.shrink_to_fit();
  }
}

bool Golden::check_byte(uint64_t addr, uint8_t value, uint64_t ar_cycle, uint64_t now, uint8_t* expect) {
  addr = mask(addr);
  LineState& state = line(addr & ~63ULL);
  const auto& list = state.versions[addr & 63];
  if (addr == trace_addr) {
    Log::get().info("trace %010llx: read with AR at %llu returns %02x", static_cast<unsigned long long>(addr),
                    static_cast<unsigned long long>(ar_cycle), value);
  }
  if (!host_reading && !holders_.empty()) check_holders_read(addr & ~63ULL, ar_cycle, now);
  // newest write whose B came before the AR is the floor
  for (const auto& v : list) {
    const WriteRec& rec = writes_[v.wid];
    if (rec.issue > now) continue;
    bool stale = false;
    for (const auto& other : list) {
      const WriteRec& orec = writes_[other.wid];
      if (other.wid != v.wid && orec.done <= ar_cycle && superseded(rec, orec)) {
        stale = true;
        break;
      }
    }
    if (stale) continue;
    if (!v.final_value && rec.done <= ar_cycle) continue;
    if (v.value == value) return true;
  }
  if (expect) *expect = list.empty() ? 0 : list.back().value;
  return false;
}

Poison Golden::poison_of(uint64_t addr) const {
  addr = mask(addr);
  auto it = lines_.find(addr & ~63ULL);
  if (it == lines_.end()) {
    auto bit = base_.find(addr & ~63ULL);
    if (bit != base_.end() && (bit->second.read_error || bit->second.poison[(addr >> 5) & 1])) return Poison::kSure;
    return Poison::kClean;
  }
  return it->second.poison[(addr >> 5) & 1];
}

bool Golden::tainted(uint64_t addr) const {
  addr = mask(addr);
  auto it = lines_.find(addr & ~63ULL);
  if (it == lines_.end()) return poison_of(addr) != Poison::kClean;
  return (it->second.taint >> (addr & 63)) & 1ULL;
}

void Golden::poison_half(uint64_t line_addr, int half, bool sure, uint64_t now) {
  LineState& state = line(mask(line_addr) & ~63ULL);
  Poison next = sure ? Poison::kSure : Poison::kMaybe;
  if ((mask(line_addr) & ~63ULL) == (trace_addr & ~63ULL)) {
    Log::get().info("trace %010llx: half %d poisoned (%s)", static_cast<unsigned long long>(trace_addr), half,
                    sure ? "sure" : "maybe");
  }
  if (state.poison[half] == Poison::kClean || next == Poison::kSure) state.poison[half] = next;
  state.taint |= (0xFFFFFFFFULL << (32 * half));
  state.unclean_cycle[half] = now;
}

void Golden::clear_poison(uint64_t line_addr, uint64_t now) {
  LineState& state = line(mask(line_addr) & ~63ULL);
  for (int half = 0; half < 2; half++) {
    if (state.poison[half] != Poison::kClean) state.unclean_cycle[half] = now;
    state.poison[half] = Poison::kClean;
  }
  state.taint = 0;
}

uint64_t Golden::last_unclean(uint64_t line_addr, int half) const {
  auto it = lines_.find(mask(line_addr) & ~63ULL);
  if (it == lines_.end()) return 0;
  if (it->second.poison[half] != Poison::kClean) return ~0ULL;
  return it->second.unclean_cycle[half];
}

// HOST COPIES
// One writer or many readers: a client write is ordered after every host copy is invalidated, and a client read
// of an owned line after the owner is downgraded. A copy held through the whole window of the access breaks this.
void Golden::host_hold(uint64_t line_addr, int agent, bool exclusive, uint64_t since) {
  Holder& h = holders_[mask(line_addr) & ~63ULL][agent];
  if (h.since == 0) h.since = since;
  if (!exclusive) {
    h.owner_since = 0;
  } else if (h.owner_since == 0) {
    h.owner_since = since;
  }
}

void Golden::host_release(uint64_t line_addr, int agent) {
  auto it = holders_.find(mask(line_addr) & ~63ULL);
  if (it == holders_.end()) return;
  it->second[agent] = Holder{0, 0};
  for (const auto& h : it->second) {
    if (h.since != 0) return;
  }
  holders_.erase(it);
}

void Golden::check_holders_read(uint64_t line_addr, uint64_t ar_cycle, uint64_t now) {
  auto it = holders_.find(line_addr);
  if (it == holders_.end()) return;
  for (int a = 0; a < kNumAgents; a++) {
    const Holder& h = it->second[a];
    if (h.owner_since == 0 || h.owner_since >= ar_cycle) continue;
    if (reported_[line_addr] == ar_cycle) return;
    reported_[line_addr] = ar_cycle;
    Log::get().error("line %010llx: a client read (AR at %llu, data at %llu) completed while agent %d held the line "
                     "in E or M from %llu without a downgrade",
                     static_cast<unsigned long long>(line_addr), static_cast<unsigned long long>(ar_cycle),
                     static_cast<unsigned long long>(now), a, static_cast<unsigned long long>(h.owner_since));
    return;
  }
}

void Golden::check_holders_write(const WriteRec& rec, uint64_t now) {
  uint64_t last = ~0ULL;
  for (uint64_t addr : rec.bytes) {
    uint64_t line_addr = addr & ~63ULL;
    if (line_addr == last) continue;
    last = line_addr;
    auto it = holders_.find(line_addr);
    if (it == holders_.end()) continue;
    for (int a = 0; a < kNumAgents; a++) {
      const Holder& h = it->second[a];
      if (h.since == 0 || h.since >= rec.issue) continue;
      Log::get().error("line %010llx: a client write of port %d (presented at %llu, B at %llu) completed while agent "
                       "%d held a copy from %llu without a back-invalidate",
                       static_cast<unsigned long long>(line_addr), rec.port, static_cast<unsigned long long>(rec.issue),
                       static_cast<unsigned long long>(now), a, static_cast<unsigned long long>(h.since));
      break;
    }
  }
}

}  // namespace ia
