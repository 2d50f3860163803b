// Drives the miter of M027 from a common reset, with the mutant reading the
// design's fill-stage valid flag.
module m027_miter (
  input clk_i,
  input rst_ni
);

  // Both copies have rs_valid_q cut. The design's register feeds the readers
  // of both copies, and the miter compares the mutant's own register with it,
  // so the substitution holds only while the two registers agree, which the
  // proof shows in every cycle. Every other miter input is left open and
  // becomes a free input shared by both copies.
  wire fill_valid;

  miter u_miter (
    .in_clk_i         (clk_i),
    .in_rst_ni        (rst_ni),
    .\in_u_fill.rs_valid_q.i (fill_valid),
    .\gold_u_fill.rs_valid_q  (fill_valid)
  );

  always @* if ($initstate) assume (!rst_ni);

endmodule
