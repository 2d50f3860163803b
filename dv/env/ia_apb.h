#pragma once

#include <cstdint>
#include <deque>

#include "ia_common.h"

namespace ia {

struct ApbPinsIn {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

struct ApbPinsOut {
  bool psel = false, penable = false, pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

class ApbDriver {
 public:
  struct Op {
    bool write;
    uint16_t addr;
    uint32_t wdata;
    uint8_t strb;
    uint32_t rdata;
    bool slverr;
    bool done;
  };

  // returns a handle valid until reset
  size_t push(bool write, uint16_t addr, uint32_t wdata = 0, uint8_t strb = 0xF) {
    ops_.push_back({write, addr, wdata, write ? strb : uint8_t{0}, 0, false, false});
    return base_ + ops_.size() - 1;
  }
  const Op* result(size_t handle) const {
    if (handle < base_ || handle - base_ >= ops_.size()) return nullptr;
    return &ops_[handle - base_];
  }
  bool idle() const { return next_ >= ops_.size() && phase_ == 0; }
  uint64_t wait_states = 0;

  void sample(const ApbPinsIn& in) {
    if (phase_ == 2 && in.pready) {
      Op& op = ops_[next_];
      op.rdata = in.prdata;
      op.slverr = in.pslverr;
      op.done = true;
      next_++;
      phase_ = 0;
    } else if (phase_ == 2) {
      wait_states++;
    } else if (phase_ == 1) {
      phase_ = 2;
    }
  }

  void drive(ApbPinsOut& out) {
    out = ApbPinsOut();
    if (phase_ == 0 && next_ < ops_.size()) phase_ = 1;
    if (phase_ == 0) return;
    const Op& op = ops_[next_];
    out.psel = true;
    out.penable = (phase_ == 2);
    out.pwrite = op.write;
    out.paddr = op.addr;
    out.pwdata = op.wdata;
    out.pstrb = op.strb;
  }

  void reset() {
    base_ += ops_.size();
    ops_.clear();
    next_ = 0;
    phase_ = 0;
  }

 private:
  std::deque<Op> ops_;
  size_t base_ = 0;
  size_t next_ = 0;
  int phase_ = 0;  // 0 idle, 1 setup, 2 access
};

}  // namespace ia
