#pragma once

#include <array>
#include <functional>
#include <memory>
#include <string>

#include "Vtb_top.h"
#include "verilated.h"

#include "ia_apb.h"
#include "ia_axi_client.h"
#include "ia_common.h"
#include "ia_cover.h"
#include "ia_golden.h"
#include "ia_host_model.h"
#include "ia_mem_model.h"
#include "ia_traffic.h"

namespace ia {

class Tb {
 public:
  Tb(VerilatedContext* ctx, const BuildCfg& build, uint64_t seed);
  ~Tb();

  // CLOCK AND RESET
  void step();
  void steps(uint64_t n) {
    for (uint64_t i = 0; i < n && !stop; i++) step();
  }
  // Holds reset for the given cycles; the models drop their transactions.
  void assert_reset(int cycles);
  // Waits until the first port accepts a transfer; checks the initialization time.
  bool wait_ready(uint64_t limit);
  bool idle() const;
  bool irq_level() const { return irq_; }
  // Runs until every client is idle or the watchdog fires.
  bool drain(uint64_t limit);
  void finish();

  // BACKDOOR
  // Tag words are 48 bits: the entry in bits 40:0, its check bits above.
  std::array<uint64_t, kNumWays> tag_row(int slice, uint64_t set);
  void tag_flip(int slice, uint64_t set, int way, int bit);
  // The coded line as bytes, bit n of the line in byte n / 8.
  std::vector<uint8_t> data_line(int slice, uint64_t set, int way);
  void data_flip(int slice, uint64_t set, int way, int position);
  // Way of a resident line (state P, C or D and not disabled), or -1.
  int find_way(uint64_t line, uint64_t* word = nullptr);
  std::array<uint32_t, kNumParts> recount_occupancy();
  // Passes of the host requests of one line, one record per grant, in the fields of ClaimField.
  // kClaimFrom is the first pass made with no turn of the clients in the slice, from which the request claims, and
  // kClaimTurn is 1 when a pass met a turn.
  enum ClaimField {
    kClaimArrive, kClaimFirst, kClaimFree, kClaimSnoop, kClaimAnswer, kClaimGrant, kClaimStarts, kClaimFrom,
    kClaimTurn, kClaimFields
  };
  void claim_watch(uint64_t line);
  std::vector<std::array<int64_t, kClaimFields>> claim_records();
  // client accesses of the watched line that started since the testbench began
  int64_t claim_client_starts();

  // APB
  bool apb(bool write, uint16_t addr, uint32_t wdata, uint32_t* rdata, bool* slverr, uint8_t strb = 0xF);
  uint32_t apb_read(uint16_t addr);
  void apb_write(uint16_t addr, uint32_t value);

  const BuildCfg build;
  Rng rng;
  Cover cover;
  Golden golden;
  MemStore store;
  Traffic traffic;
  std::array<std::unique_ptr<AxiClient>, kNumPorts> client;
  std::array<std::unique_ptr<MemModel>, kNumSlices> mem;
  HostModel host;
  ApbDriver apb_driver;

  uint64_t cycle = 0;
  bool in_reset = true;
  bool stop = false;
  bool keep_going = false;  // debug: run on after the first mismatch
  // every ready output low in reset, not only those of the client request channels
  bool strict_reset = false;
  uint64_t edges_in_reset = 0;
  bool first_reset = true;
  bool irq_seen = false;
  uint64_t stall_limit = 20000;
  uint64_t max_cycles = 400000;
  // +stop_cycle=N ends the run as a failure after N cycles, to time a fixed stretch of a long test
  uint64_t stop_cycle = UINT64_MAX;
  // golden versions a read with its AR at this cycle may return are kept
  uint64_t golden_hold = UINT64_MAX;
  uint64_t reset_release = 0;
  // the host link level rises this many cycles after the block's reset release, earlier when negative
  int64_t link_offset = 0;
  uint64_t first_ready = 0;
  bool ready_seen = false;
  // called after every clock edge outside reset, for checks that run while traffic runs
  std::function<void(Tb&)> cycle_hook;

 private:
  bool backdoor_scope();
  int active_outputs();
  void read_pins();
  void write_pins();
  void check_quiet();
  uint64_t last_progress() const;

  uint64_t last_idle_ = 0;  // last cycle in which every client was idle

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_top> dut_;
  std::array<ClientPinsIn, kNumPorts> cin_{};
  std::array<ClientPinsOut, kNumPorts> cout_{};
  std::array<MemPinsIn, kNumSlices> min_{};
  std::array<MemPinsOut, kNumSlices> mout_{};
  HostPinsIn hin_{};
  HostPinsOut hout_{};
  ApbPinsIn ain_{};
  ApbPinsOut aout_{};
  bool irq_ = false;
};

}  // namespace ia
