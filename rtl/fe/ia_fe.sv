// Client front end: eight port engines and the crossbars to the four slices.
module ia_fe
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth      = FullPaWidth
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               init_done_i,
  input logic [NumQueues-1:0][PartBits-1:0] part_table_i,

  // CLIENT PORTS
  input  logic    [NumPorts-1:0] cl_aw_valid_i,
  output logic    [NumPorts-1:0] cl_aw_ready_o,
  input  axi_ax_t [NumPorts-1:0] cl_aw_i,
  input  logic    [NumPorts-1:0] cl_w_valid_i,
  output logic    [NumPorts-1:0] cl_w_ready_o,
  input  axi_w_t  [NumPorts-1:0] cl_w_i,
  output logic    [NumPorts-1:0] cl_b_valid_o,
  input  logic    [NumPorts-1:0] cl_b_ready_i,
  output axi_b_t  [NumPorts-1:0] cl_b_o,
  input  logic    [NumPorts-1:0] cl_ar_valid_i,
  output logic    [NumPorts-1:0] cl_ar_ready_o,
  input  axi_ax_t [NumPorts-1:0] cl_ar_i,
  output logic    [NumPorts-1:0] cl_r_valid_o,
  input  logic    [NumPorts-1:0] cl_r_ready_i,
  output axi_r_t  [NumPorts-1:0] cl_r_o,

  // SLICES
  output logic       [NumSlices-1:0]              sl_req_valid_o,
  input  logic       [NumSlices-1:0]              sl_req_ready_i,
  output slice_req_t [NumSlices-1:0]              sl_req_o,
  output logic       [NumSlices-1:0][WdLanes-1:0] sl_wd_valid_o,
  input  logic       [NumSlices-1:0][WdLanes-1:0] sl_wd_ready_i,
  output wd_beat_t   [NumSlices-1:0][WdLanes-1:0] sl_wd_o,
  input  pool_idx_t  [NumSlices-1:0][WdLanes-1:0] sl_wd_entry_i,
  input  logic       [NumSlices-1:0]              sl_rsp_valid_i,
  output logic       [NumSlices-1:0]              sl_rsp_ready_o,
  input  slice_rsp_t [NumSlices-1:0]              sl_rsp_i,
  input  logic       [NumSlices-1:0]              sl_ack_valid_i,
  output logic       [NumSlices-1:0]              sl_ack_ready_o,
  input  slice_ack_t [NumSlices-1:0]              sl_ack_i,

  // reorder buffer ECC events
  output err_event_t err_o
);

  `include "ia_assert.svh"

  logic       [NumPorts-1:0][NumSlices-1:0] voq_valid;
  logic       [NumPorts-1:0][NumSlices-1:0] voq_pop;
  slice_req_t [NumPorts-1:0][NumSlices-1:0] voq_req;
  logic       [NumPorts-1:0]                wd_valid;
  logic       [NumPorts-1:0]                wd_ready;
  slice_t     [NumPorts-1:0]                wd_slice;
  wd_beat_t   [NumPorts-1:0]                wd;
  wd_ctl_t    [NumPorts-1:0]                wd_ctl;
  pool_idx_t  [NumPorts-1:0]                wd_entry;
  logic       [NumPorts-1:0]                rsp_valid;
  slice_rsp_t [NumPorts-1:0]                rsp;
  logic       [NumPorts-1:0][RobParity-1:0] rsp_blocked;
  logic       [NumPorts-1:0]                ack_valid;
  slice_ack_t [NumPorts-1:0]                ack;
  logic       [NumPorts-1:0]                err_corrected;
  logic       [NumPorts-1:0]                err_uncorrected;

  // PORT ENABLE
  // The ports open one cycle after reset ends, whatever init_done_i does in
  // reset, so no ready is ever high while the block is in reset.
  logic                                     run_q;
  logic                                     ports_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign ports_on = run_q && init_done_i;

  // PORT ENGINES
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    ia_fe_port #(
      .PortId (port),
      .PaWidth(PaWidth)
    ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (ports_on),
      .part_table_i     (part_table_i),
      .aw_valid_i       (cl_aw_valid_i[port]),
      .aw_ready_o       (cl_aw_ready_o[port]),
      .aw_i             (cl_aw_i[port]),
      .w_valid_i        (cl_w_valid_i[port]),
      .w_ready_o        (cl_w_ready_o[port]),
      .w_i              (cl_w_i[port]),
      .b_valid_o        (cl_b_valid_o[port]),
      .b_ready_i        (cl_b_ready_i[port]),
      .b_o              (cl_b_o[port]),
      .ar_valid_i       (cl_ar_valid_i[port]),
      .ar_ready_o       (cl_ar_ready_o[port]),
      .ar_i             (cl_ar_i[port]),
      .r_valid_o        (cl_r_valid_o[port]),
      .r_ready_i        (cl_r_ready_i[port]),
      .r_o              (cl_r_o[port]),
      .voq_valid_o      (voq_valid[port]),
      .voq_pop_i        (voq_pop[port]),
      .voq_req_o        (voq_req[port]),
      .wd_valid_o       (wd_valid[port]),
      .wd_ready_i       (wd_ready[port]),
      .wd_slice_o       (wd_slice[port]),
      .wd_o             (wd[port]),
      .wd_ctl_o         (wd_ctl[port]),
      .wd_entry_i       (wd_entry[port]),
      .rsp_valid_i      (rsp_valid[port]),
      .rsp_i            (rsp[port]),
      .rsp_blocked_o    (rsp_blocked[port]),
      .ack_valid_i      (ack_valid[port]),
      .ack_i            (ack[port]),
      .err_corrected_o  (err_corrected[port]),
      .err_uncorrected_o(err_uncorrected[port])
    );
  end

  // CROSSBARS
  ia_fe_xbar u_xbar (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .voq_valid_i   (voq_valid),
    .voq_pop_o     (voq_pop),
    .voq_req_i     (voq_req),
    .wd_valid_i    (wd_valid),
    .wd_ready_o    (wd_ready),
    .wd_slice_i    (wd_slice),
    .wd_i          (wd),
    .wd_ctl_i      (wd_ctl),
    .wd_entry_o    (wd_entry),
    .rsp_valid_o   (rsp_valid),
    .rsp_o         (rsp),
    .rsp_blocked_i (rsp_blocked),
    .ack_valid_o   (ack_valid),
    .ack_o         (ack),
    .sl_req_valid_o(sl_req_valid_o),
    .sl_req_ready_i(sl_req_ready_i),
    .sl_req_o      (sl_req_o),
    .sl_wd_valid_o (sl_wd_valid_o),
    .sl_wd_ready_i (sl_wd_ready_i),
    .sl_wd_o       (sl_wd_o),
    .sl_wd_entry_i (sl_wd_entry_i),
    .sl_rsp_valid_i(sl_rsp_valid_i),
    .sl_rsp_ready_o(sl_rsp_ready_o),
    .sl_rsp_i      (sl_rsp_i),
    .sl_ack_valid_i(sl_ack_valid_i),
    .sl_ack_ready_o(sl_ack_ready_o),
    .sl_ack_i      (sl_ack_i)
  );

  // BUFFER ERRORS
  // A port reports at most one beat a cycle, corrected or not, so eight
  // events a cycle at most are gathered by kind. The buffers hold no line
  // address, so the events carry none.
  err_event_t [NumPorts-1:0] err_new;
  logic                      unused_err_busy;

  always_comb begin
    err_new = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      err_new[port].valid = err_corrected[port] || err_uncorrected[port];
      err_new[port].kind  = err_uncorrected[port] ? ErrBufUncorr : ErrBufCorr;
    end
  end

  ia_err_gather #(
    .Inputs   (NumPorts),
    .Kinds    (2),
    .KindCodes({ErrBufUncorr, ErrBufCorr}),
    .MaxBatch (ErrBatchFe),
    .PendBits (5),
    .HasLine  (1'b0),
    .HasPlace (1'b0)
  ) u_err_gather (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ev_i  (err_new),
    .busy_o(unused_err_busy),
    .err_o (err_o)
  );

  `IA_ASSERT(ErrorKindValid, err_o.valid |-> err_o.kind inside {ErrBufCorr, ErrBufUncorr})
  `IA_ASSERT(OneEventPerPort, (err_corrected & err_uncorrected) == '0)
  `IA_COVER(BufferErrorLogged, err_o.valid)

  `IA_ASSERT_INIT(SetsPowerOfTwo, (SetsPerSlice & (SetsPerSlice - 1)) == 0)
  `IA_ASSERT_INIT(PaWidthInRange, PaWidth > LineOffsetBits && PaWidth <= AxiAddrWidth)

endmodule
