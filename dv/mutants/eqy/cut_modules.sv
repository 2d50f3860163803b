// Port shells of the storage and SECDED modules that the sequential proofs cut away.
module ia_ram #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit          Macro = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);
endmodule

module ia_data_beat_enc
  import ia_llc_pkg::*;
(
  input  logic [BeatBits-1:0]                         data_i,
  input  logic                                        poison_i,
  output logic [BeatBits/64-1:0][DataCheckBits-1:0]   check_o
);
endmodule

module ia_data_beat_dec
  import ia_llc_pkg::*;
(
  input  logic [BeatBits-1:0]                         data_i,
  input  logic [BeatBits/64-1:0][DataCheckBits-1:0]   check_i,
  input  logic                                        poison_i,
  output logic [BeatBits-1:0]                         data_o,
  output logic                                        poison_o,
  output logic                                        corr_o,
  output logic                                        uncorr_o
);
endmodule
