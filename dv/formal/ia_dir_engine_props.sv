// Exclusive ownership in ia_dir_engine: its decisions on one line against a model of three host agents.
module ia_dir_engine_props
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic [2:0] pass_i,          // pass kind tried this cycle, none when zero
  input agent_t     pass_agent_i,
  input logic       pass_goack_i,    // a host response pass takes the GOAck first
  input logic [2:0] act_i,           // agent action tried this cycle, none when zero
  input agent_t     act_agent_i,
  input logic       act_keep_i,      // a BISnpData answer keeps a shared copy
  input logic       client_lock_i,
  input logic       can_alloc_i,
  input logic       data_ready_i,
  input logic       fill_i           // a client miss fills the line
);

  localparam int unsigned Agents = 3;

  // AGENT COPY
  typedef enum logic [1:0] {
    CopyI = 2'd0,
    CopyS = 2'd1,
    CopyE = 2'd2,
    CopyM = 2'd3
  } copy_e;

  // REQUEST OF AN AGENT
  typedef enum logic [1:0] {
    ReqNone    = 2'd0,
    ReqShared  = 2'd1,
    ReqOwn     = 2'd2,
    ReqGranted = 2'd3  // GO sent, GOAck not yet taken
  } req_e;

  // PASSES TRIED
  localparam logic [2:0] TryHostReq = 3'd1;
  localparam logic [2:0] TryHostWb = 3'd2;
  localparam logic [2:0] TryHostRsp = 3'd3;
  localparam logic [2:0] TryClientRd = 3'd4;
  localparam logic [2:0] TryClientWr = 3'd5;
  localparam logic [2:0] TryEvict = 3'd6;

  // AGENT ACTIONS TRIED
  localparam logic [2:0] ActRdShared = 3'd1;
  localparam logic [2:0] ActRdOwn = 3'd2;
  localparam logic [2:0] ActWriteback = 3'd3;
  localparam logic [2:0] ActAnswer = 3'd4;
  localparam logic [2:0] ActDrop = 3'd5;
  localparam logic [2:0] ActModify = 3'd6;

  // LINE STATE
  // Tag entry and host hold of the line, updated from the decisions as the
  // slice pipeline commits them.
  logic       resident_q;
  agent_vec_t sharers_q;
  logic       owner_q;
  logic       dirty_q;
  dir_hold_t  hold_q;

  // AGENTS
  copy_e [Agents-1:0]      copy_q;
  req_e  [Agents-1:0]      req_q;
  logic  [Agents-1:0]      wb_q;        // writeback sent, WbCmp not yet sent
  logic  [Agents-1:0]      wb_dirty_q;
  logic  [Agents-1:0]      bi_q;        // back-invalidate received, not answered
  dbi_op_e [Agents-1:0]    bi_op_q;
  logic  [Agents-1:0]      rsp_q;       // answer sent, not yet taken by a pass
  hrsp_op_e [Agents-1:0]   rsp_op_q;

  // PASS
  // A pass is tried only for a message that its agent has outstanding, so
  // a choice that the agent rules do not allow is no pass at all.
  logic     valid;
  dir_in_t  in;
  dir_out_t out;
  logic     pass_agent_ok;
  logic     take_goack;
  logic     evict_ok;

  assign pass_agent_ok = (pass_agent_i < agent_t'(Agents));
  assign evict_ok      = resident_q && (hold_q.lock == LockNone) && !client_lock_i;
  assign take_goack    = (req_q[pass_agent_i] == ReqGranted) && (pass_goack_i || !rsp_q[pass_agent_i]);

  always_comb begin
    valid = 1'b0;
    in    = '0;
    if (pass_agent_ok) begin
      unique case (pass_i)
        TryHostReq:  valid = (req_q[pass_agent_i] inside {ReqShared, ReqOwn});
        TryHostWb:   valid = wb_q[pass_agent_i];
        TryHostRsp:  valid = rsp_q[pass_agent_i] || (req_q[pass_agent_i] == ReqGranted);
        TryClientRd: valid = 1'b1;
        TryClientWr: valid = 1'b1;
        // The replacement never picks a way with a live hold other than a
        // victim, nor a line a client transaction locks, and the eviction
        // engine is given no hold and no lock, and only a victim with
        // sharers, as in the slice.
        TryEvict:    valid = evict_ok && (sharers_q != '0);
        default:     valid = 1'b0;
      endcase
    end

    in.agent       = pass_agent_i;
    in.resident    = resident_q;
    in.sharers     = sharers_q;
    in.owner       = owner_q;
    in.dirty       = dirty_q;
    in.client_lock = client_lock_i;
    in.hold        = hold_q;
    in.can_alloc   = can_alloc_i;
    in.data_ready  = data_ready_i;
    unique case (pass_i)
      TryHostReq: begin
        in.pass = DirHostReq;
        in.op   = {2'b00, (req_q[pass_agent_i] == ReqOwn)};
      end
      TryHostWb: begin
        in.pass = DirHostWb;
        in.op   = {2'b00, !wb_dirty_q[pass_agent_i]};
      end
      TryHostRsp: begin
        in.pass = DirHostRsp;
        in.op   = take_goack ? HrspGoAck : rsp_op_q[pass_agent_i];
      end
      TryClientRd: in.pass = DirClientRd;
      TryClientWr: in.pass = DirClientWr;
      TryEvict: begin
        in.pass        = DirEvict;
        in.hold        = '0;
        in.client_lock = 1'b0;
      end
      default: in.pass = DirHostReq;
    endcase
  end

  ia_dir_engine u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid),
    .in_i   (in),
    .out_o  (out)
  );

  // AGENT ACTION
  // An action is taken only where the agent rules allow it. Answers are sent
  // at once unless a writeback of the line is outstanding.
  logic act_ok;

  always_comb begin
    act_ok = 1'b0;
    if (act_agent_i < agent_t'(Agents)) begin
      unique case (act_i)
        ActRdShared:  act_ok = (req_q[act_agent_i] == ReqNone) && !wb_q[act_agent_i] &&
                               (copy_q[act_agent_i] == CopyI);
        ActRdOwn:     act_ok = (req_q[act_agent_i] == ReqNone) && !wb_q[act_agent_i] &&
                               (copy_q[act_agent_i] inside {CopyI, CopyS});
        ActWriteback: act_ok = (req_q[act_agent_i] == ReqNone) && !wb_q[act_agent_i] &&
                               (copy_q[act_agent_i] != CopyI);
        ActAnswer:    act_ok = bi_q[act_agent_i] && !wb_q[act_agent_i] && !rsp_q[act_agent_i];
        ActDrop:      act_ok = (copy_q[act_agent_i] inside {CopyS, CopyE});
        ActModify:    act_ok = (copy_q[act_agent_i] == CopyE);
        default:      act_ok = 1'b0;
      endcase
    end
  end

  logic     answer_keeps;
  hrsp_op_e answer_op;

  assign answer_keeps = (bi_op_q[act_agent_i] == DbiSnpData) && act_keep_i &&
                        (copy_q[act_agent_i] != CopyI);
  always_comb begin
    if (copy_q[act_agent_i] == CopyM) answer_op = answer_keeps ? HrspRspSFwdM : HrspRspIFwdM;
    else answer_op = answer_keeps ? HrspRspS : HrspRspI;
  end

  // STATE UPDATE
  logic pass_done;
  logic fill;
  logic plain_evict;

  // A victim that no agent holds leaves the tag row without an engine pass.
  assign pass_done   = valid && out.done;
  assign fill        = fill_i && !valid && !resident_q && (hold_q.lock == LockNone);
  assign plain_evict = pass_agent_ok && (pass_i == TryEvict) && evict_ok && (sharers_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resident_q <= 1'b0;
      sharers_q  <= '0;
      owner_q    <= 1'b0;
      dirty_q    <= 1'b0;
      hold_q     <= '0;
      copy_q     <= '{default: CopyI};
      req_q      <= '{default: ReqNone};
      wb_q       <= '0;
      wb_dirty_q <= '0;
      bi_q       <= '0;
      bi_op_q    <= '{default: DbiSnpInv};
      rsp_q      <= '0;
      rsp_op_q   <= '{default: HrspRspI};
    end else begin
      // agent side
      if (act_ok) begin
        unique case (act_i)
          ActRdShared: req_q[act_agent_i] <= ReqShared;
          ActRdOwn:    req_q[act_agent_i] <= ReqOwn;
          ActWriteback: begin
            wb_q[act_agent_i]       <= 1'b1;
            wb_dirty_q[act_agent_i] <= (copy_q[act_agent_i] == CopyM);
            copy_q[act_agent_i]     <= CopyI;
          end
          ActAnswer: begin
            bi_q[act_agent_i]     <= 1'b0;
            rsp_q[act_agent_i]    <= 1'b1;
            rsp_op_q[act_agent_i] <= answer_op;
            copy_q[act_agent_i]   <= answer_keeps ? CopyS : CopyI;
          end
          ActDrop:   copy_q[act_agent_i] <= CopyI;
          ActModify: copy_q[act_agent_i] <= CopyM;
          default:   ;
        endcase
      end

      // slice side
      if (valid) begin
        if (out.dir_write) begin
          sharers_q <= out.sharers;
          owner_q   <= out.owner;
        end
        if (out.set_dirty) dirty_q <= 1'b1;
        if (out.hold_write) hold_q <= out.hold;
        if (out.alloc) begin
          resident_q <= 1'b1;
          sharers_q  <= '0;
          owner_q    <= 1'b0;
          dirty_q    <= 1'b0;
        end
        if (out.dbi_valid) begin
          for (int unsigned a = 0; a < Agents; a++) begin
            if (out.dbi_agents[a]) begin
              bi_q[a]    <= 1'b1;
              bi_op_q[a] <= out.dbi_op;
            end
          end
        end
        if (out.go_valid) begin
          req_q[pass_agent_i]  <= ReqGranted;
          copy_q[pass_agent_i] <= (out.go_op == DrspGoE) ? CopyE : CopyS;
        end
        if (out.wbcmp) wb_q[pass_agent_i] <= 1'b0;
        if ((pass_i == TryHostRsp) && pass_done) begin
          if (take_goack) req_q[pass_agent_i] <= ReqNone;
          else rsp_q[pass_agent_i] <= 1'b0;
        end
        // an evicted line leaves the tag row, and a held victim keeps its directory
        if ((pass_i == TryEvict) && pass_done) begin
          resident_q <= 1'b0;
          sharers_q  <= '0;
          owner_q    <= 1'b0;
          dirty_q    <= 1'b0;
        end
      end
      if (plain_evict) begin
        resident_q <= 1'b0;
        owner_q    <= 1'b0;
        dirty_q    <= 1'b0;
      end
      if (fill) begin
        resident_q <= 1'b1;
        sharers_q  <= '0;
        owner_q    <= 1'b0;
        dirty_q    <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // An agent keeps a copy from the GO sent to it; a back-invalidate is open
  // from its decision until the pass that takes its answer.
  logic [Agents-1:0] others;
  logic [Agents-1:0] keeps_copy;
  logic [Agents-1:0] keeps_owned;
  logic [Agents-1:0] granted;
  logic [Agents-1:0] bi_open;
  logic [Agents-1:0] snooped;
  logic              exclusive_grant;
  logic              grant_unlocked;
  logic              requester_not_snooped;
  logic              one_snoop_per_agent;

  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      others[a]      = (agent_t'(a) != pass_agent_i);
      keeps_copy[a]  = (copy_q[a] != CopyI) || (req_q[a] == ReqGranted);
      keeps_owned[a] = (copy_q[a] inside {CopyE, CopyM});
      granted[a]     = (req_q[a] == ReqGranted);
      bi_open[a]     = bi_q[a] || rsp_q[a];
      snooped[a]     = out.dbi_agents[a];
    end
  end

  // A GO_E goes only to a RdOwn while no other agent keeps a copy, and no GO
  // is sent while another agent holds the line exclusive.
  assign exclusive_grant = !(valid && out.go_valid) ||
                           ((out.go_op == DrspGoE) == (req_q[pass_agent_i] == ReqOwn) &&
                            (pass_i == TryHostReq) &&
                            ((out.go_op != DrspGoE) || ((keeps_copy & others) == '0)) &&
                            ((keeps_owned & others) == '0));

  // No GO while a client transaction, a victim, a grant awaiting GOAck or a
  // back-invalidate of any agent holds the line.
  assign grant_unlocked = !(valid && out.go_valid) ||
                          (!client_lock_i && (hold_q.lock != LockVictim) && (hold_q.lock != LockGrant) &&
                           (granted == '0) && (bi_open == '0));

  // A host request never snoops its requester, and no agent is snooped while
  // its grant is on the way.
  assign requester_not_snooped = !(valid && out.dbi_valid) ||
                                 (((pass_i != TryHostReq) || !snooped[pass_agent_i]) &&
                                  ((snooped & granted) == '0));

  // At most one back-invalidate per agent and line is open.
  assign one_snoop_per_agent = !(valid && out.dbi_valid) ||
                               (((snooped & bi_open) == '0) &&
                                (out.dbi_agents[NumAgents-1:Agents] == '0));

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (exclusive_grant);
      assert (grant_unlocked);
      assert (requester_not_snooped);
      assert (one_snoop_per_agent);
      cover (valid && out.go_valid && (out.go_op == DrspGoE) && (hold_q.lock == LockSnoop));
      cover (valid && out.go_valid && (out.go_op == DrspGoS) && (copy_q != '0) && resident_q);
      cover (valid && out.dbi_valid && (pass_i == TryEvict) && (hold_q.lock == LockNone));
      cover (valid && out.release_hold && out.victim_wb);
    end
  end
`else
  ExclusiveGrant : assert property (@(posedge clk_i) disable iff (!rst_ni) exclusive_grant);
  GrantUnlocked : assert property (@(posedge clk_i) disable iff (!rst_ni) grant_unlocked);
  RequesterNotSnooped : assert property (@(posedge clk_i) disable iff (!rst_ni) requester_not_snooped);
  OneSnoopPerAgent : assert property (@(posedge clk_i) disable iff (!rst_ni) one_snoop_per_agent);
  GrantExclusive : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   valid && out.go_valid && (out.go_op == DrspGoE) && (hold_q.lock == LockSnoop));
  VictimSnooped : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  valid && out.dbi_valid && (pass_i == TryEvict));
`endif

endmodule
