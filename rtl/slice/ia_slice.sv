// One cache slice: request pipeline, tag and data arrays and the miss path.
module ia_slice
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth      = FullPaWidth
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  output logic                                 init_done_o,

  // client requests and write data
  input  logic                                 req_valid_i,
  output logic                                 req_ready_o,
  input  slice_req_t                           req_i,
  input  logic         [WdLanes-1:0]           wd_valid_i,
  output logic         [WdLanes-1:0]           wd_ready_o,
  input  wd_beat_t     [WdLanes-1:0]           wd_i,
  output pool_idx_t    [WdLanes-1:0]           wd_entry_o,

  // host coherence
  input  logic                                 hreq_valid_i,
  output logic                                 hreq_ready_o,
  input  hreq_msg_t                            hreq_i,
  input  logic                                 hwb_valid_i,
  output logic                                 hwb_ready_o,
  input  hwb_msg_t                             hwb_i,
  input  logic                                 hrsp_valid_i,
  output logic                                 hrsp_ready_o,
  input  hrsp_msg_t                            hrsp_i,
  input  logic                                 hdat_valid_i,
  input  hdat_msg_t                            hdat_i,
  output logic                                 hdat_free_o,
  output logic                                 dbi_valid_o,
  output logic                                 dbi_more_o,
  input  logic                                 dbi_ready_i,
  output dbi_msg_t                             dbi_o,
  output logic                                 drsp_valid_o,
  output logic                                 drsp_more_o,
  input  logic                                 drsp_ready_i,
  output drsp_msg_t                            drsp_o,
  output logic                                 ddat_valid_o,
  output logic                                 ddat_more_o,
  input  logic                                 ddat_ready_i,
  output ddat_msg_t                            ddat_o,
  input  logic [NumAgents-1:0][PartBits-1:0]   agent_part_i,

  // read responses and write acks
  output logic                                 rsp_valid_o,
  input  logic                                 rsp_ready_i,
  output slice_rsp_t                           rsp_o,
  output logic                                 ack_valid_o,
  input  logic                                 ack_ready_i,
  output slice_ack_t                           ack_o,

  // memory
  output logic                                 mem_aw_valid_o,
  input  logic                                 mem_aw_ready_i,
  output mem_ax_t                              mem_aw_o,
  output logic                                 mem_w_valid_o,
  input  logic                                 mem_w_ready_i,
  output mem_w_t                               mem_w_o,
  input  logic                                 mem_b_valid_i,
  output logic                                 mem_b_ready_o,
  input  mem_b_t                               mem_b_i,
  output logic                                 mem_ar_valid_o,
  input  logic                                 mem_ar_ready_i,
  output mem_ax_t                              mem_ar_o,
  input  logic                                 mem_r_valid_i,
  output logic                                 mem_r_ready_o,
  input  mem_r_t                               mem_r_i,

  // configuration and status
  input  slice_cfg_t                           cfg_i,
  input  quota_flags_t                         quota_i,
  output occ_count_t   [NumParts-1:0]          occ_o,
  output logic                                 occ_approx_o,
  output slice_stat_t                          stat_o,
  output logic                                 maint_done_o,
  output err_event_t   [SliceErrSources-1:0]   err_o
);

  `include "ia_assert.svh"

  localparam int unsigned ErrTag  = 0;
  localparam int unsigned ErrData = 1;
  localparam int unsigned ErrMem  = 2;
  localparam int unsigned ErrHost = 3;

  // TAG ARRAY
  logic               tag_init_done;
  logic               tag_rd_valid;
  set_t               tag_rd_set;
  logic               tag_rd_stall;
  tag_code_row_t      tag_rd_row;
  tag_row_t           tag_rd_fixed;
  logic [NumWays-1:0] tag_rd_corr;
  logic [NumWays-1:0] tag_rd_uncorr;
  logic               tag_wr_valid;
  set_t               tag_wr_set;
  tag_row_t           tag_wr_row;

  ia_tag_array #(
    .SetsPerSlice(SetsPerSlice)
  ) u_tag_array (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_o(tag_init_done),
    .rd_valid_i (tag_rd_valid),
    .rd_set_i   (tag_rd_set),
    .rd_stall_o (tag_rd_stall),
    .rd_row_o   (tag_rd_row),
    .rd_fixed_o (tag_rd_fixed),
    .rd_corr_o  (tag_rd_corr),
    .rd_uncorr_o(tag_rd_uncorr),
    .wr_valid_i (tag_wr_valid),
    .wr_set_i   (tag_wr_set),
    .wr_row_i   (tag_wr_row)
  );

  // DATA ARRAY
  logic         dat_a_valid;
  logic         dat_a_hint;
  logic         dat_a_ready;
  dat_rd_req_t  dat_a_req;
  logic         dat_a_rsp_valid;
  dat_rd_rsp_t  dat_a_rsp;
  logic         dat_b_valid;
  logic         dat_b_ready;
  dat_rd_req_t  dat_b_req;
  logic         dat_b_rsp_valid;
  logic         dat_b_rsp_ready;
  dat_rd_rsp_t  dat_b_rsp;
  logic         dat_w_valid;
  logic         dat_w_ready;
  dat_wr_req_t  dat_w_req;
  logic         dat_w_done;
  dat_wr_done_t dat_w_done_info;

  ia_data_array #(
    .SetsPerSlice(SetsPerSlice)
  ) u_data_array (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .a_valid_i    (dat_a_valid),
    .a_hint_i     (dat_a_hint),
    .a_ready_o    (dat_a_ready),
    .a_req_i      (dat_a_req),
    .a_rsp_valid_o(dat_a_rsp_valid),
    .a_rsp_o      (dat_a_rsp),
    .b_valid_i    (dat_b_valid),
    .b_ready_o    (dat_b_ready),
    .b_req_i      (dat_b_req),
    .b_rsp_valid_o(dat_b_rsp_valid),
    .b_rsp_ready_i(dat_b_rsp_ready),
    .b_rsp_o      (dat_b_rsp),
    .w_valid_i    (dat_w_valid),
    .w_ready_o    (dat_w_ready),
    .w_req_i      (dat_w_req),
    .w_done_o     (dat_w_done),
    .w_done_info_o(dat_w_done_info),
    .err_o        (err_o[ErrData])
  );

  // MISS PATH
  logic                 cam_valid;
  la_t                  cam_line;
  set_t                 cam_set;
  trk_cam_rsp_t         cam_rsp;
  logic [TrackerBits:0] trk_free;
  logic [TrackerEntries-1:0] trk_busy;
  logic                 trk_host_free;
  logic                 alloc_host;
  logic [PoolFreePorts-1:0]           pool_free;
  pool_idx_t [PoolFreePorts-1:0]      pool_free_idx;
  logic [PoolBanks-1:0] hb_next_bank;
  logic                 hb_valid;
  pool_idx_t            hb_entry;
  logic                 hb_half;
  logic                 hb_poison;
  logic [BeatBits-1:0]  hb_data;
  logic                 alloc_valid;
  trk_alloc_t           alloc;
  trk_idx_t             alloc_idx;
  logic                 coal_valid;
  trk_idx_t             coal_idx;
  trk_waiter_t          coal_waiter;
  logic                 coal_accept;
  logic      [1:0]      pool_cand_valid;
  pool_idx_t [1:0]      pool_cand;
  logic      [1:0]      pool_take;
  logic                 inst_valid;
  logic                 inst_ready;
  trk_install_t         inst;
  logic                 inst_done;
  trk_idx_t             inst_done_idx;
  logic                 release_event;
  la_t                  release_line;
  logic                 pool_freed;
  logic                 miss_rsp_valid;
  logic                 miss_rsp_ready;
  slice_rsp_t           miss_rsp;
  logic [WdLanes-1:0]   lane_ready;

  // Client write data waits until the tag array is initialized, like requests.
  logic [WdLanes-1:0] lane_valid;

  assign lane_valid = tag_init_done ? wd_valid_i : '0;
  assign wd_ready_o = tag_init_done ? lane_ready : '0;

  ia_miss_path #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_miss_path (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .wd_valid_i       (lane_valid),
    .wd_ready_o       (lane_ready),
    .wd_i             (wd_i),
    .wd_entry_o       (wd_entry_o),
    .cam_valid_i      (cam_valid),
    .cam_line_i       (cam_line),
    .cam_set_i        (cam_set),
    .cam_rsp_o        (cam_rsp),
    .trk_free_o       (trk_free),
    .trk_busy_o       (trk_busy),
    .trk_host_free_o  (trk_host_free),
    .alloc_host_i     (alloc_host),
    .alloc_valid_i    (alloc_valid),
    .alloc_i          (alloc),
    .alloc_idx_o      (alloc_idx),
    .coal_valid_i     (coal_valid),
    .coal_idx_i       (coal_idx),
    .coal_waiter_i    (coal_waiter),
    .coal_accept_o    (coal_accept),
    .pool_cand_valid_o(pool_cand_valid),
    .pool_cand_o      (pool_cand),
    .pool_take_i      (pool_take),
    .inst_valid_o     (inst_valid),
    .inst_ready_i     (inst_ready),
    .inst_o           (inst),
    .inst_done_i      (inst_done),
    .inst_done_idx_i  (inst_done_idx),
    .release_o        (release_event),
    .release_line_o   (release_line),
    .pool_freed_o     (pool_freed),
    .pool_free_o      (pool_free),
    .pool_free_idx_o  (pool_free_idx),
    .hb_next_bank_i   (hb_next_bank),
    .hb_valid_i       (hb_valid),
    .hb_entry_i       (hb_entry),
    .hb_half_i        (hb_half),
    .hb_poison_i      (hb_poison),
    .hb_data_i        (hb_data),
    .dat_b_valid_o    (dat_b_valid),
    .dat_b_ready_i    (dat_b_ready),
    .dat_b_req_o      (dat_b_req),
    .dat_b_rsp_valid_i(dat_b_rsp_valid),
    .dat_b_rsp_ready_o(dat_b_rsp_ready),
    .dat_b_rsp_i      (dat_b_rsp),
    .dat_w_valid_o    (dat_w_valid),
    .dat_w_ready_i    (dat_w_ready),
    .dat_w_req_o      (dat_w_req),
    .dat_w_done_i     (dat_w_done),
    .dat_w_done_info_i(dat_w_done_info),
    .rsp_valid_o      (miss_rsp_valid),
    .rsp_ready_i      (miss_rsp_ready),
    .rsp_o            (miss_rsp),
    .mem_aw_valid_o   (mem_aw_valid_o),
    .mem_aw_ready_i   (mem_aw_ready_i),
    .mem_aw_o         (mem_aw_o),
    .mem_w_valid_o    (mem_w_valid_o),
    .mem_w_ready_i    (mem_w_ready_i),
    .mem_w_o          (mem_w_o),
    .mem_b_valid_i    (mem_b_valid_i),
    .mem_b_ready_o    (mem_b_ready_o),
    .mem_b_i          (mem_b_i),
    .mem_ar_valid_o   (mem_ar_valid_o),
    .mem_ar_ready_i   (mem_ar_ready_i),
    .mem_ar_o         (mem_ar_o),
    .mem_r_valid_i    (mem_r_valid_i),
    .mem_r_ready_o    (mem_r_ready_o),
    .mem_r_i          (mem_r_i),
    .err_o            (err_o[ErrMem])
  );

  // REQUEST PIPELINE
  ia_slice_pipe #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_pipe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_i            (req_i),
    .hreq_valid_i     (hreq_valid_i),
    .hreq_ready_o     (hreq_ready_o),
    .hreq_i           (hreq_i),
    .hwb_valid_i      (hwb_valid_i),
    .hwb_ready_o      (hwb_ready_o),
    .hwb_i            (hwb_i),
    .hrsp_valid_i     (hrsp_valid_i),
    .hrsp_ready_o     (hrsp_ready_o),
    .hrsp_i           (hrsp_i),
    .hdat_valid_i     (hdat_valid_i),
    .hdat_i           (hdat_i),
    .hdat_free_o      (hdat_free_o),
    .dbi_valid_o      (dbi_valid_o),
    .dbi_more_o       (dbi_more_o),
    .dbi_ready_i      (dbi_ready_i),
    .dbi_o            (dbi_o),
    .drsp_valid_o     (drsp_valid_o),
    .drsp_more_o      (drsp_more_o),
    .drsp_ready_i     (drsp_ready_i),
    .drsp_o           (drsp_o),
    .ddat_valid_o     (ddat_valid_o),
    .ddat_more_o      (ddat_more_o),
    .ddat_ready_i     (ddat_ready_i),
    .ddat_o           (ddat_o),
    .agent_part_i     (agent_part_i),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_o            (rsp_o),
    .ack_valid_o      (ack_valid_o),
    .ack_ready_i      (ack_ready_i),
    .ack_o            (ack_o),
    .tag_init_done_i  (tag_init_done),
    .tag_rd_valid_o   (tag_rd_valid),
    .tag_rd_set_o     (tag_rd_set),
    .tag_rd_stall_i   (tag_rd_stall),
    .tag_rd_row_i     (tag_rd_row),
    .tag_rd_fixed_i   (tag_rd_fixed),
    .tag_rd_corr_i    (tag_rd_corr),
    .tag_rd_uncorr_i  (tag_rd_uncorr),
    .tag_wr_valid_o   (tag_wr_valid),
    .tag_wr_set_o     (tag_wr_set),
    .tag_wr_row_o     (tag_wr_row),
    .dat_a_valid_o    (dat_a_valid),
    .dat_a_hint_o     (dat_a_hint),
    .dat_a_ready_i    (dat_a_ready),
    .dat_a_req_o      (dat_a_req),
    .dat_a_rsp_valid_i(dat_a_rsp_valid),
    .dat_a_rsp_i      (dat_a_rsp),
    .cam_valid_o      (cam_valid),
    .cam_line_o       (cam_line),
    .cam_set_o        (cam_set),
    .cam_rsp_i        (cam_rsp),
    .trk_free_i       (trk_free),
    .trk_busy_i       (trk_busy),
    .trk_host_free_i  (trk_host_free),
    .alloc_host_o     (alloc_host),
    .alloc_valid_o    (alloc_valid),
    .alloc_o          (alloc),
    .alloc_idx_i      (alloc_idx),
    .coal_valid_o     (coal_valid),
    .coal_idx_o       (coal_idx),
    .coal_waiter_o    (coal_waiter),
    .coal_accept_i    (coal_accept),
    .pool_cand_valid_i(pool_cand_valid),
    .pool_cand_i      (pool_cand),
    .pool_take_o      (pool_take),
    .inst_valid_i     (inst_valid),
    .inst_ready_o     (inst_ready),
    .inst_i           (inst),
    .inst_done_o      (inst_done),
    .inst_done_idx_o  (inst_done_idx),
    .release_i        (release_event),
    .release_line_i   (release_line),
    .pool_freed_i     (pool_freed),
    .pool_free_i      (pool_free),
    .pool_free_idx_i  (pool_free_idx),
    .hb_next_bank_o   (hb_next_bank),
    .hb_valid_o       (hb_valid),
    .hb_entry_o       (hb_entry),
    .hb_half_o        (hb_half),
    .hb_poison_o      (hb_poison),
    .hb_data_o        (hb_data),
    .miss_rsp_valid_i (miss_rsp_valid),
    .miss_rsp_ready_o (miss_rsp_ready),
    .miss_rsp_i       (miss_rsp),
    .cfg_i            (cfg_i),
    .quota_i          (quota_i),
    .occ_o            (occ_o),
    .occ_approx_o     (occ_approx_o),
    .stat_o           (stat_o),
    .maint_done_o     (maint_done_o),
    .err_o            (err_o[ErrTag]),
    .err_host_o       (err_o[ErrHost])
  );

  assign init_done_o = tag_init_done;


  // ASSERTIONS
  `IA_ASSERT(NoRequestBeforeInit, !init_done_o |-> !req_ready_o && (wd_ready_o == '0))
  `IA_ASSERT_HANDSHAKE(RspHandshake, rsp_valid_o, rsp_ready_i, rsp_o)
  `IA_ASSERT_KNOWN(InitDoneKnown, init_done_o)
  // the hit and miss count of a host request relies on it
  `IA_ASSERT_HANDSHAKE(HostRequestHeld, hreq_valid_i, hreq_ready_o, hreq_i)

endmodule
