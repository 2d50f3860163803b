#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>
#include <vector>

#include "ia_common.h"
#include "ia_cover.h"
#include "ia_golden.h"

namespace ia {

class MemStore {
 public:
  explicit MemStore(const BuildCfg& cfg) : cfg_(cfg) {}
  Golden::BaseLine& line(uint64_t line_addr);
  const std::unordered_map<uint64_t, Golden::BaseLine>& lines() const { return lines_; }
  void clear() { lines_.clear(); }
  uint64_t mask(uint64_t addr) const { return addr & cfg_.pa_mask(); }
  std::function<void(uint64_t line_addr, const Golden::BaseLine&)> on_commit;  // sees every write that lands

 private:
  const BuildCfg& cfg_;
  std::unordered_map<uint64_t, Golden::BaseLine> lines_;
};

struct MemPinsIn {
  bool aw_valid, w_valid, b_ready, ar_valid, r_ready;
  int aw_id, aw_len, aw_size, aw_burst;
  uint64_t aw_addr;
  int ar_id, ar_len, ar_size, ar_burst;
  uint64_t ar_addr;
  std::array<uint8_t, kBeatBytes> w_data;
  uint32_t w_strb;
  bool w_last, w_poison;
};

struct MemPinsOut {
  bool aw_ready = false, w_ready = false, b_valid = false, ar_ready = false, r_valid = false;
  int b_id = 0, b_resp = 0;
  int r_id = 0, r_resp = 0;
  bool r_last = false, r_poison = false;
  std::array<uint8_t, kBeatBytes> r_data{};
};

class MemModel {
 public:
  MemModel(int slice, const BuildCfg& cfg, MemStore& store, Golden& golden, Rng& rng, Cover& cover)
      : slice_(slice), cfg_(cfg), store_(store), golden_(golden), rng_(rng), cover_(cover) {}

  // knobs
  int latency = 45;
  int write_latency = -1;      // cycles from the last W beat to B, latency / 2 when negative
  int jitter = 0;
  // Reads are answered read_latency to read_latency + read_jitter cycles after AR, latency and jitter where negative.
  int read_latency = -1;
  int read_jitter = -1;
  bool commit_at_b = false;    // write data reaches the store with the B response, not with the W beat
  double p_ar_ready = 1.0;
  double p_aw_ready = 1.0;
  double p_w_ready = 1.0;
  double p_r_gap = 0.0;
  bool reorder = true;
  bool interleave = false;
  double p_read_error = 0.0;   // RRESP SLVERR on a read, transient
  double p_read_poison = 0.0;  // RUSER poison on one beat, transient
  double p_write_error = 0.0;  // BRESP SLVERR, the data is still stored
  uint64_t poison_grace = 5000;

  void sample(const MemPinsIn& in, uint64_t cycle);
  void drive(MemPinsOut& out, uint64_t cycle);
  void reset();
  bool idle() const { return reads_.empty() && writes_.empty() && early_w_.empty() && bresps_.empty(); }

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t write_errors = 0;
  uint64_t r_stalls = 0;       // cycles with RVALID high and RREADY low
  uint64_t read_occupancy = 0; // sum over cycles of the reads outstanding
  size_t outstanding_reads() const { return reads_.size(); }

 private:
  struct Read {
    int id;
    uint64_t line;
    uint64_t ready;
    int beat;
    std::array<uint8_t, kLineBytes> data;
    bool error;
    bool poison[2];
  };
  struct Write {
    int id;
    uint64_t line;
    int beats;
    bool data_done;
    std::array<uint8_t, kLineBytes> data;
    uint64_t strb;
    bool poison[2];
  };
  struct WBeat {
    std::array<uint8_t, kBeatBytes> data;
    uint32_t strb;
    bool last;
    bool poison;
  };
  struct BResp {
    int id;
    uint64_t line;
    uint64_t ready;
    bool error;
    std::array<uint8_t, kLineBytes> data;  // held back until B when commit_at_b is set
    uint64_t strb;
    bool poison[2];
  };

  bool check_ax(const char* channel, uint64_t addr, int len, int size, int burst, uint64_t* line);
  void apply_beat(Write& w, const WBeat& beat, uint64_t cycle);
  void commit(uint64_t line, const std::array<uint8_t, kLineBytes>& data, uint64_t strb, const bool poison[2]);
  int pick_read(uint64_t cycle);

  int slice_;
  const BuildCfg& cfg_;
  MemStore& store_;
  Golden& golden_;
  Rng& rng_;
  Cover& cover_;

  std::vector<Read> reads_;
  std::deque<Write> writes_;  // in AW order, until their B is taken
  std::deque<WBeat> early_w_;
  std::vector<BResp> bresps_;
  int r_current_ = -1;
  int b_current_ = -1;
  MemPinsOut out_;
};

}  // namespace ia
