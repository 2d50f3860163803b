#include "ia_mem_model.h"

#include <algorithm>

namespace ia {

Golden::BaseLine& MemStore::line(uint64_t line_addr) {
  auto it = lines_.find(line_addr);
  if (it != lines_.end()) return it->second;
  Golden::BaseLine& fresh = lines_[line_addr];
  for (int b = 0; b < kLineBytes; b++) fresh.data[b] = init_byte(line_addr + static_cast<uint64_t>(b));
  fresh.poison[0] = fresh.poison[1] = false;
  fresh.read_error = false;
  fresh.writes = 0;
  fresh.reads = 0;
  return fresh;
}

bool MemModel::check_ax(const char* channel, uint64_t addr, int len, int size, int burst, uint64_t* line) {
  bool ok = true;
  if ((addr & 63) != 0 || len != 1 || size != 5 || burst != kIncr) {
    Log::get().error("mem %d %s: addr %010llx len %d size %d burst %d, expected a 64-byte aligned INCR len 1 size 5",
                     slice_, channel, static_cast<unsigned long long>(addr), len, size, burst);
    ok = false;
  }
  if ((addr & ~cfg_.pa_mask()) != 0) {
    Log::get().error("mem %d %s: addr %010llx sets bits above the build's %d address bits", slice_, channel,
                     static_cast<unsigned long long>(addr), cfg_.pa_width);
    ok = false;
  }
  *line = store_.mask(addr) & ~63ULL;
  int slice = slice_of((*line >> 6) & la_mask());
  if (slice != slice_) {
    Log::get().error("mem %d %s: line %010llx belongs to slice %d", slice_, channel,
                     static_cast<unsigned long long>(*line), slice);
    ok = false;
  }
  return ok;
}

void MemModel::commit(uint64_t line, const std::array<uint8_t, kLineBytes>& data, uint64_t strb, const bool poison[2]) {
  Golden::BaseLine& stored = store_.line(line);
  for (int b = 0; b < kLineBytes; b++) {
    if ((strb >> b) & 1ULL) stored.data[b] = data[b];
  }
  for (int half = 0; half < 2; half++) {
    if ((strb >> (32 * half)) & 0xFFFFFFFFULL) stored.poison[half] = poison[half];
  }
  stored.read_error = false;
  if (store_.on_commit) store_.on_commit(line, stored);
}

void MemModel::apply_beat(Write& w, const WBeat& beat, uint64_t cycle) {
  int half = w.beats;
  if (half > 1) {
    Log::get().error("mem %d: more than two W beats for line %010llx", slice_, static_cast<unsigned long long>(w.line));
    return;
  }
  if (beat.last != (half == 1)) {
    Log::get().error("mem %d: WLAST %d on beat %d of line %010llx", slice_, beat.last, half,
                     static_cast<unsigned long long>(w.line));
  }
  if (beat.poison) {
    cover_.hit("mem.wuser_poison");
    uint64_t last = golden_.last_unclean(w.line, half);
    if (last != ~0ULL && last + poison_grace < cycle) {
      Log::get().error("mem %d: WUSER poison on half %d of line %010llx, which holds no poisoned data", slice_, half,
                       static_cast<unsigned long long>(w.line));
    }
  }
  std::copy(beat.data.begin(), beat.data.end(), w.data.begin() + 32 * half);
  w.strb |= static_cast<uint64_t>(beat.strb) << (32 * half);
  w.poison[half] = beat.poison;
  if (!commit_at_b) {
    std::array<uint8_t, kLineBytes> data{};
    std::copy(beat.data.begin(), beat.data.end(), data.begin() + 32 * half);
    bool poison[2] = {beat.poison, beat.poison};
    commit(w.line, data, static_cast<uint64_t>(beat.strb) << (32 * half), poison);
  }
  w.beats++;
  if (w.beats == 2) {
    if (!commit_at_b) store_.line(w.line).writes++;
    w.data_done = true;
    writes++;
    bool error = rng_.chance(p_write_error);
    if (error) {
      cover_.hit("mem.bresp_error");
      write_errors++;
    }
    int wait = write_latency >= 0 ? write_latency : latency / 2;
    uint64_t ready = cycle + static_cast<uint64_t>(wait + (jitter ? rng_.range(0, jitter) : 0));
    BResp b{w.id, w.line, ready, error, w.data, w.strb, {w.poison[0], w.poison[1]}};
    bresps_.push_back(b);
  }
}

void MemModel::reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  bresps_.clear();
  r_current_ = -1;
  b_current_ = -1;
  out_ = MemPinsOut();
}

