#pragma once

#include <array>
#include <deque>
#include <cstdint>
#include <unordered_map>
#include <vector>

#include "ia_common.h"

namespace ia {

enum class Poison : uint8_t { kClean, kSure, kMaybe };

class Golden {
 public:
  explicit Golden(const BuildCfg& cfg) : cfg_(cfg) { reset_base({}); }

  // WRITES
  // A write is opened when the client first presents it and closed by its B.
  uint32_t open_write(int port, int axi_id, uint64_t cycle);
  void write_byte(uint32_t wid, uint64_t addr, uint8_t value);
  // one line access of this write sets all 32 bytes of the half line at addr
  void write_full_half(uint32_t wid, uint64_t addr);
  void close_write(uint32_t wid, uint64_t cycle);
  // Drops versions that no read with its AR at or after horizon can return.
  void prune(uint64_t horizon);

  // READS
  // Checks one byte returned with OKAY; ar_cycle is the AR handshake, now the R beat.
  bool check_byte(uint64_t addr, uint8_t value, uint64_t ar_cycle, uint64_t now, uint8_t* expect);
  Poison poison_of(uint64_t addr) const;
  bool tainted(uint64_t addr) const;

  // POISON EVENTS
  void poison_half(uint64_t line_addr, int half, bool sure, uint64_t now);
  uint64_t last_unclean(uint64_t line_addr, int half) const;
  // The cache dropped its poisoned copy of a clean line, so memory data is read again.
  void clear_poison(uint64_t line_addr, uint64_t now);

  // Drops every version and takes a new base image (memory contents after a reset).
  struct BaseLine {
    std::array<uint8_t, kLineBytes> data;
    bool poison[2];
    bool read_error;
    uint32_t writes;  // memory writes of the line, in the memory store only
    uint32_t reads;   // memory reads of the line, in the memory store only
  };
  void reset_base(const std::unordered_map<uint64_t, BaseLine>& base);

  // HOST COPIES
  // An agent holds the line from cycle since; exclusive for E or M.
  void host_hold(uint64_t line_addr, int agent, bool exclusive, uint64_t since);
  void host_release(uint64_t line_addr, int agent);
  void host_release_all() { holders_.clear(); }
  // set while the host model checks its own data, which the client rules below do not cover
  bool host_reading = false;

  uint64_t mask(uint64_t addr) const { return addr & cfg_.pa_mask(); }
  uint64_t trace_addr = ~0ULL;  // debug: print every event of this byte
  uint8_t base_byte(uint64_t addr) const;
  size_t open_writes() const { return open_count_; }

 private:
  struct Version {
    uint8_t value;
    bool final_value;
    uint32_t wid;
  };
  struct WriteRec {
    int port;
    int axi_id;
    uint64_t issue;
    uint64_t done;  // UINT64_MAX while open
    std::vector<uint64_t> bytes;
    std::vector<uint64_t> full_halves;
  };
  struct LineState {
    std::array<std::vector<Version>, kLineBytes> versions;
    Poison poison[2] = {Poison::kClean, Poison::kClean};
    uint64_t taint = 0;                 // bytes whose data may be lost to poison
    uint64_t unclean_cycle[2] = {0, 0};
  };

  LineState& line(uint64_t line_addr);
  bool superseded(const WriteRec& older, const WriteRec& newer) const;

  struct Holder {
    uint64_t since;          // held in any state, 0 when not held
    uint64_t owner_since;    // held in E or M, 0 when not
  };
  void check_holders_read(uint64_t line_addr, uint64_t ar_cycle, uint64_t now);
  void check_holders_write(const WriteRec& rec, uint64_t now);

  const BuildCfg& cfg_;
  std::unordered_map<uint64_t, std::array<Holder, kNumAgents>> holders_;
  std::unordered_map<uint64_t, uint64_t> reported_;  // line of the last holder error, to report it once
  std::unordered_map<uint64_t, LineState> lines_;
  std::unordered_map<uint64_t, BaseLine> base_;
  std::vector<WriteRec> writes_;
  std::deque<uint32_t> closed_;  // closed writes not yet pruned, in close order
  size_t open_count_ = 0;
};

}  // namespace ia
