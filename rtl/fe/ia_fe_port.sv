// One client port engine: read and write sides sharing one output queue per slice.
module ia_fe_port
  import ia_llc_pkg::*;
  import ia_fe_pkg::*;
#(
  parameter int unsigned PortId  = 0,
  parameter int unsigned PaWidth = FullPaWidth
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               init_done_i,
  input logic [NumQueues-1:0][PartBits-1:0] part_table_i,

  // client AXI
  input  logic    aw_valid_i,
  output logic    aw_ready_o,
  input  axi_ax_t aw_i,
  input  logic    w_valid_i,
  output logic    w_ready_o,
  input  axi_w_t  w_i,
  output logic    b_valid_o,
  input  logic    b_ready_i,
  output axi_b_t  b_o,
  input  logic    ar_valid_i,
  output logic    ar_ready_o,
  input  axi_ax_t ar_i,
  output logic    r_valid_o,
  input  logic    r_ready_i,
  output axi_r_t  r_o,

  // output queue heads toward the request crossbar
  output logic       [NumSlices-1:0] voq_valid_o,
  input  logic       [NumSlices-1:0] voq_pop_i,
  output slice_req_t [NumSlices-1:0] voq_req_o,

  // write-data beats
  output logic      wd_valid_o,
  input  logic      wd_ready_i,
  output slice_t    wd_slice_o,
  output wd_beat_t  wd_o,
  output wd_ctl_t   wd_ctl_o,
  input  pool_idx_t wd_entry_i,

  // responses and acks from the crossbar
  input  logic                       rsp_valid_i,
  input  slice_rsp_t                 rsp_i,
  output logic       [RobParity-1:0] rsp_blocked_o,
  input  logic                       ack_valid_i,
  input  slice_ack_t                 ack_i,

  // reorder buffer ECC events
  output logic err_corrected_o,
  output logic err_uncorrected_o
);

  `include "ia_assert.svh"

  localparam int unsigned LineQueueDepth = (PortId < NumStashPorts) ? 4 : 0;

  logic                       rd_push_valid;
  logic                       rd_push_ready;
  slice_t                     rd_push_slice;
  slice_req_t                 rd_push_req;
  logic                       wr_line_valid;
  logic                       wr_line_ready;
  slice_t                     wr_line_slice;
  slice_req_t                 wr_line_req;
  logic                       wr_push_valid;
  logic                       wr_push_ready;
  slice_t                     wr_push_slice;
  slice_req_t                 wr_push_req;
  logic                       same_queue;
  logic                       write_first_q;
  logic       [NumSlices-1:0] voq_in_ready;
  logic       [NumSlices-1:0] voq_in_valid;
  slice_req_t [NumSlices-1:0] voq_in_req;

  // READ SIDE
  ia_fe_rd #(
    .PortId (PortId),
    .PaWidth(PaWidth)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done_i),
    .part_table_i     (part_table_i),
    .ar_valid_i       (ar_valid_i),
    .ar_ready_o       (ar_ready_o),
    .ar_i             (ar_i),
    .r_valid_o        (r_valid_o),
    .r_ready_i        (r_ready_i),
    .r_o              (r_o),
    .push_valid_o     (rd_push_valid),
    .push_ready_i     (rd_push_ready),
    .push_slice_o     (rd_push_slice),
    .push_req_o       (rd_push_req),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_i            (rsp_i),
    .rsp_blocked_o    (rsp_blocked_o),
    .err_corrected_o  (err_corrected_o),
    .err_uncorrected_o(err_uncorrected_o)
  );

  // WRITE SIDE
  ia_fe_wr #(
    .PortId (PortId),
    .PaWidth(PaWidth)
  ) u_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .part_table_i(part_table_i),
    .aw_valid_i  (aw_valid_i),
    .aw_ready_o  (aw_ready_o),
    .aw_i        (aw_i),
    .w_valid_i   (w_valid_i),
    .w_ready_o   (w_ready_o),
    .w_i         (w_i),
    .b_valid_o   (b_valid_o),
    .b_ready_i   (b_ready_i),
    .b_o         (b_o),
    .wd_valid_o  (wd_valid_o),
    .wd_ready_i  (wd_ready_i),
    .wd_slice_o  (wd_slice_o),
    .wd_o        (wd_o),
    .wd_ctl_o    (wd_ctl_o),
    .wd_entry_i  (wd_entry_i),
    .push_valid_o(wr_line_valid),
    .push_ready_i(wr_line_ready),
    .push_slice_o(wr_line_slice),
    .push_req_o  (wr_line_req),
    .ack_valid_i (ack_valid_i),
    .ack_i       (ack_i)
  );

  // WRITE LINE QUEUE
  // A stash port queues closed lines, so a slice that turns requests away for
  // a few cycles does not stop its W channel. The pool entries of queued lines
  // are already written and count against the slice's client share.
  if (LineQueueDepth > 0) begin : gen_line_queue
    logic [$clog2(LineQueueDepth+1)-1:0] queued;
    logic                                unused_slice;

    ia_fifo #(
      .Depth(LineQueueDepth),
      .T    (slice_req_t)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (wr_line_valid),
      .in_ready_o (wr_line_ready),
      .in_data_i  (wr_line_req),
      .out_valid_o(wr_push_valid),
      .out_ready_i(wr_push_ready),
      .out_data_o (wr_push_req),
      .count_o    (queued)
    );

    // the slice is worked out again at the queue head rather than stored
    assign wr_push_slice = slice_of(wr_push_req.line);
    assign unused_slice  = ^{wr_line_slice, queued};

    `IA_COVER(LineQueueFull, wr_line_valid && !wr_line_ready)
  end else begin : gen_no_line_queue
    assign wr_push_valid = wr_line_valid;
    assign wr_line_ready = wr_push_ready;
    assign wr_push_slice = wr_line_slice;
    assign wr_push_req   = wr_line_req;
  end

  // QUEUE WRITE ARBITRATION
  // Reads and writes push in the same cycle unless they meet on one queue,
  // where they take turns.
  assign same_queue    = rd_push_valid && wr_push_valid && (rd_push_slice == wr_push_slice);
  assign rd_push_ready = voq_in_ready[rd_push_slice] && !(same_queue && write_first_q);
  assign wr_push_ready = voq_in_ready[wr_push_slice] && !(same_queue && !write_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
    end else if (same_queue) begin
      write_first_q <= !write_first_q;
    end
  end

  // OUTPUT QUEUES
  // One request register per slice, so a busy slice never holds up a request
  // for another one.
  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_voq
    logic       read_here;
    logic       write_here;
    logic       valid_q;
    slice_req_t req_q;

    assign read_here = rd_push_valid && rd_push_ready && (rd_push_slice == slice_t'(slice));
    assign write_here = wr_push_valid && wr_push_ready && (wr_push_slice == slice_t'(slice));

    assign voq_in_ready[slice] = !valid_q;
    assign voq_in_valid[slice] = read_here || write_here;
    assign voq_in_req[slice] = read_here ? rd_push_req : wr_push_req;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else if (voq_in_valid[slice]) begin
        valid_q <= 1'b1;
      end else if (voq_pop_i[slice]) begin
        valid_q <= 1'b0;
      end
    end

    // Payload is qualified by valid_q.
    always_ff @(posedge clk_i) begin
      if (voq_in_valid[slice]) req_q <= voq_in_req[slice];
    end

    assign voq_valid_o[slice] = valid_q;
    assign voq_req_o[slice]   = req_q;

    `IA_ASSERT_HANDSHAKE(QueueHandshake, voq_valid_o[slice], voq_pop_i[slice], voq_req_o[slice])
    `IA_ASSERT(PushIntoEmpty, voq_in_valid[slice] |-> !valid_q)
  end

  `IA_ASSERT(OnePushPerQueue, !(same_queue && rd_push_ready && wr_push_ready))
  `IA_ASSERT(PopOfValidQueue, (voq_pop_i & ~voq_valid_o) == '0)
  `IA_ASSERT(RequestFromThisPort, voq_valid_o[0] |-> voq_req_o[0].port == port_t'(PortId))

endmodule
