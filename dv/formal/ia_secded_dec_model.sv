// SECDED decoder cut for proofs of control: data passes unchanged and no error is seen.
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

  logic unused_check;

  assign unused_check = ^check_i;
  assign data_o       = data_i;
  assign syndrome_o   = '0;
  assign single_o     = 1'b0;
  assign double_o     = 1'b0;

endmodule
