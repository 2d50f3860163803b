// Slice request pipeline: its stages, the retry queue and the host side.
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
  output logic                                  dbi_more_o,
  input  logic                                  dbi_ready_i,
  output dbi_msg_t                              dbi_o,
  output logic                                  drsp_valid_o,
  output logic                                  drsp_more_o,
  input  logic                                  drsp_ready_i,
  output drsp_msg_t                             drsp_o,
  output logic                                  ddat_valid_o,
  output logic                                  ddat_more_o,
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
  output logic                                  dat_a_hint_o,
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
  input  logic          [TrackerEntries-1:0]    trk_busy_i,

  // configuration and status
  input  slice_cfg_t                            cfg_i,
  input  quota_flags_t                          quota_i,
  output occ_count_t    [NumParts-1:0]          occ_o,
  output logic                                  occ_approx_o,
  output slice_stat_t                           stat_o,
  output logic                                  maint_done_o,
  output err_event_t                            err_o,
  output err_event_t                            err_host_o
);

  `include "ia_assert.svh"

  localparam int unsigned HoldEntries = 8;
  localparam int unsigned HoldBits    = $clog2(HoldEntries);

  // retry queue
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
  logic                rq_query_waits;
  logic                rq_oldest_valid;
  logic [SlotBits-1:0] rq_oldest_slot;
  logic [SlotBits:0]   rq_count;
  logic                rq_release;
  la_t                 rq_release_line;
  slice_req_t          req_masked;

  // scrub and error-set table
  logic scrub_due;
  set_t scrub_set;
  logic scrub_take;
  logic errset_hit;

  // pass in S1
  logic                p1_valid;
  pipe_src_e           p1_src;
  set_t                p1_set;
  slice_req_t          p1_req;
  logic [SlotBits-1:0] p1_slot;
  trk_install_t        p1_inst;
  agent_t              p1_agent;
  logic [2:0]          p1_hop;

  // pass in S2
  logic                p2_valid;
  pipe_src_e           p2_src;
  slice_req_t          p2_req;
  agent_t              p2_agent;
  logic [2:0]          p2_hop;
  logic [SlotBits-1:0] p2_slot;
  trk_install_t        p2_inst;
  set_t                p2_set;
  tag_row_t            p2_row;
  logic                p2_err;
  logic [NumWays-1:0]  p2_corr_ways;
  logic [NumWays-1:0]  p2_unc_ways;
  logic                err_busy;
  logic                p2_hit;
  way_t                p2_hit_way;
  logic                p2_pend;
  way_t                p2_pend_way;
  logic                p2_lock;
  logic                p2_coal_ok;
  trk_idx_t            p2_coal_idx;
  logic [NumWays-1:0]  p2_excl;
  logic                p2_order;
  logic [SlotBits-1:0] p2_behind;
  logic                p2_waits;
  logic                p2_poison;
  logic [NumWays-1:0]  p2_scope;
  logic [NumWays-1:0]  p2_held;

  // decision
  logic                do_read_hit;
  logic                do_alloc;
  logic                miss_alloc;
  way_t                victim_way;
  tag_entry_t          victim_entry;
  la_t                 victim_line;
  logic [NumWays-1:0]  age_mask;
  logic [RrpvBits-1:0] age_amount;
  stash_wt_e           stash_wt;
  logic                stash_consume;
  logic                stash_handover;
  logic                quota_override;
  logic                credit_ok;
  logic                ack_ok;

  // walker
  logic               maint_want;
  set_t               maint_set;
  logic               maint_take;
  logic               maint_result_valid;
  logic               maint_result_again;
  logic               maint_alloc;
  logic [NumWays-1:0] maint_clear;
  logic [NumWays-1:0] maint_clean;
  logic               maint_active;
  maint_op_e          maint_op;
  logic               maint_lock_pass;
  logic               rq_row_event;

  // host side
  logic                    host_valid;
  dir_pass_e               host_pass;
  la_t                     host_line;
  logic                    host_resident;
  way_t                    host_way;
  tag_entry_t              host_entry;
  logic                    host_lock;
  logic                    host_can_alloc;
  logic                    host_res_ok;
  logic                    host_short;
  logic                    host_data_trk_ok;
  logic                    host_nap;
  logic                    host_wake;
  logic                    evict_valid;
  logic [NumWays-1:0]      hold_busy;
  logic                    host_held;
  logic                    turn_first;
  logic [SetBits-1:0]      turn_set;
  logic [NumWays-1:0]      turn_ways;
  tag_t                    turn_tag;
  logic                    turn_held;
  logic                    turn_busy;
  logic                    turn_asleep;
  logic                    rq_head_turn;
  logic                    host_free;
  logic                    host_done;
  logic                    host_alloc;
  logic                    host_dir_write;
  logic [NumAgents-1:0]    host_sharers;
  logic                    host_owner;
  logic                    host_go;
  logic [HoldBits-1:0]     host_go_idx;
  logic                    host_data_alloc;
  logic                    host_data_line;
  pool_idx_t               host_data_entry;
  logic                    hold_rel_valid;
  la_t                     hold_rel_line;
  logic                    hold_rel_taken;
  logic                    go_head_valid;
  tid_t                    go_head_tag;
  logic [LineBits-1:0]     go_head_data;
  logic [BeatsPerLine-1:0] go_head_poison;
  logic                    go_head_pop;

  // ===========================================================================
  // STAGES
  // ===========================================================================

  ia_slice_pipe_arb #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_arb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .req_i          (req_i),
    .req_masked_o   (req_masked),
    .hreq_valid_i   (hreq_valid_i),
    .hreq_i         (hreq_i),
    .hwb_valid_i    (hwb_valid_i),
    .hwb_i          (hwb_i),
    .hrsp_valid_i   (hrsp_valid_i),
    .hrsp_i         (hrsp_i),
    .agent_part_i   (agent_part_i),
    .inst_valid_i   (inst_valid_i),
    .inst_ready_o   (inst_ready_o),
    .inst_i         (inst_i),
    .scrub_due_i    (scrub_due),
    .scrub_set_i    (scrub_set),
    .scrub_take_o   (scrub_take),
    .maint_want_i   (maint_want),
    .maint_set_i    (maint_set),
    .maint_take_o   (maint_take),
    .rq_free_valid_i(rq_free_valid),
    .rq_free_slot_i (rq_free_slot),
    .rq_alloc_o     (rq_alloc),
    .rq_head_valid_i(rq_head_valid),
    .rq_head_slot_i (rq_head_slot),
    .rq_head_req_i  (rq_head_req),
    .rq_head_turn_i (rq_head_turn),
    .rq_head_take_o (rq_head_take),
    .p2_valid_i     (p2_valid),
    .p2_src_i       (p2_src),
    .host_nap_i     (host_nap),
    .host_wake_i    (host_wake),
    .tag_init_done_i(tag_init_done_i),
    .tag_rd_stall_i (tag_rd_stall_i),
    .err_busy_i     (err_busy),
    .tag_rd_valid_o (tag_rd_valid_o),
    .tag_rd_set_o   (tag_rd_set_o),
    .cam_valid_o    (cam_valid_o),
    .cam_line_o     (cam_line_o),
    .cam_set_o      (cam_set_o),
    .p1_valid_o     (p1_valid),
    .p1_src_o       (p1_src),
    .p1_set_o       (p1_set),
    .p1_req_o       (p1_req),
    .p1_slot_o      (p1_slot),
    .p1_inst_o      (p1_inst),
    .p1_agent_o     (p1_agent),
    .p1_hop_o       (p1_hop)
  );

  ia_slice_pipe_look #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_look (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .p1_valid_i       (p1_valid),
    .p1_src_i         (p1_src),
    .p1_set_i         (p1_set),
    .p1_req_i         (p1_req),
    .p1_slot_i        (p1_slot),
    .p1_inst_i        (p1_inst),
    .p1_agent_i       (p1_agent),
    .p1_hop_i         (p1_hop),
    .tag_rd_row_i     (tag_rd_row_i),
    .tag_rd_fixed_i   (tag_rd_fixed_i),
    .tag_rd_corr_i    (tag_rd_corr_i),
    .tag_rd_uncorr_i  (tag_rd_uncorr_i),
    .cam_rsp_i        (cam_rsp_i),
    .hold_busy_i      (hold_busy),
    .rq_query_valid_o (rq_query_valid),
    .rq_query_match_i (rq_query_match),
    .rq_query_behind_i(rq_query_behind),
    .rq_query_waits_i (rq_query_waits),
    .errset_hit_i     (errset_hit),
    .maint_i          (cfg_i.maint),
    .do_alloc_i       (do_alloc),
    .miss_alloc_i     (miss_alloc),
    .maint_alloc_i    (maint_alloc),
    .alloc_i          (alloc_o),
    .alloc_idx_i      (alloc_idx_i),
    .p2_valid_o       (p2_valid),
    .p2_src_o         (p2_src),
    .p2_req_o         (p2_req),
    .p2_agent_o       (p2_agent),
    .p2_hop_o         (p2_hop),
    .p2_slot_o        (p2_slot),
    .p2_inst_o        (p2_inst),
    .p2_set_o         (p2_set),
    .p2_row_o         (p2_row),
    .p2_err_o         (p2_err),
    .p2_corr_ways_o   (p2_corr_ways),
    .p2_unc_ways_o    (p2_unc_ways),
    .p2_hit_o         (p2_hit),
    .p2_hit_way_o     (p2_hit_way),
    .p2_pend_o        (p2_pend),
    .p2_pend_way_o    (p2_pend_way),
    .p2_lock_o        (p2_lock),
    .p2_coal_ok_o     (p2_coal_ok),
    .p2_coal_idx_o    (p2_coal_idx),
    .p2_excl_o        (p2_excl),
    .p2_order_o       (p2_order),
    .p2_behind_o      (p2_behind),
    .p2_waits_o       (p2_waits),
    .p2_poison_o      (p2_poison),
    .p2_scope_o       (p2_scope),
    .p2_held_o        (p2_held)
  );

  ia_slice_pipe_dec #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice)
  ) u_dec (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .p2_valid_i          (p2_valid),
    .p2_src_i            (p2_src),
    .hreq_valid_i        (hreq_valid_i),
    .p2_req_i            (p2_req),
    .p2_slot_i           (p2_slot),
    .p2_set_i            (p2_set),
    .p2_row_i            (p2_row),
    .p2_err_i            (p2_err),
    .p2_unc_ways_i       (p2_unc_ways),
    .p2_hit_i            (p2_hit),
    .p2_hit_way_i        (p2_hit_way),
    .p2_pend_i           (p2_pend),
    .p2_pend_way_i       (p2_pend_way),
    .p2_lock_i           (p2_lock),
    .p2_coal_ok_i        (p2_coal_ok),
    .p2_coal_idx_i       (p2_coal_idx),
    .p2_excl_i           (p2_excl),
    .p2_order_i          (p2_order),
    .p2_behind_i         (p2_behind),
    .p2_waits_i          (p2_waits),
    .p2_poison_i         (p2_poison),
    .p2_scope_i          (p2_scope),
    .p2_held_i           (p2_held),
    .trk_free_i          (trk_free_i),
    .trk_host_free_i     (trk_host_free_i),
    .pool_cand_valid_i   (pool_cand_valid_i),
    .pool_cand_i         (pool_cand_i),
    .dat_a_ready_i       (dat_a_ready_i),
    .credit_ok_i         (credit_ok),
    .ack_ok_i            (ack_ok),
    .coal_accept_i       (coal_accept_i),
    .quota_i             (quota_i),
    .rq_oldest_valid_i   (rq_oldest_valid),
    .rq_oldest_slot_i    (rq_oldest_slot),
    .rq_done_valid_o     (rq_done_valid),
    .rq_done_retry_o     (rq_done_retry),
    .rq_wake_now_o       (rq_wake_now),
    .rq_wake_line_o      (rq_wake_line),
    .rq_wake_release_o   (rq_wake_release),
    .rq_wake_pool_o      (rq_wake_pool),
    .rq_wake_set_o       (rq_wake_set),
    .rq_wake_slot_o      (rq_wake_slot),
    .rq_wake_behind_o    (rq_wake_behind),
    .maint_op_i          (maint_op),
    .maint_active_i      (maint_active),
    .maint_result_valid_o(maint_result_valid),
    .maint_result_again_o(maint_result_again),
    .maint_alloc_o       (maint_alloc),
    .maint_clear_o       (maint_clear),
    .maint_clean_o       (maint_clean),
    .maint_lock_pass_o   (maint_lock_pass),
    .host_valid_o        (host_valid),
    .host_pass_o         (host_pass),
    .host_line_o         (host_line),
    .host_resident_o     (host_resident),
    .host_way_o          (host_way),
    .host_entry_o        (host_entry),
    .host_lock_o         (host_lock),
    .host_can_alloc_o    (host_can_alloc),
    .host_res_ok_o       (host_res_ok),
    .host_data_trk_ok_o  (host_data_trk_ok),
    .host_nap_o          (host_nap),
    .evict_valid_o       (evict_valid),
    .host_held_i         (host_held),
    .turn_first_o        (turn_first),
    .turn_set_o          (turn_set),
    .turn_ways_o         (turn_ways),
    .turn_tag_o          (turn_tag),
    .turn_host_held_i    (turn_held),
    .turn_busy_i         (turn_busy),
    .turn_asleep_i       (turn_asleep),
    .host_free_i         (host_free),
    .host_done_i         (host_done),
    .host_alloc_i        (host_alloc),
    .host_short_i        (host_short),
    .host_data_alloc_i   (host_data_alloc),
    .host_data_line_i    (host_data_line),
    .host_data_entry_i   (host_data_entry),
    .hreq_ready_o        (hreq_ready_o),
    .hwb_ready_o         (hwb_ready_o),
    .hrsp_ready_o        (hrsp_ready_o),
    .alloc_valid_o       (alloc_valid_o),
    .alloc_host_o        (alloc_host_o),
    .alloc_o             (alloc_o),
    .pool_take_o         (pool_take_o),
    .coal_valid_o        (coal_valid_o),
    .coal_idx_o          (coal_idx_o),
    .coal_waiter_o       (coal_waiter_o),
    .do_read_hit_o       (do_read_hit),
    .do_alloc_o          (do_alloc),
    .miss_alloc_o        (miss_alloc),
    .victim_way_o        (victim_way),
    .victim_entry_o      (victim_entry),
    .victim_line_o       (victim_line),
    .age_mask_o          (age_mask),
    .age_amount_o        (age_amount),
    .stash_wt_o          (stash_wt),
    .stash_consume_o     (stash_consume),
    .stash_handover_o    (stash_handover),
    .quota_override_o    (quota_override),
    .occ_o               (occ_o)
  );

  ia_slice_pipe_row #(
    .SetsPerSlice(SetsPerSlice),
    .AckDepth    (AckDepth),
    .HoldBits    (HoldBits)
  ) u_row (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .p2_valid_i      (p2_valid),
    .p2_src_i        (p2_src),
    .p2_req_i        (p2_req),
    .p2_set_i        (p2_set),
    .p2_row_i        (p2_row),
    .p2_err_i        (p2_err),
    .p2_inst_i       (p2_inst),
    .p2_hit_i        (p2_hit),
    .p2_hit_way_i    (p2_hit_way),
    .do_read_hit_i   (do_read_hit),
    .do_alloc_i      (do_alloc),
    .coal_hit_i      (coal_valid_o && coal_accept_i),
    .miss_alloc_i    (miss_alloc),
    .victim_way_i    (victim_way),
    .age_mask_i      (age_mask),
    .age_amount_i    (age_amount),
    .stash_wt_i      (stash_wt),
    .stash_consume_i (stash_consume),
    .stash_handover_i(stash_handover),
    .quota_override_i(quota_override),
    .host_dir_write_i(host_dir_write),
    .host_sharers_i  (host_sharers),
    .host_owner_i    (host_owner),
    .host_go_i       (host_go),
    .host_go_idx_i   (host_go_idx),
    .maint_clear_i   (maint_clear),
    .maint_clean_i   (maint_clean),
    .tag_wr_valid_o  (tag_wr_valid_o),
    .tag_wr_set_o    (tag_wr_set_o),
    .tag_wr_row_o    (tag_wr_row_o),
    .dat_a_valid_o   (dat_a_valid_o),
    .dat_a_hint_o    (dat_a_hint_o),
    .dat_a_ready_i   (dat_a_ready_i),
    .dat_a_req_o     (dat_a_req_o),
    .inst_done_o     (inst_done_o),
    .inst_done_idx_o (inst_done_idx_o),
    .ack_ok_o        (ack_ok),
    .ack_valid_o     (ack_valid_o),
    .ack_ready_i     (ack_ready_i),
    .ack_o           (ack_o),
    .stat_o          (stat_o)
  );

  // ===========================================================================
  // ERRORS AND SCRUB
  // ===========================================================================
  la_t err_line;

  assign err_line = (p2_src == SrcInst) ? p2_inst.line
                    : ((p2_src == SrcClient) ? p2_req.line : '0);

  ia_slice_pipe_err #(
    .SetsPerSlice(SetsPerSlice)
  ) u_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .query_set_i   (p1_set),
    .query_listed_o(errset_hit),
    .ev_valid_i    (p2_valid && p2_err),
    .ev_corr_i     (p2_corr_ways),
    .ev_uncorr_i   (p2_unc_ways),
    .ev_listed_i   (p2_poison),
    .ev_line_i     (err_line),
    .ev_set_i      (p2_set),
    .err_o         (err_o),
    .busy_o        (err_busy),
    .occ_approx_o  (occ_approx_o),
    .scrub_take_i  (scrub_take),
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
    .done_slot_i    (p2_slot),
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
    .row_write_i    (rq_row_event),
    .row_set_i      (tag_wr_set_o),
    .query_valid_i  (rq_query_valid),
    .query_line_i   (p1_req.line),
    .query_slot_i   (p1_slot),
    .query_write_i  (p1_req.op != OpRead),
    .query_match_o  (rq_query_match),
    .query_behind_o (rq_query_behind),
    .query_waits_o  (rq_query_waits),
    .turn_i         (turn_first),
    .turn_set_i     (set_t'(turn_set)),
    .turn_tag_i     (turn_tag),
    .turn_busy_o    (turn_busy),
    .turn_asleep_o  (turn_asleep),
    .head_turn_o    (rq_head_turn),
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
    .look_valid_i (p1_valid),
    .look_agent_i (p1_agent),
    .look_line_i  (p1_req.line),
    .look_set_i   (p1_set),
    .look_busy_o  (hold_busy),
    .watch_set_i  (set_t'(turn_set)),
    .watch_ways_i (turn_ways),
    .watch_held_o (turn_held),
    .pass_valid_i (host_valid),
    .pass_i       (host_pass),
    .agent_i      (p2_agent),
    .op_i         (p2_hop),
    .line_i       (host_line),
    .resident_i   (host_resident),
    .way_i        (host_way),
    .entry_i      (host_entry),
    .client_lock_i(host_lock),
    .can_alloc_i  (host_can_alloc),
    .alloc_res_ok_i(host_res_ok),
    .go_res_ok_i  (dat_a_ready_i && credit_ok),
    .data_trk_ok_i(host_data_trk_ok),
    .held_o       (host_held),
    .free_ok_o    (host_free),
    .done_o       (host_done),
    .alloc_o      (host_alloc),
    .alloc_short_o(host_short),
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
    .dbi_more_o   (dbi_more_o),
    .dbi_ready_i  (dbi_ready_i),
    .dbi_o        (dbi_o),
    .drsp_valid_o (drsp_valid_o),
    .drsp_more_o  (drsp_more_o),
    .drsp_ready_i (drsp_ready_i),
    .drsp_o       (drsp_o),
    .ddat_valid_o (ddat_valid_o),
    .ddat_more_o  (ddat_more_o),
    .ddat_ready_i (ddat_ready_i),
    .ddat_o       (ddat_o),
    .err_o        (err_host_o)
  );

  // A walker pass of its locked set wakes the passes that wait for the lock.
  assign rq_row_event = tag_wr_valid_o || maint_lock_pass;

  // The end of a hold wakes waiting passes like a tracker release, in a
  // cycle the tracker leaves free.
  assign hold_rel_taken  = !release_i;
  assign rq_release      = release_i || hold_rel_valid;
  assign rq_release_line = release_i ? release_line_i : hold_rel_line;
  assign host_wake       = release_i || hold_rel_valid || inst_done_o || pool_freed_i || maint_lock_pass;

  // ===========================================================================
  // MAINTENANCE WALKER
  // ===========================================================================
  ia_maint_walk #(
    .SetsPerSlice(SetsPerSlice)
  ) u_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (cfg_i.maint_start),
    .op_i          (cfg_i.maint.op),
    .op_o          (maint_op),
    .want_o        (maint_want),
    .set_o         (maint_set),
    .take_i        (maint_take),
    .result_valid_i(maint_result_valid),
    .result_set_i  (p2_set),
    .result_again_i(maint_result_again),
    .trk_busy_i    (trk_busy_i),
    .active_o      (maint_active),
    .done_o        (maint_done_o)
  );

  // Fields carried for other units or kept for debug only.
  wire unused_ok;

  assign unused_ok = ^{rq_count, go_head_tag};

endmodule
