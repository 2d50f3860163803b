#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "ia_common.h"
#include "ia_cover.h"
#include "ia_golden.h"

namespace ia {

struct AxiBurst {
  bool write = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 5;
  int burst = kIncr;
  bool lock = false;
  int user = 0;
  std::vector<std::array<uint8_t, kBeatBytes>> wdata;
  std::vector<uint32_t> wstrb;

  // progress
  uint64_t present_cycle = 0;
  uint64_t handshake_cycle = 0;
  uint64_t first_data_cycle = 0;
  uint32_t wid = 0;
  int beat = 0;
  bool addr_done = false;
  int w_sent = 0;
  uint64_t serial = 0;

  int beats() const { return len + 1; }
  int bytes() const { return 1 << size; }
  uint64_t beat_addr(int n) const;
  // byte lanes [lo, hi] of beat n and the bus-aligned address of lane 0
  void lanes(int n, int* lo, int* hi, uint64_t* bus_base) const;
};

struct ClientPinsIn {
  bool aw_ready, w_ready, ar_ready;
  bool b_valid, r_valid;
  int b_id, b_resp;
  int r_id, r_resp;
  bool r_last;
  std::array<uint8_t, kBeatBytes> r_data;
};

struct ClientPinsOut {
  bool aw_valid = false, w_valid = false, ar_valid = false, b_ready = false, r_ready = false;
  int aw_id = 0, aw_len = 0, aw_size = 0, aw_burst = 0, aw_user = 0;
  uint64_t aw_addr = 0;
  bool aw_lock = false;
  int ar_id = 0, ar_len = 0, ar_size = 0, ar_burst = 0, ar_user = 0;
  uint64_t ar_addr = 0;
  bool ar_lock = false;
  std::array<uint8_t, kBeatBytes> w_data{};
  uint32_t w_strb = 0;
  bool w_last = false;
};

class AxiClient {
 public:
  AxiClient(int port, const BuildCfg& cfg, Golden& golden, Rng& rng, Cover& cover)
      : port_(port), cfg_(cfg), golden_(golden), rng_(rng), cover_(cover) {}

  // knobs
  double p_r_ready = 1.0;
  double p_b_ready = 1.0;
  double p_a_valid = 1.0;
  double p_w_valid = 1.0;
  bool w_before_aw = true;
  int max_reads = 8;
  int max_writes = 8;
  bool record_writes = false;  // keep the address and B cycle of every completed write
  bool record_reads = false;   // keep the address, AR cycle and last R cycle of every completed read
  bool record_handshakes = false;  // keep the cycle of every AW and B handshake
  bool record_beats = false;       // keep every R beat with its address and response
  std::function<void(int port, const AxiBurst&)> on_push;  // sees every burst handed to the port
  // sees every burst at its last R beat or its B, with that cycle
  std::function<void(int port, const AxiBurst&, uint64_t cycle)> on_done;

  void push(const AxiBurst& burst);
  void sample(const ClientPinsIn& in, uint64_t cycle);
  void drive(ClientPinsOut& out, uint64_t cycle);
  void reset();
  bool idle() const;
  size_t pending() const;
  // AR handshake of the oldest read still waiting for data, or now
  uint64_t oldest_read(uint64_t now) const;

  // results
  uint64_t reads_done = 0;
  uint64_t writes_done = 0;
  uint64_t r_beats = 0;
  uint64_t w_beats = 0;
  uint64_t w_valid_cycles = 0;
  uint64_t w_stall_cycles = 0;   // WVALID high and WREADY low
  uint64_t aw_stall_cycles = 0;  // AWVALID high and AWREADY low
  uint64_t ar_valid_cycles = 0;
  uint64_t ar_stall_cycles = 0;  // ARVALID high and ARREADY low
  uint64_t b_wait_sum = 0;       // cycles from AW handshake to B, summed over writes
  std::deque<std::pair<uint64_t, uint64_t>> completed_writes;
  struct ReadRecord {
    uint64_t addr;
    uint64_t ar_cycle;
    uint64_t last_cycle;
  };
  std::deque<ReadRecord> completed_reads;
  uint64_t last_progress = 0;
  std::vector<uint64_t> read_latency;
  std::vector<uint64_t> aw_handshakes;
  std::vector<uint64_t> b_handshakes;
  struct BeatRecord {
    uint64_t addr;  // bus-aligned address of the beat
    int id;
    int resp;
    std::array<uint8_t, kBeatBytes> data;
  };
  std::deque<BeatRecord> beats;

 private:
  using BurstPtr = std::shared_ptr<AxiBurst>;

  void check_r_beat(AxiBurst& b, const ClientPinsIn& in, uint64_t cycle);
  void check_stable(const ClientPinsIn& in);
  void cover_burst(const AxiBurst& b);
  void check_read_order(const AxiBurst& b, uint64_t addr, uint8_t value, uint64_t cycle);
  void count_read_lines(const AxiBurst& b, int delta);
  void sweep_read_order(uint64_t cycle);

  int port_;
  const BuildCfg& cfg_;
  Golden& golden_;
  Rng& rng_;
  Cover& cover_;

  std::deque<BurstPtr> todo_read_;
  std::deque<BurstPtr> todo_write_;
  std::deque<BurstPtr> ar_queue_;
  std::deque<BurstPtr> aw_queue_;
  std::deque<BurstPtr> w_queue_;
  std::map<int, std::deque<BurstPtr>> reads_by_id_;
  std::map<int, std::deque<BurstPtr>> writes_by_id_;
  BurstPtr r_current_;
  int reads_out_ = 0;
  int writes_out_ = 0;

  // SAME-ID READ ORDER
  // Writes each byte of a line may have come from, as seen by the newest read of that ID and line.
  struct SeenLine {
    std::array<std::vector<uint32_t>, kLineBytes> writes;
    std::array<uint64_t, kLineBytes> serial{};
    uint64_t last_cycle = 0;
  };
  std::map<std::pair<int, uint64_t>, SeenLine> seen_;
  std::map<std::pair<int, uint64_t>, int> reads_of_line_;  // issued and not complete
  std::vector<uint32_t> found_;
  uint64_t next_serial_ = 1;

  ClientPinsOut out_;
  bool ar_shown_ = false, aw_shown_ = false, w_shown_ = false;

  // previous cycle, for stability checks
  bool prev_r_stall_ = false, prev_b_stall_ = false;
  ClientPinsIn prev_in_{};
};

}  // namespace ia