void MemModel::sample(const MemPinsIn& in, uint64_t cycle) {
  if (out_.r_valid && !in.r_ready) r_stalls++;
  read_occupancy += reads_.size();
  // R
  if (out_.r_valid && in.r_ready) {
    Read& r = reads_[static_cast<size_t>(r_current_)];
    out_.r_valid = false;
    r.beat++;
    if (r.beat == 2) {
      reads_.erase(reads_.begin() + r_current_);
      r_current_ = -1;
    } else if (interleave) {
      r_current_ = -1;
    }
  }

  // B
  if (out_.b_valid && in.b_ready) {
    BResp done = bresps_[static_cast<size_t>(b_current_)];
    out_.b_valid = false;
    if (commit_at_b) {
      commit(done.line, done.data, done.strb, done.poison);
      store_.line(done.line).writes++;
    }
    bresps_.erase(bresps_.begin() + b_current_);
    b_current_ = -1;
    for (auto it = writes_.begin(); it != writes_.end(); ++it) {
      if (it->id == done.id && it->line == done.line && it->data_done) {
        writes_.erase(it);
        break;
      }
    }
  }

  // AR
  if (in.ar_valid && out_.ar_ready) {
    uint64_t line;
    reads++;
    for (const auto& r : reads_) {
      if (r.id == in.ar_id) {
        Log::get().error("mem %d: second read with ARID %d outstanding", slice_, in.ar_id);
        break;
      }
    }
    if (check_ax("AR", in.ar_addr, in.ar_len, in.ar_size, in.ar_burst, &line)) {
      for (const auto& w : writes_) {
        if (w.line == line) {
          Log::get().error("mem %d: read of line %010llx while a write of it is outstanding", slice_,
                           static_cast<unsigned long long>(line));
          break;
        }
      }
    }
    Read r{};
    r.id = in.ar_id;
    r.line = line;
    int wait = read_latency >= 0 ? read_latency : latency;
    int spread = read_jitter >= 0 ? read_jitter : jitter;
    r.ready = cycle + static_cast<uint64_t>(wait + (spread ? rng_.range(0, spread) : 0));
    r.beat = 0;
    Golden::BaseLine& stored = store_.line(line);
    stored.reads++;
    r.data = stored.data;
    r.error = stored.read_error;
    r.poison[0] = stored.poison[0];
    r.poison[1] = stored.poison[1];
    // poison kept in memory, from a poisoned write-back, poisons the whole line again
    if (r.error || r.poison[0] || r.poison[1]) {
      cover_.hit("mem.poisoned_line_read");
      golden_.poison_half(line, 0, false, cycle);
      golden_.poison_half(line, 1, false, cycle);
    }
    if (rng_.chance(p_read_error)) {
      r.error = true;
      cover_.hit("mem.rresp_error_injected");
      golden_.poison_half(line, 0, false, cycle);
      golden_.poison_half(line, 1, false, cycle);
    } else if (rng_.chance(p_read_poison)) {
      int half = rng_.range(0, 1);
      r.poison[half] = true;
      cover_.hit("mem.ruser_poison_injected");
      golden_.poison_half(line, 0, false, cycle);
      golden_.poison_half(line, 1, false, cycle);
    }
    reads_.push_back(r);
  }

  // AW
  if (in.aw_valid && out_.aw_ready) {
    uint64_t line;
    if (check_ax("AW", in.aw_addr, in.aw_len, in.aw_size, in.aw_burst, &line)) {
      for (const auto& w : writes_) {
        if (w.line == line && w.id != in.aw_id) {
          Log::get().error("mem %d: two writes of line %010llx outstanding with ids %d and %d", slice_,
                           static_cast<unsigned long long>(line), w.id, in.aw_id);
          break;
        }
      }
      for (const auto& r : reads_) {
        if (r.line == line) {
          Log::get().error("mem %d: write of line %010llx while a read of it is outstanding", slice_,
                           static_cast<unsigned long long>(line));
          break;
        }
      }
    }
    writes_.push_back({in.aw_id, line, 0, false, {}, 0, {false, false}});
    while (!early_w_.empty()) {
      Write* target = nullptr;
      for (auto& w : writes_) {
        if (!w.data_done) {
          target = &w;
          break;
        }
      }
      if (!target) break;
      WBeat beat = early_w_.front();
      early_w_.pop_front();
      apply_beat(*target, beat, cycle);
    }
  }

  // W
  if (in.w_valid && out_.w_ready) {
    WBeat beat{in.w_data, in.w_strb, in.w_last, in.w_poison};
    Write* target = nullptr;
    for (auto& w : writes_) {
      if (!w.data_done) {
        target = &w;
        break;
      }
    }
    if (target && early_w_.empty()) {
      apply_beat(*target, beat, cycle);
    } else {
      cover_.hit("mem.w_before_aw");
      early_w_.push_back(beat);
    }
  }
}

