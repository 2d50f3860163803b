#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "ia_common.h"
#include "ia_cover.h"
#include "ia_golden.h"

namespace ia {

enum class HostState : uint8_t { kI, kS, kE, kM };

// Message encodings, in the bit order of the packed structs of the host package.
struct HostMsg {
  int agent = 0;
  int op = 0;
  uint64_t line = 0;  // line address (PA >> 6)
};

struct HostData {
  int agent = 0;
  uint64_t line = 0;
  int half = 0;
  bool poison = false;
  std::array<uint8_t, kBeatBytes> data{};
};

struct HostPinsIn {
  bool link_ready_o = false;
  bool hreq_credit = false, hwb_credit = false, hrsp_credit = false, hdat_credit = false;
  bool dbi_valid = false, drsp_valid = false, ddat_valid = false;
  HostMsg dbi, drsp;
  HostData ddat;
};

struct HostPinsOut {
  bool link_ready_i = false;
  bool hreq_valid = false, hwb_valid = false, hrsp_valid = false, hdat_valid = false;
  HostMsg hreq, hwb, hrsp;
  HostData hdat;
  bool dbi_credit = false, drsp_credit = false, ddat_credit = false;
};

// op codes of the host package
enum : int { kRdShared = 0, kRdOwn = 1 };
enum : int { kDirtyEvict = 0, kCleanEvict = 1 };
enum : int { kRspI = 0, kRspS = 1, kRspIFwdM = 2, kRspSFwdM = 3, kGoAck = 4 };
enum : int { kSnpInv = 0, kSnpData = 1 };
enum : int { kGoS = 0, kGoE = 1, kWbCmp = 2 };

// inbound buffer sizes of the host package
constexpr int kHreqCredits = 8;
constexpr int kHwbCredits = 8;
constexpr int kHrspCredits = 8;
constexpr int kHdatCredits = 16;
constexpr int kMaxLinkCredits = 63;

// Link model settings; the defaults move every message at once.
struct HostLinkCfg {
  std::array<int, 3> outbound_credits = {4, 4, 4};  // DBI, DRSP, DDAT
  double p_deliver = 1.0;   // chance per cycle that a waiting outbound message reaches its agent
  double p_send = 1.0;      // chance per cycle that an inbound channel with a credit sends
  double p_beat_swap = 0.3; // a writeback or forward sends half 1 first
  int beat_gap = 2;         // beats follow their message by up to this many cycles
  int second_beat_delay = 0;  // the later beat of each message waits this much longer
  // Messages per slice with one beat sent and the other not, as the slice keeps at most eight (0 for no limit).
  int max_open_per_slice = 8;
  bool dbi_first = false;   // back-invalidates are delivered ahead of waiting DRSP and DDAT
  bool drsp_first = false;  // DRSP and DDAT are delivered ahead of waiting back-invalidates
  double p_keep = 0.5;      // a holder keeps a shared copy on BISnpData
  // Cycles from a back-invalidate at the pins to its answer, and from the second beat of a GO to its GOAck, drawn
  // for each message from [min, max]. At 1 the agent answers in the next cycle.
  int answer_delay_min = 1, answer_delay_max = 1;
  int goack_delay_min = 1, goack_delay_max = 1;
  // An agent whose range here has a nonzero max draws its GOAck delays from it instead.
  std::array<std::pair<int, int>, kNumAgents> agent_goack_delay{};
  // An agent whose range here has a nonzero max draws its answer delays from it instead. While any agent has one,
  // the link keeps the order of back-invalidates per agent only, so a slow agent holds up no other.
  std::array<std::pair<int, int>, kNumAgents> agent_answer_delay{};
  // An agent whose range here has a nonzero max draws the delays of its answers to BISnpData from it instead.
  std::array<std::pair<int, int>, kNumAgents> agent_snoop_data_delay{};
};

class HostModel {
 public:
  HostModel(Golden& golden, Rng& rng, Cover& cover) : golden_(golden), rng_(rng), cover_(cover) {}

  HostLinkCfg cfg;
  // The link level rises in this cycle; the testbench sets it at each reset.
  uint64_t link_rise_cycle = 0;
  // messages to these agents wait in the link until released
  std::array<bool, kNumAgents> hold_delivery{};

