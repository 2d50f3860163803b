// Layout trial block: the whole cache with one 256 KiB slice placed and the other three left out.
module ia_llc_pnr_top
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned SetsPerSlice = ReducedSetsPerSlice,
  parameter int unsigned PaWidth      = ReducedPaWidth
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // CLIENT PORTS
  input  logic         [NumPorts-1:0]         cl_aw_valid_i,
  output logic         [NumPorts-1:0]         cl_aw_ready_o,
  input  axi_ax_t      [NumPorts-1:0]         cl_aw_i,
  input  logic         [NumPorts-1:0]         cl_w_valid_i,
  output logic         [NumPorts-1:0]         cl_w_ready_o,
  input  axi_w_t       [NumPorts-1:0]         cl_w_i,
  output logic         [NumPorts-1:0]         cl_b_valid_o,
  input  logic         [NumPorts-1:0]         cl_b_ready_i,
  output axi_b_t       [NumPorts-1:0]         cl_b_o,
  input  logic         [NumPorts-1:0]         cl_ar_valid_i,
  output logic         [NumPorts-1:0]         cl_ar_ready_o,
  input  axi_ax_t      [NumPorts-1:0]         cl_ar_i,
  output logic         [NumPorts-1:0]         cl_r_valid_o,
  input  logic         [NumPorts-1:0]         cl_r_ready_i,
  output axi_r_t       [NumPorts-1:0]         cl_r_o,

  // HOST PORT
  input  logic                                host_link_ready_i,
  output logic                                host_link_ready_o,
  input  logic                                hreq_valid_i,
  input  hreq_msg_t                           hreq_i,
  output logic                                hreq_credit_o,
  input  logic                                hwb_valid_i,
  input  hwb_msg_t                            hwb_i,
  output logic                                hwb_credit_o,
  input  logic                                hrsp_valid_i,
  input  hrsp_msg_t                           hrsp_i,
  output logic                                hrsp_credit_o,
  input  logic                                hdat_valid_i,
  input  hdat_msg_t                           hdat_i,
  output logic                                hdat_credit_o,
  output logic                                dbi_valid_o,
  output dbi_msg_t                            dbi_o,
  input  logic                                dbi_credit_i,
  output logic                                drsp_valid_o,
  output drsp_msg_t                           drsp_o,
  input  logic                                drsp_credit_i,
  output logic                                ddat_valid_o,
  output ddat_msg_t                           ddat_o,
  input  logic                                ddat_credit_i,

  // MEMORY PORT OF THE PLACED SLICE
  output logic                                mem_aw_valid_o,
  input  logic                                mem_aw_ready_i,
  output mem_ax_t                             mem_aw_o,
  output logic                                mem_w_valid_o,
  input  logic                                mem_w_ready_i,
  output mem_w_t                              mem_w_o,
  input  logic                                mem_b_valid_i,
  output logic                                mem_b_ready_o,
  input  mem_b_t                              mem_b_i,
  output logic                                mem_ar_valid_o,
  input  logic                                mem_ar_ready_i,
  output mem_ax_t                             mem_ar_o,
  input  logic                                mem_r_valid_i,
  output logic                                mem_r_ready_o,
  input  mem_r_t                              mem_r_i,

  // APB
  input  logic                                apb_psel_i,
  input  logic                                apb_penable_i,
  input  logic                                apb_pwrite_i,
  input  logic         [15:0]                 apb_paddr_i,
  input  logic         [31:0]                 apb_pwdata_i,
  input  logic         [3:0]                  apb_pstrb_i,
  input  logic         [2:0]                  apb_pprot_i,
  output logic                                apb_pready_o,
  output logic         [31:0]                 apb_prdata_o,
  output logic                                apb_pslverr_o,

  output logic                                irq_o
);

  `include "ia_assert.svh"

  localparam int unsigned PlacedSlice = 0;

  // RESET
  logic rst_n;

  ia_rst_sync u_rst_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(1'b0),
    .rst_no     (rst_n)
  );

  // INTERCONNECT
  logic         [NumSlices-1:0]              slice_init_done;
  logic                                      init_done;

  logic         [NumSlices-1:0]              sl_req_valid;
  logic         [NumSlices-1:0]              sl_req_ready;
  slice_req_t   [NumSlices-1:0]              sl_req;
  logic         [NumSlices-1:0][WdLanes-1:0] sl_wd_valid;
  logic         [NumSlices-1:0][WdLanes-1:0] sl_wd_ready;
  wd_beat_t     [NumSlices-1:0][WdLanes-1:0] sl_wd;
  pool_idx_t    [NumSlices-1:0][WdLanes-1:0] sl_wd_entry;
  logic         [NumSlices-1:0]              sl_rsp_valid;
  logic         [NumSlices-1:0]              sl_rsp_ready;
  slice_rsp_t   [NumSlices-1:0]              sl_rsp;
  logic         [NumSlices-1:0]              sl_ack_valid;
  logic         [NumSlices-1:0]              sl_ack_ready;
  slice_ack_t   [NumSlices-1:0]              sl_ack;

  logic         [NumQueues-1:0][PartBits-1:0] part_table;
  logic         [NumAgents-1:0][PartBits-1:0] agent_part;
  slice_cfg_t                                 slice_cfg;
  quota_flags_t                               quota;
  quota_t       [NumParts-1:0]                quota_min;
  quota_t       [NumParts-1:0]                quota_max;
  slice_stat_t  [NumSlices-1:0]               slice_stat;
  logic         [NumSlices-1:0]               slice_maint_done;
  occ_count_t   [NumSlices-1:0][NumParts-1:0] occ;
  logic         [NumSlices-1:0]               occ_approx;
  err_event_t   [NumSlices-1:0][SliceErrSources-1:0] slice_err;
  err_event_t                                 host_err;

  assign init_done = &slice_init_done;

  // CLIENT FRONT END
  err_event_t fe_err;

  ia_fe #(
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_fe (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_i   (init_done),
    .part_table_i  (part_table),
    .cl_aw_valid_i (cl_aw_valid_i),
    .cl_aw_ready_o (cl_aw_ready_o),
    .cl_aw_i       (cl_aw_i),
    .cl_w_valid_i  (cl_w_valid_i),
    .cl_w_ready_o  (cl_w_ready_o),
    .cl_w_i        (cl_w_i),
    .cl_b_valid_o  (cl_b_valid_o),
    .cl_b_ready_i  (cl_b_ready_i),
    .cl_b_o        (cl_b_o),
    .cl_ar_valid_i (cl_ar_valid_i),
    .cl_ar_ready_o (cl_ar_ready_o),
    .cl_ar_i       (cl_ar_i),
    .cl_r_valid_o  (cl_r_valid_o),
    .cl_r_ready_i  (cl_r_ready_i),
    .cl_r_o        (cl_r_o),
    .sl_req_valid_o(sl_req_valid),
    .sl_req_ready_i(sl_req_ready),
    .sl_req_o      (sl_req),
    .sl_wd_valid_o (sl_wd_valid),
    .sl_wd_ready_i (sl_wd_ready),
    .sl_wd_o       (sl_wd),
    .sl_wd_entry_i (sl_wd_entry),
    .sl_rsp_valid_i(sl_rsp_valid),
    .sl_rsp_ready_o(sl_rsp_ready),
    .sl_rsp_i      (sl_rsp),
    .sl_ack_valid_i(sl_ack_valid),
    .sl_ack_ready_o(sl_ack_ready),
    .sl_ack_i      (sl_ack),
    .err_o         (fe_err)
  );

  // SLICE HOST CHANNELS
  logic        [NumSlices-1:0] sl_hreq_valid;
  hreq_msg_t   [NumSlices-1:0] sl_hreq;
  logic        [NumSlices-1:0] sl_hreq_ready;
  logic        [NumSlices-1:0] sl_hwb_valid;
  hwb_msg_t    [NumSlices-1:0] sl_hwb;
  logic        [NumSlices-1:0] sl_hwb_ready;
  logic        [NumSlices-1:0] sl_hrsp_valid;
  hrsp_msg_t   [NumSlices-1:0] sl_hrsp;
  logic        [NumSlices-1:0] sl_hrsp_ready;
  logic        [NumSlices-1:0] sl_hdat_valid;
  hdat_msg_t                   sl_hdat;
  logic        [NumSlices-1:0] sl_hdat_free;
  logic        [NumSlices-1:0] sl_dbi_valid;
  logic        [NumSlices-1:0] sl_dbi_more;
  logic        [NumSlices-1:0] sl_dbi_ready;
  dbi_msg_t    [NumSlices-1:0] sl_dbi;
  logic        [NumSlices-1:0] sl_drsp_valid;
  logic        [NumSlices-1:0] sl_drsp_more;
  logic        [NumSlices-1:0] sl_drsp_ready;
  drsp_msg_t   [NumSlices-1:0] sl_drsp;
  logic        [NumSlices-1:0] sl_ddat_valid;
  logic        [NumSlices-1:0] sl_ddat_more;
  logic        [NumSlices-1:0] sl_ddat_ready;
  ddat_msg_t   [NumSlices-1:0] sl_ddat;
  logic                        host_link_up;

  // PLACED SLICE
  ia_slice #(
    .SliceId     (PlacedSlice),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_slice (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_o   (slice_init_done[PlacedSlice]),
    .req_valid_i   (sl_req_valid[PlacedSlice]),
    .req_ready_o   (sl_req_ready[PlacedSlice]),
    .req_i         (sl_req[PlacedSlice]),
    .wd_valid_i    (sl_wd_valid[PlacedSlice]),
    .wd_ready_o    (sl_wd_ready[PlacedSlice]),
    .wd_i          (sl_wd[PlacedSlice]),
    .wd_entry_o    (sl_wd_entry[PlacedSlice]),
    .rsp_valid_o   (sl_rsp_valid[PlacedSlice]),
    .rsp_ready_i   (sl_rsp_ready[PlacedSlice]),
    .rsp_o         (sl_rsp[PlacedSlice]),
    .ack_valid_o   (sl_ack_valid[PlacedSlice]),
    .ack_ready_i   (sl_ack_ready[PlacedSlice]),
    .ack_o         (sl_ack[PlacedSlice]),
    .hreq_valid_i  (sl_hreq_valid[PlacedSlice]),
    .hreq_ready_o  (sl_hreq_ready[PlacedSlice]),
    .hreq_i        (sl_hreq[PlacedSlice]),
    .hwb_valid_i   (sl_hwb_valid[PlacedSlice]),
    .hwb_ready_o   (sl_hwb_ready[PlacedSlice]),
    .hwb_i         (sl_hwb[PlacedSlice]),
    .hrsp_valid_i  (sl_hrsp_valid[PlacedSlice]),
    .hrsp_ready_o  (sl_hrsp_ready[PlacedSlice]),
    .hrsp_i        (sl_hrsp[PlacedSlice]),
    .hdat_valid_i  (sl_hdat_valid[PlacedSlice]),
    .hdat_i        (sl_hdat),
    .hdat_free_o   (sl_hdat_free[PlacedSlice]),
    .dbi_valid_o   (sl_dbi_valid[PlacedSlice]),
    .dbi_more_o    (sl_dbi_more[PlacedSlice]),
    .dbi_ready_i   (sl_dbi_ready[PlacedSlice]),
    .dbi_o         (sl_dbi[PlacedSlice]),
    .drsp_valid_o  (sl_drsp_valid[PlacedSlice]),
    .drsp_more_o   (sl_drsp_more[PlacedSlice]),
    .drsp_ready_i  (sl_drsp_ready[PlacedSlice]),
    .drsp_o        (sl_drsp[PlacedSlice]),
    .ddat_valid_o  (sl_ddat_valid[PlacedSlice]),
    .ddat_more_o   (sl_ddat_more[PlacedSlice]),
    .ddat_ready_i  (sl_ddat_ready[PlacedSlice]),
    .ddat_o        (sl_ddat[PlacedSlice]),
    .agent_part_i  (agent_part),
    .mem_aw_valid_o(mem_aw_valid_o),
    .mem_aw_ready_i(mem_aw_ready_i),
    .mem_aw_o      (mem_aw_o),
    .mem_w_valid_o (mem_w_valid_o),
    .mem_w_ready_i (mem_w_ready_i),
    .mem_w_o       (mem_w_o),
    .mem_b_valid_i (mem_b_valid_i),
    .mem_b_ready_o (mem_b_ready_o),
    .mem_b_i       (mem_b_i),
    .mem_ar_valid_o(mem_ar_valid_o),
    .mem_ar_ready_i(mem_ar_ready_i),
    .mem_ar_o      (mem_ar_o),
    .mem_r_valid_i (mem_r_valid_i),
    .mem_r_ready_o (mem_r_ready_o),
    .mem_r_i       (mem_r_i),
    .cfg_i         (slice_cfg),
    .quota_i       (quota),
    .occ_o         (occ[PlacedSlice]),
    .occ_approx_o  (occ_approx[PlacedSlice]),
    .stat_o        (slice_stat[PlacedSlice]),
    .maint_done_o  (slice_maint_done[PlacedSlice]),
    .err_o         (slice_err[PlacedSlice])
  );

  // SLICES LEFT OUT
  // They hold no line and never take a request, so traffic mapped to them
  // stalls at its port. They report reset and maintenance done with the
  // placed slice, so the configuration unit's operations finish.
  //
  // Their other outputs come from a register that holds zero, not from tie
  // cells. A tie would reach thousands of pins inside a unit through its
  // port, and a layout that keeps the units' ports neither splits such a
  // tie nor buffers it, so global routing could not carry the net.
  logic absent_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      absent_q <= 1'b0;
    end else begin
      absent_q <= 1'b0;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : gen_idle
    if (s != PlacedSlice) begin : gen_tie
      assign slice_init_done[s]  = slice_init_done[PlacedSlice];
      assign slice_maint_done[s] = slice_maint_done[PlacedSlice];
      assign sl_req_ready[s]     = absent_q;
      assign sl_wd_ready[s]      = {WdLanes{absent_q}};
      assign sl_wd_entry[s]      = {$bits(sl_wd_entry[s]){absent_q}};
      assign sl_rsp_valid[s]     = absent_q;
      assign sl_rsp[s]           = {$bits(slice_rsp_t){absent_q}};
      assign sl_ack_valid[s]     = absent_q;
      assign sl_ack[s]           = {$bits(slice_ack_t){absent_q}};
      assign sl_hreq_ready[s]    = absent_q;
      assign sl_hwb_ready[s]     = absent_q;
      assign sl_hrsp_ready[s]    = absent_q;
      assign sl_hdat_free[s]     = absent_q;
      assign sl_dbi_valid[s]     = absent_q;
      assign sl_dbi_more[s]      = absent_q;
      assign sl_dbi[s]           = {$bits(dbi_msg_t){absent_q}};
      assign sl_drsp_valid[s]    = absent_q;
      assign sl_drsp_more[s]     = absent_q;
      assign sl_drsp[s]          = {$bits(drsp_msg_t){absent_q}};
      assign sl_ddat_valid[s]    = absent_q;
      assign sl_ddat_more[s]     = absent_q;
      assign sl_ddat[s]          = {$bits(ddat_msg_t){absent_q}};
      assign occ[s]              = {$bits(occ[s]){absent_q}};
      assign occ_approx[s]       = absent_q;
      assign slice_stat[s]       = {$bits(slice_stat_t){absent_q}};
      assign slice_err[s]        = {$bits(slice_err[s]){absent_q}};
    end
  end

  logic unused_idle_slices;
  always_comb begin
    unused_idle_slices = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (s != PlacedSlice) begin
        unused_idle_slices ^= ^{sl_req_valid[s], sl_req[s], sl_wd_valid[s], sl_wd[s],
                                sl_rsp_ready[s], sl_ack_ready[s], sl_hreq_valid[s], sl_hreq[s],
                                sl_hwb_valid[s], sl_hwb[s], sl_hrsp_valid[s], sl_hrsp[s],
                                sl_hdat_valid[s], sl_dbi_ready[s], sl_drsp_ready[s],
                                sl_ddat_ready[s]};
      end
    end
  end

  // HOST PORT
  ia_host_port #(
    .PaWidth(PaWidth)
  ) u_host (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .init_done_i      (init_done),
    .host_link_ready_i(host_link_ready_i),
    .host_link_ready_o(host_link_ready_o),
    .hreq_valid_i     (hreq_valid_i),
    .hreq_i           (hreq_i),
    .hreq_credit_o    (hreq_credit_o),
    .hwb_valid_i      (hwb_valid_i),
    .hwb_i            (hwb_i),
    .hwb_credit_o     (hwb_credit_o),
    .hrsp_valid_i     (hrsp_valid_i),
    .hrsp_i           (hrsp_i),
    .hrsp_credit_o    (hrsp_credit_o),
    .hdat_valid_i     (hdat_valid_i),
    .hdat_i           (hdat_i),
    .hdat_credit_o    (hdat_credit_o),
    .dbi_valid_o      (dbi_valid_o),
    .dbi_o            (dbi_o),
    .dbi_credit_i     (dbi_credit_i),
    .drsp_valid_o     (drsp_valid_o),
    .drsp_o           (drsp_o),
    .drsp_credit_i    (drsp_credit_i),
    .ddat_valid_o     (ddat_valid_o),
    .ddat_o           (ddat_o),
    .ddat_credit_i    (ddat_credit_i),
    .sl_hreq_valid_o  (sl_hreq_valid),
    .sl_hreq_ready_i  (sl_hreq_ready),
    .sl_hreq_o        (sl_hreq),
    .sl_hwb_valid_o   (sl_hwb_valid),
    .sl_hwb_ready_i   (sl_hwb_ready),
    .sl_hwb_o         (sl_hwb),
    .sl_hrsp_valid_o  (sl_hrsp_valid),
    .sl_hrsp_ready_i  (sl_hrsp_ready),
    .sl_hrsp_o        (sl_hrsp),
    .sl_hdat_valid_o  (sl_hdat_valid),
    .sl_hdat_o        (sl_hdat),
    .sl_hdat_free_i   (sl_hdat_free),
    .sl_dbi_valid_i   (sl_dbi_valid),
    .sl_dbi_more_i    (sl_dbi_more),
    .sl_dbi_ready_o   (sl_dbi_ready),
    .sl_dbi_i         (sl_dbi),
    .sl_drsp_valid_i  (sl_drsp_valid),
    .sl_drsp_more_i   (sl_drsp_more),
    .sl_drsp_ready_o  (sl_drsp_ready),
    .sl_drsp_i        (sl_drsp),
    .sl_ddat_valid_i  (sl_ddat_valid),
    .sl_ddat_more_i   (sl_ddat_more),
    .sl_ddat_ready_o  (sl_ddat_ready),
    .sl_ddat_i        (sl_ddat),
    .link_up_o        (host_link_up),
    .err_o            (host_err)
  );

  // CONFIGURATION
  ia_cfg #(
    .PaWidth(PaWidth)
  ) u_cfg (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_pprot_i  (apb_pprot_i),
    .apb_pready_o (apb_pready_o),
    .apb_prdata_o (apb_prdata_o),
    .apb_pslverr_o(apb_pslverr_o),
    .init_done_i  (slice_init_done),
    .part_table_o (part_table),
    .agent_part_o (agent_part),
    .slice_cfg_o  (slice_cfg),
    .quota_min_o  (quota_min),
    .quota_max_o  (quota_max),
    .occ_i        (occ),
    .occ_approx_i (occ_approx),
    .err_i        (slice_err),
    .stat_i       (slice_stat),
    .maint_done_i (slice_maint_done),
    .err_host_i   (host_err),
    .err_fe_i     (fe_err),
    .irq_o        (irq_o)
  );

  // QUOTAS
  ia_quota u_quota (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .occ_i       (occ),
    .occ_approx_i(occ_approx),
    .quota_min_i (quota_min),
    .quota_max_i (quota_max),
    .flags_o     (quota)
  );

  logic unused_link_up;
  assign unused_link_up = host_link_up;

  `IA_ASSERT(NoClientAcceptBeforeInit, !init_done |-> (cl_aw_ready_o == '0) &&
                                                      (cl_ar_ready_o == '0) &&
                                                      (cl_w_ready_o == '0), clk_i, rst_n)
  `IA_ASSERT(AbsentSlicesIdle, !absent_q, clk_i, rst_n)
  `IA_ASSERT(MemoryIdleBeforeInit, !init_done |-> !mem_aw_valid_o && !mem_ar_valid_o, clk_i,
             rst_n)

endmodule
