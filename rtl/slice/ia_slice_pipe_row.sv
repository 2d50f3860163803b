// Slice pipeline tag row write, hit data reads, write acks and counter events.
module ia_slice_pipe_row
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned AckDepth     = 4,
  parameter int unsigned HoldBits     = 3,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // pass in S2 and its decision
  input  logic                                  p2_valid_i,
  input  pipe_src_e                             p2_src_i,
  input  slice_req_t                            p2_req_i,
  input  set_t                                  p2_set_i,
  input  tag_row_t                              p2_row_i,
  input  logic                                  p2_err_i,
  input  trk_install_t                          p2_inst_i,
  input  logic                                  p2_hit_i,
  input  way_t                                  p2_hit_way_i,
  input  logic                                  do_read_hit_i,
  input  logic                                  do_alloc_i,
  input  logic                                  coal_hit_i,  // read joined its line's fill
  input  logic                                  miss_alloc_i,
  input  way_t                                  victim_way_i,
  input  logic          [NumWays-1:0]           age_mask_i,
  input  logic          [RrpvBits-1:0]          age_amount_i,
  input  stash_wt_e                             stash_wt_i,
  input  logic                                  stash_consume_i,
  input  logic                                  stash_handover_i,
  input  logic                                  quota_override_i,
  input  logic                                  host_dir_write_i,
  input  logic          [NumAgents-1:0]         host_sharers_i,
  input  logic                                  host_owner_i,
  input  logic                                  host_go_i,
  input  logic          [HoldBits-1:0]          host_go_idx_i,
  input  logic          [NumWays-1:0]           maint_clear_i,
  input  logic          [NumWays-1:0]           maint_clean_i,

  // tag row write
  output logic                                  tag_wr_valid_o,
  output set_t                                  tag_wr_set_o,
  output tag_row_t                              tag_wr_row_o,

  // data array port A
  output logic                                  dat_a_valid_o,
  output logic                                  dat_a_hint_o,
  input  logic                                  dat_a_ready_i,
  output dat_rd_req_t                           dat_a_req_o,

  // install done
  output logic                                  inst_done_o,
  output trk_idx_t                              inst_done_idx_o,

  // write acks
  output logic                                  ack_ok_o,
  output logic                                  ack_valid_o,
  input  logic                                  ack_ready_i,
  output slice_ack_t                            ack_o,

  // counter events
  output slice_stat_t                           stat_o
);

  `include "ia_assert.svh"

  // Insertion values of a new line. A stash is read by a core soon after it
  // arrives, so it starts one step nearer to the head than other fills.
  localparam logic [RrpvBits-1:0] RrpvInsert      = 2'd2;
  localparam logic [RrpvBits-1:0] RrpvInsertStash = 2'd1;

  logic                          p2_client;
  logic                          p2_hreq;
  logic                          p2_read;
  logic                          p2_stash;
  tag_entry_t                    new_entry;
  tag_row_t                      new_row;
  logic                          do_row_write;
  dat_tag_t                      host_tag;
  logic                          ack_push;
  slice_ack_t                    ack_in;
  logic [$clog2(AckDepth+1)-1:0] ack_count;
  slice_stat_t                   stat_q;
  logic                          stat_hit;
  logic                          stat_miss;
  logic                          hreq_missed_q;  // waiting host request has allocated its line
  logic                          hreq_override_q;  // and took a way outside the quota rules

  assign p2_client = p2_valid_i && (p2_src_i == SrcClient);
  assign p2_hreq   = p2_valid_i && (p2_src_i == SrcHreq);
  assign p2_read   = (p2_req_i.op == OpRead);
  assign p2_stash  = (p2_req_i.op == OpStash);

  function automatic logic [RrpvBits-1:0] aged(logic [RrpvBits-1:0] rrpv,
                                               logic [RrpvBits-1:0] amount);
    logic [RrpvBits:0] sum;
    sum = {1'b0, rrpv} + {1'b0, amount};
    return sum[RrpvBits] ? RrpvBits'(RrpvMax) : sum[RrpvBits-1:0];
  endfunction

  // new entry of a miss
  always_comb begin
    new_entry          = '0;
    new_entry.tag      = tag_of(p2_req_i.line, SetBits);
    new_entry.state    = StP;
    new_entry.part     = p2_req_i.part;
    new_entry.rrpv     = p2_stash ? RrpvInsertStash : RrpvInsert;
    new_entry.reserved = p2_stash;
  end

  // row write
  always_comb begin
    new_row      = p2_row_i;
    do_row_write = 1'b0;
    if (p2_valid_i) begin
      // A walker pass makes no other change to the row, so its changes come
      // first, which keeps them off the path from the victim choice.
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (maint_clear_i[w]) begin
          do_row_write       = 1'b1;
          new_row[w].state   = StI;
          new_row[w].sharers = '0;
          new_row[w].owner   = 1'b0;
        end
        if (maint_clean_i[w]) begin
          do_row_write     = 1'b1;
          new_row[w].state = StC;
        end
      end
      if (p2_err_i) begin
        do_row_write = 1'b1;
      end
      if (p2_src_i == SrcInst) begin
        do_row_write = 1'b1;
        if (!new_row[p2_inst_i.way].disabled) begin
          new_row[p2_inst_i.way].state = p2_inst_i.dirty ? StD : StC;
        end
      end
      if (stash_consume_i) begin
        do_row_write                    = 1'b1;
        new_row[p2_hit_way_i].rrpv     = RrpvBits'(RrpvMax);
        new_row[p2_hit_way_i].reserved = 1'b0;
        if (stash_handover_i) new_row[p2_hit_way_i].part = p2_req_i.part;
      end else if (do_read_hit_i && (p2_row_i[p2_hit_way_i].rrpv != '0)) begin
        do_row_write                = 1'b1;
        new_row[p2_hit_way_i].rrpv = '0;
      end
      if (do_alloc_i && p2_hit_i) begin
        do_row_write                 = 1'b1;
        new_row[p2_hit_way_i].state = StD;
        new_row[p2_hit_way_i].rrpv  = '0;
        new_row[p2_hit_way_i].reserved = p2_stash;
      end
      if (do_alloc_i && miss_alloc_i) begin
        do_row_write = 1'b1;
        for (int unsigned w = 0; w < NumWays; w++) begin
          if (age_mask_i[w]) new_row[w].rrpv = aged(new_row[w].rrpv, age_amount_i);
        end
        new_row[victim_way_i] = new_entry;
      end
      if (host_dir_write_i && p2_hit_i) begin
        do_row_write                   = 1'b1;
        new_row[p2_hit_way_i].sharers = host_sharers_i;
        new_row[p2_hit_way_i].owner   = host_owner_i;
      end
      if (host_go_i) begin
        new_row[p2_hit_way_i].rrpv = '0;
      end
    end
  end

  assign tag_wr_valid_o = do_row_write;
  assign tag_wr_set_o   = p2_set_i;
  assign tag_wr_row_o   = new_row;

  // data array read of a hit
  // The read is offered only while the registered a_ready_o is high, so it is
  // always taken in the cycle it is decided; otherwise the pass retries.
  // The hint comes from the S2 registers alone and lets the array read the
  // bank before the decision is known.
  // A GO's read carries the top tag bit and its hold entry.
  assign host_tag         = dat_tag_t'(host_go_idx_i) | (dat_tag_t'(1) << (DatTagBits - 1));
  assign dat_a_valid_o    = do_read_hit_i || host_go_i;
  assign dat_a_hint_o     = p2_valid_i && p2_hit_i && (p2_hreq || (p2_client && p2_read));
  assign dat_a_req_o.set  = p2_set_i;
  assign dat_a_req_o.way  = p2_hit_way_i;
  assign dat_a_req_o.tag  = host_go_i ? host_tag : dat_tag_t'({p2_req_i.port, p2_req_i.tid});

  // install done
  assign inst_done_o     = p2_valid_i && (p2_src_i == SrcInst);
  assign inst_done_idx_o = p2_inst_i.idx;

  // acks
  assign ack_push   = do_alloc_i && !p2_read;
  assign ack_in.port = p2_req_i.port;
  assign ack_in.tid  = p2_req_i.tid;

  ia_fifo #(
    .Depth(AckDepth),
    .T    (slice_ack_t)
  ) u_ack_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (ack_push),
    .in_ready_o (ack_ok_o),
    .in_data_i  (ack_in),
    .out_valid_o(ack_valid_o),
    .out_ready_i(ack_ready_i),
    .out_data_o (ack_o),
    .count_o    (ack_count)
  );

  // COUNTER EVENTS
  // A host request is retried until its grant and is counted there, as a
  // miss if one of its passes allocated the line. A request that loses its
  // line before the grant allocates again, so a quota override is counted
  // at the grant too. The host port holds the request until the grant, so
  // one pair of flags per slice is enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hreq_missed_q   <= 1'b0;
      hreq_override_q <= 1'b0;
    end else if (host_go_i) begin
      hreq_missed_q   <= 1'b0;
      hreq_override_q <= 1'b0;
    end else if (p2_hreq && do_alloc_i) begin
      hreq_missed_q   <= 1'b1;
      hreq_override_q <= hreq_override_q || quota_override_i;
    end
  end

  assign stat_hit  = (p2_client && (do_read_hit_i || (do_alloc_i && p2_hit_i) || coal_hit_i))
                     || (host_go_i && !hreq_missed_q);
  assign stat_miss = (p2_client && do_alloc_i && !p2_hit_i) || (host_go_i && hreq_missed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.hit            <= stat_hit;
      stat_q.miss           <= stat_miss;
      stat_q.part           <= p2_req_i.part;
      stat_q.stash_wt       <= stash_wt_i;
      stat_q.quota_override <= host_go_i && hreq_override_q;
    end
  end

  assign stat_o = stat_q;

  wire unused_ok;

  assign unused_ok = ^{ack_count, p2_inst_i.line, p2_inst_i.set, p2_inst_i.part, p2_req_i.full, p2_req_i.pool};

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(HitReadOnlyWhenReady, dat_a_valid_o |-> dat_a_ready_i)
  `IA_ASSERT(HitReadHinted, dat_a_valid_o |-> dat_a_hint_o)
  `IA_ASSERT(AckNeverDropped, ack_push |-> ack_ok_o)
  `IA_ASSERT(InstallOfPendingWay,
             p2_valid_i && (p2_src_i == SrcInst) && !p2_err_i && !p2_row_i[p2_inst_i.way].disabled
             |-> p2_row_i[p2_inst_i.way].state == StP)
  `IA_ASSERT_HANDSHAKE(AckHandshake, ack_valid_o, ack_ready_i, ack_o)
  `IA_ASSERT_KNOWN(TagWriteKnown, tag_wr_valid_o)
  `IA_ASSERT(RowWriteKnown, tag_wr_valid_o |-> !$isunknown({tag_wr_set_o, tag_wr_row_o}))
  `IA_ASSERT(HitReadKnown, dat_a_valid_o |-> !$isunknown(dat_a_req_o))
  `IA_ASSERT_KNOWN(InstDoneKnown, inst_done_o)
  `IA_ASSERT(GrantOnlyInHostRequestPass, host_go_i |-> p2_hreq)
  `IA_ASSERT(OneOutcomePerPass, !(stat_hit && stat_miss))
  `IA_ASSERT(OverrideOnlyByHostAllocation, quota_override_i |-> p2_hreq && do_alloc_i)
  `IA_ASSERT(WalkerRowOnlyInOwnPass, (maint_clear_i | maint_clean_i) != '0
             |-> p2_valid_i && (p2_src_i == SrcMaint) && !p2_err_i)

endmodule
