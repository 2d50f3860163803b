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

  logic                                       host_link_ready_out;
  logic                                       hreq_credit;
  logic                                       hwb_credit;
  logic                                       hrsp_credit;
  logic                                       hdat_credit;
  logic                                       dbi_valid;
  ia_host_pkg::dbi_msg_t                      dbi;
  logic                                       drsp_valid;
  ia_host_pkg::drsp_msg_t                     drsp;
  logic                                       ddat_valid;
  ia_host_pkg::ddat_msg_t                     ddat;

  logic                                       apb_psel;
  logic                                       apb_penable;
  logic         [15:0]                        apb_paddr;
  logic                                       apb_pready;
  logic         [31:0]                        apb_prdata;
  logic                                       apb_pslverr;
  logic                                       irq;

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
    .host_link_ready_i(1'b1),
    .host_link_ready_o(host_link_ready_out),
    .hreq_valid_i  (1'b0),
    .hreq_i        ('0),
    .hreq_credit_o (hreq_credit),
    .hwb_valid_i   (1'b0),
    .hwb_i         ('0),
    .hwb_credit_o  (hwb_credit),
    .hrsp_valid_i  (1'b0),
    .hrsp_i        ('0),
    .hrsp_credit_o (hrsp_credit),
    .hdat_valid_i  (1'b0),
    .hdat_i        ('0),
    .hdat_credit_o (hdat_credit),
    .dbi_valid_o   (dbi_valid),
    .dbi_o         (dbi),
    .dbi_credit_i  (1'b0),
    .drsp_valid_o  (drsp_valid),
    .drsp_o        (drsp),
    .drsp_credit_i (1'b0),
    .ddat_valid_o  (ddat_valid),
    .ddat_o        (ddat),
    .ddat_credit_i (1'b0),
    .apb_psel_i    (apb_psel),
    .apb_penable_i (apb_penable),
    .apb_pwrite_i  (1'b0),
    .apb_paddr_i   (apb_paddr),
    .apb_pwdata_i  ('0),
    .apb_pstrb_i   ('0),
    .apb_pprot_i   ('0),
    .apb_pready_o  (apb_pready),
    .apb_prdata_o  (apb_prdata),
    .apb_pslverr_o (apb_pslverr),
    .irq_o         (irq)
  );

  // CONTROL OUTPUTS
  // Valids, readies, credits, the link level, the APB handshake and the
  // interrupt. Payloads may stay unknown while their valid is low.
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
    count += $countbits(host_link_ready_out, 'x, 'z);
    count += $countbits({hreq_credit, hwb_credit, hrsp_credit, hdat_credit}, 'x, 'z);
    count += $countbits({dbi_valid, drsp_valid, ddat_valid}, 'x, 'z);
    count += $countbits(apb_pready, 'x, 'z);
    count += $countbits(irq, 'x, 'z);
    return count;
  endfunction

  task automatic show_controls(string when);
    $display("%s: aw_ready %b w_ready %b b_valid %b ar_ready %b r_valid %b", when, cl_aw_ready,
             cl_w_ready, cl_b_valid, cl_ar_ready, cl_r_valid);
    $display("%s: mem valids aw %b w %b ar %b readies b %b r %b", when, mem_aw_valid,
             mem_w_valid, mem_ar_valid, mem_b_ready, mem_r_ready);
    $display("%s: link ready %b credits %b valids %b pready %b irq %b", when, host_link_ready_out,
             {hreq_credit, hwb_credit, hrsp_credit, hdat_credit}, {dbi_valid, drsp_valid, ddat_valid},
             apb_pready, irq);
  endtask

  // STATUS READ
  // The init flags of STATUS, read over APB, tell when the tag array clear
  // has ended. The slices left out report with the placed one.
  localparam logic [15:0] StatusAddr = 16'h0008;

  task automatic read_status(output logic [31:0] data, output logic error);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_paddr   <= StatusAddr;
    @(negedge clk);
    apb_penable <= 1'b1;
    do @(negedge clk); while (apb_pready !== 1'b1);
    data  = apb_prdata;
    error = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    @(negedge clk);
  endtask

  // SEQUENCE
  int unsigned errors;
  int unsigned cycle;
  logic [31:0] status;
  logic        status_error;
  logic        init_done;

  initial begin
    errors      = 0;
    init_done   = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_paddr   = '0;
    rst_n       = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    if (unknown_controls() != 0) begin
      show_controls("in reset");
      $error("%0d control output bits unknown in reset", unknown_controls());
      errors++;
    end

    rst_n = 1'b1;
    repeat (SyncCycles) @(negedge clk);

    // Each STATUS read takes three cycles, and the controls are checked
    // after every read.
    cycle = SyncCycles;
    while (cycle < InitLimit + CyclesAfterInit) begin
      if (unknown_controls() != 0) begin
        show_controls($sformatf("cycle %0d after reset", cycle));
        $error("%0d control output bits unknown %0d cycles after reset", unknown_controls(),
               cycle);
        errors++;
        break;
      end
      if (!init_done) begin
        read_status(status, status_error);
        cycle += 3;
        if (status_error !== 1'b0 || $isunknown(status[NumSlices-1:0])) begin
          $error("STATUS read gave %h with PSLVERR %b", status, status_error);
          errors++;
          break;
        end
        if (status[NumSlices-1:0] == '1) begin
          $display("init_done read %0d cycles after reset", cycle);
          init_done = 1'b1;
          cycle = InitLimit;
        end
      end else begin
        @(negedge clk);
        cycle++;
      end
    end

    if (!init_done) begin
      $error("STATUS never showed every slice's init done");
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
