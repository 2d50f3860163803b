// Check bits of one 256-bit beat: word 0 with the poison bit as (73,65), words 1-3 as (72,64).
module ia_data_beat_enc
  import ia_llc_pkg::*;
(
  input  logic [BeatBits-1:0]                         data_i,
  input  logic                                        poison_i,
  output logic [BeatBits/64-1:0][DataCheckBits-1:0]   check_o
);

  `include "ia_assert.svh"

  localparam int unsigned WordBits = 64;
  localparam int unsigned WordsPerBeat = BeatBits / WordBits;

  ia_secded_enc #(
    .DataBits (WordBits + 1),
    .CheckBits(DataCheckBits)
  ) u_word0_enc (
    .data_i ({poison_i, data_i[WordBits-1:0]}),
    .check_o(check_o[0])
  );

  for (genvar word = 1; word < WordsPerBeat; word++) begin : gen_word_enc
    ia_secded_enc #(
      .DataBits (WordBits),
      .CheckBits(DataCheckBits)
    ) u_enc (
      .data_i (data_i[word*WordBits+:WordBits]),
      .check_o(check_o[word])
    );
  end

  `IA_ASSERT_INIT(BeatCodeWidth, BeatBits + WordsPerBeat * DataCheckBits + 1 == BeatCodeBits)

endmodule