int MemModel::pick_read(uint64_t cycle) {
  std::vector<int> eligible;
  for (size_t i = 0; i < reads_.size(); i++) {
    const Read& r = reads_[i];
    if (r.ready > cycle) continue;
    bool older_same_id = false;
    for (size_t j = 0; j < i; j++) {
      if (reads_[j].id == r.id) older_same_id = true;
    }
    if (older_same_id) continue;
    if (interleave && r.beat == 1) {
      eligible.push_back(static_cast<int>(i));
      continue;
    }
    eligible.push_back(static_cast<int>(i));
    if (!reorder) break;
  }
  if (eligible.empty()) return -1;
  if (!reorder) return eligible.front();
  int pick = eligible[rng_.below(eligible.size())];
  if (pick != 0) cover_.hit("mem.read_reordered");
  return pick;
}

void MemModel::drive(MemPinsOut& out, uint64_t cycle) {
  // R
  if (!out_.r_valid && r_current_ < 0) r_current_ = pick_read(cycle);
  if (!out_.r_valid && r_current_ >= 0 && !rng_.chance(p_r_gap)) {
    const Read& r = reads_[static_cast<size_t>(r_current_)];
    out_.r_valid = true;
    out_.r_id = r.id;
    std::copy(r.data.begin() + 32 * r.beat, r.data.begin() + 32 * (r.beat + 1), out_.r_data.begin());
    out_.r_resp = r.error ? kSlvErr : kOkay;
    out_.r_poison = r.poison[r.beat];
    out_.r_last = (r.beat == 1);
  }

  // B
  if (!out_.b_valid) {
    for (size_t i = 0; i < bresps_.size(); i++) {
      const BResp& b = bresps_[i];
      bool older_same_id = false;
      for (size_t j = 0; j < i; j++) {
        if (bresps_[j].id == b.id) older_same_id = true;
      }
      if (b.ready <= cycle && !older_same_id) {
        b_current_ = static_cast<int>(i);
        out_.b_valid = true;
        out_.b_id = b.id;
        out_.b_resp = b.error ? kSlvErr : kOkay;
        if (reorder && rng_.chance(0.5)) continue;
        break;
      }
    }
  }

  out_.ar_ready = rng_.chance(p_ar_ready);
  out_.aw_ready = rng_.chance(p_aw_ready);
  out_.w_ready = rng_.chance(p_w_ready);
  out = out_;
}

}  // namespace ia
