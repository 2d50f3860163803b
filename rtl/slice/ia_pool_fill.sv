// Rows written into the line buffer pool from memory fills, data array victims and host beats.
module ia_pool_fill
  import ia_llc_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  logic live_i,  // out of reset, so the memory channels may be ready

  // tracker entry fields
  input  pool_idx_t [TrackerEntries-1:0] entry_fill_pool_i,
  input  pool_idx_t [TrackerEntries-1:0] entry_victim_pool_i,

  // fill requests
  input  logic     ar_valid_i,
  output logic     ar_ready_o,
  input  trk_idx_t ar_idx_i,
  input  la_t      ar_line_i,

  // memory AR and R
  output logic    mem_ar_valid_o,
  input  logic    mem_ar_ready_i,
  output mem_ax_t mem_ar_o,
  input  logic    mem_r_valid_i,
  output logic    mem_r_ready_o,
  input  mem_r_t  mem_r_i,

  // host data beats, written at once
  input  logic                hb_valid_i,
  input  pool_idx_t           hb_entry_i,
  input  logic                hb_poison_i,
  input  logic [BeatBits-1:0] hb_data_i,

  // victim lines from data array port B
  input  logic                      dat_b_rsp_valid_i,
  output logic                      dat_b_rsp_ready_o,
  input  ia_slice_pkg::dat_rd_rsp_t dat_b_rsp_i,

  // banks of the other writers
  input  logic [WdLanes-1:0][PoolBanks-1:0] lane_held_i,  // rows held in the lane registers
  input  logic                              mg_write_i,
  input  pool_idx_t                         mg_write_entry_i,

  // row writes, in bank priority order
  output ia_slice_pkg::pool_row_t hb_row_o,
  output logic                    second_go_o,  // second half of a victim
  output pool_idx_t               second_entry_o,
  output ia_slice_pkg::pool_row_t second_row_o,
  output logic                    fill_go_o,
  output pool_idx_t               fill_entry_o,
  output logic                    fill_half_o,
  output ia_slice_pkg::pool_row_t fill_row_o,
  output logic                    victim_go_o,  // first half of a victim
  output pool_idx_t               victim_entry_o,
  output ia_slice_pkg::pool_row_t victim_row_o,
  output logic [PoolBanks-1:0]    top_busy_o,   // banks taken by a host beat, second half or fill

  // progress events
  output logic     fill_done_o,
  output trk_idx_t fill_done_idx_o,
  output logic     victim_done_o,
  output trk_idx_t victim_done_idx_o
);

  `include "ia_assert.svh"

  localparam int unsigned Banks = PoolBanks;
  localparam int unsigned PoolBankBits = $clog2(PoolBanks);

  typedef ia_slice_pkg::pool_row_t pool_row_t;
  typedef logic [PoolBankBits-1:0] bank_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of_entry(pool_idx_t entry);
    return entry[PoolBankBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic resp_bad(axi_resp_e resp);
    return resp inside {AxiRespSlvErr, AxiRespDecErr};
  endfunction

  // VICTIM SECOND HALF
  logic      vh1_valid_q;
  pool_idx_t vh1_entry_q;
  trk_idx_t  vh1_idx_q;
  pool_row_t vh1_row_q;

  // FILL STAGE
  logic      rs_valid_q;
  trk_idx_t  rs_idx_q;
  logic      rs_last_q;
  logic [BeatBits-1:0] rs_data_q;
  logic      rs_poison_q;
  logic      rs_fix0_q;    // the last beat was bad after a clean first beat
  logic      rs_fixing_q;  // this row rewrites the first beat as poisoned
  logic [TrackerEntries-1:0] fill_bad_q;  // first beat of the entry's fill was bad
  logic      rs_bad;
  pool_idx_t rs_entry_q;
  pool_idx_t rs_entry;
  logic      rs_go;
  pool_row_t rs_row;

  // The fill entry is looked up when the beat is captured, to keep the
  // tracker's entry mux off the bank select. It is fixed while the fill runs.
  assign rs_entry = rs_entry_q;
  assign rs_go    = rs_valid_q &&
                    !(hb_valid_i && (bank_of_entry(hb_entry_i) == bank_of_entry(rs_entry))) &&
                    !(vh1_valid_q && (bank_of_entry(vh1_entry_q) == bank_of_entry(rs_entry))) &&
                    !(mg_write_i && (bank_of_entry(mg_write_entry_i) == bank_of_entry(rs_entry)));

  ia_data_beat_enc u_rs_enc (
    .data_i  (rs_data_q),
    .poison_i(rs_poison_q),
    .check_o (rs_row.check)
  );

  assign rs_row.data   = rs_data_q;
  assign rs_row.poison = rs_poison_q;
  assign rs_row.strb   = '1;

  // A bad beat poisons the whole line. When only the last beat is bad, the
  // first one is already in the pool, so one more row write marks it.
  assign rs_bad        = mem_r_i.poison || resp_bad(mem_r_i.resp);
  assign mem_r_ready_o = live_i && (!rs_valid_q || (rs_go && !(rs_last_q && rs_fix0_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q  <= 1'b0;
      rs_idx_q    <= '0;
      rs_entry_q  <= '0;
      rs_last_q   <= 1'b0;
      rs_poison_q <= 1'b0;
      rs_fix0_q   <= 1'b0;
      rs_fixing_q <= 1'b0;
      fill_bad_q  <= '0;
    end else if (mem_r_valid_i && mem_r_ready_o) begin
      rs_valid_q  <= 1'b1;
      rs_idx_q    <= trk_idx_t'(mem_r_i.id);
      rs_entry_q  <= entry_fill_pool_i[trk_idx_t'(mem_r_i.id)];
      rs_last_q   <= mem_r_i.last;
      rs_poison_q <= rs_bad || (mem_r_i.last && fill_bad_q[trk_idx_t'(mem_r_i.id)]);
      rs_fix0_q   <= mem_r_i.last && rs_bad && !fill_bad_q[trk_idx_t'(mem_r_i.id)];
      rs_fixing_q <= 1'b0;
      fill_bad_q[trk_idx_t'(mem_r_i.id)] <= !mem_r_i.last && rs_bad;
    end else if (rs_go) begin
      if (rs_last_q && rs_fix0_q) begin
        rs_last_q   <= 1'b0;
        rs_poison_q <= 1'b1;
        rs_fix0_q   <= 1'b0;
        rs_fixing_q <= 1'b1;
      end else begin
        rs_valid_q  <= 1'b0;
        rs_fixing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_r_valid_i && mem_r_ready_o) rs_data_q <= mem_r_i.data;
  end

  assign fill_done_o     = rs_go && ((rs_last_q && !rs_fix0_q) || rs_fixing_q);
  assign fill_done_idx_o = rs_idx_q;

  // BANKS HELD BY THE TWO TOP SOURCES
  logic [Banks-1:0] top_busy;

  always_comb begin
    top_busy = '0;
    if (hb_valid_i) top_busy[bank_of_entry(hb_entry_i)] = 1'b1;
    if (vh1_valid_q) top_busy[bank_of_entry(vh1_entry_q)] = 1'b1;
    if (rs_go) top_busy[bank_of_entry(rs_entry)] = 1'b1;
  end

  // VICTIM DATA FROM PORT B
  trk_idx_t  b_idx;
  pool_idx_t b_entry;
  logic      b_fire;
  pool_row_t [BeatsPerLine-1:0] b_row;

  assign b_idx   = trk_idx_t'(dat_b_rsp_i.tag);
  assign b_entry = entry_victim_pool_i[b_idx];

  for (genvar half = 0; half < BeatsPerLine; half++) begin : gen_victim_half
    ia_data_beat_enc u_enc (
      .data_i  (dat_b_rsp_i.data[half*BeatBits+:BeatBits]),
      .poison_i(dat_b_rsp_i.poison[half]),
      .check_o (b_row[half].check)
    );
    assign b_row[half].data   = dat_b_rsp_i.data[half*BeatBits+:BeatBits];
    assign b_row[half].poison = dat_b_rsp_i.poison[half];
    assign b_row[half].strb   = '1;
  end

  // The second half is written in the next cycle, after anything that may
  // take its bank then but a host beat. A host beat on that bank makes it
  // wait, and the next response waits with it, so the handshake never waits
  // for the beat pairing. The handshake avoids every bank that a writer holds
  // a row for, whether or not that writer goes in this cycle, so it is worked
  // out from registers and the data array's bank choice does not wait for
  // the writers' own arbitration.
  logic [Banks-1:0] b_blocked;
  logic             vh1_go;

  assign vh1_go = vh1_valid_q &&
                  !(hb_valid_i && (bank_of_entry(hb_entry_i) == bank_of_entry(vh1_entry_q)));

  always_comb begin
    b_blocked = lane_held_i[0] | lane_held_i[1];
    if (hb_valid_i) b_blocked[bank_of_entry(hb_entry_i)] = 1'b1;
    if (vh1_valid_q) b_blocked[bank_of_entry(vh1_entry_q)] = 1'b1;
    if (rs_valid_q) b_blocked[bank_of_entry(rs_entry)] = 1'b1;
  end

  // The entry lookup is only meaningful under valid, so ready is held high
  // otherwise and never carries an unknown tag into the data array.
  assign dat_b_rsp_ready_o = !(dat_b_rsp_valid_i &&
                               (b_blocked[bank_of_entry(b_entry)] || (vh1_valid_q && !vh1_go)));
  assign b_fire            = dat_b_rsp_valid_i && dat_b_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vh1_valid_q <= 1'b0;
      vh1_entry_q <= '0;
      vh1_idx_q   <= '0;
    end else begin
      vh1_valid_q <= b_fire || (vh1_valid_q && !vh1_go);
      if (b_fire) begin
        vh1_entry_q <= b_entry;
        vh1_idx_q   <= b_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) vh1_row_q <= b_row[1];
  end

  assign victim_done_o     = vh1_go;
  assign victim_done_idx_o = vh1_idx_q;

  // HOST BEAT ROW
  pool_row_t hb_row;

  ia_data_beat_enc u_hb_enc (
    .data_i  (hb_data_i),
    .poison_i(hb_poison_i),
    .check_o (hb_row.check)
  );

  assign hb_row.data   = hb_data_i;
  assign hb_row.poison = hb_poison_i;
  assign hb_row.strb   = '1;

  // ROW WRITES
  assign hb_row_o       = hb_row;
  assign second_go_o    = vh1_go;
  assign second_entry_o = vh1_entry_q;
  assign second_row_o   = vh1_row_q;
  assign fill_go_o      = rs_go;
  assign fill_entry_o   = rs_entry;
  assign fill_half_o    = rs_last_q;
  assign fill_row_o     = rs_row;
  assign victim_go_o    = b_fire;
  assign victim_entry_o = b_entry;
  assign victim_row_o   = b_row[0];
  assign top_busy_o     = top_busy;

  // FILL REQUESTS
  assign mem_ar_valid_o = ar_valid_i;
  assign ar_ready_o     = mem_ar_ready_i;
  always_comb begin
    mem_ar_o       = '0;
    mem_ar_o.id    = MemIdWidth'(ar_idx_i);
    mem_ar_o.addr  = {ar_line_i, LineOffsetBits'(0)};
    mem_ar_o.len   = 8'd1;
    mem_ar_o.size  = 3'd5;
    mem_ar_o.burst = AxiBurstIncr;
    mem_ar_o.cache = 4'b0011;
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(TwoLanes, WdLanes == 2)
  `IA_ASSERT(ReadIdInRange, mem_r_valid_i |-> (mem_r_i.id >> TrackerBits) == '0)
  `IA_ASSERT(VictimTagInRange, dat_b_rsp_valid_i |-> (dat_b_rsp_i.tag >> TrackerBits) == '0)
  `IA_ASSERT_HANDSHAKE(MemArHandshake, mem_ar_valid_o, mem_ar_ready_i, mem_ar_o)
  `IA_ASSERT_HANDSHAKE(BankRspHandshake, dat_b_rsp_valid_i, dat_b_rsp_ready_o, dat_b_rsp_i)
  `IA_ASSERT_KNOWN(MemArValidKnown, mem_ar_valid_o)

endmodule
