// Unit testbench of the slice arbiter under a saturating load of every source on a few sets.
module ia_slice_pipe_arb_tb;
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;

  localparam int unsigned Sets      = 256;
  localparam int unsigned SetBits   = $clog2(Sets);
  localparam int unsigned SlotBits  = $clog2(RetryEntries);
  localparam int unsigned WalkShare = 4;
  localparam int unsigned WalkSlot  = WalkShare + 3;
  localparam int unsigned Cycles    = 100000;
  localparam int unsigned Watchdog  = 4 * Cycles;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic                               req_valid;
  logic                               req_ready;
  slice_req_t                         req;
  slice_req_t                         req_masked;
  logic                               hreq_valid;
  hreq_msg_t                          hreq;
  hwb_msg_t                           hwb;
  hrsp_msg_t                          hrsp;
  logic [NumAgents-1:0][PartBits-1:0] agent_part;
  logic                               inst_valid;
  logic                               inst_ready;
  trk_install_t                       inst;
  logic                               scrub_due;
  set_t                               scrub_set;
  logic                               scrub_take;
  logic                               maint_want;
  set_t                               maint_set;
  logic                               maint_take;
  logic                               rq_alloc;
  logic                               rq_head_valid;
  slice_req_t                         rq_head_req;
  logic                               rq_head_take;
  logic                               rq_head_turn;
  logic                               hwb_valid;
  logic                               hrsp_valid;
  logic                               tag_rd_valid;
  set_t                               tag_rd_set;
  logic                               cam_valid;
  la_t                                cam_line;
  set_t                               cam_set;
  logic                               p1_valid;
  pipe_src_e                          p1_src;
  set_t                               p1_set;
  slice_req_t                         p1_req;
  logic [SlotBits-1:0]                p1_slot;
  trk_install_t                       p1_inst;
  agent_t                             p1_agent;
  logic [2:0]                         p1_hop;

  int unsigned hot_sets;
  int unsigned walker_slots;
  int unsigned host_slots;
  int unsigned waited;
  int unsigned longest_wait;
  int          errors;
  int unsigned turn_takes;
  int unsigned turn_waited;
  int unsigned turn_longest;

  ia_slice_pipe_arb #(
    .SliceId     (0),
    .SetsPerSlice(Sets),
    .PaWidth     (37)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .req_valid_i    (req_valid),
    .req_ready_o    (req_ready),
    .req_i          (req),
    .req_masked_o   (req_masked),
    .hreq_valid_i   (hreq_valid),
    .hreq_i         (hreq),
    .hwb_valid_i    (hwb_valid),
    .hwb_i          (hwb),
    .hrsp_valid_i   (hrsp_valid),
    .hrsp_i         (hrsp),
    .agent_part_i   (agent_part),
    .inst_valid_i   (inst_valid),
    .inst_ready_o   (inst_ready),
    .inst_i         (inst),
    .scrub_due_i    (scrub_due),
    .scrub_set_i    (scrub_set),
    .scrub_take_o   (scrub_take),
    .maint_want_i   (maint_want),
    .maint_set_i    (maint_set),
    .maint_take_o   (maint_take),
    .rq_free_valid_i(1'b1),
    .rq_free_slot_i ('0),
    .rq_alloc_o     (rq_alloc),
    .rq_head_valid_i(rq_head_valid),
    .rq_head_slot_i ('0),
    .rq_head_req_i  (rq_head_req),
    .rq_head_turn_i (rq_head_turn),
    .rq_head_take_o (rq_head_take),
    .p2_valid_i     (1'b0),
    .p2_src_i       (SrcClient),
    .host_nap_i     (1'b0),
    .host_wake_i    (1'b0),
    .tag_init_done_i(1'b1),
    .tag_rd_stall_i (1'b0),
    .err_busy_i     (1'b0),
    .tag_rd_valid_o (tag_rd_valid),
    .tag_rd_set_o   (tag_rd_set),
    .cam_valid_o    (cam_valid),
    .cam_line_o     (cam_line),
    .cam_set_o      (cam_set),
    .p1_valid_o     (p1_valid),
    .p1_src_o       (p1_src),
    .p1_set_o       (p1_set),
    .p1_req_o       (p1_req),
    .p1_slot_o      (p1_slot),
    .p1_inst_o      (p1_inst),
    .p1_agent_o     (p1_agent),
    .p1_hop_o       (p1_hop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic set_t hot_set();
    return set_t'($urandom_range(0, hot_sets - 1));
  endfunction

  function automatic la_t hot_line();
    return la_of(tag_t'($urandom), hot_set(), slice_t'(0), SetBits);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // LOAD
  // Every source offers a pass in every cycle and takes a new set when its
  // pass is taken. Few sets (4 unless +sets=N) make the set gate meet the
  // shares often.
  task automatic run(int unsigned sets, int unsigned cycles, logic host_answers);
    hot_sets         = sets;
    walker_slots     = 0;
    host_slots       = 0;
    waited           = 0;
    longest_wait     = 0;
    turn_takes       = 0;
    turn_waited      = 0;
    turn_longest     = 0;
    // the second run goes on with the offers of the first, which stay put
    if (!host_answers) begin
      req.line         <= hot_line();
      hreq.line        <= hot_line();
      inst.set         <= hot_set();
      rq_head_req.line <= hot_line();
      scrub_set        <= hot_set();
      maint_set        <= '0;
    end
    req_valid        <= 1'b1;
    hreq_valid       <= 1'b1;
    inst_valid       <= 1'b1;
    rq_head_valid    <= 1'b1;
    hwb_valid        <= host_answers;
    hrsp_valid       <= host_answers;
    scrub_due        <= 1'b1;
    maint_want       <= 1'b1;
    @(posedge clk);
    repeat (cycles) begin
      @(posedge clk);
      if (maint_take) begin
        walker_slots++;
        waited = 0;
      end else begin
        waited++;
        if (waited > longest_wait) longest_wait = waited;
      end
      if (p1_valid && (p1_src == SrcHreq)) host_slots++;
      // a head of the turn's line must get its slot within the 21 cycles of Slice actions
      if (rq_head_valid && rq_head_turn) begin
        if (rq_head_take) begin
          turn_takes++;
          turn_waited = 0;
        end else begin
          turn_waited++;
          if (turn_waited > turn_longest) turn_longest = turn_waited;
        end
      end
      if (req_ready) req.line <= hot_line();
      if (p1_valid && (p1_src == SrcHreq)) hreq.line <= hot_line();
      if (inst_ready) inst.set <= hot_set();
      // A woken entry of the turn's line becomes the head now and then, and
      // stays the head until it is taken.
      if (rq_head_take) begin
        rq_head_req.line <= hot_line();
        rq_head_turn     <= ($urandom_range(0, 1) == 1);
      end else if (!rq_head_turn && ($urandom_range(0, 15) == 0)) begin
        rq_head_turn <= 1'b1;
      end
      if (scrub_take) scrub_set <= hot_set();
      if (maint_take) maint_set <= set_t'((maint_set + 1) % hot_sets);
    end
    $display("%0d sets: walker %0d slots in %0d cycles (one in %0.2f), longest wait %0d, host requests %0d",
             sets, walker_slots, cycles, real'(cycles) / real'(walker_slots), longest_wait, host_slots);
    $display("%0d sets, host answers %0d: %0d replays of the turn's line, longest wait %0d cycles",
             sets, host_answers, turn_takes, turn_longest);

    // The share must hold the walker to one slot in four and give it at
    // least one in seven. With host answers offered at every chance, some
    // cycles have no other source for the walker to yield to.
    if (!host_answers && (walker_slots > cycles / WalkShare + 1)) begin
      fail($sformatf("walker took %0d slots", walker_slots));
    end
    if (walker_slots < cycles / WalkSlot) fail($sformatf("walker got only %0d slots", walker_slots));
    if (longest_wait >= WalkSlot) fail($sformatf("walker waited %0d cycles", longest_wait));
    if (host_slots == 0) fail("no host request pass");
    if (turn_takes == 0) fail("no replay of the turn's line");
    if (turn_longest >= 21) fail($sformatf("a replay of the turn's line waited %0d cycles", turn_longest));
  endtask

  initial begin
    int seed;
    int sets;
    errors        = 0;
    rst_n         = 1'b0;
    req           = '0;
    hreq          = '0;
    hwb           = '0;
    hrsp          = '0;
    inst          = '0;
    rq_head_req   = '0;
    agent_part    = '0;
    req_valid     = 1'b0;
    hreq_valid    = 1'b0;
    inst_valid    = 1'b0;
    rq_head_valid = 1'b0;
    rq_head_turn  = 1'b0;
    hwb_valid     = 1'b0;
    hrsp_valid    = 1'b0;
    scrub_due     = 1'b0;
    scrub_set     = '0;
    maint_want    = 1'b0;
    maint_set     = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("sets=%d", sets)) sets = 4;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run(sets, Cycles, 1'b0);
    run(sets, Cycles, 1'b1);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "slice arbiter test failed");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
