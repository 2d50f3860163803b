// Layout trial block: the client front end with one 256 KiB slice, the other slice ports idle.
module ia_llc_pnr_top
  import ia_llc_pkg::*;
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

  // MEMORY PORT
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

  // CONFIGURATION AND STATUS
  input  logic         [NumQueues-1:0][PartBits-1:0] part_table_i,
  input  slice_cfg_t                          slice_cfg_i,
  input  quota_flags_t                        quota_i,
  output logic                                init_done_o,
  output occ_count_t   [NumParts-1:0]         occ_o,
  output logic                                occ_approx_o,
  output err_event_t   [SliceErrSources-1:0]  err_o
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

  assign init_done_o = init_done;

  // CONFIGURATION REGISTERS
  // In the full block the queue table and slice settings leave the
  // configuration unit from registers, and the quota flags leave the quota
  // unit from its only register stage. The trial block keeps those launching
  // registers, so their paths into the front end and the slice are timed
  // from a flop as in the chip, not from a port given a quarter period.
  logic         [NumQueues-1:0][PartBits-1:0] part_table_q;
  slice_cfg_t                                 slice_cfg_q;
  quota_flags_t                               quota_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      part_table_q <= '0;
      slice_cfg_q  <= '0;
      quota_q      <= '0;
    end else begin
      part_table_q <= part_table_i;
      slice_cfg_q  <= slice_cfg_i;
      quota_q      <= quota_i;
    end
  end

  // CLIENT FRONT END
  err_event_t fe_err;

  ia_fe #(
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_fe (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_i   (init_done),
    .part_table_i  (part_table_q),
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

  // PLACED SLICE
  ia_slice #(
    .SliceId     (PlacedSlice),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_slice (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_o   (init_done),
    .req_valid_i   (sl_req_valid[PlacedSlice]),
    .req_ready_o   (sl_req_ready[PlacedSlice]),
    .req_i         (sl_req[PlacedSlice]),
    .hreq_valid_i  (1'b0),
    .hreq_ready_o  (),
    .hreq_i        ('0),
    .hwb_valid_i   (1'b0),
    .hwb_ready_o   (),
    .hwb_i         ('0),
    .hrsp_valid_i  (1'b0),
    .hrsp_ready_o  (),
    .hrsp_i        ('0),
    .hdat_valid_i  (1'b0),
    .hdat_i        ('0),
    .hdat_free_o   (),
    .dbi_valid_o   (),
    .dbi_more_o    (),
    .dbi_ready_i   (1'b0),
    .dbi_o         (),
    .drsp_valid_o  (),
    .drsp_more_o   (),
    .drsp_ready_i  (1'b0),
    .drsp_o        (),
    .ddat_valid_o  (),
    .ddat_more_o   (),
    .ddat_ready_i  (1'b0),
    .ddat_o        (),
    .agent_part_i  ('0),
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
    .cfg_i         (slice_cfg_q),
    .quota_i       (quota_q),
    .occ_o         (occ_o),
    .occ_approx_o  (occ_approx_o),
    .stat_o        (),
    .maint_done_o  (),
    .err_o         (err_o)
  );

  // IDLE SLICE PORTS
  // The other slices never take a request or write beat and never answer, so
  // traffic mapped to them stalls in the front end.
  for (genvar s = 0; s < NumSlices; s++) begin : gen_idle
    if (s != PlacedSlice) begin : gen_tie
      assign sl_req_ready[s] = 1'b0;
      assign sl_wd_ready[s]  = '0;
      assign sl_wd_entry[s]  = '0;
      assign sl_rsp_valid[s] = 1'b0;
      assign sl_rsp[s]       = '0;
      assign sl_ack_valid[s] = 1'b0;
      assign sl_ack[s]       = '0;
    end
  end

  logic unused_idle_slices;
  always_comb begin
    unused_idle_slices = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (s != PlacedSlice) begin
        unused_idle_slices ^= ^{sl_req_valid[s], sl_req[s], sl_wd_valid[s], sl_wd[s],
                                sl_rsp_ready[s], sl_ack_ready[s]};
      end
    end
  end

  `IA_ASSERT(NoClientAcceptBeforeInit, !init_done |-> (cl_aw_ready_o == '0) &&
                                                      (cl_ar_ready_o == '0) &&
                                                      (cl_w_ready_o == '0), clk_i, rst_n)
  `IA_ASSERT(MemoryIdleBeforeInit, !init_done |-> !mem_aw_valid_o && !mem_ar_valid_o, clk_i,
             rst_n)

endmodule
