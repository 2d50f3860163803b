// Progress and integrity of ia_retry_queue: every request keeps its slot and the next woken one in order is offered at once.
module ia_retry_queue_props
  import ia_llc_pkg::*;
#(
  parameter int unsigned Entries   = 4,
  parameter int unsigned SetBits   = 2,
  parameter int unsigned TimerBits = 3,
  localparam int unsigned SlotBits = $clog2(Entries)
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                alloc_i,
  input slice_req_t          alloc_req_i,
  input logic                head_take_i,
  input logic                done_valid_i,
  input logic [SlotBits-1:0] done_slot_i,
  input logic                done_retry_i,
  input logic                wake_now_i,
  input logic                wake_line_i,
  input logic                wake_release_i,
  input logic                wake_pool_i,
  input logic                wake_set_i,
  input logic                wake_slot_i,
  input logic [SlotBits-1:0] wake_behind_i,
  input logic                release_i,
  input la_t                 release_line_i,
  input logic                pool_freed_i,
  input logic                row_write_i,
  input set_t                row_set_i,
  input logic                query_valid_i,
  input la_t                 query_line_i,
  input logic [SlotBits-1:0] query_slot_i,
  input logic                query_write_i,
  input logic                turn_i,
  input set_t                turn_set_i,
  input tag_t                turn_tag_i
);

  // An entry waits at most until the second tick of the stale timer.
  localparam int unsigned WaitBound = 2 << TimerBits;
  localparam int unsigned WaitBits = $clog2(WaitBound + 2);
  localparam int unsigned RankBits = $clog2(Entries);

  logic                free_valid;
  logic [SlotBits-1:0] free_slot;
  logic                head_valid;
  logic [SlotBits-1:0] head_slot;
  slice_req_t          head_req;
  logic                query_match;
  logic [SlotBits-1:0] query_behind;
  logic                oldest_valid;
  logic [SlotBits-1:0] oldest_slot;
  logic [SlotBits:0]   count;
  logic                turn_busy;
  logic                turn_asleep;
  logic                head_turn;

  // The pipeline allocates only a free slot, takes only an offered head and
  // ends only a pass in flight, so the harness passes on nothing else.
  logic alloc;
  logic take;
  logic done;

  ia_retry_queue #(
    .Entries  (Entries),
    .SetBits  (SetBits),
    .TimerBits(TimerBits)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_valid_o   (free_valid),
    .free_slot_o    (free_slot),
    .alloc_i        (alloc),
    .alloc_req_i    (alloc_req_i),
    .head_valid_o   (head_valid),
    .head_slot_o    (head_slot),
    .head_req_o     (head_req),
    .head_take_i    (take),
    .done_valid_i   (done),
    .done_slot_i    (done_slot_i),
    .done_retry_i   (done_retry_i),
    .wake_now_i     (wake_now_i),
    .wake_line_i    (wake_line_i),
    .wake_release_i (wake_release_i),
    .wake_pool_i    (wake_pool_i),
    .wake_set_i     (wake_set_i),
    .wake_slot_i    (wake_slot_i),
    .wake_behind_i  (wake_behind_i),
    .release_i      (release_i),
    .release_line_i (release_line_i),
    .pool_freed_i   (pool_freed_i),
    .row_write_i    (row_write_i),
    .row_set_i      (row_set_i),
    .query_valid_i  (query_valid_i),
    .query_line_i   (query_line_i),
    .query_slot_i   (query_slot_i),
    .query_write_i  (query_write_i),
    .query_match_o  (query_match),
    .query_behind_o (query_behind),
    .turn_i         (turn_i),
    .turn_set_i     (turn_set_i),
    .turn_tag_i     (turn_tag_i),
    .turn_busy_o    (turn_busy),
    .turn_asleep_o  (turn_asleep),
    .head_turn_o    (head_turn),
    .oldest_valid_o (oldest_valid),
    .oldest_slot_o  (oldest_slot),
    .count_o        (count)
  );

  // REFERENCE SLOTS
  // Each slot is free, in flight, waiting for its event or woken. Age is kept
  // as a rank, the number of live requests allocated before it.
  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotFlight = 2'd1,
    SlotWait   = 2'd2,
    SlotWoken  = 2'd3
  } slot_e;

  typedef struct packed {
    logic line;
    logic release_any;
    logic pool;
    logic set;
  } events_t;

  slot_e      [Entries-1:0]               state_q;
  logic       [Entries-1:0][RankBits-1:0] rank_q;
  slice_req_t [Entries-1:0]               req_q;
  events_t    [Entries-1:0]               seen_q;    // events since the pass started
  events_t    [Entries-1:0]               want_q;    // events a waiting slot wakes on
  logic       [Entries-1:0]               want_slot_q;
  logic       [Entries-1:0][SlotBits-1:0] behind_q;
  logic       [Entries-1:0]               stale_q;   // a timer tick passed while waiting
  logic       [TimerBits-1:0]             timer_q;
  logic       [Entries-1:0][WaitBits-1:0] waited_q;  // cycles waiting and not offered
  logic       [Entries-1:0]               turn_q;    // on the turn's line in the last cycle

  logic [Entries-1:0] live;
  logic [Entries-1:0] flight;
  logic [Entries-1:0] woken;
  logic [Entries-1:0] turn_woken;
  logic [SlotBits:0]  live_count;

  always_comb begin
    live_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      live[e]   = (state_q[e] != SlotFree);
      flight[e] = (state_q[e] == SlotFlight);
      woken[e]  = (state_q[e] == SlotWoken);
      live_count += (SlotBits + 1)'(live[e]);
    end
  end

  assign turn_woken = woken & turn_q;

  assign alloc = alloc_i && (live_count != (SlotBits + 1)'(Entries));
  assign take  = head_take_i && (woken != '0);
  assign done  = done_valid_i && flight[done_slot_i];

  // events of this cycle, per slot
  events_t [Entries-1:0] now;
  logic                  tick;
  logic                  success;

  assign tick    = (timer_q == '1);
  assign success = done && !done_retry_i;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      now[e].line        = release_i && (release_line_i == req_q[e].line);
      now[e].release_any = release_i;
      now[e].pool        = pool_freed_i;
      now[e].set         = row_write_i && (set_of(req_q[e].line, SetBits) == row_set_i);
    end
  end

  // oldest live slot, and oldest woken slot by rank among the woken slots of
  // the turn's line when there are any, else among all woken slots
  logic [SlotBits-1:0] ref_oldest;
  logic [SlotBits-1:0] ref_head;
  logic [Entries-1:0]  head_from;
  logic [RankBits:0]   best_rank;

  assign head_from = (turn_woken != '0) ? turn_woken : woken;

  always_comb begin
    ref_oldest = '0;
    ref_head   = '0;
    best_rank  = (RankBits + 1)'(Entries);
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live[e] && (rank_q[e] == '0)) ref_oldest = SlotBits'(e);
      if (head_from[e] && ((RankBits + 1)'(rank_q[e]) < best_rank)) begin
        best_rank = (RankBits + 1)'(rank_q[e]);
        ref_head  = SlotBits'(e);
      end
    end
  end

  // line of each slot against the turn's line
  logic [Entries-1:0] on_turn;
  logic [Entries-1:0] same_line;  // also when no turn runs
  logic [Entries-1:0] on_lock;    // waiting for its line or its set

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      same_line[e] = live[e] && (set_of(req_q[e].line, SetBits) == turn_set_i) &&
                     (tag_of(req_q[e].line, SetBits) == turn_tag_i);
      on_turn[e]   = turn_i && same_line[e];
      on_lock[e]   = (state_q[e] == SlotWait) && (want_q[e].line || want_q[e].set);
    end
  end

  // first free slot, the one the queue fills next
  logic [SlotBits-1:0] ref_free;

  always_comb begin
    ref_free = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!live[e]) ref_free = SlotBits'(e);
    end
  end

  // A failing pass wakes at once when what it waits for has already come.
  logic    wakes_now;
  events_t done_saw;
  logic    behind_gone;

  assign done_saw    = seen_q[done_slot_i] | now[done_slot_i];
  assign behind_gone = !live[wake_behind_i] || (rank_q[wake_behind_i] > rank_q[done_slot_i]);
  assign wakes_now   = wake_now_i || (wake_line_i && done_saw.line) ||
                       (wake_release_i && done_saw.release_any) || (wake_pool_i && done_saw.pool) ||
                       (wake_set_i && done_saw.set) || (wake_slot_i && behind_gone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: SlotFree};
      rank_q      <= '0;
      req_q       <= '0;
      seen_q      <= '0;
      want_q      <= '0;
      want_slot_q <= '0;
      behind_q    <= '0;
      stale_q     <= '0;
      timer_q     <= '0;
      waited_q    <= '0;
      turn_q      <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
      turn_q  <= on_turn;

      for (int unsigned e = 0; e < Entries; e++) begin
        // age
        if (success && live[e] && (rank_q[e] > rank_q[done_slot_i])) rank_q[e] <= rank_q[e] - 1'b1;

        // events during a pass
        if (flight[e]) seen_q[e] <= seen_q[e] | now[e];

        // waiting slots
        if (state_q[e] == SlotWait) begin
          if (((want_q[e] & now[e]) != '0) || (want_slot_q[e] && success && (done_slot_i == behind_q[e])) ||
              (tick && stale_q[e])) begin
            state_q[e] <= SlotWoken;
          end
          if (tick) stale_q[e] <= 1'b1;
        end

        // A cycle in which a slot of the turn's line is woken is not counted.
        if (!(state_q[e] inside {SlotWait, SlotWoken}) || (head_valid && (head_slot == SlotBits'(e)))) begin
          waited_q[e] <= '0;
        end else if ((turn_woken == '0) && (waited_q[e] != WaitBits'(WaitBound + 1))) begin
          waited_q[e] <= waited_q[e] + 1'b1;
        end
      end

      if (take) begin
        state_q[ref_head] <= SlotFlight;
        seen_q[ref_head]  <= now[ref_head];
      end

      if (done) begin
        if (done_retry_i) begin
          state_q[done_slot_i]     <= wakes_now ? SlotWoken : SlotWait;
          stale_q[done_slot_i]     <= 1'b0;
          want_q[done_slot_i]      <= '{line: wake_line_i, release_any: wake_release_i, pool: wake_pool_i,
                                        set: wake_set_i};
          want_slot_q[done_slot_i] <= wake_slot_i;
          behind_q[done_slot_i]    <= wake_behind_i;
        end else begin
          state_q[done_slot_i] <= SlotFree;
        end
      end

      if (alloc) begin
        state_q[ref_free] <= SlotFlight;
        req_q[ref_free]   <= alloc_req_i;
        seen_q[ref_free]  <= now[ref_free];
        seen_q[ref_free].line <= release_i && (release_line_i == alloc_req_i.line);
        seen_q[ref_free].set  <= row_write_i && (set_of(alloc_req_i.line, SetBits) == row_set_i);
        rank_q[ref_free]  <= RankBits'(live_count - (SlotBits + 1)'(success));
      end
    end
  end

  // PROPERTIES
  // The offered head is the oldest woken request of the turn's line, or the
  // oldest woken request when none of the line is woken, with the request as
  // it was allocated. Nothing is lost or replayed twice, and only a request of
  // the turn's line passes an older one.
  logic head_exact;
  logic slots_exact;
  logic oldest_bounded;
  logic turn_busy_exact;
  logic turn_asleep_exact;

  assign head_exact = (head_valid == (woken != '0)) &&
                      (!head_valid || ((head_slot == ref_head) && (head_req == req_q[ref_head])));

  // Slots are handed out only when free, and the queue counts what it holds.
  assign slots_exact = (count == live_count) && (free_valid == (live_count != (SlotBits + 1)'(Entries))) &&
                       (!free_valid || (free_slot == ref_free)) &&
                       (oldest_valid == (live != '0)) && (!oldest_valid || (oldest_slot == ref_oldest));

  // The oldest request that is not in flight is offered within WaitBound
  // cycles, whether or not its event comes, counting only the cycles in which
  // no request of the turn's line is woken. In the other cycles it may be
  // passed, because the turn's line goes first for as long as its requests
  // keep being woken, and nothing here bounds the turn.
  assign oldest_bounded = !(live[ref_oldest] && !flight[ref_oldest]) ||
                          (head_valid && (head_slot == ref_oldest)) || (turn_woken != '0) ||
                          (waited_q[ref_oldest] < WaitBits'(WaitBound));

  // The turn is told of every slot of its line that is woken or in flight,
  // and the arbiter whether the head is one of them.
  assign turn_busy_exact = (turn_busy == (((woken | flight) & turn_q) != '0))
                           && (head_turn == ((woken & turn_q) != '0));

  // It is also told, in the same cycle and whether or not a turn runs, of
  // every slot of the line that waits for a release of its line or a write
  // of its set.
  assign turn_asleep_exact = (turn_asleep == ((same_line & on_lock) != '0));

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (head_exact);
      assert (slots_exact);
      assert (oldest_bounded);
      assert (turn_busy_exact);
      assert (turn_asleep_exact);
      cover (live_count == (SlotBits + 1)'(Entries) && (woken != '0) && !woken[ref_oldest]);
      cover (woken[ref_oldest] && !turn_q[ref_oldest] && (turn_woken != '0));
      cover (turn_asleep && !turn_i);
    end
  end
`else
  HeadExact : assert property (@(posedge clk_i) disable iff (!rst_ni) head_exact);
  SlotsExact : assert property (@(posedge clk_i) disable iff (!rst_ni) slots_exact);
  OldestBounded : assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_bounded);
  TurnBusyExact : assert property (@(posedge clk_i) disable iff (!rst_ni) turn_busy_exact);
  TurnAsleepExact : assert property (@(posedge clk_i) disable iff (!rst_ni) turn_asleep_exact);
  TurnLinePasses : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   woken[ref_oldest] && !turn_q[ref_oldest] && (turn_woken != '0));
  AsleepWithoutTurn : cover property (@(posedge clk_i) disable iff (!rst_ni) turn_asleep && !turn_i);
  LongestWait : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                live[ref_oldest] && (waited_q[ref_oldest] == WaitBits'(WaitBound - 1)));
`endif

endmodule
