// Host holds of one slice: grants awaiting GOAck, snoops and held victims, with their back-invalidates.
module ia_dir_hold
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned Entries = 8,
  parameter int unsigned SetBits = 11,
  localparam int unsigned IdxBits = $clog2(Entries)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // S1 lookup
  input  la_t                       look_line_i,
  input  set_t                      look_set_i,
  output logic                      look_hit_o,
  output logic        [IdxBits-1:0] look_idx_o,
  output logic        [NumWays-1:0] look_busy_o,

  // watched line, the line of the turn of the clients
  input  set_t                      watch_set_i,
  input  logic        [NumWays-1:0] watch_ways_i,
  output logic                      watch_held_o,

  // S2 read and write
  input  logic        [IdxBits-1:0] rd_idx_i,
  output dir_hold_t                 rd_hold_o,
  output agent_vec_t                rd_unsent_o,   // its back-invalidates still to send
  output logic                      free_ok_o,
  input  logic                      upd_valid_i,   // replace the hold of an entry
  input  logic        [IdxBits-1:0] upd_idx_i,
  input  dir_hold_t                 upd_hold_i,
  input  logic                      upd_excl_i,    // grant of a snooped request is GO_E
  input  logic                      new_valid_i,   // open an entry
  input  la_t                       new_line_i,
  input  way_t                      new_way_i,
  input  dir_hold_t                 new_hold_i,
  input  logic                      new_excl_i,    // grant is GO_E
  output logic        [IdxBits-1:0] new_idx_o,

  // back-invalidates
  output logic                      dbi_valid_o,
  output logic                      dbi_more_o,    // another back-invalidate follows at once
  input  logic                      dbi_ready_i,
  output dbi_msg_t                  dbi_o,

  // GO message of a granted entry
  input  logic        [IdxBits-1:0] go_idx_i,
  output drsp_msg_t                 go_msg_o,

  // end of a hold, announced once
  output logic                      rel_valid_o,
  output la_t                       rel_line_o,
  input  logic                      rel_taken_i
);

  `include "ia_assert.svh"

  localparam set_t SetMask = set_t'((1 << SetBits) - 1);

  typedef logic [Entries-1:0] entry_vec_t;

  // ENTRIES
  entry_vec_t            live_q;      // hold in force
  entry_vec_t            ann_q;       // hold ended, line not yet announced
  la_t                   line_q  [Entries];
  way_t                  way_q   [Entries];
  logic                  excl_q  [Entries];
  dir_hold_t [Entries-1:0] hold_q;
  agent_vec_t [Entries-1:0] send_q;   // back-invalidates still to send

  // LOOKUP
  always_comb begin
    look_hit_o  = 1'b0;
    look_idx_o  = '0;
    look_busy_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live_q[e] && (line_q[e] == look_line_i)) begin
        look_hit_o = 1'b1;
        look_idx_o = IdxBits'(e);
      end
      if (live_q[e] && (hold_q[e].lock != LockVictim)
          && ((set_of(line_q[e], SetBits) & SetMask) == (look_set_i & SetMask))) begin
        look_busy_o[way_q[e]] = 1'b1;
      end
    end
  end

  // WATCH
  // An ended hold still counts until its release is announced, because the
  // passes that sleep on it wake only then.
  always_comb begin
    watch_held_o = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (((live_q[e] && (hold_q[e].lock != LockVictim)) || ann_q[e]) && watch_ways_i[way_q[e]]
          && ((set_of(line_q[e], SetBits) & SetMask) == (watch_set_i & SetMask))) begin
        watch_held_o = 1'b1;
      end
    end
  end

  assign rd_hold_o   = hold_q[rd_idx_i];
  assign rd_unsent_o = send_q[rd_idx_i];

  // FREE ENTRY
  entry_vec_t used;

  assign used = live_q | ann_q;

  always_comb begin
    free_ok_o = 1'b0;
    new_idx_o = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!used[e]) begin
        free_ok_o = 1'b1;
        new_idx_o = IdxBits'(e);
      end
    end
  end

  // BACK-INVALIDATE SENDER
  // The chosen entry and agent are registered so the offered message stays
  // put until the link takes it. The pick leaves the offered message out,
  // so it is the message that follows, and the link can take the two in
  // consecutive cycles.
  logic                     dbi_valid_q;
  logic       [IdxBits-1:0] dbi_idx_q;
  agent_t                   dbi_agent_q;
  agent_vec_t [Entries-1:0] send_left;
  logic                     pick_valid;
  logic       [IdxBits-1:0] pick_idx;
  agent_t                   pick_agent;
  logic                     dbi_fire;

  always_comb begin
    send_left = send_q;
    if (dbi_valid_q) send_left[dbi_idx_q][dbi_agent_q] = 1'b0;
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    pick_agent = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (live_q[e] && (send_left[e] != '0)) begin
        pick_valid = 1'b1;
        pick_idx   = IdxBits'(e);
      end
    end
    for (int a = NumAgents - 1; a >= 0; a--) begin
      if (send_left[pick_idx][a]) pick_agent = agent_t'(a);
    end
  end

  assign dbi_fire = dbi_valid_q && dbi_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbi_valid_q <= 1'b0;
      dbi_idx_q   <= '0;
      dbi_agent_q <= '0;
    end else if (!dbi_valid_q || dbi_fire) begin
      dbi_valid_q <= pick_valid;
      dbi_idx_q   <= pick_idx;
      dbi_agent_q <= pick_agent;
    end
  end

  assign dbi_valid_o = dbi_valid_q;
  assign dbi_o.agent = dbi_agent_q;
  assign dbi_o.op    = hold_q[dbi_idx_q].bi_op;
  assign dbi_o.line  = line_q[dbi_idx_q];

  // GO MESSAGE
  assign go_msg_o.agent = hold_q[go_idx_i].grant_agent;
  assign go_msg_o.op    = excl_q[go_idx_i] ? DrspGoE : DrspGoS;
  assign go_msg_o.line  = line_q[go_idx_i];

  // RELEASE ANNOUNCEMENT
  logic [IdxBits-1:0] ann_idx;

  always_comb begin
    ann_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ann_q[e]) ann_idx = IdxBits'(e);
    end
  end

  assign rel_valid_o = (ann_q != '0);
  assign rel_line_o  = line_q[ann_idx];

  // UPDATE
  // A request's snoop hold that has all its answers is announced like an
  // end, so the request's channel and the passes behind it wake, although
  // the hold stays until the grant.
  logic upd_ends;
  logic upd_answered;

  assign upd_ends     = upd_valid_i && (upd_hold_i.lock == LockNone);
  assign upd_answered = upd_valid_i && upd_hold_i.for_request && (upd_hold_i.bi_out == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      ann_q  <= '0;
      hold_q <= '0;
      send_q <= '0;
    end else begin
      if (rel_valid_o && rel_taken_i) ann_q[ann_idx] <= 1'b0;
      if (dbi_fire) send_q[dbi_idx_q][dbi_agent_q] <= 1'b0;
      if (upd_valid_i) begin
        hold_q[upd_idx_i] <= upd_hold_i;
        if (upd_ends) begin
          live_q[upd_idx_i] <= 1'b0;
          ann_q[upd_idx_i]  <= 1'b1;
          send_q[upd_idx_i] <= '0;
        end
        if (upd_answered) ann_q[upd_idx_i] <= 1'b1;
      end
      if (new_valid_i) begin
        live_q[new_idx_o] <= 1'b1;
        hold_q[new_idx_o] <= new_hold_i;
        send_q[new_idx_o] <= new_hold_i.bi_out;
      end
    end
  end

  // BACK-INVALIDATE PROMISE
  // The promise of a following message goes to the host port from a
  // register. The offered message is one of the back-invalidates still to
  // send, so another follows when the next cycle has two of them. The count
  // is taken on this cycle's entries after this cycle's send, counted up to
  // two per entry, and an ending update only chooses between the counts with
  // and without its entry, so the pipe's decision stays off the count. A
  // hold opened in this cycle is left out, which can only withhold a promise.
  logic                    dbi_valid_d;
  logic                    dbi_more_q;
  logic [Entries-1:0][1:0] left_count;    // 0, 1, or 2 for two or more
  logic [1:0]              left_total;
  logic [Entries-1:0][1:0] left_without;  // the total without that entry

  function automatic logic [1:0] add_upto_two(logic [1:0] a, logic [1:0] b);
    return ((3'(a) + 3'(b)) >= 3'd2) ? 2'd2 : 2'(a + b);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      agent_vec_t left;
      left = live_q[e] ? send_q[e] : '0;
      if (dbi_fire && (dbi_idx_q == IdxBits'(e))) left[dbi_agent_q] = 1'b0;
      left_count[e] = (left == '0) ? 2'd0 : ((left & (left - 1'b1)) == '0) ? 2'd1 : 2'd2;
    end
    left_total = '0;
    for (int unsigned e = 0; e < Entries; e++) left_total = add_upto_two(left_total, left_count[e]);
    for (int unsigned e = 0; e < Entries; e++) begin
      left_without[e] = '0;
      for (int unsigned f = 0; f < Entries; f++) begin
        if (f != e) left_without[e] = add_upto_two(left_without[e], left_count[f]);
      end
    end
  end

  assign dbi_valid_d = (!dbi_valid_q || dbi_fire) ? pick_valid : dbi_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbi_more_q <= 1'b0;
    end else begin
      dbi_more_q <= dbi_valid_d && (upd_ends ? (left_without[upd_idx_i] == 2'd2) :
                                               (left_total == 2'd2));
    end
  end

  assign dbi_more_o = dbi_more_q;

  // Entry payload is qualified by live_q and needs no reset.
  always_ff @(posedge clk_i) begin
    if (new_valid_i) begin
      line_q[new_idx_o] <= new_line_i;
      way_q[new_idx_o]  <= new_way_i;
      excl_q[new_idx_o] <= new_excl_i;
    end
    if (upd_valid_i && (upd_hold_i.lock == LockGrant)) excl_q[upd_idx_i] <= upd_excl_i;
  end

  // ASSERTIONS
  logic [Entries-1:0] line_dup;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      line_dup[e] = 1'b0;
      for (int unsigned f = 0; f < Entries; f++) begin
        if ((e != f) && live_q[e] && live_q[f] && (line_q[e] == line_q[f])) line_dup[e] = 1'b1;
      end
    end
  end

  `IA_ASSERT(NewOnlyWhenFree, new_valid_i |-> free_ok_o)
  `IA_ASSERT(NewHoldLocks, new_valid_i |-> new_hold_i.lock != LockNone)
  `IA_ASSERT(UpdateLiveEntry, upd_valid_i |-> live_q[upd_idx_i])
  `IA_ASSERT(OneWritePerCycle, !(upd_valid_i && new_valid_i))
  `IA_ASSERT(OneHoldPerLine, line_dup == '0)
  `IA_ASSERT(SendOnlyOutstanding, (send_q[dbi_idx_q] & ~hold_q[dbi_idx_q].bi_out) == '0)
  `IA_ASSERT(DbiOfLiveEntry, dbi_valid_o |-> live_q[dbi_idx_q] && send_q[dbi_idx_q][dbi_agent_q])
  `IA_ASSERT_HANDSHAKE(DbiHandshake, dbi_valid_o, dbi_ready_i, dbi_o)
  `IA_ASSERT_KNOWN(DbiValidKnown, dbi_valid_o)
  `IA_ASSERT(DbiMoreKept, dbi_more_q |-> dbi_valid_q && pick_valid)
  `IA_COVER(DbiMoreWithheld, !dbi_more_q && dbi_valid_q && pick_valid)

endmodule
