// SECDED decoder: syndrome, single-bit correction and uncorrectable detection.
module ia_secded_dec #(
    parameter int unsigned DataBits  = 64,
    parameter int unsigned CheckBits = 8
) (
    input  logic [ DataBits-1:0] data_i,
    input  logic [CheckBits-1:0] check_i,
    output logic [ DataBits-1:0] data_o,
    output logic [CheckBits-1:0] syndrome_o,
    output logic                 single_o,
    output logic                 double_o
);

  `include "ia_assert.svh"

  logic [CheckBits-1:0]                recomputed;
  logic [ DataBits-1:0][CheckBits-1:0] column;
  logic [ DataBits-1:0]                data_hit;
  logic                                check_hit;

  ia_secded_enc #(
      .DataBits (DataBits),
      .CheckBits(CheckBits)
  ) u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  // PARITY-CHECK COLUMNS
  // Each column is the encoding of a one-hot word, so the decoder can never
  // disagree with the encoder. Synthesis folds these to constants.
  for (genvar bit_index = 0; bit_index < DataBits; bit_index++) begin : gen_column
    ia_secded_enc #(
        .DataBits (DataBits),
        .CheckBits(CheckBits)
    ) u_column (
        .data_i (DataBits'(1) << bit_index),
        .check_o(column[bit_index])
    );
  end

  assign syndrome_o = recomputed ^ check_i;

  // ERROR LOCATION
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      data_hit[bit_index] = (syndrome_o == column[bit_index]);
    end
  end

  // a lone set bit names a check bit; written out because formal front ends refuse $onehot here
  assign check_hit = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - 1'b1)) == '0);
  assign data_o    = data_i ^ data_hit;
  assign single_o  = check_hit || (data_hit != '0);
  assign double_o  = (syndrome_o != '0) && !single_o;

  `IA_ASSERT_INIT(CheckBitsInRange, CheckBits >= 4)

endmodule
