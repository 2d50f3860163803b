// Readers of the line buffer pool: bank grants in a rotating order and correction of the rows read.
module ia_pool_readers
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned Readers   = 3,
  parameter int unsigned MemReader = Readers - 1  // the others are out engines
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic      [Readers-1:0]   rd_req_i,
  input  pool_idx_t [Readers-1:0]   rd_entry_i,
  output logic      [Readers-1:0]   rd_gnt_o,
  input  logic      [PoolBanks-1:0] free_i,        // banks left over by the writers

  // entries whose beat is still in a lane register
  input  logic      [WdLanes-1:0]   held_i,
  input  pool_idx_t [WdLanes-1:0]   held_entry_i,

  // rows read, one cycle after the grant
  input  pool_row_t [PoolBanks-1:0]              bank_rdata_i,
  output logic      [Readers-1:0]                land_o,
  output logic      [Readers-1:0][BeatBits-1:0]  land_data_o,
  output logic      [Readers-1:0][BeatBytes-1:0] land_strb_o,
  output logic      [Readers-1:0]                land_poison_o,
  output logic      [Readers-1:0]                land_corr_o,
  output logic      [Readers-1:0]                land_uncorr_o
);

  `include "ia_assert.svh"

  localparam int unsigned Lanes = WdLanes;
  localparam int unsigned OutEngines = Readers - 1;
  localparam int unsigned PoolBankBits = $clog2(PoolBanks);
  localparam int unsigned EngineWaitLimit = 4;
  localparam int unsigned WaitBits = $clog2(EngineWaitLimit + 1);

  typedef logic [PoolBankBits-1:0] bank_t;
  typedef logic [$clog2(Readers)-1:0] reader_t;
  typedef logic [$clog2(OutEngines)-1:0] engine_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of_entry(pool_idx_t entry);
    return entry[PoolBankBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // GRANTS
  // Reader MemReader feeds memory writes and goes first, because in steady
  // stashing every line leaves through it, but an engine that has lost its
  // bank to it EngineWaitLimit times without a grant goes ahead of it. The
  // engines alternate between themselves.
  logic                                engine_turn_q;
  logic [OutEngines-1:0][WaitBits-1:0] engine_wait_q;
  logic [OutEngines-1:0]               engine_urgent;
  reader_t [Readers-1:0]               reader_order;
  logic [PoolBanks-1:0]                bank_taken;

  // order of the readers in this cycle
  always_comb begin
    int unsigned place;
    engine_t     engine;
    reader_order = '0;  // every entry is set below, but some tools cannot see it
    place = 0;
    for (int unsigned engine_step = 0; engine_step < OutEngines; engine_step++) begin
      engine = engine_t'(engine_step) ^ engine_t'(engine_turn_q);
      if (engine_urgent[engine]) begin
        reader_order[place] = reader_t'(engine);
        place++;
      end
    end
    reader_order[place] = reader_t'(MemReader);
    place++;
    for (int unsigned engine_step = 0; engine_step < OutEngines; engine_step++) begin
      engine = engine_t'(engine_step) ^ engine_t'(engine_turn_q);
      if (!engine_urgent[engine]) begin
        reader_order[place] = reader_t'(engine);
        place++;
      end
    end
  end

  // The order indexes views of the readers padded to the range of reader_t.
  localparam int unsigned ReaderSpace = 1 << $bits(reader_t);

  logic [ReaderSpace-1:0]      rd_req_view;
  pool_idx_t [ReaderSpace-1:0] rd_entry_view;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReaderSpace-1:0]      rd_gnt_view;  // the padding is never granted
  /* verilator lint_on UNUSEDSIGNAL */

  // A reader waits while its entry still has a beat in a lane register, so
  // it never reads a row that an accepted beat has yet to write or merge.
  logic [Readers-1:0] rd_held;
  logic [Readers-1:0] rd_ask;

  always_comb begin
    for (int unsigned reader = 0; reader < Readers; reader++) begin
      rd_held[reader] = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (held_i[lane] && (held_entry_i[lane] == rd_entry_i[reader])) begin
          rd_held[reader] = 1'b1;
        end
      end
    end
  end

  assign rd_ask        = rd_req_i & ~rd_held;
  assign rd_req_view   = ReaderSpace'(rd_ask);
  assign rd_entry_view = $bits(rd_entry_view)'(rd_entry_i);
  assign rd_gnt_o        = rd_gnt_view[Readers-1:0];

  always_comb begin
    bank_taken  = '0;
    rd_gnt_view = '0;
    for (int unsigned place = 0; place < Readers; place++) begin
      if (rd_req_view[reader_order[place]] &&
          free_i[bank_of_entry(rd_entry_view[reader_order[place]])] &&
          !bank_taken[bank_of_entry(rd_entry_view[reader_order[place]])]) begin
        rd_gnt_view[reader_order[place]] = 1'b1;
        bank_taken[bank_of_entry(rd_entry_view[reader_order[place]])] = 1'b1;
      end
    end
  end

  for (genvar engine = 0; engine < OutEngines; engine++) begin : gen_engine_wait
    assign engine_urgent[engine] = (engine_wait_q[engine] == WaitBits'(EngineWaitLimit));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        engine_wait_q[engine] <= '0;
      end else if (!rd_req_i[engine] || rd_gnt_o[engine]) begin
        engine_wait_q[engine] <= '0;
      end else if (!engine_urgent[engine] && rd_gnt_o[MemReader] &&
                   (bank_of_entry(rd_entry_i[MemReader]) == bank_of_entry(rd_entry_i[engine]))) begin
        engine_wait_q[engine] <= engine_wait_q[engine] + 1'b1;
      end
    end

    `IA_ASSERT(UrgentEngineBeforeMemWriter,
               !(engine_urgent[engine] && rd_ask[engine] && !rd_gnt_o[engine] && rd_gnt_o[MemReader] &&
                 (bank_of_entry(rd_entry_i[MemReader]) == bank_of_entry(rd_entry_i[engine]))))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_turn_q <= 1'b0;
    end else begin
      engine_turn_q <= !engine_turn_q;
    end
  end

  // ROW DECODE
  bank_t [Readers-1:0]     rd_bank_q;
  logic [Readers-1:0]      rd_land_q;
  pool_row_t [Readers-1:0] rd_raw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
      rd_land_q <= '0;
    end else begin
      for (int unsigned reader = 0; reader < Readers; reader++) begin
        rd_bank_q[reader] <= bank_of_entry(rd_entry_i[reader]);
      end
      rd_land_q <= rd_gnt_o;
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader_dec
    assign rd_raw[reader] = bank_rdata_i[rd_bank_q[reader]];

    ia_data_beat_dec u_dec (
      .data_i  (rd_raw[reader].data),
      .check_i (rd_raw[reader].check),
      .poison_i(rd_raw[reader].poison),
      .data_o  (land_data_o[reader]),
      .poison_o(land_poison_o[reader]),
      .corr_o  (land_corr_o[reader]),
      .uncorr_o(land_uncorr_o[reader])
    );
  end

  assign land_o = rd_land_q;

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_land_strb
    assign land_strb_o[reader] = rd_raw[reader].strb;
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(MemReaderLast, MemReader == Readers - 1)
  `IA_ASSERT(ReaderGrantsOnFreeBanks, (bank_taken & ~free_i) == '0)
  `IA_ASSERT(ReaderGrantsOnePerBank, $countones(rd_gnt_o) == $countones(bank_taken))
  `IA_ASSERT(GrantOnlyAsked, (rd_gnt_o & ~rd_ask) == '0)
  `IA_COVER(EngineAheadOfMemWriter, engine_urgent != '0 && rd_req_i[MemReader])

endmodule
