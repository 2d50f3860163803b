// Tag rows of one slice in eight single-port banks, SECDED per entry, with a write buffer.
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
  localparam int unsigned BufferEntries = 2;
  localparam int unsigned BufferIdxBits = $clog2(BufferEntries);
  localparam int unsigned BufferCountBits = $clog2(BufferEntries + 1);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [BufferIdxBits-1:0] buffer_idx_t;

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

  // WRITE BUFFER STATE
  // At most one entry per set: a write to a buffered set overwrites that entry.
  logic     [BufferEntries-1:0] buffer_valid_q;
  logic     [BufferEntries-1:0] buffer_valid_d;
  set_key_t                     buffer_key_q  [BufferEntries];
  set_key_t                     buffer_key_d  [BufferEntries];
  tag_row_t                     buffer_row_q  [BufferEntries];
  tag_row_t                     buffer_row_d  [BufferEntries];
  logic     [BufferEntries-1:0] buffer_rd_hit;
  logic     [BufferEntries-1:0] buffer_wr_hit;
  logic     [BufferEntries-1:0] buffer_free;

  always_comb begin
    for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
      buffer_rd_hit[entry] = buffer_valid_q[entry] && (buffer_key_q[entry] == rd_key);
      buffer_wr_hit[entry] = buffer_valid_q[entry] && (buffer_key_q[entry] == wr_key);
    end
  end

  // DRAIN SELECTION
  // An entry drains when no read uses its bank. The entry that a same-cycle
  // write overwrites is held back, so that write always lands in it.
  logic [BufferEntries-1:0] drain_request;
  logic [BufferEntries-1:0] drain_grant;
  buffer_idx_t              drain_idx;
  logic                     drain_valid;
  set_key_t                 drain_key;
  bank_t                    drain_bank;

  always_comb begin
    for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
      drain_request[entry] = buffer_valid_q[entry] &&
                             !(rd_valid_i && buffer_key_q[entry].bank == rd_bank) &&
                             !(wr_valid_i && buffer_wr_hit[entry]);
    end
  end

  ia_rr_arb #(
    .N(BufferEntries)
  ) u_drain_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (drain_request),
    .take_i     (drain_valid),
    .grant_o    (drain_grant),
    .grant_idx_o(drain_idx),
    .valid_o    (drain_valid)
  );

  assign drain_key  = buffer_key_q[drain_idx];
  assign drain_bank = drain_key.bank;

  // WRITE STEERING
  logic        wr_merge;
  logic        wr_bank_busy;
  logic        wr_direct;
  logic        wr_push;
  buffer_idx_t wr_hit_idx;
  buffer_idx_t rd_hit_idx;
  buffer_idx_t alloc_idx;
  logic        alloc_ok;

  assign wr_merge     = wr_valid_i && (buffer_wr_hit != '0);
  assign wr_bank_busy = (rd_valid_i && rd_bank == wr_bank) ||
                        (drain_valid && drain_bank == wr_bank);
  assign wr_direct    = wr_valid_i && !wr_merge && !wr_bank_busy;
  assign wr_push      = wr_valid_i && !wr_merge && wr_bank_busy;

  always_comb begin
    wr_hit_idx = '0;
    rd_hit_idx = '0;
    alloc_idx  = '0;
    alloc_ok   = 1'b0;
    for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
      buffer_free[entry] = !buffer_valid_q[entry] || (drain_valid && drain_grant[entry]);
      if (buffer_wr_hit[entry]) wr_hit_idx = buffer_idx_t'(entry);
      if (buffer_rd_hit[entry]) rd_hit_idx = buffer_idx_t'(entry);
    end
    for (int unsigned entry = BufferEntries; entry > 0; entry--) begin
      if (buffer_free[entry-1]) begin
        alloc_idx = buffer_idx_t'(entry - 1);
        alloc_ok  = 1'b1;
      end
    end
  end

  // BUFFER UPDATE
  logic [BufferCountBits-1:0] buffer_count_d;
  logic                       stall_q;

  always_comb begin
    buffer_count_d = '0;
    for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
      buffer_valid_d[entry] = buffer_valid_q[entry];
      buffer_key_d[entry]   = buffer_key_q[entry];
      buffer_row_d[entry]   = buffer_row_q[entry];
      if (drain_valid && drain_grant[entry]) buffer_valid_d[entry] = 1'b0;
      if (wr_merge && buffer_wr_hit[entry]) buffer_row_d[entry] = wr_row_i;
      if (wr_push && alloc_idx == buffer_idx_t'(entry)) begin
        buffer_valid_d[entry] = 1'b1;
        buffer_key_d[entry]   = wr_key;
        buffer_row_d[entry]   = wr_row_i;
      end
      buffer_count_d += BufferCountBits'(buffer_valid_d[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      stall_q        <= 1'b0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      stall_q        <= (buffer_count_d == BufferCountBits'(BufferEntries));
    end
  end

  // Keys and rows are qualified by the valid bits.
  always_ff @(posedge clk_i) begin
    buffer_key_q <= buffer_key_d;
    buffer_row_q <= buffer_row_d;
  end

  // A full buffer stops reads, so every buffered bank is free and at least
  // one entry drains per cycle while the pipe writes at most one row.
  assign rd_stall_o = stall_q;

  // ENCODERS
  tag_code_row_t direct_code_row;
  tag_code_row_t drain_code_row;
  tag_code_row_t forward_code_row;
  tag_row_t      drain_row;
  tag_row_t      forward_row;

  logic        rd_valid_q;
  bank_t       rd_bank_q;
  logic        forward_q;
  buffer_idx_t forward_idx_q;

  assign drain_row   = buffer_row_q[drain_idx];
  assign forward_row = buffer_row_q[forward_idx_q];

  for (genvar way = 0; way < NumWays; way++) begin : gen_way_enc
    assign direct_code_row[way].entry  = wr_row_i[way];
    assign drain_code_row[way].entry   = drain_row[way];
    assign forward_code_row[way].entry = forward_row[way];

    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_direct_enc (
      .data_i (wr_row_i[way]),
      .check_o(direct_code_row[way].check)
    );

    ia_secded_enc #(
      .DataBits (TagEntryBits),
      .CheckBits(TagCheckBits)
    ) u_drain_enc (
      .data_i (drain_row[way]),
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
  logic [NumBanks-1:0] bank_direct_sel;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic          ram_ce;
    logic          ram_we;
    row_t          ram_addr;
    tag_code_row_t ram_wdata;

    assign bank_rd_sel[bank]     = rd_valid_i && rd_bank == bank_t'(bank);
    assign bank_drain_sel[bank]  = drain_valid && drain_bank == bank_t'(bank);
    assign bank_direct_sel[bank] = wr_direct && wr_bank == bank_t'(bank);

    always_comb begin
      if (!init_done_q) begin
        ram_ce    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_row_q;
        ram_wdata = zero_code_row;
      end else begin
        ram_ce    = bank_rd_sel[bank] || bank_drain_sel[bank] || bank_direct_sel[bank];
        ram_we    = bank_drain_sel[bank] || bank_direct_sel[bank];
        ram_addr  = bank_rd_sel[bank] ? rd_key.row :
                    bank_drain_sel[bank] ? drain_key.row : wr_key.row;
        ram_wdata = bank_drain_sel[bank] ? drain_code_row : direct_code_row;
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
                                           bank_direct_sel[bank]}))
  end

  // READ FORWARDING
  // A read returns the buffered row of its set if there is one after this
  // cycle's write, otherwise the macro output. The buffer entry stays put for
  // the next cycle because its bank is being read and cannot drain.
  logic        forward_d;
  buffer_idx_t forward_idx_d;
  logic        wr_same_set;

  assign wr_same_set   = wr_valid_i && wr_key == rd_key;
  assign forward_d     = rd_valid_i && (wr_same_set || buffer_rd_hit != '0);
  assign forward_idx_d = !wr_same_set ? rd_hit_idx : wr_merge ? wr_hit_idx : alloc_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q    <= 1'b0;
      rd_bank_q     <= '0;
      forward_q     <= 1'b0;
      forward_idx_q <= '0;
    end else begin
      rd_valid_q    <= rd_valid_i;
      rd_bank_q     <= rd_bank;
      forward_q     <= forward_d;
      forward_idx_q <= forward_idx_d;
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
  `IA_ASSERT(BufferNoOverflow, wr_push |-> alloc_ok)
  `IA_ASSERT(InitDoneSticky, init_done_q |=> init_done_q)
  `IA_ASSERT(ReadKeyKnown, rd_valid_i |-> !$isunknown(rd_key))
  `IA_ASSERT(WriteKeyKnown, wr_valid_i |-> !$isunknown(wr_key))
  `IA_ASSERT(ReadRowKnown, rd_valid_q |-> !$isunknown({rd_row_o, rd_corr_o, rd_uncorr_o}))
  `IA_COVER(BufferFull, stall_q)
  `IA_COVER(ForwardFromBuffer, forward_d && !wr_same_set)
  `IA_COVER(ForwardSameCycle, forward_d && wr_same_set)

  // One entry per set.
  for (genvar first = 0; first < BufferEntries; first++) begin : gen_unique
    for (genvar second = first + 1; second < BufferEntries; second++) begin : gen_pair
      `IA_ASSERT(KeysUnique, !(buffer_valid_q[first] && buffer_valid_q[second] &&
                               buffer_key_q[first] == buffer_key_q[second]))
    end
  end

endmodule
