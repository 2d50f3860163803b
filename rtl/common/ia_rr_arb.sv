// Round-robin arbiter; the grant pointer moves past the winner when it is taken.
module ia_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxBits = (N > 1) ? $clog2(N) : 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [N-1:0]       req_i,
  input  logic               take_i,  // the granted requester was served this cycle
  output logic [N-1:0]       grant_o,
  output logic [IdxBits-1:0] grant_idx_o,
  output logic               valid_o
);

  `include "ia_assert.svh"

  logic [N-1:0]   mask_q;
  logic [N-1:0]   masked_req;
  logic [N-1:0]   masked_grant;
  logic [N-1:0]   plain_grant;

  assign masked_req = req_i & mask_q;

  // lowest set bit
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant  = req_i & ~(req_i - 1'b1);
  assign grant_o      = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o      = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_idx_o = IdxBits'(i);
    end
  end

  // Requesters above the winner go first next time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (take_i && valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1) & ~grant_o;
      if (grant_o[N-1]) mask_q <= '1;
    end
  end

  `IA_ASSERT(GrantOneHot, $onehot0(grant_o))
  `IA_ASSERT(GrantSubsetOfReq, (grant_o & ~req_i) == '0)
  `IA_ASSERT(GrantWhenReq, (req_i != '0) |-> (grant_o != '0))

endmodule
