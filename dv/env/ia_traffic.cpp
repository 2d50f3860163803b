#include "ia_traffic.h"

namespace ia {

uint64_t Traffic::pick_line(const TrafficCfg& cfg) {
  if (!cfg.hot_lines.empty() && rng_.chance(cfg.p_hot)) return cfg.hot_lines[rng_.below(cfg.hot_lines.size())];
  if (rng_.chance(cfg.p_far)) return rng_.below(1ULL << (build_.pa_width - 6));
  return (cfg.region_base >> 6) + rng_.below(cfg.region_lines);
}

void Traffic::fill_write(AxiBurst& b, double p_sparse) {
  b.wdata.assign(static_cast<size_t>(b.beats()), {});
  b.wstrb.assign(static_cast<size_t>(b.beats()), 0);
  for (int n = 0; n < b.beats(); n++) {
    int lo, hi;
    uint64_t base;
    b.lanes(n, &lo, &hi, &base);
    bool sparse = rng_.chance(p_sparse);
    for (int lane = 0; lane < kBeatBytes; lane++) {
      b.wdata[n][lane] = static_cast<uint8_t>(rng_.next());
      if (lane >= lo && lane <= hi && (!sparse || rng_.chance(0.5))) b.wstrb[n] |= 1U << lane;
    }
  }
}

AxiBurst Traffic::full_line(bool write, uint64_t line, int id, int user) {
  AxiBurst b;
  b.write = write;
  b.id = id;
  b.addr = line << 6;
  b.len = 1;
  b.size = 5;
  b.burst = kIncr;
  b.user = user;
  if (write) fill_write(b, 0.0);
  return b;
}

AxiBurst Traffic::make(int port, bool write, const TrafficCfg& cfg) {
  AxiBurst b;
  b.write = write;
  b.id = static_cast<int>((rng_.below(static_cast<uint64_t>(cfg.id_count)) * 37 + static_cast<uint64_t>(port)) & 0xFF);
  b.user = static_cast<int>(rng_.below(1U << 9));
  uint64_t line = pick_line(cfg);
  uint64_t base = line << 6;

  if (write && port < 2 && rng_.chance(cfg.p_stash)) {
    b = full_line(true, line, b.id, b.user | (1 << kUserStashBit));
    if (rng_.chance(0.1)) b.wstrb[1] &= 0x7FFFFFFFU;  // a partial stash goes as a plain write
    return b;
  }
  if (write && port >= 2 && rng_.chance(cfg.p_stash)) b.user |= 1 << kUserStashBit;

  if (rng_.chance(cfg.p_exclusive)) {
    // exclusive: power-of-two total of at most 128 bytes, aligned to it
    b.lock = true;
    b.burst = kIncr;
    b.size = rng_.range(0, 5);
    int max_beats_log = 7 - b.size;
    if (max_beats_log > 4) max_beats_log = 4;
    int beats_log = rng_.range(0, max_beats_log);
    b.len = (1 << beats_log) - 1;
    uint64_t total = static_cast<uint64_t>(b.beats()) << b.size;
    b.addr = (base + rng_.below(64)) & ~(total - 1);
  } else if (rng_.chance(cfg.p_full_line)) {
    b.addr = base;
    b.len = 1;
    b.size = 5;
    b.burst = kIncr;
  } else {
    b.size = rng_.chance(cfg.p_narrow) ? rng_.range(0, 4) : 5;
    uint64_t nb = 1ULL << b.size;
    double pick = static_cast<double>(rng_.below(1000)) / 1000.0;
    if (pick < cfg.p_wrap) {
      b.burst = kWrap;
      static const int kWrapLens[4] = {1, 3, 7, 15};
      b.len = kWrapLens[rng_.below(4)];
      b.addr = (base + rng_.below(64)) & ~(nb - 1);
    } else if (pick < cfg.p_wrap + cfg.p_fixed) {
      b.burst = kFixed;
      b.len = rng_.range(0, 15);
      b.addr = base + rng_.below(64);
      if (!rng_.chance(cfg.p_unaligned)) b.addr &= ~(nb - 1);
    } else {
      b.burst = kIncr;
      b.len = rng_.chance(cfg.p_long) ? rng_.range(16, 255) : rng_.range(0, cfg.max_len);
      b.addr = base + rng_.below(64);
      if (!rng_.chance(cfg.p_unaligned)) b.addr &= ~(nb - 1);
      // AXI4 keeps a burst in one 4 KB page, but the block increments across it, so a few cross
      if (!rng_.chance(cfg.p_cross_page)) {
        uint64_t aligned = b.addr & ~(nb - 1);
        uint64_t room = (4096 - (aligned & 4095)) / nb;
        if (static_cast<uint64_t>(b.len) + 1 > room) b.len = static_cast<int>(room) - 1;
      }
    }
  }
  if (rng_.chance(cfg.p_alias) && build_.pa_width < 40) {
    b.addr |= rng_.below(1ULL << (40 - build_.pa_width)) << build_.pa_width;
  }
  if (write) fill_write(b, cfg.p_sparse_strb);
  return b;
}

}  // namespace ia
