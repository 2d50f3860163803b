// Slice pipeline stage 0: source arbitration, tag read and tracker lookup.
module ia_slice_pipe_arb
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth      = FullPaWidth,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice),
  localparam int unsigned SlotBits    = $clog2(RetryEntries)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // sources
  input  logic                                  req_valid_i,
  output logic                                  req_ready_o,
  input  slice_req_t                            req_i,
  output slice_req_t                            req_masked_o,
  input  logic                                  hreq_valid_i,
  input  hreq_msg_t                             hreq_i,
  input  logic                                  hwb_valid_i,
  input  hwb_msg_t                              hwb_i,
  input  logic                                  hrsp_valid_i,
  input  hrsp_msg_t                             hrsp_i,
  input  logic [NumAgents-1:0][PartBits-1:0]    agent_part_i,
  input  logic                                  inst_valid_i,
  output logic                                  inst_ready_o,
  input  trk_install_t                          inst_i,
  input  logic                                  scrub_due_i,
  input  set_t                                  scrub_set_i,
  output logic                                  scrub_take_o,
  input  logic                                  maint_want_i,
  input  set_t                                  maint_set_i,
  output logic                                  maint_take_o,

  // retry queue
  input  logic                                  rq_free_valid_i,
  input  logic          [SlotBits-1:0]          rq_free_slot_i,
  output logic                                  rq_alloc_o,
  input  logic                                  rq_head_valid_i,
  input  logic          [SlotBits-1:0]          rq_head_slot_i,
  input  slice_req_t                            rq_head_req_i,
  input  logic                                  rq_head_turn_i,  // head of the turn's line
  output logic                                  rq_head_take_o,

  // host passes further down
  input  logic                                  p2_valid_i,
  input  pipe_src_e                             p2_src_i,
  input  logic                                  host_nap_i,
  input  logic                                  host_wake_i,

  // tag read and tracker lookup
  input  logic                                  tag_init_done_i,
  input  logic                                  tag_rd_stall_i,
  input  logic                                  err_busy_i,  // tag error events wait
  output logic                                  tag_rd_valid_o,
  output set_t                                  tag_rd_set_o,
  output logic                                  cam_valid_o,
  output la_t                                   cam_line_o,
  output set_t                                  cam_set_o,

  // pass in S1
  output logic                                  p1_valid_o,
  output pipe_src_e                             p1_src_o,
  output set_t                                  p1_set_o,
  output slice_req_t                            p1_req_o,
  output logic          [SlotBits-1:0]          p1_slot_o,
  output trk_install_t                          p1_inst_o,
  output agent_t                                p1_agent_o,
  output logic          [2:0]                   p1_hop_o
);

  `include "ia_assert.svh"

  localparam int unsigned LineBitsUsed  = PaWidth - LineOffsetBits;
  localparam la_t         LineMask      = la_t'((64'(1) << LineBitsUsed) - 1);
  localparam int unsigned ScrubWaitMax  = 63;
  localparam int unsigned ClientWaitMax = 3;
  localparam int unsigned WalkShare     = 4;  // walker slots while a walk runs, one in WalkShare
  localparam int unsigned MaintWaitBits = 2;
  localparam int unsigned MaintWaitMax  = WalkShare - 1;
  localparam int unsigned HreqWaitMax   = 8;
  localparam int unsigned TurnWaitMax   = 4;
  localparam int unsigned HostNapCycles = 15;

  logic                p1_valid_q;
  pipe_src_e           p1_src_q;
  set_t                p1_set_q;
  slice_req_t          p1_req_q;
  logic [SlotBits-1:0] p1_slot_q;
  trk_install_t        p1_inst_q;
  agent_t              p1_agent_q;
  logic [2:0]          p1_hop_q;
  slice_req_t          req_masked;

  logic [5:0] scrub_wait_q;
  logic [MaintWaitBits-1:0] maint_wait_q;
  logic [1:0] client_wait_q;
  logic [3:0] hreq_wait_q;
  logic [2:0] turn_wait_q;

  set_t       req_set;
  set_t       head_set;
  set_t       hreq_set;
  set_t       hwb_set;
  set_t       hrsp_set;
  la_t        hreq_line;
  la_t        hwb_line;
  la_t        hrsp_line;
  logic       want_hreq;
  logic       want_hwb;
  logic       want_hrsp;
  logic       want_higher;
  logic       sel_hreq;
  logic       sel_hwb;
  logic       sel_hrsp;
  logic       sel_host;
  logic       hreq_flight;
  logic       hwb_flight;
  logic       hrsp_flight;
  logic [3:0] hreq_nap_q;
  logic [3:0] hwb_nap_q;
  logic [3:0] hrsp_nap_q;
  logic       s0_ok;
  logic       can_client;
  logic       want_inst;
  logic       want_retry;
  logic       want_scrub;
  logic       scrub_boost;
  logic       client_boost;
  logic       scrub_first;
  logic       client_first;
  logic       sel_client;
  logic       sel_retry;
  logic       sel_inst;
  logic       sel_scrub;
  logic       want_maint;
  logic       maint_boost;
  logic       maint_first;
  logic       boost_first;
  logic       hreq_ready;
  logic       hreq_boost;
  logic       hreq_first;
  logic       turn_ready;
  logic       turn_boost;
  logic       turn_first;
  logic       sel_maint;
  logic       s0_any;

  always_comb begin
    req_masked      = req_i;
    req_masked.line = req_i.line & LineMask;
  end

  assign req_set  = set_of(req_masked.line, SetBits);
  assign head_set = set_of(rq_head_req_i.line, SetBits);

  // host messages stay at the port until their pass completes
  assign hreq_line = hreq_i.line & LineMask;
  assign hwb_line  = hwb_i.line & LineMask;
  assign hrsp_line = hrsp_i.line & LineMask;
  assign hreq_set  = set_of(hreq_line, SetBits);
  assign hwb_set   = set_of(hwb_line, SetBits);
  assign hrsp_set  = set_of(hrsp_line, SetBits);

  assign hreq_flight = (p1_valid_q && (p1_src_q == SrcHreq)) || (p2_valid_i && (p2_src_i == SrcHreq));
  assign hwb_flight  = (p1_valid_q && (p1_src_q == SrcHwb)) || (p2_valid_i && (p2_src_i == SrcHwb));
  assign hrsp_flight = (p1_valid_q && (p1_src_q == SrcHrsp)) || (p2_valid_i && (p2_src_i == SrcHrsp));

  // A pass never enters S0 for the set of the pass in S1. The older pass
  // writes its row from S2 in the cycle of the younger read, and the tag
  // array forwards that write, so no row bypass is needed.
  assign s0_ok        = tag_init_done_i && !tag_rd_stall_i && !err_busy_i;
  assign can_client   = s0_ok && rq_free_valid_i && !(p1_valid_q && (p1_set_q == req_set));
  assign want_inst    = inst_valid_i && s0_ok && !(p1_valid_q && (p1_set_q == inst_i.set));
  assign want_retry   = rq_head_valid_i && s0_ok && !(p1_valid_q && (p1_set_q == head_set));
  assign want_scrub   = scrub_due_i && s0_ok && !(p1_valid_q && (p1_set_q == scrub_set_i));
  assign want_maint   = maint_want_i && s0_ok && !(p1_valid_q && (p1_set_q == maint_set_i));
  assign hreq_ready   = hreq_valid_i && s0_ok && !hreq_flight && (hreq_nap_q == '0);
  assign want_hreq    = hreq_ready && !(p1_valid_q && (p1_set_q == hreq_set));
  assign want_hwb     = hwb_valid_i && s0_ok && !hwb_flight && (hwb_nap_q == '0)
                        && !(p1_valid_q && (p1_set_q == hwb_set));
  assign want_hrsp    = hrsp_valid_i && s0_ok && !hrsp_flight && (hrsp_nap_q == '0)
                        && !(p1_valid_q && (p1_set_q == hrsp_set));
  assign want_higher  = want_hrsp || want_hwb || want_inst || want_retry || want_hreq;
  assign scrub_boost  = (scrub_wait_q == 6'(ScrubWaitMax));
  assign client_boost = (client_wait_q == 2'(ClientWaitMax));
  assign maint_boost  = (maint_wait_q == MaintWaitBits'(MaintWaitMax));
  assign hreq_boost   = (hreq_wait_q == 4'(HreqWaitMax));
  assign turn_ready   = rq_head_valid_i && rq_head_turn_i && s0_ok;
  assign turn_boost   = (turn_wait_q == 3'(TurnWaitMax));

  // The walker's share is one slot in four while a walk runs. A scrubber
  // share can take the boosted slot, and the set gate can cost a cycle
  // before and after it, so a walker pass gets its slot within 7 cycles.
  assign scrub_first  = scrub_boost && want_scrub;
  assign maint_first  = maint_boost && want_maint && !scrub_first;
  assign boost_first  = scrub_first || maint_first;
  // Woken replays can take every slot for as long as releases keep coming,
  // so a host request that has waited 8 cycles goes ahead of them. In its
  // last eight cycles the walker's share can take two slots and the
  // scrubber's one, and the set gate can cost a cycle before the first
  // and after each share that took the request's set, so it still gets
  // its slot within 16 cycles.
  assign hreq_first   = hreq_boost && want_hreq && !boost_first;
  // The turn of the clients waits for the replay of its line's woken
  // accesses, so that replay goes ahead of host answers, installs and new
  // requests once it has waited 4 cycles. From then on only a due share of
  // the walker or scrubber and a boosted host request go first, and each of
  // them, like the pass before the boost, can cost one cycle of the set
  // gate. The walker takes at most one slot in four, the scrubber one in
  // 64 and a boosted host request one in 11, so at most 11 cycles are lost
  // after the boost and the replay gets its slot within 16 cycles, inside
  // the 21 that the specification counts.
  assign turn_first   = turn_boost && want_retry && rq_head_turn_i && !boost_first && !hreq_first;
  assign client_first = client_boost && can_client && req_valid_i && !boost_first && !hreq_first
                        && !turn_first;
  // host responses, host writebacks, installs, retries, host requests,
  // client requests, walker, scrub
  assign sel_client   = client_first
                        || (!boost_first && !want_higher && can_client && req_valid_i);
  assign sel_hrsp     = !boost_first && !hreq_first && !turn_first && !client_first && want_hrsp;
  assign sel_hwb      = !boost_first && !hreq_first && !turn_first && !client_first && !want_hrsp
                        && want_hwb;
  assign sel_inst     = !boost_first && !hreq_first && !turn_first && !client_first && !want_hrsp
                        && !want_hwb && want_inst;
  assign sel_retry    = turn_first
                        || (!boost_first && !hreq_first && !client_first && !want_hrsp && !want_hwb
                            && !want_inst && want_retry);
  assign sel_hreq     = hreq_first
                        || (!boost_first && !client_first && !want_hrsp && !want_hwb && !want_inst
                            && !want_retry && want_hreq);
  assign sel_host     = sel_hreq || sel_hwb || sel_hrsp;
  assign sel_maint    = maint_first
                        || (!scrub_first && !client_first && !want_higher
                            && !(can_client && req_valid_i) && want_maint);
  assign sel_scrub    = scrub_first
                        || (!maint_first && !client_first && !want_higher
                            && !(can_client && req_valid_i) && !want_maint && want_scrub);
  assign s0_any       = sel_client || sel_retry || sel_inst || sel_scrub || sel_host || sel_maint;

  assign req_ready_o  = can_client && !boost_first && !hreq_first && !turn_first
                        && (client_boost || !want_higher);
  assign inst_ready_o = s0_ok && !(p1_valid_q && (p1_set_q == inst_i.set)) && !boost_first
                        && !hreq_first && !turn_first && !(client_boost && can_client && req_valid_i)
                        && !want_hrsp && !want_hwb;

  assign rq_alloc_o     = sel_client;
  assign rq_head_take_o = sel_retry;
  assign maint_take_o   = sel_maint;

  // tag read and tracker lookup
  set_t       s0_set;
  slice_req_t s0_req;

  slice_req_t host_req;
  slice_req_t maint_req;
  agent_t     s0_agent;
  logic [2:0] s0_hop;
  la_t        host_line;

  always_comb begin
    s0_agent  = hreq_i.agent;
    s0_hop    = {2'b00, hreq_i.op};
    host_line = hreq_line;
    if (sel_hrsp) begin
      s0_agent  = hrsp_i.agent;
      s0_hop    = hrsp_i.op;
      host_line = hrsp_line;
    end else if (sel_hwb) begin
      s0_agent  = hwb_i.agent;
      s0_hop    = {2'b00, hwb_i.op};
      host_line = hwb_line;
    end
    host_req      = '0;
    host_req.op   = OpRead;
    host_req.line = host_line;
    host_req.part = agent_part_i[s0_agent];
  end

  // A walker pass carries a line of the next slice, which no host hold or
  // host data entry of this slice can match.
  always_comb begin
    maint_req      = '0;
    maint_req.op   = OpRead;
    maint_req.line = la_of('0, maint_set_i, slice_t'(SliceId + 1), SetBits);
  end

  always_comb begin
    s0_req = sel_retry ? rq_head_req_i : (sel_host ? host_req : req_masked);
    if (sel_maint) s0_req = maint_req;
    if (sel_host) begin
      s0_set = set_of(host_line, SetBits);
    end else if (sel_inst) begin
      s0_set = inst_i.set;
    end else if (sel_scrub) begin
      s0_set = scrub_set_i;
    end else if (sel_maint) begin
      s0_set = maint_set_i;
    end else if (sel_retry) begin
      s0_set = head_set;
    end else begin
      s0_set = req_set;
    end
  end

  assign tag_rd_valid_o = s0_any;
  assign tag_rd_set_o   = s0_set;
  assign cam_valid_o    = sel_client || sel_retry || sel_host || sel_maint;
  assign cam_line_o     = s0_req.line;
  assign cam_set_o      = s0_set;

  // shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_wait_q <= '0;
      scrub_wait_q  <= '0;
      maint_wait_q  <= '0;
      hreq_wait_q   <= '0;
      turn_wait_q   <= '0;
    end else begin
      if (sel_client) begin
        client_wait_q <= '0;
      end else if (req_valid_i && can_client && !client_boost) begin
        client_wait_q <= client_wait_q + 1'b1;
      end
      if (sel_scrub) begin
        scrub_wait_q <= '0;
      end else if (want_scrub && !scrub_boost) begin
        scrub_wait_q <= scrub_wait_q + 1'b1;
      end
      if (sel_maint) begin
        maint_wait_q <= '0;
      end else if (maint_want_i && !maint_boost) begin
        maint_wait_q <= maint_wait_q + 1'b1;
      end
      if (sel_hreq || !hreq_ready) begin
        hreq_wait_q <= '0;
      end else if (!hreq_boost) begin
        hreq_wait_q <= hreq_wait_q + 1'b1;
      end
      if (sel_retry || !turn_ready) begin
        turn_wait_q <= '0;
      end else if (!turn_boost) begin
        turn_wait_q <= turn_wait_q + 1'b1;
      end
    end
  end

  // S0 to S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_src_q   <= SrcClient;
      p1_set_q   <= '0;
    end else begin
      p1_valid_q <= s0_any;
      if (s0_any) begin
        if (sel_hreq) begin
          p1_src_q <= SrcHreq;
        end else if (sel_hwb) begin
          p1_src_q <= SrcHwb;
        end else if (sel_hrsp) begin
          p1_src_q <= SrcHrsp;
        end else begin
          p1_src_q <= sel_inst ? SrcInst : (sel_scrub ? SrcScrub : (sel_maint ? SrcMaint : SrcClient));
        end
        p1_set_q <= s0_set;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_any) begin
      p1_req_q  <= s0_req;
      p1_slot_q <= sel_retry ? rq_head_slot_i : rq_free_slot_i;
      p1_inst_q <= inst_i;
      p1_agent_q <= s0_agent;
      p1_hop_q   <= s0_hop;
    end
  end

  // A host pass that must wait naps a few cycles, or until something that
  // can unblock it happens, so it does not take every slot it could.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hreq_nap_q <= '0;
      hwb_nap_q  <= '0;
      hrsp_nap_q <= '0;
    end else begin
      if (host_nap_i && (p2_src_i == SrcHreq)) begin
        hreq_nap_q <= 4'(HostNapCycles);
      end else if (host_wake_i) begin
        hreq_nap_q <= '0;
      end else if (hreq_nap_q != '0) begin
        hreq_nap_q <= hreq_nap_q - 1'b1;
      end
      if (host_nap_i && (p2_src_i == SrcHwb)) begin
        hwb_nap_q <= 4'(HostNapCycles);
      end else if (host_wake_i) begin
        hwb_nap_q <= '0;
      end else if (hwb_nap_q != '0) begin
        hwb_nap_q <= hwb_nap_q - 1'b1;
      end
      if (host_nap_i && (p2_src_i == SrcHrsp)) begin
        hrsp_nap_q <= 4'(HostNapCycles);
      end else if (host_wake_i) begin
        hrsp_nap_q <= '0;
      end else if (hrsp_nap_q != '0) begin
        hrsp_nap_q <= hrsp_nap_q - 1'b1;
      end
    end
  end

  assign req_masked_o = req_masked;
  assign scrub_take_o = sel_scrub;
  assign p1_valid_o   = p1_valid_q;
  assign p1_src_o     = p1_src_q;
  assign p1_set_o     = p1_set_q;
  assign p1_req_o     = p1_req_q;
  assign p1_slot_o    = p1_slot_q;
  assign p1_inst_o    = p1_inst_q;
  assign p1_agent_o   = p1_agent_q;
  assign p1_hop_o     = p1_hop_q;

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(OneSource, $onehot0({sel_client, sel_retry, sel_inst, sel_scrub, sel_maint, sel_host}))
`ifndef SYNTHESIS
  int unsigned maint_waited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_waited <= 0;
    end else if (!maint_want_i || sel_maint) begin
      maint_waited <= 0;
    end else if (s0_ok) begin
      maint_waited <= maint_waited + 1;
    end
  end

  // cycles held for a tag error are not counted
  `IA_ASSERT(MaintSlotWithin7, maint_waited < WalkShare + 3)

  int unsigned hreq_waited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hreq_waited <= 0;
    end else if (!hreq_ready || sel_hreq) begin
      hreq_waited <= 0;
    end else begin
      hreq_waited <= hreq_waited + 1;
    end
  end

  `IA_ASSERT(HostRequestSlotWithin16, hreq_waited < 16)

  int unsigned turn_waited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_waited <= 0;
    end else if (!turn_ready || sel_retry) begin
      turn_waited <= 0;
    end else begin
      turn_waited <= turn_waited + 1;
    end
  end

  `IA_ASSERT(TurnReplaySlotWithin21, turn_waited < 21)
`endif
  `IA_ASSERT(MaintTakenWhenBoosted, maint_boost && want_maint && !scrub_first |-> sel_maint)
  `IA_ASSERT(MaintShareOneInFour, maint_first |=> !maint_first [* WalkShare - 1])
  `IA_ASSERT(NoReadBeforeInit, tag_rd_valid_o |-> tag_init_done_i && !tag_rd_stall_i)
  `IA_ASSERT(NoAdjacentSameSet, tag_rd_valid_o && p1_valid_q |-> tag_rd_set_o != p1_set_q)
  `IA_ASSERT(RequestInSlice, req_valid_i && req_ready_o |-> slice_of(req_masked.line) == slice_t'(SliceId))
  `IA_ASSERT(StashIsFull, req_valid_i && (req_i.op == OpStash) |-> req_i.full)
  `IA_ASSERT_HANDSHAKE(ReqHandshake, req_valid_i, req_ready_o, req_i)
  `IA_ASSERT_HANDSHAKE(InstHandshake, inst_valid_i, inst_ready_o, inst_i)
  `IA_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `IA_ASSERT_KNOWN(TagReadKnown, tag_rd_valid_o)

endmodule
