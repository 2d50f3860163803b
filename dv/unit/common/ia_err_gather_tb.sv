// Error gatherers in the shapes their sources use, checked against a queue of events per kind.
module ia_err_gather_check
  import ia_llc_pkg::*;
#(
  parameter string                 Name      = "gather",
  parameter int unsigned           Inputs    = 2,
  parameter int unsigned           Kinds     = 2,
  parameter logic [Kinds-1:0][3:0] KindCodes = '0,
  parameter int unsigned           MaxBatch  = ErrMaxBatch,
  parameter int unsigned           PendBits  = 6,
  parameter bit                    HasLine   = 1'b1,
  parameter bit                    HasPlace  = 1'b1,
  parameter logic [Inputs-1:0][Kinds-1:0] InputKinds = '1,  // kinds each input may report
  parameter int unsigned           InputMore = 0,    // largest more field of one input
  parameter bit                    Held      = 1'b0, // new events only while the gatherer was idle two cycles ago
  parameter int unsigned           Cycles    = 20000
) (
  input  logic clk_i,
  output int   errors_o,
  output logic done_o
);

  logic                    rst_n;
  err_event_t [Inputs-1:0] ev;
  logic                    busy;
  err_event_t              err;

  ia_err_gather #(
    .Inputs   (Inputs),
    .Kinds    (Kinds),
    .KindCodes(KindCodes),
    .MaxBatch (MaxBatch),
    .PendBits (PendBits),
    .HasLine  (HasLine),
    .HasPlace (HasPlace)
  ) dut (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .ev_i  (ev),
    .busy_o(busy),
    .err_o (err)
  );

  typedef struct {
    longint arrival;
    la_t    line;
    set_t   set;
    way_t   way;
  } item_t;

  item_t       queue[Kinds][$];
  longint      cycle;
  longint      reports;
  longint      events;
  longint      full_rate_cycles;
  int          worst_wait;
  logic [1:0]  busy_history;

  function automatic void fail(string what);
    errors_o++;
    if (errors_o <= 10) $error("%s, cycle %0d: %s", Name, cycle, what);
  endfunction

  function automatic int kind_index(err_kind_e kind);
    for (int k = 0; k < Kinds; k++) if (kind == err_kind_e'(KindCodes[k])) return k;
    return -1;
  endfunction

  // REPORT CHECK
  // A report names its kind's oldest waiting event and takes as many events
  // as it carries, oldest first.
  function automatic void check_report();
    int     k;
    int     count;
    item_t  oldest;
    if (!err.valid) return;
    k = kind_index(err.kind);
    if (k < 0) begin
      fail($sformatf("report of kind %0d, which this source does not gather", err.kind));
      return;
    end
    count = int'(err.more) + 1;
    reports++;
    if (count > int'(MaxBatch)) fail($sformatf("batch of %0d events, above the limit of %0d", count, MaxBatch));
    if (count > queue[k].size()) begin
      fail($sformatf("batch of %0d events of kind %0d, %0d waiting", count, err.kind, queue[k].size()));
      queue[k].delete();
      return;
    end
    oldest = queue[k][0];
    if (HasLine && err.line !== oldest.line) begin
      fail($sformatf("batch of kind %0d names line %h, its oldest event has line %h (arrived in cycle %0d)",
                     err.kind, err.line, oldest.line, oldest.arrival));
    end
    if (HasPlace && (err.set !== oldest.set || err.way !== oldest.way)) begin
      fail($sformatf("batch of kind %0d names set %0d way %0d, its oldest event has set %0d way %0d",
                     err.kind, err.set, err.way, oldest.set, oldest.way));
    end
    repeat (count) void'(queue[k].pop_front());
  endfunction

  // An event arriving in cycle a is counted in cycle a + 1 and its kind is
  // picked within Kinds cycles, so it is reported by cycle a + Kinds + 1.
  function automatic void check_waits();
    for (int k = 0; k < Kinds; k++) begin
      if (queue[k].size() != 0) begin
        int waited;
        waited = int'(cycle - queue[k][0].arrival);
        if (waited > worst_wait) worst_wait = waited;
        if (waited > int'(Kinds) + 1) begin
          fail($sformatf("event of kind %0d from cycle %0d still waits, %0d events of that kind behind it",
                         KindCodes[k], queue[k][0].arrival, queue[k].size() - 1));
        end
      end
    end
  endfunction

  function automatic void take_arrivals();
    for (int i = 0; i < Inputs; i++) begin
      if (ev[i].valid) begin
        int k;
        item_t item;
        k = kind_index(ev[i].kind);
        item.arrival = cycle;
        item.line    = ev[i].line;
        item.set     = ev[i].set;
        item.way     = ev[i].way;
        for (int n = 0; n <= int'(ev[i].more); n++) queue[k].push_back(item);
        events += longint'(ev[i].more) + 1;
      end
    end
  endfunction

  // STIMULUS
  // Each input reports one of its own kinds. Phases alternate between every
  // input at once, in every cycle, and sparse traffic. In part of each dense
  // phase the first input takes its highest kind and the others their
  // lowest, so one kind streams past a few events of another.
  function automatic err_event_t random_event(int input_idx, bit dense);
    err_event_t value;
    int         allowed[$];
    for (int k = 0; k < Kinds; k++) if (InputKinds[input_idx][k]) allowed.push_back(k);
    value       = '0;
    value.valid = dense ? 1'b1 : ($urandom_range(99) < 20);
    value.kind  = err_kind_e'(KindCodes[allowed[$urandom_range(allowed.size() - 1)]]);
    if (dense && (cycle % 64) < 40) begin
      value.kind = err_kind_e'(KindCodes[(input_idx == 0) ? allowed[allowed.size() - 1] : allowed[0]]);
    end
    value.more  = ErrMoreBits'($urandom_range(InputMore));
    value.line  = la_t'({$urandom, $urandom});
    value.set   = set_t'($urandom);
    value.way   = way_t'($urandom);
    return value;
  endfunction

  initial begin
    errors_o     = 0;
    done_o       = 1'b0;
    cycle        = 0;
    reports      = 0;
    events       = 0;
    worst_wait   = 0;
    full_rate_cycles = 0;
    busy_history = '0;
    rst_n        = 1'b0;
    ev           = '0;
    repeat (3) @(posedge clk_i);
    rst_n <= 1'b1;
    for (int n = 0; n < Cycles; n++) begin
      bit dense;
      @(posedge clk_i);
      cycle++;
      check_report();
      take_arrivals();
      check_waits();
      busy_history = {busy_history[0], busy};
      dense = ((n / 500) % 2) == 0;
      for (int i = 0; i < Inputs; i++) begin
        ev[i] <= (n < Cycles - 40 && (!Held || busy_history == '0)) ? random_event(i, dense) : '0;
      end
      if (dense && n < Cycles - 40 && (!Held || busy_history == '0)) full_rate_cycles++;
    end
    for (int k = 0; k < Kinds; k++) begin
      if (queue[k].size() != 0) fail($sformatf("%0d events of kind %0d never reported", queue[k].size(), KindCodes[k]));
    end
    if (full_rate_cycles < (Held ? Cycles / 10 : Cycles / 4)) fail("too few cycles at the full event rate");
    $display("%s: %0d events in %0d reports, %0d cycles at the full rate, longest wait %0d cycles (bound %0d)", Name,
             events, reports, full_rate_cycles, worst_wait, Kinds + 1);
    done_o = 1'b1;
  end

endmodule

module ia_err_gather_tb;

  import ia_llc_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  localparam int unsigned Checks = 5;

  int   errors[Checks];
  logic done[Checks];

  // front end: eight ports, one beat each a cycle, no fields
  ia_err_gather_check #(
    .Name     ("front end"),
    .Inputs   (NumPorts),
    .Kinds    (2),
    .KindCodes({ErrBufUncorr, ErrBufCorr}),
    .MaxBatch (ErrBatchFe),
    .PendBits (5),
    .HasLine  (1'b0),
    .HasPlace (1'b0)
  ) u_fe (
    .clk_i   (clk),
    .errors_o(errors[0]),
    .done_o  (done[0])
  );

  // memory interface shape: five inputs, four kinds, lines
  ia_err_gather_check #(
    .Name     ("memory interface"),
    .Inputs    (5),
    .Kinds     (4),
    .KindCodes ({ErrBufUncorr, ErrBufCorr, ErrMemWrite, ErrMemRead}),
    .InputKinds({4'b1100, 4'b1100, 4'b1100, 4'b0010, 4'b0001}),
    .MaxBatch (ErrBatchMem),
    .PendBits (6),
    .HasLine  (1'b1),
    .HasPlace (1'b0)
  ) u_mem (
    .clk_i   (clk),
    .errors_o(errors[1]),
    .done_o  (done[1])
  );

  // data array shape: three inputs, four kinds, set and way
  ia_err_gather_check #(
    .Name     ("data array"),
    .Inputs    (3),
    .Kinds     (4),
    .KindCodes ({ErrBufUncorr, ErrBufCorr, ErrDataUncorr, ErrDataCorr}),
    .InputKinds({4'b1100, 4'b0011, 4'b0011}),
    .MaxBatch (ErrBatchData),
    .PendBits (5),
    .HasLine  (1'b0),
    .HasPlace (1'b1)
  ) u_data (
    .clk_i   (clk),
    .errors_o(errors[2]),
    .done_o  (done[2])
  );

  // host directory shape: a pass and a lost beat
  ia_err_gather_check #(
    .Name     ("host directory"),
    .Inputs    (2),
    .Kinds     (2),
    .KindCodes ({ErrHostProto, ErrOrphanWb}),
    .InputKinds({2'b10, 2'b11}),
    .MaxBatch (ErrBatchHost),
    .PendBits (3),
    .HasLine  (1'b1),
    .HasPlace (1'b1)
  ) u_host (
    .clk_i   (clk),
    .errors_o(errors[3]),
    .done_o  (done[3])
  );

  // tag path shape: groups of four ways, new passes held while events wait
  ia_err_gather_check #(
    .Name     ("tag path"),
    .Inputs    (9),
    .Kinds     (3),
    .KindCodes ({ErrErrsetFull, ErrTagCorr, ErrTagUncorr}),
    .InputKinds({3'b100, {4{3'b010}}, {4{3'b001}}}),
    .MaxBatch (ErrBatchTag),
    .PendBits (6),
    .HasLine  (1'b1),
    .HasPlace (1'b1),
    .InputMore (3),
    .Held     (1'b1)
  ) u_tag (
    .clk_i   (clk),
    .errors_o(errors[4]),
    .done_o  (done[4])
  );

  initial begin
    int total;
    bit all_done;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int c = 0; c < Checks; c++) all_done &= done[c];
    end
    total = 0;
    for (int c = 0; c < Checks; c++) total += errors[c];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "error gatherer test failed");
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
