// Host side of the slice pipeline: directory decisions at S2, host holds and the outbound host messages.
module ia_slice_pipe_host
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned HoldEntries  = 8,
  parameter int unsigned WbCmpDepth   = 2,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice),
  localparam int unsigned HoldBits    = $clog2(HoldEntries)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // S1 lookup
  input  logic                          look_valid_i,
  input  agent_t                        look_agent_i,
  input  la_t                           look_line_i,
  input  set_t                          look_set_i,
  output logic          [NumWays-1:0]   look_busy_o,

  // line of the turn of the clients
  input  set_t                          watch_set_i,
  input  logic          [NumWays-1:0]   watch_ways_i,
  output logic                          watch_held_o,

  // S2 pass
  input  logic                          pass_valid_i,
  input  dir_pass_e                     pass_i,
  input  agent_t                        agent_i,
  input  logic          [2:0]           op_i,
  input  la_t                           line_i,
  input  logic                          resident_i,
  input  way_t                          way_i,
  input  tag_entry_t                    entry_i,
  input  logic                          client_lock_i,
  input  logic                          can_alloc_i,    // a usable way for a miss
  input  logic                          alloc_res_ok_i, // a tracker entry and buffers for it
  input  logic                          go_res_ok_i,    // data array read and response credit
  input  logic                          data_trk_ok_i,  // a tracker entry for host data
  output logic                          held_o,         // line under a host hold
  output logic                          free_ok_o,      // a hold entry is free
  output logic                          done_o,
  output logic                          alloc_o,
  output logic                          alloc_short_o,  // a miss that found no entry or buffer
  output logic                          dir_write_o,
  output logic          [NumAgents-1:0] sharers_o,
  output logic                          owner_o,
  output logic                          go_read_o,
  output logic          [HoldBits-1:0]  go_idx_o,
  output logic                          data_alloc_o,   // host data to the line or to memory
  output logic                          data_line_o,
  output pool_idx_t                     data_entry_o,

  // host data beats
  input  logic                          hdat_valid_i,
  input  hdat_msg_t                     hdat_i,
  output logic                          hdat_free_o,
  output logic          [PoolBanks-1:0] hb_next_bank_o,
  output logic                          hb_valid_o,
  output pool_idx_t                     hb_entry_o,
  output logic                          hb_half_o,
  output logic                          hb_poison_o,
  output logic          [BeatBits-1:0]  hb_data_o,
  input  logic          [PoolFreePorts-1:0] pool_free_i,
  input  pool_idx_t     [PoolFreePorts-1:0] pool_free_idx_i,

  // eviction of a host-held way by the same pass
  input  logic                          evict_valid_i,
  input  la_t                           evict_line_i,
  input  way_t                          evict_way_i,
  input  tag_entry_t                    evict_entry_i,

  // end of a hold, for waiting passes
  output logic                          rel_valid_o,
  output la_t                           rel_line_o,
  input  logic                          rel_taken_i,

  // GO data at the head of the response queue
  input  logic                          go_valid_i,
  input  logic          [HoldBits-1:0]  go_head_idx_i,
  input  logic          [LineBits-1:0]  go_data_i,
  input  logic          [BeatsPerLine-1:0] go_poison_i,
  output logic                          go_pop_o,

  // outbound host channels, each with a promise that a taken message is followed at once
  output logic                          dbi_valid_o,
  output logic                          dbi_more_o,
  input  logic                          dbi_ready_i,
  output dbi_msg_t                      dbi_o,
  output logic                          drsp_valid_o,
  output logic                          drsp_more_o,
  input  logic                          drsp_ready_i,
  output drsp_msg_t                     drsp_o,
  output logic                          ddat_valid_o,
  output logic                          ddat_more_o,
  input  logic                          ddat_ready_i,
  output ddat_msg_t                     ddat_o,

  output err_event_t                    err_o
);

  `include "ia_assert.svh"

  // ===========================================================================
  // HOLDS
  // ===========================================================================
  logic                look_hit;
  logic [HoldBits-1:0] look_idx;
  logic                p2_hit_q;
  logic [HoldBits-1:0] p2_idx_q;
  dir_hold_t           rd_hold;
  agent_vec_t          rd_unsent;
  logic                upd_valid;
  dir_hold_t           upd_hold;
  logic                upd_excl;
  logic                new_valid;
  la_t                 new_line;
  way_t                new_way;
  dir_hold_t           new_hold;
  logic                new_excl;
  logic [HoldBits-1:0] new_idx;
  drsp_msg_t           go_msg;

  ia_dir_hold #(
    .Entries(HoldEntries),
    .SetBits(SetBits)
  ) u_hold (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .look_line_i(look_line_i),
    .look_set_i (look_set_i),
    .look_hit_o (look_hit),
    .look_idx_o (look_idx),
    .look_busy_o(look_busy_o),
    .watch_set_i(watch_set_i),
    .watch_ways_i(watch_ways_i),
    .watch_held_o(watch_held_o),
    .rd_idx_i   (p2_idx_q),
    .rd_hold_o  (rd_hold),
    .rd_unsent_o(rd_unsent),
    .free_ok_o  (free_ok_o),
    .upd_valid_i(upd_valid),
    .upd_idx_i  (p2_idx_q),
    .upd_hold_i (upd_hold),
    .upd_excl_i (upd_excl),
    .new_valid_i(new_valid),
    .new_line_i (new_line),
    .new_way_i  (new_way),
    .new_hold_i (new_hold),
    .new_excl_i (new_excl),
    .new_idx_o  (new_idx),
    .dbi_valid_o(dbi_valid_o),
    .dbi_more_o (dbi_more_o),
    .dbi_ready_i(dbi_ready_i),
    .dbi_o      (dbi_o),
    .go_idx_i   (go_head_idx_i),
    .go_msg_o   (go_msg),
    .rel_valid_o(rel_valid_o),
    .rel_line_o (rel_line_o),
    .rel_taken_i(rel_taken_i)
  );

  // Passes in S1 and S2 never share a set, so the entry found in S1 is still
  // the line's entry when the pass reaches S2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_hit_q <= 1'b0;
      p2_idx_q <= '0;
    end else if (look_valid_i) begin
      p2_hit_q <= look_hit;
      p2_idx_q <= look_idx;
    end
  end

  assign held_o = p2_hit_q;

  // ===========================================================================
  // HOST DATA
  // ===========================================================================
  logic      data_ready;
  pool_idx_t data_entry;
  logic      data_claim;
  logic      data_drop;
  logic      beat_lost;
  la_t       beat_lost_line;

  ia_dir_hdat u_hdat (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hdat_valid_i   (hdat_valid_i),
    .hdat_i         (hdat_i),
    .hdat_free_o    (hdat_free_o),
    .drop_o         (beat_lost),
    .drop_line_o    (beat_lost_line),
    .next_bank_o    (hb_next_bank_o),
    .wr_valid_o     (hb_valid_o),
    .wr_entry_o     (hb_entry_o),
    .wr_half_o      (hb_half_o),
    .wr_poison_o    (hb_poison_o),
    .wr_data_o      (hb_data_o),
    .look_agent_i   (look_agent_i),
    .look_line_i    (look_line_i),
    .look_valid_i   (look_valid_i),
    .ready_o        (data_ready),
    .entry_o        (data_entry),
    .claim_i        (data_claim),
    .drop_claim_i   (data_drop),
    .pool_free_i    (pool_free_i),
    .pool_free_idx_i(pool_free_idx_i)
  );

  // ===========================================================================
  // DECISIONS
  // ===========================================================================
  dir_in_t  main_in;
  dir_out_t main_out;
  dir_in_t  evict_in;
  dir_out_t evict_out;

  always_comb begin
    main_in             = '0;
    main_in.pass        = pass_i;
    main_in.agent       = agent_i;
    main_in.op          = op_i;
    main_in.resident    = resident_i;
    main_in.sharers     = entry_i.sharers;
    main_in.owner       = entry_i.owner;
    main_in.dirty       = (entry_i.state == StD);
    main_in.client_lock = client_lock_i;
    main_in.hold        = p2_hit_q ? rd_hold : '0;
    main_in.unsent      = p2_hit_q ? rd_unsent : '0;
    main_in.can_alloc   = can_alloc_i;
    main_in.data_ready  = data_ready;
  end

  always_comb begin
    evict_in          = '0;
    evict_in.pass     = DirEvict;
    evict_in.resident = 1'b1;
    evict_in.sharers  = evict_entry_i.sharers;
    evict_in.owner    = evict_entry_i.owner;
    evict_in.dirty    = (evict_entry_i.state == StD);
  end

  ia_dir_engine u_engine (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(pass_valid_i),
    .in_i   (main_in),
    .out_o  (main_out)
  );

  ia_dir_engine u_evict_engine (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(evict_valid_i),
    .in_i   (evict_in),
    .out_o  (evict_out)
  );

  // A decision takes effect only when everything it starts has room;
  // otherwise the pass is replayed unchanged.
  logic main_new;
  logic wb_ok;
  logic commit;
  logic data_moves;

  assign main_new   = main_out.hold_write && !p2_hit_q;
  assign data_moves = main_out.data inside {DataToLine, DataToVictim, DataToMemory};
  assign commit     = pass_valid_i
                      && (!main_new || free_ok_o)
                      && (!main_out.go_valid || go_res_ok_i)
                      && (!main_out.wbcmp || wb_ok)
                      && (!data_moves || data_trk_ok_i)
                      && (!main_out.alloc || alloc_res_ok_i);

  assign data_claim   = commit && data_moves;
  assign data_drop    = commit && (main_out.data == DataDrop);
  assign data_alloc_o = data_claim;
  assign data_line_o  = (main_out.data == DataToLine);
  assign data_entry_o = data_entry;

  assign done_o      = commit && main_out.done;
  assign alloc_o       = commit && main_out.alloc;
  assign alloc_short_o = pass_valid_i && main_out.alloc && !alloc_res_ok_i;
  assign dir_write_o = commit && main_out.dir_write;
  assign sharers_o   = main_out.sharers;
  assign owner_o     = main_out.owner;
  assign go_read_o   = commit && main_out.go_valid;
  assign go_idx_o    = p2_hit_q ? p2_idx_q : new_idx;

  assign upd_valid = commit && main_out.hold_write && p2_hit_q;
  assign upd_hold  = main_out.hold;
  assign upd_excl  = (main_out.go_op == DrspGoE);

  always_comb begin
    new_valid = 1'b0;
    new_line  = line_i;
    new_way   = way_i;
    new_hold  = main_out.hold;
    new_excl  = (main_out.go_op == DrspGoE);
    if (commit && main_new) begin
      new_valid = 1'b1;
    end else if (evict_valid_i && evict_out.hold_write) begin
      new_valid = 1'b1;
      new_line  = evict_line_i;
      new_way   = evict_way_i;
      new_hold  = evict_out.hold;
      new_excl  = 1'b0;
    end
  end

  // ===========================================================================
  // WBCMP
  // ===========================================================================
  logic      wb_push;
  drsp_msg_t wb_in;
  logic      wb_valid;
  logic      wb_pop;
  drsp_msg_t wb_head;
  logic [$clog2(WbCmpDepth+1)-1:0] wb_count;

  assign wb_push     = commit && main_out.wbcmp;
  assign wb_in.agent = agent_i;
  assign wb_in.op    = DrspWbCmp;
  assign wb_in.line  = line_i;

  ia_fifo #(
    .Depth(WbCmpDepth),
    .T    (drsp_msg_t)
  ) u_wbcmp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (wb_push),
    .in_ready_o (wb_ok),
    .in_data_i  (wb_in),
    .out_valid_o(wb_valid),
    .out_ready_i(wb_pop),
    .out_data_o (wb_head),
    .count_o    (wb_count)
  );

  // ===========================================================================
  // DRSP AND DDAT
  // ===========================================================================
  // The DRSP offer keeps its source until taken. A GO's beats follow its
  // handshake, half 0 first, and the queue head is popped after half 1.
  typedef enum logic [1:0] {
    GoIdle  = 2'd0,
    GoBeat0 = 2'd1,
    GoBeat1 = 2'd2
  } go_state_e;

  go_state_e go_state_q;
  logic      offer_q;
  logic      offer_go_q;
  logic      pick_go;
  logic      drsp_fire;
  logic      ddat_fire;

  assign pick_go      = offer_q ? offer_go_q : (go_valid_i && (go_state_q == GoIdle));
  assign drsp_valid_o = pick_go ? 1'b1 : wb_valid;
  assign drsp_o       = pick_go ? go_msg : wb_head;
  assign drsp_fire    = drsp_valid_o && drsp_ready_i;
  assign wb_pop       = drsp_fire && !pick_go;

  assign ddat_valid_o  = (go_state_q != GoIdle);
  assign ddat_o.agent  = go_msg.agent;
  assign ddat_o.line   = go_msg.line;
  assign ddat_o.half   = (go_state_q == GoBeat1);
  assign ddat_o.poison = go_poison_i[go_state_q == GoBeat1];
  assign ddat_o.data   = go_data_i[(go_state_q == GoBeat1)*BeatBits+:BeatBits];
  assign ddat_fire     = ddat_valid_o && ddat_ready_i;
  assign go_pop_o      = ddat_fire && (go_state_q == GoBeat1);

  // A GO is followed by a waiting WbCmp, because its beats keep the next GO
  // back. A WbCmp is followed by the next one in the queue. The promise goes
  // to the host port from a register, worked out from the next cycle's state.
  // A GO counts as offered there only when it is sure to be, so a GO that
  // arrives in that cycle beside a single WbCmp promises nothing. A WbCmp
  // pushed in this cycle only chooses between two results at the end, so the
  // pass's commit stays off the rest.
  typedef logic [$clog2(WbCmpDepth+1)-1:0] wb_count_t;

  wb_count_t wb_count_keep;  // next count without this cycle's push
  logic      go_sure_d;
  logic      more_kept;
  logic      more_pushed;
  logic      drsp_more_q;

  assign wb_count_keep = wb_count - wb_count_t'(wb_pop);
  assign go_sure_d     = (drsp_valid_o && !drsp_ready_i) ? pick_go :
                         (go_valid_i && (go_state_q == GoIdle) && !(drsp_fire && pick_go));
  assign more_kept     = go_sure_d ? (wb_count_keep != '0) : (wb_count_keep > wb_count_t'(1));
  assign more_pushed   = go_sure_d || (wb_count_keep != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drsp_more_q <= 1'b0;
    end else begin
      drsp_more_q <= wb_push ? more_pushed : more_kept;
    end
  end

  assign drsp_more_o = drsp_more_q;
  assign ddat_more_o = (go_state_q == GoBeat0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_state_q <= GoIdle;
      offer_q    <= 1'b0;
      offer_go_q <= 1'b0;
    end else begin
      offer_q    <= drsp_valid_o && !drsp_ready_i;
      offer_go_q <= pick_go;
      unique case (go_state_q)
        GoIdle:  if (drsp_fire && pick_go) go_state_q <= GoBeat0;
        GoBeat0: if (ddat_fire) go_state_q <= GoBeat1;
        GoBeat1: if (ddat_fire) go_state_q <= GoIdle;
        default: go_state_q <= GoIdle;
      endcase
    end
  end

  // ===========================================================================
  // ERRORS
  // ===========================================================================
  // A pass can report an event in the cycle in which a beat with no slot
  // left is lost, so both go to a gatherer, the pass first.
  err_event_t [1:0] err_new;
  logic             unused_err_busy;

  always_comb begin
    err_new          = '0;
    err_new[0].valid = commit && (main_out.err != ErrNone);
    err_new[0].kind  = main_out.err;
    err_new[0].line  = line_i;
    err_new[0].set   = set_of(line_i, SetBits);
    err_new[0].way   = way_i;
    err_new[1].valid = beat_lost;
    err_new[1].kind  = ErrHostProto;
    err_new[1].line  = beat_lost_line;
    err_new[1].set   = set_of(beat_lost_line, SetBits);
  end

  ia_err_gather #(
    .Inputs   (2),
    .Kinds    (2),
    .KindCodes({ErrHostProto, ErrOrphanWb}),
    .MaxBatch (ErrBatchHost),
    .PendBits (3),
    .HasLine  (1'b1),
    .HasPlace (1'b1)
  ) u_err_gather (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ev_i  (err_new),
    .busy_o(unused_err_busy),
    .err_o (err_o)
  );

  logic unused_ok;

  assign unused_ok = ^{unused_err_busy, main_out.set_dirty, main_out.victim_wb,
                       main_out.release_hold, main_out.dbi_valid, main_out.dbi_agents,
                       main_out.dbi_op, main_out.retry, evict_out, entry_i.tag, entry_i.part,
                       entry_i.rrpv, entry_i.disabled, entry_i.reserved, evict_entry_i.tag,
                       evict_entry_i.part, evict_entry_i.rrpv, evict_entry_i.disabled,
                       evict_entry_i.reserved, evict_entry_i.state};

  // ASSERTIONS
  `IA_ASSERT(EvictAloneInPass, evict_valid_i |-> !(commit && main_new))
  `IA_ASSERT(EvictHasRoom, evict_valid_i && evict_out.hold_write |-> free_ok_o)
  `IA_ASSERT(BeatsAfterGo, ddat_valid_o |-> go_valid_i)
  `IA_ASSERT_HANDSHAKE(DrspHandshake, drsp_valid_o, drsp_ready_i, drsp_o)
  `IA_ASSERT_HANDSHAKE(DdatHandshake, ddat_valid_o, ddat_ready_i, ddat_o)
  `IA_ASSERT_KNOWN(DrspValidKnown, drsp_valid_o)
  `IA_ASSERT_KNOWN(DdatValidKnown, ddat_valid_o)
  `IA_ASSERT(DrspMoreKept, drsp_more_o |-> drsp_valid_o &&
                           (pick_go ? wb_valid : (wb_count > wb_count_t'(1))))

endmodule
