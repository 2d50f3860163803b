// Error events of the host side of a slice: lost beats meeting the events of passes in one cycle.
module ia_dir_host_err_tb;
  import ia_llc_pkg::*;
  import ia_host_pkg::*;
  import ia_dir_pkg::*;

  localparam int unsigned SetsPerSlice = ReducedSetsPerSlice;
  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned HoldEntries = 8;
  localparam int unsigned HoldBits = $clog2(HoldEntries);
  localparam int QuietCycles = 12;  // cycles without a report that end a check
  localparam int SustainCycles = 200;
  localparam longint WatchdogCycles = 50_000;

  // PASS KINDS OF THE STIMULUS
  localparam int PassNone = 0;
  localparam int PassGoAck = 1;  // GOAck with no grant pending: ErrHostProto
  localparam int PassOrphan = 2;  // CleanEvict of a line neither resident nor held: ErrOrphanWb
  localparam int PassLegal = 3;  // CleanEvict by a sharer: no event

  logic                                      clk;
  logic                                      rst_n;

  logic                                      look_valid;
  agent_t                                    look_agent;
  la_t                                       look_line;
  set_t                                      look_set;
  logic                   [   NumWays-1:0]   look_busy;
  logic                                      pass_valid;
  dir_pass_e                                 pass;
  agent_t                                    agent;
  logic                   [           2:0]   op;
  la_t                                       line;
  logic                                      resident;
  way_t                                      way;
  tag_entry_t                                entry;
  logic                                      held;
  logic                                      free_ok;
  logic                                      done;
  logic                                      alloc;
  logic                                      dir_write;
  logic                   [ NumAgents-1:0]   sharers;
  logic                                      owner;
  logic                                      go_read;
  logic                   [  HoldBits-1:0]   go_idx;
  logic                                      data_alloc;
  logic                                      data_line;
  pool_idx_t                                 data_entry;
  logic                                      hdat_valid;
  hdat_msg_t                                 hdat;
  logic                                      hdat_free;
  logic                   [ PoolBanks-1:0]   hb_next_bank;
  logic                                      hb_valid;
  pool_idx_t                                 hb_entry;
  logic                                      hb_half;
  logic                                      hb_poison;
  logic                   [  BeatBits-1:0]   hb_data;
  logic                   [PoolFreePorts-1:0] pool_free;
  pool_idx_t              [PoolFreePorts-1:0] pool_free_idx;
  logic                                      rel_valid;
  la_t                                       rel_line;
  logic                                      dbi_valid;
  dbi_msg_t                                  dbi;
  logic                                      drsp_valid;
  drsp_msg_t                                 drsp;
  logic                                      ddat_valid;
  ddat_msg_t                                 ddat;
  err_event_t                                err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ia_slice_pipe_host #(
    .SetsPerSlice(SetsPerSlice),
    .HoldEntries (HoldEntries)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .look_valid_i   (look_valid),
    .look_agent_i   (look_agent),
    .look_line_i    (look_line),
    .look_set_i     (look_set),
    .look_busy_o    (look_busy),
    .pass_valid_i   (pass_valid),
    .pass_i         (pass),
    .agent_i        (agent),
    .op_i           (op),
    .line_i         (line),
    .resident_i     (resident),
    .way_i          (way),
    .entry_i        (entry),
    .client_lock_i  (1'b0),
    .can_alloc_i    (1'b0),
    .go_res_ok_i    (1'b1),
    .data_trk_ok_i  (1'b1),
    .held_o         (held),
    .free_ok_o      (free_ok),
    .done_o         (done),
    .alloc_o        (alloc),
    .dir_write_o    (dir_write),
    .sharers_o      (sharers),
    .owner_o        (owner),
    .go_read_o      (go_read),
    .go_idx_o       (go_idx),
    .data_alloc_o   (data_alloc),
    .data_line_o    (data_line),
    .data_entry_o   (data_entry),
    .hdat_valid_i   (hdat_valid),
    .hdat_i         (hdat),
    .hdat_free_o    (hdat_free),
    .hb_next_bank_o (hb_next_bank),
    .hb_valid_o     (hb_valid),
    .hb_entry_o     (hb_entry),
    .hb_half_o      (hb_half),
    .hb_poison_o    (hb_poison),
    .hb_data_o      (hb_data),
    .pool_free_i    (pool_free),
    .pool_free_idx_i(pool_free_idx),
    .evict_valid_i  (1'b0),
    .evict_line_i   ('0),
    .evict_way_i    ('0),
    .evict_entry_i  ('0),
    .rel_valid_o    (rel_valid),
    .rel_line_o     (rel_line),
    .rel_taken_i    (1'b0),
    .go_valid_i     (1'b0),
    .go_head_idx_i  ('0),
    .go_data_i      ('0),
    .go_poison_i    ('0),
    .go_pop_o       (),
    .dbi_valid_o    (dbi_valid),
    .dbi_more_o     (),
    .dbi_ready_i    (1'b0),
    .dbi_o          (dbi),
    .drsp_valid_o   (drsp_valid),
    .drsp_more_o    (),
    .drsp_ready_i   (1'b1),
    .drsp_o         (drsp),
    .ddat_valid_o   (ddat_valid),
    .ddat_more_o    (),
    .ddat_ready_i   (1'b0),
    .ddat_o         (ddat),
    .err_o          (err)
  );

  int     errors;
  longint cycle;
  int     line_seq;

  // reports seen, by kind
  int     seen_events   [NumErrKinds];
  int     seen_reports  [NumErrKinds];
  la_t    first_line    [NumErrKinds];
  set_t   first_set     [NumErrKinds];
  way_t   first_way     [NumErrKinds];
  int     batched_reports;

  // events sent, by kind
  int     sent_events   [NumErrKinds];
  la_t    sent_first_line[NumErrKinds];
  int     collisions;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic la_t new_line();
    line_seq++;
    return la_t'(64'h1_0000 + 64'(line_seq) * 64'h2F);
  endfunction

  task automatic clear_counts();
    for (int k = 0; k < NumErrKinds; k++) begin
      seen_events[k] = 0;
      seen_reports[k] = 0;
      first_line[k] = '0;
      first_set[k] = '0;
      first_way[k] = '0;
      sent_events[k] = 0;
      sent_first_line[k] = '0;
    end
  endtask

  // REPORT MONITOR
  always @(posedge clk) begin
    if (rst_n && err.valid === 1'b1) begin
      int k;
      k = int'(err.kind);
      if (!(err.kind inside {ErrHostProto, ErrOrphanWb})) begin
        fail($sformatf("report of kind %0d from the host directory", k));
      end else begin
        if (int'(err.more) >= ErrBatchHost) begin
          fail($sformatf("batch of %0d events beyond the host directory's %0d", int'(err.more) + 1,
                         ErrBatchHost));
        end
        if (seen_reports[k] == 0) begin
          first_line[k] = err.line;
          first_set[k]  = err.set;
          first_way[k]  = err.way;
        end
        seen_reports[k]++;
        seen_events[k] += int'(err.more) + 1;
        if (err.more != '0) batched_reports++;
      end
    end else if (rst_n && err.valid !== 1'b0) begin
      fail("error valid unknown");
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("cycle watchdog");
      $finish;
    end
  end

  // DRIVE
  task automatic idle_inputs();
    look_valid = 1'b0;
    look_agent = '0;
    look_line  = '0;
    look_set   = '0;
    pass_valid = 1'b0;
    pass       = DirHostRsp;
    agent      = '0;
    op         = '0;
    line       = '0;
    resident   = 1'b0;
    way        = '0;
    entry      = '0;
    hdat_valid = 1'b0;
    hdat       = '0;
    pool_free  = '0;
    pool_free_idx = '0;
  endtask

  // One cycle of stimulus: a pass of the given kind and, with lose set, a
  // beat of a new message while every data slot is taken.
  task automatic step(input int kind, input bit lose);
    la_t pass_line;
    la_t beat_line;
    @(negedge clk);
    idle_inputs();
    pass_line = new_line();
    if (kind != PassNone) begin
      pass_valid = 1'b1;
      agent      = agent_t'($urandom_range(NumAgents - 1));
      line       = pass_line;
      way        = way_t'($urandom());
      case (kind)
        PassGoAck: begin
          pass     = DirHostRsp;
          op       = 3'(HrspGoAck);
          resident = 1'b1;
        end
        PassOrphan: begin
          pass     = DirHostWb;
          op       = 3'(HwbCleanEvict);
          resident = 1'b0;
        end
        default: begin
          pass          = DirHostWb;
          op            = 3'(HwbCleanEvict);
          resident      = 1'b1;
          entry.sharers = NumAgents'(1) << agent;
        end
      endcase
    end
    if (lose) begin
      beat_line  = new_line();
      hdat_valid = 1'b1;
      hdat.agent = agent_t'($urandom());
      hdat.line  = beat_line;
      hdat.half  = 1'($urandom());
      hdat.data  = {8{$urandom()}};
    end
    @(posedge clk);
    #1;
    if (kind != PassNone && done !== 1'b1) fail($sformatf("pass of kind %0d did not complete", kind));
    if (kind == PassGoAck || kind == PassOrphan) begin
      int k;
      k = (kind == PassGoAck) ? int'(ErrHostProto) : int'(ErrOrphanWb);
      if (sent_events[k] == 0) sent_first_line[k] = pass_line;
      sent_events[k]++;
    end
    if (lose) begin
      if (sent_events[ErrHostProto] == 0) sent_first_line[ErrHostProto] = beat_line;
      sent_events[ErrHostProto]++;
    end
    if (lose && (kind == PassGoAck || kind == PassOrphan)) collisions++;
  endtask

  // Every data slot is taken by a beat of its own message, so the next beat
  // of a new message is lost.
  task automatic fill_slots();
    for (int s = 0; s < PoolHostEntries; s++) begin
      @(negedge clk);
      idle_inputs();
      hdat_valid = 1'b1;
      hdat.agent = agent_t'(s % NumAgents);
      hdat.line  = new_line();
      hdat.half  = 1'b0;
    end
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    @(negedge clk);
    idle_inputs();
    while (quiet < QuietCycles) begin
      @(posedge clk);
      #1;
      quiet = (err.valid === 1'b1) ? 0 : quiet + 1;
    end
  endtask

  task automatic check_counts(input string name);
    for (int k = 1; k < NumErrKinds; k++) begin
      if (seen_events[k] != sent_events[k]) begin
        fail($sformatf("%s: %0d events of kind %0d counted, %0d sent", name, seen_events[k], k,
                       sent_events[k]));
      end
    end
    $display("%s: ErrHostProto %0d of %0d, ErrOrphanWb %0d of %0d, %0d collisions", name,
             seen_events[ErrHostProto], sent_events[ErrHostProto], seen_events[ErrOrphanWb],
             sent_events[ErrOrphanWb], collisions);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    clear_counts();
    collisions = 0;
    fill_slots();
    wait_quiet();
    if (seen_reports[ErrHostProto] != 0 || seen_reports[ErrOrphanWb] != 0) begin
      fail("a report while the data slots filled");
    end
  endtask

  // STIMULUS
  initial begin
    errors = 0;
    cycle = 0;
    line_seq = 0;
    batched_reports = 0;
    rst_n = 1'b0;
    idle_inputs();
    clear_counts();

    // A GOAck with no grant and a lost beat in one cycle: two ErrHostProto
    // events, the pass's line named.
    restart();
    step(PassGoAck, 1'b1);
    wait_quiet();
    check_counts("GOAck with a lost beat");
    if (seen_events[ErrHostProto] == 2 && first_line[ErrHostProto] !== sent_first_line[ErrHostProto]) begin
      fail($sformatf("line %h named, the pass's line is %h", first_line[ErrHostProto],
                     sent_first_line[ErrHostProto]));
    end

    // An orphan writeback and a lost beat in one cycle: one event of each kind.
    restart();
    step(PassOrphan, 1'b1);
    wait_quiet();
    check_counts("orphan writeback with a lost beat");
    for (int k = 1; k < NumErrKinds; k++) begin
      if (sent_events[k] != 0 && first_line[k] !== sent_first_line[k]) begin
        fail($sformatf("kind %0d names line %h, expected %h", k, first_line[k],
                       sent_first_line[k]));
      end
    end
    if (first_set[ErrHostProto] !== set_of(sent_first_line[ErrHostProto], SetBits)) begin
      fail("the lost beat's event does not name the set of its line");
    end

    // A lost beat alone, and a legal pass with a lost beat.
    restart();
    step(PassNone, 1'b1);
    step(PassLegal, 1'b1);
    wait_quiet();
    check_counts("lost beats alone and with a legal pass");

    // Lost beats in every cycle against passes of both kinds.
    restart();
    for (int n = 0; n < SustainCycles; n++) begin
      int kind;
      kind = $urandom_range(3);
      step(kind, $urandom_range(9) != 0);
    end
    wait_quiet();
    check_counts("sustained lost beats and pass events");
    if (first_line[ErrHostProto] !== sent_first_line[ErrHostProto]
        || first_line[ErrOrphanWb] !== sent_first_line[ErrOrphanWb]) begin
      fail("the first report of a kind does not name its first event's line");
    end

    if (batched_reports == 0) fail("no report carried two events");
    $display("reports of two events: %0d", batched_reports);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
