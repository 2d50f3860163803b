// Stash decision of a slice: allocate without a fill, overwrite or write through.
module ia_stash_engine
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // stash pass in the decision stage
  input  logic         valid_i,
  input  logic         done_i,          // pass completes in this cycle
  input  part_t        part_i,
  input  tag_row_t     row_i,
  input  logic         hit_i,
  input  logic         victim_valid_i,
  input  logic         at_max_i,        // partition of the pass at its maximum

  // decision
  output trk_kind_e    kind_o,
  output stash_wt_e    wt_o             // reason of a completed write-through
);

  `include "ia_assert.svh"

  // OWN LINES IN THE SET
  logic [NumWays-1:0] own;
  logic               own_any;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      own[w] = (row_i[w].part == part_i) && (row_i[w].state != StI) && !row_i[w].disabled;
    end
  end

  assign own_any = (own != '0);

  // DECISION
  // A stash writes every byte, so a hit is overwritten through the write-hit
  // merge and a miss allocates dirty with no memory read. Only a set with no
  // way for it sends the line to memory. Lack of a tracker entry or buffer is
  // no reason, because the pass then waits in the retry queue.
  logic      through;
  stash_wt_e reason;

  assign through = !hit_i && !victim_valid_i;

  always_comb begin
    if (hit_i) begin
      kind_o = TrkWriteHit;
    end else if (victim_valid_i) begin
      kind_o = TrkWriteAlloc;
    end else begin
      kind_o = TrkWriteThrough;
    end
  end

  always_comb begin
    if (!through) begin
      reason = WtNone;
    end else if (at_max_i && !own_any) begin
      reason = WtAtMax;
    end else begin
      reason = WtNoWay;
    end
  end

  assign wt_o = (valid_i && done_i) ? reason : WtNone;

  // ASSERTIONS
  `IA_ASSERT(DecisionKnown, done_i && valid_i |-> !$isunknown({kind_o, wt_o}))
  `IA_ASSERT(ReasonOnlyThrough, wt_o != WtNone |-> kind_o == TrkWriteThrough)
  `IA_ASSERT(AtMaxReasonAtMax, wt_o == WtAtMax |-> at_max_i)
  `IA_ASSERT(ThroughHasReason, valid_i && done_i && kind_o == TrkWriteThrough |-> wt_o != WtNone)

endmodule
