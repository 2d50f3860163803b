// Gate-level check that the trial block's netlist leaves reset from unknown state with known controls.
module ia_gate_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  import ia_llc_pkg::*;

  localparam int unsigned ClockPeriod = 2778;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SyncCycles = 4;  // reset synchronizer depth plus one
  localparam int unsigned InitLimit = 2000;  // cycles allowed for the tag array clear
  localparam int unsigned CyclesAfterInit = 64;

  logic                                       clk;
  logic                                       rst_n;

  logic         [NumPorts-1:0]                cl_aw_valid;
  logic         [NumPorts-1:0]                cl_aw_ready;
  axi_ax_t      [NumPorts-1:0]                cl_aw;
  logic         [NumPorts-1:0]                cl_w_valid;
  logic         [NumPorts-1:0]                cl_w_ready;
  axi_w_t       [NumPorts-1:0]                cl_w;
  logic         [NumPorts-1:0]                cl_b_valid;
  logic         [NumPorts-1:0]                cl_b_ready;
  axi_b_t       [NumPorts-1:0]                cl_b;
  logic         [NumPorts-1:0]                cl_ar_valid;
  logic         [NumPorts-1:0]                cl_ar_ready;
  axi_ax_t      [NumPorts-1:0]                cl_ar;
  logic         [NumPorts-1:0]                cl_r_valid;
  logic         [NumPorts-1:0]                cl_r_ready;
  axi_r_t       [NumPorts-1:0]                cl_r;

  logic                                       mem_aw_valid;
  logic                                       mem_aw_ready;
  mem_ax_t                                    mem_aw;
  logic                                       mem_w_valid;
  logic                                       mem_w_ready;
  mem_w_t                                     mem_w;
  logic                                       mem_b_valid;
  logic                                       mem_b_ready;
  mem_b_t                                     mem_b;
  logic                                       mem_ar_valid;
  logic                                       mem_ar_ready;
  mem_ax_t                                    mem_ar;
  logic                                       mem_r_valid;
  logic                                       mem_r_ready;
  mem_r_t                                     mem_r;

  logic         [NumQueues-1:0][PartBits-1:0] part_table;
  slice_cfg_t                                 slice_cfg;
  quota_flags_t                               quota;
  logic                                       init_done;
  occ_count_t   [NumParts-1:0]                occ;
  logic                                       occ_approx;
  err_event_t   [SliceErrSources-1:0]         err;

  // STIMULUS
  // Every input is driven to a known idle value from time zero, and the
  // netlist's flops and macros start unknown.
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  assign cl_aw_valid  = '0;
  assign cl_aw        = '0;
  assign cl_w_valid   = '0;
  assign cl_w         = '0;
  assign cl_b_ready   = '1;
  assign cl_ar_valid  = '0;
  assign cl_ar        = '0;
  assign cl_r_ready   = '1;
  assign mem_aw_ready = 1'b1;
  assign mem_w_ready  = 1'b1;
  assign mem_b_valid  = 1'b0;
  assign mem_b        = '0;
  assign mem_ar_ready = 1'b1;
  assign mem_r_valid  = 1'b0;
  assign mem_r        = '0;
  assign part_table   = '0;
  assign slice_cfg    = '0;
  assign quota        = '0;

  // DUT
  ia_llc_pnr_top u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cl_aw_valid_i (cl_aw_valid),
    .cl_aw_ready_o (cl_aw_ready),
    .cl_aw_i       (cl_aw),
    .cl_w_valid_i  (cl_w_valid),
    .cl_w_ready_o  (cl_w_ready),
    .cl_w_i        (cl_w),
    .cl_b_valid_o  (cl_b_valid),
    .cl_b_ready_i  (cl_b_ready),
    .cl_b_o        (cl_b),
    .cl_ar_valid_i (cl_ar_valid),
    .cl_ar_ready_o (cl_ar_ready),
    .cl_ar_i       (cl_ar),
    .cl_r_valid_o  (cl_r_valid),
    .cl_r_ready_i  (cl_r_ready),
    .cl_r_o        (cl_r),
    .mem_aw_valid_o(mem_aw_valid),
    .mem_aw_ready_i(mem_aw_ready),
    .mem_aw_o      (mem_aw),
    .mem_w_valid_o (mem_w_valid),
    .mem_w_ready_i (mem_w_ready),
    .mem_w_o       (mem_w),
    .mem_b_valid_i (mem_b_valid),
    .mem_b_ready_o (mem_b_ready),
    .mem_b_i       (mem_b),
    .mem_ar_valid_o(mem_ar_valid),
    .mem_ar_ready_i(mem_ar_ready),
    .mem_ar_o      (mem_ar),
    .mem_r_valid_i (mem_r_valid),
    .mem_r_ready_o (mem_r_ready),
    .mem_r_i       (mem_r),
    .part_table_i  (part_table),
    .slice_cfg_i   (slice_cfg),
    .quota_i       (quota),
    .init_done_o   (init_done),
    .occ_o         (occ),
    .occ_approx_o  (occ_approx),
    .err_o         (err)
  );

  // CONTROL OUTPUTS
  // Valids, readies, the init flag, the occupancy counters and the error
  // event valids. Payloads may stay unknown while their valid is low.
  logic [SliceErrSources-1:0] err_valid;

  always_comb begin
    for (int unsigned source = 0; source < SliceErrSources; source++) begin
      err_valid[source] = err[source].valid;
    end
  end

  function automatic int unsigned unknown_controls();
    int unsigned count;
    count = 0;
    count += $countbits(cl_aw_ready, 'x, 'z);
    count += $countbits(cl_w_ready, 'x, 'z);
    count += $countbits(cl_b_valid, 'x, 'z);
    count += $countbits(cl_ar_ready, 'x, 'z);
    count += $countbits(cl_r_valid, 'x, 'z);
    count += $countbits(mem_aw_valid, 'x, 'z);
    count += $countbits(mem_w_valid, 'x, 'z);
    count += $countbits(mem_b_ready, 'x, 'z);
    count += $countbits(mem_ar_valid, 'x, 'z);
    count += $countbits(mem_r_ready, 'x, 'z);
    count += $countbits(init_done, 'x, 'z);
    count += $countbits(occ, 'x, 'z);
    count += $countbits(occ_approx, 'x, 'z);
    count += $countbits(err_valid, 'x, 'z);
    return count;
  endfunction

  task automatic show_controls(string when);
    $display("%s: aw_ready %b w_ready %b b_valid %b ar_ready %b r_valid %b", when, cl_aw_ready,
             cl_w_ready, cl_b_valid, cl_ar_ready, cl_r_valid);
    $display("%s: mem valids aw %b w %b ar %b readies b %b r %b init_done %b occ_approx %b",
             when, mem_aw_valid, mem_w_valid, mem_ar_valid, mem_b_ready, mem_r_ready, init_done,
             occ_approx);
    $display("%s: occ %h err valids %b", when, occ, err_valid);
  endtask

  // SEQUENCE
  int unsigned errors;
  int unsigned init_cycle;

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    if (unknown_controls() != 0) begin
      show_controls("in reset");
      $error("%0d control output bits unknown in reset", unknown_controls());
      errors++;
    end

    rst_n = 1'b1;
    repeat (SyncCycles) @(negedge clk);

    init_cycle = 0;
    while (init_cycle < InitLimit + CyclesAfterInit) begin
      if (unknown_controls() != 0) begin
        show_controls($sformatf("cycle %0d after reset", init_cycle + SyncCycles));
        $error("%0d control output bits unknown %0d cycles after reset", unknown_controls(),
               init_cycle + SyncCycles);
        errors++;
        break;
      end
      if (init_done === 1'b1 && init_cycle < InitLimit) begin
        $display("init_done rose %0d cycles after reset", init_cycle + SyncCycles);
        init_cycle = InitLimit;
      end
      init_cycle++;
      @(negedge clk);
    end

    if (init_done !== 1'b1) begin
      $error("init_done is %b at the end of the run", init_done);
      errors++;
    end
    show_controls("end");
    if (errors == 0) begin
      $display("GATE RESET: PASS, every control output known after reset");
    end else begin
      $fatal(1, "GATE RESET: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
