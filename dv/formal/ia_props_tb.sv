// Random stimulus for the formal property harnesses, so their concurrent forms run in simulation.
module ia_props_tb;

  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_fe_pkg::*;
  import ia_dir_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned FreePorts = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // FIFO
  logic       fifo_clear;
  logic       fifo_in_valid;
  logic [3:0] fifo_in_data;
  logic       fifo_out_ready;
  logic       fifo_track;

  ia_fifo_props #(
    .Depth(3)
  ) u_fifo (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .clear_i    (fifo_clear),
    .in_valid_i (fifo_in_valid),
    .in_data_i  (fifo_in_data),
    .out_ready_i(fifo_out_ready),
    .track_i    (fifo_track)
  );

  // ARBITER
  logic [3:0] arb_req;
  logic       arb_take;

  ia_rr_arb_props #(
    .N(4)
  ) u_arb (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (arb_req),
    .take_i(arb_take)
  );

  // CREDITS
  logic       link_up;
  logic       arrive;
  logic [2:0] credit_return;

  ia_host_credit_props #(
    .Credits   (8),
    .MaxReturns(4)
  ) u_credit (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .link_up_i(link_up),
    .arrive_i (arrive),
    .return_i (credit_return)
  );

  // POOL
  logic      [WdLanes-1:0]   lane_offer;
  logic      [WdLanes-1:0]   lane_fire;
  logic      [WdLanes-1:0]   lane_last;
  logic      [WdLanes-1:0][PoolBanks-1:0] lane_held;
  logic      [1:0]           pool_take;
  logic      [FreePorts-1:0] pool_free;
  pool_idx_t [FreePorts-1:0] pool_free_idx;

  ia_pool_alloc_props #(
    .FreePorts(FreePorts)
  ) u_pool (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .lane_offer_i   (lane_offer),
    .lane_fire_i    (lane_fire),
    .lane_last_i    (lane_last),
    .lane_held_i    (lane_held),
    .pool_take_i    (pool_take),
    .pool_free_i    (pool_free),
    .pool_free_idx_i(pool_free_idx)
  );

  // MAINTENANCE SEQUENCER
  logic                 maint_select;
  logic [6:0]           maint_index;
  logic                 maint_write;
  logic [31:0]          maint_wdata;
  logic [3:0]           maint_strobe;
  logic [NumSlices-1:0] maint_done;

  ia_cfg_maint_props u_maint (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .select_i(maint_select),
    .index_i (maint_index),
    .write_i (maint_write),
    .wdata_i (maint_wdata),
    .strobe_i(maint_strobe),
    .done_i  (maint_done)
  );

  // DIRECTORY ENGINE
  logic       dir_pass_goack;
  logic [2:0] dir_pass;
  logic [2:0] dir_act;
  agent_t     dir_pass_agent;
  agent_t     dir_act_agent;
  logic       dir_act_keep;
  logic       dir_client_lock;
  logic       dir_can_alloc;
  logic       dir_data_ready;
  logic       dir_fill;

  ia_dir_engine_props u_dir (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pass_i       (dir_pass),
    .pass_agent_i (dir_pass_agent),
    .pass_goack_i (dir_pass_goack),
    .act_i        (dir_act),
    .act_agent_i  (dir_act_agent),
    .act_keep_i   (dir_act_keep),
    .client_lock_i(dir_client_lock),
    .can_alloc_i  (dir_can_alloc),
    .data_ready_i (dir_data_ready),
    .fill_i       (dir_fill)
  );

  // HOLDS AND BACK-INVALIDATE SENDER
  logic      hold_new_valid;
  la_t       hold_new_line;
  dir_hold_t hold_new_hold;
  logic      hold_upd_valid;
  logic      hold_upd_idx;
  logic [1:0] hold_upd_kind;
  agent_t    hold_upd_agent;
  logic      hold_dbi_ready;
  logic      hold_rel_taken;

  ia_dir_hold_props #(
    .Entries(2),
    .SetBits(2)
  ) u_hold (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .new_valid_i(hold_new_valid),
    .new_line_i (hold_new_line),
    .new_way_i  ('0),
    .new_hold_i (hold_new_hold),
    .upd_valid_i(hold_upd_valid),
    .upd_idx_i  (hold_upd_idx),
    .upd_kind_i (hold_upd_kind),
    .upd_agent_i(hold_upd_agent),
    .dbi_ready_i(hold_dbi_ready),
    .rel_taken_i(hold_rel_taken),
    .look_line_i('0),
    .look_set_i ('0),
    .watch_set_i('0),
    .watch_ways_i('0),
    .rd_idx_i   ('0),
    .go_idx_i   ('0)
  );

  // RETRY QUEUE
  localparam int unsigned RqEntries = 4;
  localparam int unsigned RqSetBits = 2;
  localparam int unsigned RqSlotBits = $clog2(RqEntries);

  logic                  rq_alloc;
  slice_req_t            rq_alloc_req;
  logic                  rq_take;
  logic                  rq_done;
  logic [RqSlotBits-1:0] rq_done_slot;
  logic                  rq_done_retry;
  logic [5:0]            rq_wake;
  logic [RqSlotBits-1:0] rq_wake_behind;
  logic                  rq_release;
  la_t                   rq_release_line;
  logic                  rq_pool_freed;
  logic                  rq_row_write;
  set_t                  rq_row_set;
  logic                  rq_turn;
  set_t                  rq_turn_set;
  tag_t                  rq_turn_tag;
  logic [1:0]                 rq_pipe_valid;  // passes two and one cycles from their outcome
  logic [1:0][RqSlotBits-1:0] rq_pipe_slot;

  ia_retry_queue_props #(
    .Entries  (RqEntries),
    .SetBits  (RqSetBits),
    .TimerBits(3)
  ) u_rq (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_i       (rq_alloc),
    .alloc_req_i   (rq_alloc_req),
    .head_take_i   (rq_take),
    .done_valid_i  (rq_done),
    .done_slot_i   (rq_done_slot),
    .done_retry_i  (rq_done_retry),
    .wake_now_i    (rq_wake[0]),
    .wake_line_i   (rq_wake[1]),
    .wake_release_i(rq_wake[2]),
    .wake_pool_i   (rq_wake[3]),
    .wake_set_i    (rq_wake[4]),
    .wake_slot_i   (rq_wake[5]),
    .wake_behind_i (rq_wake_behind),
    .release_i     (rq_release),
    .release_line_i(rq_release_line),
    .pool_freed_i  (rq_pool_freed),
    .row_write_i   (rq_row_write),
    .row_set_i     (rq_row_set),
    .query_valid_i (1'b0),
    .query_line_i  ('0),
    .query_slot_i  ('0),
    .query_write_i (1'b0),
    .turn_i        (rq_turn),
    .turn_set_i    (rq_turn_set),
    .turn_tag_i    (rq_turn_tag)
  );

  // Six lines in four sets, two of the sets with two tags. Set bits sit above
  // the two low bits of the line, which the turn's compare leaves out.
  la_t rq_lines[6] = '{la_t'('h00), la_t'('h04), la_t'('h14), la_t'('h10), la_t'('h28), la_t'('h2c)};

  // READ SIDE OF A CLIENT PORT
  logic    rd_init_done;
  logic    rd_ar_valid;
  axi_ax_t rd_ar;
  logic    rd_push_ready;
  logic    rd_rsp_valid;
  tid_t    rd_rsp_tid;
  logic    rd_r_ready;
  logic    rd_track_first;
  logic    rd_track_second;

  ia_fe_rd_props u_rd (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .init_done_i (rd_init_done),
    .ar_valid_i  (rd_ar_valid),
    .ar_i        (rd_ar),
    .push_ready_i(rd_push_ready),
    .rsp_valid_i (rd_rsp_valid),
    .rsp_tid_i   (rd_rsp_tid),
    .r_ready_i     (rd_r_ready),
    .track_first_i (rd_track_first),
    .track_second_i(rd_track_second)
  );

  // REORDER BUFFER
  logic                    rob_wr_valid;
  slot_t                   rob_wr_slot;
  logic [BeatsPerLine-1:0] rob_wr_bit;
  logic                    rob_rd_valid;
  slot_t                   rob_rd_slot;
  logic                    rob_rd_half;
  slot_t                   rob_track_slot;
  logic                    rob_track_half;

  ia_fe_rob_props u_rob (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .wr_valid_i  (rob_wr_valid),
    .wr_slot_i   (rob_wr_slot),
    .wr_bit_i    (rob_wr_bit),
    .rd_valid_i  (rob_rd_valid),
    .rd_slot_i   (rob_rd_slot),
    .rd_half_i   (rob_rd_half),
    .track_slot_i(rob_track_slot),
    .track_half_i(rob_track_half)
  );

  // STIMULUS
  // Inputs change on the falling edge and obey each harness's assumptions.
  int unsigned fifo_pops;
  int unsigned arb_takes;
  int unsigned credit_accepts;
  int unsigned pool_takes;
  int unsigned link_delay;
  int unsigned maint_ends;
  int unsigned dir_grants;
  int unsigned dir_snoops;
  int unsigned rq_replays;
  int unsigned rq_turn_passes;
  int unsigned hold_sent;
  int unsigned rd_bursts;
  logic        rd_ar_taken;
  int unsigned rob_checks;
  int unsigned rd_tracked;
  bit          traffic_ok;

  task automatic drive_idle();
    fifo_clear     = 1'b0;
    fifo_in_valid  = 1'b0;
    fifo_in_data   = '0;
    fifo_out_ready = 1'b0;
    fifo_track     = 1'b0;
    arb_req        = '0;
    arb_take       = 1'b0;
    link_up        = 1'b0;
    arrive         = 1'b0;
    credit_return  = '0;
    lane_offer     = '0;
    lane_fire      = '0;
    lane_last      = '0;
    lane_held      = '0;
    pool_take      = '0;
    pool_free      = '0;
    pool_free_idx  = '0;
    maint_select   = 1'b0;
    maint_index    = '0;
    maint_write    = 1'b0;
    maint_wdata    = '0;
    maint_strobe   = '0;
    maint_done     = '0;
    dir_pass       = '0;
    dir_pass_agent = '0;
    dir_pass_goack = 1'b0;
    dir_act        = '0;
    dir_act_agent  = '0;
    dir_act_keep   = 1'b0;
    dir_client_lock = 1'b0;
    dir_can_alloc  = 1'b0;
    dir_data_ready = 1'b0;
    dir_fill       = 1'b0;
    hold_new_valid = 1'b0;
    hold_new_line  = '0;
    hold_new_hold  = '0;
    hold_upd_valid = 1'b0;
    hold_upd_idx   = 1'b0;
    hold_upd_kind  = '0;
    hold_upd_agent = '0;
    hold_dbi_ready = 1'b0;
    hold_rel_taken = 1'b0;
    rq_alloc       = 1'b0;
    rq_alloc_req   = '0;
    rq_take        = 1'b0;
    rq_done        = 1'b0;
    rq_done_slot   = '0;
    rq_done_retry  = 1'b0;
    rq_wake        = '0;
    rq_wake_behind = '0;
    rq_release     = 1'b0;
    rq_release_line = '0;
    rq_pool_freed  = 1'b0;
    rq_row_write   = 1'b0;
    rq_row_set     = '0;
    rq_turn        = 1'b0;
    rq_turn_set    = '0;
    rq_turn_tag    = '0;
    rq_pipe_valid  = '0;
    rq_pipe_slot   = '0;
    rd_init_done   = 1'b0;
    rd_ar_valid    = 1'b0;
    rd_ar          = '0;
    rd_push_ready  = 1'b0;
    rd_rsp_valid   = 1'b0;
    rd_rsp_tid     = '0;
    rd_r_ready     = 1'b0;
    rd_track_first = 1'b0;
    rd_track_second = 1'b0;
    rob_wr_valid   = 1'b0;
    rob_wr_slot    = '0;
    rob_wr_bit     = '0;
    rob_rd_valid   = 1'b0;
    rob_rd_slot    = '0;
    rob_rd_half    = 1'b0;
  endtask

  task automatic drive_random(int unsigned cycle);
    logic [PoolEntries-1:0] chosen;
    int unsigned            owned_count;
    int unsigned            pick;

    fifo_clear     = ($urandom_range(255) == 0);
    fifo_in_valid  = $urandom_range(1);
    fifo_in_data   = 4'($urandom);
    fifo_out_ready = ($urandom_range(3) != 0);
    fifo_track     = ($urandom_range(7) == 0);

    // A request stays up until it is taken, as a real requester's would.
    for (int unsigned i = 0; i < 4; i++) begin
      if (!arb_req[i]) arb_req[i] = ($urandom_range(3) == 0);
    end
    arb_take = ($urandom_range(3) != 0);

    link_up = (cycle > link_delay);
    arrive  = $urandom_range(1);
    credit_return = 3'($urandom_range(int'(u_credit.used_q) < 4 ? int'(u_credit.used_q) : 4));
    if ($urandom_range(1)) credit_return = '0;

    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (u_pool.lane_mid_q[lane]) begin
        lane_fire[lane] = $urandom_range(1);
        lane_last[lane] = 1'b1;
      end else begin
        lane_fire[lane] = u_pool.lane_entry_ok[lane] && ($urandom_range(1) != 0);
        lane_last[lane] = 1'b0;
      end
      lane_offer[lane] = lane_fire[lane] || ($urandom_range(1) != 0);
    end
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      lane_held[lane] = ($urandom_range(3) == 0) ? PoolBanks'($urandom) : '0;
    end
    pool_take = u_pool.cand_valid & 2'($urandom);
    drive_maint();
    drive_dir();
    drive_hold();
    drive_rq();
    drive_rd(cycle);
    drive_rob();

    // Entries of lines still between their beats are not freed.
    chosen = '0;
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (u_pool.lane_mid_q[lane]) chosen[u_pool.lane_cur_q[lane]] = 1'b1;
    end
    owned_count = $countones(u_pool.owned_q & ~chosen);
    for (int unsigned port = 0; port < FreePorts; port++) begin
      pool_free[port]     = 1'b0;
      pool_free_idx[port] = '0;
      if (owned_count != 0 && $urandom_range(2) != 0) begin
        pick = $urandom_range(PoolEntries - 1);
        for (int unsigned step = 0; step < PoolEntries; step++) begin
          if (!pool_free[port] && u_pool.owned_q[(pick + step) % PoolEntries] &&
              !chosen[(pick + step) % PoolEntries]) begin
            pool_free[port]                 = 1'b1;
            pool_free_idx[port]             = pool_idx_t'((pick + step) % PoolEntries);
            chosen[(pick + step) % PoolEntries] = 1'b1;
          end
        end
      end
    end
  endtask

  // Starts are mostly of valid operations, and each slice reports once after a random walk.
  task automatic drive_maint();
    maint_select = ($urandom_range(3) == 0);
    maint_write  = maint_select && ($urandom_range(1) != 0);
    maint_index  = 7'($urandom_range(7));
    maint_strobe = 4'($urandom);
    maint_wdata  = $urandom;
    if (maint_index == 7'd0 && $urandom_range(3) != 0) begin
      maint_wdata[1:0]  = 2'($urandom_range(1, 3));
      maint_wdata[4]    = 1'b1;
      maint_wdata[15:8] = 8'($urandom_range(40));
      maint_wdata[31]   = 1'b1;
      maint_strobe[3]   = 1'b1;
    end
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      maint_done[slice] = u_maint.in_flight_q && !u_maint.start && !u_maint.reported_q[slice] &&
                          ($urandom_range(3) == 0);
    end
  endtask

  // Choices the agent rules forbid are ignored by the harness, so any values
  // do. Client passes and evictions are kept rare, because each one snoops
  // and holds the line for a while.
  task automatic drive_dir();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 30) dir_pass = 3'd1;
    else if (roll < 45) dir_pass = 3'd2;
    else if (roll < 80) dir_pass = 3'd3;
    else if (roll < 84) dir_pass = 3'd4;
    else if (roll < 88) dir_pass = 3'd5;
    else if (roll < 91) dir_pass = 3'd6;
    else dir_pass = 3'd0;
    dir_pass_agent  = agent_t'($urandom_range(2));
    dir_pass_goack  = $urandom_range(1);
    dir_act         = 3'($urandom_range(6));
    dir_act_agent   = agent_t'($urandom_range(2));
    dir_act_keep    = $urandom_range(1);
    dir_client_lock = ($urandom_range(7) == 0);
    dir_can_alloc   = ($urandom_range(3) != 0);
    dir_data_ready  = ($urandom_range(3) != 0);
    dir_fill        = ($urandom_range(15) == 0);
  endtask

  // Lines come from a set of four, so that a new hold often finds its line
  // held. Choices the slice would not make are ignored by the harness.
  task automatic drive_hold();
    hold_new_valid        = ($urandom_range(2) == 0);
    hold_new_line         = la_t'($urandom_range(3));
    hold_new_hold         = dir_hold_t'({$urandom, $urandom});
    hold_new_hold.lock    = dir_lock_e'($urandom_range(1, 3));
    hold_upd_valid        = $urandom_range(1);
    hold_upd_idx          = $urandom_range(1);
    hold_upd_kind         = 2'($urandom_range(2));
    hold_upd_agent        = agent_t'($urandom);
    hold_dbi_ready        = ($urandom_range(2) != 0);
    hold_rel_taken        = $urandom_range(1);
  endtask

  // Lines come from a set of six, so that releases and row writes hit
  // waiting requests. As in the slice pipeline, one pass enters per cycle,
  // a new request or a replay, and ends two cycles later. The turn lasts about
  // 16 cycles, and its line is mostly that of a slot in use.

  task automatic drive_rq();
    logic enter;
    rq_alloc          = 1'b0;
    rq_take           = 1'b0;
    enter             = 1'b0;
    rq_alloc_req      = slice_req_t'({$urandom, $urandom});
    rq_alloc_req.line = rq_lines[$urandom_range(5)];
    if (u_rq.woken != '0 && $urandom_range(2) != 0) begin
      rq_take = 1'b1;
      enter   = 1'b1;
      rq_pipe_slot[0] = u_rq.ref_head;
    end else if (u_rq.live_count != RqEntries && $urandom_range(1) != 0) begin
      rq_alloc = 1'b1;
      enter    = 1'b1;
      rq_pipe_slot[0] = u_rq.ref_free;
    end
    rq_done         = rq_pipe_valid[1];
    rq_done_slot    = rq_pipe_slot[1];
    rq_done_retry   = ($urandom_range(2) != 0);
    rq_wake         = 6'(1 << $urandom_range(5));
    rq_wake_behind  = RqSlotBits'($urandom);
    // A pass behind an older one of its line, one of them a write or both reads of one port, waits for it.
    for (int unsigned e = 0; e < RqEntries; e++) begin
      if (u_rq.live[e] && (u_rq.rank_q[e] < u_rq.rank_q[rq_done_slot]) &&
          (u_rq.req_q[e].line == u_rq.req_q[rq_done_slot].line) &&
          (u_rq.req_q[e].op != OpRead || u_rq.req_q[rq_done_slot].op != OpRead ||
           u_rq.req_q[e].port == u_rq.req_q[rq_done_slot].port)) begin
        rq_done_retry  = 1'b1;
        rq_wake        = 6'b100000;
        rq_wake_behind = RqSlotBits'(e);
      end
    end
    rq_release      = ($urandom_range(7) == 0);
    rq_release_line = rq_lines[$urandom_range(5)];
    rq_pool_freed   = ($urandom_range(15) == 0);
    rq_row_write    = ($urandom_range(7) == 0);
    rq_row_set      = set_t'($urandom_range(3));
    if ($urandom_range(15) == 0) begin
      la_t         line;
      int unsigned pick;
      line = rq_lines[$urandom_range(5)];
      pick = $urandom_range(RqEntries - 1);
      if (u_rq.live[pick] && $urandom_range(3) != 0) line = u_rq.req_q[pick].line;
      rq_turn     = ($urandom_range(3) != 0);
      rq_turn_set = set_of(line, RqSetBits);
      rq_turn_tag = tag_of(line, RqSetBits);
    end
    rq_pipe_valid[0] = enter;
  endtask

  // AR bursts are legal and held until taken, most of them short so that
  // many are open together. The crossbar answers open line requests in any order.
  task automatic drive_rd(int unsigned cycle);
    int unsigned open_count;
    int unsigned pick;
    bit          found;
    rd_init_done  = rd_init_done || (cycle > 10);
    rd_push_ready = ($urandom_range(3) != 0);
    rd_r_ready    = ($urandom_range(9) < 7);
    rd_track_first  = $urandom_range(1);
    rd_track_second = $urandom_range(1);
    if (!rd_ar_valid || rd_ar_taken) begin
      rd_ar_valid = ($urandom_range(2) != 0);
      rd_ar       = axi_ax_t'({$urandom, $urandom, $urandom});
      rd_ar.size  = 3'($urandom_range(MaxSize));
      rd_ar.burst = axi_burst_e'($urandom_range(2));
      rd_ar.len   = ($urandom_range(7) == 0) ? 8'($urandom_range(40)) : 8'($urandom_range(3));
      if (rd_ar.burst == AxiBurstWrap) begin
        rd_ar.len  = 8'((2 << $urandom_range(3)) - 1);
        rd_ar.addr = rd_ar.addr & ~size_mask(rd_ar.size);
      end
      if (rd_ar.burst == AxiBurstFixed) rd_ar.len = 8'($urandom_range(15));
    end
    open_count   = $countones(u_rd.open_q);
    rd_rsp_valid = (open_count != 0) && ($urandom_range(4) < 3);
    pick         = $urandom_range(ReadSlots - 1);
    rd_rsp_tid   = '0;
    found        = 1'b0;
    for (int unsigned step = 0; step < ReadSlots; step++) begin
      if (!found && u_rd.open_q[(pick + step) % ReadSlots]) begin
        rd_rsp_tid = tid_t'((pick + step) % ReadSlots);
        found      = 1'b1;
      end
    end
  endtask

  // Slots come from eight, so that the tracked one is written and read often,
  // and the reader contract of the harness is kept.
  task automatic drive_rob();
    rob_rd_valid = $urandom_range(1);
    rob_rd_slot  = slot_t'($urandom_range(7));
    rob_rd_half  = $urandom_range(1);
    if (u_rob.hold_valid && {rob_rd_half, rob_rd_slot[0]} == {u_rob.hold_half, u_rob.hold_parity}) begin
      rob_rd_valid = 1'b0;
    end
    rob_wr_valid = $urandom_range(1);
    rob_wr_slot  = slot_t'($urandom_range(7));
    rob_wr_bit   = 2'($urandom);
    if (rob_rd_valid && rob_wr_slot == rob_rd_slot) rob_wr_valid = 1'b0;
    if (rob_rd_valid && rob_rd_slot[0] == rob_wr_slot[0] && u_rob.hold_valid &&
        u_rob.hold_parity == rob_wr_slot[0] && u_rob.hold_half != rob_rd_half) begin
      rob_wr_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    rq_pipe_valid[1] <= rst_n && rq_pipe_valid[0];
    rq_pipe_slot[1]  <= rq_pipe_slot[0];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_rq.take) rq_replays++;
      if (u_rq.take && u_rq.woken[u_rq.ref_oldest] && !u_rq.turn_q[u_rq.ref_oldest] &&
          u_rq.turn_q[u_rq.ref_head]) begin
        rq_turn_passes++;
      end
      if (u_hold.dbi_fire) hold_sent++;
      if (u_rd.r_fire && u_rd.r.last) rd_bursts++;
      rd_ar_taken <= u_rd.ar_take;
      if (u_rob.read_q) rob_checks++;
      if (u_rd.restart) rd_tracked++;
      if (u_dir.valid && u_dir.out.go_valid) dir_grants++;
      if (u_dir.valid && u_dir.out.dbi_valid) dir_snoops++;
      if (u_maint.ended) maint_ends++;
      if (u_fifo.pop) fifo_pops++;
      if (arb_take && u_arb.valid) begin
        arb_takes++;
        arb_req &= ~u_arb.grant;
      end
      if (u_credit.accept) credit_accepts++;
      pool_takes += $countones(u_pool.taken);
    end
  end

  initial begin
    drive_idle();
    fifo_pops      = 0;
    arb_takes      = 0;
    credit_accepts = 0;
    pool_takes     = 0;
    maint_ends     = 0;
    dir_grants     = 0;
    dir_snoops     = 0;
    rq_replays     = 0;
    rq_turn_passes = 0;
    hold_sent      = 0;
    rd_bursts      = 0;
    rd_ar_taken    = 1'b0;
    rob_checks     = 0;
    rd_tracked     = 0;
    rob_track_slot = slot_t'($urandom_range(7));
    rob_track_half = $urandom_range(1);
    link_delay     = $urandom_range(40);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive_random(cycle);
      // a reset in mid-traffic, once
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        drive_idle();
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    traffic_ok = fifo_pops >= 1000 && arb_takes >= 1000 && credit_accepts >= 1000 &&
                 pool_takes >= 1000 && maint_ends >= 50 &&
                 dir_grants >= 100 && dir_snoops >= 100 &&
                 rq_replays >= 1000 && rq_turn_passes >= 100 && rd_bursts >= 1000 && rob_checks >= 500 &&
                 rd_tracked >= 100 && hold_sent >= 500;
    if (!traffic_ok) begin
      $error("props: too little traffic (fifo %0d, arbiter %0d, credits %0d, pool %0d, operations %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d)",
             fifo_pops, arb_takes, credit_accepts, pool_takes, maint_ends, "grants", dir_grants,
             "snoops", dir_snoops, "replays", rq_replays, "turn's line replays ahead of the oldest",
             rq_turn_passes, "read bursts", rd_bursts, "buffer reads checked",
             rob_checks, "tracked line pairs", rd_tracked, "back-invalidates sent", hold_sent);
    end
    $display("props: %0d cycles, fifo pops %0d, arbiter takes %0d, credits accepted %0d, pool takes %0d, %s %0d",
             Cycles, fifo_pops, arb_takes, credit_accepts, pool_takes, "maintenance operations ended",
             maint_ends);
    $display("props: directory grants %0d, back-invalidate decisions %0d, retry queue replays %0d, %s %0d, %s %0d",
             dir_grants, dir_snoops, rq_replays, "read bursts", rd_bursts, "buffer reads checked", rob_checks);
    $display("props: tracked read line pairs %0d, back-invalidates sent %0d, %s %0d", rd_tracked, hold_sent,
             "turn's line replays ahead of the oldest", rq_turn_passes);
    // A failed assertion ends the run with an error status of its own.
    if (traffic_ok) $display("TEST PASSED");
    $finish;
  end

endmodule
