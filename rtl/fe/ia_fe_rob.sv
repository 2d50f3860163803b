// Reorder buffer storage of one client port: four SECDED-coded banks by half and slot parity.
module ia_fe_rob
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // whole line from the response crossbar
  input logic                     wr_valid_i,
  input slot_t                    wr_slot_i,
  input logic  [    LineBits-1:0] wr_data_i,
  input logic  [BeatsPerLine-1:0] wr_poison_i,

  // half held back from a bank the read port used
  output logic hold_valid_o,
  output logic hold_half_o,
  output logic hold_parity_o, // slot parity of the held half, written this cycle

  // one beat toward R, data the cycle after; never the held half's bank
  input  logic                 rd_valid_i,
  input  slot_t                rd_slot_i,
  input  logic                 rd_half_i,
  output logic  [BeatBits-1:0] rd_data_o,
  output logic                 rd_poison_o,
  output logic                 rd_corrected_o,
  output logic                 rd_uncorrected_o
);

  `include "ia_assert.svh"

  localparam int unsigned RobBanks = BeatsPerLine * RobParity;
  localparam int unsigned BankDepth = ReadSlots / RobParity;
  localparam int unsigned BankAddrBits = $clog2(BankDepth);
  localparam int unsigned WordBits = 64;
  localparam int unsigned WordsPerBeat = BeatBits / WordBits;

  // Stored beat: data, poison, then one check byte per 64-bit word.
  typedef struct packed {
    logic [WordsPerBeat-1:0][DataCheckBits-1:0] check;
    logic                                       poison;
    logic [BeatBits-1:0]                        data;
  } coded_beat_t;

  coded_beat_t [    BeatsPerLine-1:0]                    wr_coded;
  coded_beat_t [        RobBanks-1:0]                    bank_rdata;
  coded_beat_t                                           rd_coded;
  logic        [        RobBanks-1:0]                    bank_ce;
  logic        [        RobBanks-1:0]                    bank_we;
  logic        [        RobBanks-1:0][ BankAddrBits-1:0] bank_addr;
  logic        [        RobBanks-1:0]                    rd_sel_q;  // bank read last, one-hot
  logic        [    WordsPerBeat-1:0]                    word_double;
  logic        [    WordsPerBeat-1:0]                    word_single;
  logic        [    WordsPerBeat-1:0][     WordBits-1:0] word_data;
  logic                                                  poison_fixed;
  logic        [    WordsPerBeat-1:0][DataCheckBits-1:0] unused_syndrome;

  // ENCODE
  for (genvar half = 0; half < BeatsPerLine; half++) begin : gen_encode
    assign wr_coded[half].data   = wr_data_i[half*BeatBits+:BeatBits];
    assign wr_coded[half].poison = wr_poison_i[half];

    ia_secded_enc #(
      .DataBits (WordBits + 1),
      .CheckBits(DataCheckBits)
    ) u_enc_first (
      .data_i ({wr_poison_i[half], wr_data_i[half*BeatBits+:WordBits]}),
      .check_o(wr_coded[half].check[0])
    );

    for (genvar word = 1; word < WordsPerBeat; word++) begin : gen_word
      ia_secded_enc #(
        .DataBits (WordBits),
        .CheckBits(DataCheckBits)
      ) u_enc (
        .data_i (wr_data_i[half*BeatBits+word*WordBits+:WordBits]),
        .check_o(wr_coded[half].check[word])
      );
    end
  end

  // HALF HOLD
  // Bank index is {half, slot parity}. A line whose bank is taken by the read
  // writes its other half now and holds this one for the next cycle, where
  // the held write goes first. A line is refused only when the read and the
  // held write take both of its banks, which the reader reports upstream.
  logic        [BeatsPerLine-1:0] wr_blocked;
  logic                           hold_valid_q;
  logic                           hold_half_q;
  slot_t                          hold_slot_q;
  coded_beat_t                    hold_beat_q;

  always_comb begin
    for (int unsigned half = 0; half < BeatsPerLine; half++) begin
      wr_blocked[half] = (rd_valid_i && rd_slot_i[0] == wr_slot_i[0] && rd_half_i == half[0]) ||
                         (hold_valid_q && hold_slot_q[0] == wr_slot_i[0] &&
                          hold_half_q == half[0]);
    end
  end

  assign hold_valid_o  = hold_valid_q;
  assign hold_half_o   = hold_half_q;
  assign hold_parity_o = hold_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_half_q  <= 1'b0;
      hold_slot_q  <= '0;
    end else begin
      hold_valid_q <= wr_valid_i && (wr_blocked != '0);
      if (wr_valid_i && (wr_blocked != '0)) begin
        hold_half_q <= wr_blocked[1];
        hold_slot_q <= wr_slot_i;
      end
    end
  end

  // Payload is qualified by hold_valid_q.
  always_ff @(posedge clk_i) begin
    if (wr_valid_i && (wr_blocked != '0)) hold_beat_q <= wr_coded[wr_blocked[1]];
  end

  // BANKS
  for (genvar bank = 0; bank < RobBanks; bank++) begin : gen_bank
    localparam int unsigned Half = bank / RobParity;
    localparam int unsigned Parity = bank % RobParity;

    logic hold_here;
    logic write_here;
    logic read_here;

    assign hold_here = hold_valid_q && (hold_slot_q[0] == Parity[0]) && (hold_half_q == Half[0]);
    assign write_here = wr_valid_i && (wr_slot_i[0] == Parity[0]) && !wr_blocked[Half];
    assign read_here = rd_valid_i && (rd_slot_i[0] == Parity[0]) && (rd_half_i == Half[0]);

    assign bank_ce[bank] = hold_here || write_here || read_here;
    assign bank_we[bank] = hold_here || write_here;
    assign bank_addr[bank] = hold_here  ? hold_slot_q[SlotBits-1:1] :
                             write_here ? wr_slot_i[SlotBits-1:1] : rd_slot_i[SlotBits-1:1];

    ia_ram #(
      .Depth(BankDepth),
      .Width($bits(coded_beat_t))
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (bank_ce[bank]),
      .we_i   (bank_we[bank]),
      .addr_i (bank_addr[bank]),
      .wdata_i(hold_here ? hold_beat_q : wr_coded[Half]),
      .rdata_o(bank_rdata[bank])
    );

    `IA_ASSERT(OneAccessPerBank, $onehot0({hold_here, write_here, read_here}))
  end

  // The read bank is kept one-hot, so the wide output mux needs no decode
  // of the bank number on the path to R.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= RobBanks'(1);
    end else if (rd_valid_i) begin
      rd_sel_q <= RobBanks'(1) << {rd_half_i, rd_slot_i[0]};
    end
  end

  always_comb begin
    rd_coded = '0;
    for (int unsigned bank = 0; bank < RobBanks; bank++) begin
      rd_coded |= {$bits(coded_beat_t){rd_sel_q[bank]}} & bank_rdata[bank];
    end
  end

  // DECODE
  ia_secded_dec #(
    .DataBits (WordBits + 1),
    .CheckBits(DataCheckBits)
  ) u_dec_first (
    .data_i    ({rd_coded.poison, rd_coded.data[WordBits-1:0]}),
    .check_i   (rd_coded.check[0]),
    .data_o    ({poison_fixed, word_data[0]}),
    .syndrome_o(unused_syndrome[0]),
    .single_o  (word_single[0]),
    .double_o  (word_double[0])
  );

  for (genvar word = 1; word < WordsPerBeat; word++) begin : gen_decode
    ia_secded_dec #(
      .DataBits (WordBits),
      .CheckBits(DataCheckBits)
    ) u_dec (
      .data_i    (rd_coded.data[word*WordBits+:WordBits]),
      .check_i   (rd_coded.check[word]),
      .data_o    (word_data[word]),
      .syndrome_o(unused_syndrome[word]),
      .single_o  (word_single[word]),
      .double_o  (word_double[word])
    );
  end

  assign rd_data_o      = word_data;
  assign rd_poison_o    = poison_fixed || (word_double != '0);
  assign rd_corrected_o = (word_single != '0);
  assign rd_uncorrected_o = (word_double != '0);

  `IA_ASSERT(LineNotRefused, wr_valid_i |-> wr_blocked != '1)
  `IA_ASSERT(
      ReadAvoidsHold,
      rd_valid_i && hold_valid_q |-> {rd_half_i, rd_slot_i[0]} != {hold_half_q, hold_slot_q[0]})
  `IA_ASSERT_KNOWN(WriteKnown, wr_valid_i)
  `IA_ASSERT_KNOWN(ReadKnown, rd_valid_i)
  `IA_ASSERT(ReadBankOneHot, $onehot(rd_sel_q))

endmodule
