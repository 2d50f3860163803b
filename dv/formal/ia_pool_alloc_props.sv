// Integrity of ia_pool_alloc: no pool entry is handed out twice without a free between.
module ia_pool_alloc_props
  import ia_llc_pkg::*;
#(
  parameter int unsigned FreePorts = 2
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic      [WdLanes-1:0]         lane_offer_i,
  input logic      [WdLanes-1:0]         lane_fire_i,
  input logic      [WdLanes-1:0]         lane_last_i,
  input logic      [WdLanes-1:0][PoolBanks-1:0] lane_held_i,  // any banks, which only narrow the choice
  input logic      [1:0]                 pool_take_i,
  input logic      [FreePorts-1:0]       pool_free_i,
  input pool_idx_t [FreePorts-1:0]       pool_free_idx_i
);

  localparam logic [PoolEntries-1:0] HostMask =
      ~((PoolEntries)'(0)) << (PoolEntries - PoolHostEntries);

  pool_idx_t [WdLanes-1:0] lane_entry;
  logic      [WdLanes-1:0] lane_entry_ok;
  logic      [1:0]         cand_valid;
  pool_idx_t [1:0]         cand;
  logic                    freed;

  ia_pool_alloc #(
    .FreePorts(FreePorts)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lane_offer_i     (lane_offer_i),
    .lane_fire_i      (lane_fire_i),
    .lane_last_i      (lane_last_i),
    .lane_entry_o     (lane_entry),
    .lane_entry_ok_o  (lane_entry_ok),
    .lane_held_i      (lane_held_i),
    .pool_cand_valid_o(cand_valid),
    .pool_cand_o      (cand),
    .pool_take_i      (pool_take_i),
    .pool_free_i      (pool_free_i),
    .pool_free_idx_i  (pool_free_idx_i),
    .pool_freed_o     (freed)
  );

  // OWNERSHIP MODEL
  // An entry is owned from the cycle it is taken (first beat of a lane line,
  // or a pipe take) until its free. A lane keeps its entry for the second beat.
  logic [WdLanes-1:0]     lane_mid_q;
  pool_idx_t [WdLanes-1:0] lane_cur_q;
  logic [PoolEntries-1:0] owned_q;
  logic [PoolEntries-1:0] taken;
  logic [PoolEntries-1:0] released;
  logic                   distinct_takes;
  logic                   inputs_legal;

  always_comb begin
    taken          = '0;
    distinct_takes = 1'b1;
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (lane_fire_i[lane] && !lane_mid_q[lane]) begin
        if (taken[lane_entry[lane]]) distinct_takes = 1'b0;
        taken[lane_entry[lane]] = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (pool_take_i[slot]) begin
        if (taken[cand[slot]]) distinct_takes = 1'b0;
        taken[cand[slot]] = 1'b1;
      end
    end
  end

  // The environment starts a lane line only on an offered entry, takes only
  // valid candidates, and frees only entries it owns, each once.
  always_comb begin
    released     = '0;
    inputs_legal = 1'b1;
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (lane_fire_i[lane] && !lane_entry_ok[lane]) inputs_legal = 1'b0;
    end
    if ((pool_take_i & ~cand_valid) != '0) inputs_legal = 1'b0;
    for (int unsigned port = 0; port < FreePorts; port++) begin
      if (pool_free_i[port]) begin
        if (!owned_q[pool_free_idx_i[port]] || released[pool_free_idx_i[port]]) inputs_legal = 1'b0;
        released[pool_free_idx_i[port]] = 1'b1;
      end
    end
    // a line is used only after both of its beats are in
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (lane_mid_q[lane] && released[lane_cur_q[lane]]) inputs_legal = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q    <= '0;
      lane_mid_q <= '0;
      lane_cur_q <= '0;
    end else begin
      owned_q <= (owned_q & ~released) | taken;
      for (int unsigned lane = 0; lane < WdLanes; lane++) begin
        if (lane_fire_i[lane]) lane_mid_q[lane] <= !lane_last_i[lane];
        if (lane_fire_i[lane] && !lane_mid_q[lane]) lane_cur_q[lane] <= lane_entry[lane];
      end
    end
  end

  // PROPERTIES
  // The last three tie the model to the free list, the candidates and the
  // open lane lines, which makes the first one inductive.
  logic                   takes_free;
  logic [PoolEntries-1:0] offered;
  logic [PoolEntries-1:0] open_lines;
  logic                   offers_unowned;
  logic                   lines_owned;
  logic                   free_unowned;

  always_comb begin
    offered    = '0;
    open_lines = '0;
    for (int unsigned slot = 0; slot < WdLanes + 2; slot++) begin
      if (u_dut.cand_valid_q[slot]) offered[u_dut.cand_q[slot]] = 1'b1;
    end
    for (int unsigned lane = 0; lane < WdLanes; lane++) begin
      if (u_dut.mid_q[lane]) open_lines[u_dut.cur_q[lane]] = 1'b1;
    end
  end

  assign takes_free     = ((taken & owned_q) == '0) && ((taken & HostMask) == '0) && distinct_takes;
  logic offers_distinct;

  always_comb begin
    offers_distinct = 1'b1;
    for (int unsigned first = 0; first < WdLanes + 2; first++) begin
      for (int unsigned second = first + 1; second < WdLanes + 2; second++) begin
        if (u_dut.cand_valid_q[first] && u_dut.cand_valid_q[second] &&
            u_dut.cand_q[first] == u_dut.cand_q[second]) begin
          offers_distinct = 1'b0;
        end
      end
    end
  end

  assign offers_unowned = ((offered & owned_q) == '0) && ((offered & u_dut.free_q) == '0) &&
                          ((offered & HostMask) == '0) && offers_distinct;
  assign lines_owned    = ((open_lines & ~owned_q) == '0) && (lane_mid_q == u_dut.mid_q) &&
                          ((lane_mid_q & ~u_dut.mid_q) == '0) && (!lane_mid_q[0] || (lane_cur_q[0] == u_dut.cur_q[0])) &&
                          (!lane_mid_q[1] || (lane_cur_q[1] == u_dut.cur_q[1]));
  assign free_unowned   = ((u_dut.free_q & owned_q) == '0) && ((u_dut.free_q & HostMask) == '0) &&
                          ((owned_q & HostMask) == '0);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
  always_comb if (!init_q && rst_ni) assume (inputs_legal);

  // Checked in the cycle they describe, so that each step of the induction
  // assumes the invariants of its own state.
  always_comb begin
    if (rst_ni && !init_q) begin
      assert (takes_free);
      assert (offers_unowned);
      assert (lines_owned);
      assert (free_unowned);
    end
  end
`else
  InputsLegal : assert property (@(posedge clk_i) disable iff (!rst_ni) inputs_legal);
  TakesFree : assert property (@(posedge clk_i) disable iff (!rst_ni) takes_free);
  OffersUnowned : assert property (@(posedge clk_i) disable iff (!rst_ni) offers_unowned);
  LinesOwned : assert property (@(posedge clk_i) disable iff (!rst_ni) lines_owned);
  FreeUnowned : assert property (@(posedge clk_i) disable iff (!rst_ni) free_unowned);
  ClientCapReached : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     !lane_entry_ok[0] && cand_valid[0]);
`endif

endmodule
