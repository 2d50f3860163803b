// Credit conservation of ia_host_credit: no credit is lost or made up.
module ia_host_credit_props #(
  parameter int unsigned Credits    = 8,
  parameter int unsigned MaxReturns = 4
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                link_up_i,
  input logic                                arrive_i,
  input logic [$clog2(MaxReturns + 1)-1:0]   return_i
);

  localparam int unsigned CountBits = $clog2(Credits + 1);
  localparam int unsigned ReturnBits = $clog2(MaxReturns + 1);
  localparam int unsigned SumBits = CountBits + 2;

  logic                 accept;
  logic                 credit;
  logic [CountBits-1:0] pending;
  logic [CountBits-1:0] held;

  ia_host_credit #(
    .Credits   (Credits),
    .MaxReturns(MaxReturns)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .link_up_i(link_up_i),
    .arrive_i (arrive_i),
    .accept_o (accept),
    .return_i (return_i),
    .credit_o (credit),
    .pending_o(pending),
    .held_o   (held)
  );

  // RECEIVER AND LINK MODELS
  // used_q: spaces the block holds for accepted messages. link_q: credits
  // the link has seen pulsed and not spent.
  logic [CountBits-1:0] used_q;
  logic [CountBits-1:0] link_q;
  logic                 link_up_q;
  logic                 returns_held;
  logic                 stays_up;

  assign returns_held = ({1'b0, return_i} <= {1'b0, used_q});
  assign stays_up     = !link_up_q || link_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      link_q    <= '0;
      link_up_q <= 1'b0;
    end else begin
      used_q    <= used_q + CountBits'(accept) - CountBits'(return_i);
      link_q    <= link_q + CountBits'(credit) - CountBits'(accept);
      link_up_q <= link_up_i;
    end
  end

  // PROPERTIES
  logic conserved;
  logic link_view;
  logic accept_needs_credit;

  assign conserved = (SumBits'(pending) + SumBits'(held) + SumBits'(credit) + SumBits'(used_q)) ==
                     SumBits'(Credits);
  assign link_view = (link_q == held);
  assign accept_needs_credit = !accept || (link_q != '0);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The link level stays high once up, and the receiver frees only what it holds.
  always_comb begin
    if (!init_q && rst_ni) begin
      assume (stays_up);
      assume (returns_held);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (conserved);
      assert (link_view);
      assert (accept_needs_credit);
    end
  end
`else
  ReturnsHeld : assert property (@(posedge clk_i) disable iff (!rst_ni) returns_held);
  StaysUp : assert property (@(posedge clk_i) disable iff (!rst_ni) stays_up);
  Conserved : assert property (@(posedge clk_i) disable iff (!rst_ni) conserved);
  LinkView : assert property (@(posedge clk_i) disable iff (!rst_ni) link_view);
  AcceptNeedsCredit : assert property (@(posedge clk_i) disable iff (!rst_ni) accept_needs_credit);
  AllSpacesUsed : cover property (@(posedge clk_i) disable iff (!rst_ni) used_q == CountBits'(Credits));
`endif

endmodule
