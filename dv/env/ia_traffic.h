#pragma once

#include <vector>

#include "ia_axi_client.h"
#include "ia_common.h"

namespace ia {

struct TrafficCfg {
  double p_write = 0.5;
  double p_full_line = 0.3;   // aligned 64-byte INCR, len 1, size 5
  double p_wrap = 0.15;
  double p_fixed = 0.1;
  double p_long = 0.03;       // INCR up to 256 beats
  int max_len = 15;
  double p_narrow = 0.3;      // size below 5
  double p_unaligned = 0.3;
  double p_sparse_strb = 0.1;
  double p_exclusive = 0.0;
  double p_stash = 0.0;       // AWUSER bit 9, honoured on ports 0 and 1
  double p_alias = 0.0;       // random address bits above the build's width
  double p_cross_page = 0.02; // INCR bursts that run across a 4 KB boundary
  int id_count = 4;
  uint64_t region_base = 0x0100000;
  uint64_t region_lines = 4096;
  std::vector<uint64_t> hot_lines;  // line addresses (PA >> 6)
  double p_hot = 0.0;
  double p_far = 0.02;        // anywhere below the build's width
};

class Traffic {
 public:
  Traffic(const BuildCfg& build, Rng& rng) : build_(build), rng_(rng) {}

  AxiBurst make(int port, bool write, const TrafficCfg& cfg);
  AxiBurst full_line(bool write, uint64_t line, int id, int user = 0);
  void fill_write(AxiBurst& b, double p_sparse);
  uint64_t pick_line(const TrafficCfg& cfg);

 private:
  const BuildCfg& build_;
  Rng& rng_;
};

}  // namespace ia
