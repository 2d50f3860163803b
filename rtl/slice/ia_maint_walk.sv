// Maintenance walker of one slice: steps through the sets and drains what the walk left in flight.
module ia_maint_walk
  import ia_llc_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      start_i,
  input  maint_op_e                 op_i,
  output maint_op_e                 op_o,      // operation of the walk, held from its start

  // pass offered to the pipeline
  output logic                      want_o,
  output set_t                      set_o,
  input  logic                      take_i,

  // outcome of a pass at S2
  input  logic                      result_valid_i,
  input  set_t                      result_set_i,
  input  logic                      result_again_i,

  // drain
  input  logic [TrackerEntries-1:0] trk_busy_i,
  output logic                      active_o,
  output logic                      done_o
);

  `include "ia_assert.svh"

  localparam int unsigned FlightBits = 3;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkSets  = 2'd1,  // passes still to offer
    WalkTail  = 2'd2,  // every set offered, outcomes awaited
    WalkDrain = 2'd3   // snapshot of the tracker taken, waiting for it to empty
  } walk_state_e;

  walk_state_e               state_q;
  logic [SetBits-1:0]        next_q;
  logic [FlightBits-1:0]     flight_q;
  logic                      res_valid_q;
  logic [SetBits-1:0]        res_set_q;
  logic                      res_again_q;
  logic [TrackerEntries-1:0] snap_q;
  logic                      done_q;
  maint_op_e                 op_q;

  logic                  rewind;
  logic                  last_set;
  logic [FlightBits-1:0] flight_d;

  // OUTCOMES
  // Outcomes are registered before they steer the walk, to keep the S2
  // decision off the arbitration path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_set_q   <= '0;
      res_again_q <= 1'b0;
    end else begin
      res_valid_q <= result_valid_i;
      res_set_q   <= result_set_i[SetBits-1:0];
      res_again_q <= result_again_i;
    end
  end

  // A set that must be visited again sends the walk back to it. Passes for
  // later sets that are still in flight are repeated, which is harmless.
  assign rewind   = res_valid_q && res_again_q && (state_q != WalkIdle)
                    && ((state_q != WalkSets) || (res_set_q < next_q));
  assign last_set = (next_q == SetBits'(SetsPerSlice - 1));
  assign flight_d = flight_q + FlightBits'(take_i) - FlightBits'(res_valid_q);

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WalkIdle;
      next_q   <= '0;
      flight_q <= '0;
      snap_q   <= '0;
      done_q   <= 1'b0;
      op_q     <= MaintNone;
    end else begin
      flight_q <= flight_d;
      done_q   <= 1'b0;
      unique case (state_q)
        WalkIdle: begin
          if (start_i) begin
            state_q <= WalkSets;
            next_q  <= '0;
            op_q    <= op_i;
          end
        end
        WalkSets: begin
          if (rewind) begin
            next_q <= res_set_q;
          end else if (take_i) begin
            next_q <= next_q + 1'b1;
            if (last_set) state_q <= WalkTail;
          end
        end
        WalkTail: begin
          if (rewind) begin
            state_q <= WalkSets;
            next_q  <= res_set_q;
          end else if (flight_d == '0) begin
            // The last outcome allocated in the cycle before, so its entry is
            // already in the snapshot.
            state_q <= WalkDrain;
            snap_q  <= trk_busy_i;
          end
        end
        WalkDrain: begin
          snap_q <= snap_q & trk_busy_i;
          if ((snap_q & trk_busy_i) == '0) begin
            state_q <= WalkIdle;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= WalkIdle;
      endcase
    end
  end

  assign want_o   = (state_q == WalkSets);
  assign set_o    = set_t'(next_q);
  assign active_o = (state_q != WalkIdle);
  assign done_o   = done_q;
  assign op_o     = op_q;

  wire unused_ok;

  assign unused_ok = ^{result_set_i};

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == WalkIdle)
  `IA_ASSERT(TakeOnlyOffered, take_i |-> want_o)
  `IA_ASSERT(CommandHeld, (state_q != WalkIdle) && !start_i |-> op_i == op_q)
  `IA_ASSERT(OfferHeldUntilTaken, want_o && !take_i && !rewind |=> want_o && $stable(set_o))
  `IA_ASSERT(OutcomeOfTakenPass, res_valid_q |-> flight_q != '0)
  `IA_ASSERT(FlightBounded, flight_q < FlightBits'(5))
  `IA_ASSERT(DoneAfterDrain, done_o |-> $past((state_q == WalkDrain) && ((snap_q & trk_busy_i) == '0)))
  `IA_ASSERT(DrainNeverGrows, state_q == WalkDrain |=> (snap_q & ~$past(snap_q)) == '0)
  `IA_ASSERT(DoneIsPulse, done_o |=> !done_o)
  `IA_ASSERT_KNOWN(WantKnown, want_o)
  `IA_ASSERT_KNOWN(DoneKnown, done_o)
  `IA_COVER(CoverRewind, rewind)
  `IA_COVER(CoverDrainWait, state_q == WalkDrain && (snap_q != '0))

endmodule
