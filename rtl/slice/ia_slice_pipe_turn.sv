// Turn of the clients on a line after a host grant that made its client accesses wait.
module ia_slice_pipe_turn
  import ia_llc_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // pass in S2, without tag errors
  input  logic                     client_i,
  input  logic                     hreq_i,
  input  tag_t                     line_tag_i,    // tag of the pass's line
  input  logic                     maint_i,
  input  logic                     err_i,         // any pass with a tag error
  input  logic [SetBits-1:0]       set_i,
  input  logic                     line_i,        // the pass's line is resident or pending
  input  way_t                     line_way_i,
  input  logic                     waits_i,       // client accesses of the line hold retry slots
  input  logic                     success_i,     // the client pass started
  input  logic                     pass_free_i,   // the client pass found the line neither held nor locked
  input  logic                     granted_i,     // the host request pass granted
  input  logic                     alloc_i,       // a miss allocates
  input  way_t                     victim_way_i,
  input  logic [NumWays-1:0]       clear_ways_i,  // ways the walker removes

  // line of the host request's last pass, kept by the claim and held in a turn
  input  logic [SetBits-1:0]       claim_set_i,
  input  logic [NumWays-1:0]       claim_ways_i,
  input  logic                     claim_held_i,  // host hold or walker lock on the claimed line

  // retry queue: a slot of the turn's line is woken or its pass is in flight,
  // or a slot of the line sleeps on a lock of the line or of its set
  input  logic                     line_busy_i,
  input  logic                     line_asleep_i,

  output logic                     turn_o,
  output logic                     turn_first_o,  // the line's woken slots replay first
  output tag_t                     turn_tag_o,
  output logic                     turn_pass_o    // host request held off by the turn
);

  `include "ia_assert.svh"

  localparam int unsigned TurnCycles = 63;
  localparam int unsigned StartWait  = 23;  // longest wait of the count for the replay
  localparam int unsigned CountBits  = $clog2(TurnCycles + StartWait);
  localparam int unsigned CountLoad  = TurnCycles + StartWait - 1;

  logic                 turn_q;
  logic [CountBits-1:0] count_q;
  tag_t                 tag_q;

  logic on_set;
  logic on_line;
  logic begin_turn;
  logic end_start;
  logic end_alloc;
  logic end_removed;
  logic end_count;
  logic end_turn;
  logic other_pass;
  logic line_pass;
  logic start_count;
  logic running;
  logic held;

  assign on_set  = (set_i == claim_set_i);
  assign on_line = on_set && line_i && claim_ways_i[line_way_i];

  // The retry queue holds every client access of the line that has not
  // started, so no host request pass of another line in between can hide
  // them. An access whose first pass is still in the pipeline also counts,
  // because it will find the grant's lock.
  assign begin_turn  = hreq_i && !turn_q && line_i && granted_i && waits_i;
  assign end_start   = client_i && success_i && on_line;
  assign end_alloc   = alloc_i && on_set && claim_ways_i[victim_way_i];
  assign end_removed = (maint_i && on_set && ((clear_ways_i & claim_ways_i) != '0)) || (err_i && on_set);
  assign end_count   = !held && (count_q == '0);
  assign end_turn    = turn_q && (end_start || end_alloc || end_removed || end_count);

  // A grant of another line with waiting client accesses would need a turn
  // of its own, and the slice has one. Its pass is held off like a pass of
  // the turn's line and is granted after the turn ends, when it begins one.
  assign other_pass  = hreq_i && turn_q && line_i && waits_i && !on_line;

  // The count waits for the replay of the client accesses that the line's
  // release woke: the first client pass of the line that finds no hold or
  // lock, or the first cycle in which no slot of the line is woken or in
  // flight. The retry queue replays those slots first and the arbiter
  // boosts them, so the replay comes within 24 cycles. The wait is capped at
  // StartWait cycles all the same, so the host bounds never rest on it.
  // Counts from CountLoad down to TurnCycles are the wait, and the 63
  // cycles of the turn follow. While the line has a host hold or walker
  // lock, its accesses sleep on it and make no pass, so the count is loaded
  // again.
  //
  // A pass of the line can also find the line locked by a transaction, such
  // as the write of the data that its own snoop brought back. Such a pass
  // starts nothing, and the access sleeps until the lock's release, so the
  // line counts as held while an access of it sleeps on the line or its set.
  // The replay after that release then comes first again.
  assign held        = claim_held_i || line_asleep_i;
  assign running     = (count_q < CountBits'(TurnCycles));
  assign line_pass   = client_i && on_line && pass_free_i;
  assign start_count = line_pass || !line_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q  <= 1'b0;
      count_q <= '0;
      tag_q   <= '0;
    end else begin
      if (begin_turn) begin
        turn_q  <= 1'b1;
        count_q <= CountBits'(CountLoad);
        tag_q   <= line_tag_i;
      end else if (end_turn) begin
        turn_q <= 1'b0;
      end else if (turn_q) begin
        if (held) begin
          count_q <= CountBits'(CountLoad);
        end else if (!running && start_count) begin
          count_q <= CountBits'(TurnCycles - 2);
        end else begin
          count_q <= count_q - 1'b1;
        end
      end
    end
  end

  assign turn_o      = turn_q;
  assign turn_first_o = turn_q && !running;
  assign turn_tag_o  = tag_q;
  assign turn_pass_o = hreq_i && turn_q && line_i && (on_line || waits_i);

  // ASSERTIONS
  `IA_ASSERT(TurnAfterWait, $rose(turn_q) |-> $past(hreq_i && granted_i && waits_i))
  `IA_ASSERT(WaitingGrantBegins, hreq_i && !turn_q && line_i && granted_i && waits_i |=> turn_q)
  `IA_ASSERT(TurnNamesLine, turn_q |-> $onehot(claim_ways_i))
  `IA_ASSERT(TurnBeginsHeld, $rose(turn_q) |-> claim_held_i)
  `IA_ASSERT(OtherLineHeldOff, other_pass |-> !granted_i)
  `IA_ASSERT(TurnCountRange, count_q <= CountBits'(CountLoad))
  `IA_ASSERT(CountWaitCapped, turn_q && !held && !running |=> running || held || !turn_q
                              || (count_q == $past(count_q) - 1'b1))
  `IA_ASSERT(NoCountWhileAsleep, turn_q && line_asleep_i && !end_turn |=> count_q == CountBits'(CountLoad))
  `IA_ASSERT_KNOWN(TurnKnown, turn_q)
  `IA_COVER(CoverTurn, begin_turn)
  `IA_COVER(CoverTurnAfterOtherLine, begin_turn && !on_line)
  `IA_COVER(CoverTurnRefused, turn_pass_o)
  `IA_COVER(CoverTurnOtherLineRefused, other_pass)
  `IA_COVER(CoverTurnHeldOther, other_pass && claim_held_i)
  `IA_COVER(CoverTurnClientStart, turn_q && end_start)
  `IA_COVER(CoverTurnCount, turn_q && end_count)
  `IA_COVER(CoverTurnRunByPass, turn_q && !running && !held && line_pass && !end_turn)
  `IA_COVER(CoverTurnRunIdle, turn_q && !running && !held && !line_busy_i && !end_turn)
  `IA_COVER(CoverTurnWaitsForReplay, turn_q && !running && !held && line_busy_i && !line_pass)
  `IA_COVER(CoverTurnAsleepOnLock, turn_q && line_asleep_i && !claim_held_i)

endmodule
