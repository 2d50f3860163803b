// Stash decision of a slice and the first read of a stashed line.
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
  input  way_t         hit_way_i,
  input  logic         victim_valid_i,
  input  logic         at_max_i,        // partition of the pass at its maximum

  // client read hit in the decision stage
  input  logic         read_hit_i,
  input  logic         line_protect_i,  // partition of the hit line is protected

  // decision
  output trk_kind_e    kind_o,
  output stash_wt_e    wt_o,            // reason of a completed write-through
  output logic         consume_o,       // first read of a stashed line
  output logic         handover_o       // its line passes to the reader's partition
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

  // FIRST READ
  // The spare bit of a tag entry marks a stashed line that no client read has
  // hit yet. Its first read leaves it at the distant value, since a header is
  // read once, and the line passes to the reader's partition unless that takes
  // the reader over its maximum or the stashing partition under its minimum.
  logic marked;

  assign marked     = row_i[hit_way_i].reserved;
  assign consume_o  = read_hit_i && marked;
  assign handover_o = consume_o && (row_i[hit_way_i].part != part_i) && !at_max_i && !line_protect_i;

  // ASSERTIONS
  `IA_ASSERT(DecisionKnown, done_i && valid_i |-> !$isunknown({kind_o, wt_o}))
  `IA_ASSERT(ReasonOnlyThrough, wt_o != WtNone |-> kind_o == TrkWriteThrough)
  `IA_ASSERT(AtMaxReasonAtMax, wt_o == WtAtMax |-> at_max_i)
  `IA_ASSERT(ThroughHasReason, valid_i && done_i && kind_o == TrkWriteThrough |-> wt_o != WtNone)
  `IA_ASSERT(ConsumeNotStash, consume_o |-> !valid_i)
  `IA_ASSERT(HandoverConsumes, handover_o |-> consume_o)

endmodule
