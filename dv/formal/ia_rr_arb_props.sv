// Progress of ia_rr_arb: a held request is served within N grants taken.
module ia_rr_arb_props #(
  parameter int unsigned N = 4
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic [N-1:0] req_i,
  input logic         take_i
);

  localparam int unsigned IdxBits = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitBits = $clog2(N + 1);

  logic [N-1:0]       grant;
  logic [IdxBits-1:0] grant_idx;
  logic               valid;

  ia_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .take_i     (take_i),
    .grant_o    (grant),
    .grant_idx_o(grant_idx),
    .valid_o    (valid)
  );

  // WAIT COUNTERS
  // Grants taken by others while requester i keeps its request up.
  logic [N-1:0][WaitBits-1:0] passed_q;
  logic                       served;

  assign served = take_i && valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (served && grant[i])) passed_q[i] <= '0;
        else if (served && (passed_q[i] != WaitBits'(N))) passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic bounded_wait;
  logic grant_consistent;

  always_comb begin
    bounded_wait = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      if (passed_q[i] > WaitBits'(N - 1)) bounded_wait = 1'b0;
    end
  end

  assign grant_consistent = ((grant & (grant - 1'b1)) == '0) && ((grant & ~req_i) == '0) &&
                            (valid == (req_i != '0)) && (!valid || grant[grant_idx]);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (bounded_wait);
      assert (grant_consistent);
    end
  end
`else
  BoundedWait : assert property (@(posedge clk_i) disable iff (!rst_ni) bounded_wait);
  GrantConsistent : assert property (@(posedge clk_i) disable iff (!rst_ni) grant_consistent);
  LongestWait : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                passed_q[0] == WaitBits'(N - 1));
`endif

endmodule
