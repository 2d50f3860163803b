// Corrects one stored beat and reports its poison and error state.
module ia_data_beat_dec
  import ia_llc_pkg::*;
(
  input  logic [BeatBits-1:0]                         data_i,
  input  logic [BeatBits/64-1:0][DataCheckBits-1:0]   check_i,
  input  logic                                        poison_i,
  output logic [BeatBits-1:0]                         data_o,
  output logic                                        poison_o,  // stored poison or uncorrectable
  output logic                                        corr_o,
  output logic                                        uncorr_o
);

  `include "ia_assert.svh"

  localparam int unsigned WordBits = 64;
  localparam int unsigned WordsPerBeat = BeatBits / WordBits;

  logic [WordsPerBeat-1:0] single;
  logic [WordsPerBeat-1:0] double;
  logic                    stored_poison;

  // The syndromes are summarized by the single and double flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordsPerBeat-1:0][DataCheckBits-1:0] syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  ia_secded_dec #(
    .DataBits (WordBits + 1),
    .CheckBits(DataCheckBits)
  ) u_word0_dec (
    .data_i    ({poison_i, data_i[WordBits-1:0]}),
    .check_i   (check_i[0]),
    .data_o    ({stored_poison, data_o[WordBits-1:0]}),
    .syndrome_o(syndrome[0]),
    .single_o  (single[0]),
    .double_o  (double[0])
  );

  for (genvar word = 1; word < WordsPerBeat; word++) begin : gen_word_dec
    ia_secded_dec #(
      .DataBits (WordBits),
      .CheckBits(DataCheckBits)
    ) u_dec (
      .data_i    (data_i[word*WordBits+:WordBits]),
      .check_i   (check_i[word]),
      .data_o    (data_o[word*WordBits+:WordBits]),
      .syndrome_o(syndrome[word]),
      .single_o  (single[word]),
      .double_o  (double[word])
    );
  end

  assign corr_o   = (single != '0);
  assign uncorr_o = (double != '0);
  assign poison_o = stored_poison || uncorr_o;

endmodule
