// Line buffer pool, its bank scheduler and the memory AXI4 manager of one slice.
module ia_mem_if (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // client write-data lanes
  input  logic [ia_llc_pkg::WdLanes-1:0]         wd_valid_i,
  output logic [ia_llc_pkg::WdLanes-1:0]         wd_ready_o,
  input  ia_llc_pkg::wd_beat_t [ia_llc_pkg::WdLanes-1:0] wd_i,
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::WdLanes-1:0] wd_entry_o,

  // pipeline candidates
  output logic [1:0]                             pool_cand_valid_o,
  output ia_llc_pkg::pool_idx_t [1:0]            pool_cand_o,
  input  logic [1:0]                             pool_take_i,
  output logic                                   pool_freed_o,
  input  logic                                   pool_free_i,
  input  ia_llc_pkg::pool_idx_t                  pool_free_idx_i,
  output logic [ia_llc_pkg::PoolFreePorts-1:0]   pool_free_o,  // entries freed last cycle, for the host side
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::PoolFreePorts-1:0] pool_free_idx_o,

  // host data beats, written at once; the bank of next cycle's beat is kept free
  input  logic [ia_llc_pkg::PoolBanks-1:0]       hb_next_bank_i,
  input  logic                                   hb_valid_i,
  input  ia_llc_pkg::pool_idx_t                  hb_entry_i,
  input  logic                                   hb_half_i,
  input  logic                                   hb_poison_i,
  input  logic [ia_llc_pkg::BeatBits-1:0]        hb_data_i,

  // tracker entry fields
  input  ia_llc_pkg::pool_idx_t [ia_llc_pkg::TrackerEntries-1:0] entry_fill_pool_i,
  input  ia_llc_pkg::pool_idx_t [ia_llc_pkg::TrackerEntries-1:0] entry_victim_pool_i,
  input  ia_llc_pkg::la_t [ia_llc_pkg::TrackerEntries-1:0]       entry_line_i,
  input  ia_llc_pkg::la_t [ia_llc_pkg::TrackerEntries-1:0]       entry_mw_line_i,
  input  ia_llc_pkg::port_t [ia_llc_pkg::TrackerEntries-1:0]     waiter_port_i,
  input  ia_llc_pkg::tid_t [ia_llc_pkg::TrackerEntries-1:0]      waiter_tid_i,

  // fill requests
  input  logic                                   ar_valid_i,
  output logic                                   ar_ready_o,
  input  ia_llc_pkg::trk_idx_t                   ar_idx_i,
  input  ia_llc_pkg::la_t                        ar_line_i,

  // memory writes
  input  logic                                   mw_valid_i,
  output logic                                   mw_ready_o,
  input  ia_llc_pkg::trk_idx_t                   mw_idx_i,
  input  ia_llc_pkg::la_t                        mw_line_i,
  input  ia_llc_pkg::pool_idx_t                  mw_pool_i,
  input  logic                                   mw_strobed_i,

  // pool reads toward the data array and the response port
  input  logic                                   job_valid_i,
  output logic                                   job_ready_o,
  input  ia_llc_pkg::trk_idx_t                   job_idx_i,
  input  logic                                   job_rsp_i,
  input  logic                                   job_write_i,
  input  logic                                   job_merge_i,
  input  logic                                   job_synth_i,
  input  logic                                   job_full_strb_i,
  input  ia_llc_pkg::pool_idx_t                  job_src_pool_i,
  input  ia_llc_pkg::pool_idx_t                  job_data_pool_i,
  input  ia_llc_pkg::set_t                       job_set_i,
  input  ia_llc_pkg::way_t                       job_way_i,
  input  ia_llc_pkg::port_t                      job_port_i,
  input  ia_llc_pkg::tid_t                       job_tid_i,
  input  logic [ia_llc_pkg::TrackerEntries-1:0]  job_waiters_i,

  // progress events
  output logic                                   fill_done_o,
  output ia_llc_pkg::trk_idx_t                   fill_done_idx_o,
  output logic                                   victim_done_o,
  output ia_llc_pkg::trk_idx_t                   victim_done_idx_o,
  output logic                                   mw_done_o,
  output ia_llc_pkg::trk_idx_t                   mw_done_idx_o,
  output logic                                   answered_o,
  output ia_llc_pkg::trk_idx_t                   answered_idx_o,
  output logic                                   waiter_free_o,
  output ia_llc_pkg::trk_idx_t                   waiter_free_idx_o,

  // data array ports
  input  logic                                   dat_b_rsp_valid_i,
  output logic                                   dat_b_rsp_ready_o,
  input  ia_slice_pkg::dat_rd_rsp_t              dat_b_rsp_i,
  output logic                                   dat_w_valid_o,
  input  logic                                   dat_w_ready_i,
  output ia_slice_pkg::dat_wr_req_t              dat_w_req_o,

  // read responses
  output logic                                   rsp_valid_o,
  input  logic                                   rsp_ready_i,
  output ia_llc_pkg::slice_rsp_t                 rsp_o,

  // memory AXI4
  output logic                                   mem_aw_valid_o,
  input  logic                                   mem_aw_ready_i,
  output ia_llc_pkg::mem_ax_t                    mem_aw_o,
  output logic                                   mem_w_valid_o,
  input  logic                                   mem_w_ready_i,
  output ia_llc_pkg::mem_w_t                     mem_w_o,
  input  logic                                   mem_b_valid_i,
  output logic                                   mem_b_ready_o,
  input  ia_llc_pkg::mem_b_t                     mem_b_i,
  output logic                                   mem_ar_valid_o,
  input  logic                                   mem_ar_ready_i,
  output ia_llc_pkg::mem_ax_t                    mem_ar_o,
  input  logic                                   mem_r_valid_i,
  output logic                                   mem_r_ready_o,
  input  ia_llc_pkg::mem_r_t                     mem_r_i,

  output ia_llc_pkg::err_event_t                 err_o
);

  import ia_llc_pkg::*;

  `include "ia_assert.svh"

  localparam int unsigned Banks = PoolBanks;
  localparam int unsigned PoolBankBits = $clog2(PoolBanks);
  localparam int unsigned Rows = 2 * PoolEntries / PoolBanks;  // 32 rows per bank
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Lanes = WdLanes;
  localparam int unsigned ErrSources = 5;

  typedef ia_slice_pkg::pool_row_t pool_row_t;

  localparam int unsigned PoolRowBits = $bits(pool_row_t);

  typedef logic [PoolBankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of_entry(pool_idx_t entry);
    return entry[PoolBankBits-1:0];
  endfunction

  function automatic row_t row_of(pool_idx_t entry, logic half);
    return {entry[PoolBits-1:PoolBankBits], half};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic resp_bad(axi_resp_e resp);
    return resp inside {AxiRespSlvErr, AxiRespDecErr};
  endfunction

  // POOL ALLOCATION
  // Free ports: the tracker's fill release, the two out engines and the
  // memory writer, each freeing the entry it has read for the last time.
  localparam int unsigned FreePorts = PoolFreePorts;

  logic [Lanes-1:0]      lane_fire;
  logic [Lanes-1:0]      lane_last;
  pool_idx_t [Lanes-1:0] lane_entry;
  logic [Lanes-1:0]      lane_entry_ok;
  logic [Lanes-1:0][Banks-1:0] lane_held;
  logic [FreePorts-1:0]  free_req;
  pool_idx_t [FreePorts-1:0] free_idx;

  ia_pool_alloc #(
    .FreePorts(FreePorts)
  ) u_alloc (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lane_offer_i     (wd_valid_i),
    .lane_fire_i      (lane_fire),
    .lane_last_i      (lane_last),
    .lane_entry_o     (lane_entry),
    .lane_entry_ok_o  (lane_entry_ok),
    .lane_held_i      (lane_held),
    .pool_cand_valid_o(pool_cand_valid_o),
    .pool_cand_o      (pool_cand_o),
    .pool_take_i      (pool_take_i),
    .pool_free_i      (free_req),
    .pool_free_idx_i  (free_idx),
    .pool_freed_o     (pool_freed_o)
  );

  // BANKS
  logic [Banks-1:0]  bank_ce;
  logic [Banks-1:0]  bank_we;
  row_t [Banks-1:0]  bank_addr;
  pool_row_t [Banks-1:0] bank_wdata;
  pool_row_t [Banks-1:0] bank_rdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    ia_ram #(
      .Depth(Rows),
      .Width(PoolRowBits)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (bank_ce[bank]),
      .we_i   (bank_we[bank]),
      .addr_i (bank_addr[bank]),
      .wdata_i(bank_wdata[bank]),
      .rdata_o(bank_rdata[bank])
    );
  end

  // CLIENT LANE STATE
  logic [Lanes-1:0]      lane_write;
  pool_idx_t [Lanes-1:0] lane_write_entry;
  logic [Lanes-1:0]      lane_write_half;
  pool_row_t [Lanes-1:0] lane_row;
  logic [Banks-1:0]      lane_busy;
  logic                  mg_read;
  pool_idx_t             mg_read_entry;
  logic                  mg_read_half;
  logic                  mg_write;
  pool_idx_t             mg_write_entry;
  logic                  mg_write_half;
  pool_row_t             mg_beat_row;
  logic [Banks-1:0]      mg_busy;
  logic [Lanes-1:0]      lane_held_valid;
  pool_idx_t [Lanes-1:0] lane_held_entry;

  // FILL PATH
  logic             live_q;  // out of reset, so the memory channels may be ready
  pool_row_t        hb_row;
  logic             second_go;
  pool_idx_t        second_entry;
  pool_row_t        second_row;
  logic             fill_go;
  pool_idx_t        fill_entry;
  logic             fill_half;
  pool_row_t        fill_row;
  logic             victim_go;
  pool_idx_t        victim_entry;
  pool_row_t        victim_row;
  logic [Banks-1:0] top_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  ia_pool_fill u_fill (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .live_i             (live_q),
    .entry_fill_pool_i  (entry_fill_pool_i),
    .entry_victim_pool_i(entry_victim_pool_i),
    .ar_valid_i         (ar_valid_i),
    .ar_ready_o         (ar_ready_o),
    .ar_idx_i           (ar_idx_i),
    .ar_line_i          (ar_line_i),
    .mem_ar_valid_o     (mem_ar_valid_o),
    .mem_ar_ready_i     (mem_ar_ready_i),
    .mem_ar_o           (mem_ar_o),
    .mem_r_valid_i      (mem_r_valid_i),
    .mem_r_ready_o      (mem_r_ready_o),
    .mem_r_i            (mem_r_i),
    .hb_valid_i         (hb_valid_i),
    .hb_entry_i         (hb_entry_i),
    .hb_poison_i        (hb_poison_i),
    .hb_data_i          (hb_data_i),
    .dat_b_rsp_valid_i  (dat_b_rsp_valid_i),
    .dat_b_rsp_ready_o  (dat_b_rsp_ready_o),
    .dat_b_rsp_i        (dat_b_rsp_i),
    .lane_held_i        (lane_held),
    .mg_write_i         (mg_write),
    .mg_write_entry_i   (mg_write_entry),
    .hb_row_o           (hb_row),
    .second_go_o        (second_go),
    .second_entry_o     (second_entry),
    .second_row_o       (second_row),
    .fill_go_o          (fill_go),
    .fill_entry_o       (fill_entry),
    .fill_half_o        (fill_half),
    .fill_row_o         (fill_row),
    .victim_go_o        (victim_go),
    .victim_entry_o     (victim_entry),
    .victim_row_o       (victim_row),
    .top_busy_o         (top_busy),
    .fill_done_o        (fill_done_o),
    .fill_done_idx_o    (fill_done_idx_o),
    .victim_done_o      (victim_done_o),
    .victim_done_idx_o  (victim_done_idx_o)
  );

  // CLIENT LANES
  ia_pool_lanes u_lanes (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .wd_valid_i      (wd_valid_i),
    .wd_ready_o      (wd_ready_o),
    .wd_i            (wd_i),
    .wd_entry_o      (wd_entry_o),
    .lane_entry_i    (lane_entry),
    .lane_entry_ok_i (lane_entry_ok),
    .lane_fire_o     (lane_fire),
    .lane_last_o     (lane_last),
    .lane_held_o     (lane_held),
    .top_busy_i      (top_busy),
    .hb_next_bank_i  (hb_next_bank_i),
    .write_o         (lane_write),
    .write_entry_o   (lane_write_entry),
    .write_half_o    (lane_write_half),
    .write_row_o     (lane_row),
    .lane_busy_o     (lane_busy),
    .mg_read_o       (mg_read),
    .mg_read_entry_o (mg_read_entry),
    .mg_read_half_o  (mg_read_half),
    .mg_write_o      (mg_write),
    .mg_write_entry_o(mg_write_entry),
    .mg_write_half_o (mg_write_half),
    .mg_beat_row_o   (mg_beat_row),
    .mg_busy_o       (mg_busy),
    .held_o          (lane_held_valid),
    .held_entry_o    (lane_held_entry)
  );

  function automatic pool_row_t merge_row(pool_row_t stored, pool_row_t beat);
    pool_row_t merged;
    merged.strb   = stored.strb | beat.strb;
    merged.poison = stored.poison ^ beat.poison;
    merged.check  = stored.check ^ beat.check;
    merged.data   = stored.data ^ beat.data;
    return merged;
  endfunction

  // READERS
  // Reader 0 and 1 are the two engines toward the data array and the
  // response port, reader 2 feeds memory writes. They share the banks left
  // over by the writers.
  localparam int unsigned Readers = 3;
  localparam int unsigned OutEngines = 2;
  localparam int unsigned MemReader = 2;

  logic [Readers-1:0]                rd_req;
  pool_idx_t [Readers-1:0]           rd_entry;
  logic [Readers-1:0]                rd_half;
  logic [Readers-1:0]                rd_gnt;
  logic [Readers-1:0]                rd_land;
  logic [Readers-1:0][BeatBits-1:0]  rd_fixed;
  logic [Readers-1:0][BeatBytes-1:0] rd_strb;
  logic [Readers-1:0]                rd_poison;
  logic [Readers-1:0]                rd_corr;
  logic [Readers-1:0]                rd_uncorr;
  trk_idx_t [OutEngines-1:0]         out_land_idx;
  logic [Banks-1:0]                  reader_free;
  logic [OutEngines-1:0]             out_free;
  pool_idx_t [OutEngines-1:0]        out_free_idx;
  logic                              mwr_free;

  assign reader_free = ~(top_busy | lane_busy | mg_busy |
                         (victim_go ? (Banks'(1) << bank_of_entry(victim_entry)) : '0));

  ia_pool_readers #(
    .Readers  (Readers),
    .MemReader(MemReader)
  ) u_readers (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_req_i     (rd_req),
    .rd_entry_i   (rd_entry),
    .rd_gnt_o     (rd_gnt),
    .free_i       (reader_free),
    .held_i       (lane_held_valid),
    .held_entry_i (lane_held_entry),
    .bank_rdata_i (bank_rdata),
    .land_o       (rd_land),
    .land_data_o  (rd_fixed),
    .land_strb_o  (rd_strb),
    .land_poison_o(rd_poison),
    .land_corr_o  (rd_corr),
    .land_uncorr_o(rd_uncorr)
  );

  // BANK PORTS
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_ce[bank]    = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = '0;
      bank_wdata[bank] = fill_row;
      if (hb_valid_i && (bank_of_entry(hb_entry_i) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(hb_entry_i, hb_half_i);
        bank_wdata[bank] = hb_row;
      end else if (second_go && (bank_of_entry(second_entry) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(second_entry, 1'b1);
        bank_wdata[bank] = second_row;
      end else if (fill_go && (bank_of_entry(fill_entry) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(fill_entry, fill_half);
        bank_wdata[bank] = fill_row;
      end else if (mg_write && (bank_of_entry(mg_write_entry) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(mg_write_entry, mg_write_half);
        bank_wdata[bank] = merge_row(bank_rdata[bank], mg_beat_row);
      end else if (lane_write[0] && (bank_of_entry(lane_write_entry[0]) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(lane_write_entry[0], lane_write_half[0]);
        bank_wdata[bank] = lane_row[0];
      end else if (lane_write[1] && (bank_of_entry(lane_write_entry[1]) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(lane_write_entry[1], lane_write_half[1]);
        bank_wdata[bank] = lane_row[1];
      end else if (victim_go && (bank_of_entry(victim_entry) == bank_t'(bank))) begin
        bank_ce[bank]    = 1'b1;
        bank_we[bank]    = 1'b1;
        bank_addr[bank]  = row_of(victim_entry, 1'b0);
        bank_wdata[bank] = victim_row;
      end else if (mg_read && (bank_of_entry(mg_read_entry) == bank_t'(bank))) begin
        bank_ce[bank]   = 1'b1;
        bank_addr[bank] = row_of(mg_read_entry, mg_read_half);
      end else begin
        for (int unsigned reader = 0; reader < Readers; reader++) begin
          if (rd_gnt[reader] && (bank_of_entry(rd_entry[reader]) == bank_t'(bank))) begin
            bank_ce[bank]   = 1'b1;
            bank_addr[bank] = row_of(rd_entry[reader], rd_half[reader]);
          end
        end
      end
    end
  end

  logic [OutEngines-1:0][BeatBytes-1:0] out_land_strb;

  for (genvar engine = 0; engine < OutEngines; engine++) begin : gen_out_strb
    assign out_land_strb[engine] = rd_strb[engine];
  end

  // OUTWARD LINES
  ia_pool_out u_out (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_idx_i        (job_idx_i),
    .job_rsp_i        (job_rsp_i),
    .job_write_i      (job_write_i),
    .job_merge_i      (job_merge_i),
    .job_synth_i      (job_synth_i),
    .job_full_strb_i  (job_full_strb_i),
    .job_src_pool_i   (job_src_pool_i),
    .job_data_pool_i  (job_data_pool_i),
    .job_set_i        (job_set_i),
    .job_way_i        (job_way_i),
    .job_port_i       (job_port_i),
    .job_tid_i        (job_tid_i),
    .job_waiters_i    (job_waiters_i),
    .rd_req_o         (rd_req[OutEngines-1:0]),
    .rd_entry_o       (rd_entry[OutEngines-1:0]),
    .rd_half_o        (rd_half[OutEngines-1:0]),
    .rd_gnt_i         (rd_gnt[OutEngines-1:0]),
    .land_idx_o       (out_land_idx),
    .land_data_i      (rd_fixed[OutEngines-1:0]),
    .land_strb_i      (out_land_strb),
    .land_poison_i    (rd_poison[OutEngines-1:0]),
    .data_free_o      (out_free),
    .data_free_idx_o  (out_free_idx),
    .waiter_port_i    (waiter_port_i),
    .waiter_tid_i     (waiter_tid_i),
    .answered_o       (answered_o),
    .answered_idx_o   (answered_idx_o),
    .waiter_free_o    (waiter_free_o),
    .waiter_free_idx_o(waiter_free_idx_o),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_o            (rsp_o),
    .dat_w_valid_o    (dat_w_valid_o),
    .dat_w_ready_i    (dat_w_ready_i),
    .dat_w_req_o      (dat_w_req_o)
  );

  // MEMORY WRITES
  pool_idx_t mwr_entry;
  la_t       mwr_line;

  ia_mem_wr u_mem_wr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mw_valid_i    (mw_valid_i),
    .mw_ready_o    (mw_ready_o),
    .mw_idx_i      (mw_idx_i),
    .mw_line_i     (mw_line_i),
    .mw_pool_i     (mw_pool_i),
    .mw_strobed_i  (mw_strobed_i),
    .rd_req_o      (rd_req[MemReader]),
    .rd_entry_o    (rd_entry[MemReader]),
    .rd_half_o     (rd_half[MemReader]),
    .rd_gnt_i      (rd_gnt[MemReader]),
    .land_i        (rd_land[MemReader]),
    .land_data_i   (rd_fixed[MemReader]),
    .land_strb_i   (rd_strb[MemReader]),
    .land_poison_i (rd_poison[MemReader]),
    .free_o        (mwr_free),
    .free_idx_o    (mwr_entry),
    .line_o        (mwr_line),
    .mem_aw_valid_o(mem_aw_valid_o),
    .mem_aw_ready_i(mem_aw_ready_i),
    .mem_aw_o      (mem_aw_o),
    .mem_w_valid_o (mem_w_valid_o),
    .mem_w_ready_i (mem_w_ready_i),
    .mem_w_o       (mem_w_o)
  );

  // ENTRIES READ FOR THE LAST TIME
  assign free_req = {mwr_free, out_free, pool_free_i};
  assign free_idx = {mwr_entry, out_free_idx, pool_free_idx_i};

  // The host side hears of a free one cycle late, which keeps the reader
  // arbitration off its release logic. A late release only delays a slot.
  logic [FreePorts-1:0]      free_req_q;
  pool_idx_t [FreePorts-1:0] free_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_req_q <= '0;
      free_idx_q <= '0;
    end else begin
      free_req_q <= free_req;
      free_idx_q <= free_idx;
    end
  end

  assign pool_free_o     = free_req_q;
  assign pool_free_idx_o = free_idx_q;

  // WRITE RESPONSES
  assign mem_b_ready_o = live_q;
  assign mw_done_o     = mem_b_valid_i;
  assign mw_done_idx_o = trk_idx_t'(mem_b_i.id);

  // ERROR EVENTS
  // A memory error is logged per beat or response, and a pool error per row
  // read. Up to five can meet in a cycle, so they are gathered by kind.
  err_event_t [ErrSources-1:0] err_new;
  logic                        unused_err_busy;

  always_comb begin
    err_new = '0;
    err_new[0].valid = mem_r_valid_i && mem_r_ready_o &&
                       (mem_r_i.poison || resp_bad(mem_r_i.resp));
    err_new[0].kind  = ErrMemRead;
    err_new[0].line  = entry_line_i[trk_idx_t'(mem_r_i.id)];
    err_new[1].valid = mem_b_valid_i && resp_bad(mem_b_i.resp);
    err_new[1].kind  = ErrMemWrite;
    err_new[1].line  = entry_mw_line_i[trk_idx_t'(mem_b_i.id)];
    for (int unsigned engine = 0; engine < OutEngines; engine++) begin
      err_new[2+engine].valid = rd_land[engine] && (rd_corr[engine] || rd_uncorr[engine]);
      err_new[2+engine].kind  = rd_uncorr[engine] ? ErrBufUncorr : ErrBufCorr;
      err_new[2+engine].line  = entry_line_i[out_land_idx[engine]];
    end
    err_new[4].valid = rd_land[MemReader] && (rd_corr[MemReader] || rd_uncorr[MemReader]);
    err_new[4].kind  = rd_uncorr[MemReader] ? ErrBufUncorr : ErrBufCorr;
    err_new[4].line  = mwr_line;
  end

  ia_err_gather #(
    .Inputs   (ErrSources),
    .Kinds    (4),
    .KindCodes({ErrBufUncorr, ErrBufCorr, ErrMemWrite, ErrMemRead}),
    .MaxBatch (ErrBatchMem),
    .PendBits (6),
    .HasLine  (1'b1),
    .HasPlace (1'b0)
  ) u_err_gather (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ev_i  (err_new),
    .busy_o(unused_err_busy),
    .err_o (err_o)
  );

  // ORDERING CHECKS
`ifndef SYNTHESIS
  logic [TrackerEntries-1:0] wr_out_q;
  la_t                       wr_line_q [TrackerEntries];
  logic                      ar_meets_write;
  logic                      aw_meets_write;
  logic                      mw_take;

  assign mw_take = mw_valid_i && mw_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else begin
      if (mem_b_valid_i) wr_out_q[trk_idx_t'(mem_b_i.id)] <= 1'b0;
      if (mw_take) begin
        wr_out_q[mw_idx_i]  <= 1'b1;
        wr_line_q[mw_idx_i] <= mw_line_i;
      end
    end
  end

  always_comb begin
    ar_meets_write = 1'b0;
    aw_meets_write = 1'b0;
    for (int unsigned entry = 0; entry < TrackerEntries; entry++) begin
      if (wr_out_q[entry] && (wr_line_q[entry] == ar_line_i)) ar_meets_write = 1'b1;
      if (wr_out_q[entry] && (wr_line_q[entry] == mw_line_i)) aw_meets_write = 1'b1;
    end
  end

  `IA_ASSERT(NoReadPastWrite, mem_ar_valid_o && mem_ar_ready_i |-> !ar_meets_write)
  `IA_ASSERT(WritesOfLineInOrder, mw_take |-> !aw_meets_write)
  `IA_ASSERT(BExpected, mem_b_valid_i |-> wr_out_q[trk_idx_t'(mem_b_i.id)])
`endif

  `IA_ASSERT_INIT(ErrorInputPerReader, ErrSources == Readers + 2)
  `IA_ASSERT(VictimRowOnFreeBank, victim_go |-> !top_busy[bank_of_entry(victim_entry)] &&
             !lane_busy[bank_of_entry(victim_entry)] && !mg_busy[bank_of_entry(victim_entry)])
  `IA_ASSERT(HostBeatOwnsBank, hb_valid_i |->
             !(second_go && (bank_of_entry(second_entry) == bank_of_entry(hb_entry_i))) &&
             !(mg_write && (bank_of_entry(mg_write_entry) == bank_of_entry(hb_entry_i))))
  `IA_ASSERT(MergeAddsNewBytes,
             mg_write |-> (bank_rdata[bank_of_entry(mg_write_entry)].strb & mg_beat_row.strb) == '0)
  `IA_ASSERT(WriteIdInRange, mem_b_valid_i |-> (mem_b_i.id >> TrackerBits) == '0)

endmodule
