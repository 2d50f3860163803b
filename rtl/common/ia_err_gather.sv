// Error events of one source gathered by kind and reported as one batch per cycle.
module ia_err_gather
  import ia_llc_pkg::*;
#(
  parameter int unsigned             Inputs    = 2,
  parameter int unsigned             Kinds     = 2,
  parameter logic [Kinds-1:0][3:0]   KindCodes = '0,  // kind of each counter, index 0 first
  parameter int unsigned             MaxBatch  = ErrMaxBatch,  // events in one report at most
  parameter int unsigned             PendBits  = 6,
  parameter bit                      HasLine   = 1'b1,  // inputs name a line
  parameter bit                      HasPlace  = 1'b1   // inputs name a set and way
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  err_event_t [Inputs-1:0] ev_i,
  output logic                    busy_o,  // some event is still to be reported
  output err_event_t              err_o
);

  `include "ia_assert.svh"

  localparam int unsigned KindBits = (Kinds > 1) ? $clog2(Kinds) : 1;

  typedef logic [PendBits-1:0] pend_t;
  typedef logic [KindBits-1:0] kind_idx_t;

  // ARRIVALS
  // Each counter adds the events of its kind, and the lowest input of the
  // kind names the line, set and way.
  pend_t      [Kinds-1:0] arrive;
  err_event_t [Kinds-1:0] first;

  always_comb begin
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      arrive[kind] = '0;
      first[kind]  = '0;
      for (int signed input_idx = Inputs - 1; input_idx >= 0; input_idx--) begin
        if (ev_i[input_idx].valid && (ev_i[input_idx].kind == err_kind_e'(KindCodes[kind]))) begin
          arrive[kind] += PendBits'(ev_i[input_idx].more) + 1'b1;
          first[kind]   = ev_i[input_idx];
        end
      end
    end
  end

  // PICK
  // Waiting kinds are reported in turn, each as its whole backlog, so a
  // kind waits at most Kinds cycles and a batch holds at most Kinds cycles
  // of its arrivals. The batch is then named by the kind's held fields,
  // which belong to its oldest event.
  pend_t      [Kinds-1:0] pend_q;
  pend_t      [Kinds-1:0] pend_d;
  logic       [Kinds-1:0] waiting;
  kind_idx_t              turn_q;  // first kind in line this cycle
  kind_idx_t              pick;
  logic                   pick_valid;
  pend_t                  batch;

  always_comb begin
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      waiting[kind] = (pend_q[kind] != '0);
    end
  end

  // The kinds from the turn upward come first, then the kinds below it.
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      if (!pick_valid && waiting[kind] && (KindBits'(kind) >= turn_q)) begin
        pick       = KindBits'(kind);
        pick_valid = 1'b1;
      end
    end
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      if (!pick_valid && waiting[kind]) begin
        pick       = KindBits'(kind);
        pick_valid = 1'b1;
      end
    end
    batch = '0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      if (pick_valid && (pick == KindBits'(kind))) batch = pend_q[kind];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (pick_valid) begin
      turn_q <= (int'(pick) == Kinds - 1) ? '0 : pick + 1'b1;
    end
  end

  // COUNTERS
  logic [Kinds-1:0] drained;

  always_comb begin
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      pend_d[kind]  = pend_q[kind];
      if (pick_valid && (pick == KindBits'(kind))) pend_d[kind] = '0;
      drained[kind] = (pend_d[kind] == '0);
      pend_d[kind]  = pend_d[kind] + arrive[kind];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  // A kind keeps the fields of its oldest waiting event. Fields of an empty
  // counter are never read, so they need no reset.
  la_t  out_line_q;
  set_t out_set_q;
  way_t out_way_q;

  if (HasLine) begin : gen_line
    la_t [Kinds-1:0] held_line_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        if (drained[kind] && (arrive[kind] != '0)) held_line_q[kind] <= first[kind].line;
      end
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        if (pick == KindBits'(kind)) out_line_q <= held_line_q[kind];
      end
    end
  end else begin : gen_no_line
    assign out_line_q = '0;
  end

  if (HasPlace) begin : gen_place
    set_t [Kinds-1:0] held_set_q;
    way_t [Kinds-1:0] held_way_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        if (drained[kind] && (arrive[kind] != '0)) begin
          held_set_q[kind] <= first[kind].set;
          held_way_q[kind] <= first[kind].way;
        end
      end
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        if (pick == KindBits'(kind)) begin
          out_set_q <= held_set_q[kind];
          out_way_q <= held_way_q[kind];
        end
      end
    end
  end else begin : gen_no_place
    assign out_set_q = '0;
    assign out_way_q = '0;
  end

  // Only the fields a source names are kept.
  logic unused_first;
  assign unused_first = ^{first, drained};

  // REPORT
  logic                   out_valid_q;
  kind_idx_t              out_kind_q;
  logic [ErrMoreBits-1:0] out_more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_kind_q  <= '0;
      out_more_q  <= '0;
    end else begin
      out_valid_q <= pick_valid;
      out_kind_q  <= pick;
      out_more_q  <= ErrMoreBits'(batch - 1'b1);
    end
  end

  always_comb begin
    err_o       = '0;
    err_o.valid = out_valid_q;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      if (out_valid_q && (out_kind_q == KindBits'(kind))) err_o.kind = err_kind_e'(KindCodes[kind]);
    end
    err_o.more  = out_valid_q ? out_more_q : '0;
    err_o.line  = out_line_q;
    err_o.set   = out_set_q;
    err_o.way   = out_way_q;
  end

  assign busy_o = (waiting != '0);

  // ASSERTIONS
  for (genvar kind = 0; kind < Kinds; kind++) begin : gen_check
    `IA_ASSERT(BacklogFits,
               {1'b0, pend_q[kind]} + {1'b0, arrive[kind]} < (PendBits + 1)'(1 << PendBits))
  end

  for (genvar input_idx = 0; input_idx < Inputs; input_idx++) begin : gen_input_check
    logic known_kind;

    always_comb begin
      known_kind = 1'b0;
      for (int unsigned kind = 0; kind < Kinds; kind++) begin
        if (ev_i[input_idx].kind == err_kind_e'(KindCodes[kind])) known_kind = 1'b1;
      end
    end

    `IA_ASSERT(InputKindGathered, ev_i[input_idx].valid |-> known_kind)
  end

  `IA_COVER(BatchOfSeveral, out_valid_q && (out_more_q != '0))
  `IA_COVER(KindsWaitTogether, $countones(waiting) > 1)

  `IA_ASSERT(BatchFits, pick_valid |-> {1'b0, batch} <= (PendBits + 1)'(MaxBatch))
  `IA_ASSERT_INIT(BatchLimitFits, MaxBatch <= ErrMaxBatch && PendBits >= $clog2(MaxBatch))

endmodule
