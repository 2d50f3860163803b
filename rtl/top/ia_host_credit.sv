// Credits of one inbound host channel: grants, returns and the link's holding.
module ia_host_credit #(
    parameter int unsigned Credits    = 8,
    parameter int unsigned MaxReturns = 4,
    localparam int unsigned CountBits  = $clog2(Credits + 1),
    localparam int unsigned ReturnBits = $clog2(MaxReturns + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_up_i,  // both link levels high
    input  logic                  arrive_i,   // message or beat on the link
    output logic                  accept_o,   // it used a credit the link held
    input  logic [ReturnBits-1:0] return_i,   // spaces freed this cycle
    output logic                  credit_o,
    output logic [ CountBits-1:0] pending_o,
    output logic [ CountBits-1:0] held_o
);

  `include "ia_assert.svh"

  logic [CountBits-1:0] pending_q;  // owed to the link, initial grant included
  logic [CountBits-1:0] held_q;  // granted and not yet used by the link
  logic                 pulse_q;
  logic                 pulse;

  // A credit pulsed in cycle n counts as held from n + 1, so a message that
  // arrives with the pulse is an overrun.
  assign accept_o = arrive_i && link_up_i && (held_q != '0);
  assign pulse    = link_up_i && (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= CountBits'(Credits);
      held_q    <= '0;
      pulse_q   <= 1'b0;
    end else begin
      pending_q <= pending_q + CountBits'(return_i) - CountBits'(pulse);
      held_q    <= held_q + CountBits'(pulse_q) - CountBits'(accept_o);
      pulse_q   <= pulse;
    end
  end

  assign credit_o  = pulse_q;
  assign pending_o = pending_q;
  assign held_o    = held_q;

  `IA_ASSERT_INIT(CreditsNonZero, Credits >= 1)
  `IA_ASSERT(PendingInRange, pending_q <= CountBits'(Credits))
  `IA_ASSERT(HeldInRange, held_q <= CountBits'(Credits))
  `IA_ASSERT(
      HeldPlusPendingInRange,
      ({1'b0, held_q} + {1'b0, pending_q} + (CountBits + 1)'(pulse_q)) <= (CountBits + 1)'(Credits))
  `IA_ASSERT(NoReturnOverflow,
             ({1'b0, pending_q} + (CountBits + 1)'(return_i)) <= (CountBits + 1)'(Credits))
  `IA_ASSERT(NoCreditBeforeLinkUp, pulse_q |-> $past(link_up_i))
  `IA_ASSERT_KNOWN(CreditKnown, credit_o)
  `IA_ASSERT_KNOWN(AcceptKnown, accept_o)

endmodule
