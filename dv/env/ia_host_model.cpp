#include "ia_host_model.h"

#include <algorithm>
#include <cstddef>

namespace ia {

namespace {

const char* const kDrspNames[] = {"GO_S", "GO_E", "WbCmp", "op3"};
const char* const kDbiNames[] = {"BISnpInv", "BISnpData"};

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace

void HostModel::reset() {
  for (auto& a : agents_) a.clear();
  link_up_ = false;
  block_level_ = false;
  link_up_cycle_ = 0;
  block_rise_cycle_ = 0;
  first_credit_cycle_ = 0;
  credits_.fill(0);
  owed_.fill(0);
  given_.fill(0);
  hreq_q_.clear();
  hwb_q_.clear();
  hrsp_q_.clear();
  goacks_due_.clear();
  hdat_q_.clear();
  open_beats_.clear();
  open_per_slice_.fill(0);
  bi_open_.clear();
  go_open_.clear();
  dbi_in_.clear();
  drsp_in_.clear();
  forced_.clear();
  hold_delivery.fill(false);
  golden_.host_release_all();
  out_ = HostPinsOut();
}

const HostModel::Line* HostModel::find(int agent, uint64_t line) const {
  auto it = agents_[agent].find(line);
  return it == agents_[agent].end() ? nullptr : &it->second;
}

HostState HostModel::state(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l ? l->state : HostState::kI;
}

bool HostModel::copy_of(int agent, uint64_t line, std::array<uint8_t, kLineBytes>* data) const {
  const Line* l = find(agent, line);
  if (!l || l->state == HostState::kI) return false;
  *data = l->data;
  return true;
}

bool HostModel::busy(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l && (l->req || l->wb || l->ack_queued || l->bi_held || l->bi_answer_queued);
}

bool HostModel::idle() const {
  if (!hreq_q_.empty() || !hwb_q_.empty() || !hrsp_q_.empty() || !hdat_q_.empty() || !goacks_due_.empty()) {
    return false;
  }
  if (!dbi_in_.empty() || !drsp_in_.empty() || !forced_.empty()) return false;
  for (const auto& a : agents_) {
    for (const auto& kv : a) {
      const Line& l = kv.second;
      if (l.req || l.wb || l.ack_queued || l.bi_held || l.bi_answer_queued || l.pin_wb || l.pin_bi) return false;
    }
  }
  return true;
}

bool HostModel::credits_full() const {
  return link_up_ && credits_[0] == kHreqCredits && credits_[1] == kHwbCredits && credits_[2] == kHrspCredits &&
         credits_[3] == kHdatCredits && owed_ == std::array<int, 3>{0, 0, 0} && given_ == cfg.outbound_credits;
}

std::vector<uint64_t> HostModel::held_lines(int agent) const {
  std::vector<uint64_t> lines;
  for (const auto& kv : agents_[agent]) {
    if (kv.second.state != HostState::kI) lines.push_back(kv.first);
  }
  return lines;
}

void HostModel::held_pairs(std::vector<std::pair<int, uint64_t>>* out) const {
  out->clear();
  for (int a = 0; a < kNumAgents; a++) {
    for (const auto& kv : agents_[a]) {
      if (kv.second.state != HostState::kI) out->push_back({a, kv.first});
    }
  }
}

bool HostModel::bi_outstanding(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l && l->pin_bi;
}

uint64_t HostModel::request_sent(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l ? l->req_sent : 0;
}

uint64_t HostModel::go_cycle(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l ? l->pin_go_cycle : 0;
}

uint64_t HostModel::goack_cycle(int agent, uint64_t line) const {
  const Line* l = find(agent, line);
  return l ? l->pin_ack_cycle : 0;
}

uint64_t HostModel::oldest_pending(uint64_t now) const {
  uint64_t oldest = now;
  for (const auto& a : agents_) {
    for (const auto& kv : a) {
      if (kv.second.req) oldest = std::min(oldest, kv.second.req_queued);
    }
  }
  return oldest;
}

void HostModel::check_single_writer() const {
  std::map<uint64_t, int> writers, readers;
  for (int a = 0; a < kNumAgents; a++) {
    for (const auto& kv : agents_[a]) {
      if (kv.second.state == HostState::kE || kv.second.state == HostState::kM) writers[kv.first]++;
      if (kv.second.state == HostState::kS) readers[kv.first]++;
    }
  }
  for (const auto& kv : writers) {
    if (kv.second > 1 || readers.count(kv.first)) {
      Log::get().error("host: line %09llx has %d agents in E or M and %d in S", ull(kv.first), kv.second,
                       readers.count(kv.first) ? readers[kv.first] : 0);
    }
  }
}

void HostModel::check_copies(uint64_t now) {
  golden_.host_reading = true;
  for (int a = 0; a < kNumAgents; a++) {
    for (const auto& kv : agents_[a]) {
      const Line& l = kv.second;
      if (l.state != HostState::kS && l.state != HostState::kE) continue;
      uint64_t base = kv.first << 6;
      for (int b = 0; b < kLineBytes; b++) {
        uint64_t addr = base + static_cast<uint64_t>(b);
        if (l.poison[b / 32] || golden_.tainted(addr)) continue;
        uint8_t expect = 0;
        if (!golden_.check_byte(addr, l.data[b], now, now, &expect)) {
          Log::get().error("host: agent %d holds line %09llx in %s with byte %d %02x, but the line has been written "
                           "since (expected %02x); the block did not invalidate the copy",
                           a, ull(kv.first), l.state == HostState::kS ? "S" : "E", b, l.data[b], expect);
          break;
        }
      }
    }
  }
  golden_.host_reading = false;
}

bool HostModel::check_stalled(uint64_t now, uint64_t limit) {
  bool ok = true;
  for (int a = 0; a < kNumAgents && ok; a++) {
    for (const auto& kv : agents_[a]) {
      const Line& l = kv.second;
      if (l.req && now - l.req_queued > limit) {
        Log::get().error("host: agent %d %s of line %09llx outstanding for %llu cycles (sent at %llu, GO %d, beats %d)",
                         a, l.req_op == kRdOwn ? "RdOwn" : "RdShared", ull(kv.first), ull(now - l.req_queued),
                         ull(l.req_sent), l.go_seen, l.beats);
        ok = false;
        break;
      }
      if (l.wb && now - l.wb_queued > limit) {
        Log::get().error("host: agent %d %s of line %09llx has had no WbCmp for %llu cycles", a,
                         l.wb_op == kDirtyEvict ? "DirtyEvict" : "CleanEvict", ull(kv.first), ull(now - l.wb_queued));
        ok = false;
        break;
      }
    }
  }
  return ok;
}

void HostModel::describe(FILE* out) const {
  std::fprintf(out, "host: link %d credits held %d %d %d %d, owed %d %d %d, block holds %d %d %d, queued %zu %zu %zu %zu\n",
               link_up_, credits_[0], credits_[1], credits_[2], credits_[3], owed_[0], owed_[1], owed_[2], given_[0],
               given_[1], given_[2], hreq_q_.size(), hwb_q_.size(), hrsp_q_.size(), hdat_q_.size());
}

// AGENT ACTIONS
bool HostModel::read_shared(int agent, uint64_t line) {
  if (busy(agent, line) || state(agent, line) != HostState::kI) return false;
  Line& l = entry(agent, line);
  l.req = true;
  l.req_op = kRdShared;
  l.req_queued = cycle_;
  l.req_sent = 0;
  l.go_seen = false;
  l.beats = 0;
  hreq_q_.push_back({{agent, kRdShared, line}, {}, true});
  return true;
}

bool HostModel::read_own(int agent, uint64_t line) {
  HostState s = state(agent, line);
  if (busy(agent, line) || s == HostState::kE || s == HostState::kM) return false;
  Line& l = entry(agent, line);
  l.req = true;
  l.req_op = kRdOwn;
  l.req_queued = cycle_;
  l.req_sent = 0;
  l.go_seen = false;
  l.beats = 0;
  if (s == HostState::kS) cover_.hit("host.upgrade");
  hreq_q_.push_back({{agent, kRdOwn, line}, {}, true});
  return true;
}

bool HostModel::evict(int agent, uint64_t line, bool silent) {
  if (busy(agent, line) || state(agent, line) == HostState::kI) return false;
  Line& l = entry(agent, line);
  if (silent && l.state != HostState::kM) {
    cover_.hit(l.state == HostState::kS ? "host.silent_drop_s" : "host.silent_drop_e");
    release(agent, line, l);
    return true;
  }
  l.wb = true;
  l.wb_queued = cycle_;
  OutMsg msg{{agent, l.state == HostState::kM ? kDirtyEvict : kCleanEvict, line}, {}, true};
  l.wb_op = msg.msg.op;
  if (l.state == HostState::kM) {
    msg.beats = beats_of(agent, line, l);
    close_write(l, line);
    cover_.hit("host.dirty_evict");
  } else {
    cover_.hit("host.clean_evict");
  }
  release(agent, line, l);
  hwb_q_.push_back(msg);
  return true;
}

bool HostModel::store(int agent, uint64_t addr, uint8_t value) {
  uint64_t line = addr >> 6;
  HostState s = state(agent, line);
  if (busy(agent, line) || (s != HostState::kE && s != HostState::kM)) return false;
  Line& l = entry(agent, line);
  if (!l.write_open) {
    l.wid = golden_.open_write(-2 - agent, 0, cycle_);
    l.write_open = true;
  }
  l.data[addr & 63] = value;
  golden_.write_byte(l.wid, addr, value);
  l.state = HostState::kM;
  return true;
}

bool HostModel::store_line(int agent, uint64_t line) {
  HostState s = state(agent, line);
  if (busy(agent, line) || (s != HostState::kE && s != HostState::kM)) return false;
  for (int b = 0; b < kLineBytes; b++) store(agent, (line << 6) + static_cast<uint64_t>(b), static_cast<uint8_t>(rng_.next()));
  Line& l = entry(agent, line);
  for (int h = 0; h < 2; h++) {
    golden_.write_full_half(l.wid, (line << 6) + 32 * static_cast<uint64_t>(h));
    l.poison[h] = false;
  }
  return true;
}

bool HostModel::poison_half(int agent, uint64_t line, int half) {
  HostState s = state(agent, line);
  if (busy(agent, line) || (s != HostState::kE && s != HostState::kM)) return false;
  Line& l = entry(agent, line);
  if (!l.write_open) {
    l.wid = golden_.open_write(-2 - agent, 0, cycle_);
    l.write_open = true;
  }
  l.poison[half] = true;
  l.state = HostState::kM;
  cover_.hit("host.agent_poison");
  return true;
}

void HostModel::send_raw_request(int agent, int op, uint64_t line) {
  hreq_q_.push_back({{agent, op, line}, {}, false});
}

void HostModel::send_raw_writeback(int agent, int op, uint64_t line, const std::array<uint8_t, kLineBytes>* data) {
  // the block answers every writeback with WbCmp, so the agent waits for it as for its own
  Line& l = entry(agent, line);
  l.wb = true;
  l.wb_op = op;
  l.wb_queued = cycle_;
  OutMsg msg{{agent, op, line}, {}, true};
  if (op == kDirtyEvict) {
    for (int h = 0; h < 2; h++) {
      HostData d;
      d.agent = agent;
      d.line = line;
      d.half = h;
      if (data) std::copy(data->begin() + 32 * h, data->begin() + 32 * (h + 1), d.data.begin());
      msg.beats.push_back(d);
    }
  }
  hwb_q_.push_back(msg);
}

void HostModel::send_raw_response(int agent, int op, uint64_t line, const std::array<uint8_t, kLineBytes>* data) {
  OutMsg msg{{agent, op, line}, {}, false};
  if (op == kRspIFwdM || op == kRspSFwdM) {
    for (int h = 0; h < 2; h++) {
      HostData d;
      d.agent = agent;
      d.line = line;
      d.half = h;
      if (data) std::copy(data->begin() + 32 * h, data->begin() + 32 * (h + 1), d.data.begin());
      msg.beats.push_back(d);
    }
  }
  hrsp_q_.push_back(msg);
}

void HostModel::force_pins(const HostPinsOut& pins) { forced_.push_back(pins); }

// HELPERS
std::vector<HostData> HostModel::beats_of(int agent, uint64_t line, const Line& l) const {
  std::vector<HostData> beats;
  for (int h = 0; h < 2; h++) {
    HostData d;
    d.agent = agent;
    d.line = line;
    d.half = h;
    d.poison = l.poison[h];
    std::copy(l.data.begin() + 32 * h, l.data.begin() + 32 * (h + 1), d.data.begin());
    beats.push_back(d);
  }
  return beats;
}

// The block takes the dirty data in the slice order no earlier than the agent gives it up.
// A half the agent rewrote whole and then found corrupt is poisoned, so the poison goes on after the write closes.
void HostModel::close_write(Line& l, uint64_t line) {
  if (l.write_open) {
    golden_.close_write(l.wid, cycle_);
    l.write_open = false;
  }
  for (int h = 0; h < 2; h++) {
    if (l.poison[h]) golden_.poison_half(line << 6, h, true, cycle_);
  }
}

void HostModel::release(int agent, uint64_t line, Line& l) {
  l.state = HostState::kI;
  golden_.host_release(line << 6, agent);
}

// SNOOPS
void HostModel::answer_snoop(int agent, const HostMsg& snoop, uint64_t cycle) {
  Line& l = entry(agent, snoop.line);
  bool dirty = (l.state == HostState::kM);
  bool keep = snoop.op == kSnpData && l.state != HostState::kI && rng_.chance(cfg.p_keep);
  if (on_snoop) on_snoop(agent, snoop.line, dirty);
  int op;
  if (snoop.op == kSnpInv) {
    op = dirty ? kRspIFwdM : kRspI;
    if (wrong_answer_once && !dirty && l.state != HostState::kI) {
      // RspS to BISnpInv breaks the rules; the block drops it, so the right answer follows
      wrong_answer_once = false;
      wrong_answers_sent++;
      hrsp_q_.push_back({{agent, kRspS, snoop.line}, {}, false});
      cover_.hit("host.wrong_answer_sent");
    }
  } else if (dirty) {
    op = keep ? kRspSFwdM : kRspIFwdM;
  } else {
    op = keep ? kRspS : kRspI;
  }
  OutMsg msg{{agent, op, snoop.line}, {}, true};
  msg.answers_bi = true;
  if (dirty) {
    msg.beats = beats_of(agent, snoop.line, l);
    close_write(l, snoop.line);
  }
  if (keep) {
    l.state = HostState::kS;
    golden_.host_hold(snoop.line << 6, agent, false, cycle);
  } else {
    release(agent, snoop.line, l);
  }
  l.bi_answer_queued = true;
  hrsp_q_.push_back(msg);
  snoops_answered++;
  cover_.hit(snoop.op == kSnpInv ? "host.snoop_inv" : "host.snoop_data");
  if (dirty) cover_.hit("host.snoop_dirty");
}

void HostModel::finish_go(int agent, uint64_t line, uint64_t cycle) {
  Line& l = entry(agent, line);
  if (!l.req || !l.go_seen || l.beats != 3) return;
  bool exclusive = (l.go_op == kGoE);
  if (l.write_open) close_write(l, line);
  check_entry(agent, line, exclusive);
  l.state = exclusive ? HostState::kE : HostState::kS;
  l.data = l.incoming;
  l.poison[0] = l.incoming_poison[0];
  l.poison[1] = l.incoming_poison[1];
  l.req = false;
  l.ack_queued = true;
  golden_.host_hold(line << 6, agent, exclusive, cycle);
  const std::pair<int, int>& own = cfg.agent_goack_delay[agent];
  int delay = own.second > 0 ? draw_delay(own.first, own.second) : draw_delay(cfg.goack_delay_min, cfg.goack_delay_max);
  if (delay > 1) {
    goacks_due_.push_back({cycle + static_cast<uint64_t>(delay), {{agent, kGoAck, line}, {}, true}});
  } else {
    hrsp_q_.push_back({{agent, kGoAck, line}, {}, true});
  }
  requests_done++;
  if (on_grant) on_grant(agent, line);
  cover_.hit(exclusive ? "host.go_e" : "host.go_s");
}

// SINGLE WRITER
// The block sends a GO only after every answer it waits for, and each answer leaves its agent after the
// back-invalidate was delivered, so the other agents' copies are already gone when the GO reaches the pins. A
// back-invalidate of the line still unanswered means another transaction, or a victim, holds the line.
void HostModel::check_grant(int agent, int op, uint64_t line) {
  for (int a = 0; a < kNumAgents; a++) {
    const Line* other = find(a, line);
    if (!other) continue;
    if (other->pin_bi) {
      Log::get().error("host: %s to agent %d for line %09llx while the back-invalidate to agent %d is unanswered",
                       kDrspNames[op & 3], agent, ull(line), a);
    }
    if (a == agent) continue;
    if (other->pin_ack || (other->pin_req && other->pin_go)) {
      Log::get().error("host: %s to agent %d for line %09llx while the grant to agent %d awaits its GOAck",
                       kDrspNames[op & 3], agent, ull(line), a);
    }
    bool writer = other->state == HostState::kE || other->state == HostState::kM;
    if ((op == kGoE && other->state != HostState::kI) || writer) {
      Log::get().error("host: %s to agent %d for line %09llx while agent %d holds it in %s", kDrspNames[op & 3], agent,
                       ull(line), a, writer ? (other->state == HostState::kE ? "E" : "M") : "S");
    }
  }
}

void HostModel::check_entry(int agent, uint64_t line, bool exclusive) {
  for (int a = 0; a < kNumAgents; a++) {
    if (a == agent) continue;
    HostState s = state(a, line);
    if ((exclusive && s != HostState::kI) || s == HostState::kE || s == HostState::kM) {
      Log::get().error("host: agent %d takes line %09llx in %s while agent %d holds it in %s", agent, ull(line),
                       exclusive ? "E" : "S", a, s == HostState::kS ? "S" : s == HostState::kE ? "E" : "M");
    }
  }
}

// LINK
void HostModel::pin_checks(const HostPinsIn& in, uint64_t cycle) {
  if (in.dbi_valid) {
    Line& l = entry(in.dbi.agent, in.dbi.line);
    if (l.pin_bi) {
      Log::get().error("host: %s to agent %d for line %09llx while its earlier back-invalidate is unanswered",
                       kDbiNames[in.dbi.op & 1], in.dbi.agent, ull(in.dbi.line));
    }
    if (l.pin_ack || (l.pin_req && l.pin_go)) {
      Log::get().error("host: %s to agent %d for line %09llx whose grant is in flight (GO %d, beats %d, GOAck %s)",
                       kDbiNames[in.dbi.op & 1], in.dbi.agent, ull(in.dbi.line), l.pin_go, l.pin_beats,
                       l.pin_ack ? "not yet sent" : "not due");
    }
    if (l.pin_wb) cover_.hit("host.bi_crosses_writeback");
    if (l.pin_req) cover_.hit("host.bi_while_request");
    l.pin_bi = true;
    bi_open_.insert({in.dbi.agent, in.dbi.line});
  }
  if (in.drsp_valid) {
    Line& l = entry(in.drsp.agent, in.drsp.line);
    const char* name = kDrspNames[in.drsp.op & 3];
    if (in.drsp.op == kWbCmp) {
      if (!l.pin_wb) {
        Log::get().error("host: WbCmp to agent %d for line %09llx with no writeback outstanding", in.drsp.agent,
                         ull(in.drsp.line));
      } else if (l.pin_wb_beats_left > 0) {
        Log::get().error("host: WbCmp to agent %d for line %09llx before both data beats were sent", in.drsp.agent,
                         ull(in.drsp.line));
      }
      l.pin_wb = false;
    } else if (in.drsp.op == kGoS || in.drsp.op == kGoE) {
      if (!l.pin_req || l.pin_go) {
        Log::get().error("host: %s to agent %d for line %09llx with no request outstanding", name, in.drsp.agent,
                         ull(in.drsp.line));
      } else if (in.drsp.op != (l.req_op == kRdOwn ? kGoE : kGoS)) {
        Log::get().error("host: %s to agent %d answers %s of line %09llx", name, in.drsp.agent,
                         l.req_op == kRdOwn ? "RdOwn" : "RdShared", ull(in.drsp.line));
      }
      check_grant(in.drsp.agent, in.drsp.op, in.drsp.line);
      go_open_.insert({in.drsp.agent, in.drsp.line});
      l.pin_go = true;
      l.pin_go_cycle = cycle;
    } else {
      Log::get().error("host: DRSP op %d to agent %d is not defined", in.drsp.op, in.drsp.agent);
    }
  }
  if (in.ddat_valid) {
    Line& l = entry(in.ddat.agent, in.ddat.line);
    int bit = 1 << in.ddat.half;
    if (!l.pin_req) {
      Log::get().error("host: DDAT half %d to agent %d for line %09llx with no request outstanding", in.ddat.half,
                       in.ddat.agent, ull(in.ddat.line));
    } else if (!l.pin_go) {
      Log::get().error("host: DDAT half %d to agent %d for line %09llx before its GO", in.ddat.half, in.ddat.agent,
                       ull(in.ddat.line));
    } else if (l.pin_beats & bit) {
      Log::get().error("host: second DDAT half %d to agent %d for line %09llx", in.ddat.half, in.ddat.agent,
                       ull(in.ddat.line));
    } else if (in.ddat.half == 1 && !(l.pin_beats & 1)) {
      Log::get().error("host: DDAT half 1 to agent %d for line %09llx before half 0", in.ddat.agent,
                       ull(in.ddat.line));
    } else {
      check_data(in.ddat, l, cycle);
    }
    l.pin_beats |= bit;
    if (l.pin_go && l.pin_beats == 3) {
      l.pin_req = false;
      l.pin_ack = true;
      l.pin_go = false;
      l.pin_beats = 0;
    }
  }
}

void HostModel::check_data(const HostData& d, const Line& l, uint64_t cycle) {
  uint64_t base = (d.line << 6) + 32 * static_cast<uint64_t>(d.half);
  uint64_t line_base = d.line << 6;
  Poison poison = golden_.poison_of(base);
  if (d.poison) {
    cover_.hit("host.go_poisoned");
    if (golden_.last_unclean(line_base, d.half) < l.req_sent) {
      Log::get().error("host: GO data half %d of line %09llx to agent %d is poisoned, but was never poisoned", d.half,
                       ull(d.line), d.agent);
    }
    return;
  }
  if (poison == Poison::kSure) {
    Log::get().error("host: GO data half %d of line %09llx to agent %d is not poisoned, but the half is", d.half,
                     ull(d.line), d.agent);
    return;
  }
  golden_.host_reading = true;
  for (int b = 0; b < kBeatBytes; b++) {
    uint64_t addr = base + static_cast<uint64_t>(b);
    if (poison != Poison::kClean && golden_.tainted(addr)) continue;
    uint8_t expect = 0;
    if (!golden_.check_byte(addr, d.data[b], l.req_sent, cycle, &expect)) {
      Log::get().error("host: agent %d line %09llx byte %d data %02x, expected %02x (request sent at %llu)", d.agent,
                       ull(d.line), 32 * d.half + b, d.data[b], expect, ull(l.req_sent));
      break;
    }
  }
  golden_.host_reading = false;
}

void HostModel::deliver(const Inbound& item, uint64_t cycle) {
  if (item.kind == 0) {
    owed_[0]++;
    Line& l = entry(item.msg.agent, item.msg.line);
    if (l.wb) {
      // held until WbCmp, then answered with RspI
      l.bi_held = true;
      l.bi = item.msg;
      cover_.hit("host.bi_held_for_wbcmp");
    } else {
      answer_snoop(item.msg.agent, item.msg, cycle);
    }
    return;
  }
  if (item.kind == 1) {
    owed_[1]++;
    Line& l = entry(item.msg.agent, item.msg.line);
    if (item.msg.op == kWbCmp) {
      if (l.wb) {
        l.wb = false;
        writebacks_done++;
        cover_.hit("host.wbcmp");
        if (l.bi_held) {
          l.bi_held = false;
          answer_snoop(item.msg.agent, l.bi, cycle);
        }
      }
      return;
    }
    if (l.req) {
      l.go_seen = true;
      l.go_op = item.msg.op;
      finish_go(item.msg.agent, item.msg.line, cycle);
    }
    return;
  }
  owed_[2]++;
  Line& l = entry(item.data.agent, item.data.line);
  if (!l.req) return;
  std::copy(item.data.data.begin(), item.data.data.end(), l.incoming.begin() + 32 * item.data.half);
  l.incoming_poison[item.data.half] = item.data.poison;
  l.beats |= 1 << item.data.half;
  finish_go(item.data.agent, item.data.line, cycle);
}

// An agent takes its back-invalidates in the order they were sent, and each waits for its own due cycle only
// behind those of the same agent.
void HostModel::deliver_per_agent(uint64_t cycle) {
  std::array<bool, kNumAgents> blocked{};
  size_t i = 0;
  while (i < dbi_in_.size()) {
    int agent = dbi_in_[i].msg.agent;
    if (blocked[agent] || dbi_in_[i].due > cycle || hold_delivery[agent] || !rng_.chance(cfg.p_deliver)) {
      blocked[agent] = true;
      i++;
      continue;
    }
    Inbound item = dbi_in_[i];
    dbi_in_.erase(dbi_in_.begin() + static_cast<std::ptrdiff_t>(i));
    deliver(item, cycle);
  }
}

void HostModel::sample(const HostPinsIn& in, uint64_t cycle) {
  cycle_ = cycle;
  bool own_level = out_.link_ready_i;
  if (in.link_ready_o) cover_.hit("host.link_ready");
  if (block_level_ && !in.link_ready_o) Log::get().error("host: host_link_ready_o fell without a reset");
  if (!block_level_ && in.link_ready_o) {
    block_rise_cycle_ = cycle;
    if (own_level && cycle > link_rise_cycle) cover_.hit("host.link_rose_first");
    if (cycle == link_rise_cycle) cover_.hit("host.link_rose_together");
    if (!own_level) cover_.hit("host.block_rose_first");
  }
  block_level_ = in.link_ready_o;
  bool both = own_level && in.link_ready_o;
  bool any_credit = in.hreq_credit || in.hwb_credit || in.hrsp_credit || in.hdat_credit;
  bool any_out = in.dbi_valid || in.drsp_valid || in.ddat_valid;
  if (!both && (any_credit || any_out)) {
    Log::get().error("host: credit or message while a link level is low (levels %d%d, credits %d%d%d%d, messages %d%d%d)",
                     own_level, in.link_ready_o, in.hreq_credit, in.hwb_credit, in.hrsp_credit, in.hdat_credit,
                     in.dbi_valid, in.drsp_valid, in.ddat_valid);
    return;
  }
  if (!both) return;
  if (!link_up_) {
    link_up_ = true;
    link_up_cycle_ = cycle;
    for (int k = 0; k < 3; k++) owed_[k] = cfg.outbound_credits[k];
  }

  if (in.hreq_credit && first_credit_cycle_ == 0) first_credit_cycle_ = cycle;
  credits_[0] += in.hreq_credit;
  credits_[1] += in.hwb_credit;
  credits_[2] += in.hrsp_credit;
  credits_[3] += in.hdat_credit;
  if (credits_[0] > kHreqCredits || credits_[1] > kHwbCredits || credits_[2] > kHrspCredits ||
      credits_[3] > kHdatCredits) {
    Log::get().error("host: the block granted more credits than it holds (HREQ %d HWB %d HRSP %d HDAT %d)", credits_[0],
                     credits_[1], credits_[2], credits_[3]);
  }
  if (any_credit || any_out) last_activity_ = cycle;

  // messages from the block, each uses one credit that the link granted
  const bool valid[3] = {in.dbi_valid, in.drsp_valid, in.ddat_valid};
  const char* const names[3] = {"DBI", "DRSP", "DDAT"};
  for (int k = 0; k < 3; k++) {
    if (valid[k] && --given_[k] < 0) {
      Log::get().error("host: %s message sent without a credit", names[k]);
      given_[k] = 0;
    }
  }
  pin_checks(in, cycle);
  bool per_agent = false;
  for (const auto& own : cfg.agent_answer_delay) per_agent = per_agent || own.second > 0;
  if (in.dbi_valid) {
    const std::pair<int, int>& own = cfg.agent_answer_delay[in.dbi.agent];
    const std::pair<int, int>& own_data = cfg.agent_snoop_data_delay[in.dbi.agent];
    int delay = in.dbi.op == kSnpData && own_data.second > 0 ? draw_delay(own_data.first, own_data.second)
                : own.second > 0                           ? draw_delay(own.first, own.second)
                                                           : draw_delay(cfg.answer_delay_min, cfg.answer_delay_max);
    if (on_back_invalidate) on_back_invalidate(in.dbi, cycle);
    dbi_in_.push_back({0, in.dbi, {}, cycle + static_cast<uint64_t>(delay - 1)});
  }
  if (in.drsp_valid) drsp_in_.push_back({1, in.drsp, {}});
  if (in.ddat_valid) drsp_in_.push_back({2, {}, in.ddat});

  // delivery to the agents, in order within a channel
  bool dbi_turn = cfg.dbi_first || (!cfg.drsp_first && rng_.chance(0.5));
  for (int pass = 0; pass < 2; pass++) {
    auto& queue = (pass == 0) == dbi_turn ? dbi_in_ : drsp_in_;
    if (per_agent && &queue == &dbi_in_) {
      deliver_per_agent(cycle);
      continue;
    }
    while (!queue.empty()) {
      const Inbound& head = queue.front();
      int agent = head.kind == 2 ? head.data.agent : head.msg.agent;
      if (head.due > cycle || hold_delivery[agent] || !rng_.chance(cfg.p_deliver)) break;
      Inbound item = head;
      queue.pop_front();
      deliver(item, cycle);
    }
  }
}

void HostModel::drive(HostPinsOut& out, uint64_t cycle) {
  cycle_ = cycle;
  out_ = HostPinsOut();
  out_.link_ready_i = link_level(cycle);
  if (!forced_.empty()) {
    // a message or credit that the rules do not allow, driven whatever the levels and credits
    bool level = out_.link_ready_i;
    out_ = forced_.front();
    out_.link_ready_i = level;
    forced_.pop_front();
    out = out_;
    return;
  }
  if (link_up_) {
    for (auto it = goacks_due_.begin(); it != goacks_due_.end();) {
      if (it->first <= cycle) {
        hrsp_q_.push_back(it->second);
        it = goacks_due_.erase(it);
      } else {
        ++it;
      }
    }
    if (!hreq_q_.empty() && credits_[0] > 0 && rng_.chance(cfg.p_send)) {
      OutMsg msg = hreq_q_.front();
      hreq_q_.pop_front();
      credits_[0]--;
      out_.hreq_valid = true;
      out_.hreq = msg.msg;
      if (msg.tracked) {
        Line& l = entry(msg.msg.agent, msg.msg.line);
        l.req_sent = cycle;
        l.pin_req = true;
        l.pin_go = false;
        l.pin_beats = 0;
      }
      if (cycle == first_credit_cycle_ + 1) cover_.hit("host.message_on_first_credit");
    }
    if (!hwb_q_.empty() && credits_[1] > 0 && rng_.chance(cfg.p_send)) {
      OutMsg msg = hwb_q_.front();
      hwb_q_.pop_front();
      credits_[1]--;
      out_.hwb_valid = true;
      out_.hwb = msg.msg;
      Line& l = entry(msg.msg.agent, msg.msg.line);
      l.pin_wb = true;
      l.pin_wb_beats_left = static_cast<int>(msg.beats.size());
      queue_beats(msg.beats, cycle, true);
    }
    if (!hrsp_q_.empty() && credits_[2] > 0 && rng_.chance(cfg.p_send)) {
      OutMsg msg = hrsp_q_.front();
      hrsp_q_.pop_front();
      credits_[2]--;
      out_.hrsp_valid = true;
      out_.hrsp = msg.msg;
      Line& l = entry(msg.msg.agent, msg.msg.line);
      if (msg.tracked && msg.msg.op == kGoAck) {
        l.ack_queued = false;
        l.pin_ack = false;
        l.pin_ack_cycle = cycle;
        go_open_.erase({msg.msg.agent, msg.msg.line});
      }
      if (msg.answers_bi) {
        l.bi_answer_queued = false;
        l.pin_bi = false;
        bi_open_.erase({msg.msg.agent, msg.msg.line});
      }
      queue_beats(msg.beats, cycle, false);
    }
    // beats go out no earlier than their message, in any order
    for (auto it = hdat_q_.begin(); it != hdat_q_.end(); ++it) {
      if (it->ready > cycle || credits_[3] == 0) continue;
      auto key = std::make_pair(it->data.agent, it->data.line);
      int slice = slice_of(it->data.line & la_mask());
      auto open = open_beats_.find(key);
      if (open == open_beats_.end()) {
        if (cfg.max_open_per_slice > 0 && open_per_slice_[slice] >= cfg.max_open_per_slice) continue;
        open_beats_[key] = slice;
        open_per_slice_[slice]++;
        if (open_per_slice_[slice] == 8) cover_.hit("host.eight_open_messages");
      } else {
        open_beats_.erase(open);
        open_per_slice_[slice]--;
      }
      credits_[3]--;
      out_.hdat_valid = true;
      out_.hdat = it->data;
      if (it->writeback) {
        Line& l = entry(it->data.agent, it->data.line);
        l.pin_wb_beats_left--;
      }
      hdat_q_.erase(it);
      break;
    }
    if (owed_[0] > 0) {
      out_.dbi_credit = true;
      owed_[0]--;
      given_[0]++;
    }
    if (owed_[1] > 0) {
      out_.drsp_credit = true;
      owed_[1]--;
      given_[1]++;
    }
    if (owed_[2] > 0) {
      out_.ddat_credit = true;
      owed_[2]--;
      given_[2]++;
    }
  }
  if (out_.hreq_valid || out_.hwb_valid || out_.hrsp_valid || out_.hdat_valid) last_activity_ = cycle;
  out = out_;
}

void HostModel::queue_beats(const std::vector<HostData>& beats, uint64_t cycle, bool writeback) {
  if (beats.empty()) return;
  bool swap = rng_.chance(cfg.p_beat_swap);
  for (size_t i = 0; i < beats.size(); i++) {
    const HostData& d = beats[swap ? beats.size() - 1 - i : i];
    uint64_t ready = cycle + static_cast<uint64_t>(rng_.range(0, cfg.beat_gap));
    if (i > 0) ready += static_cast<uint64_t>(cfg.second_beat_delay);
    hdat_q_.push_back({d, ready, writeback});
  }
  if (swap) cover_.hit("host.beats_swapped");
}

}  // namespace ia
