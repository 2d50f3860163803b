// Unit testbench of the walker pass at S2, checked pass by pass against the per-set rule of the maintenance walk.
module ia_maint_pass_tb;
  import ia_llc_pkg::*;
  import ia_dir_pkg::*;

  localparam int unsigned Sets      = 256;
  localparam int unsigned Scenarios = 3000;
  localparam int unsigned MaxPasses = 200;
  localparam int unsigned Watchdog  = 2000000;
  // passes that start work in one set (Maintenance operations, 2 x NumWays + 1)
  localparam int unsigned SetWorkBound = 2 * NumWays + 1;

  logic               clk;
  logic               rst_n;
  logic               valid;
  maint_op_e          op;
  set_t               set;
  tag_row_t           row;
  logic [NumWays-1:0] scope;
  logic [NumWays-1:0] excl;
  logic               inv;
  logic [NumWays-1:0] inv_ways;
  part_t              inv_part;
  logic [WayBits:0]   inv_count;
  logic               wb;
  logic               wb_keep;
  logic               wb_started;
  logic               snoop;
  dir_pass_e          snoop_pass;
  logic               snoop_started;
  way_t               way;
  la_t                line;
  tag_entry_t         entry;
  logic               again;

  ia_slice_pipe_maint #(
    .SliceId     (1),
    .SetsPerSlice(Sets)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .valid_i        (valid),
    .op_i           (op),
    .set_i          (set),
    .row_i          (row),
    .scope_i        (scope),
    .excl_i         (excl),
    .inv_o          (inv),
    .inv_ways_o     (inv_ways),
    .inv_part_o     (inv_part),
    .inv_count_o    (inv_count),
    .wb_o           (wb),
    .wb_keep_o      (wb_keep),
    .wb_started_i   (wb_started),
    .snoop_o        (snoop),
    .snoop_pass_o   (snoop_pass),
    .snoop_started_i(snoop_started),
    .way_o          (way),
    .line_o         (line),
    .entry_o        (entry),
    .again_o        (again)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int seen_idle_pass;    // last passes that found nothing left
  int seen_multi_part;   // sets whose clean lines span several partitions
  int seen_refused;
  int seen_wait;
  int seen_snoop;
  int seen_work[4];      // passes that started work, per operation
  int most_work;         // largest count of working passes in one set

  // MODEL OF ONE SET
  // A way held by a transaction stays held for hold_left passes. A way the
  // walker snooped is held by its own back-invalidates until the answers come.
  tag_row_t           m_row;
  int                 hold_left[NumWays];
  bit                 answer_due[NumWays];
  bit                 answer_dirty[NumWays];
  int                 way_work[NumWays];

  function automatic bit present(int w);
    return scope[w] && !m_row[w].disabled && (m_row[w].state != StI);
  endfunction

  // a way still owed work by the operation, ignoring holds
  function automatic bit owes(int w);
    if (!present(w)) return 1'b0;
    if (op == MaintClean) return (m_row[w].state == StD) || m_row[w].state == StP || m_row[w].owner;
    return 1'b1;
  endfunction

  function automatic bit free_way(int w);
    return present(w) && !excl[w] && (m_row[w].state != StP);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $error("%s", what);
  endfunction

  // STIMULUS
  task automatic new_set(int unsigned parts);
    for (int w = 0; w < NumWays; w++) begin
      tag_entry_t e;
      e          = '0;
      e.tag      = tag_t'($urandom);
      e.part     = part_t'($urandom_range(parts - 1));
      e.rrpv     = RrpvBits'($urandom_range(RrpvMax));
      e.disabled = ($urandom_range(99) < 5);
      case ($urandom_range(9))
        0, 1: e.state = StI;
        2: e.state = StP;
        3, 4, 5: e.state = StC;
        default: e.state = StD;
      endcase
      if (e.state != StI && e.state != StP && $urandom_range(99) < 25) begin
        e.sharers = NumAgents'($urandom_range((1 << NumAgents) - 1, 1));
        e.owner   = ($urandom_range(2) == 0);
      end
      m_row[w]        = e;
      hold_left[w]    = (e.state == StP || $urandom_range(99) < 10) ? int'($urandom_range(3, 1)) : 0;
      answer_due[w]   = 1'b0;
      answer_dirty[w] = 1'b0;
      way_work[w]     = 0;
    end
    scope = ($urandom_range(3) == 0) ? NumWays'($urandom) : '1;
    set   = set_t'($urandom_range(Sets - 1));
    case ($urandom_range(2))
      0: op = MaintClean;
      1: op = MaintInval;
      default: op = MaintCleanInv;
    endcase
  endtask

  // ONE SET, PASS BY PASS
  // Every pass starts one piece of work on a way it may handle, and the set is
  // visited again exactly while work is left there or a way to be handled is
  // pending or held. A pass that starts nothing is therefore either the last
  // one, or one that found a way waiting or no resource for its write-back or
  // snoop.
  task automatic walk_set(int n);
    int  passes;
    int  working;
    bit  finished;
    bit  clean_parts[int];
    for (int w = 0; w < NumWays; w++) begin
      if (present(w) && m_row[w].state == StC && m_row[w].sharers == '0) clean_parts[int'(m_row[w].part)] = 1'b1;
    end
    if (op != MaintClean && clean_parts.num() > 1) seen_multi_part++;
    passes   = 0;
    working  = 0;
    finished = 1'b0;
    while (!finished) begin
      bit exp_again;
      bit started;
      bit waiting;
      bit refused;

      @(negedge clk);
      valid         = 1'b1;
      row           = m_row;
      wb_started    = ($urandom_range(9) != 0);
      snoop_started = ($urandom_range(9) != 0);
      for (int w = 0; w < NumWays; w++) excl[w] = (hold_left[w] > 0) && (m_row[w].state != StP);
      #1;

      waiting = 1'b0;
      for (int w = 0; w < NumWays; w++) begin
        if (present(w) && (excl[w] || m_row[w].state == StP)) waiting = 1'b1;
      end
      if (waiting) seen_wait++;

      // the piece of work, checked against what the operation asks
      started = 1'b0;
      refused = 1'b0;
      if (inv) begin
        if (op == MaintClean) fail($sformatf("set %0d pass %0d: CLEAN invalidates", n, passes));
        for (int w = 0; w < NumWays; w++) begin
          bit droppable;
          droppable = free_way(w) && m_row[w].state == StC && m_row[w].sharers == '0;
          if (inv_ways[w] && !droppable) fail($sformatf("set %0d pass %0d: way %0d invalidated but not a free clean line", n, passes, w));
          if (droppable && m_row[w].part == inv_part && !inv_ways[w])
            fail($sformatf("set %0d pass %0d: way %0d of partition %0d left out of its invalidate", n, passes, w, inv_part));
        end
        if (int'(inv_count) != $countones(inv_ways))
          fail($sformatf("set %0d pass %0d: %0d ways invalidated, count %0d", n, passes, $countones(inv_ways), inv_count));
        for (int w = 0; w < NumWays; w++) begin
          if (inv_ways[w]) begin
            m_row[w].state = StI;
            way_work[w]++;
          end
        end
        started = 1'b1;
      end else if (wb) begin
        if (entry != m_row[way])
          fail($sformatf("set %0d pass %0d: write-back entry is not the row's way %0d", n, passes, way));
        if (!free_way(int'(way)) || m_row[way].state != StD)
          fail($sformatf("set %0d pass %0d: write-back of way %0d, which is not a free dirty line", n, passes, way));
        if (wb_keep != (op == MaintClean || m_row[way].sharers != '0))
          fail($sformatf("set %0d pass %0d: write-back of way %0d keeps the line %0b", n, passes, way, wb_keep));
        if (wb_started) begin
          m_row[way].state = (op == MaintClean || m_row[way].sharers != '0) ? StC : StI;
          way_work[way]++;
          started = 1'b1;
        end else begin
          refused = 1'b1;
        end
      end else if (snoop) begin
        if (!free_way(int'(way)) || m_row[way].sharers == '0)
          fail($sformatf("set %0d pass %0d: snoop of way %0d, which no free agent holds", n, passes, way));
        // CLEAN downgrades with BISnpData, the others invalidate
        if (snoop_pass != ((op == MaintClean) ? DirClientRd : DirClientWr))
          fail($sformatf("set %0d pass %0d: snoop pass %s for %s", n, passes, snoop_pass.name(), op.name()));
        if (snoop_started) begin
          // the answers come after one to three passes; an owner may return dirty data
          hold_left[way]    = int'($urandom_range(3, 1));
          answer_due[way]   = 1'b1;
          answer_dirty[way] = m_row[way].owner && ($urandom_range(1) == 0);
          way_work[way]++;
          seen_snoop++;
          started = 1'b1;
        end else begin
          refused = 1'b1;
        end
      end
      if (refused) seen_refused++;
      if (!started && !refused) begin
        // nothing may be left that the pass could have started
        for (int w = 0; w < NumWays; w++) begin
          if (free_way(w) && owes(w) && (op != MaintClean || m_row[w].state == StD || m_row[w].owner))
            fail($sformatf("set %0d pass %0d: way %0d owes work and the pass starts none", n, passes, w));
        end
      end

      // work left once this pass's piece is done
      exp_again = waiting || refused;
      for (int w = 0; w < NumWays; w++) begin
        if (owes(w) || (present(w) && answer_due[w])) exp_again = 1'b1;
      end
      if (again !== exp_again) begin
        fail($sformatf("set %0d (%s) pass %0d: again %0b, expected %0b (%s)", n, op.name(), passes, again, exp_again,
                       started ? "work started" : (waiting ? "way waiting" : (refused ? "refused" : "nothing to do"))));
      end
      if (started) begin
        working++;
        seen_work[int'(op)]++;
      end
      passes++;

      @(posedge clk);
      #1;
      valid = 1'b0;

      // transactions and answers move on between passes
      for (int w = 0; w < NumWays; w++) begin
        if (hold_left[w] > 0) begin
          hold_left[w]--;
          if (hold_left[w] == 0 && m_row[w].state == StP) m_row[w].state = StC;
          if (hold_left[w] == 0 && answer_due[w]) begin
            answer_due[w] = 1'b0;
            if (answer_dirty[w]) m_row[w].state = StD;
            m_row[w].owner = 1'b0;
            if (op != MaintClean) m_row[w].sharers = '0;
          end
        end
      end

      if (!again && !exp_again) begin
        if (!started && !waiting && !refused) seen_idle_pass++;
        finished = 1'b1;
      end else if (again != exp_again || passes >= MaxPasses) begin
        if (passes >= MaxPasses) fail($sformatf("set %0d: still visited after %0d passes", n, passes));
        finished = 1'b1;
        // a fresh start leaves no record of this set behind
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (working > SetWorkBound) fail($sformatf("set %0d: %0d passes started work, bound %0d", n, working, SetWorkBound));
    for (int w = 0; w < NumWays; w++) begin
      if (way_work[w] > 2) fail($sformatf("set %0d: way %0d took %0d passes that started work", n, w, way_work[w]));
    end
    if (working > most_work) most_work = working;
  endtask

  initial begin
    int seed;
    errors          = 0;
    seen_idle_pass  = 0;
    seen_multi_part = 0;
    seen_refused    = 0;
    seen_wait       = 0;
    seen_snoop      = 0;
    most_work       = 0;
    for (int k = 0; k < 4; k++) seen_work[k] = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n         = 1'b0;
    valid         = 1'b0;
    op            = MaintNone;
    set           = '0;
    row           = '0;
    scope         = '0;
    excl          = '0;
    wb_started    = 1'b0;
    snoop_started = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int n = 0; n < Scenarios; n++) begin
      new_set((n % 3 == 0) ? 1 : ((n % 3 == 1) ? 3 : 32));
      walk_set(n);
    end

    $display("sets %0d, passes that started work: CLEAN %0d, INVAL %0d, CLEAN_INV %0d, most in one set %0d",
             Scenarios, seen_work[int'(MaintClean)], seen_work[int'(MaintInval)], seen_work[int'(MaintCleanInv)],
             most_work);
    $display("sets with clean lines of several partitions %0d, passes waiting %0d, refused %0d, snoops %0d, last passes with nothing left %0d",
             seen_multi_part, seen_wait, seen_refused, seen_snoop, seen_idle_pass);
    if (seen_multi_part == 0 || seen_wait == 0 || seen_refused == 0 || seen_snoop == 0 || seen_idle_pass == 0
        || seen_work[int'(MaintClean)] == 0 || seen_work[int'(MaintInval)] == 0 || seen_work[int'(MaintCleanInv)] == 0) begin
      errors++;
      $error("a case of the pass rule was never exercised");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "maintenance pass test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
