#include "ia_axi_client.h"

#include <algorithm>
#include <string>

namespace ia {

// BURST ADDRESSING
uint64_t AxiBurst::beat_addr(int n) const {
  uint64_t nb = static_cast<uint64_t>(bytes());
  uint64_t aligned = addr & ~(nb - 1);
  if (burst == kFixed || n == 0) return addr;
  uint64_t a = aligned + static_cast<uint64_t>(n) * nb;
  if (burst == kWrap) {
    uint64_t total = nb * static_cast<uint64_t>(beats());
    uint64_t boundary = addr & ~(total - 1);
    if (a >= boundary + total) a -= total;
  }
  return a;
}

void AxiBurst::lanes(int n, int* lo, int* hi, uint64_t* bus_base) const {
  uint64_t a = beat_addr(n);
  uint64_t nb = static_cast<uint64_t>(bytes());
  *bus_base = a & ~static_cast<uint64_t>(kBeatBytes - 1);
  *lo = static_cast<int>(a & (kBeatBytes - 1));
  *hi = static_cast<int>((a & ~(nb - 1)) & (kBeatBytes - 1)) + static_cast<int>(nb) - 1;
}

// COVER POINTS
void AxiClient::cover_burst(const AxiBurst& b) {
  static const char* const kTypes[3] = {"fixed", "incr", "wrap"};
  std::string dir = b.write ? "client.write." : "client.read.";
  cover_.hit(dir + kTypes[b.burst & 3]);
  cover_.hit(dir + "size" + std::to_string(b.size));
  int len = b.beats();
  cover_.hit(dir + (len == 1 ? "len1" : len <= 4 ? "len2_4" : len <= 16 ? "len5_16" : len <= 64 ? "len17_64" : "len65_256"));
  if (b.addr & static_cast<uint64_t>(b.bytes() - 1)) cover_.hit(dir + "unaligned");
  if (b.lock) cover_.hit(dir + "exclusive");
  if ((b.addr & ~cfg_.pa_mask()) != 0) cover_.hit(dir + "alias_bits");
  uint64_t last = b.beat_addr(b.len);
  if (b.burst == kIncr && (last >> 12) != (b.addr >> 12)) cover_.hit(dir + "cross_4k");
  if ((last >> 6) != (b.addr >> 6)) cover_.hit(dir + "multi_line");
  if (b.write && ((b.user >> kUserStashBit) & 1)) cover_.hit(port_ < 2 ? "client.stash" : "client.stash_bit_ignored");
  if ((b.user >> kUserDirectBit) & 1) cover_.hit(dir + "direct_partition");
  if (b.write) {
    for (uint32_t strb : b.wstrb) {
      if (strb == 0) cover_.hit("client.write.empty_beat");
    }
  }
}

// QUEUES
void AxiClient::push(const AxiBurst& burst) {
  if (on_push) on_push(port_, burst);
  auto b = std::make_shared<AxiBurst>(burst);
  b->serial = next_serial_++;
  if (b->write) {
    todo_write_.push_back(b);
  } else {
    todo_read_.push_back(b);
  }
}

bool AxiClient::idle() const {
  return todo_read_.empty() && todo_write_.empty() && reads_out_ == 0 && writes_out_ == 0;
}

size_t AxiClient::pending() const {
  return todo_read_.size() + todo_write_.size() + static_cast<size_t>(reads_out_ + writes_out_);
}

uint64_t AxiClient::oldest_read(uint64_t now) const {
  uint64_t oldest = now;
  if (r_current_) oldest = std::min(oldest, r_current_->handshake_cycle);
  for (const auto& kv : reads_by_id_) {
    if (!kv.second.empty()) oldest = std::min(oldest, kv.second.front()->handshake_cycle);
  }
  return oldest;
}

void AxiClient::reset() {
  todo_read_.clear();
  todo_write_.clear();
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  reads_by_id_.clear();
  writes_by_id_.clear();
  r_current_.reset();
  reads_out_ = 0;
  writes_out_ = 0;
  out_ = ClientPinsOut();
  ar_shown_ = aw_shown_ = w_shown_ = false;
  prev_r_stall_ = prev_b_stall_ = false;
  seen_.clear();
  reads_of_line_.clear();
}

// CHECKS
void AxiClient::check_stable(const ClientPinsIn& in) {
  if (prev_r_stall_) {
    if (!in.r_valid) {
      Log::get().error("port %d: RVALID dropped before RREADY", port_);
    } else if (in.r_id != prev_in_.r_id || in.r_resp != prev_in_.r_resp || in.r_last != prev_in_.r_last ||
               in.r_data != prev_in_.r_data) {
      Log::get().error("port %d: R payload changed while stalled", port_);
    }
  }
  if (prev_b_stall_) {
    if (!in.b_valid) {
      Log::get().error("port %d: BVALID dropped before BREADY", port_);
    } else if (in.b_id != prev_in_.b_id || in.b_resp != prev_in_.b_resp) {
      Log::get().error("port %d: B payload changed while stalled", port_);
    }
  }
  prev_r_stall_ = in.r_valid && !out_.r_ready;
  prev_b_stall_ = in.b_valid && !out_.b_ready;
  if (prev_r_stall_) cover_.hit("client.r_stalled");
  if (prev_b_stall_) cover_.hit("client.b_stalled");
  prev_in_ = in;
}

void AxiClient::check_r_beat(AxiBurst& b, const ClientPinsIn& in, uint64_t cycle) {
  int lo, hi;
  uint64_t base;
  b.lanes(b.beat, &lo, &hi, &base);
  uint64_t line = base & ~63ULL;
  int half = static_cast<int>((base >> 5) & 1);
  Poison poison = golden_.poison_of(base);

  if (in.r_resp == kSlvErr) {
    cover_.hit("client.read_slverr");
    if (golden_.last_unclean(line, half) < b.handshake_cycle) {
      Log::get().error("port %d id %d addr %010llx beat %d: SLVERR on data that was never poisoned", port_, b.id,
                       static_cast<unsigned long long>(b.beat_addr(b.beat)), b.beat);
    }
    return;
  }
  if (in.r_resp != kOkay) {
    Log::get().error("port %d id %d: read response %d (lock %d), expected OKAY or SLVERR", port_, b.id, in.r_resp,
                     b.lock);
    return;
  }
  if (poison == Poison::kSure) {
    Log::get().error("port %d id %d addr %010llx beat %d: OKAY on a poisoned half line", port_, b.id,
                     static_cast<unsigned long long>(b.beat_addr(b.beat)), b.beat);
    return;
  }
  int bad = 0;
  for (int lane = lo; lane <= hi; lane++) {
    uint64_t addr = base + static_cast<uint64_t>(lane);
    if (poison != Poison::kClean && golden_.tainted(addr)) continue;
    uint8_t expect = 0;
    if (golden_.check_byte(addr, in.r_data[lane], b.handshake_cycle, cycle, &expect)) {
      check_read_order(b, addr, in.r_data[lane], cycle);
    } else {
      if (bad == 0) {
        Log::get().error(
            "port %d id %d burst %010llx len %d size %d type %d beat %d: byte %010llx read %02x, newest write %02x, "
            "memory image %02x (AR at %llu)",
            port_, b.id, static_cast<unsigned long long>(b.addr), b.len, b.size, b.burst, b.beat,
            static_cast<unsigned long long>(addr), in.r_data[lane], expect, golden_.base_byte(golden_.mask(addr)),
            static_cast<unsigned long long>(b.handshake_cycle));
      }
      bad++;
    }
  }
}

// SAME-ID READ ORDER
// Same-ID reads of one line are placed in issue order, so a read may not return a byte from a write that is known
// to precede every write the previous read of that ID and line may have returned it from. Value matches are
// ambiguous, so a byte is flagged only when every candidate pair is in the wrong order.
void AxiClient::check_read_order(const AxiBurst& b, uint64_t addr, uint8_t value, uint64_t cycle) {
  uint64_t masked = golden_.mask(addr);
  auto key = std::make_pair(b.id, masked & ~63ULL);
  int offset = static_cast<int>(masked & 63);
  golden_.matching_writes(addr, value, b.handshake_cycle, cycle, &found_);
  SeenLine& seen = seen_[key];
  auto& earlier = seen.writes[offset];
  // beats of one INCR or WRAP burst that visit a byte again belong to one access
  bool same_access = seen.serial[offset] == b.serial && b.burst != kFixed;
  if (!earlier.empty() && !found_.empty() && !same_access) {
    bool older = true;
    for (uint32_t newer : found_) {
      for (uint32_t before : earlier) {
        if (!golden_.precedes(newer, before)) older = false;
      }
    }
    if (older) {
      cover_.hit("client.read_order_violation");
      Log::get().error("port %d id %d byte %010llx: read with AR at %llu returned %02x from write %u, older than "
                       "write %u seen by the previous read of that ID and line",
                       port_, b.id, static_cast<unsigned long long>(addr),
                       static_cast<unsigned long long>(b.handshake_cycle), value, found_.front(), earlier.front());
    } else {
      cover_.hit("client.read_order_compared");
    }
  }
  earlier = found_;
  seen.serial[offset] = b.serial;
  seen.last_cycle = cycle;
}

void AxiClient::count_read_lines(const AxiBurst& b, int delta) {
  uint64_t previous = ~0ULL;
  for (int n = 0; n < b.beats(); n++) {
    uint64_t line = golden_.mask(b.beat_addr(n)) & ~63ULL;
    if (line == previous) continue;
    previous = line;
    int& count = reads_of_line_[std::make_pair(b.id, line)];
    count += delta;
  }
}

// Lines without a read of that ID in flight are forgotten some time after their last beat.
void AxiClient::sweep_read_order(uint64_t cycle) {
  constexpr uint64_t kKeep = 2000;
  for (auto it = seen_.begin(); it != seen_.end();) {
    auto pending = reads_of_line_.find(it->first);
    bool busy = pending != reads_of_line_.end() && pending->second > 0;
    if (!busy && it->second.last_cycle + kKeep < cycle) {
      it = seen_.erase(it);
    } else {
      ++it;
    }
  }
  for (auto it = reads_of_line_.begin(); it != reads_of_line_.end();) {
    it = it->second <= 0 ? reads_of_line_.erase(it) : std::next(it);
  }
}

// HANDSHAKES
void AxiClient::sample(const ClientPinsIn& in, uint64_t cycle) {
  check_stable(in);
  if ((cycle & 1023) == 0) sweep_read_order(cycle);

  // responses first, so a response in the cycle of its own address handshake is caught
  if (in.r_valid && out_.r_ready) {
    last_progress = cycle;
    r_beats++;
    std::shared_ptr<AxiBurst> b;
    if (r_current_) {
      b = r_current_;
      if (in.r_id != b->id) {
        Log::get().error("port %d: R beat of id %d interleaved into the burst of id %d", port_, in.r_id, b->id);
      }
    } else {
      auto& q = reads_by_id_[in.r_id];
      if (q.empty()) {
        Log::get().error("port %d: R beat with id %d and no read outstanding", port_, in.r_id);
        return;
      }
      b = q.front();
    }
    if (b->beat == 0) {
      for (const auto& kv : reads_by_id_) {
        if (kv.first != b->id && !kv.second.empty() && kv.second.front()->handshake_cycle < b->handshake_cycle) {
          cover_.hit("client.read_reordered_across_ids");
          break;
        }
      }
      b->first_data_cycle = cycle;
      read_latency.push_back(cycle - b->handshake_cycle);
    }
    if (record_beats) {
      int lo, hi;
      uint64_t base;
      b->lanes(b->beat, &lo, &hi, &base);
      beats.push_back({base, b->id, in.r_resp, in.r_data});
    }
    bool expect_last = (b->beat == b->len);
    if (in.r_last != expect_last) {
      Log::get().error("port %d id %d: RLAST %d on beat %d of %d", port_, b->id, in.r_last, b->beat, b->beats());
    }
    check_r_beat(*b, in, cycle);
    b->beat++;
    if (b->beat >= b->beats() || in.r_last) {
      auto& q = reads_by_id_[b->id];
      if (!q.empty() && q.front() == b) q.pop_front();
      r_current_.reset();
      if (record_reads) completed_reads.push_back({b->addr, b->handshake_cycle, cycle});
      if (on_done) on_done(port_, *b, cycle);
      count_read_lines(*b, -1);
      reads_out_--;
      reads_done++;
    } else {
      r_current_ = b;
    }
  }

  if (in.b_valid && out_.b_ready) {
    last_progress = cycle;
    auto& q = writes_by_id_[in.b_id];
    if (q.empty()) {
      Log::get().error("port %d: B with id %d and no write outstanding", port_, in.b_id);
    } else {
      auto b = q.front();
      for (const auto& kv : writes_by_id_) {
        if (kv.first != b->id && !kv.second.empty() && kv.second.front()->handshake_cycle < b->handshake_cycle) {
          cover_.hit("client.write_reordered_across_ids");
          break;
        }
      }
      if (b->w_sent < b->beats()) {
        Log::get().error("port %d id %d: B before the last W beat (%d of %d sent)", port_, b->id, b->w_sent,
                         b->beats());
      }
      if (in.b_resp != kOkay) {
        Log::get().error("port %d id %d: write response %d (lock %d), expected OKAY", port_, b->id, in.b_resp,
                         b->lock);
      }
      q.pop_front();
      if (record_writes) completed_writes.push_back({b->addr, cycle});
      if (record_handshakes) b_handshakes.push_back(cycle);
      b_wait_sum += cycle - b->handshake_cycle;
      if (on_done) on_done(port_, *b, cycle);
      golden_.close_write(b->wid, cycle);
      writes_out_--;
      writes_done++;
    }
  }

  if (out_.ar_valid && in.ar_ready) {
    auto b = ar_queue_.front();
    ar_queue_.pop_front();
    b->handshake_cycle = cycle;
    b->addr_done = true;
    reads_by_id_[b->id].push_back(b);
    ar_shown_ = false;
  }
  if (out_.aw_valid && in.aw_ready) {
    auto b = aw_queue_.front();
    aw_queue_.pop_front();
    b->handshake_cycle = cycle;
    b->addr_done = true;
    writes_by_id_[b->id].push_back(b);
    if (record_handshakes) aw_handshakes.push_back(cycle);
    aw_shown_ = false;
    if (b->w_sent > 0) cover_.hit("client.w_taken_before_aw");
  }
  if (out_.w_valid) w_valid_cycles++;
  if (out_.w_valid && !in.w_ready) w_stall_cycles++;
  if (out_.aw_valid && !in.aw_ready) aw_stall_cycles++;
  if (out_.ar_valid) ar_valid_cycles++;
  if (out_.ar_valid && !in.ar_ready) ar_stall_cycles++;
  if (out_.w_valid && in.w_ready) {
    w_beats++;
    auto b = w_queue_.front();
    b->w_sent++;
    if (b->w_sent >= b->beats()) w_queue_.pop_front();
    w_shown_ = false;
  }
}

void AxiClient::drive(ClientPinsOut& out, uint64_t cycle) {
  // issue
  if (!todo_read_.empty() && reads_out_ < max_reads) {
    auto b = todo_read_.front();
    todo_read_.pop_front();
    b->present_cycle = cycle;
    ar_queue_.push_back(b);
    count_read_lines(*b, 1);
    reads_out_++;
    cover_burst(*b);
  }
  if (!todo_write_.empty() && writes_out_ < max_writes) {
    auto b = todo_write_.front();
    todo_write_.pop_front();
    b->present_cycle = cycle;
    b->wid = golden_.open_write(port_, b->id, cycle);
    // bytes of one line access; every beat of a FIXED burst is an access of its own
    std::map<uint64_t, uint32_t> covered;
    for (int n = 0; n < b->beats(); n++) {
      int lo, hi;
      uint64_t base;
      b->lanes(n, &lo, &hi, &base);
      for (int lane = lo; lane <= hi; lane++) {
        if ((b->wstrb[n] >> lane) & 1U) golden_.write_byte(b->wid, base + static_cast<uint64_t>(lane), b->wdata[n][lane]);
      }
      covered[golden_.mask(base)] |= b->wstrb[n];
      if (b->burst == kFixed) {
        if (covered[golden_.mask(base)] == 0xFFFFFFFFU) golden_.write_full_half(b->wid, base);
        covered.clear();
      }
    }
    for (const auto& kv : covered) {
      if (kv.second == 0xFFFFFFFFU) golden_.write_full_half(b->wid, kv.first);
    }
    uint64_t last = b->beat_addr(b->len);
    if (golden_.trace_addr != ~0ULL && (golden_.trace_addr >> 6) >= (std::min(b->addr, last) >> 6) &&
        (golden_.trace_addr >> 6) <= (std::max(b->addr, last) >> 6)) {
      Log::get().info("trace: port %d write %u burst %010llx len %d size %d type %d", port_, b->wid,
                      static_cast<unsigned long long>(b->addr), b->len, b->size, b->burst);
    }
    aw_queue_.push_back(b);
    w_queue_.push_back(b);
    writes_out_++;
    cover_burst(*b);
  }

  // address channels
  if (!ar_shown_ && !ar_queue_.empty() && rng_.chance(p_a_valid)) {
    auto b = ar_queue_.front();
    out_.ar_id = b->id;
    out_.ar_addr = b->addr;
    out_.ar_len = b->len;
    out_.ar_size = b->size;
    out_.ar_burst = b->burst;
    out_.ar_lock = b->lock;
    out_.ar_user = b->user;
    ar_shown_ = true;
  }
  out_.ar_valid = ar_shown_;
  if (!aw_shown_ && !aw_queue_.empty() && rng_.chance(p_a_valid)) {
    auto b = aw_queue_.front();
    out_.aw_id = b->id;
    out_.aw_addr = b->addr;
    out_.aw_len = b->len;
    out_.aw_size = b->size;
    out_.aw_burst = b->burst;
    out_.aw_lock = b->lock;
    out_.aw_user = b->user;
    aw_shown_ = true;
  }
  out_.aw_valid = aw_shown_;

  // write data
  if (!w_shown_ && !w_queue_.empty() && rng_.chance(p_w_valid)) {
    auto b = w_queue_.front();
    bool aw_seen = b->addr_done || (aw_shown_ && aw_queue_.front() == b);
    if (w_before_aw || aw_seen) {
      if (!b->addr_done) cover_.hit("client.w_valid_before_aw");
      out_.w_data = b->wdata[b->w_sent];
      out_.w_strb = b->wstrb[b->w_sent];
      out_.w_last = (b->w_sent == b->len);
      w_shown_ = true;
    }
  }
  out_.w_valid = w_shown_;

  out_.r_ready = rng_.chance(p_r_ready);
  out_.b_ready = rng_.chance(p_b_ready);
  out = out_;
}

}  // namespace ia
