// Drives the miter of two cut copies from a common reset.
module reset_miter (
  input clk_i,
  input rst_ni
);

  // The miter's other inputs are left open on purpose. The proof script turns
  // every undriven net into a free input, so both copies see the same value of
  // each module input and of each cut storage output in every cycle.
  miter u_miter (
    .in_clk_i (clk_i),
    .in_rst_ni(rst_ni)
  );

  // Both copies start in reset, because the registers with a reset have no
  // other defined start value.
  always @* if ($initstate) assume (!rst_ni);

endmodule
