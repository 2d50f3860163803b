// Miss path of one slice: the transaction tracker and the memory interface with its pool.
module ia_miss_path #(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = 2048,
  parameter int unsigned PaWidth      = 40
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // client write-data lanes
  input  logic [ia_llc_pkg::WdLanes-1:0]         wd_valid_i,
  output logic [ia_llc_pkg::WdLanes-1:0]         wd_ready_o,
  input  ia_llc_pkg::wd_beat_t [ia_llc_pkg::WdLanes-1:0] wd_i,
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::WdLanes-1:0] wd_entry_o,

  // lookup
  input  logic                                   cam_valid_i,
  input  ia_llc_pkg::la_t                        cam_line_i,
  input  ia_llc_pkg::set_t                       cam_set_i,
  output ia_slice_pkg::trk_cam_rsp_t             cam_rsp_o,

  // allocation and coalescing
  output logic [ia_llc_pkg::TrackerBits:0]       trk_free_o,
  output logic [ia_llc_pkg::TrackerEntries-1:0]  trk_busy_o,
  output logic                                   trk_host_free_o,
  input  logic                                   alloc_host_i,
  input  logic                                   alloc_valid_i,
  input  ia_slice_pkg::trk_alloc_t               alloc_i,
  output ia_llc_pkg::trk_idx_t                   alloc_idx_o,
  input  logic                                   coal_valid_i,
  input  ia_llc_pkg::trk_idx_t                   coal_idx_i,
  input  ia_slice_pkg::trk_waiter_t              coal_waiter_i,
  output logic                                   coal_accept_o,

  // pool candidates
  output logic [1:0]                             pool_cand_valid_o,
  output ia_llc_pkg::pool_idx_t [1:0]            pool_cand_o,
  input  logic [1:0]                             pool_take_i,

  // install passes
  output logic                                   inst_valid_o,
  input  logic                                   inst_ready_i,
  output ia_slice_pkg::trk_install_t             inst_o,
  input  logic                                   inst_done_i,
  input  ia_llc_pkg::trk_idx_t                   inst_done_idx_i,

  // wake-ups
  output logic                                   release_o,
  output ia_llc_pkg::la_t                        release_line_o,
  output logic                                   pool_freed_o,
  output logic [ia_llc_pkg::PoolFreePorts-1:0]   pool_free_o,
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::PoolFreePorts-1:0] pool_free_idx_o,

  // host data beats into the pool
  input  logic [ia_llc_pkg::PoolBanks-1:0]       hb_next_bank_i,
  input  logic                                   hb_valid_i,
  input  ia_llc_pkg::pool_idx_t                  hb_entry_i,
  input  logic                                   hb_half_i,
  input  logic                                   hb_poison_i,
  input  logic [ia_llc_pkg::BeatBits-1:0]        hb_data_i,

  // data array port B
  output logic                                   dat_b_valid_o,
  input  logic                                   dat_b_ready_i,
  output ia_slice_pkg::dat_rd_req_t              dat_b_req_o,
  input  logic                                   dat_b_rsp_valid_i,
  output logic                                   dat_b_rsp_ready_o,
  input  ia_slice_pkg::dat_rd_rsp_t              dat_b_rsp_i,

  // data array port W
  output logic                                   dat_w_valid_o,
  input  logic                                   dat_w_ready_i,
  output ia_slice_pkg::dat_wr_req_t              dat_w_req_o,
  input  logic                                   dat_w_done_i,
  input  ia_slice_pkg::dat_wr_done_t             dat_w_done_info_i,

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
  import ia_slice_pkg::*;

  `include "ia_assert.svh"

  localparam int unsigned Entries = TrackerEntries;
  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam logic [AxiAddrWidth-1:0] AddrMask = AxiAddrWidth'((64'd1 << PaWidth) - 1);

  // TRACKER TO MEMORY INTERFACE
  pool_idx_t [Entries-1:0] entry_fill_pool;
  pool_idx_t [Entries-1:0] entry_victim_pool;
  la_t [Entries-1:0]       entry_line;
  la_t [Entries-1:0]       entry_mw_line;
  port_t [Entries-1:0]     waiter_port;
  tid_t [Entries-1:0]      waiter_tid;

  logic      ar_valid;
  logic      ar_ready;
  trk_idx_t  ar_idx;
  la_t       ar_line;
  logic      mw_valid;
  logic      mw_ready;
  trk_idx_t  mw_idx;
  la_t       mw_line;
  pool_idx_t mw_pool;
  logic      mw_strobed;

  logic                job_valid;
  logic                job_ready;
  trk_idx_t            job_idx;
  logic                job_rsp;
  logic                job_write;
  logic                job_merge;
  logic                job_synth;
  logic                job_full_strb;
  pool_idx_t           job_src_pool;
  pool_idx_t           job_data_pool;
  set_t                job_set;
  way_t                job_way;
  port_t               job_port;
  tid_t                job_tid;
  logic [Entries-1:0]  job_waiters;

  logic      fill_done;
  trk_idx_t  fill_done_idx;
  logic      victim_done;
  trk_idx_t  victim_done_idx;
  logic      mw_done;
  trk_idx_t  mw_done_idx;
  logic      answered;
  trk_idx_t  answered_idx;
  logic      waiter_free;
  trk_idx_t  waiter_free_idx;

  logic            pool_free;
  pool_idx_t       pool_free_idx;

  mem_ax_t aw_raw;
  mem_ax_t ar_raw;

  ia_tracker #(
    .SetsPerSlice(SetsPerSlice)
  ) u_tracker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cam_valid_i        (cam_valid_i),
    .cam_line_i         (cam_line_i),
    .cam_set_i          (cam_set_i),
    .cam_rsp_o          (cam_rsp_o),
    .trk_free_o         (trk_free_o),
    .busy_o             (trk_busy_o),
    .host_free_o        (trk_host_free_o),
    .alloc_host_i       (alloc_host_i),
    .alloc_valid_i      (alloc_valid_i),
    .alloc_i            (alloc_i),
    .alloc_idx_o        (alloc_idx_o),
    .coal_valid_i       (coal_valid_i),
    .coal_idx_i         (coal_idx_i),
    .coal_waiter_i      (coal_waiter_i),
    .coal_accept_o      (coal_accept_o),
    .inst_valid_o       (inst_valid_o),
    .inst_ready_i       (inst_ready_i),
    .inst_o             (inst_o),
    .inst_done_i        (inst_done_i),
    .inst_done_idx_i    (inst_done_idx_i),
    .release_o          (release_o),
    .release_line_o     (release_line_o),
    .dat_b_valid_o      (dat_b_valid_o),
    .dat_b_ready_i      (dat_b_ready_i),
    .dat_b_req_o        (dat_b_req_o),
    .dat_w_done_i       (dat_w_done_i),
    .dat_w_done_info_i  (dat_w_done_info_i),
    .entry_fill_pool_o  (entry_fill_pool),
    .entry_victim_pool_o(entry_victim_pool),
    .entry_line_o       (entry_line),
    .entry_mw_line_o    (entry_mw_line),
    .waiter_port_o      (waiter_port),
    .waiter_tid_o       (waiter_tid),
    .ar_valid_o         (ar_valid),
    .ar_ready_i         (ar_ready),
    .ar_idx_o           (ar_idx),
    .ar_line_o          (ar_line),
    .mw_valid_o         (mw_valid),
    .mw_ready_i         (mw_ready),
    .mw_idx_o           (mw_idx),
    .mw_line_o          (mw_line),
    .mw_pool_o          (mw_pool),
    .mw_strobed_o       (mw_strobed),
    .job_valid_o        (job_valid),
    .job_ready_i        (job_ready),
    .job_idx_o          (job_idx),
    .job_rsp_o          (job_rsp),
    .job_write_o        (job_write),
    .job_merge_o        (job_merge),
    .job_synth_o        (job_synth),
    .job_full_strb_o    (job_full_strb),
    .job_src_pool_o     (job_src_pool),
    .job_data_pool_o    (job_data_pool),
    .job_set_o          (job_set),
    .job_way_o          (job_way),
    .job_port_o         (job_port),
    .job_tid_o          (job_tid),
    .job_waiters_o      (job_waiters),
    .fill_done_i        (fill_done),
    .fill_done_idx_i    (fill_done_idx),
    .victim_done_i      (victim_done),
    .victim_done_idx_i  (victim_done_idx),
    .mw_done_i          (mw_done),
    .mw_done_idx_i      (mw_done_idx),
    .answered_i         (answered),
    .answered_idx_i     (answered_idx),
    .waiter_free_i      (waiter_free),
    .waiter_free_idx_i  (waiter_free_idx),
    .pool_free_o        (pool_free),
    .pool_free_idx_o    (pool_free_idx)
  );

  ia_mem_if u_mem_if (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .wd_valid_i         (wd_valid_i),
    .wd_ready_o         (wd_ready_o),
    .wd_i               (wd_i),
    .wd_entry_o         (wd_entry_o),
    .pool_cand_valid_o  (pool_cand_valid_o),
    .pool_cand_o        (pool_cand_o),
    .pool_take_i        (pool_take_i),
    .pool_freed_o       (pool_freed_o),
    .pool_free_i        (pool_free),
    .pool_free_idx_i    (pool_free_idx),
    .pool_free_o        (pool_free_o),
    .pool_free_idx_o    (pool_free_idx_o),
    .hb_next_bank_i     (hb_next_bank_i),
    .hb_valid_i         (hb_valid_i),
    .hb_entry_i         (hb_entry_i),
    .hb_half_i          (hb_half_i),
    .hb_poison_i        (hb_poison_i),
    .hb_data_i          (hb_data_i),
    .entry_fill_pool_i  (entry_fill_pool),
    .entry_victim_pool_i(entry_victim_pool),
    .entry_line_i       (entry_line),
    .entry_mw_line_i    (entry_mw_line),
    .waiter_port_i      (waiter_port),
    .waiter_tid_i       (waiter_tid),
    .ar_valid_i         (ar_valid),
    .ar_ready_o         (ar_ready),
    .ar_idx_i           (ar_idx),
    .ar_line_i          (ar_line),
    .mw_valid_i         (mw_valid),
    .mw_ready_o         (mw_ready),
    .mw_idx_i           (mw_idx),
    .mw_line_i          (mw_line),
    .mw_pool_i          (mw_pool),
    .mw_strobed_i       (mw_strobed),
    .job_valid_i        (job_valid),
    .job_ready_o        (job_ready),
    .job_idx_i          (job_idx),
    .job_rsp_i          (job_rsp),
    .job_write_i        (job_write),
    .job_merge_i        (job_merge),
    .job_synth_i        (job_synth),
    .job_full_strb_i    (job_full_strb),
    .job_src_pool_i     (job_src_pool),
    .job_data_pool_i    (job_data_pool),
    .job_set_i          (job_set),
    .job_way_i          (job_way),
    .job_port_i         (job_port),
    .job_tid_i          (job_tid),
    .job_waiters_i      (job_waiters),
    .fill_done_o        (fill_done),
    .fill_done_idx_o    (fill_done_idx),
    .victim_done_o      (victim_done),
    .victim_done_idx_o  (victim_done_idx),
    .mw_done_o          (mw_done),
    .mw_done_idx_o      (mw_done_idx),
    .answered_o         (answered),
    .answered_idx_o     (answered_idx),
    .waiter_free_o      (waiter_free),
    .waiter_free_idx_o  (waiter_free_idx),
    .dat_b_rsp_valid_i  (dat_b_rsp_valid_i),
    .dat_b_rsp_ready_o  (dat_b_rsp_ready_o),
    .dat_b_rsp_i        (dat_b_rsp_i),
    .dat_w_valid_o      (dat_w_valid_o),
    .dat_w_ready_i      (dat_w_ready_i),
    .dat_w_req_o        (dat_w_req_o),
    .rsp_valid_o        (rsp_valid_o),
    .rsp_ready_i        (rsp_ready_i),
    .rsp_o              (rsp_o),
    .mem_aw_valid_o     (mem_aw_valid_o),
    .mem_aw_ready_i     (mem_aw_ready_i),
    .mem_aw_o           (aw_raw),
    .mem_w_valid_o      (mem_w_valid_o),
    .mem_w_ready_i      (mem_w_ready_i),
    .mem_w_o            (mem_w_o),
    .mem_b_valid_i      (mem_b_valid_i),
    .mem_b_ready_o      (mem_b_ready_o),
    .mem_b_i            (mem_b_i),
    .mem_ar_valid_o     (mem_ar_valid_o),
    .mem_ar_ready_i     (mem_ar_ready_i),
    .mem_ar_o           (ar_raw),
    .mem_r_valid_i      (mem_r_valid_i),
    .mem_r_ready_o      (mem_r_ready_o),
    .mem_r_i            (mem_r_i),
    .err_o              (err_o)
  );

  // Address bits above the physical width are driven as zero.
  always_comb begin
    mem_aw_o      = aw_raw;
    mem_aw_o.addr = aw_raw.addr & AddrMask;
    mem_ar_o      = ar_raw;
    mem_ar_o.addr = ar_raw.addr & AddrMask;
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(SliceIdInRange, SliceId < NumSlices)
  `IA_ASSERT_INIT(SetsSupported, SetsPerSlice == FullSetsPerSlice ||
                                 SetsPerSlice == ReducedSetsPerSlice)
  `IA_ASSERT(AllocLineOwned, alloc_valid_i |->
             slice_of(alloc_i.line) == slice_t'(SliceId))
  `IA_ASSERT(AllocSetMatches, alloc_valid_i &&
             (alloc_i.kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc, TrkWriteHit, TrkHostFill}) |->
             set_of(alloc_i.line, SetBits) == alloc_i.set)
  `IA_ASSERT(PoolTakenByAlloc, (pool_take_i != '0) |-> alloc_valid_i)

endmodule
