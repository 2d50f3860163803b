// SECDED encoder cut for proofs of control: no check bits.
module ia_secded_enc #(
    parameter int unsigned DataBits  = 64,
    parameter int unsigned CheckBits = 8
) (
    input  logic [ DataBits-1:0] data_i,
    output logic [CheckBits-1:0] check_o
);

  logic unused_data;

  assign unused_data = ^data_i;
  assign check_o     = '0;

endmodule
