// Testbench of the client front end with eight AXI clients and four behavioural slices.
module ia_fe_tb;

  import ia_llc_pkg::*;
  import fe_tb_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;
  localparam int     PhaseCycleLimit = 400_000;
  localparam int     RandomPhases = 12;
  localparam int     ResetPhases = 3;

  logic clk;
  logic rst_n;
  logic init_done;
  logic [NumQueues-1:0][PartBits-1:0] part_table;

  logic       [NumPorts-1:0]               aw_valid;
  logic       [NumPorts-1:0]               aw_ready;
  axi_ax_t    [NumPorts-1:0]               aw;
  logic       [NumPorts-1:0]               w_valid;
  logic       [NumPorts-1:0]               w_ready;
  axi_w_t     [NumPorts-1:0]               w;
  logic       [NumPorts-1:0]               b_valid;
  logic       [NumPorts-1:0]               b_ready;
  axi_b_t     [NumPorts-1:0]               b;
  logic       [NumPorts-1:0]               ar_valid;
  logic       [NumPorts-1:0]               ar_ready;
  axi_ax_t    [NumPorts-1:0]               ar;
  logic       [NumPorts-1:0]               r_valid;
  logic       [NumPorts-1:0]               r_ready;
  axi_r_t     [NumPorts-1:0]               r;

  logic       [NumSlices-1:0]              req_valid;
  logic       [NumSlices-1:0]              req_ready;
  slice_req_t [NumSlices-1:0]              req;
  logic       [NumSlices-1:0][WdLanes-1:0] wd_valid;
  logic       [NumSlices-1:0][WdLanes-1:0] wd_ready;
  wd_beat_t   [NumSlices-1:0][WdLanes-1:0] wd;
  pool_idx_t  [NumSlices-1:0][WdLanes-1:0] wd_entry;
  logic       [NumSlices-1:0]              rsp_valid;
  logic       [NumSlices-1:0]              rsp_ready;
  slice_rsp_t [NumSlices-1:0]              rsp;
  logic       [NumSlices-1:0]              ack_valid;
  logic       [NumSlices-1:0]              ack_ready;
  slice_ack_t [NumSlices-1:0]              ack;
  err_event_t                              fe_err;

  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DESIGN
  ia_fe #(
    .SetsPerSlice(ReducedSetsPerSlice),
    .PaWidth     (ReducedPaWidth)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .init_done_i   (init_done),
    .part_table_i  (part_table),
    .cl_aw_valid_i (aw_valid),
    .cl_aw_ready_o (aw_ready),
    .cl_aw_i       (aw),
    .cl_w_valid_i  (w_valid),
    .cl_w_ready_o  (w_ready),
    .cl_w_i        (w),
    .cl_b_valid_o  (b_valid),
    .cl_b_ready_i  (b_ready),
    .cl_b_o        (b),
    .cl_ar_valid_i (ar_valid),
    .cl_ar_ready_o (ar_ready),
    .cl_ar_i       (ar),
    .cl_r_valid_o  (r_valid),
    .cl_r_ready_i  (r_ready),
    .cl_r_o        (r),
    .sl_req_valid_o(req_valid),
    .sl_req_ready_i(req_ready),
    .sl_req_o      (req),
    .sl_wd_valid_o (wd_valid),
    .sl_wd_ready_i (wd_ready),
    .sl_wd_o       (wd),
    .sl_wd_entry_i (wd_entry),
    .sl_rsp_valid_i(rsp_valid),
    .sl_rsp_ready_o(rsp_ready),
    .sl_rsp_i      (rsp),
    .sl_ack_valid_i(ack_valid),
    .sl_ack_ready_o(ack_ready),
    .sl_ack_i      (ack),
    .err_o         (fe_err)
  );

  // SLICES
  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
    fe_slice_model #(
      .SliceId(slice)
    ) u_slice (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid[slice]),
      .req_ready_o(req_ready[slice]),
      .req_i      (req[slice]),
      .wd_valid_i (wd_valid[slice]),
      .wd_ready_o (wd_ready[slice]),
      .wd_i       (wd[slice]),
      .wd_entry_o (wd_entry[slice]),
      .rsp_valid_o(rsp_valid[slice]),
      .rsp_ready_i(rsp_ready[slice]),
      .rsp_o      (rsp[slice]),
      .ack_valid_o(ack_valid[slice]),
      .ack_ready_i(ack_ready[slice]),
      .ack_o      (ack[slice])
    );
  end

  // CLIENTS
  for (genvar port = 0; port < NumPorts; port++) begin : gen_client
    fe_client #(
      .PortId(port)
    ) u_client (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .aw_valid_o(aw_valid[port]),
      .aw_ready_i(aw_ready[port]),
      .aw_o      (aw[port]),
      .w_valid_o (w_valid[port]),
      .w_ready_i (w_ready[port]),
      .w_o       (w[port]),
      .b_valid_i (b_valid[port]),
      .b_ready_o (b_ready[port]),
      .b_i       (b[port]),
      .ar_valid_o(ar_valid[port]),
      .ar_ready_i(ar_ready[port]),
      .ar_o      (ar[port]),
      .r_valid_i (r_valid[port]),
      .r_ready_o (r_ready[port]),
      .r_i       (r[port])
    );
  end

  // PROTOCOL MONITORS
  // No ready while the slices initialize; valid and payload hold until taken.
  axi_ax_t [NumPorts-1:0] ar_last;
  axi_r_t  [NumPorts-1:0] r_last;
  logic    [NumPorts-1:0] r_stalled;
  always @(posedge clk) begin
    if ((!rst_n || !init_done) && ((aw_ready | w_ready | ar_ready) != '0)) begin
      tb_error("a client ready is high in reset or before initialization is done");
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (rst_n && r_stalled[port] && (!r_valid[port] || r[port] != r_last[port])) begin
        tb_error($sformatf("port %0d: R dropped or changed while stalled", port));
      end
      r_stalled[port] <= rst_n && r_valid[port] && !r_ready[port];
      r_last[port]    <= r[port];
    end
  end

  // REORDER-BUFFER ERRORS
  // A line just written into a port's buffer gets a flipped bit half a cycle
  // later, before any read of it. Single flips must be corrected; a double
  // flip in one word must poison exactly the beats read from that half.
  int unsigned double_pending;
  for (genvar port = 0; port < NumPorts; port++) begin : gen_inject
    for (genvar bank = 0; bank < 4; bank++) begin : gen_bank
      bit          written;
      int unsigned written_slot;
      always @(posedge clk) begin
        written      <= rst_n && u_dut.gen_port[port].u_port.u_rd.rsp_take &&
                        u_dut.gen_port[port].u_port.u_rd.rsp_slot[0] == bank[0];
        written_slot <= int'(u_dut.gen_port[port].u_port.u_rd.rsp_slot);
      end
      always @(negedge clk) begin
        if (written) begin
          int unsigned slot;
          int unsigned half;
          int unsigned word;
          slot = written_slot;
          half = bank / 2;
          if (port == 0 && bank % 2 == slot % 2 && double_pending == 1 && half == 1) begin
            word = $urandom_range(3);
            u_dut.gen_port[port].u_port.u_rd.u_rob.gen_bank[bank].u_ram.backdoor_flip(slot / 2,
                                                                                     word * 64 + 3);
            u_dut.gen_port[port].u_port.u_rd.u_rob.gen_bank[bank].u_ram.backdoor_flip(slot / 2,
                                                                                     word * 64 + 41);
            rob_double_line  = slot_line[port][slot];
            rob_double_half  = 1;
            rob_double_armed = 1'b1;
            double_pending   = 0;
            rob_doubles++;
          end else if ($urandom_range(99) < rob_single_pct) begin
            u_dut.gen_port[port].u_port.u_rd.u_rob.gen_bank[bank].u_ram.backdoor_flip(slot / 2,
                                                                   $urandom_range(288));
            rob_singles++;
          end
        end
      end
    end
  end

  // cycles in which port 0 holds every read slot, and its most queued bursts
  int slots_full_cycles;
  int queued_max;
  always @(posedge clk) begin
    if (rst_n && u_dut.gen_port[0].u_port.u_rd.slots_full) slots_full_cycles++;
    if (rst_n && int'(u_dut.gen_port[0].u_port.u_rd.bq_count) +
                     int'(u_dut.gen_port[0].u_port.u_rd.head_count) > queued_max) begin
      queued_max = int'(u_dut.gen_port[0].u_port.u_rd.bq_count) +
                   int'(u_dut.gen_port[0].u_port.u_rd.head_count);
    end
  end

  // buffer error events, as logged and as the ports raised them
  int err_corrected_events;
  int err_uncorrected_events;
  int port_corrected_events;
  always @(posedge clk) begin
    if (rst_n) port_corrected_events += $countones(u_dut.err_corrected);
    if (rst_n && fe_err.valid) begin
      if (fe_err.kind == ErrBufCorr) err_corrected_events++;
      else if (fe_err.kind == ErrBufUncorr) err_uncorrected_events++;
      else tb_error($sformatf("buffer error event of kind %0d", fe_err.kind));
    end
  end

  // cycles in which both lanes of one slice take a beat, and the span of line ends
  int     both_lanes;
  int     lines_moved;
  longint first_line_cycle;
  longint last_line_cycle;
  always @(posedge clk) begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      if ((wd_valid[slice] & wd_ready[slice]) == '1) both_lanes++;
      for (int lane = 0; lane < WdLanes; lane++) begin
        if (wd_valid[slice][lane] && wd_ready[slice][lane] && wd[slice][lane].last) begin
          if (lines_moved == 0) first_line_cycle = cycle;
          last_line_cycle = cycle;
          lines_moved++;
        end
      end
    end
  end

  // MEASUREMENT
  longint ar_cycle;
  longint first_r_cycle;
  bit     wait_first_r;
  longint beats_seen;
  longint first_beat_cycle;
  longint last_beat_cycle;

  always @(posedge clk) begin
    if (ar_valid[0] && ar_ready[0] && !wait_first_r) begin
      ar_cycle     <= cycle;
      wait_first_r <= 1'b1;
    end
    if (wait_first_r && r_valid[0] && first_r_cycle < 0) first_r_cycle <= cycle;
    if (r_valid[0] && r_ready[0]) begin
      if (beats_seen == 0) first_beat_cycle <= cycle;
      last_beat_cycle <= cycle;
      beats_seen      <= beats_seen + 1;
    end
  end

  // PHASES
  function automatic bit all_idle();
    for (int port = 0; port < NumPorts; port++) begin
      if (!client_idle[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic quiet_settings();
    for (int port = 0; port < NumPorts; port++) begin
      cfg_reads[port]       = 0;
      cfg_writes[port]      = 0;
      cfg_kind[port]        = 0;
      cfg_ids[port]         = 4;
      cfg_max_len[port]     = 255;
      cfg_r_ready_pct[port] = 100;
      cfg_b_ready_pct[port] = 100;
      cfg_issue_pct[port]   = 100;
      cfg_user[port]        = AxiUserWidth'(1 << UserDirectBit) | AxiUserWidth'(port);
      expected_part[port]   = part_t'(port);
      stash_on[port]        = 1'b0;
    end
  endtask

  task automatic run_phase(string name);
    int waited;
    phase++;
    repeat (3) @(posedge clk);
    waited = 0;
    while (!all_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > PhaseCycleLimit) $fatal(1, "phase %s did not drain in %0d cycles", name, waited);
    end
    repeat (60) @(posedge clk);
    if (!all_idle()) $fatal(1, "phase %s: traffic after drain", name);
    $display("phase %s done after %0d cycles, errors %0d", name, waited, errors);
  endtask

  task automatic random_user(int port);
    logic [AxiUserWidth-1:0] user;
    if ($urandom_range(1) == 1) begin
      user = AxiUserWidth'(1 << UserDirectBit) | AxiUserWidth'($urandom_range(NumParts - 1));
      expected_part[port] = part_t'(user[PartBits-1:0]);
    end else begin
      user = AxiUserWidth'($urandom_range(NumQueues - 1));
      expected_part[port] = part_table[user[QueueBits-1:0]];
    end
    if ($urandom_range(1) == 1) user[UserStashBit] = 1'b1;
    stash_on[port]  = user[UserStashBit];
    cfg_user[port] = user;
  endtask

  task automatic random_settings(int round);
    quiet_settings();
    fixed_timing     = 1'b0;
    rsp_order_random = 1;
    rsp_delay_min    = 1;
    rsp_delay_max    = (round % 3 == 0) ? 60 : 20;
    req_ready_pct    = (round % 4 == 1) ? 40 : 85;
    wd_ready_pct     = (round % 4 == 2) ? 40 : 85;
    poison_per_mille = (round % 2 == 0) ? 40 : 0;
    poison_salt      = poison_salt * 31 + round;
    rob_single_pct   = 10;
    for (int port = 0; port < NumPorts; port++) begin
      random_user(port);
      if (port < NumStashPorts && round % 3 == 1) begin
        cfg_user[port][UserStashBit] = 1'b1;
        stash_on[port] = 1'b1;
      end
      cfg_reads[port]       = $urandom_range(40, 10);
      cfg_writes[port]      = $urandom_range(40, 10);
      cfg_kind[port]        = (port < NumStashPorts && round % 3 == 1) ? 1 :
                              (port == NumPorts - 1 && round % 2 == 0) ? 4 : 0;
      cfg_ids[port]         = $urandom_range(6, 1);
      cfg_max_len[port]     = (round % 4 == 3) ? 255 : 63;
      cfg_r_ready_pct[port] = (round % 2 == 1) ? 100 : $urandom_range(100, 30);
      cfg_b_ready_pct[port] = $urandom_range(100, 30);
      cfg_issue_pct[port]   = $urandom_range(100, 40);
    end
  endtask

  // Reset in mid-traffic, then a read and a write waiting at the first cycle
  // the ports may take them.
  longint init_rise_cycle;
  longint first_ar_cycle;
  longint first_aw_cycle;
  always @(posedge clk) begin
    if (ar_valid[0] && ar_ready[0] && first_ar_cycle < 0) first_ar_cycle <= cycle;
    if (aw_valid[1] && aw_ready[1] && first_aw_cycle < 0) first_aw_cycle <= cycle;
  end

  task automatic reset_phase(int round);
    random_settings(round);
    phase++;
    repeat ($urandom_range(900, 150)) @(posedge clk);
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    repeat (3) @(posedge clk);
    // readies must stay low in reset even with init_done high
    @(negedge clk);
    init_done = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    init_done = 1'b0;
    quiet_settings();
    cfg_reads[0]  = 1;
    cfg_kind[0]   = 3;
    cfg_writes[1] = 1;
    cfg_kind[1]   = 3;
    phase++;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (12) @(posedge clk);
    @(negedge clk);
    first_ar_cycle  = -1;
    first_aw_cycle  = -1;
    init_done       = 1'b1;
    init_rise_cycle = cycle;
    run_phase($sformatf("reset-%0d", round));
    if (first_ar_cycle != init_rise_cycle || first_aw_cycle != init_rise_cycle) begin
      tb_error($sformatf("after reset: AR taken in cycle %0d, AW in %0d, ready from %0d",
                         first_ar_cycle, first_aw_cycle, init_rise_cycle));
    end
    random_settings(round + 1);
    run_phase($sformatf("after-reset-%0d", round));
  endtask

  int latency_min;
  int latency_max;
  real throughput_long;
  real throughput_line;
  real aggregate_rate;
  int  lines_before;
  int  full_before;
  longint aggregate_start;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    cycle            = 0;
    errors           = 0;
    phase            = 0;
    wait_first_r     = 1'b0;
    first_r_cycle    = -1;
    beats_seen       = 0;
    poison_salt      = seed;
    poison_per_mille = 0;
    fixed_timing     = 1'b1;
    rsp_delay_min    = 2;
    rsp_delay_max    = 30;
    req_ready_pct    = 100;
    wd_ready_pct     = 100;
    rsp_order_random = 0;
    rob_single_pct   = 0;
    rob_double_armed = 1'b0;
    double_pending   = 0;
    rob_singles      = 0;
    rob_doubles      = 0;
    for (int queue = 0; queue < NumQueues; queue++) part_table[queue] = part_t'($urandom);
    quiet_settings();

    rst_n     = 1'b0;
    init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    init_done = 1'b1;
    repeat (5) @(posedge clk);

    // LATENCY: one line, idle system, slice answers in cycle 8
    latency_min = 1000;
    latency_max = 0;
    for (int trial = 0; trial < 4; trial++) begin
      int latency;
      quiet_settings();
      cfg_reads[0] = 1;
      cfg_kind[0]  = 3;
      wait_first_r  = 1'b0;
      first_r_cycle = -1;
      run_phase("latency");
      latency = int'(first_r_cycle - ar_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    $display("MEASURED read hit latency AR handshake to first RVALID: %0d cycles (min) %0d (max)",
             latency_min, latency_max);
    if (latency_max > 10) tb_error($sformatf("read hit latency %0d above 10 cycles", latency_max));

    // THROUGHPUT: one port, R always ready
    quiet_settings();
    cfg_reads[0] = 48;
    cfg_kind[0]  = 2;
    beats_seen   = 0;
    run_phase("long-reads");
    throughput_long = real'(beats_seen) / real'(last_beat_cycle - first_beat_cycle + 1);
    quiet_settings();
    cfg_reads[0] = 400;
    cfg_kind[0]  = 3;
    cfg_ids[0]   = 8;
    beats_seen   = 0;
    run_phase("line-reads");
    throughput_line = real'(beats_seen) / real'(last_beat_cycle - first_beat_cycle + 1);
    // AGGREGATE: all ports, one-line reads, slices take one request per cycle
    quiet_settings();
    for (int port = 0; port < NumPorts; port++) begin
      cfg_reads[port] = 300;
      cfg_kind[port]  = 3;
      cfg_ids[port]   = 8;
    end
    lines_before    = read_lines;
    aggregate_start = cycle;
    run_phase("all-ports");
    // the drain check adds 60 idle cycles after the last beat
    aggregate_rate = real'(read_lines - lines_before) / real'(cycle - aggregate_start - 60);
    $display("MEASURED one-port read throughput: %0.3f beats/cycle (8-line bursts), %0.3f beats/cycle (1-line bursts)",
             throughput_long, throughput_line);
    $display("MEASURED eight-port read throughput with ideal slices: %0.2f lines/cycle",
             aggregate_rate);

    // STASH PORTS: full lines from ports 0 and 1 only; both lanes of a slice must move together
    quiet_settings();
    for (int port = 0; port < NumStashPorts; port++) begin
      cfg_writes[port] = 200;
      cfg_kind[port]   = 1;
      cfg_ids[port]    = 4;
      cfg_user[port][UserStashBit] = 1'b1;
      stash_on[port]   = 1'b1;
    end
    both_lanes   = 0;
    lines_moved  = 0;
    lines_before = stash_lines;
    run_phase("stash");
    $display("MEASURED stash lines from ports 0 and 1: %0.3f lines/cycle (%0d lines, %0d stashes), %0d cycles with both lanes of a slice moving",
             real'(lines_moved - 1) / real'(last_line_cycle - first_line_cycle), lines_moved,
             stash_lines - lines_before, both_lanes);
    if (both_lanes == 0) tb_error("ports 0 and 1 never moved beats into one slice in the same cycle");

    // BURST QUEUE: port 0 fills its read burst queue while R drains slowly,
    // first with one ID and then with all 256, mixed with every burst kind
    for (int pass = 0; pass < 3; pass++) begin
      quiet_settings();
      fixed_timing        = 1'b0;
      rsp_order_random    = 1;
      rsp_delay_min       = 1;
      rsp_delay_max       = 40;
      cfg_reads[0]        = 300;
      cfg_kind[0]         = (pass == 2) ? 0 : 3;
      cfg_ids[0]          = (pass == 0) ? 1 : 1 << AxiIdWidth;
      cfg_r_ready_pct[0]  = 10;
      slots_full_cycles   = 0;
      queued_max          = 0;
      run_phase($sformatf("burst-queue-%0d", pass));
      $display("MEASURED port 0 with %0d IDs: every read slot taken in %0d cycles, %0d bursts queued at most",
               cfg_ids[0], slots_full_cycles, queued_max);
      if (slots_full_cycles == 0) tb_error("port 0 never took every read slot");
      if (pass < 2 && queued_max < ia_fe_pkg::ReadSlots) begin
        tb_error($sformatf("port 0 queued only %0d one-line bursts", queued_max));
      end
    end
    fixed_timing     = 1'b1;
    rsp_order_random = 0;
    rsp_delay_min    = 2;
    rsp_delay_max    = 30;

    // WRITE STREAM: one port alone writes full single-line bursts, which must
    // leave at the W channel's rate of one line every two cycles
    for (int pass = 0; pass < 2; pass++) begin
      int  port;
      real rate;
      port = (pass == 0) ? NumStashPorts : NumPorts - 1;
      quiet_settings();
      cfg_writes[port] = 300;
      cfg_kind[port]   = 3;
      cfg_ids[port]    = 8;
      lines_moved      = 0;
      run_phase($sformatf("write-stream-%0d", port));
      rate = real'(lines_moved - 1) / real'(last_line_cycle - first_line_cycle);
      $display("MEASURED port %0d full-line write stream: %0.3f lines/cycle (%0d lines)", port,
               rate, lines_moved);
      if (rate < 0.49) tb_error($sformatf("port %0d writes %0.3f lines/cycle", port, rate));
    end

    // WRAP REVISITS: every port writes WRAP bursts that come back to their
    // first line, under a slow and reordering slice model
    random_settings(2);
    for (int port = 0; port < NumPorts; port++) begin
      cfg_reads[port]  = 10;
      cfg_writes[port] = 60;
      cfg_kind[port]   = 4;
    end
    lines_before = revisit_beats;
    full_before  = revisit_full;
    run_phase("wrap-revisit");
    $display("MEASURED wrap revisits: %0d beats merged into a half their line had written, %0d of their lines full",
             revisit_beats - lines_before, revisit_full - full_before);
    if (revisit_beats == lines_before) tb_error("no WRAP burst came back to its first half");
    if (revisit_full == full_before) tb_error("no full line came back to its first half");

    // REORDER-BUFFER DOUBLE ERRORS: one read at a time on port 0
    for (int trial = 0; trial < 6; trial++) begin
      quiet_settings();
      cfg_reads[0]   = 1;
      cfg_kind[0]    = 3;
      double_pending = 1;
      run_phase("rob-double");
      if (rob_double_armed || double_pending != 0) begin
        tb_error("injected double error was not reported as SLVERR");
        rob_double_armed = 1'b0;
      end
    end

    // RANDOM TRAFFIC
    for (int round = 0; round < RandomPhases; round++) begin
      random_settings(round);
      run_phase($sformatf("random-%0d", round));
    end

    // RESET IN MID-TRAFFIC
    for (int round = 0; round < ResetPhases; round++) reset_phase(round);

    // RESULTS
    begin
      int beats;
      int bursts_r;
      int bursts_w;
      int slverr;
      beats = 0;
      bursts_r = 0;
      bursts_w = 0;
      slverr = 0;
      for (int port = 0; port < NumPorts; port++) begin
        beats    += port_beats(port);
        bursts_r += port_reads(port);
        bursts_w += port_writes(port);
        slverr   += port_slverr(port);
      end
      $display("checked %0d R beats (%0d SLVERR) in %0d read bursts, %0d write bursts, %0d write lines, %0d stash lines",
               beats, slverr, bursts_r, bursts_w, write_lines, stash_lines);
      if (stash_lines == 0) tb_error("no stash line was seen");
      if (slverr == 0) tb_error("no poisoned beat was seen");
      $display("reorder buffer: %0d single-bit flips, %0d double-bit flips injected", rob_singles,
               rob_doubles);
      if (rob_singles == 0 || rob_doubles != 6) tb_error("reorder-buffer injection did not happen");
      $display("buffer error events: %0d corrected, %0d uncorrectable", err_corrected_events,
               err_uncorrected_events);
      if (err_corrected_events == 0) tb_error("no corrected buffer error was logged");
      $display("MEASURED corrected buffer errors: %0d raised by the ports, %0d logged",
               port_corrected_events, err_corrected_events);
      if (err_corrected_events > port_corrected_events) tb_error("more corrected errors logged than raised");
      if (err_uncorrected_events != rob_doubles) begin
        tb_error($sformatf("%0d uncorrectable buffer errors logged for %0d double flips",
                           err_uncorrected_events, rob_doubles));
      end
      $display("wrap revisits merged: %0d", revisit_beats);
      $display("WRAP bursts of several lines back on their first line: %0d", split_wraps);
      if (split_wraps == 0) tb_error("no WRAP burst of several lines came back to its first line");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // client result readers, one branch per port because generate indices must be constant
  function automatic int port_beats(int port);
    case (port)
      0: return gen_client[0].u_client.beats_checked;
      1: return gen_client[1].u_client.beats_checked;
      2: return gen_client[2].u_client.beats_checked;
      3: return gen_client[3].u_client.beats_checked;
      4: return gen_client[4].u_client.beats_checked;
      5: return gen_client[5].u_client.beats_checked;
      6: return gen_client[6].u_client.beats_checked;
      default: return gen_client[7].u_client.beats_checked;
    endcase
  endfunction

  function automatic int port_reads(int port);
    case (port)
      0: return gen_client[0].u_client.bursts_read;
      1: return gen_client[1].u_client.bursts_read;
      2: return gen_client[2].u_client.bursts_read;
      3: return gen_client[3].u_client.bursts_read;
      4: return gen_client[4].u_client.bursts_read;
      5: return gen_client[5].u_client.bursts_read;
      6: return gen_client[6].u_client.bursts_read;
      default: return gen_client[7].u_client.bursts_read;
    endcase
  endfunction

  function automatic int port_writes(int port);
    case (port)
      0: return gen_client[0].u_client.bursts_written;
      1: return gen_client[1].u_client.bursts_written;
      2: return gen_client[2].u_client.bursts_written;
      3: return gen_client[3].u_client.bursts_written;
      4: return gen_client[4].u_client.bursts_written;
      5: return gen_client[5].u_client.bursts_written;
      6: return gen_client[6].u_client.bursts_written;
      default: return gen_client[7].u_client.bursts_written;
    endcase
  endfunction

  function automatic int port_slverr(int port);
    case (port)
      0: return gen_client[0].u_client.slverr_beats;
      1: return gen_client[1].u_client.slverr_beats;
      2: return gen_client[2].u_client.slverr_beats;
      3: return gen_client[3].u_client.slverr_beats;
      4: return gen_client[4].u_client.slverr_beats;
      5: return gen_client[5].u_client.slverr_beats;
      6: return gen_client[6].u_client.slverr_beats;
      default: return gen_client[7].u_client.slverr_beats;
    endcase
  endfunction

endmodule
