// Proof aid bound into both copies of the memory interface. Its outputs state
// the relation between the copies that the proof of M027 keeps: the fill
// stage is equally full, and its last-beat flag agrees while it is full.
module ia_mem_if_fill_probe (
  input  logic rs_valid_q,
  input  logic rs_last_q,
  output logic valid_o,
  output logic read_last_o
);

  assign valid_o     = rs_valid_q;
  assign read_last_o = rs_valid_q && rs_last_q;

endmodule

bind ia_pool_fill ia_mem_if_fill_probe u_fill_probe (
  .rs_valid_q (rs_valid_q),
  .rs_last_q  (rs_last_q),
  .valid_o    (),
  .read_last_o()
);
