#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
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

class HostModel {
 public:
  HostModel(Golden& golden, Rng& rng, Cover& cover) : golden_(golden), rng_(rng), cover_(cover) {}

  // credits the link grants on each outbound channel, at most 63
  int outbound_credits = 4;

  void sample(const HostPinsIn& in, uint64_t cycle);
  void drive(HostPinsOut& out, uint64_t cycle);
  void reset();

  // requests from an agent; refused (false) while the agent has one outstanding for the line
  bool read_shared(int agent, uint64_t line);
  bool read_own(int agent, uint64_t line);
  bool evict(int agent, uint64_t line);
  // an agent holding E or M stores to its copy
  bool store(int agent, uint64_t addr, uint8_t value, uint64_t cycle);

  HostState state(int agent, uint64_t line) const;
  void check_single_writer() const;
  bool link_up() const { return link_up_; }
  bool idle() const;

 private:
  struct Line {
    HostState state = HostState::kI;
    std::array<uint8_t, kLineBytes> data{};
    bool pending = false;       // request or writeback outstanding
    bool pending_wb = false;
    int pending_op = -1;
    bool go_seen = false;
    int go_op = -1;
    int data_beats = 0;
    uint64_t issue_cycle = 0;
    std::vector<HostMsg> deferred_snoops;  // answered after WbCmp
    uint32_t wid = 0;
    bool dirty_write_open = false;
  };

  Line& entry(int agent, uint64_t line) { return agents_[agent][line]; }
  void answer_snoop(const HostMsg& snoop, uint64_t cycle);
  void finish_go(int agent, uint64_t line, uint64_t cycle);

  Golden& golden_;
  Rng& rng_;
  Cover& cover_;

  std::array<std::map<uint64_t, Line>, kNumAgents> agents_;
  bool link_up_ = false;
  bool block_level_ = false;
  int credits_hreq_ = 0, credits_hwb_ = 0, credits_hrsp_ = 0, credits_hdat_ = 0;
  int owed_dbi_ = 0, owed_drsp_ = 0, owed_ddat_ = 0;  // credits to return to the block
  int given_dbi_ = 0, given_drsp_ = 0, given_ddat_ = 0;
  std::deque<HostMsg> hreq_q_, hwb_q_, hrsp_q_;
  std::deque<HostData> hdat_q_;
  uint64_t cycle_ = 0;
  HostPinsOut out_;
};

}  // namespace ia
