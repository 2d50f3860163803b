// Back-invalidate sender and line watch of ia_dir_hold, against a model of the entries.
module ia_dir_hold_props
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;
#(
  parameter int unsigned Entries = 2,
  parameter int unsigned SetBits = 2,
  localparam int unsigned IdxBits = $clog2(Entries)
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               new_valid_i,
  input la_t                new_line_i,
  input way_t               new_way_i,
  input dir_hold_t          new_hold_i,
  input logic               upd_valid_i,
  input logic [IdxBits-1:0] upd_idx_i,
  input logic [1:0]         upd_kind_i,   // answer, grant or end
  input agent_t             upd_agent_i,  // agent whose answer is taken
  input logic               dbi_ready_i,
  input logic               rel_taken_i,
  input la_t                look_line_i,
  input set_t               look_set_i,
  input set_t               watch_set_i,
  input logic [NumWays-1:0] watch_ways_i,
  input logic [IdxBits-1:0] rd_idx_i,
  input logic [IdxBits-1:0] go_idx_i
);

  localparam logic [1:0] UpdAnswer = 2'd0;
  localparam logic [1:0] UpdGrant = 2'd1;
  localparam logic [1:0] UpdEnd = 2'd2;

  logic               look_hit;
  logic [IdxBits-1:0] look_idx;
  logic [NumWays-1:0] look_busy;
  logic               watch_held;
  dir_hold_t          rd_hold;
  agent_vec_t         rd_unsent;
  logic               free_ok;
  logic [IdxBits-1:0] new_idx;
  logic               dbi_valid;
  logic               dbi_more;
  dbi_msg_t           dbi;
  drsp_msg_t          go_msg;
  logic               rel_valid;
  la_t                rel_line;

  // MODEL OF THE ENTRIES
  logic       [Entries-1:0] live_q;
  la_t        [Entries-1:0] line_q;
  way_t       [Entries-1:0] way_q;
  dir_hold_t  [Entries-1:0] hold_q;
  agent_vec_t [Entries-1:0] owed_q;  // decided and not yet sent
  logic       [Entries-1:0] ann_q;   // release not yet announced

  // The slice opens an entry only when one is free, with a lock, and never
  // for a line that already has one. An update goes to a live entry and
  // never in the cycle of an opening. An answer clears the bit of an agent
  // whose back-invalidate was sent, and a hold is granted or ended only once
  // every answer is in.
  logic      line_held;
  logic      new_valid;
  logic      upd_valid;
  dir_hold_t upd_hold;
  logic      upd_ann;

  always_comb begin
    line_held = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live_q[e] && (line_q[e] == new_line_i)) line_held = 1'b1;
    end
  end

  assign new_valid = new_valid_i && free_ok && !line_held && (new_hold_i.lock != LockNone) && !upd_valid_i;

  always_comb begin
    upd_hold  = hold_q[upd_idx_i];
    upd_valid = 1'b0;
    if (upd_valid_i && live_q[upd_idx_i]) begin
      unique case (upd_kind_i)
        UpdAnswer: begin
          upd_valid = hold_q[upd_idx_i].bi_out[upd_agent_i] && !owed_q[upd_idx_i][upd_agent_i];
          upd_hold.bi_out[upd_agent_i] = 1'b0;
        end
        UpdGrant: begin
          upd_valid = (hold_q[upd_idx_i].bi_out == '0);
          upd_hold  = '0;
          upd_hold.lock = LockGrant;
        end
        UpdEnd: begin
          upd_valid = (hold_q[upd_idx_i].bi_out == '0);
          upd_hold  = '0;
        end
        default: upd_valid = 1'b0;
      endcase
    end
  end

  // An end is announced, and so is a request's snoop hold once its last
  // answer is in, while the hold itself stays until the grant.
  assign upd_ann = upd_valid && ((upd_hold.lock == LockNone) ||
                                 (upd_hold.for_request && (upd_hold.bi_out == '0)));

  // Releases are announced lowest entry first.
  logic               rel_any;
  logic [IdxBits-1:0] rel_idx;

  always_comb begin
    rel_any = 1'b0;
    rel_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ann_q[e]) begin
        rel_any = 1'b1;
        rel_idx = IdxBits'(e);
      end
    end
  end

  ia_dir_hold #(
    .Entries(Entries),
    .SetBits(SetBits)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .look_line_i(look_line_i),
    .look_set_i (look_set_i),
    .look_hit_o (look_hit),
    .look_idx_o (look_idx),
    .look_busy_o(look_busy),
    .watch_set_i(watch_set_i),
    .watch_ways_i(watch_ways_i),
    .watch_held_o(watch_held),
    .rd_idx_i   (rd_idx_i),
    .rd_hold_o  (rd_hold),
    .rd_unsent_o(rd_unsent),
    .free_ok_o  (free_ok),
    .upd_valid_i(upd_valid),
    .upd_idx_i  (upd_idx_i),
    .upd_hold_i (upd_hold),
    .upd_excl_i (1'b0),
    .new_valid_i(new_valid),
    .new_line_i (new_line_i),
    .new_way_i  (new_way_i),
    .new_hold_i (new_hold_i),
    .new_excl_i (1'b0),
    .new_idx_o  (new_idx),
    .dbi_valid_o(dbi_valid),
    .dbi_more_o (dbi_more),
    .dbi_ready_i(dbi_ready_i),
    .dbi_o      (dbi),
    .go_idx_i   (go_idx_i),
    .go_msg_o   (go_msg),
    .rel_valid_o(rel_valid),
    .rel_line_o (rel_line),
    .rel_taken_i(rel_taken_i)
  );

  logic dbi_fire;
  logic sent_owed;
  logic [IdxBits-1:0] sent_idx;

  assign dbi_fire = dbi_valid && dbi_ready_i;

  // the live entry of the message's line, if any
  always_comb begin
    sent_owed = 1'b0;
    sent_idx  = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live_q[e] && (line_q[e] == dbi.line) && owed_q[e][dbi.agent] && (hold_q[e].bi_op == dbi.op)) begin
        sent_owed = 1'b1;
        sent_idx  = IdxBits'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      line_q <= '0;
      way_q  <= '0;
      hold_q <= '0;
      owed_q <= '0;
      ann_q  <= '0;
    end else begin
      if (dbi_fire && sent_owed) owed_q[sent_idx][dbi.agent] <= 1'b0;
      if (rel_any && rel_taken_i) ann_q[rel_idx] <= 1'b0;
      if (upd_valid) begin
        hold_q[upd_idx_i] <= upd_hold;
        if (upd_hold.lock == LockNone) begin
          live_q[upd_idx_i] <= 1'b0;
          owed_q[upd_idx_i] <= '0;
        end
        if (upd_ann) ann_q[upd_idx_i] <= 1'b1;
      end
      if (new_valid) begin
        live_q[new_idx] <= 1'b1;
        line_q[new_idx] <= new_line_i;
        way_q[new_idx]  <= new_way_i;
        hold_q[new_idx] <= new_hold_i;
        owed_q[new_idx] <= new_hold_i.bi_out;
      end
    end
  end

  // PROPERTIES
  // Every back-invalidate sent was decided for its agent, line and kind and
  // not sent before, and an offered one waits only for the link.
  logic sent_once;
  logic offer_owed;

  assign sent_once  = !dbi_fire || sent_owed;
  assign offer_owed = !dbi_valid || sent_owed;

  // The engine reads exactly the back-invalidates of a live hold that are
  // still to send, so it can refuse an answer to any of them.
  logic unsent_read;

  assign unsent_read = !live_q[rd_idx_i] || (rd_unsent == owed_q[rd_idx_i]);

  // The watched line is held exactly while one of its entries has a hold
  // other than a held victim, or an end not yet announced.
  logic [Entries-1:0] watch_line;
  logic [Entries-1:0] watch_hold;
  logic [Entries-1:0] watch_ann;
  logic               watch_exact;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      watch_line[e] = watch_ways_i[way_q[e]] &&
                      (set_of(line_q[e], SetBits) == set_t'(watch_set_i[SetBits-1:0]));
      watch_hold[e] = watch_line[e] && live_q[e] && (hold_q[e].lock != LockVictim);
      watch_ann[e]  = watch_line[e] && ann_q[e];
    end
  end

  assign watch_exact = (watch_held == ((watch_hold | watch_ann) != '0));

  // The model agrees with the entries and holds each line once, which makes
  // the other properties inductive.
  logic model_matches;

  always_comb begin
    model_matches = (live_q == u_dut.live_q) && (ann_q == u_dut.ann_q);
    for (int unsigned e = 0; e < Entries; e++) begin
      if ((live_q[e] || ann_q[e]) &&
          ((line_q[e] != u_dut.line_q[e]) || (way_q[e] != u_dut.way_q[e]))) begin
        model_matches = 1'b0;
      end
      if (live_q[e]) begin
        if ((hold_q[e] != u_dut.hold_q[e]) ||
            (owed_q[e] != u_dut.send_q[e]) || ((owed_q[e] & ~hold_q[e].bi_out) != '0) ||
            (hold_q[e].lock == LockNone)) begin
          model_matches = 1'b0;
        end
      end else if (u_dut.send_q[e] != '0) begin
        model_matches = 1'b0;
      end
      for (int unsigned f = e + 1; f < Entries; f++) begin
        if (live_q[e] && live_q[f] && (line_q[e] == line_q[f])) model_matches = 1'b0;
      end
    end
    if (u_dut.dbi_valid_q && !(live_q[u_dut.dbi_idx_q] && owed_q[u_dut.dbi_idx_q][u_dut.dbi_agent_q])) begin
      model_matches = 1'b0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_comb begin
    if (rst_ni && !init_q) begin
      assert (sent_once);
      assert (offer_owed);
      assert (model_matches);
      assert (unsent_read);
      assert (watch_exact);
      cover (dbi_fire && dbi_more);
      cover (watch_held && (watch_hold == '0));
      cover (!watch_held && ((watch_line & live_q) != '0));
      cover (upd_valid && (upd_kind_i == UpdAnswer) && (hold_q[upd_idx_i].bi_out != '0));
    end
  end
`else
  SentOnce : assert property (@(posedge clk_i) disable iff (!rst_ni) sent_once);
  OfferOwed : assert property (@(posedge clk_i) disable iff (!rst_ni) offer_owed);
  ModelMatches : assert property (@(posedge clk_i) disable iff (!rst_ni) model_matches);
  UnsentRead : assert property (@(posedge clk_i) disable iff (!rst_ni) unsent_read);
  WatchExact : assert property (@(posedge clk_i) disable iff (!rst_ni) watch_exact);
`endif

endmodule
