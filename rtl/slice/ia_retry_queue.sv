// Age-ordered retry queue of the slice pipeline; every client pass holds a slot from acceptance to success.
module ia_retry_queue
  import ia_llc_pkg::*;
#(
  parameter int unsigned Entries   = RetryEntries,
  parameter int unsigned SetBits   = 11,
  parameter int unsigned TimerBits = 6,
  localparam int unsigned SlotBits = $clog2(Entries)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // new client requests
  output logic                free_valid_o,
  output logic [SlotBits-1:0] free_slot_o,
  input  logic                alloc_i,
  input  slice_req_t          alloc_req_i,

  // replay of the oldest woken entry
  output logic                head_valid_o,
  output logic [SlotBits-1:0] head_slot_o,
  output slice_req_t          head_req_o,
  input  logic                head_take_i,

  // outcome of a pass at the decision stage
  input  logic                done_valid_i,
  input  logic [SlotBits-1:0] done_slot_i,
  input  logic                done_retry_i,      // low: the pass succeeded and frees its slot
  input  logic                wake_now_i,
  input  logic                wake_line_i,       // release of the entry's own line
  input  logic                wake_release_i,    // any release
  input  logic                wake_pool_i,       // pool entry freed
  input  logic                wake_set_i,        // row of the entry's set written
  input  logic                wake_slot_i,       // an older entry of the same line finished
  input  logic [SlotBits-1:0] wake_behind_i,

  // wake events
  input  logic                release_i,
  input  la_t                 release_line_i,
  input  logic                pool_freed_i,
  input  logic                row_write_i,
  input  set_t                row_set_i,

  // order check of a pass in the lookup stage
  input  logic                query_valid_i,
  input  la_t                 query_line_i,
  input  logic [SlotBits-1:0] query_slot_i,
  input  logic                query_write_i,
  output logic                query_match_o,
  output logic [SlotBits-1:0] query_behind_o,
  output logic                query_waits_o,     // a slot holds the line, for a host request pass

  // line of the turn of the clients, whose woken entries replay first
  input  logic                turn_i,
  input  set_t                turn_set_i,
  input  tag_t                turn_tag_i,
  output logic                turn_busy_o,       // an entry of the line is woken or in flight
  output logic                turn_asleep_o,     // an entry of the line sleeps on its line or set
  output logic                head_turn_o,       // the head is an entry of the line

  // oldest entry, for the withhold rule
  output logic                oldest_valid_o,
  output logic [SlotBits-1:0] oldest_slot_o,
  output logic [SlotBits:0]   count_o
);

  `include "ia_assert.svh"

  localparam int unsigned InFlightLimit = 4;

  // SLOT STATE
  // valid_q: slot owned by a request. flight_q: its pass is in the pipeline.
  // ready_q: waiting and woken. A valid slot that is neither in flight nor
  // ready is waiting for its wake condition.
  logic       [Entries-1:0] valid_q;
  logic       [Entries-1:0] flight_q;
  logic       [Entries-1:0] ready_q;
  logic       [Entries-1:0] stale_q;
  logic       [Entries-1:0] turn_q;     // entry of the turn's line
  slice_req_t [Entries-1:0] req_q;
  logic       [Entries-1:0] write_q;

  // wake condition
  logic       [Entries-1:0] on_line_q;
  logic       [Entries-1:0] on_release_q;
  logic       [Entries-1:0] on_pool_q;
  logic       [Entries-1:0] on_set_q;
  logic       [Entries-1:0] on_slot_q;
  logic       [SlotBits-1:0] behind_q[Entries];

  // events seen while in flight
  logic       [Entries-1:0] saw_line_q;
  logic       [Entries-1:0] saw_release_q;
  logic       [Entries-1:0] saw_pool_q;
  logic       [Entries-1:0] saw_set_q;

  // older_q[i][j]: slot i was allocated before slot j
  logic       [Entries-1:0][Entries-1:0] older_q;

  logic [TimerBits-1:0] timer_q;
  logic                 tick;

  // FREE SLOT
  logic [Entries-1:0] free_vec;
  logic [Entries-1:0] free_pick;

  assign free_vec  = ~valid_q;
  assign free_pick = free_vec & ~(free_vec - 1'b1);

  always_comb begin
    free_slot_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (free_pick[e]) free_slot_o = SlotBits'(e);
    end
  end

  assign free_valid_o = (free_vec != '0);

  // OLDEST READY AND OLDEST VALID
  // Woken entries of the turn's line go ahead of every other woken entry.
  // Entries that wait for a tracker entry, a buffer or a hold entry are
  // woken by every release and can fail again at once, and in age order
  // they could take every replay slot for as long as releases keep coming.
  // Both picks are made in parallel and chosen at the end, to keep the
  // choice off the age compare.
  logic [Entries-1:0] turn_ready;
  logic [Entries-1:0] head_all;
  logic [Entries-1:0] head_turn;
  logic [Entries-1:0] head_vec;
  logic [Entries-1:0] oldest_vec;

  assign turn_ready = ready_q & turn_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic older_ready;
      logic older_turn;
      logic older_valid;
      older_ready = 1'b0;
      older_turn  = 1'b0;
      older_valid = 1'b0;
      for (int unsigned k = 0; k < Entries; k++) begin
        older_ready |= ready_q[k] && older_q[k][e];
        older_turn  |= turn_ready[k] && older_q[k][e];
        older_valid |= valid_q[k] && older_q[k][e];
      end
      head_all[e]   = ready_q[e] && !older_ready;
      head_turn[e]  = turn_ready[e] && !older_turn;
      oldest_vec[e] = valid_q[e] && !older_valid;
    end
  end

  assign head_vec    = (turn_ready != '0) ? head_turn : head_all;
  assign turn_busy_o = ((ready_q | flight_q) & turn_q) != '0;
  assign head_turn_o = (turn_ready != '0);

  always_comb begin
    head_slot_o   = '0;
    oldest_slot_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (head_vec[e]) head_slot_o = SlotBits'(e);
      if (oldest_vec[e]) oldest_slot_o = SlotBits'(e);
    end
  end

  assign head_valid_o   = (head_vec != '0);
  assign oldest_valid_o = (oldest_vec != '0);

  // The head request is picked straight from the one-hot vector rather than
  // through the encoded slot, because it starts the longest path of the
  // slice (into the pipeline's S0 and the tracker's lookup). It reads zero
  // when no entry is ready.
  always_comb begin
    head_req_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      head_req_o |= req_q[e] & {$bits(slice_req_t){head_vec[e]}};
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      count_o += (SlotBits + 1)'(valid_q[e]);
    end
  end

  // ORDER CHECK
  // A pass waits behind every older entry of its line, except that reads from
  // different ports may pass each other. Reads of one port stay in order
  // because the beats of a FIXED burst and same-ID bursts are separate line
  // accesses, and a younger one that passed a waiting older one could return
  // older data. The pass in S1 holds its slot, so its port is read from there.
  // A host request pass in S1 asks only whether any slot holds its line.
  logic [Entries-1:0] query_same;
  logic [Entries-1:0] query_hits;
  port_t              query_port;

  assign query_port = req_q[query_slot_i].port;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      query_same[e] = valid_q[e] && (req_q[e].line == query_line_i);
      query_hits[e] = query_valid_i && query_same[e] && (SlotBits'(e) != query_slot_i)
                      && older_q[e][query_slot_i]
                      && (query_write_i || write_q[e] || (req_q[e].port == query_port));
    end
  end

  assign query_match_o = (query_hits != '0);
  assign query_waits_o = (query_same != '0);

  always_comb begin
    query_behind_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (query_hits[e]) query_behind_o = SlotBits'(e);
    end
  end

  // EVENTS PER SLOT
  logic [Entries-1:0] ev_line;
  logic [Entries-1:0] ev_set;
  logic               slot_done_ok;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ev_line[e] = release_i && (req_q[e].line == release_line_i);
      ev_set[e]  = row_write_i && (set_of(req_q[e].line, SetBits) == row_set_i);
    end
  end

  assign slot_done_ok = done_valid_i && !done_retry_i;
  assign tick         = (timer_q == '1);

  // A failing pass whose event already happened while it was in flight is
  // woken at once; so is one queued behind a slot that has since gone.
  logic behind_gone;
  logic fail_ready;

  assign behind_gone = !valid_q[wake_behind_i] || older_q[done_slot_i][wake_behind_i]
                       || (slot_done_ok && (done_slot_i == wake_behind_i));

  assign fail_ready = wake_now_i
                      || (wake_line_i && (saw_line_q[done_slot_i] || ev_line[done_slot_i]))
                      || (wake_release_i && (saw_release_q[done_slot_i] || release_i))
                      || (wake_pool_i && (saw_pool_q[done_slot_i] || pool_freed_i))
                      || (wake_set_i && (saw_set_q[done_slot_i] || ev_set[done_slot_i]))
                      || (wake_slot_i && behind_gone);

  // SLOT UPDATE
  logic [SlotBits-1:0] alloc_slot;

  assign alloc_slot = free_slot_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      flight_q      <= '0;
      ready_q       <= '0;
      stale_q       <= '0;
      write_q       <= '0;
      on_line_q     <= '0;
      on_release_q  <= '0;
      on_pool_q     <= '0;
      on_set_q      <= '0;
      on_slot_q     <= '0;
      saw_line_q    <= '0;
      saw_release_q <= '0;
      saw_pool_q    <= '0;
      saw_set_q     <= '0;
      older_q       <= '0;
      timer_q       <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        behind_q[e] <= '0;
      end
    end else begin
      timer_q <= timer_q + 1'b1;

      for (int unsigned e = 0; e < Entries; e++) begin
        // waiting entries
        if (valid_q[e] && !flight_q[e] && !ready_q[e]) begin
          if ((on_line_q[e] && ev_line[e]) || (on_release_q[e] && release_i)
              || (on_pool_q[e] && pool_freed_i) || (on_set_q[e] && ev_set[e])
              || (on_slot_q[e] && slot_done_ok && (done_slot_i == behind_q[e]))
              || (tick && stale_q[e])) begin
            ready_q[e] <= 1'b1;
          end
          if (tick) stale_q[e] <= 1'b1;
        end

        // events during flight
        if (flight_q[e]) begin
          if (ev_line[e]) saw_line_q[e] <= 1'b1;
          if (release_i) saw_release_q[e] <= 1'b1;
          if (pool_freed_i) saw_pool_q[e] <= 1'b1;
          if (ev_set[e]) saw_set_q[e] <= 1'b1;
        end
      end

      // replay
      if (head_take_i && head_valid_o) begin
        flight_q[head_slot_o]      <= 1'b1;
        ready_q[head_slot_o]       <= 1'b0;
        saw_line_q[head_slot_o]    <= ev_line[head_slot_o];
        saw_release_q[head_slot_o] <= release_i;
        saw_pool_q[head_slot_o]    <= pool_freed_i;
        saw_set_q[head_slot_o]     <= ev_set[head_slot_o];
      end

      // outcome
      if (done_valid_i) begin
        flight_q[done_slot_i] <= 1'b0;
        if (done_retry_i) begin
          ready_q[done_slot_i]      <= fail_ready;
          stale_q[done_slot_i]      <= 1'b0;
          on_line_q[done_slot_i]    <= wake_line_i;
          on_release_q[done_slot_i] <= wake_release_i;
          on_pool_q[done_slot_i]    <= wake_pool_i;
          on_set_q[done_slot_i]     <= wake_set_i;
          on_slot_q[done_slot_i]    <= wake_slot_i;
          behind_q[done_slot_i]     <= wake_behind_i;
        end else begin
          valid_q[done_slot_i] <= 1'b0;
          ready_q[done_slot_i] <= 1'b0;
        end
      end

      // new request, younger than every slot in use
      if (alloc_i && free_valid_o) begin
        valid_q[alloc_slot]       <= 1'b1;
        flight_q[alloc_slot]      <= 1'b1;
        ready_q[alloc_slot]       <= 1'b0;
        write_q[alloc_slot]       <= (alloc_req_i.op != OpRead);
        saw_line_q[alloc_slot]    <= release_i && (alloc_req_i.line == release_line_i);
        saw_release_q[alloc_slot] <= release_i;
        saw_pool_q[alloc_slot]    <= pool_freed_i;
        saw_set_q[alloc_slot]     <= row_write_i && (set_of(alloc_req_i.line, SetBits) == row_set_i);
        for (int unsigned k = 0; k < Entries; k++) begin
          older_q[k][alloc_slot] <= valid_q[k];
          older_q[alloc_slot][k] <= 1'b0;
        end
      end
    end
  end

  // TURN'S LINE
  logic [Entries-1:0] turn_line;
  logic [Entries-1:0] asleep;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      turn_line[e] = valid_q[e] && (set_of(req_q[e].line, SetBits) == turn_set_i)
                     && (tag_of(req_q[e].line, SetBits) == turn_tag_i);
      asleep[e]    = !flight_q[e] && !ready_q[e] && (on_line_q[e] || on_set_q[e]);
    end
  end

  // The marks are registered, so a new entry counts from the second cycle
  // after its acceptance, while its first pass is still in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_i ? turn_line : '0;
    end
  end

  // An entry that sleeps on its line or set waits for a lock of the line or
  // its way to be released, whether or not the line is preferred.
  assign turn_asleep_o = (turn_line & asleep) != '0;

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    if (alloc_i && free_valid_o) req_q[alloc_slot] <= alloc_req_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Entries-1:0][2:0] flight_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_age_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        flight_age_q[e] <= flight_q[e] ? flight_age_q[e] + 1'b1 : '0;
      end
    end
  end

  // same-line order at success
  logic [Entries-1:0] done_older_same;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      done_older_same[e] = valid_q[e] && older_q[e][done_slot_i] && (SlotBits'(e) != done_slot_i)
                           && (req_q[e].line == req_q[done_slot_i].line)
                           && (write_q[e] || write_q[done_slot_i]
                               || (req_q[e].port == req_q[done_slot_i].port));
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_slot_checks
    `IA_ASSERT(NoLostPass, flight_q[e] |-> flight_age_q[e] < 3'(InFlightLimit))
    `IA_ASSERT(FlightIsValid, flight_q[e] |-> valid_q[e])
    `IA_ASSERT(ReadyIsWaiting, ready_q[e] |-> valid_q[e] && !flight_q[e])
    `IA_ASSERT(AgeIrreflexive, valid_q[e] |-> !older_q[e][e])
  end

  `IA_ASSERT(AllocOnlyWhenFree, alloc_i |-> free_valid_o)
  `IA_ASSERT(DoneIsInFlight, done_valid_i |-> flight_q[done_slot_i])
  `IA_ASSERT(TakeIsReady, head_take_i |-> head_valid_o)
  `IA_ASSERT(OccupancyBound, count_o <= (SlotBits + 1)'(Entries))
  `IA_ASSERT(SameLineAgeOrder, done_valid_i && !done_retry_i |-> done_older_same == '0)
  `IA_ASSERT(HeadOneHot, $onehot0(head_vec))
  `IA_ASSERT(TurnLineFirst, (turn_ready != '0) |-> turn_q[head_slot_o])
  `IA_ASSERT(OldestOneHot, $onehot0(oldest_vec))
  `IA_ASSERT(OldestExists, (valid_q != '0) |-> oldest_valid_o)
  `IA_COVER(CoverTurnLineFirst, (turn_ready != '0) && (head_all != head_turn))
  `IA_ASSERT_KNOWN(AllocKnown, alloc_i)
  `IA_ASSERT_KNOWN(DoneKnown, done_valid_i)
  `IA_ASSERT_KNOWN(TakeKnown, head_take_i)
`endif

  `IA_ASSERT_INIT(EntriesPowerOfTwo, (1 << SlotBits) == Entries)

endmodule
