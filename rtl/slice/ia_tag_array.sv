// Tag rows of one slice in eight single-port banks, SECDED per entry, with a write stage and buffer.
module ia_tag_array
  import ia_llc_pkg::*;
#(
  parameter int unsigned SetsPerSlice = 2048
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  output logic               init_done_o,
  input  logic               rd_valid_i,
  input  set_t               rd_set_i,
  output logic               rd_stall_o,
  output tag_code_row_t      rd_row_o,
  output tag_row_t           rd_fixed_o,
  output logic [NumWays-1:0] rd_corr_o,
  output logic [NumWays-1:0] rd_uncorr_o,
  input  logic               wr_valid_i,
  input  set_t               wr_set_i,
  input  tag_row_t           wr_row_i
);

  `include "ia_assert.svh"

  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned RowsPerBank = SetsPerSlice / NumBanks;
  localparam int unsigned RowBits = $clog2(RowsPerBank);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [BankBits-1:0] bank_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
  } set_key_t;

  set_key_t rd_key;
  set_key_t wr_key;
  bank_t    rd_bank;
  bank_t    wr_bank;

  assign rd_key  = rd_set_i[SetBits-1:0];
  assign wr_key  = wr_set_i[SetBits-1:0];
  assign rd_bank = rd_key.bank;
  assign wr_bank = wr_key.bank;

  // Set bits above SetBits are unused in the reduced build.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_set_bits;
  assign unused_set_bits = ^{rd_set_i, wr_set_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // INITIALIZATION
  row_t init_row_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_t'(RowsPerBank - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  logic [TagCheckBits-1:0] zero_check;
  tag_code_row_t           zero_code_row;

  ia_secded_enc #(
    .DataBits (TagEntryBits),
    .CheckBits(TagCheckBits)
  ) u_zero_enc (
    .data_i ('0),
    .check_o(zero_check)
  );

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      zero_code_row[way].entry = '0;
      zero_code_row[way].check = zero_check;
    end
  end

  // WRITE STAGE AND BUFFER
  // Every row write is registered first, so the check-bit encoder and the
  // macro write data sit behind a register rather than on the path from the
  // pipe's row decision. The staged row goes to its bank in the next cycle,
  // or into the one-row buffer when a read or the buffer's own drain takes
  // that bank. The buffer drains when no read uses its bank.
  logic     stage_valid_q;
  set_key_t stage_key_q;
  tag_row_t stage_row_q;
  bank_t    stage_bank;

  logic     buffer_valid_q;
  logic     buffer_valid_d;
  set_key_t buffer_key_q;
  set_key_t buffer_key_d;
  tag_row_t buffer_row_q;
  tag_row_t buffer_row_d;
  bank_t    buffer_bank;

  assign stage_bank  = stage_key_q.bank;
  assign buffer_bank = buffer_key_q.bank;

  // STAGE STEERING
  // A staged row of the buffered set replaces the buffered row. Otherwise it
  // is written directly when its bank is free, and pushed into the buffer
  // when it is not. The stall below keeps the buffer free for the push.
  logic stage_merge;
  logic stage_direct;
  logic stage_push;
  logic drain;

  assign stage_merge  = stage_valid_q && buffer_valid_q && (buffer_key_q == stage_key_q);
  assign drain        = buffer_valid_q && !stage_merge &&
                        !(rd_valid_i && rd_bank == buffer_bank);
  assign stage_direct = stage_valid_q && !stage_merge &&
                        !(rd_valid_i && rd_bank == stage_bank) &&
                        !(drain && buffer_bank == stage_bank);
  assign stage_push   = stage_valid_q && !stage_merge && !stage_direct;

  always_comb begin
    buffer_valid_d = buffer_valid_q && !drain;
    buffer_key_d   = buffer_key_q;
    buffer_row_d   = buffer_row_q;
    if (stage_merge || stage_push) begin
      buffer_valid_d = 1'b1;
      buffer_key_d   = stage_key_q;
      buffer_row_d   = stage_row_q;
    end
  end

  // The stage empties in every cycle unless the buffer holds another set of
  // the staged bank and a read takes that bank, so reads stop for one cycle
  // whenever the next cycle starts that way.
  logic stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      buffer_valid_q <= 1'b0;
      stall_q        <= 1'b0;
    end else begin
      stage_valid_q  <= wr_valid_i;
      buffer_valid_q <= buffer_valid_d;
      stall_q        <= wr_valid_i && buffer_valid_d && (buffer_key_d.bank == wr_bank) &&
                        (buffer_key_d != wr_key);
    end
  end

  // Keys and rows are qualified by the valid bits.
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      stage_key_q <= wr_key;
      stage_row_q <= wr_row_i;
    end
    buffer_key_q <= buffer_key_d;
    buffer_row_q <= buffer_row_d;
  end

  assign rd_stall_o = stall_q;

  // ENCODERS
  tag_code_row_t stage_code_row;
  tag_code_row_t drain_code_row;
  tag_code_row_t forward_code_row;
  tag_row_t      forward_row;

  logic rd_valid_q;
  bank_t rd_bank_q;
  logic forward_q;
  logic forward_stage_q;  // the row is the staged one, else the buffered one

  assign forward_row = forward_stage_q ? stage_row_q : buffer_row_q;

  for (genvar way = 0; way < NumWays; way++) begin : gen_way_enc
    assign stage_code_row[way].entry   = stage_row_q[way];
    assign drain_code_row[way].entry   = buffer_row_q[way];
    assign forward_code_row[way].entry = forward_row[way];

    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_stage_enc (
      .data_i (stage_row_q[way]),
      .check_o(stage_code_row[way].check)
    );

    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_drain_enc (
      .data_i (buffer_row_q[way]),
      .check_o(drain_code_row[way].check)
    );

    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_forward_enc (
      .data_i (forward_row[way]),
      .check_o(forward_code_row[way].check)
    );
  end

  // BANKS
  tag_code_row_t bank_rdata[NumBanks];
  logic [NumBanks-1:0] bank_rd_sel;
  logic [NumBanks-1:0] bank_drain_sel;
  logic [NumBanks-1:0] bank_stage_sel;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic          ram_ce;
    logic          ram_we;
    row_t          ram_addr;
    tag_code_row_t ram_wdata;

    assign bank_rd_sel[bank]    = rd_valid_i && rd_bank == bank_t'(bank);
    assign bank_drain_sel[bank] = drain && buffer_bank == bank_t'(bank);
    assign bank_stage_sel[bank] = stage_direct && stage_bank == bank_t'(bank);

    always_comb begin
      if (!init_done_q) begin
        ram_ce    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_row_q;
        ram_wdata = zero_code_row;
      end else begin
        ram_ce    = bank_rd_sel[bank] || bank_drain_sel[bank] || bank_stage_sel[bank];
        ram_we    = bank_drain_sel[bank] || bank_stage_sel[bank];
        ram_addr  = bank_rd_sel[bank] ? rd_key.row :
                    bank_drain_sel[bank] ? buffer_key_q.row : stage_key_q.row;
        ram_wdata = bank_drain_sel[bank] ? drain_code_row : stage_code_row;
      end
    end

    // Error injection in simulation goes through this instance's backdoor
    // tasks, as gen_bank[bank].u_ram.backdoor_flip(row, bit), where bit is
    // way * TagWordBits plus the bit within the tag_word_t.
    ia_ram #(
      .Depth(RowsPerBank),
      .Width(TagRowBits)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(bank_rdata[bank])
    );

    `IA_ASSERT(OneAccessPerBank, $onehot0({bank_rd_sel[bank], bank_drain_sel[bank],
                                           bank_stage_sel[bank]}))
  end

  // READ FORWARDING
  // A read of the set written in the same cycle takes the staged row in the
  // next cycle. A read of the staged or buffered set finds that row in the
  // buffer in the next cycle, because its bank is being read, so the staged
  // row is pushed or merged there and the buffer does not drain.
  logic forward_d;
  logic wr_same_set;
  logic stage_rd_hit;
  logic buffer_rd_hit;

  assign wr_same_set   = wr_valid_i && wr_key == rd_key;
  assign stage_rd_hit  = stage_valid_q && stage_key_q == rd_key;
  assign buffer_rd_hit = buffer_valid_q && buffer_key_q == rd_key;
  assign forward_d     = rd_valid_i && (wr_same_set || stage_rd_hit || buffer_rd_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q      <= 1'b0;
      rd_bank_q       <= '0;
      forward_q       <= 1'b0;
      forward_stage_q <= 1'b0;
    end else begin
      rd_valid_q      <= rd_valid_i;
      rd_bank_q       <= rd_bank;
      forward_q       <= forward_d;
      forward_stage_q <= wr_same_set;
    end
  end

  // READ DATA AND CORRECTION
  tag_code_row_t      macro_row;
  tag_row_t           decoded_row;
  logic [NumWays-1:0] decoded_single;
  logic [NumWays-1:0] decoded_double;

  // The flags carry everything the pipe needs from the syndromes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumWays-1:0][TagCheckBits-1:0] decoded_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_row = bank_rdata[rd_bank_q];

  for (genvar way = 0; way < NumWays; way++) begin : gen_way_dec
    ia_secded_dec #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_dec (
      .data_i    (macro_row[way].entry),
      .check_i   (macro_row[way].check),
      .data_o    (decoded_row[way]),
      .syndrome_o(decoded_syndrome[way]),
      .single_o  (decoded_single[way]),
      .double_o  (decoded_double[way])
    );
  end

  assign rd_row_o    = forward_q ? forward_code_row : macro_row;
  assign rd_fixed_o  = forward_q ? forward_row : decoded_row;
  assign rd_corr_o   = (rd_valid_q && !forward_q) ? decoded_single : '0;
  assign rd_uncorr_o = (rd_valid_q && !forward_q) ? decoded_double : '0;

  // ASSERTIONS
  `IA_ASSERT_INIT(SetsPerSliceSupported, SetsPerSlice >= 2 * NumBanks &&
                                         (1 << SetBits) == SetsPerSlice)
  `IA_ASSERT_KNOWN(ReadValidKnown, rd_valid_i)
  `IA_ASSERT_KNOWN(WriteValidKnown, wr_valid_i)
  `IA_ASSERT(NoReadBeforeInit, rd_valid_i |-> init_done_q)
  `IA_ASSERT(NoWriteBeforeInit, wr_valid_i |-> init_done_q)
  `IA_ASSERT(NoReadWhileStalled, rd_valid_i |-> !stall_q)
  `IA_ASSERT(StageEmpties, stage_push |-> !buffer_valid_q || drain)
  `IA_ASSERT(InitDoneSticky, init_done_q |=> init_done_q)
  `IA_ASSERT(ReadKeyKnown, rd_valid_i |-> !$isunknown(rd_key))
  `IA_ASSERT(WriteKeyKnown, wr_valid_i |-> !$isunknown(wr_key))
  `IA_ASSERT(ReadRowKnown, rd_valid_q |-> !$isunknown({rd_row_o, rd_corr_o, rd_uncorr_o}))
  `IA_ASSERT(ForwardedRowHeld, forward_q && !forward_stage_q |-> buffer_valid_q)
  `IA_COVER(Stalled, stall_q)
  `IA_COVER(StagePushed, stage_push)
  `IA_COVER(StageMerged, stage_merge)
  `IA_COVER(ForwardFromBuffer, forward_d && !wr_same_set)
  `IA_COVER(ForwardSameCycle, forward_d && wr_same_set)

endmodule
