// Walker pass at S2: the ways of the set in scope and the one piece of work the pass starts.
module ia_slice_pipe_maint
  import ia_llc_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     valid_i,       // walker pass without a tag error
  input  maint_op_e                op_i,
  input  set_t                     set_i,
  input  tag_row_t                 row_i,
  input  logic       [NumWays-1:0] scope_i,
  input  logic       [NumWays-1:0] excl_i,        // ways held by a transaction other than a walker write-back

  // clean lines of one partition leave the cache
  output logic                     inv_o,
  output logic       [NumWays-1:0] inv_ways_o,
  output part_t                    inv_part_o,
  output logic       [WayBits:0]   inv_count_o,

  // one dirty line goes to memory
  output logic                     wb_o,
  output logic                     wb_keep_o,     // line stays resident and clean
  input  logic                     wb_started_i,  // a tracker entry and a buffer were free

  // one host-held line is downgraded or back-invalidated
  output logic                     snoop_o,
  output dir_pass_e                snoop_pass_o,
  input  logic                     snoop_started_i,  // a hold entry was free

  // line of the write-back or snoop
  output way_t                     way_o,
  output la_t                      line_o,
  output tag_entry_t               entry_o,

  output logic                     again_o,       // the set must be visited again

  // ways of the recorded set that client and host requests must not start on
  output logic                     lock_valid_o,
  output logic       [SetBits-1:0] lock_set_o,
  output logic       [NumWays-1:0] lock_ways_o
);

  `include "ia_assert.svh"

  logic               clean_op;
  logic [NumWays-1:0] present;
  logic [NumWays-1:0] pending;
  logic [NumWays-1:0] live;
  logic [NumWays-1:0] waiting;
  logic [NumWays-1:0] free;
  logic [NumWays-1:0] dirty;
  logic [NumWays-1:0] held;
  logic [NumWays-1:0] owned;
  logic [NumWays-1:0] held_new;
  logic [NumWays-1:0] owned_new;
  logic [NumWays-1:0] cand_inv;
  logic [NumWays-1:0] cand_wb;
  logic [NumWays-1:0] cand_snoop;
  logic [NumWays-1:0] handled;
  logic [NumWays-1:0] snooped;
  logic [NumWays-1:0] left;
  way_t               inv_way;
  way_t               wb_way;
  way_t               snoop_way;

  assign clean_op = (op_i == MaintClean);

  // RECORD OF THE SET BEING REVISITED
  // The walker returns to one set at a time, so one record bounds its work
  // there. Ways that held no line at the first pass of the record, ways whose
  // line was written back or dropped, and ways that went pending for a new
  // line hold lines allocated after that pass, which the operation may leave.
  // A way already snooped is not snooped again, so an agent that requests the
  // line again after each back-invalidate cannot hold the walker.
  logic               rec_valid_q;
  logic [SetBits-1:0] rec_set_q;
  logic [NumWays-1:0] rec_care_q;   // ways with a line at the first pass
  logic [NumWays-1:0] rec_pend_q;   // of those, pending since that pass
  logic [NumWays-1:0] rec_done_q;   // ways whose line was written back or dropped
  logic [NumWays-1:0] rec_snoop_q;  // ways whose holders were snooped
  logic [NumWays-1:0] rec_lock_q;   // ways with work left after the last pass
  logic               rec_hit;
  logic               rec_new;
  logic [NumWays-1:0] outside;

  assign rec_hit = rec_valid_q && (set_i[SetBits-1:0] == rec_set_q);
  assign outside = rec_hit ? (~rec_care_q | rec_done_q | (pending & ~rec_pend_q)) : '0;
  assign snooped = rec_hit ? rec_snoop_q : '0;

  // A way in scope that is pending or held by a transaction may carry a
  // write ordered before the start, so the set is visited again until it
  // is free.
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      present[w] = scope_i[w] && !row_i[w].disabled && (row_i[w].state != StI);
      pending[w] = present[w] && (row_i[w].state == StP);
      live[w]    = present[w] && !outside[w];
      waiting[w] = live[w] && ((row_i[w].state == StP) || excl_i[w]);
      free[w]    = live[w] && !waiting[w];
      dirty[w]   = free[w] && (row_i[w].state == StD);
      held[w]    = free[w] && (row_i[w].sharers != '0);
      owned[w]   = held[w] && row_i[w].owner;
    end
  end

  // Holders of a snooped way asked for the line after the back-invalidate, so
  // only the data it had then is still owed to memory.
  assign held_new  = held & ~snooped;
  assign owned_new = owned & ~snooped;

  // CANDIDATES
  // CLEAN writes back lines no agent owns and downgrades owners. INVAL and
  // CLEAN_INV back-invalidate held lines first, then write back dirty lines
  // and drop clean ones.
  assign cand_inv   = clean_op ? '0 : (free & ~dirty & ~held);
  assign cand_wb    = clean_op ? (dirty & ~owned_new) : (dirty & ~held_new);
  assign cand_snoop = clean_op ? owned_new : held_new;

  // lowest way of each kind
  always_comb begin
    inv_way   = '0;
    wb_way    = '0;
    snoop_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (cand_inv[w]) inv_way = way_t'(unsigned'(w));
      if (cand_wb[w]) wb_way = way_t'(unsigned'(w));
      if (cand_snoop[w]) snoop_way = way_t'(unsigned'(w));
    end
  end

  // Only one partition leaves per pass, because the occupancy counters take
  // one partition's decrement per cycle.
  assign inv_part_o = row_i[inv_way].part;

  always_comb begin
    inv_count_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      inv_ways_o[w] = cand_inv[w] && (row_i[w].part == inv_part_o);
      inv_count_o   = inv_count_o + (WayBits + 1)'(inv_ways_o[w]);
    end
  end

  // ACTION
  assign inv_o        = valid_i && (cand_inv != '0);
  assign wb_o         = valid_i && !inv_o && (cand_wb != '0);
  assign snoop_o      = valid_i && !inv_o && !wb_o && (cand_snoop != '0);
  assign wb_keep_o    = clean_op || held[wb_way];
  assign snoop_pass_o = clean_op ? DirClientRd : DirClientWr;

  assign way_o   = wb_o ? wb_way : snoop_way;
  assign entry_o = row_i[way_o];
  assign line_o  = la_of(entry_o.tag, set_i, slice_t'(SliceId), SetBits);

  // WORK LEFT
  always_comb begin
    handled = '0;
    if (inv_o) handled = inv_ways_o;
    if (wb_o && wb_started_i) handled[wb_way] = 1'b1;
  end

  assign again_o = valid_i && (((waiting | cand_inv | cand_wb | cand_snoop) & ~handled) != '0);
  assign left    = (waiting | cand_inv | cand_wb | cand_snoop) & ~handled;

  // RECORD UPDATE
  // A pass of a lower set takes the record over, because the walker goes
  // back to the lowest set with work. Passes of higher sets are repeated after
  // the recorded set is finished.
  assign rec_new = again_o && !rec_hit && (!rec_valid_q || (set_i[SetBits-1:0] < rec_set_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_set_q   <= '0;
      rec_care_q  <= '0;
      rec_pend_q  <= '0;
      rec_done_q  <= '0;
      rec_snoop_q <= '0;
      rec_lock_q  <= '0;
    end else if (rec_new) begin
      rec_valid_q <= 1'b1;
      rec_set_q   <= set_i[SetBits-1:0];
      rec_care_q  <= present;
      rec_pend_q  <= pending;
      rec_done_q  <= handled;
      rec_snoop_q <= (snoop_o && snoop_started_i) ? (NumWays'(1) << snoop_way) : '0;
      rec_lock_q  <= left;
    end else if (valid_i && rec_hit) begin
      rec_valid_q <= again_o;
      rec_lock_q  <= left;
      rec_pend_q  <= rec_pend_q & pending;
      rec_done_q  <= rec_done_q | handled;
      if (snoop_o && snoop_started_i) rec_snoop_q[snoop_way] <= 1'b1;
    end
  end

  // LOCK
  // A transaction that starts on a recorded way after the first pass could
  // be followed by another before the walker sees the way free, and so on
  // without end. Requests that hit a way with work left therefore wait until
  // the walker has finished with it, and only the transactions already in
  // flight at the first pass, and the walker's own snoop, can hold the way.
  assign lock_valid_o = rec_valid_q;
  assign lock_set_o   = rec_set_q;
  assign lock_ways_o  = rec_valid_q ? rec_lock_q : '0;

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(OneAction, $onehot0({inv_o, wb_o, snoop_o}))
  `IA_ASSERT(InvalidateOnlyClean, inv_o |-> (inv_ways_o & (dirty | held | waiting)) == '0)
  `IA_ASSERT(InvalidateSomething, inv_o |-> inv_count_o != '0)
  `IA_ASSERT(WriteBackDirty, wb_o |-> row_i[way_o].state == StD && !excl_i[way_o])
  `IA_ASSERT(SnoopHeld, snoop_o |-> row_i[way_o].sharers != '0 && !excl_i[way_o])
  `IA_ASSERT(InvalidateNotOnClean, inv_o |-> !clean_op)
  `IA_ASSERT(NoWorkOutsideRecord, valid_i |-> ((cand_inv | cand_wb | cand_snoop | waiting) & outside) == '0)
  `IA_ASSERT(SnoopOnce, snoop_o |-> !snooped[snoop_way])
  `IA_ASSERT(KeepHeldLine, wb_o && (row_i[way_o].sharers != '0) |-> wb_keep_o)
  `IA_ASSERT(RecordedWorkShrinks, valid_i && rec_hit |-> (handled & rec_done_q) == '0)
  `IA_ASSERT(LockOnlyInRecord, valid_i && rec_hit |-> (left & outside) == '0)

endmodule
