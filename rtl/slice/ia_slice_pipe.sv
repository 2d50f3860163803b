// Slice request pipeline: arbitration, lookup, decision and tag row write.
module ia_slice_pipe
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth      = FullPaWidth,
  parameter int unsigned HitRspDepth  = 4,
  parameter int unsigned AckDepth     = 4,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice),
  localparam int unsigned SlotBits    = $clog2(RetryEntries)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // client requests
  input  logic                                  req_valid_i,
  output logic                                  req_ready_o,
  input  slice_req_t                            req_i,

  // host messages, taken when their pass completes
  input  logic                                  hreq_valid_i,
  output logic                                  hreq_ready_o,
  input  hreq_msg_t                             hreq_i,
  input  logic                                  hwb_valid_i,
  output logic                                  hwb_ready_o,
  input  hwb_msg_t                              hwb_i,
  input  logic                                  hrsp_valid_i,
  output logic                                  hrsp_ready_o,
  input  hrsp_msg_t                             hrsp_i,
  input  logic                                  hdat_valid_i,
  input  hdat_msg_t                             hdat_i,
  output logic                                  hdat_free_o,
  output logic                                  dbi_valid_o,
  input  logic                                  dbi_ready_i,
  output dbi_msg_t                              dbi_o,
  output logic                                  drsp_valid_o,
  input  logic                                  drsp_ready_i,
  output drsp_msg_t                             drsp_o,
  output logic                                  ddat_valid_o,
  input  logic                                  ddat_ready_i,
  output ddat_msg_t                             ddat_o,
  input  logic [NumAgents-1:0][PartBits-1:0]    agent_part_i,

  // read responses and write acks
  output logic                                  rsp_valid_o,
  input  logic                                  rsp_ready_i,
  output slice_rsp_t                            rsp_o,
  output logic                                  ack_valid_o,
  input  logic                                  ack_ready_i,
  output slice_ack_t                            ack_o,

  // tag array
  input  logic                                  tag_init_done_i,
  output logic                                  tag_rd_valid_o,
  output set_t                                  tag_rd_set_o,
  input  logic                                  tag_rd_stall_i,
  input  tag_code_row_t                         tag_rd_row_i,
  input  tag_row_t                              tag_rd_fixed_i,
  input  logic          [NumWays-1:0]           tag_rd_corr_i,
  input  logic          [NumWays-1:0]           tag_rd_uncorr_i,
  output logic                                  tag_wr_valid_o,
  output set_t                                  tag_wr_set_o,
  output tag_row_t                              tag_wr_row_o,

  // data array port A
  output logic                                  dat_a_valid_o,
  input  logic                                  dat_a_ready_i,
  output dat_rd_req_t                           dat_a_req_o,
  input  logic                                  dat_a_rsp_valid_i,
  input  dat_rd_rsp_t                           dat_a_rsp_i,

  // miss path
  output logic                                  cam_valid_o,
  output la_t                                   cam_line_o,
  output set_t                                  cam_set_o,
  input  trk_cam_rsp_t                          cam_rsp_i,
  input  logic          [TrackerBits:0]         trk_free_i,
  input  logic                                  trk_host_free_i,
  output logic                                  alloc_host_o,
  output logic                                  alloc_valid_o,
  output trk_alloc_t                            alloc_o,
  input  trk_idx_t                              alloc_idx_i,
  output logic                                  coal_valid_o,
  output trk_idx_t                              coal_idx_o,
  output trk_waiter_t                           coal_waiter_o,
  input  logic                                  coal_accept_i,
  input  logic          [1:0]                   pool_cand_valid_i,
  input  pool_idx_t     [1:0]                   pool_cand_i,
  output logic          [1:0]                   pool_take_o,
  input  logic                                  inst_valid_i,
  output logic                                  inst_ready_o,
  input  trk_install_t                          inst_i,
  output logic                                  inst_done_o,
  output trk_idx_t                              inst_done_idx_o,
  input  logic                                  release_i,
  input  la_t                                   release_line_i,
  input  logic                                  pool_freed_i,
  input  logic          [PoolFreePorts-1:0]     pool_free_i,
  input  pool_idx_t     [PoolFreePorts-1:0]     pool_free_idx_i,
  output logic          [PoolBanks-1:0]         hb_next_bank_o,
  output logic                                  hb_valid_o,
  output pool_idx_t                             hb_entry_o,
  output logic                                  hb_half_o,
  output logic                                  hb_poison_o,
  output logic          [BeatBits-1:0]          hb_data_o,
  input  logic                                  miss_rsp_valid_i,
  output logic                                  miss_rsp_ready_o,
  input  slice_rsp_t                            miss_rsp_i,

  // configuration and status
  input  slice_cfg_t                            cfg_i,
  input  quota_flags_t                          quota_i,
  output occ_count_t    [NumParts-1:0]          occ_o,
  output logic                                  occ_approx_o,
  output slice_stat_t                           stat_o,
  output err_event_t                            err_o,
  output err_event_t                            err_host_o
);

  `include "ia_assert.svh"

  typedef enum logic [2:0] {
    SrcClient = 3'd0,
    SrcInst   = 3'd1,
    SrcScrub  = 3'd2,
    SrcHreq   = 3'd3,
    SrcHwb    = 3'd4,
    SrcHrsp   = 3'd5
  } src_e;

  localparam int unsigned LineBitsUsed = PaWidth - LineOffsetBits;
  localparam la_t         LineMask     = la_t'((64'(1) << LineBitsUsed) - 1);
  localparam int unsigned ScrubWaitMax = 63;
  localparam int unsigned ClientWaitMax = 3;
  localparam int unsigned HoldEntries = 8;
  localparam int unsigned HoldBits = $clog2(HoldEntries);
  localparam int unsigned HostNapCycles = 15;

  // Insertion values of a new line. A stash is read by a core soon after it
  // arrives, so it starts one step nearer to the head than other fills.
  localparam logic [RrpvBits-1:0] RrpvInsert      = 2'd2;
  localparam logic [RrpvBits-1:0] RrpvInsertStash = 2'd1;

  // ===========================================================================
  // RETRY QUEUE
  // ===========================================================================
  logic                rq_free_valid;
  logic [SlotBits-1:0] rq_free_slot;
  logic                rq_alloc;
  logic                rq_head_valid;
  logic [SlotBits-1:0] rq_head_slot;
  slice_req_t          rq_head_req;
  logic                rq_head_take;
  logic                rq_done_valid;
  logic                rq_done_retry;
  logic                rq_wake_now;
  logic                rq_wake_line;
  logic                rq_wake_release;
  logic                rq_wake_pool;
  logic                rq_wake_set;
  logic                rq_wake_slot;
  logic [SlotBits-1:0] rq_wake_behind;
  logic                rq_query_valid;
  logic                rq_query_match;
  logic [SlotBits-1:0] rq_query_behind;
  logic                rq_oldest_valid;
  logic [SlotBits-1:0] rq_oldest_slot;
  logic [SlotBits:0]   rq_count;
  slice_req_t          req_masked;

  // ===========================================================================
  // S0 ARBITRATION
  // ===========================================================================
  logic       p1_valid_q;
  src_e       p1_src_q;
  logic       p2_valid_q;
  src_e       p2_src_q;
  agent_t     p2_agent_q;
  logic [2:0] p2_hop_q;
  agent_t     p1_agent_q;
  logic [2:0] p1_hop_q;
  logic       host_nap;
  slice_req_t p1_req_q;
  logic [SlotBits-1:0] p1_slot_q;
  trk_install_t p1_inst_q;
  set_t       p1_set_q;

  logic       scrub_due;
  set_t       scrub_set;
  logic [5:0] scrub_wait_q;
  logic [1:0] client_wait_q;

  set_t req_set;
  set_t head_set;
  set_t hreq_set;
  set_t hwb_set;
  set_t hrsp_set;
  la_t  hreq_line;
  la_t  hwb_line;
  la_t  hrsp_line;
  logic want_hreq;
  logic want_hwb;
  logic want_hrsp;
  logic want_higher;
  logic sel_hreq;
  logic sel_hwb;
  logic sel_hrsp;
  logic sel_host;
  logic hreq_flight;
  logic hwb_flight;
  logic hrsp_flight;
  logic [3:0] hreq_nap_q;
  logic [3:0] hwb_nap_q;
  logic [3:0] hrsp_nap_q;
  logic host_wake;
  logic s0_ok;

  // host holds and GO data
  logic                    hold_rel_valid;
  la_t                     hold_rel_line;
  logic                    hold_rel_taken;
  logic                    rq_release;
  la_t                     rq_release_line;
  logic                    go_head_valid;
  tid_t                    go_head_tag;
  logic [LineBits-1:0]     go_head_data;
  logic [BeatsPerLine-1:0] go_head_poison;
  logic                    go_head_pop;
  logic can_client;
  logic want_inst;
  logic want_retry;
  logic want_scrub;
  logic scrub_boost;
  logic client_boost;
  logic scrub_first;
  logic client_first;
  logic sel_client;
  logic sel_retry;
  logic sel_inst;
  logic sel_scrub;
  logic s0_any;

  always_comb begin
    req_masked      = req_i;
    req_masked.line = req_i.line & LineMask;
  end

  assign req_set  = set_of(req_masked.line, SetBits);
  assign head_set = set_of(rq_head_req.line, SetBits);

  // host messages stay at the port until their pass completes
  assign hreq_line = hreq_i.line & LineMask;
  assign hwb_line  = hwb_i.line & LineMask;
  assign hrsp_line = hrsp_i.line & LineMask;
  assign hreq_set  = set_of(hreq_line, SetBits);
  assign hwb_set   = set_of(hwb_line, SetBits);
  assign hrsp_set  = set_of(hrsp_line, SetBits);

  assign hreq_flight = (p1_valid_q && (p1_src_q == SrcHreq)) || (p2_valid_q && (p2_src_q == SrcHreq));
  assign hwb_flight  = (p1_valid_q && (p1_src_q == SrcHwb)) || (p2_valid_q && (p2_src_q == SrcHwb));
  assign hrsp_flight = (p1_valid_q && (p1_src_q == SrcHrsp)) || (p2_valid_q && (p2_src_q == SrcHrsp));

  // A pass never enters S0 for the set of the pass in S1. The older pass
  // writes its row from S2 in the cycle of the younger read, and the tag
  // array forwards that write, so no row bypass is needed.
  assign s0_ok        = tag_init_done_i && !tag_rd_stall_i;
  assign can_client   = s0_ok && rq_free_valid && !(p1_valid_q && (p1_set_q == req_set));
  assign want_inst    = inst_valid_i && s0_ok && !(p1_valid_q && (p1_set_q == inst_i.set));
  assign want_retry   = rq_head_valid && s0_ok && !(p1_valid_q && (p1_set_q == head_set));
  assign want_scrub   = scrub_due && s0_ok && !(p1_valid_q && (p1_set_q == scrub_set));
  assign want_hreq    = hreq_valid_i && s0_ok && !hreq_flight && (hreq_nap_q == '0)
                        && !(p1_valid_q && (p1_set_q == hreq_set));
  assign want_hwb     = hwb_valid_i && s0_ok && !hwb_flight && (hwb_nap_q == '0)
                        && !(p1_valid_q && (p1_set_q == hwb_set));
  assign want_hrsp    = hrsp_valid_i && s0_ok && !hrsp_flight && (hrsp_nap_q == '0)
                        && !(p1_valid_q && (p1_set_q == hrsp_set));
  assign want_higher  = want_hrsp || want_hwb || want_inst || want_retry || want_hreq;
  assign scrub_boost  = (scrub_wait_q == 6'(ScrubWaitMax));
  assign client_boost = (client_wait_q == 2'(ClientWaitMax));

  assign scrub_first  = scrub_boost && want_scrub;
  assign client_first = client_boost && can_client && req_valid_i && !scrub_first;
  // host responses, host writebacks, installs, retries, host requests,
  // client requests, scrub
  assign sel_client   = client_first
                        || (!scrub_first && !want_higher && can_client && req_valid_i);
  assign sel_hrsp     = !scrub_first && !client_first && want_hrsp;
  assign sel_hwb      = !scrub_first && !client_first && !want_hrsp && want_hwb;
  assign sel_inst     = !scrub_first && !client_first && !want_hrsp && !want_hwb && want_inst;
  assign sel_retry    = !scrub_first && !client_first && !want_hrsp && !want_hwb && !want_inst
                        && want_retry;
  assign sel_hreq     = !scrub_first && !client_first && !want_hrsp && !want_hwb && !want_inst
                        && !want_retry && want_hreq;
  assign sel_host     = sel_hreq || sel_hwb || sel_hrsp;
  assign sel_scrub    = scrub_first
                        || (!client_first && !want_higher && !(can_client && req_valid_i)
                            && want_scrub);
  assign s0_any       = sel_client || sel_retry || sel_inst || sel_scrub || sel_host;

  assign req_ready_o  = can_client && !scrub_first && (client_boost || !want_higher);
  assign inst_ready_o = s0_ok && !(p1_valid_q && (p1_set_q == inst_i.set)) && !scrub_first
                        && !(client_boost && can_client && req_valid_i) && !want_hrsp && !want_hwb;

  assign rq_alloc     = sel_client;
  assign rq_head_take = sel_retry;

  // tag read and tracker lookup
  set_t       s0_set;
  slice_req_t s0_req;

  slice_req_t host_req;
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

  always_comb begin
    s0_req = sel_retry ? rq_head_req : (sel_host ? host_req : req_masked);
    if (sel_host) begin
      s0_set = set_of(host_line, SetBits);
    end else if (sel_inst) begin
      s0_set = inst_i.set;
    end else if (sel_scrub) begin
      s0_set = scrub_set;
    end else if (sel_retry) begin
      s0_set = head_set;
    end else begin
      s0_set = req_set;
    end
  end

  assign tag_rd_valid_o = s0_any;
  assign tag_rd_set_o   = s0_set;
  assign cam_valid_o    = sel_client || sel_retry || sel_host;
  assign cam_line_o     = s0_req.line;
  assign cam_set_o      = s0_set;

  // shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_wait_q <= '0;
      scrub_wait_q  <= '0;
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
          p1_src_q <= sel_inst ? SrcInst : (sel_scrub ? SrcScrub : SrcClient);
        end
        p1_set_q <= s0_set;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_any) begin
      p1_req_q  <= s0_req;
      p1_slot_q <= sel_retry ? rq_head_slot : rq_free_slot;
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
      if (host_nap && (p2_src_q == SrcHreq)) begin
        hreq_nap_q <= 4'(HostNapCycles);
      end else if (host_wake) begin
        hreq_nap_q <= '0;
      end else if (hreq_nap_q != '0) begin
        hreq_nap_q <= hreq_nap_q - 1'b1;
      end
      if (host_nap && (p2_src_q == SrcHwb)) begin
        hwb_nap_q <= 4'(HostNapCycles);
      end else if (host_wake) begin
        hwb_nap_q <= '0;
      end else if (hwb_nap_q != '0) begin
        hwb_nap_q <= hwb_nap_q - 1'b1;
      end
      if (host_nap && (p2_src_q == SrcHrsp)) begin
        hrsp_nap_q <= 4'(HostNapCycles);
      end else if (host_wake) begin
        hrsp_nap_q <= '0;
      end else if (hrsp_nap_q != '0) begin
        hrsp_nap_q <= hrsp_nap_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // S1 LOOKUP
  // ===========================================================================
  // Pass decided in the previous cycle. Its tracker entry is not yet visible
  // to a lookup made in the cycle it allocated, so the pass two behind it
  // compares against it here.
  logic      d1_lock_q;
  la_t       d1_line_q;
  logic      d1_victim_valid_q;
  la_t       d1_victim_line_q;
  logic      d1_way_valid_q;
  set_t      d1_set_q;
  way_t      d1_way_q;
  logic      d1_coal_q;
  trk_idx_t  d1_idx_q;

  tag_t               p1_tag;
  tag_row_t           raw_row;
  tag_row_t           fixed_row;
  logic [NumWays-1:0] hit_vec;
  logic [NumWays-1:0] pend_vec;
  logic [NumWays-1:0] err_vec;
  logic               err_any;
  logic               unc_any;
  way_t               hit_way;
  way_t               err_way;
  logic               p1_client;
  logic               d1_line_match;
  logic               d1_set_match;
  logic [NumWays-1:0] excl;
  logic               errset_hit;

  assign p1_tag    = tag_of(p1_req_q.line, SetBits);
  assign p1_client = p1_valid_q && (p1_src_q == SrcClient);
  assign err_vec   = tag_rd_corr_i | tag_rd_uncorr_i;
  assign err_any   = p1_valid_q && (err_vec != '0);
  assign unc_any   = (tag_rd_uncorr_i != '0);

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      raw_row[w]   = tag_rd_row_i[w].entry;
      fixed_row[w] = tag_rd_fixed_i[w];
      if (tag_rd_uncorr_i[w]) fixed_row[w].disabled = 1'b1;
      hit_vec[w]  = (raw_row[w].tag == p1_tag) && !raw_row[w].disabled
                    && ((raw_row[w].state == StC) || (raw_row[w].state == StD));
      pend_vec[w] = (raw_row[w].tag == p1_tag) && !raw_row[w].disabled && (raw_row[w].state == StP);
    end
  end

  // lowest way of each vector
  always_comb begin
    hit_way = '0;
    err_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (hit_vec[w]) hit_way = way_t'(unsigned'(w));
      if (tag_rd_uncorr_i[w] || (!unc_any && tag_rd_corr_i[w])) err_way = way_t'(unsigned'(w));
    end
  end

  assign d1_line_match = d1_lock_q && ((p1_req_q.line == d1_line_q)
                                       || (d1_victim_valid_q && (p1_req_q.line == d1_victim_line_q)));
  assign d1_set_match  = d1_way_valid_q && (d1_set_q == p1_set_q);

  logic [NumWays-1:0] hold_busy;

  always_comb begin
    excl = cam_rsp_i.busy_ways | hold_busy;
    if (d1_set_match) excl[d1_way_q] = 1'b1;
  end

  assign rq_query_valid = p1_client;

  // S1 to S2
  slice_req_t         p2_req_q;
  logic [SlotBits-1:0] p2_slot_q;
  trk_install_t       p2_inst_q;
  set_t               p2_set_q;
  tag_row_t           p2_row_q;
  logic               p2_err_q;
  logic               p2_unc_q;
  way_t               p2_err_way_q;
  part_t              p2_unc_part_q;
  logic               p2_unc_counted_q;
  logic               p2_hit_q;
  way_t               p2_hit_way_q;
  logic               p2_pend_q;
  logic               p2_lock_q;
  logic               p2_coal_ok_q;
  trk_idx_t           p2_coal_idx_q;
  logic [NumWays-1:0] p2_excl_q;
  logic               p2_order_q;
  logic [SlotBits-1:0] p2_behind_q;
  logic               p2_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_src_q   <= SrcClient;
      p2_err_q   <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_src_q <= p1_src_q;
        p2_err_q <= err_any;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_req_q         <= p1_req_q;
      p2_agent_q       <= p1_agent_q;
      p2_hop_q         <= p1_hop_q;
      p2_slot_q        <= p1_slot_q;
      p2_inst_q        <= p1_inst_q;
      p2_set_q         <= p1_set_q;
      p2_row_q         <= err_any ? fixed_row : raw_row;
      p2_unc_q         <= unc_any;
      p2_err_way_q     <= err_way;
      p2_unc_part_q    <= raw_row[err_way].part;
      p2_unc_counted_q <= unc_any && (raw_row[err_way].state != StI);
      p2_hit_q         <= (hit_vec != '0);
      p2_hit_way_q     <= hit_way;
      p2_pend_q        <= (pend_vec != '0);
      p2_lock_q        <= cam_rsp_i.match || d1_line_match;
      p2_coal_ok_q     <= cam_rsp_i.match ? cam_rsp_i.coalesce : (d1_line_match && d1_coal_q
                                                                   && (p1_req_q.line == d1_line_q));
      p2_coal_idx_q    <= cam_rsp_i.match ? cam_rsp_i.idx : d1_idx_q;
      p2_excl_q        <= excl;
      p2_order_q       <= rq_query_match;
      p2_behind_q      <= rq_query_behind;
      p2_poison_q      <= errset_hit;
    end
  end

  // ===========================================================================
  // S2 DECISION
  // ===========================================================================
  logic             p2_client;
  logic             p2_read;
  logic             p2_stash;
  logic             victim_valid;
  way_t             victim_way;
  logic [NumWays-1:0] age_mask;
  logic [RrpvBits-1:0] age_amount;
  tag_entry_t       victim_entry;
  logic             victim_dirty;
  la_t              victim_line;
  logic             credit_ok;
  logic             ack_ok;
  logic             ack_push;
  logic [$clog2(AckDepth+1)-1:0] ack_count;
  slice_ack_t       ack_in;

  logic             occ_inc_valid;
  part_t            occ_inc_part;
  logic             occ_dec_valid;
  part_t            occ_dec_part;

  logic             wh_trk_q;
  logic             wh_pool_q;
  logic [SlotBits-1:0] wh_slot_q;
  logic             is_withholder;
  logic             trk_ok;
  logic             pool_ok;

  assign p2_client = p2_valid_q && (p2_src_q == SrcClient);
  assign p2_read   = (p2_req_q.op == OpRead);
  assign p2_stash  = (p2_req_q.op == OpStash);

  // host side of the pass
  logic               p2_hreq;
  logic               p2_host;
  logic               host_held;
  logic               host_free;
  logic               host_valid;
  dir_pass_e          host_pass;
  logic               host_can_alloc;
  logic               host_done;
  logic               host_alloc;
  logic               host_dir_write;
  logic [NumAgents-1:0] host_sharers;
  logic               host_owner;
  logic               host_go;
  logic [HoldBits-1:0] host_go_idx;
  logic               victim_shared;
  logic               evict_valid;
  logic               host_data_alloc;
  logic               host_data_line;
  pool_idx_t          host_data_entry;
  logic               host_data_trk_ok;
  logic               client_dir_ok;

  assign p2_hreq = p2_valid_q && (p2_src_q == SrcHreq);
  assign p2_host = p2_valid_q && (p2_src_q inside {SrcHreq, SrcHwb, SrcHrsp});

  ia_part_repl u_part_repl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_i         (p2_row_q),
    .part_i        (p2_req_q.part),
    .excl_i        (p2_excl_q),
    .quota_i       (quota_i),
    .victim_valid_o(victim_valid),
    .victim_way_o  (victim_way),
    .age_mask_o    (age_mask),
    .age_amount_o  (age_amount),
    .inc_valid_i   (occ_inc_valid),
    .inc_part_i    (occ_inc_part),
    .dec_valid_i   (occ_dec_valid),
    .dec_part_i    (occ_dec_part),
    .occ_o         (occ_o)
  );

  assign victim_entry  = p2_row_q[victim_way];
  assign victim_dirty  = (victim_entry.state == StD);
  assign victim_shared = (victim_entry.state inside {StC, StD}) && (victim_entry.sharers != '0);
  assign victim_line  = la_of(victim_entry.tag, p2_set_q, slice_t'(SliceId), SetBits);

  // resources, with the withhold rule for the oldest waiting pass
  assign is_withholder = (wh_trk_q || wh_pool_q) && (p2_slot_q == wh_slot_q);
  assign trk_ok        = (trk_free_i != '0) && (!wh_trk_q || is_withholder);
  assign pool_ok       = !wh_pool_q || is_withholder;

  // decision
  logic          success;
  logic          do_read_hit;
  logic          do_alloc;
  logic          do_coal;
  logic          do_row_write;
  logic          short_trk;
  logic          short_pool;
  trk_kind_e     kind;
  logic          need_trk;
  logic          need_fill;
  logic          need_victim;
  logic          pool_have;
  logic [1:0]    take;
  pool_idx_t     fill_pool;
  pool_idx_t     victim_pool;
  tag_row_t      new_row;
  tag_entry_t    new_entry;
  logic          miss_alloc;

  always_comb begin
    kind        = TrkReadMiss;
    need_trk    = 1'b0;
    need_fill   = 1'b0;
    need_victim = 1'b0;
    miss_alloc  = 1'b0;
    if (p2_host && (p2_src_q != SrcHreq)) begin
      // host data into the resident line, or through to memory
      kind     = host_data_line ? TrkWriteHit : TrkWriteThrough;
      need_trk = 1'b1;
    end else if (p2_hit_q) begin
      kind     = TrkWriteHit;
      need_trk = !p2_read;
    end else if (victim_valid) begin
      miss_alloc  = 1'b1;
      need_trk    = 1'b1;
      need_victim = victim_dirty;
      if (p2_hreq) begin
        kind      = TrkHostFill;
        need_fill = 1'b1;
      end else if (p2_read) begin
        kind      = TrkReadMiss;
        need_fill = 1'b1;
      end else if (p2_req_q.full) begin
        kind = TrkWriteAlloc;
      end else begin
        kind      = TrkWriteMiss;
        need_fill = 1'b1;
      end
    end else begin
      need_trk = 1'b1;
      if (p2_read) begin
        kind      = TrkReadBypass;
        need_fill = 1'b1;
      end else begin
        kind = TrkWriteThrough;
      end
    end
  end

  // pool candidates: fill first, victim on the other candidate
  always_comb begin
    take        = '0;
    fill_pool   = pool_cand_i[0];
    victim_pool = pool_cand_i[1];
    pool_have   = 1'b1;
    if (need_fill && need_victim) begin
      pool_have = pool_cand_valid_i[0] && pool_cand_valid_i[1];
      take      = 2'b11;
    end else if (need_fill || need_victim) begin
      pool_have   = pool_cand_valid_i[0] || pool_cand_valid_i[1];
      take        = pool_cand_valid_i[0] ? 2'b01 : 2'b10;
      fill_pool   = pool_cand_valid_i[0] ? pool_cand_i[0] : pool_cand_i[1];
      victim_pool = fill_pool;
    end
  end

  always_comb begin
    success     = 1'b0;
    do_read_hit = 1'b0;
    do_alloc    = 1'b0;
    do_coal     = 1'b0;
    short_trk   = 1'b0;
    short_pool  = 1'b0;
    rq_wake_now     = 1'b0;
    rq_wake_line    = 1'b0;
    rq_wake_release = 1'b0;
    rq_wake_pool    = 1'b0;
    rq_wake_set     = 1'b0;
    rq_wake_slot    = 1'b0;
    if (p2_client) begin
      if (p2_err_q) begin
        // corrected row goes back first, then the pass is replayed
        rq_wake_now = 1'b1;
      end else if (p2_order_q) begin
        rq_wake_slot = 1'b1;
      end else if (p2_lock_q) begin
        if (p2_read && p2_coal_ok_q) begin
          do_coal     = 1'b1;
          success     = coal_accept_i;
          rq_wake_line = !coal_accept_i;
        end else begin
          rq_wake_line = 1'b1;
        end
      end else if (p2_pend_q) begin
        rq_wake_line = 1'b1;
        rq_wake_set  = 1'b1;
      end else if (host_held) begin
        rq_wake_line = 1'b1;
      end else if (p2_hit_q && !client_dir_ok) begin
        // back-invalidates sent, or no hold entry left to send them from
        rq_wake_line    = host_free;
        rq_wake_release = !host_free;
      end else if (p2_hit_q && p2_read) begin
        if (dat_a_ready_i && credit_ok) begin
          do_read_hit = 1'b1;
          success     = 1'b1;
        end else begin
          rq_wake_now = 1'b1;
        end
      end else begin
        short_trk  = need_trk && !trk_ok;
        short_pool = (need_fill || need_victim) && !(pool_have && pool_ok);
        if (miss_alloc && victim_shared && !host_free) begin
          rq_wake_release = 1'b1;
        end else if (!short_trk && !short_pool && (p2_read || ack_ok)) begin
          do_alloc = 1'b1;
          success  = 1'b1;
        end else begin
          rq_wake_release = short_trk;
          rq_wake_pool    = short_pool;
          rq_wake_now     = !short_trk && !short_pool;
        end
      end
    end else if (host_alloc || host_data_alloc) begin
      do_alloc = 1'b1;
    end
  end

  // ===========================================================================
  // HOST DECISIONS
  // ===========================================================================
  // Client hits ask the directory engine before they proceed; misses have
  // no directory. A host request's miss allocates through the same path.
  logic client_dir_pass;

  assign client_dir_pass = p2_client && !p2_err_q && !p2_order_q && !p2_lock_q && !p2_pend_q
                           && !host_held && p2_hit_q;
  assign client_dir_ok   = host_done;
  assign host_valid      = (p2_host && !p2_err_q) || client_dir_pass;
  assign host_can_alloc  = victim_valid && trk_ok && pool_have && pool_ok
                           && (!victim_shared || host_free);
  assign evict_valid     = do_alloc && miss_alloc && victim_shared;
  assign host_data_trk_ok = ((trk_free_i != '0) && !wh_trk_q) || trk_host_free_i;
  assign host_nap        = p2_host && !host_done;
  assign host_wake       = release_i || hold_rel_valid || inst_done_o || pool_freed_i;

  always_comb begin
    unique case (p2_src_q)
      SrcHreq: host_pass = DirHostReq;
      SrcHwb:  host_pass = DirHostWb;
      SrcHrsp: host_pass = DirHostRsp;
      default: host_pass = p2_read ? DirClientRd : DirClientWr;
    endcase
  end

  assign hreq_ready_o = p2_valid_q && (p2_src_q == SrcHreq) && host_done;
  assign hwb_ready_o  = p2_valid_q && (p2_src_q == SrcHwb) && host_done;
  assign hrsp_ready_o = p2_valid_q && (p2_src_q == SrcHrsp) && host_done;

  assign rq_done_valid  = p2_client;
  assign rq_done_retry  = !success;
  assign rq_wake_behind = p2_behind_q;

  function automatic logic [RrpvBits-1:0] aged(logic [RrpvBits-1:0] rrpv,
                                               logic [RrpvBits-1:0] amount);
    logic [RrpvBits:0] sum;
    sum = {1'b0, rrpv} + {1'b0, amount};
    return sum[RrpvBits] ? RrpvBits'(RrpvMax) : sum[RrpvBits-1:0];
  endfunction

  // new entry of a miss
  always_comb begin
    new_entry          = '0;
    new_entry.tag      = tag_of(p2_req_q.line, SetBits);
    new_entry.state    = StP;
    new_entry.part     = p2_req_q.part;
    new_entry.rrpv     = p2_stash ? RrpvInsertStash : RrpvInsert;
  end

  // row write
  always_comb begin
    new_row      = p2_row_q;
    do_row_write = 1'b0;
    if (p2_valid_q) begin
      if (p2_err_q) begin
        do_row_write = 1'b1;
      end
      if (p2_src_q == SrcInst) begin
        do_row_write = 1'b1;
        if (!new_row[p2_inst_q.way].disabled) begin
          new_row[p2_inst_q.way].state = p2_inst_q.dirty ? StD : StC;
        end
      end
      if (do_read_hit && (p2_row_q[p2_hit_way_q].rrpv != '0)) begin
        do_row_write                = 1'b1;
        new_row[p2_hit_way_q].rrpv = '0;
      end
      if (do_alloc && p2_hit_q) begin
        do_row_write                 = 1'b1;
        new_row[p2_hit_way_q].state = StD;
        new_row[p2_hit_way_q].rrpv  = '0;
      end
      if (do_alloc && miss_alloc) begin
        do_row_write = 1'b1;
        for (int unsigned w = 0; w < NumWays; w++) begin
          if (age_mask[w]) new_row[w].rrpv = aged(new_row[w].rrpv, age_amount);
        end
        new_row[victim_way] = new_entry;
      end
      if (host_dir_write && p2_hit_q) begin
        do_row_write                   = 1'b1;
        new_row[p2_hit_way_q].sharers = host_sharers;
        new_row[p2_hit_way_q].owner   = host_owner;
      end
      if (host_go) begin
        new_row[p2_hit_way_q].rrpv = '0;
      end
    end
  end

  assign tag_wr_valid_o = do_row_write;
  assign tag_wr_set_o   = p2_set_q;
  assign tag_wr_row_o   = new_row;

  // data array read of a hit
  // The read is offered only while the registered a_ready_o is high, so it is
  // always taken in the cycle it is decided; otherwise the pass retries.
  // A GO's read carries the top tag bit and its hold entry.
  dat_tag_t host_tag;

  assign host_tag         = dat_tag_t'(host_go_idx) | (dat_tag_t'(1) << (DatTagBits - 1));
  assign dat_a_valid_o    = do_read_hit || host_go;
  assign dat_a_req_o.set  = p2_set_q;
  assign dat_a_req_o.way  = p2_hit_way_q;
  assign dat_a_req_o.tag  = host_go ? host_tag : dat_tag_t'({p2_req_q.port, p2_req_q.tid});

  // tracker allocation
  always_comb begin
    alloc_o              = '0;
    alloc_o.kind         = kind;
    alloc_o.line         = p2_req_q.line;
    alloc_o.set          = p2_set_q;
    alloc_o.way          = p2_hit_q ? p2_hit_way_q : victim_way;
    alloc_o.part         = p2_req_q.part;
    alloc_o.victim_valid = miss_alloc && victim_dirty;
    alloc_o.victim_line  = victim_line;
    alloc_o.victim_way   = victim_way;
    alloc_o.fill_pool    = need_fill ? fill_pool : '0;
    alloc_o.victim_pool  = need_victim ? victim_pool : '0;
    alloc_o.data_pool    = host_data_alloc ? host_data_entry : p2_req_q.pool;
    alloc_o.data_full    = host_data_alloc || p2_req_q.full;
    alloc_o.port         = p2_req_q.port;
    alloc_o.tid          = p2_req_q.tid;
    alloc_o.poison_fill  = p2_poison_q;
  end

  assign alloc_valid_o = do_alloc;
  assign alloc_host_o  = host_data_alloc;
  assign pool_take_o   = do_alloc ? take : 2'b00;

  // coalescing
  assign coal_valid_o       = do_coal;
  assign coal_idx_o         = p2_coal_idx_q;
  assign coal_waiter_o.port = p2_req_q.port;
  assign coal_waiter_o.tid  = p2_req_q.tid;

  // install done
  assign inst_done_o     = p2_valid_q && (p2_src_q == SrcInst);
  assign inst_done_idx_o = p2_inst_q.idx;

  // acks
  assign ack_push   = do_alloc && !p2_read;
  assign ack_in.port = p2_req_q.port;
  assign ack_in.tid  = p2_req_q.tid;

  ia_fifo #(
    .Depth(AckDepth),
    .T    (slice_ack_t)
  ) u_ack_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (ack_push),
    .in_ready_o (ack_ok),
    .in_data_i  (ack_in),
    .out_valid_o(ack_valid_o),
    .out_ready_i(ack_ready_i),
    .out_data_o (ack_o),
    .count_o    (ack_count)
  );

  // occupancy
  assign occ_inc_valid = do_alloc && miss_alloc;
  assign occ_inc_part  = p2_req_q.part;
  assign occ_dec_valid = (do_alloc && miss_alloc && (victim_entry.state != StI))
                         || (p2_valid_q && p2_err_q && p2_unc_counted_q);
  assign occ_dec_part  = p2_err_q ? p2_unc_part_q : victim_entry.part;

  // pass record for the next lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_lock_q         <= 1'b0;
      d1_victim_valid_q <= 1'b0;
      d1_way_valid_q    <= 1'b0;
      d1_coal_q         <= 1'b0;
    end else begin
      d1_lock_q         <= do_alloc;
      d1_victim_valid_q <= do_alloc && miss_alloc && victim_dirty;
      d1_way_valid_q    <= do_alloc && (p2_hit_q || miss_alloc);
      d1_coal_q         <= do_alloc && (kind == TrkReadMiss);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_alloc) begin
      d1_line_q        <= p2_req_q.line;
      d1_victim_line_q <= victim_line;
      d1_set_q         <= p2_set_q;
      d1_way_q         <= p2_hit_q ? p2_hit_way_q : victim_way;
      d1_idx_q         <= alloc_idx_i;
    end
  end

  // withhold rule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wh_trk_q  <= 1'b0;
      wh_pool_q <= 1'b0;
      wh_slot_q <= '0;
    end else if (p2_client && !p2_err_q) begin
      if ((short_trk || short_pool) && rq_oldest_valid && (rq_oldest_slot == p2_slot_q)) begin
        wh_trk_q  <= short_trk;
        wh_pool_q <= short_pool;
        wh_slot_q <= p2_slot_q;
      end else if (is_withholder) begin
        wh_trk_q  <= 1'b0;
        wh_pool_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // ERRORS AND SCRUB
  // ===========================================================================
  la_t err_line;

  assign err_line = (p2_src_q == SrcInst) ? p2_inst_q.line
                    : ((p2_src_q == SrcClient) ? p2_req_q.line : '0);

  ia_slice_pipe_err #(
    .SetsPerSlice(SetsPerSlice)
  ) u_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .query_set_i   (p1_set_q),
    .query_listed_o(errset_hit),
    .ev_valid_i    (p2_valid_q && p2_err_q),
    .ev_uncorr_i   (p2_unc_q),
    .ev_listed_i   (p2_poison_q),
    .ev_line_i     (err_line),
    .ev_set_i      (p2_set_q),
    .ev_way_i      (p2_err_way_q),
    .err_o         (err_o),
    .occ_approx_o  (occ_approx_o),
    .scrub_take_i  (sel_scrub),
    .scrub_due_o   (scrub_due),
    .scrub_set_o   (scrub_set)
  );

  // ===========================================================================
  // QUEUES
  // ===========================================================================
  ia_retry_queue #(
    .Entries(RetryEntries),
    .SetBits(SetBits)
  ) u_retry_queue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_valid_o   (rq_free_valid),
    .free_slot_o    (rq_free_slot),
    .alloc_i        (rq_alloc),
    .alloc_req_i    (req_masked),
    .head_valid_o   (rq_head_valid),
    .head_slot_o    (rq_head_slot),
    .head_req_o     (rq_head_req),
    .head_take_i    (rq_head_take),
    .done_valid_i   (rq_done_valid),
    .done_slot_i    (p2_slot_q),
    .done_retry_i   (rq_done_retry),
    .wake_now_i     (rq_wake_now),
    .wake_line_i    (rq_wake_line),
    .wake_release_i (rq_wake_release),
    .wake_pool_i    (rq_wake_pool),
    .wake_set_i     (rq_wake_set),
    .wake_slot_i    (rq_wake_slot),
    .wake_behind_i  (rq_wake_behind),
    .release_i      (rq_release),
    .release_line_i (rq_release_line),
    .pool_freed_i   (pool_freed_i),
    .row_write_i    (tag_wr_valid_o),
    .row_set_i      (tag_wr_set_o),
    .query_valid_i  (rq_query_valid),
    .query_line_i   (p1_req_q.line),
    .query_slot_i   (p1_slot_q),
    .query_write_i  (p1_req_q.op != OpRead),
    .query_match_o  (rq_query_match),
    .query_behind_o (rq_query_behind),
    .oldest_valid_o (rq_oldest_valid),
    .oldest_slot_o  (rq_oldest_slot),
    .count_o        (rq_count)
  );

  ia_slice_pipe_rsp #(
    .Depth(HitRspDepth)
  ) u_rsp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue_i        (do_read_hit || host_go),
    .credit_ok_o    (credit_ok),
    .dat_rsp_valid_i(dat_a_rsp_valid_i),
    .dat_rsp_i      (dat_a_rsp_i),
    .miss_valid_i   (miss_rsp_valid_i),
    .miss_ready_o   (miss_rsp_ready_o),
    .miss_rsp_i     (miss_rsp_i),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_ready_i    (rsp_ready_i),
    .rsp_o          (rsp_o),
    .go_valid_o     (go_head_valid),
    .go_tag_o       (go_head_tag),
    .go_data_o      (go_head_data),
    .go_poison_o    (go_head_poison),
    .go_pop_i       (go_head_pop)
  );

  // ===========================================================================
  // HOST SIDE
  // ===========================================================================

  ia_slice_pipe_host #(
    .SetsPerSlice(SetsPerSlice),
    .HoldEntries (HoldEntries)
  ) u_host (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .look_valid_i (p1_valid_q),
    .look_agent_i (p1_agent_q),
    .look_line_i  (p1_req_q.line),
    .look_set_i   (p1_set_q),
    .look_busy_o  (hold_busy),
    .pass_valid_i (host_valid),
    .pass_i       (host_pass),
    .agent_i      (p2_agent_q),
    .op_i         (p2_hop_q),
    .line_i       (p2_req_q.line),
    .resident_i   (p2_hit_q),
    .way_i        (p2_hit_way_q),
    .entry_i      (p2_row_q[p2_hit_way_q]),
    .client_lock_i(p2_lock_q || p2_pend_q),
    .can_alloc_i  (host_can_alloc),
    .go_res_ok_i  (dat_a_ready_i && credit_ok),
    .data_trk_ok_i(host_data_trk_ok),
    .held_o       (host_held),
    .free_ok_o    (host_free),
    .done_o       (host_done),
    .alloc_o      (host_alloc),
    .dir_write_o  (host_dir_write),
    .sharers_o    (host_sharers),
    .owner_o      (host_owner),
    .go_read_o    (host_go),
    .go_idx_o     (host_go_idx),
    .data_alloc_o (host_data_alloc),
    .data_line_o  (host_data_line),
    .data_entry_o (host_data_entry),
    .hdat_valid_i (hdat_valid_i),
    .hdat_i       (hdat_i),
    .hdat_free_o  (hdat_free_o),
    .hb_next_bank_o(hb_next_bank_o),
    .hb_valid_o   (hb_valid_o),
    .hb_entry_o   (hb_entry_o),
    .hb_half_o    (hb_half_o),
    .hb_poison_o  (hb_poison_o),
    .hb_data_o    (hb_data_o),
    .pool_free_i  (pool_free_i),
    .pool_free_idx_i(pool_free_idx_i),
    .evict_valid_i(evict_valid),
    .evict_line_i (victim_line),
    .evict_way_i  (victim_way),
    .evict_entry_i(victim_entry),
    .rel_valid_o  (hold_rel_valid),
    .rel_line_o   (hold_rel_line),
    .rel_taken_i  (hold_rel_taken),
    .go_valid_i   (go_head_valid),
    .go_head_idx_i(go_head_tag[HoldBits-1:0]),
    .go_data_i    (go_head_data),
    .go_poison_i  (go_head_poison),
    .go_pop_o     (go_head_pop),
    .dbi_valid_o  (dbi_valid_o),
    .dbi_ready_i  (dbi_ready_i),
    .dbi_o        (dbi_o),
    .drsp_valid_o (drsp_valid_o),
    .drsp_ready_i (drsp_ready_i),
    .drsp_o       (drsp_o),
    .ddat_valid_o (ddat_valid_o),
    .ddat_ready_i (ddat_ready_i),
    .ddat_o       (ddat_o),
    .err_o        (err_host_o)
  );

  // The end of a hold wakes waiting passes like a tracker release, in a
  // cycle the tracker leaves free.
  assign hold_rel_taken  = !release_i;
  assign rq_release      = release_i || hold_rel_valid;
  assign rq_release_line = release_i ? release_line_i : hold_rel_line;

  // ===========================================================================
  // COUNTER EVENTS
  // ===========================================================================
  slice_stat_t stat_q;
  logic        stat_hit;
  logic        stat_miss;

  assign stat_hit  = (p2_client && (do_read_hit || (do_alloc && p2_hit_q))) || host_go;
  assign stat_miss = do_alloc && !p2_hit_q && (p2_client || p2_hreq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.hit            <= stat_hit;
      stat_q.miss           <= stat_miss;
      stat_q.part           <= p2_req_q.part;
      stat_q.stash_wt       <= (do_alloc && p2_stash && (kind == TrkWriteThrough)) ? WtNoWay : WtNone;
      stat_q.quota_override <= 1'b0;
    end
  end

  assign stat_o = stat_q;

  // Fields carried for other units or kept for debug only.
  wire unused_ok;

  assign unused_ok = ^{rq_count, ack_count, go_head_tag, p2_inst_q.set, p2_inst_q.part, victim_entry.sharers,
                       victim_entry.owner, victim_entry.rrpv, victim_entry.disabled,
                       victim_entry.reserved};

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(OneSource, $onehot0({sel_client, sel_retry, sel_inst, sel_scrub}))
  `IA_ASSERT(NoReadBeforeInit, tag_rd_valid_o |-> tag_init_done_i && !tag_rd_stall_i)
  `IA_ASSERT(NoAdjacentSameSet, tag_rd_valid_o && p1_valid_q |-> tag_rd_set_o != p1_set_q)
  `IA_ASSERT(RequestInSlice, req_valid_i && req_ready_o |-> slice_of(req_masked.line) == slice_t'(SliceId))
  `IA_ASSERT(SingleHitWay, p2_valid_q && !p2_err_q |-> !(p2_hit_q && p2_pend_q))
  `IA_ASSERT(HitReadOnlyWhenReady, dat_a_valid_o |-> dat_a_ready_i)
  `IA_ASSERT(AllocOnlyWithFreeEntry,
             alloc_valid_o |-> (trk_free_i != '0) || (alloc_host_o && trk_host_free_i))
  `IA_ASSERT(TakeOnlyOffered, ((pool_take_o & ~pool_cand_valid_i) == '0))
  `IA_ASSERT(AckNeverDropped, ack_push |-> ack_ok)
  `IA_ASSERT(InstallOfPendingWay,
             p2_valid_q && (p2_src_q == SrcInst) && !p2_err_q && !p2_row_q[p2_inst_q.way].disabled
             |-> p2_row_q[p2_inst_q.way].state == StP)
  `IA_ASSERT(MissWayNotBusy, alloc_valid_o && miss_alloc |-> !p2_excl_q[victim_way])
  `IA_ASSERT(StashIsFull, req_valid_i && (req_i.op == OpStash) |-> req_i.full)
  `IA_ASSERT_HANDSHAKE(ReqHandshake, req_valid_i, req_ready_o, req_i)
  `IA_ASSERT_HANDSHAKE(InstHandshake, inst_valid_i, inst_ready_o, inst_i)
  `IA_ASSERT_HANDSHAKE(AckHandshake, ack_valid_o, ack_ready_i, ack_o)
  `IA_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `IA_ASSERT_KNOWN(TagReadKnown, tag_rd_valid_o)
  `IA_ASSERT_KNOWN(TagWriteKnown, tag_wr_valid_o)
  `IA_ASSERT_KNOWN(AllocKnown, alloc_valid_o)
  `IA_ASSERT(AllocPayloadKnown, alloc_valid_o |-> !$isunknown(alloc_o))
  `IA_ASSERT(RowWriteKnown, tag_wr_valid_o |-> !$isunknown({tag_wr_set_o, tag_wr_row_o}))
  `IA_ASSERT(HitReadKnown, dat_a_valid_o |-> !$isunknown(dat_a_req_o))
  `IA_ASSERT(CoalesceKnown, coal_valid_o |-> !$isunknown({coal_idx_o, coal_waiter_o}))
  `IA_ASSERT_KNOWN(PoolTakeKnown, pool_take_o)
  `IA_ASSERT_KNOWN(InstDoneKnown, inst_done_o)
  `IA_COVER(CoverCoalesce, coal_valid_o && coal_accept_i)
  `IA_COVER(CoverWithhold, wh_trk_q || wh_pool_q)
  `IA_COVER(CoverBypass, alloc_valid_o && alloc_o.kind == TrkReadBypass)
  `IA_COVER(CoverDirtyVictim, alloc_valid_o && alloc_o.victim_valid)

endmodule
