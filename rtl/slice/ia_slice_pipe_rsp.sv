// Read response queue of a slice: hit data from the data array merged with miss responses, and GO data for the host.
module ia_slice_pipe_rsp
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned Depth = 4,
  localparam int unsigned CreditBits = $clog2(Depth + 1)
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // hit reads issued on port A and their data
  input  logic        issue_i,
  output logic        credit_ok_o,
  input  logic        dat_rsp_valid_i,
  input  dat_rd_rsp_t dat_rsp_i,

  // miss responses from the pool
  input  logic        miss_valid_i,
  output logic        miss_ready_o,
  input  slice_rsp_t  miss_rsp_i,

  // slice output
  output logic        rsp_valid_o,
  input  logic        rsp_ready_i,
  output slice_rsp_t  rsp_o,

  // GO data at the queue head, kept until both beats are sent
  output logic        go_valid_o,
  output tid_t        go_tag_o,
  output logic [LineBits-1:0] go_data_o,
  output logic [BeatsPerLine-1:0] go_poison_o,
  input  logic        go_pop_i
);

  `include "ia_assert.svh"

  // A read for the host carries the top tag bit and its hold in the tid.
  typedef struct packed {
    logic       host;
    slice_rsp_t rsp;
  } hit_entry_t;

  // HIT DATA
  slice_rsp_t                dat_rsp;
  hit_entry_t                dat_entry;
  hit_entry_t                queue_head;
  logic                      queue_valid;
  logic                      queue_push;
  logic                      queue_pop;
  logic                      queue_in_ready;
  logic [CreditBits-1:0]     queue_count;

  assign dat_rsp.port   = dat_rsp_i.tag[TidBits+:PortBits];
  assign dat_rsp.tid    = dat_rsp_i.tag[TidBits-1:0];
  assign dat_rsp.poison = dat_rsp_i.poison;
  assign dat_rsp.data   = dat_rsp_i.data;
  assign dat_entry.host = dat_rsp_i.tag[DatTagBits-1];
  assign dat_entry.rsp  = dat_rsp;

  // Hit data arrives straight from the data array's decoders, so every
  // response is registered in the queue before it leaves. GO data stays at
  // the head until its beats are sent.
  logic       hit_valid;
  slice_rsp_t hit_rsp;

  assign hit_valid = queue_valid && !queue_head.host;
  assign hit_rsp   = queue_head.rsp;

  // SOURCE CHOICE
  // The source of an offered response is held until it is taken, so the
  // payload never changes under a stalled valid.
  logic hold_q;
  logic hold_hit_q;
  logic prefer_miss_q;
  logic take_hit;
  logic fire;

  always_comb begin
    if (hold_q) begin
      take_hit = hold_hit_q;
    end else begin
      take_hit = hit_valid && !(miss_valid_i && prefer_miss_q);
    end
  end

  assign rsp_valid_o  = hit_valid || miss_valid_i;
  assign rsp_o        = take_hit ? hit_rsp : miss_rsp_i;
  assign fire         = rsp_valid_o && rsp_ready_i;
  assign miss_ready_o = rsp_ready_i && (hold_q ? !hold_hit_q : (!hit_valid || prefer_miss_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      hold_hit_q    <= 1'b0;
      prefer_miss_q <= 1'b0;
    end else begin
      hold_q     <= rsp_valid_o && !rsp_ready_i;
      hold_hit_q <= take_hit;
      if (fire) prefer_miss_q <= take_hit;
    end
  end

  assign queue_pop  = (take_hit && fire) || go_pop_i;
  assign queue_push = dat_rsp_valid_i;

  assign go_valid_o  = queue_valid && queue_head.host;
  assign go_tag_o    = queue_head.rsp.tid;
  assign go_data_o   = queue_head.rsp.data;
  assign go_poison_o = queue_head.rsp.poison;

  ia_fifo #(
    .Depth(Depth),
    .T    (hit_entry_t)
  ) u_hit_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (queue_push),
    .in_ready_o (queue_in_ready),
    .in_data_i  (dat_entry),
    .out_valid_o(queue_valid),
    .out_ready_i(queue_pop),
    .out_data_o (queue_head),
    .count_o    (queue_count)
  );

  // CREDITS
  // One credit per queue entry; a read is issued only with a credit, so
  // every response it brings back has a place.
  logic [CreditBits-1:0] credit_q;
  logic                  credit_back;

  assign credit_back = (take_hit && fire) || go_pop_i;
  assign credit_ok_o = (credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditBits'(Depth);
    end else begin
      credit_q <= credit_q - CreditBits'(issue_i) + CreditBits'(credit_back);
    end
  end

  // ASSERTIONS
  `IA_ASSERT(GoPopOnlyAtHead, go_pop_i |-> go_valid_o)
  `IA_ASSERT(IssueWithCredit, issue_i |-> credit_q != '0)
  `IA_ASSERT(CreditBound, credit_q <= CreditBits'(Depth))
  `IA_ASSERT(NoQueueOverflow, queue_push |-> queue_in_ready)
  `IA_ASSERT(QueueWithinCredit, queue_count + credit_q <= CreditBits'(Depth))
  `IA_ASSERT_HANDSHAKE(RspHandshake, rsp_valid_o, rsp_ready_i, rsp_o)
  `IA_ASSERT_HANDSHAKE(MissHandshake, miss_valid_i, miss_ready_o, miss_rsp_i)
  `IA_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)

endmodule