  void sample(const HostPinsIn& in, uint64_t cycle);
  void drive(HostPinsOut& out, uint64_t cycle);
  bool link_level(uint64_t cycle) const { return cycle >= link_rise_cycle; }
  void reset();

  // AGENT ACTIONS
  // Each is refused (false) where the agent rules forbid it.
  bool read_shared(int agent, uint64_t line);
  bool read_own(int agent, uint64_t line);
  // DirtyEvict from M, CleanEvict from S or E, or a silent drop of S or E
  bool evict(int agent, uint64_t line, bool silent = false);
  // an agent holding E or M stores to its copy
  bool store(int agent, uint64_t addr, uint8_t value);
  bool store_line(int agent, uint64_t line);
  // An agent holding E or M finds one half of its copy corrupt, so the data it gives up carries poison there.
  bool poison_half(int agent, uint64_t line, int half);
  // The agent's copy of a line it holds, false when it holds none.
  bool copy_of(int agent, uint64_t line, std::array<uint8_t, kLineBytes>* data) const;

  // MESSAGES OUTSIDE THE AGENT RULES
  void send_raw_request(int agent, int op, uint64_t line);
  // The agent waits for WbCmp as for its own writeback, because the block answers every writeback.
  void send_raw_writeback(int agent, int op, uint64_t line, const std::array<uint8_t, kLineBytes>* data);
  // RspIFwdM and RspSFwdM carry the given data, zeros when none is given
  void send_raw_response(int agent, int op, uint64_t line, const std::array<uint8_t, kLineBytes>* data = nullptr);
  // driven for one cycle whatever the levels and credits
  void force_pins(const HostPinsOut& pins);
  // The next BISnpInv to a clean copy is answered with RspS before its RspI.
  bool wrong_answer_once = false;

  // STATE AND CHECKS
  HostState state(int agent, uint64_t line) const;
  bool busy(int agent, uint64_t line) const;
  bool link_up() const { return link_up_; }
  uint64_t link_up_cycle() const { return link_up_cycle_; }
  uint64_t block_rise_cycle() const { return block_rise_cycle_; }
  bool idle() const;
  // requests waiting in the link for an HREQ credit
  size_t requests_waiting() const { return hreq_q_.size(); }
  // every credit of both directions is back with its owner
  bool credits_full() const;
  std::vector<uint64_t> held_lines(int agent) const;
  // every agent and line in S, E or M
  void held_pairs(std::vector<std::pair<int, uint64_t>>* out) const;
  // a back-invalidate of the line reached the agent's pins and its answer has not been sent
  bool bi_outstanding(int agent, uint64_t line) const;
  // agents and lines with a back-invalidate at the pins whose answer has not been sent
  const std::set<std::pair<int, uint64_t>>& open_back_invalidates() const { return bi_open_; }
  // agents and lines whose GO reached the pins and whose GOAck has not left
  const std::set<std::pair<int, uint64_t>>& open_grants() const { return go_open_; }
  // DBI credits that the block holds and has not used
  int dbi_credits_at_block() const { return given_[0]; }
  // HREQ credits that the block holds, once the link is up
  int hreq_credits_at_block() const { return kHreqCredits - credits_[0]; }
  uint64_t last_activity() const { return last_activity_; }
  // HREQ cycle of the agent's latest request of the line and the cycle its GO reached the pins, 0 before either
  uint64_t request_sent(int agent, uint64_t line) const;
  uint64_t go_cycle(int agent, uint64_t line) const;
  // cycle in which the agent's latest GOAck of the line left on HRSP, 0 before one
  uint64_t goack_cycle(int agent, uint64_t line) const;
  uint64_t oldest_pending(uint64_t now) const;
  void check_single_writer() const;
  // The copy of every held clean line is checked as a read at now.
  void check_copies(uint64_t now);
  // Reports a request or writeback outstanding longer than limit cycles.
  bool check_stalled(uint64_t now, uint64_t limit);
  void describe(FILE* out) const;

  uint64_t requests_done = 0;
  std::function<void(int agent, uint64_t line)> on_grant;  // sees every completed host request
  std::function<void(int agent, uint64_t line, bool dirty)> on_snoop;  // sees every back-invalidate answered
  std::function<void(const HostMsg& snoop, uint64_t cycle)> on_back_invalidate;  // sees every one at the pins
  uint64_t writebacks_done = 0;
  uint64_t snoops_answered = 0;
  uint64_t wrong_answers_sent = 0;

