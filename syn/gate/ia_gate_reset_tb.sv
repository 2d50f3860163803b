// Gate-level check that the trial block's netlist leaves reset from unknown state with known controls.
module ia_gate_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  import ia_llc_pkg::*;
  import ia_host_pkg::HreqCredits;
  import ia_host_pkg::HwbCredits;
  import ia_host_pkg::HrspCredits;
  import ia_host_pkg::HdatCredits;

  localparam int unsigned ClockPeriod = 2778;
  localparam int unsigned SampleDelay = ClockPeriod / 4;  // after the falling edge
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CyclesAfterInit = 64;

  // The client ports accept no transfer before every slice has cleared its
  // tag array, and must accept one by SetsPerSlice/8 + 16 cycles after
  // rst_ni rises, so INIT_DONE is set by then.
  localparam int unsigned InitBound = ReducedSetsPerSlice / 8 + 16;

  // PREADY is low until the second rising edge after rst_ni rises and for
  // one cycle more, so a read set up at the release waits two cycles in its
  // access phase. Later reads of STATUS have no wait state.
  localparam int unsigned FirstReadWaits = 2;

  // HREQ, HWB, HRSP and HDAT
  localparam int unsigned InitialCredits[4] = '{HreqCredits, HwbCredits, HrspCredits, HdatCredits};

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
  // Every input is driven to a known value from time zero, idle but for the
  // first reads below, and the netlist's flops and macros start unknown.
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  assign cl_aw_valid  = '0;
  assign cl_aw        = '0;
  assign cl_w_valid   = '0;
  assign cl_w         = '0;
  assign cl_b_ready   = '1;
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
    count += $countbits({apb_pready, apb_pslverr}, 'x, 'z);
    count += $countbits(irq, 'x, 'z);
    return count;
  endfunction

  // Every valid, ready and credit output, the link level, PREADY and the
  // interrupt are low while rst_ni is low.
  function automatic int unsigned high_in_reset();
    return $countones({cl_aw_ready, cl_w_ready, cl_b_valid, cl_ar_ready, cl_r_valid,
                       mem_aw_valid, mem_w_valid, mem_b_ready, mem_ar_valid, mem_r_ready,
                       host_link_ready_out, hreq_credit, hwb_credit, hrsp_credit, hdat_credit,
                       dbi_valid, drsp_valid, ddat_valid, apb_pready, apb_pslverr, irq});
  endfunction

  task automatic show_controls(string when);
    $display("%s: aw_ready %b w_ready %b b_valid %b ar_ready %b r_valid %b", when, cl_aw_ready,
             cl_w_ready, cl_b_valid, cl_ar_ready, cl_r_valid);
    $display("%s: mem valids aw %b w %b ar %b readies b %b r %b", when, mem_aw_valid,
             mem_w_valid, mem_ar_valid, mem_b_ready, mem_r_ready);
    $display("%s: link ready %b credits %b valids %b pready %b pslverr %b irq %b", when,
             host_link_ready_out, {hreq_credit, hwb_credit, hrsp_credit, hdat_credit},
             {dbi_valid, drsp_valid, ddat_valid}, apb_pready, apb_pslverr, irq);
  endtask

  // CYCLE CHECKS
  // The controls are checked at every falling edge, for their levels while
  // rst_ni is low and for unknown bits from its release on. The credit
  // pulses of the four inbound channels are counted.
  int unsigned errors;
  int unsigned released_cycles;  // rising edges since rst_ni rose
  int unsigned reset_faults;
  int unsigned unknown_faults;
  int unsigned credit_pulses[4];
  logic        checking;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1) released_cycles++;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (!checking) continue;
      if (rst_n !== 1'b1) begin
        if (unknown_controls() != 0 || high_in_reset() != 0) begin
          if (reset_faults == 0) begin
            show_controls("in reset");
            $error("control outputs unknown or high in reset");
          end
          reset_faults++;
        end
      end else begin
        if (unknown_controls() != 0) begin
          if (unknown_faults == 0) begin
            show_controls($sformatf("cycle %0d after reset", released_cycles));
            $error("%0d control output bits unknown %0d cycles after reset", unknown_controls(),
                   released_cycles);
          end
          unknown_faults++;
        end
        credit_pulses[0] += int'(hreq_credit === 1'b1);
        credit_pulses[1] += int'(hwb_credit === 1'b1);
        credit_pulses[2] += int'(hrsp_credit === 1'b1);
        credit_pulses[3] += int'(hdat_credit === 1'b1);
      end
    end
  end

  // FIRST READS
  // Every port raises a one-beat read of line 0, a line of slice 0, as
  // rst_ni rises and holds it until ARREADY, which must come by InitBound.
  // Memory never answers, so the reads stay outstanding to the end.
  logic [NumPorts-1:0] ar_pending;
  logic [NumPorts-1:0] ar_taking;

  assign cl_ar_valid = ar_pending;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cl_ar[port]       = '0;
      cl_ar[port].id    = AxiIdWidth'(port);
      cl_ar[port].size  = 3'd5;
      cl_ar[port].burst = AxiBurstIncr;
    end
  end

  initial begin
    ar_pending = '0;
    wait (rst_n === 1'b1);
    ar_pending = '1;
    while (ar_pending != '0 && released_cycles < InitBound) begin
      #(SampleDelay);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        ar_taking[port] = ar_pending[port] && (cl_ar_ready[port] === 1'b1);
      end
      @(negedge clk);
      ar_pending &= ~ar_taking;
    end
    if (ar_pending != '0) begin
      $error("ports %b took no read by %0d cycles after reset", ar_pending, InitBound);
      errors++;
    end else begin
      $display("every port took its read by %0d cycles after reset", released_cycles);
    end
  end

  // STATUS READ
  // The init flags of STATUS, read over APB, tell when the tag array clear
  // has ended. The slices left out report with the placed one. Inputs change
  // after the falling edge, and PREADY, PRDATA and PSLVERR are sampled a
  // quarter period before the rising edge that would end the access phase.
  localparam logic [15:0] StatusAddr = 16'h0008;

  task automatic read_status(input int unsigned wait_limit, output logic [31:0] data,
                             output logic error, output logic ended);
    int unsigned waits;
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_paddr   <= StatusAddr;
    @(negedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    #(SampleDelay);
    while (apb_pready !== 1'b1 && waits < wait_limit) begin
      @(negedge clk);
      #(SampleDelay);
      waits++;
    end
    ended = (apb_pready === 1'b1);
    data  = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    @(negedge clk);
  endtask

  // SEQUENCE
  logic [31:0] status;
  logic        status_error;
  logic        read_ended;
  logic        init_done;
  int unsigned read_start;

  initial begin
    errors          = 0;
    released_cycles = 0;
    reset_faults    = 0;
    unknown_faults  = 0;
    credit_pulses   = '{default: 0};
    checking        = 1'b0;
    init_done       = 1'b0;
    apb_psel        = 1'b0;
    apb_penable     = 1'b0;
    apb_paddr       = '0;
    rst_n           = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // The first read is set up at the release and waits for PREADY. The
    // flags a read returns are those of its setup cycle.
    while (!init_done) begin
      read_start = released_cycles;
      read_status(read_start == 0 ? FirstReadWaits : 0, status, status_error, read_ended);
      if (!read_ended) begin
        $error("STATUS read set up %0d cycles after reset got no PREADY", read_start);
        errors++;
        break;
      end
      if (status_error !== 1'b0 || $isunknown(status)) begin
        $error("STATUS read gave %h with PSLVERR %b", status, status_error);
        errors++;
        break;
      end
      if (status[NumSlices-1:0] == '1) begin
        $display("init_done read %0d cycles after reset", read_start);
        init_done = 1'b1;
      end else if (read_start >= InitBound) begin
        $error("STATUS showed %b in INIT_DONE %0d cycles after reset", status[NumSlices-1:0],
               read_start);
        errors++;
        break;
      end
    end

    // Both link levels are high once init is done, so the block grants
    // every initial credit and no more while the link sends nothing.
    repeat (CyclesAfterInit) @(negedge clk);
    if (host_link_ready_out !== 1'b1) begin
      $error("host_link_ready_o is %b %0d cycles after reset", host_link_ready_out,
             released_cycles);
      errors++;
    end
    if (credit_pulses != InitialCredits) begin
      $error("credit pulses HREQ %0d HWB %0d HRSP %0d HDAT %0d, expected %0d %0d %0d %0d",
             credit_pulses[0], credit_pulses[1], credit_pulses[2], credit_pulses[3],
             InitialCredits[0], InitialCredits[1], InitialCredits[2], InitialCredits[3]);
      errors++;
    end

    errors += int'(reset_faults != 0) + int'(unknown_faults != 0);
    show_controls("end");
    if (errors == 0) begin
      $display("GATE RESET: PASS, every control output known after reset");
    end else begin
      $fatal(1, "GATE RESET: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
