#include "ia_host_model.h"

namespace ia {

// inbound buffer sizes of the host package
constexpr int kHreqCredits = 8;
constexpr int kHwbCredits = 8;
constexpr int kHrspCredits = 8;
constexpr int kHdatCredits = 16;

void HostModel::reset() {
  for (auto& a : agents_) a.clear();
  link_up_ = false;
  block_level_ = false;
  credits_hreq_ = credits_hwb_ = credits_hrsp_ = credits_hdat_ = 0;
  owed_dbi_ = owed_drsp_ = owed_ddat_ = 0;
  given_dbi_ = given_drsp_ = given_ddat_ = 0;
  hreq_q_.clear();
  hwb_q_.clear();
  hrsp_q_.clear();
  hdat_q_.clear();
  out_ = HostPinsOut();
}

bool HostModel::idle() const {
  if (!hreq_q_.empty() || !hwb_q_.empty() || !hrsp_q_.empty() || !hdat_q_.empty()) return false;
  for (const auto& a : agents_) {
    for (const auto& kv : a) {
      if (kv.second.pending) return false;
    }
  }
  return true;
}

HostState HostModel::state(int agent, uint64_t line) const {
  auto it = agents_[agent].find(line);
  return it == agents_[agent].end() ? HostState::kI : it->second.state;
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
      Log::get().error("host: line %09llx has %d writers and %d readers", static_cast<unsigned long long>(kv.first),
                       kv.second, readers.count(kv.first) ? readers[kv.first] : 0);
    }
  }
}

// REQUESTS
bool HostModel::read_shared(int agent, uint64_t line) {
  Line& l = entry(agent, line);
  if (l.pending || l.state != HostState::kI) return false;
  l.pending = true;
  l.pending_op = kRdShared;
  l.go_seen = false;
  l.data_beats = 0;
  l.issue_cycle = cycle_;
  hreq_q_.push_back({agent, kRdShared, line});
  return true;
}

bool HostModel::read_own(int agent, uint64_t line) {
  Line& l = entry(agent, line);
  if (l.pending || l.state == HostState::kE || l.state == HostState::kM) return false;
  l.pending = true;
  l.pending_op = kRdOwn;
  l.go_seen = false;
  l.data_beats = 0;
  l.issue_cycle = cycle_;
  hreq_q_.push_back({agent, kRdOwn, line});
  return true;
}

bool HostModel::evict(int agent, uint64_t line) {
  Line& l = entry(agent, line);
  if (l.pending || l.state == HostState::kI) return false;
  if (l.state == HostState::kS) {
    // clean lines may be dropped silently
    l.state = HostState::kI;
    cover_.hit("host.silent_drop");
    return true;
  }
  l.pending = true;
  l.pending_wb = true;
  if (l.state == HostState::kM) {
    hwb_q_.push_back({agent, kDirtyEvict, line});
    for (int h = 0; h < 2; h++) {
      HostData d;
      d.agent = agent;
      d.line = line;
      d.half = h;
      std::copy(l.data.begin() + 32 * h, l.data.begin() + 32 * (h + 1), d.data.begin());
      hdat_q_.push_back(d);
    }
  } else {
    hwb_q_.push_back({agent, kCleanEvict, line});
  }
  return true;
}

bool HostModel::store(int agent, uint64_t addr, uint8_t value, uint64_t cycle) {
  uint64_t line = (addr >> 6);
  Line& l = entry(agent, line);
  if (l.pending || (l.state != HostState::kE && l.state != HostState::kM)) return false;
  if (!l.dirty_write_open) {
    l.wid = golden_.open_write(-2 - agent, 0, cycle);
    l.dirty_write_open = true;
  }
  l.data[addr & 63] = value;
  golden_.write_byte(l.wid, addr, value);
  l.state = HostState::kM;
  return true;
}

// SNOOPS
void HostModel::answer_snoop(const HostMsg& snoop, uint64_t cycle) {
  Line& l = entry(snoop.agent, snoop.line);
  bool dirty = (l.state == HostState::kM);
  int op;
  if (snoop.op == kSnpInv) {
    op = dirty ? kRspIFwdM : kRspI;
    l.state = HostState::kI;
  } else {
    op = dirty ? kRspSFwdM : (l.state == HostState::kI ? kRspI : kRspS);
    if (l.state != HostState::kI) l.state = HostState::kS;
  }
  hrsp_q_.push_back({snoop.agent, op, snoop.line});
  if (dirty) {
    for (int h = 0; h < 2; h++) {
      HostData d;
      d.agent = snoop.agent;
      d.line = snoop.line;
      d.half = h;
      std::copy(l.data.begin() + 32 * h, l.data.begin() + 32 * (h + 1), d.data.begin());
      hdat_q_.push_back(d);
    }
    if (l.dirty_write_open) {
      golden_.close_write(l.wid, cycle);
      l.dirty_write_open = false;
    }
  }
  cover_.hit(snoop.op == kSnpInv ? "host.snoop_inv" : "host.snoop_data");
}

void HostModel::finish_go(int agent, uint64_t line, uint64_t cycle) {
  Line& l = entry(agent, line);
  if (!l.go_seen || l.data_beats < 2) return;
  l.state = (l.go_op == kGoE) ? HostState::kE : HostState::kS;
  if (l.pending_op == kRdShared && l.go_op == kGoE) cover_.hit("host.rdshared_got_e");
  l.pending = false;
  hrsp_q_.push_back({agent, kGoAck, line});
  (void)cycle;
}

