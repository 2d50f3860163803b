// Host directory engine: the decision of one pass on a line's directory and host hold.
module ia_dir_engine
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     valid_i,
  input  dir_in_t  in_i,
  output dir_out_t out_o
);

  `include "ia_assert.svh"

  // DIRECTORY SEEN BY THE PASS
  // A held victim carries its own directory; otherwise the tag entry holds it.
  logic       is_victim;
  logic       locked;
  agent_vec_t me;
  agent_vec_t dir_sharers;
  logic       dir_owner;
  agent_vec_t others;
  agent_vec_t owner_vec;

  assign is_victim   = (in_i.hold.lock == LockVictim);
  assign locked      = (in_i.hold.lock != LockNone) || in_i.client_lock;
  assign me          = agent_vec_t'(1) << in_i.agent;
  assign dir_sharers = is_victim ? in_i.hold.sharers : in_i.sharers;
  assign dir_owner   = is_victim ? in_i.hold.owner : in_i.owner;
  assign others      = dir_sharers & ~me;
  assign owner_vec   = (in_i.owner && in_i.resident) ? in_i.sharers : '0;

  // A host request that snooped keeps its hold through the answers, so no
  // other pass can take the line before its grant.
  logic req_mine;
  logic req_waits;

  assign req_mine  = (in_i.hold.lock == LockSnoop) && in_i.hold.for_request
                     && (in_i.hold.grant_agent == in_i.agent);
  assign req_waits = req_mine && ((in_i.hold.bi_out != '0) || in_i.client_lock);

  // MESSAGE DECODE
  logic is_rdown;
  logic is_dirty_wb;
  logic rsp_goack;
  logic rsp_keeps;
  logic rsp_fwd;

  assign is_rdown    = (hreq_op_e'(in_i.op[0]) == HreqRdOwn);
  assign is_dirty_wb = (hwb_op_e'(in_i.op[0]) == HwbDirtyEvict);
  assign rsp_goack   = (hrsp_op_e'(in_i.op) == HrspGoAck);
  assign rsp_keeps   = (hrsp_op_e'(in_i.op) inside {HrspRspS, HrspRspSFwdM});
  assign rsp_fwd     = (hrsp_op_e'(in_i.op) inside {HrspRspIFwdM, HrspRspSFwdM});

  // Only a back-invalidate that is still outstanding takes an answer, and a
  // BISnpInv takes no answer that keeps a copy. One that is decided but not
  // yet sent has not reached its agent, so an answer to it is unexpected.
  logic rsp_matches;
  logic rsp_legal;

  assign rsp_matches = ((in_i.hold.lock == LockSnoop) || is_victim)
                       && in_i.hold.bi_out[in_i.agent] && !in_i.unsent[in_i.agent];
  assign rsp_legal   = rsp_matches && !(rsp_keeps && (in_i.hold.bi_op == DbiSnpInv));

  // Only a sharer can write back, and only the owner can hold dirty data.
  logic wb_known;
  logic wb_legal;

  assign wb_known = is_victim || in_i.resident;
  assign wb_legal = dir_sharers[in_i.agent] && (!is_dirty_wb || dir_owner);

  // DECISION
  agent_vec_t bi_left;

  always_comb begin
    out_o         = '0;
    out_o.sharers = dir_sharers;
    out_o.owner   = dir_owner;
    out_o.hold    = in_i.hold;
    out_o.err     = ErrNone;
    bi_left       = in_i.hold.bi_out & ~me;

    if (valid_i) begin
      unique case (in_i.pass)
        // RdShared and RdOwn
        DirHostReq: begin
          if ((locked && !req_mine) || req_waits) begin
            out_o.retry = 1'b1;
          end else if (req_mine && !in_i.resident) begin
            // the line was lost to a tag error while snooped, so the request allocates again
            out_o.hold_write   = 1'b1;
            out_o.hold         = '0;
            out_o.release_hold = 1'b1;
            out_o.retry        = 1'b1;
          end else if (!in_i.resident) begin
            out_o.alloc = in_i.can_alloc;
            out_o.retry = 1'b1;
          end else if (!is_rdown && ((owner_vec & ~me) != '0)) begin
            out_o.dbi_valid        = 1'b1;
            out_o.dbi_agents       = owner_vec & ~me;
            out_o.dbi_op           = DbiSnpData;
            out_o.hold_write       = 1'b1;
            out_o.hold             = '0;
            out_o.hold.lock        = LockSnoop;
            out_o.hold.for_request = 1'b1;
            out_o.hold.grant_agent = in_i.agent;
            out_o.hold.bi_out      = owner_vec & ~me;
            out_o.hold.bi_op       = DbiSnpData;
            out_o.retry            = 1'b1;
          end else if (is_rdown && (others != '0)) begin
            out_o.dbi_valid        = 1'b1;
            out_o.dbi_agents       = others;
            out_o.dbi_op           = DbiSnpInv;
            out_o.hold_write       = 1'b1;
            out_o.hold             = '0;
            out_o.hold.lock        = LockSnoop;
            out_o.hold.for_request = 1'b1;
            out_o.hold.grant_agent = in_i.agent;
            out_o.hold.bi_out      = others;
            out_o.hold.bi_op       = DbiSnpInv;
            out_o.retry            = 1'b1;
          end else begin
            out_o.done             = 1'b1;
            out_o.go_valid         = 1'b1;
            out_o.go_op            = is_rdown ? DrspGoE : DrspGoS;
            out_o.dir_write        = 1'b1;
            out_o.sharers          = is_rdown ? me : (in_i.sharers | me);
            out_o.owner            = is_rdown;
            out_o.hold_write       = 1'b1;
            out_o.hold             = '0;
            out_o.hold.lock        = LockGrant;
            out_o.hold.grant_agent = in_i.agent;
          end
        end

        // DirtyEvict and CleanEvict
        DirHostWb: begin
          if (is_dirty_wb && !in_i.data_ready) begin
            out_o.retry = 1'b1;
          end else if (is_dirty_wb && in_i.client_lock) begin
            // data waits until no client transaction writes the line or its victim
            out_o.retry = 1'b1;
          end else if (!wb_known && in_i.client_lock) begin
            // the line may be the victim of an older pass that is not set up yet
            out_o.retry = 1'b1;
          end else if (!wb_known) begin
            out_o.done  = 1'b1;
            out_o.wbcmp = 1'b1;
            out_o.data  = is_dirty_wb ? DataToMemory : DataNone;
            out_o.err   = ErrOrphanWb;
          end else if (!wb_legal) begin
            out_o.done  = 1'b1;
            out_o.wbcmp = 1'b1;
            out_o.data  = is_dirty_wb ? DataDrop : DataNone;
            out_o.err   = ErrHostProto;
          end else begin
            out_o.done    = 1'b1;
            out_o.wbcmp   = 1'b1;
            out_o.sharers = dir_sharers & ~me;
            out_o.owner   = 1'b0;
            if (is_victim) begin
              out_o.hold_write   = 1'b1;
              out_o.hold.sharers = dir_sharers & ~me;
              out_o.hold.owner   = 1'b0;
              if (is_dirty_wb) begin
                out_o.hold.victim_dirty = 1'b1;
                out_o.data              = DataToVictim;
              end
            end else begin
              out_o.dir_write = 1'b1;
              out_o.set_dirty = is_dirty_wb;
              out_o.data      = is_dirty_wb ? DataToLine : DataNone;
            end
          end
        end

        // answers to back-invalidates and GOAck
        DirHostRsp: begin
          if (rsp_fwd && (!in_i.data_ready || in_i.client_lock)) begin
            out_o.retry = 1'b1;
          end else if (rsp_goack) begin
            out_o.done = 1'b1;
            if ((in_i.hold.lock == LockGrant) && (in_i.hold.grant_agent == in_i.agent)) begin
              out_o.hold_write   = 1'b1;
              out_o.hold         = '0;
              out_o.release_hold = 1'b1;
            end else begin
              out_o.err = ErrHostProto;
            end
          end else if (!rsp_legal) begin
            out_o.done = 1'b1;
            out_o.data = rsp_fwd ? DataDrop : DataNone;
            out_o.err  = ErrHostProto;
          end else begin
            out_o.done        = 1'b1;
            out_o.hold_write  = 1'b1;
            out_o.hold.bi_out = bi_left;
            out_o.sharers     = rsp_keeps ? dir_sharers : (dir_sharers & ~me);
            out_o.owner       = 1'b0;
            if (is_victim) begin
              out_o.hold.sharers = out_o.sharers;
              out_o.hold.owner   = 1'b0;
              if (rsp_fwd) begin
                out_o.hold.victim_dirty = 1'b1;
                out_o.data              = DataToVictim;
              end
            end else if (in_i.resident) begin
              out_o.dir_write = 1'b1;
              out_o.set_dirty = rsp_fwd;
              out_o.data      = rsp_fwd ? DataToLine : DataNone;
            end else begin
              // the line was lost to a tag error while snooped
              out_o.data = rsp_fwd ? DataToMemory : DataNone;
            end
            // the snoop of a host request stays until the request's grant
            if ((bi_left == '0) && !in_i.hold.for_request) begin
              out_o.release_hold = 1'b1;
              out_o.victim_wb    = is_victim && (in_i.hold.victim_dirty || rsp_fwd);
              out_o.hold         = '0;
            end
          end
        end

        // client read of an owned line
        DirClientRd: begin
          if (locked) begin
            out_o.retry = 1'b1;
          end else if (owner_vec != '0) begin
            out_o.dbi_valid   = 1'b1;
            out_o.dbi_agents  = owner_vec;
            out_o.dbi_op      = DbiSnpData;
            out_o.hold_write  = 1'b1;
            out_o.hold        = '0;
            out_o.hold.lock   = LockSnoop;
            out_o.hold.bi_out = owner_vec;
            out_o.hold.bi_op  = DbiSnpData;
            out_o.retry       = 1'b1;
          end else begin
            out_o.done = 1'b1;
          end
        end

        // client write or stash of a host-held line
        DirClientWr: begin
          if (locked) begin
            out_o.retry = 1'b1;
          end else if (in_i.resident && (in_i.sharers != '0)) begin
            out_o.dbi_valid   = 1'b1;
            out_o.dbi_agents  = in_i.sharers;
            out_o.dbi_op      = DbiSnpInv;
            out_o.hold_write  = 1'b1;
            out_o.hold        = '0;
            out_o.hold.lock   = LockSnoop;
            out_o.hold.bi_out = in_i.sharers;
            out_o.hold.bi_op  = DbiSnpInv;
            out_o.retry       = 1'b1;
          end else begin
            out_o.done = 1'b1;
          end
        end

        // eviction: a host-held victim stays held with its directory
        DirEvict: begin
          out_o.done              = 1'b1;
          out_o.dbi_valid         = 1'b1;
          out_o.dbi_agents        = in_i.sharers;
          out_o.dbi_op            = DbiSnpInv;
          out_o.hold_write        = 1'b1;
          out_o.hold              = '0;
          out_o.hold.lock         = LockVictim;
          out_o.hold.bi_out       = in_i.sharers;
          out_o.hold.bi_op        = DbiSnpInv;
          out_o.hold.sharers      = in_i.sharers;
          out_o.hold.owner        = in_i.owner;
          out_o.hold.victim_dirty = in_i.dirty;
        end

        default: begin
          out_o.err = ErrHostProto;
        end
      endcase
    end
  end

  // ASSERTIONS
  // Only the eviction engine gets DirEvict. Its input has no hold and no
  // client lock, and it is valid only for a resident victim with sharers.
  `IA_ASSERT(EvictOfSharedVictim,
             valid_i && (in_i.pass == DirEvict) |-> !locked && in_i.resident && (in_i.sharers != '0))
  `IA_ASSERT(OneOutcome, valid_i |-> $onehot0({out_o.done, out_o.retry}))
  `IA_ASSERT(NoSnoopOfRequester,
             valid_i && out_o.dbi_valid && (in_i.pass == DirHostReq) |-> !out_o.dbi_agents[in_i.agent])
  `IA_ASSERT(OneBackInvalidatePerLine, out_o.dbi_valid |-> in_i.hold.lock == LockNone)
  `IA_ASSERT(AnsweredRequestGranted,
             valid_i && (in_i.pass == DirHostReq) && req_mine && !req_waits && in_i.resident
             |-> out_o.go_valid)
  `IA_ASSERT(SnoopHasTargets, out_o.dbi_valid |-> out_o.dbi_agents != '0)
  `IA_ASSERT(GrantOnlyUnlocked, out_o.go_valid |-> (!locked || (req_mine && !req_waits)) && in_i.resident)
  `IA_ASSERT(GrantAndSnoopApart, !(out_o.go_valid && out_o.dbi_valid))
  `IA_ASSERT(OwnerExact, out_o.dir_write && out_o.owner |-> $onehot(out_o.sharers))
  `IA_ASSERT(WritebackAnswered, valid_i && (in_i.pass == DirHostWb) && out_o.done |-> out_o.wbcmp)
  `IA_ASSERT(VictimWritebackOnRelease, out_o.victim_wb |-> out_o.release_hold)
  `IA_ASSERT_KNOWN(OutKnown, valid_i ? out_o : '0)

endmodule
