// Random push, pop, clear and reset traffic on FIFOs of several depths, checked against a queue.
module ia_fifo_check #(
  parameter int unsigned Depth  = 4,
  parameter int unsigned Cycles = 20000
) (
  input  logic clk_i,
  output int   errors_o,
  output logic done_o
);

  typedef logic [15:0] item_t;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                 rst_n;
  logic                 clear;
  logic                 in_valid;
  logic                 in_ready;
  item_t                in_data;
  logic                 out_valid;
  logic                 out_ready;
  item_t                out_data;
  logic [CountBits-1:0] count;

  ia_fifo #(
    .Depth(Depth),
    .T    (item_t)
  ) dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .clear_i    (clear),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data),
    .count_o    (count)
  );

  item_t       model[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned resets;

  function automatic void fail(string what);
    errors_o++;
    if (errors_o <= 10) $error("depth %0d, %0t: %s", Depth, $time, what);
  endfunction

  // OUTPUT CHECK
  // Every output is a function of the stored state, so it is compared in the
  // middle of the cycle, after the inputs have changed.
  function automatic void check_outputs();
    if (out_valid !== (model.size() != 0)) begin
      fail($sformatf("out_valid %b with %0d items", out_valid, model.size()));
    end
    if (in_ready !== (model.size() < Depth)) begin
      fail($sformatf("in_ready %b with %0d items", in_ready, model.size()));
    end
    if (count !== CountBits'(model.size())) begin
      fail($sformatf("count %0d with %0d items", count, model.size()));
    end
    if (model.size() != 0 && out_data !== model[0]) begin
      fail($sformatf("out_data %h, expected %h", out_data, model[0]));
    end
  endfunction

  // STIMULUS
  // Phases lean towards filling, draining or neither, so both the full and
  // the empty boundary are crossed many times.
  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    errors_o    = 0;
    done_o      = 1'b0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    resets      = 0;
    rst_n       = 1'b0;
    clear       = 1'b0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    in_data     = '0;
    repeat (3) @(negedge clk_i);
    #1;
    check_outputs();
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 200 == 0) begin
        case ($urandom_range(2))
          0: begin
            push_percent = 90;
            pop_percent  = 25;
          end
          1: begin
            push_percent = 25;
            pop_percent  = 90;
          end
          default: begin
            push_percent = 60;
            pop_percent  = 60;
          end
        endcase
      end

      @(negedge clk_i);
      in_valid  = ($urandom_range(99) < push_percent);
      out_ready = ($urandom_range(99) < pop_percent);
      in_data   = item_t'($urandom());
      clear     = ($urandom_range(499) == 0);

      // asynchronous reset in the middle of traffic
      if ($urandom_range(2999) == 0) begin
        rst_n = 1'b0;
        model.delete();
        resets++;
        #1;
        check_outputs();
        @(negedge clk_i);
        rst_n = 1'b1;
      end

      #1;
      check_outputs();
      if (model.size() == Depth) full_cycles++;

      @(posedge clk_i);
      if (clear) begin
        model.delete();
      end else begin
        logic push;
        logic pop;
        push = in_valid && model.size() < Depth;
        pop  = out_ready && model.size() != 0;
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    if (pushes < Cycles / 8) fail($sformatf("only %0d pushes", pushes));
    if (full_cycles == 0) fail("never full");
    $display("depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d resets, %0d errors", Depth,
             pushes, pops, full_cycles, resets, errors_o);
    done_o = 1'b1;
  end

endmodule

module ia_fifo_tb;

  localparam int unsigned NumChecks = 6;
  localparam int unsigned Watchdog  = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int   errors[NumChecks];
  logic done  [NumChecks];

  ia_fifo_check #(.Depth(1)) u_depth1 (.clk_i(clk), .errors_o(errors[0]), .done_o(done[0]));
  ia_fifo_check #(.Depth(2)) u_depth2 (.clk_i(clk), .errors_o(errors[1]), .done_o(done[1]));
  ia_fifo_check #(.Depth(3)) u_depth3 (.clk_i(clk), .errors_o(errors[2]), .done_o(done[2]));
  ia_fifo_check #(.Depth(4)) u_depth4 (.clk_i(clk), .errors_o(errors[3]), .done_o(done[3]));
  ia_fifo_check #(.Depth(5)) u_depth5 (.clk_i(clk), .errors_o(errors[4]), .done_o(done[4]));
  ia_fifo_check #(.Depth(8)) u_depth8 (.clk_i(clk), .errors_o(errors[5]), .done_o(done[5]));

  initial begin
    int total;
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5]);
    total = 0;
    for (int unsigned check = 0; check < NumChecks; check++) total += errors[check];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "fifo test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
