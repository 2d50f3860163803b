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
  way_t      hit_way;
  logic      victim_valid;
  logic      at_max;
  logic      read_hit;
  logic      line_protect;
  trk_kind_e kind;
  stash_wt_e wt;
  logic      consume;
  logic      handover;

  ia_stash_engine dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .valid_i       (valid),
    .done_i        (done),
    .part_i        (part),
    .row_i         (row),
    .hit_i         (hit),
    .hit_way_i     (hit_way),
    .victim_valid_i(victim_valid),
    .at_max_i      (at_max),
    .read_hit_i    (read_hit),
    .line_protect_i(line_protect),
    .kind_o        (kind),
    .wt_o          (wt),
    .consume_o     (consume),
    .handover_o    (handover)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int seen_kind[3];
  int seen_reason[3];
  int seen_at_max_own;
  int seen_consume;
  int seen_handover;
  int seen_kept;  // first reads that leave the line in its partition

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
    bit        exp_consume;
    bit        exp_handover;
    if (hit) exp_kind = TrkWriteHit;
    else if (victim_valid) exp_kind = TrkWriteAlloc;
    else exp_kind = TrkWriteThrough;
    exp_wt = WtNone;
    if (valid && done && exp_kind == TrkWriteThrough) begin
      exp_wt = (at_max && !model_own_any()) ? WtAtMax : WtNoWay;
    end
    // The first client read of a marked line consumes it, and the line moves
    // to the reader's partition unless that is at its maximum or the line's
    // partition is protected.
    exp_consume  = read_hit && row[hit_way].reserved;
    exp_handover = exp_consume && (row[hit_way].part != part) && !at_max && !line_protect;
    if (kind !== exp_kind || wt !== exp_wt || consume !== exp_consume
        || handover !== exp_handover) begin
      errors++;
      if (errors < 20) begin
        $error("pass %0d: kind %s reason %s consume %0b handover %0b, expected %s %s %0b %0b",
               n, kind.name(), wt.name(), consume, handover, exp_kind.name(), exp_wt.name(),
               exp_consume, exp_handover);
      end
    end
    if (exp_consume) seen_consume++;
    if (exp_handover) seen_handover++;
    if (exp_consume && !exp_handover && row[hit_way].part != part) seen_kept++;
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
      e.reserved = ($urandom_range(2) == 0);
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
    hit_way      = way_t'($urandom_range(NumWays - 1));
    victim_valid = ($urandom_range(1) == 0);
    at_max       = ($urandom_range(1) == 0);
    // a read hit is never a stash pass
    read_hit     = !valid && ($urandom_range(1) == 0);
    line_protect = ($urandom_range(3) == 0);
  endtask

  initial begin
    int seed;
    errors = 0;
    seen_at_max_own = 0;
    seen_consume = 0;
    seen_handover = 0;
    seen_kept = 0;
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
    hit_way      = '0;
    victim_valid = 1'b0;
    at_max       = 1'b0;
    read_hit     = 1'b0;
    line_protect = 1'b0;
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
    $display("first reads of stashed lines %0d, moved to the reader %0d, kept in another partition %0d",
             seen_consume, seen_handover, seen_kept);
    if (seen_kind[0] == 0 || seen_kind[1] == 0 || seen_reason[int'(WtAtMax)] == 0
        || seen_reason[int'(WtNoWay)] == 0 || seen_at_max_own == 0
        || seen_consume == 0 || seen_handover == 0 || seen_kept == 0) begin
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