 private:
  struct Line {
    HostState state = HostState::kI;
    std::array<uint8_t, kLineBytes> data{};
    bool poison[2] = {false, false};
    // agent view, as messages are delivered
    bool req = false;
    int req_op = -1;
    uint64_t req_queued = 0;
    uint64_t req_sent = 0;
    bool go_seen = false;
    int go_op = -1;
    int beats = 0;  // bit per half
    std::array<uint8_t, kLineBytes> incoming{};
    bool incoming_poison[2] = {false, false};
    bool ack_queued = false;
    bool wb = false;
    int wb_op = -1;
    uint64_t wb_queued = 0;
    bool bi_held = false;  // answered after WbCmp
    HostMsg bi;
    bool bi_answer_queued = false;
    uint32_t wid = 0;
    bool write_open = false;
    // pin view, as messages cross the link
    bool pin_req = false;
    bool pin_go = false;
    uint64_t pin_go_cycle = 0;
    int pin_beats = 0;
    bool pin_ack = false;
    uint64_t pin_ack_cycle = 0;
    bool pin_wb = false;
    int pin_wb_beats_left = 0;
    bool pin_bi = false;
  };

  struct OutMsg {
    HostMsg msg;
    std::vector<HostData> beats;
    bool tracked;
    bool answers_bi = false;
  };

  struct Inbound {
    int kind;  // 0 DBI, 1 DRSP, 2 DDAT
    HostMsg msg;
    HostData data;
    uint64_t due = 0;  // first cycle in which the agent may take it
  };

  struct TimedData {
    HostData data;
    uint64_t ready;
    bool writeback;
  };

  Line& entry(int agent, uint64_t line) { return agents_[agent][line]; }
  const Line* find(int agent, uint64_t line) const;
  void pin_checks(const HostPinsIn& in, uint64_t cycle);
  void check_grant(int agent, int op, uint64_t line);
  void check_entry(int agent, uint64_t line, bool exclusive);
  void check_data(const HostData& d, const Line& l, uint64_t cycle);
  void deliver(const Inbound& item, uint64_t cycle);
  void deliver_per_agent(uint64_t cycle);
  void answer_snoop(int agent, const HostMsg& snoop, uint64_t cycle);
  void finish_go(int agent, uint64_t line, uint64_t cycle);
  std::vector<HostData> beats_of(int agent, uint64_t line, const Line& l) const;
  void queue_beats(const std::vector<HostData>& beats, uint64_t cycle, bool writeback);
  void close_write(Line& l, uint64_t line);
  void release(int agent, uint64_t line, Line& l);
  int draw_delay(int low, int high) { return high > low ? rng_.range(low, high) : low; }

  Golden& golden_;
  Rng& rng_;
  Cover& cover_;

  std::array<std::map<uint64_t, Line>, kNumAgents> agents_;
  bool link_up_ = false;
  bool block_level_ = false;
  uint64_t link_up_cycle_ = 0;
  uint64_t block_rise_cycle_ = 0;
  uint64_t first_credit_cycle_ = 0;  // first HREQ credit after the link came up
  std::array<int, 4> credits_{};  // HREQ, HWB, HRSP, HDAT credits held from the block
  std::array<int, 3> owed_{};     // DBI, DRSP, DDAT credits still to return to the block
  std::array<int, 3> given_{};    // credits the block holds
  std::deque<OutMsg> hreq_q_, hwb_q_, hrsp_q_;
  std::deque<std::pair<uint64_t, OutMsg>> goacks_due_;  // GOAcks held back, by the cycle they join hrsp_q_
  std::deque<TimedData> hdat_q_;
  std::map<std::pair<int, uint64_t>, int> open_beats_;  // agent and line of a message with one beat sent
  std::array<int, kNumSlices> open_per_slice_{};
  std::set<std::pair<int, uint64_t>> bi_open_;
  std::set<std::pair<int, uint64_t>> go_open_;
  std::deque<Inbound> dbi_in_, drsp_in_;  // DRSP and DDAT share one queue, in arrival order
  std::deque<HostPinsOut> forced_;
  uint64_t cycle_ = 0;
  uint64_t last_activity_ = 0;
  HostPinsOut out_;
};

}  // namespace ia