// LINK
void HostModel::sample(const HostPinsIn& in, uint64_t cycle) {
  cycle_ = cycle;
  bool both = out_.link_ready_i && in.link_ready_o;
  if (in.link_ready_o) cover_.hit("host.link_ready");
  if (block_level_ && !in.link_ready_o) Log::get().error("host: host_link_ready_o fell without a reset");
  block_level_ = in.link_ready_o;
  bool any_credit = in.hreq_credit || in.hwb_credit || in.hrsp_credit || in.hdat_credit;
  bool any_out = in.dbi_valid || in.drsp_valid || in.ddat_valid;
  if (!both && (any_credit || any_out)) {
    Log::get().error("host: credit or message while the link is down (credits %d%d%d%d, messages %d%d%d)",
                     in.hreq_credit, in.hwb_credit, in.hrsp_credit, in.hdat_credit, in.dbi_valid, in.drsp_valid,
                     in.ddat_valid);
    return;
  }
  if (!both) return;
  if (!link_up_) {
    link_up_ = true;
    owed_dbi_ = owed_drsp_ = owed_ddat_ = outbound_credits;
  }

  credits_hreq_ += in.hreq_credit;
  credits_hwb_ += in.hwb_credit;
  credits_hrsp_ += in.hrsp_credit;
  credits_hdat_ += in.hdat_credit;
  if (credits_hreq_ > kHreqCredits || credits_hwb_ > kHwbCredits || credits_hrsp_ > kHrspCredits ||
      credits_hdat_ > kHdatCredits) {
    Log::get().error("host: the block granted more credits than it holds (HREQ %d HWB %d HRSP %d HDAT %d)",
                     credits_hreq_, credits_hwb_, credits_hrsp_, credits_hdat_);
  }

  // messages from the block, each consumes one credit we gave it
  if (in.dbi_valid) {
    if (--given_dbi_ < 0) Log::get().error("host: DBI sent without a credit");
    owed_dbi_++;
    Line& l = entry(in.dbi.agent, in.dbi.line);
    if (l.pending_wb) {
      l.deferred_snoops.push_back(in.dbi);
    } else {
      answer_snoop(in.dbi, cycle);
    }
  }
  if (in.drsp_valid) {
    if (--given_drsp_ < 0) Log::get().error("host: DRSP sent without a credit");
    owed_drsp_++;
    Line& l = entry(in.drsp.agent, in.drsp.line);
    if (in.drsp.op == kWbCmp) {
      if (!l.pending_wb) Log::get().error("host: WbCmp without a writeback");
      l.pending_wb = false;
      l.pending = false;
      l.state = HostState::kI;
      if (l.dirty_write_open) {
        golden_.close_write(l.wid, cycle);
        l.dirty_write_open = false;
      }
      for (const auto& snoop : l.deferred_snoops) answer_snoop(snoop, cycle);
      l.deferred_snoops.clear();
    } else {
      if (!l.pending || l.pending_wb) Log::get().error("host: GO without a request");
      l.go_seen = true;
      l.go_op = in.drsp.op;
      finish_go(in.drsp.agent, in.drsp.line, cycle);
    }
  }
  if (in.ddat_valid) {
    if (--given_ddat_ < 0) Log::get().error("host: DDAT sent without a credit");
    owed_ddat_++;
    Line& l = entry(in.ddat.agent, in.ddat.line);
    if (!l.pending || l.pending_wb) Log::get().error("host: data without a request");
    uint64_t base = (in.ddat.line << 6) + 32 * static_cast<uint64_t>(in.ddat.half);
    for (int b = 0; b < kBeatBytes; b++) {
      l.data[32 * in.ddat.half + b] = in.ddat.data[b];
      uint8_t expect;
      if (!in.ddat.poison && !golden_.check_byte(base + b, in.ddat.data[b], l.issue_cycle, cycle, &expect)) {
        Log::get().error("host: agent %d line %09llx byte %d data %02x, expected %02x", in.ddat.agent,
                         static_cast<unsigned long long>(in.ddat.line), 32 * in.ddat.half + b, in.ddat.data[b],
                         expect);
        break;
      }
    }
    l.data_beats++;
    finish_go(in.ddat.agent, in.ddat.line, cycle);
  }

  // our sends are taken at once on credit
  if (out_.hreq_valid) hreq_q_.pop_front();
  if (out_.hwb_valid) hwb_q_.pop_front();
  if (out_.hrsp_valid) hrsp_q_.pop_front();
  if (out_.hdat_valid) hdat_q_.pop_front();
  if (out_.dbi_credit) given_dbi_++;
  if (out_.drsp_credit) given_drsp_++;
  if (out_.ddat_credit) given_ddat_++;
}

void HostModel::drive(HostPinsOut& out, uint64_t cycle) {
  (void)cycle;
  out_ = HostPinsOut();
  out_.link_ready_i = true;
  if (link_up_) {
    if (!hreq_q_.empty() && credits_hreq_ > 0) {
      out_.hreq_valid = true;
      out_.hreq = hreq_q_.front();
      credits_hreq_--;
    }
    if (!hwb_q_.empty() && credits_hwb_ > 0) {
      out_.hwb_valid = true;
      out_.hwb = hwb_q_.front();
      credits_hwb_--;
    }
    if (!hrsp_q_.empty() && credits_hrsp_ > 0) {
      out_.hrsp_valid = true;
      out_.hrsp = hrsp_q_.front();
      credits_hrsp_--;
    }
    if (!hdat_q_.empty() && credits_hdat_ > 0) {
      out_.hdat_valid = true;
      out_.hdat = hdat_q_.front();
      credits_hdat_--;
    }
    if (owed_dbi_ > 0) {
      out_.dbi_credit = true;
      owed_dbi_--;
    }
    if (owed_drsp_ > 0) {
      out_.drsp_credit = true;
      owed_drsp_--;
    }
    if (owed_ddat_ > 0) {
      out_.ddat_credit = true;
      owed_ddat_--;
    }
  }
  out = out_;
}

}  // namespace ia
