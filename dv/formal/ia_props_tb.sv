// Random stimulus for the formal property harnesses, so their concurrent forms run in simulation.
module ia_props_tb;

  import ia_llc_pkg::*;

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

  // STIMULUS
  // Inputs change on the falling edge and obey each harness's assumptions.
  int unsigned fifo_pops;
  int unsigned arb_takes;
  int unsigned credit_accepts;
  int unsigned pool_takes;
  int unsigned link_delay;
  int unsigned maint_ends;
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
    end
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      lane_held[lane] = ($urandom_range(3) == 0) ? PoolBanks'($urandom) : '0;
    end
    pool_take = u_pool.cand_valid & 2'($urandom);
    drive_maint();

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

  always @(posedge clk) begin
    if (rst_n) begin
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
                 pool_takes >= 1000 && maint_ends >= 50;
    if (!traffic_ok) begin
      $error("props: too little traffic (fifo %0d, arbiter %0d, credits %0d, pool %0d, operations %0d)",
             fifo_pops, arb_takes, credit_accepts, pool_takes, maint_ends);
    end
    $display("props: %0d cycles, fifo pops %0d, arbiter takes %0d, credits accepted %0d, pool takes %0d, %s %0d",
             Cycles, fifo_pops, arb_takes, credit_accepts, pool_takes, "maintenance operations ended",
             maint_ends);
    // A failed assertion ends the run with an error status of its own.
    if (traffic_ok) $display("TEST PASSED");
    $finish;
  end

endmodule
