// Unit testbench of the quota unit against a model written from the quota rules.
module ia_quota_tb;
  import ia_llc_pkg::*;

  localparam int unsigned Watchdog = 400000;

  // Rules as the specification states them. The band is what four slices
  // can allocate in the two cycles between a counter change and the last
  // decision that does not see it, less one.
  localparam int Band       = 7;
  localparam int SliceLines = 32768;
  localparam int ResetMax   = 131072;

  logic                                        clk;
  logic                                        rst_n;
  occ_count_t   [NumSlices-1:0][NumParts-1:0] occ;
  logic         [NumSlices-1:0]                approx;
  quota_t       [NumParts-1:0]                 quota_min;
  quota_t       [NumParts-1:0]                 quota_max;
  quota_flags_t                                flags;

  ia_quota dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .occ_i       (occ),
    .occ_approx_i(approx),
    .quota_min_i (quota_min),
    .quota_max_i (quota_max),
    .flags_o     (flags)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checks;

  // MODEL
  function automatic int model_total(occ_count_t [NumSlices-1:0][NumParts-1:0] counts,
                                     logic [NumSlices-1:0] approx_bits, int p);
    int total = 0;
    for (int s = 0; s < NumSlices; s++) begin
      if (approx_bits[s] && int'(counts[s][p]) > SliceLines) continue;
      total += int'(counts[s][p]);
    end
    return total;
  endfunction

  function automatic bit model_at_max(int total, int max);
    return total >= max;
  endfunction

  function automatic bit model_protect(int total, int min);
    return (min > 0) && (total <= min + Band);
  endfunction

  // The flags of cycle t come from the counters and quota registers of
  // cycle t-1.
  occ_count_t [NumSlices-1:0][NumParts-1:0] occ_seen;
  logic       [NumSlices-1:0]               approx_seen;
  quota_t     [NumParts-1:0]                min_seen;
  quota_t     [NumParts-1:0]                max_seen;
  int                                       history;
  bit                                       check_on;

  // boundary coverage
  int cov_protect_edge_in;
  int cov_protect_edge_out;
  int cov_zero_min_low;
  int cov_max_edge_in;
  int cov_max_edge_out;
  int cov_wrapped;
  int cov_approx_edge;

  always @(posedge clk) begin
    if (!rst_n) begin
      history <= 0;
    end else begin
      occ_seen       <= occ;
      approx_seen    <= approx;
      min_seen       <= quota_min;
      max_seen       <= quota_max;
      history        <= (history < 3) ? history + 1 : history;
    end
  end

  always @(negedge clk) begin
    if (rst_n && check_on && history >= 1) begin
      for (int p = 0; p < NumParts; p++) begin
        int total;
        bit exp_max;
        bit exp_protect;
        total       = model_total(occ_seen, approx_seen, p);
        exp_max     = model_at_max(total, int'(max_seen[p]));
        exp_protect = model_protect(total, int'(min_seen[p]));
        checks++;
        if (flags.at_max[p] !== exp_max || flags.protect[p] !== exp_protect) begin
          errors++;
          if (errors < 20) begin
            $error("partition %0d: at_max %0b protect %0b, expected %0b %0b (total %0d min %0d max %0d)",
                   p, flags.at_max[p], flags.protect[p], exp_max, exp_protect, total,
                   min_seen[p], max_seen[p]);
          end
        end
        if (min_seen[p] != 0 && total == int'(min_seen[p]) + Band) cov_protect_edge_in++;
        if (min_seen[p] != 0 && total == int'(min_seen[p]) + Band + 1) cov_protect_edge_out++;
        if (min_seen[p] == 0 && total <= Band) cov_zero_min_low++;
        if (total == int'(max_seen[p])) cov_max_edge_in++;
        if (total + 1 == int'(max_seen[p])) cov_max_edge_out++;
        for (int s = 0; s < NumSlices; s++) begin
          if (approx_seen[s] && int'(occ_seen[s][p]) > SliceLines) cov_wrapped++;
          if (approx_seen[s] && int'(occ_seen[s][p]) == SliceLines) cov_approx_edge++;
        end
      end
    end
  end

  // STIMULUS
  task automatic hold(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic reset_quotas();
    for (int p = 0; p < NumParts; p++) begin
      quota_min[p] = '0;
      quota_max[p] = quota_t'(ResetMax);
    end
  endtask

  // Thresholds placed around the present totals, so that both sides of
  // each comparison are reached.
  task automatic quotas_near_totals();
    for (int p = 0; p < NumParts; p++) begin
      int total;
      int min;
      int max;
      total = model_total(occ, approx, p);
      case ($urandom_range(7))
        0: min = 0;
        1: min = $urandom_range(ResetMax);
        default: min = total - Band + $urandom_range(4) - 2 - $urandom_range(1);
      endcase
      case ($urandom_range(5))
        0: max = $urandom_range(ResetMax);
        1: max = 0;
        default: max = total + $urandom_range(4) - 2;
      endcase
      if (min < 0) min = 0;
      if (max < 0) max = 0;
      quota_min[p] = quota_t'(min);
      quota_max[p] = quota_t'(max);
    end
  endtask

  task automatic random_counts(int unsigned spread);
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        occ[s][p] = occ_count_t'($urandom_range(spread));
      end
    end
  endtask

  // Each slice counter moves by at most one line a cycle, as in the slices.
  task automatic walk_counts();
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumParts; p++) begin
        case ($urandom_range(2))
          0: if (occ[s][p] > 0) occ[s][p]--;
          1: if (occ[s][p] < SliceLines) occ[s][p]++;
          default: ;
        endcase
      end
    end
  endtask

  // GUARD BAND
  // Closed loop of four slices that each move one line a cycle, deciding on
  // the flags as a slice does in its decision stage: the victim partition
  // loses a line where it is not protected, the aggressor gains one while it
  // is below its maximum. The new counts are registered at the next edge.
  localparam int unsigned Victim    = 3;
  localparam int unsigned Aggressor = 17;

  int victim_undershoot;   // lowest victim total less its minimum
  int aggressor_overshoot;  // highest aggressor total less its maximum

  task automatic guard_run(int victim_start, int victim_min, int aggressor_max, bit uneven);
    int victim_total;
    int aggressor_total;
    rst_n = 1'b0;
    reset_quotas();
    quota_min[Victim]    = quota_t'(victim_min);
    quota_max[Aggressor] = quota_t'(aggressor_max);
    approx = '0;
    occ    = '0;
    for (int l = 0; l < victim_start; l++) begin
      int s;
      s = uneven ? ((l % 5 == 0) ? 1 : 0) : (l % NumSlices);
      occ[s][Victim]++;
    end
    hold(2);
    rst_n = 1'b1;
    hold(2);
    for (int c = 0; c < victim_start + 200; c++) begin
      quota_flags_t seen;
      logic [NumSlices-1:0] take;
      @(negedge clk);
      seen = flags;
      for (int s = 0; s < NumSlices; s++) begin
        take[s] = !seen.protect[Victim] && !seen.at_max[Aggressor] && (occ[s][Victim] > 0);
      end
      @(posedge clk);
      #1;
      for (int s = 0; s < NumSlices; s++) begin
        if (take[s]) begin
          occ[s][Victim]--;
          occ[s][Aggressor]++;
        end
      end
      victim_total    = model_total(occ, approx, Victim);
      aggressor_total = model_total(occ, approx, Aggressor);
      if (victim_min > 0 && victim_total - victim_min < victim_undershoot) begin
        victim_undershoot = victim_total - victim_min;
      end
      if (aggressor_max < ResetMax && aggressor_total - aggressor_max > aggressor_overshoot) begin
        aggressor_overshoot = aggressor_total - aggressor_max;
      end
      if (victim_total < victim_min) begin
        errors++;
        $error("guard run: victim total %0d below its minimum %0d", victim_total, victim_min);
      end
      if (aggressor_total > aggressor_max + Band) begin
        errors++;
        $error("guard run: aggressor total %0d over its maximum %0d plus the band",
               aggressor_total, aggressor_max);
      end
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    cov_protect_edge_in  = 0;
    cov_protect_edge_out = 0;
    cov_zero_min_low     = 0;
    cov_max_edge_in      = 0;
    cov_max_edge_out     = 0;
    cov_wrapped          = 0;
    cov_approx_edge      = 0;
    check_on             = 1'b0;
    // +seed=N reseeds; otherwise the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_n  = 1'b0;
    occ    = '0;
    approx = '0;
    reset_quotas();
    hold(3);
    rst_n = 1'b1;

    // reset quotas: nothing is flagged whatever the counts
    check_on = 1'b1;
    for (int n = 0; n < 200; n++) begin
      random_counts($urandom_range(1) ? 4096 : 16);
      hold(1);
      if (flags !== '0) begin
        errors++;
        $error("reset quotas: flags %h set", flags);
      end
    end

    // sums and flags: counts held while the thresholds sit around the totals
    for (int n = 0; n < 2000; n++) begin
      random_counts((n % 3 == 0) ? 40 : SliceLines);
      quotas_near_totals();
      hold(2);
    end

    // register writes in mid-traffic: counts walk a line at a time while the
    // quotas are rewritten every few cycles
    random_counts(64);
    quotas_near_totals();
    for (int n = 0; n < 20000; n++) begin
      walk_counts();
      if ($urandom_range(3) == 0) quotas_near_totals();
      else if ($urandom_range(7) == 0) reset_quotas();
      hold(1);
    end

    // approximate status: a counter of a flagged slice above the lines of a
    // slice has wrapped and counts as zero, a counter of a clean slice counts
    for (int n = 0; n < 2000; n++) begin
      random_counts(SliceLines);
      approx = NumSlices'($urandom_range((1 << NumSlices) - 1));
      for (int s = 0; s < NumSlices; s++) begin
        for (int p = 0; p < NumParts; p++) begin
          if (!approx[s]) continue;
          case ($urandom_range(5))
            0: occ[s][p] = '1;
            1: occ[s][p] = occ_count_t'(SliceLines - 1 + $urandom_range(2));
            2: occ[s][p] = occ_count_t'($urandom_range(16'hFFFF, SliceLines + 1));
            default: ;
          endcase
        end
      end
      quotas_near_totals();
      hold(3);
    end
    check_on = 1'b0;
    approx   = '0;

    // guard band: the victim starts at each phase of the four-line step, and
    // the lowest total reached shows that the band is safe and no wider than
    // needed; the aggressor's highest total shows the overshoot bound
    victim_undershoot   = 1 << 30;
    aggressor_overshoot = -(1 << 30);
    for (int start = 0; start < 8; start++) begin
      guard_run(300 + start, 200, ResetMax, 1'b0);
      guard_run(300 + start, 200, ResetMax, 1'b1);
    end
    $display("guard band: lowest victim total %0d lines from its minimum", victim_undershoot);
    if (victim_undershoot != 0) begin
      errors++;
      $error("guard band: lowest victim total %0d from its minimum, expected 0", victim_undershoot);
    end
    for (int start = 0; start < 8; start++) begin
      guard_run(400, 0, 100 + start, 1'b0);
    end
    $display("guard band: highest aggressor total %0d lines over its maximum", aggressor_overshoot);
    if (aggressor_overshoot != Band) begin
      errors++;
      $error("guard band: highest aggressor overshoot %0d, expected the band %0d",
             aggressor_overshoot, Band);
    end

    $display("checks %0d; protect edge in %0d out %0d, zero minimum low %0d, max edge in %0d out %0d, wrapped %0d, approximate edge %0d",
             checks, cov_protect_edge_in, cov_protect_edge_out, cov_zero_min_low, cov_max_edge_in,
             cov_max_edge_out, cov_wrapped, cov_approx_edge);
    if (cov_protect_edge_in == 0 || cov_protect_edge_out == 0 || cov_zero_min_low == 0
        || cov_max_edge_in == 0 || cov_max_edge_out == 0 || cov_wrapped == 0 || cov_approx_edge == 0) begin
      errors++;
      $error("a boundary case was never reached");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "quota unit test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
