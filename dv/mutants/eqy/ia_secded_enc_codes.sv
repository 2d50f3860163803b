// The encoder in each of the three codes of the design, for the equivalence proofs.
module ia_secded_enc_codes (
  input  logic [40:0] tag_data_i,
  output logic [ 6:0] tag_check_o,
  input  logic [63:0] beat_data_i,
  output logic [ 7:0] beat_check_o,
  input  logic [64:0] poison_data_i,
  output logic [ 7:0] poison_check_o
);

  ia_secded_enc #(
    .DataBits (41),
    .CheckBits(7)
  ) u_tag (
    .data_i (tag_data_i),
    .check_o(tag_check_o)
  );

  ia_secded_enc #(
    .DataBits (64),
    .CheckBits(8)
  ) u_beat (
    .data_i (beat_data_i),
    .check_o(beat_check_o)
  );

  ia_secded_enc #(
    .DataBits (65),
    .CheckBits(8)
  ) u_poison (
    .data_i (poison_data_i),
    .check_o(poison_check_o)
  );

endmodule
