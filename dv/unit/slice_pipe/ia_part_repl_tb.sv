// Unit testbench of victim choice and occupancy counters against a reference written from the replacement rules.
module ia_part_repl_tb;
  import ia_llc_pkg::*;

  localparam int unsigned Rows     = 20000;
  localparam int unsigned Updates  = 20000;
  localparam int unsigned Watchdog = 100000;

  logic                        clk;
  logic                        rst_n;
  tag_row_t                    row;
  part_t                       part;
  logic         [NumWays-1:0]  excl;
  quota_flags_t                quota;
  logic                        host_req;
  logic                        victim_valid;
  logic                        override;
  way_t                        victim_way;
  logic         [NumWays-1:0]  age_mask;
  logic         [RrpvBits-1:0] age_amount;
  logic                        inc_valid;
  part_t                       inc_part;
  logic                        dec_valid;
  part_t                       dec_part;
  occ_count_t   [NumParts-1:0] occ;

  ia_part_repl dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .row_i         (row),
    .part_i        (part),
    .excl_i        (excl),
    .quota_i       (quota),
    .host_req_i    (host_req),
    .victim_valid_o(victim_valid),
    .override_o    (override),
    .victim_way_o  (victim_way),
    .age_mask_o    (age_mask),
    .age_amount_o  (age_amount),
    .inc_valid_i   (inc_valid),
    .inc_part_i    (inc_part),
    .dec_valid_i   (dec_valid),
    .dec_part_i    (dec_part),
    .drop_i        ('0),
    .dec_count_i   (5'd1),
    .occ_o         (occ)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int chosen_by_class[3];
  int none_eligible;
  int overrides;
  int overrides_at_max;
  int overrides_at_max_protected;
  int host_waits;
  int host_waits_own_busy;
  int victims_below_oldest;
  int victims_without_ageing;

  // REFERENCE
  // A way is a candidate when it is usable and the quota rules allow it.
  // Candidates are ranked by (class, not held by a host, RRPV) and the
  // lowest way wins a tie. A host request that finds no candidate overrides
  // when a way is usable and its partition is below its maximum or has no
  // line in the set (pending, clean or dirty). It takes the best usable way
  // that is not protected (invalid ways included), and only when every
  // usable way is protected the best of those.
  function automatic bit ref_usable(int w);
    tag_entry_t e = row[w];
    return !(excl[w] || e.disabled || e.state == StP);
  endfunction

  function automatic bit ref_unprotected(int w);
    return ref_usable(w) && (row[w].state == StI || !quota.protect[row[w].part]);
  endfunction

  function automatic bit ref_quota_ok(int w);
    tag_entry_t e = row[w];
    if (!ref_usable(w)) return 1'b0;
    if (e.state == StI) return !quota.at_max[part];
    if (e.part == part) return 1'b1;
    return !quota.at_max[part] && !quota.protect[e.part];
  endfunction

  function automatic bit ref_override();
    bit any_usable = 1'b0;
    if (!host_req) return 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      if (ref_quota_ok(w)) return 1'b0;
      if (quota.at_max[part] && row[w].part == part && row[w].state != StI && !row[w].disabled) return 1'b0;
      any_usable |= ref_usable(w);
    end
    return any_usable;
  endfunction

  function automatic bit ref_any_unprotected();
    for (int w = 0; w < NumWays; w++) begin
      if (ref_unprotected(w)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ref_eligible(int w);
    if (!ref_override()) return ref_quota_ok(w);
    return ref_any_unprotected() ? ref_unprotected(w) : ref_usable(w);
  endfunction

  function automatic int ref_rank(int w);
    tag_entry_t e = row[w];
    int cls;
    if (e.state == StI) cls = 2;
    else if (quota.at_max[e.part]) cls = 1;
    else cls = 0;
    return cls * 8 + ((e.sharers == '0) ? 4 : 0) + int'(e.rrpv);
  endfunction

  // Ageing: the candidates that hold a line all age by one amount, so that
  // the oldest of them reaches 3 (nothing when one is already there). A
  // victim that is an invalid way ages nothing.
  function automatic int ref_oldest();
    int oldest = -1;
    for (int w = 0; w < NumWays; w++) begin
      if (ref_eligible(w) && row[w].state != StI && int'(row[w].rrpv) > oldest) oldest = int'(row[w].rrpv);
    end
    return oldest;
  endfunction

  function automatic int ref_victim();
    int best = -1;
    int best_rank = -1;
    for (int w = 0; w < NumWays; w++) begin
      if (!ref_eligible(w)) continue;
      if (ref_rank(w) > best_rank) begin
        best      = w;
        best_rank = ref_rank(w);
      end
    end
    return best;
  endfunction

  task automatic check_choice(int n);
    int              exp_way;
    int              exp_amount;
    logic [NumWays-1:0] exp_mask;
    exp_way = ref_victim();
    if (override !== ref_override()) begin
      errors++;
      $error("row %0d: override %0b expected %0b (host request %0b)", n, override, ref_override(), host_req);
    end
    if (ref_override()) begin
      overrides++;
      if (quota.at_max[part]) begin
        overrides_at_max++;
        if (!ref_any_unprotected()) overrides_at_max_protected++;
      end
    end
    if (host_req && exp_way < 0) begin
      host_waits++;
      for (int w = 0; w < NumWays; w++) begin
        if (ref_usable(w) && quota.at_max[part]) begin
          host_waits_own_busy++;
          break;
        end
      end
    end
    if (victim_valid !== (exp_way >= 0)) begin
      errors++;
      $error("row %0d: victim_valid %0b expected %0b", n, victim_valid, exp_way >= 0);
      return;
    end
    if (exp_way < 0) begin
      none_eligible++;
      return;
    end
    chosen_by_class[ref_rank(exp_way) / 8]++;
    if (victim_way !== way_t'(exp_way)) begin
      errors++;
      $error("row %0d: victim way %0d expected %0d", n, victim_way, exp_way);
    end
    exp_amount = (row[exp_way].state == StI) ? 0 : RrpvMax - ref_oldest();
    if (row[exp_way].state != StI && int'(row[exp_way].rrpv) < ref_oldest()) victims_below_oldest++;
    if (exp_amount == 0) victims_without_ageing++;
    exp_mask   = '0;
    for (int w = 0; w < NumWays; w++) begin
      exp_mask[w] = ref_eligible(w) && (row[w].state != StI) && (w != exp_way);
    end
    if (age_amount !== RrpvBits'(exp_amount)) begin
      errors++;
      $error("row %0d: age amount %0d expected %0d", n, age_amount, exp_amount);
    end
    if (age_mask !== exp_mask) begin
      errors++;
      $error("row %0d: age mask %h expected %h", n, age_mask, exp_mask);
    end
  endtask

  // STIMULUS
  task automatic random_row(int unsigned p_invalid, int unsigned p_pend, int unsigned p_held,
                            int unsigned p_excl, int unsigned p_quota, int unsigned parts);
    for (int w = 0; w < NumWays; w++) begin
      tag_entry_t e;
      e          = '0;
      e.tag      = tag_t'($urandom);
      e.part     = part_t'($urandom_range(parts - 1));
      e.rrpv     = RrpvBits'($urandom_range(RrpvMax));
      e.disabled = ($urandom_range(99) < 3);
      e.sharers  = ($urandom_range(99) < p_held) ? 8'($urandom_range(255, 1)) : '0;
      if ($urandom_range(99) < p_invalid) e.state = StI;
      else if ($urandom_range(99) < p_pend) e.state = StP;
      else e.state = $urandom_range(1) ? StC : StD;
      row[w]  = e;
      excl[w] = ($urandom_range(99) < p_excl);
    end
    part = part_t'($urandom_range(parts - 1));
    for (int p = 0; p < NumParts; p++) begin
      quota.at_max[p]  = ($urandom_range(99) < p_quota);
      quota.protect[p] = ($urandom_range(99) < p_quota);
    end
    host_req = ($urandom_range(3) == 0);
  endtask

  // A set whose valid ways all belong to protected partitions other than the
  // requester's, some of them busy, the shape in which only a host request
  // may allocate.
  task automatic protected_row();
    random_row(0, 15, 40, 25, 0, 32);
    part = part_t'($urandom_range(NumParts - 1));
    for (int w = 0; w < NumWays; w++) begin
      if (row[w].part == part) row[w].part = part + 1'b1;
      if ($urandom_range(99) < 90) quota.protect[row[w].part] = 1'b1;
      if ($urandom_range(99) < 5) row[w].state = StI;
    end
    quota.at_max[part] = ($urandom_range(3) == 0);
    host_req = ($urandom_range(1) == 0);
  endtask

  // A host request of a partition at its maximum in a set where none of its
  // lines is usable: the other ways mix invalid ways and lines of partitions
  // over their maximum, unprotected or protected.
  task automatic at_max_row();
    random_row(10, 15, 30, 20, 30, 32);
    part = part_t'($urandom_range(NumParts - 1));
    quota.at_max[part] = 1'b1;
    for (int w = 0; w < NumWays; w++) begin
      if (row[w].part == part && $urandom_range(99) < 85) row[w].part = part + 1'b1;
      if ($urandom_range(99) < 50) quota.protect[row[w].part] = 1'b1;
    end
    quota.protect[part] = 1'b0;
    // now and then every way is busy, so even a host request finds none
    if ($urandom_range(19) == 0) excl = '1;
    host_req = ($urandom_range(9) != 0);
  endtask

  // COUNTERS
  int model_occ[NumParts];

  task automatic check_counters(int n);
    for (int p = 0; p < NumParts; p++) begin
      if (occ[p] !== occ_count_t'(model_occ[p])) begin
        errors++;
        $error("update %0d: partition %0d counter %0d expected %0d", n, p, occ[p], model_occ[p]);
      end
    end
  endtask

  initial begin
    int seed;
    errors        = 0;
    none_eligible = 0;
    for (int c = 0; c < 3; c++) chosen_by_class[c] = 0;
    // +seed=N reseeds; otherwise the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n     = 1'b0;
    inc_valid = 1'b0;
    dec_valid = 1'b0;
    inc_part  = '0;
    dec_part  = '0;
    row       = '0;
    part      = '0;
    excl      = '0;
    quota     = '0;
    host_req  = 1'b0;
    overrides = 0;
    overrides_at_max = 0;
    overrides_at_max_protected = 0;
    host_waits = 0;
    host_waits_own_busy = 0;
    victims_below_oldest = 0;
    victims_without_ageing = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // victim choice, several mixes of states, holders and quota flags
    for (int n = 0; n < Rows; n++) begin
      case (n % 7)
        6: at_max_row();
        5: protected_row();
        0: random_row(20, 10, 20, 10, 0, 4);
        1: random_row(0, 20, 50, 20, 30, 4);
        2: random_row(5, 40, 80, 40, 50, 3);
        3: random_row(0, 0, 0, 0, 0, 32);
        default: random_row($urandom_range(50), $urandom_range(50), $urandom_range(100),
                            $urandom_range(60), $urandom_range(100), $urandom_range(32, 1));
      endcase
      #1;
      check_choice(n);
    end
    $display("victims by class: rest %0d, over maximum %0d, invalid %0d; no candidate %0d",
             chosen_by_class[0], chosen_by_class[1], chosen_by_class[2], none_eligible);
    $display("host requests: %0d overrides (%0d at the maximum, %0d of them of a protected way), %0d without a victim (%0d at the maximum with only busy lines of their own)",
             overrides, overrides_at_max, overrides_at_max_protected, host_waits, host_waits_own_busy);
    $display("ageing: %0d victims below the oldest candidate, %0d victims with no ageing",
             victims_below_oldest, victims_without_ageing);
    if (chosen_by_class[0] == 0 || chosen_by_class[1] == 0 || chosen_by_class[2] == 0 || none_eligible == 0
        || overrides == 0 || overrides_at_max == 0 || overrides_at_max_protected == 0
        || overrides_at_max == overrides_at_max_protected || host_waits == 0 || host_waits_own_busy == 0
        || victims_below_oldest == 0 || victims_without_ageing == 0) begin
      errors++;
      $error("a victim class was never exercised");
    end

    // counters: random increments and decrements, never below zero
    for (int p = 0; p < NumParts; p++) model_occ[p] = 0;
    @(negedge clk);
    check_counters(0);
    for (int n = 0; n < Updates; n++) begin
      inc_valid = ($urandom_range(99) < 60);
      inc_part  = part_t'($urandom_range(7));
      dec_part  = part_t'($urandom_range(7));
      dec_valid = ($urandom_range(99) < 50) && (model_occ[dec_part] > 0);
      if (n % 97 == 0) begin
        // increment and decrement of one partition in one cycle
        inc_valid = 1'b1;
        dec_valid = (model_occ[inc_part] > 0);
        dec_part  = inc_part;
      end
      @(posedge clk);
      if (inc_valid) model_occ[inc_part]++;
      if (dec_valid) model_occ[dec_part]--;
      @(negedge clk);
      check_counters(n + 1);
    end
    inc_valid = 1'b0;
    dec_valid = 1'b0;

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "partition and replacement test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
