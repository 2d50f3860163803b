// One outbound host channel: slice round robin, link credits and the registered slice choice.
module ia_host_out
  import ia_llc_pkg::*;
#(
    parameter  int unsigned DataBits   = 32,
    parameter  int unsigned MaxCredits = 63,
    localparam int unsigned CountBits  = $clog2(MaxCredits + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,     // both link levels high
    input  logic credit_i,
    output logic credit_drop_o, // a pulse beyond the limit

    // SLICES
    input  logic [NumSlices-1:0]               src_valid_i,
    input  logic [NumSlices-1:0]               src_more_i,   // another message follows this one at once
    output logic [NumSlices-1:0]               src_ready_o,
    input  logic [NumSlices-1:0][DataBits-1:0] src_data_i,

    // LINK
    output logic                valid_o,
    output logic [DataBits-1:0] data_o
);

  `include "ia_assert.svh"

  logic [CountBits-1:0] credits_q;
  logic [  CountBits:0] credits_d;  // one bit wider, to catch a wrap
  logic                 have_credit_q;  // credits_q is not zero
  logic                 credit_take;
  logic                 send;
  logic                 choose;
  logic [NumSlices-1:0] grant;
  logic [SliceBits-1:0] grant_idx;
  logic                 any_valid;
  logic [NumSlices-1:0] offer;
  logic [NumSlices-1:0] chosen_q;  // slice whose message goes to the link once a credit is held
  logic [NumSlices-1:0] taking;    // slice whose message is on the link

  // CREDITS
  // The slice is chosen before the credit is there, so a credit that
  // arrives in cycle n carries a message in cycle n + 1. On a link that
  // grants one credit at a time this is one cycle less per message.
  // Whether a credit is held is registered beside the count, so the slice
  // readies come from the choice and that flag, not from a zero test.
  assign credit_take   = credit_i && link_up_i && (credits_q != CountBits'(MaxCredits));
  assign credit_drop_o = credit_i && link_up_i && (credits_q == CountBits'(MaxCredits));
  assign send          = have_credit_q && (chosen_q != '0);

  assign credits_d     = {1'b0, credits_q} + (CountBits + 1)'(credit_take) - (CountBits + 1)'(send);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q     <= '0;
      have_credit_q <= 1'b0;
    end else begin
      credits_q     <= CountBits'(credits_d);
      have_credit_q <= (credits_d != '0);
    end
  end

  // SLICE CHOICE
  // The choice is registered and the slice keeps its offer until its ready,
  // so the message goes to the link from the slice's own registers through
  // the output mux and the port holds no copy. A chosen slice stays chosen
  // until its message is sent, and a choice lasts only while the link is
  // up, so a message goes out only in a cycle after one with the link up.
  // A slice whose message is on the link still shows that message on its
  // valid, so it is chosen again in that cycle only when it promises the
  // next message behind it.
  assign taking = chosen_q & {NumSlices{send}};
  assign offer  = src_valid_i & (~taking | src_more_i);
  assign choose = (chosen_q == '0) || send;

  ia_rr_arb #(
      .N(NumSlices)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (offer),
      .take_i     (choose),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (any_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= '0;
    end else if (!link_up_i) begin
      chosen_q <= '0;
    end else if (choose) begin
      chosen_q <= grant & {NumSlices{any_valid}};
    end
  end

  assign src_ready_o = taking;
  assign valid_o     = send;

  // The output mux follows the choice register alone; valid_o qualifies it.
  always_comb begin
    data_o = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      data_o |= {DataBits{chosen_q[s]}} & src_data_i[s];
    end
  end

  // ASSERTIONS
  `IA_ASSERT(CreditsInRange, credits_d <= (CountBits + 1)'(MaxCredits))
  `IA_ASSERT(SendWithCredit, send |-> credits_q != '0)
  `IA_ASSERT(CreditFlagMatches, have_credit_q == (credits_q != '0))
  `IA_ASSERT(SendOnlyWhenUp, send |-> $past(link_up_i))
  `IA_ASSERT(ReadyOneHot, $onehot0(src_ready_o))
  `IA_ASSERT(ReadyOnValid, (src_ready_o & ~src_valid_i) == '0)
  `IA_ASSERT(ChosenNotTaking, (grant & taking & ~src_more_i & {NumSlices{choose}}) == '0)
  `IA_ASSERT(ChosenOneHot, $onehot0(chosen_q))
  `IA_ASSERT(ChosenOffers, (chosen_q & ~src_valid_i) == '0)
  `IA_ASSERT_KNOWN(ValidKnown, valid_o)
  `IA_ASSERT_KNOWN(ReadyKnown, src_ready_o)
  `IA_ASSERT(DataKnown, valid_o |-> !$isunknown(data_o))
  `IA_ASSERT_KNOWN(SourceValidKnown, src_valid_i)
  `IA_ASSERT_KNOWN(SourceMoreKnown, src_more_i)
  `IA_ASSERT(MoreOnlyValid, (src_more_i & ~src_valid_i) == '0)

  for (genvar s = 0; s < NumSlices; s++) begin : gen_source_checks
    `IA_ASSERT_HANDSHAKE(SourceHolds, src_valid_i[s], src_ready_o[s], src_data_i[s])
    `IA_ASSERT(MoreKept, src_ready_o[s] && src_more_i[s] |=> src_valid_i[s])
  end

  logic unused_grant_idx;
  assign unused_grant_idx = ^grant_idx;

endmodule
