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

  // tag errors of the pass in S2, one bit per way
  input  logic                     ev_valid_i,
  input  logic       [NumWays-1:0] ev_corr_i,
  input  logic       [NumWays-1:0] ev_uncorr_i,
  input  logic                     ev_listed_i,  // set already in the table at lookup
  input  la_t                      ev_line_i,
  input  set_t                     ev_set_i,
  output err_event_t               err_o,
  output logic                     busy_o,       // events wait, so no new pass may start
  output logic                     occ_approx_o,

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

  assign insert = ev_valid_i && (ev_uncorr_i != '0) && !ev_listed_i;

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
  // Every damaged entry is one event, so a row can bring sixteen of a kind.
  // Each group of ErrTagGroup ways is one input. S0 takes
  // no new pass while events wait, so only the passes already in S1 and S2
  // add to a backlog.
  localparam int unsigned Groups = NumWays / ErrTagGroup;
  localparam int unsigned ErrInputs = 2 * Groups + 1;

  typedef logic [ErrTagGroup-1:0] group_mask_t;

  function automatic err_event_t group_event(logic valid, group_mask_t ways, int unsigned group,
                                             err_kind_e kind, la_t line, set_t set);
    err_event_t event_value;
    logic [ErrMoreBits:0] count;
    event_value = '0;
    count       = '0;
    for (int signed way = ErrTagGroup - 1; way >= 0; way--) begin
      if (ways[way]) event_value.way = way_t'(group * ErrTagGroup + unsigned'(way));
    end
    for (int unsigned way = 0; way < ErrTagGroup; way++) begin
      count += (ErrMoreBits + 1)'(ways[way]);
    end
    event_value.valid = valid && (ways != '0);
    event_value.kind  = kind;
    event_value.more  = ErrMoreBits'(count - 1'b1);
    event_value.line  = line;
    event_value.set   = set;
    return event_value;
  endfunction

  err_event_t [ErrInputs-1:0] err_new;
  logic                       occ_approx_q;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      err_new[group] = group_event(ev_valid_i, ev_uncorr_i[group*ErrTagGroup+:ErrTagGroup], group,
                                   ErrTagUncorr, ev_line_i, ev_set_i);
      err_new[Groups+group] = group_event(ev_valid_i, ev_corr_i[group*ErrTagGroup+:ErrTagGroup],
                                          group, ErrTagCorr, ev_line_i, ev_set_i);
    end
    err_new[2*Groups]       = '0;
    err_new[2*Groups].valid = insert && !has_free;
    err_new[2*Groups].kind  = ErrErrsetFull;
  end

  ia_err_gather #(
    .Inputs   (ErrInputs),
    .Kinds    (3),
    .KindCodes({ErrErrsetFull, ErrTagCorr, ErrTagUncorr}),
    .MaxBatch (ErrBatchTag),
    .PendBits (6),
    .HasLine  (1'b1),
    .HasPlace (1'b1)
  ) u_err_gather (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ev_i  (err_new),
    .busy_o(busy_o),
    .err_o (err_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_approx_q <= 1'b0;
    end else if (ev_valid_i && (ev_uncorr_i != '0)) begin
      occ_approx_q <= 1'b1;
    end
  end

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
  `IA_ASSERT(ErrorKnown, !$isunknown(err_o.valid))
  `IA_ASSERT(CorrectedOrNot, ev_valid_i |-> (ev_corr_i & ev_uncorr_i) == '0)
  `IA_COVER(CoverTableFull, insert && !has_free)
  `IA_COVER(SeveralDamagedEntries, ev_valid_i && $countones(ev_uncorr_i) > 1)

  `IA_ASSERT_INIT(TableSizePowerOfTwo, (1 << IdxBits) == ErrsetSize)
  `IA_ASSERT_INIT(WaysInGroups, Groups * ErrTagGroup == NumWays)

  logic unused_maint;
  assign unused_maint = cfg_i.maint_start ^ (^cfg_i.maint);

endmodule
