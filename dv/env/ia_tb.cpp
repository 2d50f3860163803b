#include "ia_tb.h"

#include <algorithm>

#include "Vtb_top__Dpi.h"
#include "ia_bits.h"
#include "svdpi.h"

namespace ia {

Tb::Tb(VerilatedContext* ctx, const BuildCfg& b, uint64_t seed)
    : build(b), rng(seed), golden(build), store(build), traffic(build, rng), host(golden, rng, cover), ctx_(ctx) {
  dut_ = std::make_unique<Vtb_top>(ctx_);
  for (int p = 0; p < kNumPorts; p++) client[p] = std::make_unique<AxiClient>(p, build, golden, rng, cover);
  for (int s = 0; s < kNumSlices; s++) mem[s] = std::make_unique<MemModel>(s, build, store, golden, rng, cover);
  // start with reset released so that asserting it is an edge the asynchronous reset sees
  dut_->rst_ni = 1;
  dut_->clk_i = 0;
  write_pins();
  dut_->eval();
}

Tb::~Tb() { dut_->final(); }

void Tb::finish() { dut_->final(); }

// PINS
void Tb::read_pins() {
  Vtb_top& d = *dut_;
  for (int p = 0; p < kNumPorts; p++) {
    ClientPinsIn& c = cin_[p];
    c.aw_ready = get(d.cl_aw_ready_o, p, 1);
    c.w_ready = get(d.cl_w_ready_o, p, 1);
    c.ar_ready = get(d.cl_ar_ready_o, p, 1);
    c.b_valid = get(d.cl_b_valid_o, p, 1);
    c.b_id = static_cast<int>(get(d.cl_b_id_o, 8 * p, 8));
    c.b_resp = static_cast<int>(get(d.cl_b_resp_o, 2 * p, 2));
    c.r_valid = get(d.cl_r_valid_o, p, 1);
    c.r_id = static_cast<int>(get(d.cl_r_id_o, 8 * p, 8));
    c.r_resp = static_cast<int>(get(d.cl_r_resp_o, 2 * p, 2));
    c.r_last = get(d.cl_r_last_o, p, 1);
    get_bytes(d.cl_r_data_o, 256 * p, kBeatBytes, c.r_data.data());
  }
  for (int s = 0; s < kNumSlices; s++) {
    MemPinsIn& m = min_[s];
    m.aw_valid = get(d.mem_aw_valid_o, s, 1);
    m.aw_id = static_cast<int>(get(d.mem_aw_id_o, 7 * s, 7));
    m.aw_addr = get(d.mem_aw_addr_o, 40 * s, 40);
    m.aw_len = static_cast<int>(get(d.mem_aw_len_o, 8 * s, 8));
    m.aw_size = static_cast<int>(get(d.mem_aw_size_o, 3 * s, 3));
    m.aw_burst = static_cast<int>(get(d.mem_aw_burst_o, 2 * s, 2));
    m.w_valid = get(d.mem_w_valid_o, s, 1);
    get_bytes(d.mem_w_data_o, 256 * s, kBeatBytes, m.w_data.data());
    m.w_strb = static_cast<uint32_t>(get(d.mem_w_strb_o, 32 * s, 32));
    m.w_last = get(d.mem_w_last_o, s, 1);
    m.w_poison = get(d.mem_w_poison_o, s, 1);
    m.b_ready = get(d.mem_b_ready_o, s, 1);
    m.ar_valid = get(d.mem_ar_valid_o, s, 1);
    m.ar_id = static_cast<int>(get(d.mem_ar_id_o, 7 * s, 7));
    m.ar_addr = get(d.mem_ar_addr_o, 40 * s, 40);
    m.ar_len = static_cast<int>(get(d.mem_ar_len_o, 8 * s, 8));
    m.ar_size = static_cast<int>(get(d.mem_ar_size_o, 3 * s, 3));
    m.ar_burst = static_cast<int>(get(d.mem_ar_burst_o, 2 * s, 2));
    m.r_ready = get(d.mem_r_ready_o, s, 1);
  }
  hin_.link_ready_o = d.host_link_ready_o;
  hin_.hreq_credit = d.hreq_credit_o;
  hin_.hwb_credit = d.hwb_credit_o;
  hin_.hrsp_credit = d.hrsp_credit_o;
  hin_.hdat_credit = d.hdat_credit_o;
  hin_.dbi_valid = d.dbi_valid_o;
  hin_.dbi.line = get(d.dbi_o, 0, 34);
  hin_.dbi.op = static_cast<int>(get(d.dbi_o, 34, 1));
  hin_.dbi.agent = static_cast<int>(get(d.dbi_o, 35, 3));
  hin_.drsp_valid = d.drsp_valid_o;
  hin_.drsp.line = get(d.drsp_o, 0, 34);
  hin_.drsp.op = static_cast<int>(get(d.drsp_o, 34, 2));
  hin_.drsp.agent = static_cast<int>(get(d.drsp_o, 36, 3));
  hin_.ddat_valid = d.ddat_valid_o;
  get_bytes(d.ddat_o, 0, kBeatBytes, hin_.ddat.data.data());
  hin_.ddat.poison = get(d.ddat_o, 256, 1);
  hin_.ddat.half = static_cast<int>(get(d.ddat_o, 257, 1));
  hin_.ddat.line = get(d.ddat_o, 258, 34);
  hin_.ddat.agent = static_cast<int>(get(d.ddat_o, 292, 3));
  ain_.pready = d.apb_pready_o;
  ain_.prdata = d.apb_prdata_o;
  ain_.pslverr = d.apb_pslverr_o;
  irq_ = d.irq_o;
}

void Tb::write_pins() {
  Vtb_top& d = *dut_;
  for (int p = 0; p < kNumPorts; p++) {
    const ClientPinsOut& c = cout_[p];
    set(d.cl_aw_valid_i, p, 1, c.aw_valid);
    set(d.cl_aw_id_i, 8 * p, 8, static_cast<uint64_t>(c.aw_id));
    set(d.cl_aw_addr_i, 40 * p, 40, c.aw_addr);
    set(d.cl_aw_len_i, 8 * p, 8, static_cast<uint64_t>(c.aw_len));
    set(d.cl_aw_size_i, 3 * p, 3, static_cast<uint64_t>(c.aw_size));
    set(d.cl_aw_burst_i, 2 * p, 2, static_cast<uint64_t>(c.aw_burst));
    set(d.cl_aw_lock_i, p, 1, c.aw_lock);
    set(d.cl_aw_user_i, 10 * p, 10, static_cast<uint64_t>(c.aw_user));
    set(d.cl_w_valid_i, p, 1, c.w_valid);
    set_bytes(d.cl_w_data_i, 256 * p, kBeatBytes, c.w_data.data());
    set(d.cl_w_strb_i, 32 * p, 32, c.w_strb);
    set(d.cl_w_last_i, p, 1, c.w_last);
    set(d.cl_b_ready_i, p, 1, c.b_ready);
    set(d.cl_ar_valid_i, p, 1, c.ar_valid);
    set(d.cl_ar_id_i, 8 * p, 8, static_cast<uint64_t>(c.ar_id));
    set(d.cl_ar_addr_i, 40 * p, 40, c.ar_addr);
    set(d.cl_ar_len_i, 8 * p, 8, static_cast<uint64_t>(c.ar_len));
    set(d.cl_ar_size_i, 3 * p, 3, static_cast<uint64_t>(c.ar_size));
    set(d.cl_ar_burst_i, 2 * p, 2, static_cast<uint64_t>(c.ar_burst));
    set(d.cl_ar_lock_i, p, 1, c.ar_lock);
    set(d.cl_ar_user_i, 10 * p, 10, static_cast<uint64_t>(c.ar_user));
    set(d.cl_r_ready_i, p, 1, c.r_ready);
  }
  for (int s = 0; s < kNumSlices; s++) {
    const MemPinsOut& m = mout_[s];
    set(d.mem_aw_ready_i, s, 1, m.aw_ready);
    set(d.mem_w_ready_i, s, 1, m.w_ready);
    set(d.mem_b_valid_i, s, 1, m.b_valid);
    set(d.mem_b_id_i, 7 * s, 7, static_cast<uint64_t>(m.b_id));
    set(d.mem_b_resp_i, 2 * s, 2, static_cast<uint64_t>(m.b_resp));
    set(d.mem_ar_ready_i, s, 1, m.ar_ready);
    set(d.mem_r_valid_i, s, 1, m.r_valid);
    set(d.mem_r_id_i, 7 * s, 7, static_cast<uint64_t>(m.r_id));
    set_bytes(d.mem_r_data_i, 256 * s, kBeatBytes, m.r_data.data());
    set(d.mem_r_resp_i, 2 * s, 2, static_cast<uint64_t>(m.r_resp));
    set(d.mem_r_last_i, s, 1, m.r_last);
    set(d.mem_r_poison_i, s, 1, m.r_poison);
  }
  d.host_link_ready_i = hout_.link_ready_i;
  d.hreq_valid_i = hout_.hreq_valid;
  set(d.hreq_i, 0, 34, hout_.hreq.line);
  set(d.hreq_i, 34, 1, static_cast<uint64_t>(hout_.hreq.op));
  set(d.hreq_i, 35, 3, static_cast<uint64_t>(hout_.hreq.agent));
  d.hwb_valid_i = hout_.hwb_valid;
  set(d.hwb_i, 0, 34, hout_.hwb.line);
  set(d.hwb_i, 34, 1, static_cast<uint64_t>(hout_.hwb.op));
  set(d.hwb_i, 35, 3, static_cast<uint64_t>(hout_.hwb.agent));
  d.hrsp_valid_i = hout_.hrsp_valid;
  set(d.hrsp_i, 0, 34, hout_.hrsp.line);
  set(d.hrsp_i, 34, 3, static_cast<uint64_t>(hout_.hrsp.op));
  set(d.hrsp_i, 37, 3, static_cast<uint64_t>(hout_.hrsp.agent));
  d.hdat_valid_i = hout_.hdat_valid;
  set_bytes(d.hdat_i, 0, kBeatBytes, hout_.hdat.data.data());
  set(d.hdat_i, 256, 1, hout_.hdat.poison);
  set(d.hdat_i, 257, 1, static_cast<uint64_t>(hout_.hdat.half));
  set(d.hdat_i, 258, 34, hout_.hdat.line);
  set(d.hdat_i, 292, 3, static_cast<uint64_t>(hout_.hdat.agent));
  d.dbi_credit_i = hout_.dbi_credit;
  d.drsp_credit_i = hout_.drsp_credit;
  d.ddat_credit_i = hout_.ddat_credit;
  d.apb_psel_i = aout_.psel;
  d.apb_penable_i = aout_.penable;
  d.apb_pwrite_i = aout_.pwrite;
  d.apb_paddr_i = aout_.paddr;
  d.apb_pwdata_i = aout_.pwdata;
  d.apb_pstrb_i = aout_.pstrb;
  d.apb_pprot_i = 0;
}

// No port accepts a transfer while reset is asserted or before initialization completes.
void Tb::check_quiet() {
  bool any_ready = false;
  for (int p = 0; p < kNumPorts; p++) {
    if (cin_[p].aw_ready || cin_[p].ar_ready || cin_[p].w_ready) any_ready = true;
  }
  if (in_reset) {
    // At power-up an internal reset net can start low from the random initial state, so an event-driven
    // simulation sees no falling edge and the flops behind it keep random values until the first clock edge.
    // Silicon clears them at once, so the first reset is checked from its first clock edge only.
    if (first_reset && edges_in_reset == 0) return;
    if (any_ready) Log::get().error("a client port shows AWREADY, ARREADY or WREADY while reset is asserted");
    for (int p = 0; p < kNumPorts; p++) {
      if (cin_[p].b_valid || cin_[p].r_valid) Log::get().error("client port %d shows BVALID or RVALID in reset", p);
    }
    for (int s = 0; s < kNumSlices; s++) {
      bool readies = strict_reset && (min_[s].r_ready || min_[s].b_ready);
      if (min_[s].ar_valid || min_[s].aw_valid || min_[s].w_valid || readies) {
        Log::get().error("memory port %d is active while reset is asserted (ARVALID %d AWVALID %d WVALID %d RREADY %d "
                         "BREADY %d)",
                         s, min_[s].ar_valid, min_[s].aw_valid, min_[s].w_valid, min_[s].r_ready, min_[s].b_ready);
      }
    }
    if (irq_) Log::get().error("irq_o is high while reset is asserted");
    if (strict_reset && ain_.pready) Log::get().error("apb_pready_o is high while reset is asserted");
    if (hin_.link_ready_o || hin_.hreq_credit || hin_.hwb_credit || hin_.hrsp_credit || hin_.hdat_credit ||
        hin_.dbi_valid || hin_.drsp_valid || hin_.ddat_valid) {
      Log::get().error("host port output high while reset is asserted");
    }
    return;
  }
  if (!ready_seen && any_ready) {
    ready_seen = true;
    first_ready = cycle;
    uint64_t init_cycles = static_cast<uint64_t>(build.sets_per_slice / 8);
    uint64_t after = cycle - reset_release;
    if (after < init_cycles) {
      Log::get().error("a client port is ready %llu cycles after reset, before the %llu-cycle tag initialization",
                       static_cast<unsigned long long>(after), static_cast<unsigned long long>(init_cycles));
    }
    if (after > init_cycles + 16) {
      Log::get().error("first client ready %llu cycles after reset, later than the %llu allowed",
                       static_cast<unsigned long long>(after), static_cast<unsigned long long>(init_cycles + 16));
    }
  }
  if (!ready_seen) {
    for (int s = 0; s < kNumSlices; s++) {
      if (min_[s].ar_valid || min_[s].aw_valid || min_[s].w_valid) {
        Log::get().error("memory port %d is active before initialization completes", s);
      }
    }
  }
}

uint64_t Tb::last_progress() const {
  uint64_t last = 0;
  for (const auto& c : client) last = std::max(last, c->last_progress);
  return last;
}

void Tb::step() {
  if (stop) return;
  Log::get().cycle = cycle;
  read_pins();
  check_quiet();
  if (irq_ && !irq_seen) {
    irq_seen = true;
    cover.hit("top.irq_raised");
  }

  // models see the handshakes of this cycle
  if (!in_reset) {
    for (int p = 0; p < kNumPorts; p++) client[p]->sample(cin_[p], cycle);
    for (int s = 0; s < kNumSlices; s++) mem[s]->sample(min_[s], cycle);
    host.sample(hin_, cycle);
    apb_driver.sample(ain_);
  }

  dut_->clk_i = 1;
  dut_->eval();
  cycle++;
  if (in_reset) edges_in_reset++;
  Log::get().cycle = cycle;

  if (in_reset) {
    for (auto& c : cout_) c = ClientPinsOut();
    for (auto& m : mout_) m = MemPinsOut();
    // the link model can leave its reset before the block
    hout_ = HostPinsOut();
    hout_.link_ready_i = host.link_level(cycle);
    aout_ = ApbPinsOut();
  } else {
    for (int p = 0; p < kNumPorts; p++) client[p]->drive(cout_[p], cycle);
    for (int s = 0; s < kNumSlices; s++) mem[s]->drive(mout_[s], cycle);
    host.drive(hout_, cycle);
    apb_driver.drive(aout_);
  }
  write_pins();
  dut_->clk_i = 0;
  dut_->eval();

  // versions stay while a read that may still return them is in flight
  if ((cycle & 15) == 0) {
    uint64_t horizon = std::min(cycle, golden_hold);
    for (const auto& c : client) horizon = std::min(horizon, c->oldest_read(cycle));
    horizon = std::min(horizon, host.oldest_pending(cycle));
    golden.prune(horizon);
  }

  if (cycle_hook && !in_reset) cycle_hook(*this);

  if (ctx_->errorCount() > 0) {
    Log::get().error("RTL assertion or $error (%d)", static_cast<int>(ctx_->errorCount()));
    stop = true;
  }
  if (ctx_->gotFinish()) {
    Log::get().error("RTL called $finish");
    stop = true;
  }
  if (cycle >= stop_cycle) {
    Log::get().error("run stopped by +stop_cycle at cycle %llu", static_cast<unsigned long long>(cycle));
    stop = true;
  }
  if (cycle > max_cycles) {
    Log::get().error("cycle watchdog: test ran past %llu cycles", static_cast<unsigned long long>(max_cycles));
    stop = true;
  }
  if (!in_reset && (cycle & 1023) == 0 && !host.check_stalled(cycle, stall_limit)) {
    Log::get().error("watchdog: a host request or writeback got no answer in %llu cycles",
                     static_cast<unsigned long long>(stall_limit));
    stop = true;
  }
  // Cycles in which no client had a transaction outstanding, such as a long host drain at a quiet point, are no
  // client stall, so the count starts again after them.
  if (!in_reset && ready_seen && !idle()) {
    uint64_t last = std::max({last_progress(), first_ready, last_idle_});
    if (cycle - last > stall_limit) {
      Log::get().error("watchdog: no R or B handshake for %llu cycles with transactions outstanding",
                       static_cast<unsigned long long>(stall_limit));
      stop = true;
    }
  } else {
    last_idle_ = cycle;
  }
  if (Log::get().errors > 0 && !keep_going) stop = true;
}

int Tb::active_outputs() {
  read_pins();
  int active = irq_ ? 1 : 0;
  for (const auto& c : cin_) active += c.b_valid + c.r_valid;
  for (const auto& m : min_) active += m.ar_valid + m.aw_valid + m.w_valid;
  return active;
}

void Tb::assert_reset(int cycles) {
  // valids and irq_o must fall in the time step in which rst_ni falls, before any clock edge
  int before = active_outputs();
  in_reset = true;
  edges_in_reset = 0;
  dut_->rst_ni = 0;
  dut_->eval();
  int after = active_outputs();
  if (strict_reset) {
    std::printf("reset: %d valid outputs and irq_o high before rst_ni fell, %d high after it fell, no clock edge\n",
                before, after);
  }
  for (auto& c : client) c->reset();
  for (auto& m : mem) m->reset();
  host.reset();
  int64_t link_rise = static_cast<int64_t>(cycle) + cycles + link_offset;
  host.link_rise_cycle = static_cast<uint64_t>(std::max<int64_t>(link_rise, 0));
  apb_driver.reset();
  for (auto& c : cout_) c = ClientPinsOut();
  for (auto& m : mout_) m = MemPinsOut();
  hout_ = HostPinsOut();
  aout_ = ApbPinsOut();
  write_pins();
  dut_->eval();
  for (int i = 0; i < cycles && !stop; i++) step();
  first_reset = false;
  // the cache is empty after reset, so memory is the new truth
  golden.reset_base(store.lines());
  in_reset = false;
  ready_seen = false;
  dut_->rst_ni = 1;
  dut_->eval();
  reset_release = cycle;
  for (auto& c : client) c->last_progress = cycle;
  cover.hit("top.reset");
}

bool Tb::wait_ready(uint64_t limit) {
  uint64_t start = cycle;
  while (!ready_seen && !stop && cycle - start < limit) step();
  if (!ready_seen) Log::get().error("no client port ready %llu cycles after reset", static_cast<unsigned long long>(limit));
  return ready_seen;
}

bool Tb::idle() const {
  for (const auto& c : client) {
    if (!c->idle()) return false;
  }
  return true;
}

bool Tb::drain(uint64_t limit) {
  uint64_t start = cycle;
  while (!stop && !idle()) {
    step();
    if (cycle - start > limit) {
      Log::get().error("drain: clients still busy after %llu cycles", static_cast<unsigned long long>(limit));
      stop = true;
    }
  }
  return !stop;
}

// BACKDOOR
bool Tb::backdoor_scope() {
  svScope scope = svGetScopeFromName("TOP.tb_top");
  if (!scope) {
    Log::get().error("backdoor: scope TOP.tb_top not found");
    stop = true;
    return false;
  }
  svSetScope(scope);
  return true;
}

std::array<uint64_t, kNumWays> Tb::tag_row(int slice, uint64_t set) {
  std::array<uint64_t, kNumWays> words{};
  svBitVecVal row[kNumWays * kTagWordBits / 32] = {};
  if (!backdoor_scope()) return words;
  tb_tag_read(slice, static_cast<int>(set % kNumBanks), static_cast<int>(set / kNumBanks), row);
  for (int w = 0; w < kNumWays; w++) {
    uint64_t value = 0;
    for (int i = 0; i < kTagWordBits; i++) {
      int pos = w * kTagWordBits + i;
      value |= static_cast<uint64_t>((row[pos / 32] >> (pos % 32)) & 1U) << i;
    }
    words[w] = value;
  }
  return words;
}

void Tb::claim_watch(uint64_t line) {
  if (!backdoor_scope()) return;
  tb_claim_watch(static_cast<long long>(line));
}

std::vector<std::array<int64_t, Tb::kClaimFields>> Tb::claim_records() {
  std::vector<std::array<int64_t, kClaimFields>> records;
  if (!backdoor_scope()) return records;
  int count = tb_claim_count();
  for (int i = 0; i < count; i++) {
    std::array<int64_t, kClaimFields> r{};
    for (int f = 0; f < kClaimFields; f++) r[f] = tb_claim_field(i, f);
    records.push_back(r);
  }
  return records;
}

int64_t Tb::claim_client_starts() {
  if (!backdoor_scope()) return -1;
  return tb_claim_client_starts();
}

void Tb::tag_flip(int slice, uint64_t set, int way, int bit) {
  if (!backdoor_scope()) return;
  tb_tag_flip(slice, static_cast<int>(set % kNumBanks), static_cast<int>(set / kNumBanks), way * kTagWordBits + bit);
}

std::vector<uint8_t> Tb::data_line(int slice, uint64_t set, int way) {
  std::vector<uint8_t> bytes((kLineCodeBits + 7) / 8, 0);
  svBitVecVal line[(kLineCodeBits + 31) / 32] = {};
  if (!backdoor_scope()) return bytes;
  int addr = static_cast<int>(set / kNumBanks) * kNumWays + way;
  tb_data_read(slice, static_cast<int>(set % kNumBanks), addr, line);
  for (int pos = 0; pos < kLineCodeBits; pos++) {
    if ((line[pos / 32] >> (pos % 32)) & 1U) bytes[pos / 8] |= static_cast<uint8_t>(1U << (pos % 8));
  }
  return bytes;
}

void Tb::data_flip(int slice, uint64_t set, int way, int position) {
  if (!backdoor_scope()) return;
  int addr = static_cast<int>(set / kNumBanks) * kNumWays + way;
  tb_data_flip(slice, static_cast<int>(set % kNumBanks), addr, position);
}

int Tb::find_way(uint64_t line, uint64_t* word) {
  uint64_t la = (golden.mask(line << 6) >> 6) & la_mask();
  int bits = build.set_bits();
  auto row = tag_row(slice_of(la), set_of(la, bits));
  for (int w = 0; w < kNumWays; w++) {
    if (entry_counts(row[w]) && entry_tag(row[w]) == tag_of(la, bits)) {
      if (word) *word = row[w];
      return w;
    }
  }
  return -1;
}

std::array<uint32_t, kNumParts> Tb::recount_occupancy() {
  std::array<uint32_t, kNumParts> count{};
  for (int s = 0; s < kNumSlices; s++) {
    for (int set = 0; set < build.sets_per_slice; set++) {
      auto row = tag_row(s, static_cast<uint64_t>(set));
      for (uint64_t word : row) {
        if (entry_counts(word)) count[entry_part(word)]++;
      }
    }
  }
  return count;
}

uint32_t Tb::apb_read(uint16_t addr) {
  uint32_t value = 0;
  bool slverr = false;
  apb(false, addr, 0, &value, &slverr);
  if (slverr) Log::get().error("APB read of %04x answered PSLVERR", addr);
  return value;
}

void Tb::apb_write(uint16_t addr, uint32_t value) {
  bool slverr = false;
  apb(true, addr, value, nullptr, &slverr);
  if (slverr) Log::get().error("APB write of %04x answered PSLVERR", addr);
}

bool Tb::apb(bool write, uint16_t addr, uint32_t wdata, uint32_t* rdata, bool* slverr, uint8_t strb) {
  size_t handle = apb_driver.push(write, addr, wdata, strb);
  for (int i = 0; i < 64 && !stop; i++) {
    step();
    const ApbDriver::Op* op = apb_driver.result(handle);
    if (op && op->done) {
      if (rdata) *rdata = op->rdata;
      if (slverr) *slverr = op->slverr;
      return true;
    }
  }
  Log::get().error("APB %s of %04x did not complete in 64 cycles", write ? "write" : "read", addr);
  return false;
}

}  // namespace ia
