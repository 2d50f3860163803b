// Slice pipeline stage 2: victim choice, resources and the decision of a pass.
module ia_slice_pipe_dec
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice),
  localparam int unsigned SlotBits    = $clog2(RetryEntries)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // pass in S2
  input  logic                                  p2_valid_i,
  input  pipe_src_e                             p2_src_i,
  input  logic                                  hreq_valid_i,   // the slice's host request is waiting
  input  slice_req_t                            p2_req_i,
  input  logic          [SlotBits-1:0]          p2_slot_i,
  input  set_t                                  p2_set_i,
  input  tag_row_t                              p2_row_i,
  input  logic                                  p2_err_i,
  input  logic          [NumWays-1:0]           p2_unc_ways_i,
  input  logic                                  p2_hit_i,
  input  way_t                                  p2_hit_way_i,
  input  logic                                  p2_pend_i,
  input  way_t                                  p2_pend_way_i,
  input  logic                                  p2_lock_i,
  input  logic                                  p2_coal_ok_i,
  input  trk_idx_t                              p2_coal_idx_i,
  input  logic          [NumWays-1:0]           p2_excl_i,
  input  logic                                  p2_order_i,
  input  logic          [SlotBits-1:0]          p2_behind_i,
  input  logic                                  p2_waits_i,     // client accesses of the line wait
  input  logic                                  p2_poison_i,
  input  logic          [NumWays-1:0]           p2_scope_i,
  input  logic          [NumWays-1:0]           p2_held_i,

  // resources
  input  logic          [TrackerBits:0]         trk_free_i,
  input  logic                                  trk_host_free_i,
  input  logic          [1:0]                   pool_cand_valid_i,
  input  pool_idx_t     [1:0]                   pool_cand_i,
  input  logic                                  dat_a_ready_i,
  input  logic                                  credit_ok_i,
  input  logic                                  ack_ok_i,
  input  logic                                  coal_accept_i,
  input  quota_flags_t                          quota_i,

  // retry queue
  input  logic                                  rq_oldest_valid_i,
  input  logic          [SlotBits-1:0]          rq_oldest_slot_i,
  output logic                                  rq_done_valid_o,
  output logic                                  rq_done_retry_o,
  output logic                                  rq_wake_now_o,
  output logic                                  rq_wake_line_o,
  output logic                                  rq_wake_release_o,
  output logic                                  rq_wake_pool_o,
  output logic                                  rq_wake_set_o,
  output logic                                  rq_wake_slot_o,
  output logic          [SlotBits-1:0]          rq_wake_behind_o,

  // walker
  input  maint_op_e                             maint_op_i,
  input  logic                                  maint_active_i,
  output logic                                  maint_result_valid_o,
  output logic                                  maint_result_again_o,
  output logic                                  maint_alloc_o,
  output logic          [NumWays-1:0]           maint_clear_o,  // ways that leave the cache
  output logic          [NumWays-1:0]           maint_clean_o,  // ways written back and kept
  output logic                                  maint_lock_pass_o,  // walker pass of its locked set

  // host side
  output logic                                  host_valid_o,
  output dir_pass_e                             host_pass_o,
  output la_t                                   host_line_o,
  output logic                                  host_resident_o,
  output way_t                                  host_way_o,
  output tag_entry_t                            host_entry_o,
  output logic                                  host_lock_o,
  output logic                                  host_can_alloc_o,    // a usable way for a miss
  output logic                                  host_res_ok_o,       // an entry and buffers for it
  output logic                                  host_data_trk_ok_o,
  output logic                                  host_nap_o,
  output logic                                  evict_valid_o,
  input  logic                                  host_held_i,
  output logic                                  turn_first_o,    // the turn's slots replay first
  output logic          [SetBits-1:0]           turn_set_o,      // line of the turn
  output logic          [NumWays-1:0]           turn_ways_o,
  output tag_t                                  turn_tag_o,
  input  logic                                  turn_host_held_i,
  input  logic                                  turn_busy_i,     // its retry slots woken or in flight
  input  logic                                  turn_asleep_i,   // a slot of it sleeps on a lock
  input  logic                                  host_free_i,
  input  logic                                  host_done_i,
  input  logic                                  host_alloc_i,
  input  logic                                  host_short_i,        // miss found no entry or buffer
  input  logic                                  host_data_alloc_i,
  input  logic                                  host_data_line_i,
  input  pool_idx_t                             host_data_entry_i,
  output logic                                  hreq_ready_o,
  output logic                                  hwb_ready_o,
  output logic                                  hrsp_ready_o,

  // tracker allocation and coalescing
  output logic                                  alloc_valid_o,
  output logic                                  alloc_host_o,
  output trk_alloc_t                            alloc_o,
  output logic          [1:0]                   pool_take_o,
  output logic                                  coal_valid_o,
  output trk_idx_t                              coal_idx_o,
  output trk_waiter_t                           coal_waiter_o,

  // decision, to the row write and the next lookup
  output logic                                  do_read_hit_o,
  output logic                                  do_alloc_o,
  output logic                                  miss_alloc_o,
  output way_t                                  victim_way_o,
  output tag_entry_t                            victim_entry_o,
  output la_t                                   victim_line_o,
  output logic          [NumWays-1:0]           age_mask_o,
  output logic          [RrpvBits-1:0]          age_amount_o,
  output stash_wt_e                             stash_wt_o,
  output logic                                  stash_consume_o,
  output logic                                  stash_handover_o,
  output logic                                  quota_override_o,

  // occupancy
  output occ_count_t    [NumParts-1:0]          occ_o
);

  `include "ia_assert.svh"

  logic             p2_client;
  logic             p2_read;
  logic             p2_stash;
  logic             victim_valid;
  logic             repl_override;
  way_t             victim_way;
  logic [NumWays-1:0] age_mask;
  logic [RrpvBits-1:0] age_amount;
  tag_entry_t       victim_entry;
  logic             victim_dirty;
  la_t              victim_line;

  logic             occ_inc_valid;
  part_t            occ_inc_part;
  logic             occ_dec_valid;
  part_t            occ_dec_part;
  logic [NumWays-1:0] occ_drop;
  logic [WayBits:0] occ_dec_count;

  logic             wh_trk_q;
  logic             wh_pool_q;
  logic [SlotBits-1:0] wh_slot_q;
  logic             is_withholder;
  logic             trk_ok;
  logic             pool_ok;
  logic             trk_any;

  // walker write-back and host request owed the next free entry and buffers
  logic             walk_wait_q;
  logic [SetBits-1:0] walk_wait_set_q;
  logic             host_wait_q;
  logic             host_first_q;     // the host request began to wait before the walker
  logic             walk_waiting;
  logic             owed;
  logic             walk_res_ok;
  logic             host_res_ok;
  logic             walk_short;
  logic             walk_to_record;
  logic             host_common_ok;
  logic             p2_hreq;
  logic             p2_host;
  logic             victim_shared;
  logic             client_dir_ok;

  // walker pass
  logic             p2_maint;
  logic             maint_inv;
  logic [NumWays-1:0] maint_inv_ways;
  part_t            maint_inv_part;
  logic [WayBits:0] maint_inv_count;
  logic             maint_wb;
  logic             maint_wb_keep;
  logic             maint_snoop;
  dir_pass_e        maint_snoop_pass;
  way_t             maint_way;
  la_t              maint_line;
  tag_entry_t       maint_entry;
  logic             maint_again;
  logic             maint_lock_valid;
  logic [SetBits-1:0] maint_lock_set;
  logic [NumWays-1:0] maint_lock_ways;

  // ways kept for other passes
  logic             walk_locked;
  logic             claim_walk_locked;
  logic             own_wait;
  logic [NumWays-1:0] own_ways;
  logic             claim_q;
  logic [SetBits-1:0] claim_set_q;
  logic [NumWays-1:0] claim_ways_q;
  logic             claim_here;
  logic             claim_line;
  way_t             line_way;
  logic             claimed;
  logic [NumWays-1:0] repl_excl;
  logic             turn;
  logic             turn_pass;

  assign p2_client = p2_valid_i && (p2_src_i == SrcClient);
  assign p2_read   = (p2_req_i.op == OpRead);
  assign p2_stash  = (p2_req_i.op == OpStash);
  assign p2_hreq   = p2_valid_i && (p2_src_i == SrcHreq);
  assign p2_host   = p2_valid_i && (p2_src_i inside {SrcHreq, SrcHwb, SrcHrsp});

  ia_part_repl u_part_repl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_i         (p2_row_i),
    .part_i        (p2_req_i.part),
    .excl_i        (repl_excl),
    .quota_i       (quota_i),
    .host_req_i    (p2_hreq),
    .victim_valid_o(victim_valid),
    .override_o    (repl_override),
    .victim_way_o  (victim_way),
    .age_mask_o    (age_mask),
    .age_amount_o  (age_amount),
    .own_wait_o    (own_wait),
    .own_ways_o    (own_ways),
    .inc_valid_i   (occ_inc_valid),
    .inc_part_i    (occ_inc_part),
    .dec_valid_i   (occ_dec_valid),
    .dec_part_i    (occ_dec_part),
    .drop_i        (occ_drop),
    .dec_count_i   (occ_dec_count),
    .occ_o         (occ_o)
  );

  assign victim_entry  = p2_row_i[victim_way];
  assign victim_dirty  = (victim_entry.state == StD);
  assign victim_shared = (victim_entry.state inside {StC, StD}) && (victim_entry.sharers != '0);
  assign victim_line  = la_of(victim_entry.tag, p2_set_i, slice_t'(SliceId), SetBits);

  // resources of client passes, with the withhold rule for the oldest waiting
  // pass and nothing while a walker write-back or the host request is owed
  assign trk_any       = (trk_free_i != '0);
  assign is_withholder = p2_client && (wh_trk_q || wh_pool_q) && (p2_slot_i == wh_slot_q);
  assign trk_ok        = trk_any && (!wh_trk_q || is_withholder) && !owed;
  assign pool_ok       = (!wh_pool_q || is_withholder) && !owed;

  // decision
  logic          success;
  logic          do_read_hit;
  logic          do_alloc;
  logic          do_coal;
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
  logic          miss_alloc;

  // stash decision and quota events
  trk_kind_e stash_kind;
  stash_wt_e stash_wt;
  logic      stash_consume;
  logic      stash_handover;
  logic      quota_override;

  ia_stash_engine u_stash (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (p2_client && p2_stash),
    .done_i        (do_alloc),
    .part_i        (p2_req_i.part),
    .row_i         (p2_row_i),
    .hit_i         (p2_hit_i),
    .hit_way_i     (p2_hit_way_i),
    .victim_valid_i(victim_valid),
    .at_max_i      (quota_i.at_max[p2_req_i.part]),
    .read_hit_i    (do_read_hit),
    .line_protect_i(quota_i.protect[p2_row_i[p2_hit_way_i].part]),
    .kind_o        (stash_kind),
    .wt_o          (stash_wt),
    .consume_o     (stash_consume),
    .handover_o    (stash_handover)
  );

  assign quota_override = do_alloc && miss_alloc && repl_override;

  // ===========================================================================
  // WALKER PASS
  // ===========================================================================
  assign p2_maint = p2_valid_i && (p2_src_i == SrcMaint);

  ia_slice_pipe_maint #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice)
  ) u_maint (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (p2_maint && !p2_err_i),
    .op_i           (maint_op_i),
    .set_i          (p2_set_i),
    .row_i          (p2_row_i),
    .scope_i        (p2_scope_i),
    .excl_i         (p2_held_i),
    .inv_o          (maint_inv),
    .inv_ways_o     (maint_inv_ways),
    .inv_part_o     (maint_inv_part),
    .inv_count_o    (maint_inv_count),
    .wb_o           (maint_wb),
    .wb_keep_o      (maint_wb_keep),
    .wb_started_i   (do_alloc),
    .snoop_o        (maint_snoop),
    .snoop_pass_o   (maint_snoop_pass),
    .snoop_started_i(host_free_i),
    .way_o          (maint_way),
    .line_o         (maint_line),
    .entry_o        (maint_entry),
    .again_o        (maint_again),
    .lock_valid_o   (maint_lock_valid),
    .lock_set_o     (maint_lock_set),
    .lock_ways_o    (maint_lock_ways)
  );

  // A tag error sends the walker back to the set once the corrected row is
  // written.
  assign maint_result_valid_o = p2_maint;
  assign maint_result_again_o = p2_err_i || maint_again;
  assign maint_alloc_o        = p2_maint && do_alloc;

  always_comb begin
    maint_clear_o = '0;
    maint_clean_o = '0;
    if (maint_inv) maint_clear_o = maint_inv_ways;
    if (maint_wb && do_alloc) begin
      if (maint_wb_keep) begin
        maint_clean_o[maint_way] = 1'b1;
      end else begin
        maint_clear_o[maint_way] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // WAYS KEPT FOR THE WALKER AND FOR THE HOST REQUEST
  // ===========================================================================
  // A host request that cannot be granted at its pass claims the ways it
  // waits for, so that no client pass starts on them or evicts them until
  // the request has allocated or been granted. A request that hits, or finds
  // its line pending, claims the line's way. A miss with no usable way
  // claims its partition's lines in the set at its maximum, otherwise every
  // way. The slice holds one host request at a time, so one claim is
  // enough. Each pass of the request sets the claim again or drops it, and
  // the grant drops it. No request claims during a turn of the clients, and
  // the claim keeps the owed line until the turn ends.
  assign claim_line = p2_hit_i || p2_pend_i;
  assign line_way   = p2_hit_i ? p2_hit_way_i : p2_pend_way_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q      <= 1'b0;
      claim_set_q  <= '0;
      claim_ways_q <= '0;
    end else if (p2_hreq && !p2_err_i && turn) begin
      claim_q      <= 1'b0;
    end else if (p2_hreq && !p2_err_i) begin
      claim_q      <= claim_line ? !host_done_i : !victim_valid;
      claim_set_q  <= p2_set_i[SetBits-1:0];
      claim_ways_q <= claim_line ? (NumWays'(1) << line_way) : (own_wait ? own_ways : '1);
    end
  end

  assign claim_here  = claim_q && (p2_set_i[SetBits-1:0] == claim_set_q) && !p2_hreq;
  assign claimed     = claim_here && p2_hit_i && claim_ways_q[p2_hit_way_i];
  assign repl_excl   = claim_here ? (p2_excl_i | claim_ways_q) : p2_excl_i;
  assign walk_locked = maint_lock_valid && (p2_set_i[SetBits-1:0] == maint_lock_set)
                       && p2_hit_i && maint_lock_ways[p2_hit_way_i];

  assign claim_walk_locked = maint_lock_valid && (claim_set_q == maint_lock_set)
                             && ((maint_lock_ways & claim_ways_q) != '0);
  assign turn_set_o        = claim_set_q;
  assign turn_ways_o       = claim_ways_q;

  assign maint_lock_pass_o = p2_maint && maint_lock_valid
                             && (p2_set_i[SetBits-1:0] == maint_lock_set);

  // ===========================================================================
  // DECISION
  // ===========================================================================
  always_comb begin
    kind        = TrkReadMiss;
    need_trk    = 1'b0;
    need_fill   = 1'b0;
    need_victim = 1'b0;
    miss_alloc  = 1'b0;
    if (p2_maint) begin
      kind        = TrkMaintWb;
      need_trk    = maint_wb;
      need_victim = maint_wb;
    end else if (p2_host && (p2_src_i != SrcHreq)) begin
      // host data into the resident line, or through to memory
      kind     = host_data_line_i ? TrkWriteHit : TrkWriteThrough;
      need_trk = 1'b1;
    end else if (p2_hit_i) begin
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
      end else if (p2_req_i.full) begin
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
    if (p2_stash && !p2_maint) begin
      kind      = stash_kind;
      need_fill = 1'b0;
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
    rq_wake_now_o     = 1'b0;
    rq_wake_line_o    = 1'b0;
    rq_wake_release_o = 1'b0;
    rq_wake_pool_o    = 1'b0;
    rq_wake_set_o     = 1'b0;
    rq_wake_slot_o    = 1'b0;
    if (p2_client) begin
      if (p2_err_i) begin
        // corrected row goes back first, then the pass is replayed
        rq_wake_now_o = 1'b1;
      end else if (p2_order_i) begin
        rq_wake_slot_o = 1'b1;
      end else if (p2_lock_i) begin
        if (p2_read && p2_coal_ok_i) begin
          do_coal        = 1'b1;
          success        = coal_accept_i;
          rq_wake_line_o = !coal_accept_i;
        end else begin
          rq_wake_line_o = 1'b1;
        end
      end else if (p2_pend_i) begin
        rq_wake_line_o = 1'b1;
        rq_wake_set_o  = 1'b1;
      end else if (host_held_i) begin
        rq_wake_line_o = 1'b1;
      end else if (walk_locked || claimed) begin
        // woken by a row write of the set or a walker pass of it
        rq_wake_set_o = 1'b1;
      end else if (p2_hit_i && !client_dir_ok) begin
        // back-invalidates sent, or no hold entry left to send them from
        rq_wake_line_o    = host_free_i;
        rq_wake_release_o = !host_free_i;
      end else if (p2_hit_i && p2_read) begin
        if (dat_a_ready_i && credit_ok_i) begin
          do_read_hit = 1'b1;
          success     = 1'b1;
        end else begin
          rq_wake_now_o = 1'b1;
        end
      end else begin
        short_trk  = need_trk && !trk_ok;
        short_pool = (need_fill || need_victim) && !(pool_have && pool_ok);
        if (miss_alloc && victim_shared && !host_free_i) begin
          rq_wake_release_o = 1'b1;
        end else if (!short_trk && !short_pool && (p2_read || ack_ok_i)) begin
          do_alloc = 1'b1;
          success  = 1'b1;
        end else begin
          rq_wake_release_o = short_trk;
          rq_wake_pool_o    = short_pool;
          rq_wake_now_o     = !short_trk && !short_pool;
        end
      end
    end else if (host_alloc_i || host_data_alloc_i) begin
      do_alloc = 1'b1;
    end else if (maint_wb) begin
      do_alloc = walk_res_ok;
    end
  end

  // ===========================================================================
  // HOST DECISIONS
  // ===========================================================================
  // Client hits ask the directory engine before they proceed; misses have
  // no directory. A host request's miss allocates through the same path.
  logic client_dir_pass;

  assign client_dir_pass    = p2_client && !p2_err_i && !p2_order_i && !p2_lock_i && !p2_pend_i
                              && !host_held_i && !walk_locked && !claimed && p2_hit_i;
  assign client_dir_ok      = host_done_i;
  assign host_valid_o       = (p2_host && !p2_err_i) || client_dir_pass || maint_snoop;
  assign host_can_alloc_o   = victim_valid && (!victim_shared || host_free_i);
  assign host_res_ok_o      = host_res_ok;
  assign evict_valid_o      = do_alloc && miss_alloc && victim_shared;
  assign host_data_trk_ok_o = host_common_ok || trk_host_free_i;
  assign host_nap_o         = p2_host && !host_done_i;

  always_comb begin
    unique case (p2_src_i)
      SrcHreq:  host_pass_o = DirHostReq;
      SrcHwb:   host_pass_o = DirHostWb;
      SrcHrsp:  host_pass_o = DirHostRsp;
      SrcMaint: host_pass_o = maint_snoop_pass;
      default:  host_pass_o = p2_read ? DirClientRd : DirClientWr;
    endcase
  end

  // A walker snoop acts on the way it chose rather than on the looked-up line.
  assign host_line_o     = p2_maint ? maint_line : p2_req_i.line;
  assign host_resident_o = p2_maint || p2_hit_i;
  assign host_way_o      = p2_maint ? maint_way : p2_hit_way_i;
  assign host_entry_o    = p2_maint ? maint_entry : p2_row_i[p2_hit_way_i];
  assign host_lock_o     = !p2_maint && (p2_lock_i || p2_pend_i || (p2_hreq && walk_locked && !host_held_i)
                                          || turn_pass);

  assign hreq_ready_o = p2_valid_i && (p2_src_i == SrcHreq) && host_done_i;
  assign hwb_ready_o  = p2_valid_i && (p2_src_i == SrcHwb) && host_done_i;
  assign hrsp_ready_o = p2_valid_i && (p2_src_i == SrcHrsp) && host_done_i;

  assign rq_done_valid_o  = p2_client;
  assign rq_done_retry_o  = !success;
  assign rq_wake_behind_o = p2_behind_i;

  // tracker allocation
  always_comb begin
    alloc_o              = '0;
    alloc_o.kind         = kind;
    alloc_o.line         = p2_maint ? maint_line : p2_req_i.line;
    alloc_o.set          = p2_set_i;
    alloc_o.way          = p2_maint ? maint_way : (p2_hit_i ? p2_hit_way_i : victim_way);
    alloc_o.part         = p2_maint ? maint_entry.part : p2_req_i.part;
    alloc_o.victim_valid = p2_maint || (miss_alloc && victim_dirty);
    alloc_o.victim_line  = p2_maint ? maint_line : victim_line;
    alloc_o.victim_way   = p2_maint ? maint_way : victim_way;
    alloc_o.fill_pool    = need_fill ? fill_pool : '0;
    alloc_o.victim_pool  = need_victim ? victim_pool : '0;
    alloc_o.data_pool    = host_data_alloc_i ? host_data_entry_i : p2_req_i.pool;
    alloc_o.data_full    = host_data_alloc_i || p2_req_i.full;
    alloc_o.port         = p2_req_i.port;
    alloc_o.tid          = p2_req_i.tid;
    alloc_o.poison_fill  = p2_poison_i;
  end

  assign alloc_valid_o = do_alloc;
  assign alloc_host_o  = host_data_alloc_i;
  assign pool_take_o   = do_alloc ? take : 2'b00;

  // coalescing
  assign coal_valid_o       = do_coal;
  assign coal_idx_o         = p2_coal_idx_i;
  assign coal_waiter_o.port = p2_req_i.port;
  assign coal_waiter_o.tid  = p2_req_i.tid;

  // occupancy
  // A handover is a read hit, so it never meets an allocation or an error pass.
  assign occ_inc_valid = (do_alloc && miss_alloc) || stash_handover;
  assign occ_inc_part  = p2_req_i.part;
  // A walker pass has no miss, no read hit and no tag error, so it has the
  // decrement to itself.
  assign occ_dec_valid = (do_alloc && miss_alloc && (victim_entry.state != StI)) || stash_handover
                         || (maint_clear_o != '0);
  assign occ_dec_part  = maint_inv ? maint_inv_part
                       : (maint_wb ? maint_entry.part
                       : (stash_handover ? p2_row_i[p2_hit_way_i].part : victim_entry.part));
  assign occ_dec_count = maint_inv ? maint_inv_count : (WayBits + 1)'(1);

  // Every damaged entry that held a line leaves its partition.
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      occ_drop[w] = p2_valid_i && p2_err_i && p2_unc_ways_i[w] && (p2_row_i[w].state != StI);
    end
  end

  // withhold rule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wh_trk_q  <= 1'b0;
      wh_pool_q <= 1'b0;
      wh_slot_q <= '0;
    end else if (p2_client && !p2_err_i) begin
      if ((short_trk || short_pool) && rq_oldest_valid_i && (rq_oldest_slot_i == p2_slot_i)) begin
        wh_trk_q  <= short_trk;
        wh_pool_q <= short_pool;
        wh_slot_q <= p2_slot_i;
      end else if (is_withholder) begin
        wh_trk_q  <= 1'b0;
        wh_pool_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // TURN OF THE CLIENTS
  // ===========================================================================
  // A grant of a line whose client accesses wait in the retry queue hands
  // the line to them. Host requests keep clear of it until one of them starts.
  ia_slice_pipe_turn #(
    .SetsPerSlice(SetsPerSlice)
  ) u_turn (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .client_i    (p2_client && !p2_err_i),
    .hreq_i      (p2_hreq && !p2_err_i),
    .line_tag_i  (tag_of(p2_req_i.line, SetBits)),
    .maint_i     (p2_maint && !p2_err_i),
    .err_i       (p2_valid_i && p2_err_i),
    .set_i       (p2_set_i[SetBits-1:0]),
    .line_i      (claim_line),
    .line_way_i  (line_way),
    .waits_i     (p2_waits_i),
    .success_i   (success),
    .pass_free_i (!host_held_i && !walk_locked && !p2_lock_i && !p2_pend_i && !p2_order_i),
    .granted_i   (host_done_i),
    .alloc_i     (do_alloc && miss_alloc),
    .victim_way_i(victim_way),
    .clear_ways_i(maint_clear_o),
    .claim_set_i (claim_set_q),
    .claim_ways_i(claim_ways_q),
    .claim_held_i(turn_host_held_i || claim_walk_locked),
    .line_busy_i (turn_busy_i),
    .line_asleep_i(turn_asleep_i),
    .turn_o      (turn),
    .turn_first_o(turn_first_o),
    .turn_tag_o  (turn_tag_o),
    .turn_pass_o (turn_pass)
  );

  // ===========================================================================
  // ENTRIES OWED TO THE WALKER AND THE HOST REQUEST
  // ===========================================================================
  // A walker write-back of the set the walker is working on, or the slice's
  // host request, that finds no tracker entry or buffer is owed the next
  // ones that free. Until it has allocated, client passes take neither and
  // host data takes only its reserved entry, and of the two the one that
  // began to wait first goes first. Misses that keep every entry busy can
  // otherwise take each freed entry ahead of them for as long as they go on.
  assign walk_waiting   = walk_wait_q && maint_lock_valid
                          && (maint_lock_set == walk_wait_set_q);
  assign owed           = walk_waiting || host_wait_q;
  assign walk_res_ok    = trk_any && pool_have && !(host_wait_q && host_first_q);
  assign host_res_ok    = trk_any && pool_have && !(walk_waiting && !host_first_q);
  assign host_common_ok = trk_any && !wh_trk_q && !owed;

  // Only a write-back that the walker will come back for is owed, which
  // leaves out passes of higher sets already in flight.
  assign walk_short     = p2_maint && maint_wb && !walk_res_ok;
  assign walk_to_record = !maint_lock_valid || (p2_set_i[SetBits-1:0] <= maint_lock_set);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q     <= 1'b0;
      walk_wait_set_q <= '0;
      host_wait_q     <= 1'b0;
      host_first_q    <= 1'b0;
    end else begin
      if (walk_short && walk_to_record) begin
        walk_wait_q     <= 1'b1;
        walk_wait_set_q <= p2_set_i[SetBits-1:0];
        if (!walk_waiting) host_first_q <= host_wait_q;
      end else if (maint_alloc_o || !walk_waiting || !maint_active_i) begin
        walk_wait_q <= 1'b0;
      end

      if (p2_hreq && !p2_err_i) begin
        host_wait_q <= host_short_i;
        if (host_short_i && !host_wait_q) host_first_q <= !walk_waiting;
      end
    end
  end

  assign do_read_hit_o    = do_read_hit;
  assign do_alloc_o       = do_alloc;
  assign miss_alloc_o     = miss_alloc;
  assign victim_way_o     = victim_way;
  assign victim_entry_o   = victim_entry;
  assign victim_line_o    = victim_line;
  assign age_mask_o       = age_mask;
  assign age_amount_o     = age_amount;
  assign stash_wt_o       = stash_wt;
  assign stash_consume_o  = stash_consume;
  assign stash_handover_o = stash_handover;
  assign quota_override_o = quota_override;

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(AllocOnlyWithFreeEntry,
             alloc_valid_o |-> (trk_free_i != '0) || (alloc_host_o && trk_host_free_i))
  `IA_ASSERT(TakeOnlyOffered, ((pool_take_o & ~pool_cand_valid_i) == '0))
  `IA_ASSERT(MissWayNotBusy, alloc_valid_o && miss_alloc |-> !p2_excl_i[victim_way])
  `IA_ASSERT(WalkerAllocOnlyWriteBack, maint_alloc_o |-> maint_wb && kind == TrkMaintWb)
  `IA_ASSERT(WalkerNeverMisses, p2_maint |-> !miss_alloc && !do_read_hit && !do_coal)
  `IA_ASSERT(WalkerNoHostData, p2_maint |-> !host_alloc_i && !host_data_alloc_i)
  `IA_ASSERT(WalkerClearsWhatItChose, (maint_clear_o & maint_clean_o) == '0)
  `IA_ASSERT(NoStartOnLockedWay, p2_client && (walk_locked || claimed) |-> !do_alloc && !do_read_hit)
  `IA_ASSERT(NoClientWhileOwed, alloc_valid_o && p2_client |-> !owed)
  `IA_ASSERT(OwedInTurn, alloc_valid_o && (p2_maint || p2_hreq) && walk_waiting && host_wait_q |->
             (p2_hreq == host_first_q))
  `IA_ASSERT(NoVictimClaimed, alloc_valid_o && miss_alloc && claim_here |-> !claim_ways_q[victim_way])
  // The host port keeps the request until its grant, which drops the claim.
  `IA_ASSERT(ClaimHasRequest, claim_q |-> hreq_valid_i)
  `IA_ASSERT(NoClaimInTurn, claim_q |-> !turn)
  `IA_ASSERT(NoGrantInTurn, turn_pass |-> !host_done_i && !host_alloc_i)
  `IA_ASSERT_KNOWN(AllocKnown, alloc_valid_o)
  `IA_ASSERT(AllocPayloadKnown, alloc_valid_o |-> !$isunknown(alloc_o))
  `IA_ASSERT(CoalesceKnown, coal_valid_o |-> !$isunknown({coal_idx_o, coal_waiter_o}))
  `IA_ASSERT_KNOWN(PoolTakeKnown, pool_take_o)
  `IA_COVER(CoverCoalesce, coal_valid_o && coal_accept_i)
  `IA_COVER(CoverWithhold, wh_trk_q || wh_pool_q)
  `IA_COVER(CoverBypass, alloc_valid_o && alloc_o.kind == TrkReadBypass)
  `IA_COVER(CoverDirtyVictim, alloc_valid_o && alloc_o.victim_valid)
  `IA_COVER(CoverWalkerLockWait, p2_client && walk_locked)
  `IA_COVER(CoverHostLockWait, p2_hreq && walk_locked && !host_held_i)
  `IA_COVER(CoverClaimWait, p2_client && claimed)
  `IA_COVER(CoverHitClaimWait, p2_client && claimed && $onehot(claim_ways_q))
  `IA_COVER(CoverWalkerOwed, walk_waiting && trk_any)
  `IA_COVER(CoverHostOwed, host_wait_q && trk_any)
  `IA_COVER(CoverBothOwed, walk_waiting && host_wait_q)

endmodule
