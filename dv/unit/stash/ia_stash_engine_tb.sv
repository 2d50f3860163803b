// Unit testbench of the stash decision against a model written from the stash rules.
module ia_stash_engine_tb;
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;

  localparam int unsigned Passes   = 20000;
  localparam int unsigned Watchdog = 100000;

  logic      clk;
  logic      rst_n;
  logic      valid;
  logic      done;
  part_t     part;
  tag_row_t  row;
  logic      hit;
  logic      victim_valid;
  logic      at_max;
  trk_kind_e kind;
  stash_wt_e wt;

  ia_stash_engine dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .valid_i       (valid),
    .done_i        (done),
    .part_i        (part),
    .row_i         (row),
    .hit_i         (hit),
    .victim_valid_i(victim_valid),
    .at_max_i      (at_max),
    .kind_o        (kind),
    .wt_o          (wt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int seen_kind[3];
  int seen_reason[3];
  int seen_at_max_own;

  // MODEL
  // A hit is overwritten, a miss with a victim allocates without a fill, and
  // a miss without one writes through. The reason is the maximum when the
  // partition is at it and holds no line of the set, otherwise the lack of a
  // way, and it is reported only for a stash pass that completes.
  function automatic bit model_own_any();
    for (int w = 0; w < NumWays; w++) begin
      if (row[w].part == part && row[w].state != StI && !row[w].disabled) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check(int n);
    trk_kind_e exp_kind;
    stash_wt_e exp_wt;
    if (hit) exp_kind = TrkWriteHit;
    else if (victim_valid) exp_kind = TrkWriteAlloc;
    else exp_kind = TrkWriteThrough;
    exp_wt = WtNone;
    if (valid && done && exp_kind == TrkWriteThrough) begin
      exp_wt = (at_max && !model_own_any()) ? WtAtMax : WtNoWay;
    end
    if (kind !== exp_kind || wt !== exp_wt) begin
      errors++;
      if (errors < 20) begin
        $error("pass %0d: kind %s reason %s, expected %s %s",
               n, kind.name(), wt.name(), exp_kind.name(), exp_wt.name());
      end
    end
    if (valid && done) begin
      case (exp_kind)
        TrkWriteHit:   seen_kind[0]++;
        TrkWriteAlloc: seen_kind[1]++;
        default:       seen_kind[2]++;
      endcase
      seen_reason[int'(exp_wt)]++;
      if (exp_kind == TrkWriteThrough && at_max && model_own_any()) seen_at_max_own++;
    end
  endtask

  // STIMULUS
  task automatic random_pass(int unsigned parts);
    for (int w = 0; w < NumWays; w++) begin
      tag_entry_t e;
      e          = '0;
      e.tag      = tag_t'($urandom);
      e.part     = part_t'($urandom_range(parts - 1));
      e.rrpv     = RrpvBits'($urandom_range(RrpvMax));
      e.disabled = ($urandom_range(99) < 5);
      e.sharers  = ($urandom_range(99) < 20) ? 8'($urandom_range(255, 1)) : '0;
      e.owner    = (e.sharers != '0) && ($urandom_range(3) == 0);
      case ($urandom_range(3))
        0: e.state = StI;
        1: e.state = StP;
        2: e.state = StC;
        default: e.state = StD;
      endcase
      row[w] = e;
    end
    part         = part_t'($urandom_range(parts - 1));
    valid        = ($urandom_range(9) != 0);
    done         = ($urandom_range(3) != 0);
    hit          = ($urandom_range(3) == 0);
    victim_valid = ($urandom_range(1) == 0);
    at_max       = ($urandom_range(1) == 0);
  endtask

  initial begin
    int seed;
    errors = 0;
    seen_at_max_own = 0;
    for (int k = 0; k < 3; k++) begin
      seen_kind[k]   = 0;
      seen_reason[k] = 0;
    end
    // +seed=N reseeds; otherwise the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n        = 1'b0;
    valid        = 1'b0;
    done         = 1'b0;
    part         = '0;
    row          = '0;
    hit          = 1'b0;
    victim_valid = 1'b0;
    at_max       = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int n = 0; n < Passes; n++) begin
      random_pass((n % 2 == 0) ? 32 : 3);
      @(negedge clk);
      check(n);
    end

    $display("overwrite %0d, allocate %0d, write-through %0d (at maximum %0d, no way %0d, at maximum with own lines %0d)",
             seen_kind[0], seen_kind[1], seen_kind[2], seen_reason[int'(WtAtMax)],
             seen_reason[int'(WtNoWay)], seen_at_max_own);
    if (seen_kind[0] == 0 || seen_kind[1] == 0 || seen_reason[int'(WtAtMax)] == 0
        || seen_reason[int'(WtNoWay)] == 0 || seen_at_max_own == 0) begin
      errors++;
      $error("a decision was never exercised");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "stash engine test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
