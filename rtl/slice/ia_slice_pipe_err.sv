// Tag error events, the error-set table and the patrol scrub timer of a slice.
module ia_slice_pipe_err
  import ia_llc_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned ErrsetSize   = 4
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  slice_cfg_t cfg_i,

  // lookup of the set in S1
  input  set_t       query_set_i,
  output logic       query_listed_o,

  // tag syndrome of the pass in S2
  input  logic       ev_valid_i,
  input  logic       ev_uncorr_i,
  input  logic       ev_listed_i,   // set already in the table at lookup
  input  la_t        ev_line_i,
  input  set_t       ev_set_i,
  input  way_t       ev_way_i,
  output err_event_t err_o,
  output logic       occ_approx_o,

  // patrol scrub
  input  logic       scrub_take_i,
  output logic       scrub_due_o,
  output set_t       scrub_set_o
);

  `include "ia_assert.svh"

  localparam int unsigned IdxBits = $clog2(ErrsetSize);

  // ERROR-SET TABLE
  logic [ErrsetSize-1:0] listed_q;
  set_t                  listed_set_q[ErrsetSize];
  logic                  insert;
  logic                  has_free;
  logic [IdxBits-1:0]    free_idx;

  always_comb begin
    query_listed_o = 1'b0;
    for (int unsigned e = 0; e < ErrsetSize; e++) begin
      query_listed_o |= listed_q[e] && (listed_set_q[e] == query_set_i);
    end
  end

  always_comb begin
    has_free = 1'b0;
    free_idx = '0;
    for (int e = ErrsetSize - 1; e >= 0; e--) begin
      if (!listed_q[e]) begin
        has_free = 1'b1;
        free_idx = IdxBits'(unsigned'(e));
      end
    end
  end

  assign insert = ev_valid_i && ev_uncorr_i && !ev_listed_i;

  // A clear and an insertion in one cycle leave the new set listed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      for (int unsigned e = 0; e < ErrsetSize; e++) begin
        listed_set_q[e] <= '0;
      end
    end else begin
      if (cfg_i.errset_clear) listed_q <= '0;
      if (insert && has_free) begin
        listed_q[free_idx]     <= 1'b1;
        listed_set_q[free_idx] <= ev_set_i;
      end
    end
  end

  // EVENTS
  // A full table is reported in the first cycle without a tag event.
  err_event_t err_q;
  logic       full_pending_q;
  logic       occ_approx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q          <= '0;
      full_pending_q <= 1'b0;
      occ_approx_q   <= 1'b0;
    end else begin
      if (ev_valid_i && ev_uncorr_i) occ_approx_q <= 1'b1;
      if (ev_valid_i) begin
        err_q.valid <= 1'b1;
        err_q.kind  <= ev_uncorr_i ? ErrTagUncorr : ErrTagCorr;
        err_q.line  <= ev_line_i;
        err_q.set   <= ev_set_i;
        err_q.way   <= ev_way_i;
        if (insert && !has_free) full_pending_q <= 1'b1;
      end else if (full_pending_q) begin
        err_q          <= '0;
        err_q.valid    <= 1'b1;
        err_q.kind     <= ErrErrsetFull;
        full_pending_q <= 1'b0;
      end else begin
        err_q <= '0;
      end
    end
  end

  assign err_o        = err_q;
  assign occ_approx_o = occ_approx_q;

  // PATROL SCRUB
  logic [15:0] timer_q;
  logic        due_q;
  set_t        set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      due_q   <= 1'b0;
      set_q   <= '0;
    end else if (!cfg_i.scrub_enable) begin
      timer_q <= '0;
      due_q   <= 1'b0;
    end else if (scrub_take_i) begin
      due_q <= 1'b0;
      set_q <= (set_q == set_t'(SetsPerSlice - 1)) ? '0 : set_q + 1'b1;
    end else if (!due_q) begin
      if (timer_q + 1'b1 >= cfg_i.scrub_interval) begin
        timer_q <= '0;
        due_q   <= 1'b1;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  assign scrub_due_o = due_q;
  assign scrub_set_o = set_q;

  // ASSERTIONS
  `IA_ASSERT(ScrubOnlyWhenDue, scrub_take_i |-> due_q)
  `IA_ASSERT(ScrubSetInRange, {1'b0, set_q} < (MaxSetBits + 1)'(SetsPerSlice))
  `IA_ASSERT(ErrorKnown, !$isunknown(err_q.valid))
  `IA_COVER(CoverTableFull, insert && !has_free)

  `IA_ASSERT_INIT(TableSizePowerOfTwo, (1 << IdxBits) == ErrsetSize)

  logic unused_maint;
  assign unused_maint = cfg_i.maint_start ^ (^cfg_i.maint);

endmodule
