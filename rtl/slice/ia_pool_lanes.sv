// Client write-data lanes of the line buffer pool: a beat register per lane and the row merge.
module ia_pool_lanes
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // write-data lanes from the front end
  input  logic      [WdLanes-1:0] wd_valid_i,
  output logic      [WdLanes-1:0] wd_ready_o,
  input  wd_beat_t  [WdLanes-1:0] wd_i,
  output pool_idx_t [WdLanes-1:0] wd_entry_o,

  // pool allocator
  input  pool_idx_t [WdLanes-1:0]                lane_entry_i,
  input  logic      [WdLanes-1:0]                lane_entry_ok_i,
  output logic      [WdLanes-1:0]                lane_fire_o,
  output logic      [WdLanes-1:0]                lane_last_o,
  output logic      [WdLanes-1:0][PoolBanks-1:0] lane_held_o,  // bank of each registered beat

  // banks taken by the sources ahead of the lanes
  input  logic [PoolBanks-1:0] top_busy_i,
  input  logic [PoolBanks-1:0] hb_next_bank_i,

  // row writes of the registered beats
  output logic      [WdLanes-1:0] write_o,
  output pool_idx_t [WdLanes-1:0] write_entry_o,
  output logic      [WdLanes-1:0] write_half_o,
  output pool_row_t [WdLanes-1:0] write_row_o,
  output logic      [PoolBanks-1:0] lane_busy_o,

  // row merge: read in one cycle, merged and written in the next
  output logic                  mg_read_o,
  output pool_idx_t             mg_read_entry_o,
  output logic                  mg_read_half_o,
  output logic                  mg_write_o,
  output pool_idx_t             mg_write_entry_o,
  output logic                  mg_write_half_o,
  output pool_row_t             mg_beat_row_o,
  output logic [PoolBanks-1:0]  mg_busy_o,

  // entries whose beat is still in a lane register
  output logic      [WdLanes-1:0] held_o,
  output pool_idx_t [WdLanes-1:0] held_entry_o
);

  `include "ia_assert.svh"

  localparam int unsigned Lanes = WdLanes;
  localparam int unsigned PoolBankBits = $clog2(PoolBanks);

  typedef logic [PoolBankBits-1:0] bank_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of_entry(pool_idx_t entry);
    return entry[PoolBankBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BEAT REGISTERS
  // Each lane registers its beat with the pool entry it was given, so the
  // front end reaches no further into the slice than this register. The
  // register empties in the cycle its row is written, and then takes the
  // next beat, so a lane still carries a beat every cycle. The allocator
  // moves on when the beat is accepted here.
  logic      [Lanes-1:0] beat_valid_q;
  wd_beat_t  [Lanes-1:0] beat_q;
  pool_idx_t [Lanes-1:0] beat_entry_q;
  logic      [Lanes-1:0] beat_go;  // the registered beat leaves this cycle
  logic      [Lanes-1:0] accept;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_accept
    assign wd_ready_o[lane]  = lane_entry_ok_i[lane] && (!beat_valid_q[lane] || beat_go[lane]);
    assign accept[lane]      = wd_valid_i[lane] && wd_ready_o[lane];
    assign wd_entry_o[lane]  = lane_entry_i[lane];
    assign lane_fire_o[lane] = accept[lane];
    assign lane_last_o[lane] = wd_i[lane].last;
    assign lane_held_o[lane] = beat_valid_q[lane] ?
                               (PoolBanks'(1) << bank_of_entry(beat_entry_q[lane])) : '0;
    assign held_o[lane]       = beat_valid_q[lane];
    assign held_entry_o[lane] = beat_entry_q[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (accept[lane]) begin
          beat_valid_q[lane] <= 1'b1;
        end else if (beat_go[lane]) begin
          beat_valid_q[lane] <= 1'b0;
        end
      end
    end
  end

  // Beats are qualified by the valid bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (accept[lane]) begin
        beat_q[lane]       <= wd_i[lane];
        beat_entry_q[lane] <= lane_entry_i[lane];
      end
    end
  end

  // ROWS OF THE REGISTERED BEATS
  // The two lanes always point at different banks, so they never meet each other.
  // Bytes without a strobe are stored as zero, which the row merge relies on.
  // A beat for a half that its line already wrote is a merge, which leaves
  // only with the merge write below.
  logic [Lanes-1:0][BeatBits-1:0]     lane_data;
  pool_row_t [Lanes-1:0]              lane_row;
  logic [Lanes-1:0][BeatsPerLine-1:0] seen_q;  // halves written by the open line
  logic [Lanes-1:0]                   mg_want;
  logic [Lanes-1:0]                   mg_go;
  logic                               mg_write_q;
  logic                               mg_lane_q;
  pool_idx_t                          mg_entry_q;
  logic                               mg_half_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    for (genvar byte_index = 0; byte_index < BeatBytes; byte_index++) begin : gen_byte
      assign lane_data[lane][byte_index*8+:8] = beat_q[lane].data[byte_index*8+:8] &
                                                {8{beat_q[lane].strb[byte_index]}};
    end

    ia_data_beat_enc u_enc (
      .data_i  (lane_data[lane]),
      .poison_i(1'b0),
      .check_o (lane_row[lane].check)
    );
    assign lane_row[lane].data   = lane_data[lane];
    assign lane_row[lane].poison = 1'b0;
    assign lane_row[lane].strb   = beat_q[lane].strb;

    assign mg_want[lane] = beat_valid_q[lane] && seen_q[lane][beat_q[lane].half];
    assign beat_go[lane] = beat_valid_q[lane] &&
                           (mg_want[lane] ? (mg_write_q && (mg_lane_q == 1'(lane))) :
                                            !top_busy_i[bank_of_entry(beat_entry_q[lane])]);

    assign write_o[lane]       = beat_go[lane] && !mg_want[lane];
    assign write_entry_o[lane] = beat_entry_q[lane];
    assign write_half_o[lane]  = beat_q[lane].half;
    assign write_row_o[lane]   = lane_row[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (beat_go[lane]) begin
          if (beat_q[lane].last) begin
            seen_q[lane] <= '0;
          end else begin
            seen_q[lane][beat_q[lane].half] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    lane_busy_o = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (write_o[lane]) lane_busy_o[bank_of_entry(beat_entry_q[lane])] = 1'b1;
    end
  end

  // ROW MERGE
  // A merge beat only adds bytes that the row holds as zero, and the check
  // bits are linear in the data, so the merged row is the stored row XOR the
  // coded beat, with the strobes ORed. The row is read in one cycle and
  // written in the next, when the lane's beat leaves its register. A bit
  // error in the stored row passes through unchanged and is corrected when
  // the row is read out. The bank is kept from readers and victim rows in
  // both cycles and from the fill stage in the write cycle, so the write
  // never waits.
  assign mg_go[0] = !mg_write_q && mg_want[0] && !top_busy_i[bank_of_entry(beat_entry_q[0])] &&
                    !hb_next_bank_i[bank_of_entry(beat_entry_q[0])];
  assign mg_go[1] = !mg_write_q && mg_want[1] && !mg_want[0] &&
                    !top_busy_i[bank_of_entry(beat_entry_q[1])] &&
                    !hb_next_bank_i[bank_of_entry(beat_entry_q[1])];

  assign mg_read_o       = (mg_go != '0);
  assign mg_read_entry_o = beat_entry_q[mg_go[1]];
  assign mg_read_half_o  = beat_q[mg_go[1]].half;

  always_comb begin
    mg_busy_o = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (mg_go[lane]) mg_busy_o[bank_of_entry(beat_entry_q[lane])] = 1'b1;
    end
    if (mg_write_q) mg_busy_o[bank_of_entry(mg_entry_q)] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mg_write_q <= 1'b0;
      mg_lane_q  <= 1'b0;
      mg_entry_q <= '0;
      mg_half_q  <= 1'b0;
    end else begin
      mg_write_q <= mg_read_o;
      if (mg_read_o) begin
        mg_lane_q  <= mg_go[1];
        mg_entry_q <= mg_read_entry_o;
        mg_half_q  <= mg_read_half_o;
      end
    end
  end

  assign mg_write_o       = mg_write_q;
  assign mg_write_entry_o = mg_entry_q;
  assign mg_write_half_o  = mg_half_q;
  assign mg_beat_row_o    = lane_row[mg_lane_q];

  // ASSERTIONS
  `IA_ASSERT(MergeHeldByLane, mg_write_q |->
             beat_valid_q[mg_lane_q] && mg_want[mg_lane_q] && (beat_q[mg_lane_q].half == mg_half_q) &&
             (beat_entry_q[mg_lane_q] == mg_entry_q))
  `IA_ASSERT(MergeWriteOwnsBank, mg_write_q |->
             !top_busy_i[bank_of_entry(mg_entry_q)] && !lane_busy_o[bank_of_entry(mg_entry_q)])
  `IA_ASSERT(MergeReadOwnsBank, mg_read_o |-> !lane_busy_o[bank_of_entry(mg_read_entry_o)])
  `IA_ASSERT(LanesInDifferentBanks, &beat_valid_q |->
             bank_of_entry(beat_entry_q[0]) != bank_of_entry(beat_entry_q[1]))
  `IA_ASSERT(AcceptOnlyWithEntry, (accept & ~lane_entry_ok_i) == '0)
  `IA_ASSERT_KNOWN(WdReadyKnown, wd_ready_o)
  `IA_COVER(RowMerged, mg_write_q)
  `IA_COVER(BeatWaits, beat_valid_q[0] && !beat_go[0])
  `IA_COVER(AcceptBehindLeavingBeat, accept[0] && beat_valid_q[0] && beat_go[0])

endmodule
