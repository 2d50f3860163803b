// Free list of the line buffer pool with its lane and pipeline candidates.
module ia_pool_alloc #(
  parameter int unsigned FreePorts = 4
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // write-data lanes
  input  logic [ia_llc_pkg::WdLanes-1:0]         lane_offer_i,  // a beat waits on the lane
  input  logic [ia_llc_pkg::WdLanes-1:0]         lane_fire_i,
  input  logic [ia_llc_pkg::WdLanes-1:0]         lane_last_i,
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::WdLanes-1:0] lane_entry_o,
  output logic [ia_llc_pkg::WdLanes-1:0]         lane_entry_ok_o,
  input  logic [ia_llc_pkg::WdLanes-1:0][ia_llc_pkg::PoolBanks-1:0] lane_held_i,  // banks still written by accepted beats

  // pipeline candidates
  output logic [1:0]                             pool_cand_valid_o,
  output ia_llc_pkg::pool_idx_t [1:0]            pool_cand_o,
  input  logic [1:0]                             pool_take_i,

  // entries given back
  input  logic [FreePorts-1:0]                   pool_free_i,
  input  ia_llc_pkg::pool_idx_t [FreePorts-1:0]  pool_free_idx_i,
  output logic                                   pool_freed_o
);

  import ia_llc_pkg::*;

  `include "ia_assert.svh"

  localparam int unsigned Entries = PoolEntries;
  localparam int unsigned Banks = PoolBanks;
  localparam int unsigned PoolBankBits = $clog2(PoolBanks);
  localparam int unsigned PerBank = PoolEntries / PoolBanks;
  localparam int unsigned Lanes = WdLanes;
  localparam int unsigned Slots = WdLanes + 2;  // lane candidates first, then the pipe's
  // The top entries hold host data beats; the host side allocates and frees
  // them itself, so they never enter the free list.
  localparam logic [PoolEntries-1:0] HostMask = ~((PoolEntries)'(0)) << (PoolEntries - PoolHostEntries);
  localparam logic [PoolBits-1:0] ClientCap = PoolBits'(PoolClientCap);
  localparam int unsigned FreeCountBits = $clog2(FreePorts + 1);

  typedef logic [PoolBankBits-1:0] bank_t;
  typedef logic [Banks-1:0] bank_vec_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_vec_t bank_bit(pool_idx_t entry);
    return bank_vec_t'(1) << entry[PoolBankBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE
  logic [Entries-1:0]           free_q;    // free and not held by a candidate
  logic [Entries-1:0]           client_q;  // entry holds client write data
  logic [PoolBits-1:0]          client_count_q;
  logic [Slots-1:0]             cand_valid_q;
  pool_idx_t [Slots-1:0]        cand_q;
  logic [Lanes-1:0]             mid_q;     // lane between the two beats of a line
  logic                         owed_q;    // lane 1 goes first at the cap
  pool_idx_t [Lanes-1:0]        cur_q;
  logic [PoolBankBits-1:0]          rotate_q;
  logic [PoolBankBits-1:0]          pipe_next_q;  // bank the next pipe candidate starts from
  logic                         freed_q;

  // LANES
  logic [Lanes-1:0] lane_take;
  logic [Lanes-1:0] mid_d;
  pool_idx_t [Lanes-1:0] cur_d;
  logic             lane0_may_take;
  logic             lane1_refused;

  // At the cap lane 0 would take every entry given back, and the line held
  // on lane 1 would never start. Lane 1 therefore goes first once lane 0 has
  // started a line past it, and the lanes take turns while both wait.
  assign lane0_may_take = !mid_q[0] && cand_valid_q[0]
                          && ((client_count_q + PoolBits'(owed_q)) < ClientCap);
  assign lane1_refused  = lane_offer_i[1] && !mid_q[1] && !lane_entry_ok_o[1];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_entry_o[lane] = mid_q[lane] ? cur_q[lane] : cand_q[lane];
      lane_take[lane]    = lane_fire_i[lane] && !mid_q[lane];
      mid_d[lane]        = mid_q[lane];
      cur_d[lane]        = cur_q[lane];
      if (lane_fire_i[lane]) begin
        mid_d[lane] = !lane_last_i[lane];
        if (!mid_q[lane]) cur_d[lane] = cand_q[lane];
      end
    end
    // A second lane may only start a line if both starting together stays under the cap.
    lane_entry_ok_o[0] = mid_q[0] || lane0_may_take;
    lane_entry_ok_o[1] = mid_q[1] ||
                         (cand_valid_q[1] &&
                          ((client_count_q + PoolBits'(lane0_may_take)) < ClientCap));
  end

  // CANDIDATE REFILL
  // Only slots that are empty in the registered state are refilled, so the
  // choice and the free vector never wait for this cycle's lane handshakes or
  // pipe takes. A slot taken in cycle n is empty in n+1 and offers its next
  // entry in n+2, which still allows a lane line (two beats) every two cycles.
  logic [Slots-1:0]      slot_taken;
  logic [Slots-1:0]      cand_valid_d;
  logic [Slots-1:0]      cand_fill;
  pool_idx_t [Slots-1:0] cand_d;
  logic [Entries-1:0]    picked;
  bank_vec_t             bank_has_free;
  pool_idx_t [Banks-1:0] bank_first;
  bank_vec_t             bank_used;
  bank_vec_t             lane_banks [Lanes];
  bank_vec_t             allowed;
  bank_vec_t             preferred;
  logic                  bank_found;
  bank_t                 bank_pick;
  bank_t                 search_start;
  bank_t                 pipe_start;
  bank_t                 pipe_next_d;

  // lowest free entry of each bank
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_has_free[bank] = 1'b0;
      bank_first[bank]    = pool_idx_t'(bank);
      for (int unsigned slot = PerBank; slot > 0; slot--) begin
        if (free_q[(slot-1)*Banks+bank]) begin
          bank_has_free[bank] = 1'b1;
          bank_first[bank]    = {(PoolBits - PoolBankBits)'(slot - 1), bank_t'(bank)};
        end
      end
    end
  end

  // banks each lane may still write: its open line, its candidate and a beat
  // that was accepted but not yet written
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_banks[lane] = lane_held_i[lane];
      if (mid_q[lane]) lane_banks[lane] |= bank_bit(cur_q[lane]);
      if (cand_valid_q[lane]) lane_banks[lane] |= bank_bit(cand_q[lane]);
    end
  end

  always_comb begin
    cand_fill  = '0;
    cand_d     = cand_q;
    picked     = '0;
    bank_used  = '0;
    pipe_start = pipe_next_q;

    for (int unsigned slot = 0; slot < Slots; slot++) begin
      allowed = bank_has_free & ~bank_used;
      if (slot < Lanes) begin
        allowed &= ~lane_banks[Lanes-1-slot];
        preferred = allowed;
      end else begin
        preferred = allowed;
        if (cand_valid_q[Slots+Lanes-1-slot]) begin
          preferred &= ~bank_bit(cand_q[Slots+Lanes-1-slot]);
        end
        if (preferred == '0) preferred = allowed;
      end

      // Pipe candidates walk the banks in turn, so fills that complete close
      // together land in different banks from the ones being read out.
      search_start = (slot < Lanes) ? bank_t'(rotate_q + bank_t'(slot)) : pipe_start;
      bank_found   = 1'b0;
      bank_pick    = '0;
      for (int unsigned step = Banks; step > 0; step--) begin
        if (preferred[search_start+bank_t'(step-1)]) begin
          bank_found = 1'b1;
          bank_pick  = search_start + bank_t'(step - 1);
        end
      end

      if (!cand_valid_q[slot] && bank_found) begin
        cand_fill[slot]               = 1'b1;
        cand_d[slot]                  = bank_first[bank_pick];
        picked[bank_first[bank_pick]] = 1'b1;
        bank_used[bank_pick]          = 1'b1;
        if (slot >= Lanes) pipe_start = bank_pick + 1'b1;
      end
    end
    pipe_next_d = pipe_start;
  end

  assign slot_taken   = {pool_take_i, lane_take};
  assign cand_valid_d = (cand_valid_q & ~slot_taken) | cand_fill;

  // FREE LIST
  logic [Entries-1:0] freed;
  logic [Entries-1:0] client_freed;
  logic [FreeCountBits-1:0] client_frees;

  always_comb begin
    freed        = '0;
    client_freed = '0;
    client_frees = '0;
    for (int unsigned port = 0; port < FreePorts; port++) begin
      if (pool_free_i[port] && !HostMask[pool_free_idx_i[port]]) begin
        freed[pool_free_idx_i[port]] = 1'b1;
        if (client_q[pool_free_idx_i[port]]) begin
          client_freed[pool_free_idx_i[port]] = 1'b1;
          client_frees += FreeCountBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q         <= ~HostMask;
      client_q       <= '0;
      client_count_q <= '0;
      cand_valid_q   <= '0;
      cand_q         <= '0;
      mid_q          <= '0;
      owed_q         <= 1'b0;
      cur_q          <= '0;
      rotate_q       <= '0;
      pipe_next_q    <= '0;
      freed_q        <= 1'b0;
    end else begin
      pipe_next_q  <= pipe_next_d;
      free_q       <= (free_q & ~picked) | freed;
      cand_valid_q <= cand_valid_d;
      cand_q       <= cand_d;
      mid_q        <= mid_d;
      cur_q        <= cur_d;
      if (lane_take[1] || !lane_offer_i[1]) begin
        owed_q <= 1'b0;
      end else if (lane1_refused && (lane_take[0] || !lane_offer_i[0])) begin
        owed_q <= 1'b1;
      end
      rotate_q     <= rotate_q + 1'b1;
      freed_q      <= (freed != '0);
      client_count_q <= client_count_q + PoolBits'(lane_take[0]) + PoolBits'(lane_take[1]) -
                        PoolBits'(client_frees);
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (client_freed[entry]) client_q[entry] <= 1'b0;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (lane_take[lane]) client_q[cand_q[lane]] <= 1'b1;
      end
    end
  end

  assign pool_cand_valid_o = cand_valid_q[Slots-1:Lanes];
  assign pool_cand_o       = cand_q[Slots-1:Lanes];
  assign pool_freed_o      = freed_q;

  // ASSERTIONS
  logic [Entries-1:0]   held;
  bank_vec_t          lane_held [Lanes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_held[lane] = '0;
      if (mid_q[lane]) lane_held[lane] |= bank_bit(cur_q[lane]);
      if (cand_valid_q[lane]) lane_held[lane] |= bank_bit(cand_q[lane]);
    end
    held = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (cand_valid_q[slot]) held[cand_q[slot]] = 1'b1;
    end
  end

  logic [FreePorts-1:0] host_freed;

  always_comb begin
    for (int unsigned port = 0; port < FreePorts; port++) host_freed[port] = HostMask[pool_free_idx_i[port]];
  end

  `IA_ASSERT(ClientShareCapped, client_count_q <= ClientCap)
  `IA_ASSERT(OwedLaneFirst, owed_q && cand_valid_q[1] |-> !lane_take[0] || lane_entry_ok_o[1])
  `IA_ASSERT_KNOWN(OwedKnown, owed_q)
  `IA_COVER(CoverOwedStart, owed_q && lane_take[1])
  `IA_ASSERT(HostEntriesNeverFree, ((free_q | held) & HostMask) == '0)
  `IA_ASSERT(FreeNotHeld, (free_q & held) == '0)
  `IA_ASSERT(FreedWasBusy, (freed & (free_q | held)) == '0)
  `IA_ASSERT(FreedOnce, $countones(freed) == $countones(pool_free_i & ~host_freed))
  `IA_ASSERT(TakeOnlyValid, (pool_take_i & ~pool_cand_valid_o) == '0)
  `IA_ASSERT(LaneTakeOnlyValid, (lane_take & ~cand_valid_q[Lanes-1:0]) == '0)
  `IA_ASSERT(LaneBanksDisjoint, (lane_held[0] & lane_held[1]) == '0)
  `IA_ASSERT(CandidatesDistinct, $countones(held) ==
             $countones(cand_valid_q))

endmodule
