// Host data beats of one slice: pool entries set aside for them and the pairing of beats with their message.
module ia_dir_hdat
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned Slots = PoolHostEntries,
  localparam int unsigned SlotBits = $clog2(Slots),
  localparam pool_idx_t FirstEntry = pool_idx_t'(PoolEntries - Slots)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // beats from the link, never refused
  input  logic                      hdat_valid_i,
  input  hdat_msg_t                 hdat_i,
  output logic                      hdat_free_o,     // one slot freed
  output logic                      drop_o,          // no slot left for a new message
  output la_t                       drop_line_o,

  // pool write, one cycle after the beat arrives
  output logic      [PoolBanks-1:0] next_bank_o,     // bank the registered beat writes next cycle
  output logic                      wr_valid_o,
  output pool_idx_t                 wr_entry_o,
  output logic                      wr_half_o,
  output logic                      wr_poison_o,
  output logic      [BeatBits-1:0]  wr_data_o,

  // S1 lookup of a message's beats, S2 claim
  input  agent_t                    look_agent_i,
  input  la_t                       look_line_i,
  input  logic                      look_valid_i,
  output logic                      ready_o,         // registered: both beats are in the pool
  output pool_idx_t                 entry_o,
  input  logic                      claim_i,         // the message's pass took its data
  input  logic                      drop_claim_i,    // the data is not used and its slot is freed now

  // pool entries released by the tracker
  input  logic      [PoolFreePorts-1:0] pool_free_i,
  input  pool_idx_t [PoolFreePorts-1:0] pool_free_idx_i
);

  `include "ia_assert.svh"

  localparam int unsigned PoolBankBits = $clog2(PoolBanks);

  typedef logic [Slots-1:0] slot_vec_t;

  function automatic logic is_host_entry(pool_idx_t entry);
    return entry >= FirstEntry;
  endfunction

  function automatic logic [SlotBits-1:0] slot_of(pool_idx_t entry);
    return SlotBits'(entry - FirstEntry);
  endfunction

  // SLOTS
  slot_vec_t             used_q;     // holds beats or data in use
  slot_vec_t             open_q;     // still pairs beats (message not taken)
  logic [Slots-1:0][1:0] seen_q;     // halves arrived
  agent_t                agent_q [Slots];
  la_t                   line_q  [Slots];

  // BEAT PAIRING
  slot_vec_t            beat_match;
  logic                 beat_hit;
  logic [SlotBits-1:0]  beat_slot;
  logic                 free_found;
  logic [SlotBits-1:0]  free_slot;
  logic                 beat_take;
  logic [SlotBits-1:0]  beat_target;

  always_comb begin
    beat_hit   = 1'b0;
    beat_slot  = '0;
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      beat_match[s] = open_q[s] && (agent_q[s] == hdat_i.agent) && (line_q[s] == hdat_i.line)
                      && !seen_q[s][hdat_i.half];
      if (beat_match[s]) begin
        beat_hit  = 1'b1;
        beat_slot = SlotBits'(s);
      end
      if (!used_q[s]) begin
        free_found = 1'b1;
        free_slot  = SlotBits'(s);
      end
    end
  end

  assign beat_take   = hdat_valid_i && (beat_hit || free_found);
  assign beat_target = beat_hit ? beat_slot : free_slot;
  assign drop_o      = hdat_valid_i && !beat_hit && !free_found;
  assign drop_line_o = hdat_i.line;

  // POOL WRITE STAGE
  logic                wr_valid_q;
  logic [SlotBits-1:0] wr_slot_q;
  logic                wr_half_q;
  logic                wr_poison_q;
  logic [BeatBits-1:0] wr_data_q;
  // only the bank bits of the entry matter here
  /* verilator lint_off UNUSEDSIGNAL */
  pool_idx_t           beat_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_entry  = FirstEntry + pool_idx_t'(beat_target);
  assign next_bank_o = beat_take ? (PoolBanks'(1) << beat_entry[PoolBankBits-1:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_slot_q  <= '0;
    end else begin
      wr_valid_q <= beat_take;
      if (beat_take) wr_slot_q <= beat_target;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      wr_half_q   <= hdat_i.half;
      wr_poison_q <= hdat_i.poison;
      wr_data_q   <= hdat_i.data;
    end
  end

  assign wr_valid_o  = wr_valid_q;
  assign wr_entry_o  = FirstEntry + pool_idx_t'(wr_slot_q);
  assign wr_half_o   = wr_half_q;
  assign wr_poison_o = wr_poison_q;
  assign wr_data_o   = wr_data_q;

  // MESSAGE LOOKUP
  // A slot is ready once both halves are written, which is one cycle after
  // the second beat arrived.
  logic                look_hit;
  logic [SlotBits-1:0] look_slot;
  logic                ready_q;
  logic [SlotBits-1:0] ready_slot_q;

  always_comb begin
    look_hit  = 1'b0;
    look_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (open_q[s] && (seen_q[s] == 2'b11) && (agent_q[s] == look_agent_i)
          && (line_q[s] == look_line_i) && !(wr_valid_q && (wr_slot_q == SlotBits'(s)))) begin
        look_hit  = 1'b1;
        look_slot = SlotBits'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      ready_slot_q <= '0;
    end else if (look_valid_i) begin
      ready_q      <= look_hit;
      ready_slot_q <= look_slot;
    end
  end

  assign ready_o = ready_q;
  assign entry_o = FirstEntry + pool_idx_t'(ready_slot_q);

  // SLOT RELEASE
  slot_vec_t release_vec;

  always_comb begin
    release_vec = '0;
    for (int unsigned port = 0; port < PoolFreePorts; port++) begin
      if (pool_free_i[port] && is_host_entry(pool_free_idx_i[port])) begin
        release_vec[slot_of(pool_free_idx_i[port])] = 1'b1;
      end
    end
    if (drop_claim_i) release_vec[ready_slot_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      open_q <= '0;
      seen_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (release_vec[s]) begin
          used_q[s] <= 1'b0;
          open_q[s] <= 1'b0;
          seen_q[s] <= '0;
        end
      end
      if ((claim_i || drop_claim_i) && !release_vec[ready_slot_q]) open_q[ready_slot_q] <= 1'b0;
      if (beat_take) begin
        used_q[beat_target]              <= 1'b1;
        open_q[beat_target]              <= 1'b1;
        seen_q[beat_target][hdat_i.half] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && !beat_hit) begin
      agent_q[free_slot] <= hdat_i.agent;
      line_q[free_slot]  <= hdat_i.line;
    end
  end

  // SLOT RETURN
  // Each freed slot is reported once, one pulse a cycle, so the host port
  // can return the credit of the message that held it. A dropped beat took
  // no slot and is not reported.
  logic [$clog2(Slots+1)-1:0] owed_q;
  logic [$clog2(Slots+1)-1:0] released;

  always_comb begin
    released = '0;
    for (int unsigned s = 0; s < Slots; s++) released += ($clog2(Slots + 1))'(release_vec[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + released - ($clog2(Slots + 1))'(owed_q != '0);
    end
  end

  assign hdat_free_o = (owed_q != '0);

  // ASSERTIONS
  `IA_ASSERT(ReleaseOnlyUsed, (release_vec & ~used_q) == '0)
  `IA_ASSERT(ClaimReady, claim_i || drop_claim_i |-> ready_q && open_q[ready_slot_q])
  `IA_ASSERT(NoBeatOverrun, beat_take && beat_hit |-> !seen_q[beat_target][hdat_i.half])
  `IA_ASSERT(OwedBound, owed_q <= ($clog2(Slots + 1))'(Slots))
  `IA_ASSERT_KNOWN(FreeKnown, hdat_free_o)

endmodule
