// Testbench of the data array: ports A, B and W against a line model, ordering, latency and errors.
module tb_ia_data_array;

  import ia_llc_pkg::*;
  import ia_slice_pkg::*;

  parameter int unsigned SetsPerSlice = 256;
  parameter int unsigned RandomCycles = 30000;

  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned NumLines = SetsPerSlice * NumWays;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned FastLatency = 2;

  logic         clk;
  logic         rst_n;
  logic         a_valid;
  logic         a_hint;
  logic         a_ready;
  dat_rd_req_t  a_req;
  logic         a_rsp_valid;
  dat_rd_rsp_t  a_rsp;
  logic         b_valid;
  logic         b_ready;
  dat_rd_req_t  b_req;
  logic         b_rsp_valid;
  logic         b_rsp_ready;
  dat_rd_rsp_t  b_rsp;
  logic         w_valid;
  logic         w_ready;
  dat_wr_req_t  w_req;
  logic         w_done;
  dat_wr_done_t w_done_info;
  err_event_t   err;

  ia_data_array #(
    .SetsPerSlice(SetsPerSlice)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .a_valid_i    (a_valid),
    .a_hint_i     (a_hint),
    .a_ready_o    (a_ready),
    .a_req_i      (a_req),
    .a_rsp_valid_o(a_rsp_valid),
    .a_rsp_o      (a_rsp),
    .b_valid_i    (b_valid),
    .b_ready_o    (b_ready),
    .b_req_i      (b_req),
    .b_rsp_valid_o(b_rsp_valid),
    .b_rsp_ready_i(b_rsp_ready),
    .b_rsp_o      (b_rsp),
    .w_valid_i    (w_valid),
    .w_ready_o    (w_ready),
    .w_req_i      (w_req),
    .w_done_o     (w_done),
    .w_done_info_o(w_done_info),
    .err_o        (err)
  );

  // CLOCK AND WATCHDOG
  int unsigned tick_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (tick_count > WatchdogCycles) $fatal(1, "TEST FAILED: watchdog at tick %0d", tick_count);
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic [LineBits-1:0] random_line();
    logic [LineBits-1:0] line;
    for (int unsigned word = 0; word < LineBits / 32; word++) line[word*32+:32] = next_random();
    return line;
  endfunction

  // MODEL
  // Data and poison of every line as left by every accepted write; a beat
  // whose data was destroyed by an injected double error is not compared.
  logic [LineBits-1:0]     model_data  [NumLines];
  logic [BeatsPerLine-1:0] model_poison[NumLines];
  logic [BeatsPerLine-1:0] model_known [NumLines];
  int unsigned             writes_open [NumLines];
  int unsigned             writes_open_total;

  typedef struct {
    logic [LineBits-1:0]     data;
    logic [BeatsPerLine-1:0] poison;
    logic [BeatsPerLine-1:0] known;
    int unsigned             line;
    int unsigned             accept_tick;
  } expect_t;

  expect_t     a_expect[int unsigned];
  expect_t     b_expect[int unsigned];
  int unsigned next_tag;

  err_event_t  errors_seen[$];
  int          errors;
  int          a_checked;
  int          b_checked;
  int          writes_done;
  int unsigned last_a_latency;
  int unsigned last_a_tick;
  int unsigned last_w_done_tick;

  function automatic int unsigned line_of(set_t set, way_t way);
    return int'(set[SetBits-1:0]) * NumWays + int'(way);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("tick %0d: %s", tick_count, what);
  endtask

  function automatic expect_t snapshot(int unsigned line);
    expect_t entry;
    entry.data        = model_data[line];
    entry.poison      = model_poison[line];
    entry.known       = model_known[line];
    entry.line        = line;
    entry.accept_tick = tick_count;
    return entry;
  endfunction

  task automatic apply_write(dat_wr_req_t req);
    int unsigned line;
    line = line_of(req.set, req.way);
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (req.strb[byte_index]) model_data[line][byte_index*8+:8] = req.data[byte_index*8+:8];
    end
    for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
      if (req.strb[beat*BeatBytes+:BeatBytes] == '1) begin
        model_poison[line][beat] = req.poison[beat];
        model_known[line][beat]  = 1'b1;
      end else begin
        model_poison[line][beat] = model_poison[line][beat] | req.poison[beat];
      end
    end
    writes_open[line]++;
    writes_open_total++;
  endtask

  task automatic compare(string port, dat_rd_rsp_t rsp, expect_t entry);
    if (rsp.poison !== entry.poison) begin
      fail($sformatf("%s tag %0d line %0d poison %b, expected %b", port, rsp.tag, entry.line,
                     rsp.poison, entry.poison));
    end
    for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
      if (entry.known[beat] && !entry.poison[beat] &&
          rsp.data[beat*BeatBits+:BeatBits] !== entry.data[beat*BeatBits+:BeatBits]) begin
        fail($sformatf("%s tag %0d line %0d beat %0d data %h, expected %h", port, rsp.tag,
                       entry.line, beat, rsp.data[beat*BeatBits+:BeatBits],
                       entry.data[beat*BeatBits+:BeatBits]));
      end
    end
  endtask

  // DRIVER
  dat_rd_req_t a_todo[$];
  dat_rd_req_t b_todo[$];
  dat_wr_req_t w_todo[$];
  logic        a_fire;
  logic        b_fire;
  logic        w_fire;
  int unsigned b_ready_percent;
  int unsigned hint_drop_percent;  // port A requests offered without the hint
  int unsigned hint_spur_percent;  // idle cycles with the hint alone

  // One call per falling edge: check the outputs of the last rising edge,
  // present inputs for the next one, and account the transfers it will take.
  task automatic tick();
    int unsigned line;

    // outputs
    if (a_rsp_valid) begin
      if (!a_expect.exists(int'(a_rsp.tag))) begin
        fail($sformatf("port A response with unknown tag %0d", a_rsp.tag));
      end else begin
        compare("A", a_rsp, a_expect[int'(a_rsp.tag)]);
        last_a_latency = tick_count - a_expect[int'(a_rsp.tag)].accept_tick;
        last_a_tick    = tick_count;
        a_expect.delete(int'(a_rsp.tag));
        a_checked++;
      end
    end
    if (w_done) begin
      line = line_of(w_done_info.set, w_done_info.way);
      if (writes_open[line] == 0) begin
        fail($sformatf("write done for set %0d way %0d without an open write",
                       w_done_info.set, w_done_info.way));
      end else begin
        writes_open[line]--;
        writes_open_total--;
      end
      writes_done++;
      last_w_done_tick = tick_count;
    end
    if (err.valid) errors_seen.push_back(err);

    // port B response, taken at the next edge when ready
    b_rsp_ready = (next_random() % 100) < b_ready_percent;
    if (b_rsp_valid && b_rsp_ready) begin
      if (!b_expect.exists(int'(b_rsp.tag))) begin
        fail($sformatf("port B response with unknown tag %0d", b_rsp.tag));
      end else begin
        compare("B", b_rsp, b_expect[int'(b_rsp.tag)]);
        b_expect.delete(int'(b_rsp.tag));
        b_checked++;
      end
    end

    // requests, held while not taken
    if (!(a_valid && !a_fire)) begin
      a_valid = (a_todo.size() != 0);
      if (a_valid) a_req = a_todo.pop_front();
    end
    if (a_valid) begin
      a_hint = (next_random() % 100) >= hint_drop_percent;
    end else begin
      a_hint = (next_random() % 100) < hint_spur_percent;
    end
    if (!(b_valid && !b_fire)) begin
      b_valid = (b_todo.size() != 0);
      if (b_valid) b_req = b_todo.pop_front();
    end
    if (!(w_valid && !w_fire)) begin
      w_valid = (w_todo.size() != 0);
      if (w_valid) w_req = w_todo.pop_front();
    end

    // transfers at the next edge, in the order A, B, W
    a_fire = a_valid && a_ready;
    b_fire = b_valid && b_ready;
    w_fire = w_valid && w_ready;
    if (a_fire) begin
      if (a_expect.exists(int'(a_req.tag))) fail("port A tag reused while open");
      a_expect[int'(a_req.tag)] = snapshot(line_of(a_req.set, a_req.way));
    end
    if (b_fire) begin
      if (b_expect.exists(int'(b_req.tag))) fail("port B tag reused while open");
      b_expect[int'(b_req.tag)] = snapshot(line_of(b_req.set, b_req.way));
    end
    if (w_fire) apply_write(w_req);

    @(negedge clk);
    tick_count++;
  endtask

  function automatic dat_rd_req_t make_read(int unsigned line);
    dat_rd_req_t req;
    req.set  = set_t'(line / NumWays);
    req.way  = way_t'(line % NumWays);
    req.tag  = dat_tag_t'(next_tag);
    next_tag = (next_tag + 1) % (1 << DatTagBits);
    return req;
  endfunction

  function automatic dat_wr_req_t make_write(int unsigned line, int unsigned mode);
    dat_wr_req_t req;
    logic [LineBytes-1:0] strb;
    req.set    = set_t'(line / NumWays);
    req.way    = way_t'(line % NumWays);
    req.data   = random_line();
    req.poison = '0;
    case (mode)
      0: strb = '1;
      1: strb = {next_random(), next_random()};
      2: strb = {{BeatBytes{1'b0}}, {BeatBytes{1'b1}}};
      default: strb = {next_random() & next_random(), next_random() | next_random()};
    endcase
    req.strb = strb;
    return req;
  endfunction

  task automatic idle(int unsigned ticks);
    repeat (ticks) tick();
  endtask

  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((a_todo.size() != 0 || b_todo.size() != 0 || w_todo.size() != 0 || a_valid ||
            b_valid || w_valid || a_expect.size() != 0 || b_expect.size() != 0 ||
            writes_open_total != 0) &&
           guard < 2000) begin
      tick();
      guard++;
    end
    idle(8);
    if (a_expect.size() != 0 || b_expect.size() != 0) begin
      fail($sformatf("%0d port A and %0d port B reads never answered", a_expect.size(),
                     b_expect.size()));
    end
    for (int unsigned line = 0; line < NumLines; line++) begin
      if (writes_open[line] != 0) begin
        fail($sformatf("line %0d has %0d writes without done", line, writes_open[line]));
        writes_open[line] = 0;
      end
    end
    writes_open_total = 0;
  endtask

  // An event may stand for several of its kind.
  function automatic int unsigned events_seen();
    int unsigned total;
    total = 0;
    foreach (errors_seen[index]) total += 1 + errors_seen[index].more;
    return total;
  endfunction

  task automatic expect_errors(err_kind_e kind, int unsigned line, int unsigned count);
    if (events_seen() != count) begin
      fail($sformatf("%0d error events, expected %0d", events_seen(), count));
    end
    foreach (errors_seen[index]) begin
      if (errors_seen[index].kind != kind ||
          line_of(errors_seen[index].set, errors_seen[index].way) != line) begin
        fail($sformatf("error event kind %0d set %0d way %0d, expected kind %0d line %0d",
                       errors_seen[index].kind, errors_seen[index].set, errors_seen[index].way,
                       kind, line));
      end
    end
    errors_seen.delete();
  endtask

  // BACKDOOR
  function automatic logic [LineCodeBits-1:0] peek_line(int unsigned line);
    int unsigned set;
    int unsigned addr;
    set  = line / NumWays;
    addr = (set / NumBanks) * NumWays + line % NumWays;
    case (set % NumBanks)
      0: return dut.gen_bank[0].u_ram.backdoor_read(addr);
      1: return dut.gen_bank[1].u_ram.backdoor_read(addr);
      2: return dut.gen_bank[2].u_ram.backdoor_read(addr);
      3: return dut.gen_bank[3].u_ram.backdoor_read(addr);
      4: return dut.gen_bank[4].u_ram.backdoor_read(addr);
      5: return dut.gen_bank[5].u_ram.backdoor_read(addr);
      6: return dut.gen_bank[6].u_ram.backdoor_read(addr);
      default: return dut.gen_bank[7].u_ram.backdoor_read(addr);
    endcase
  endfunction

  task automatic poke_line(int unsigned line, logic [LineCodeBits-1:0] value);
    int unsigned set;
    int unsigned addr;
    set  = line / NumWays;
    addr = (set / NumBanks) * NumWays + line % NumWays;
    case (set % NumBanks)
      0: dut.gen_bank[0].u_ram.backdoor_write(addr, value);
      1: dut.gen_bank[1].u_ram.backdoor_write(addr, value);
      2: dut.gen_bank[2].u_ram.backdoor_write(addr, value);
      3: dut.gen_bank[3].u_ram.backdoor_write(addr, value);
      4: dut.gen_bank[4].u_ram.backdoor_write(addr, value);
      5: dut.gen_bank[5].u_ram.backdoor_write(addr, value);
      6: dut.gen_bank[6].u_ram.backdoor_write(addr, value);
      default: dut.gen_bank[7].u_ram.backdoor_write(addr, value);
    endcase
  endtask

  // Bit of a stored line: beat, then data word and bit, check byte, or poison.
  function automatic int unsigned data_bit(int unsigned beat, int unsigned word,
                                           int unsigned bit_index);
    return beat * BeatCodeBits + word * 64 + bit_index;
  endfunction

  function automatic int unsigned check_bit(int unsigned beat, int unsigned word,
                                            int unsigned bit_index);
    return beat * BeatCodeBits + BeatBits + word * DataCheckBits + bit_index;
  endfunction

  function automatic int unsigned poison_bit(int unsigned beat);
    return beat * BeatCodeBits + BeatCodeBits - 1;
  endfunction

  // TESTS
  task automatic reset_dut();
    a_valid     = 1'b0;
    a_hint      = 1'b0;
    b_valid     = 1'b0;
    w_valid     = 1'b0;
    a_req       = '0;
    b_req       = '0;
    w_req       = '0;
    a_fire      = 1'b0;
    b_fire      = 1'b0;
    w_fire      = 1'b0;
    b_rsp_ready = 1'b1;
    rst_n       = 1'b0;
    repeat (3) @(negedge clk);
    if (a_ready !== 1'b0 || b_ready !== 1'b0 || w_ready !== 1'b0) fail("ready high in reset");
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic prefill();
    for (int unsigned line = 0; line < NumLines; line++) begin
      w_todo.push_back(make_write(line, 0));
      while (w_todo.size() > 4) tick();
    end
    drain();
    for (int unsigned line = 0; line < NumLines; line++) begin
      a_todo.push_back(make_read(line));
      while (a_todo.size() > 4) tick();
    end
    drain();
    $display("prefill: %0d lines written and read back", NumLines);
  endtask

  task automatic test_latency();
    int unsigned line_a;
    int unsigned line_w;

    // idle bank, nothing queued
    line_a = 5 * NumWays + 3;
    a_todo.push_back(make_read(line_a));
    drain();
    if (last_a_latency != FastLatency) begin
      fail($sformatf("port A latency %0d on an idle bank, expected %0d", last_a_latency,
                     FastLatency));
    end

    // a hit read and a queued write in other banks go in the same cycle, once
    // the write data has been loaded from its RAM
    line_w = 2 * NumWays + 7;
    w_todo.push_back(make_write(line_w, 0));
    tick();
    tick();
    a_todo.push_back(make_read(line_a));
    tick();
    tick();
    if (last_w_done_tick != tick_count - 1) fail("write did not go beside the hit read");
    drain();
    if (last_a_latency != FastLatency) begin
      fail($sformatf("port A latency %0d beside a write, expected %0d", last_a_latency,
                     FastLatency));
    end

    // port B output stalled: port A keeps its latency, even to the same bank
    b_ready_percent = 0;
    b_todo.push_back(make_read(line_a + 1));
    b_todo.push_back(make_read(line_a + 2));
    b_todo.push_back(make_read(line_a + 4));
    idle(10);
    a_todo.push_back(make_read(line_a + 5));
    idle(6);
    if (last_a_latency != FastLatency || a_expect.size() != 0) begin
      fail($sformatf("port A latency %0d with port B stalled", last_a_latency));
    end
    b_ready_percent = 100;
    drain();
    if (errors_seen.size() != 0) fail("error event without an error");
  endtask

  // Port A reads to one bank every cycle: a queued write and a queued port B
  // read of that bank still get it within a few cycles.
  localparam int unsigned WaitBound = 8;

  task automatic test_starvation();
    int unsigned start;
    int unsigned b_tag;
    int unsigned line_w;

    for (int unsigned trial = 0; trial < 8; trial++) begin
      line_w = (trial * NumBanks + 3) * NumWays + trial;
      w_todo.push_back(make_write(line_w, trial % 2));
      b_tag = next_tag;
      b_todo.push_back(make_read(line_w + NumBanks * NumWays));
      start = tick_count;
      last_w_done_tick = 0;
      for (int unsigned count = 0; count < 3 * WaitBound; count++) begin
        a_todo.push_back(make_read(((count % 4 + 9) * NumBanks + 3) * NumWays + count % 16));
        tick();
      end
      if (last_w_done_tick == 0) begin
        fail($sformatf("write not done within %0d ticks of port A reads", 3 * WaitBound));
      end else if (last_w_done_tick - start > WaitBound) begin
        fail($sformatf("write waited %0d ticks behind port A reads", last_w_done_tick - start));
      end
      if (b_expect.exists(int'(b_tag))) fail("port B read starved behind port A reads");
      drain();
    end
  endtask

  // A read queued behind a write of its line, and a write queued behind reads of its line.
  int unsigned read_waits_seen;
  int unsigned write_waits_seen;

  // A port A read accepted without the hint, which the random tests offer.
  int unsigned unhinted_reads_seen;

  always @(posedge clk) begin
    if (rst_n && dut.u_sched.a_accept && !a_hint) unhinted_reads_seen++;
    if (rst_n && dut.u_sched.a_push && dut.u_sched.a_new_wait != '0) read_waits_seen++;
    if (rst_n && dut.u_sched.w_accept && (dut.u_sched.w_new_wait_a != '0 || dut.u_sched.w_new_wait_b != '0)) write_waits_seen++;
  end

  task automatic test_order();
    int unsigned line;
    int unsigned read_waits_start;
    int unsigned write_waits_start;

    read_waits_start  = read_waits_seen;
    write_waits_start = write_waits_seen;

    for (int unsigned trial = 0; trial < 50; trial++) begin
      line = next_random() % NumLines;

      // same cycle: A and B read the old line, W follows them
      a_todo.push_back(make_read(line));
      b_todo.push_back(make_read(line));
      w_todo.push_back(make_write(line, trial % 4));
      tick();
      // next cycles: reads see the write, a second partial write stacks on it
      a_todo.push_back(make_read(line));
      w_todo.push_back(make_write(line, 1));
      tick();
      b_todo.push_back(make_read(line));
      a_todo.push_back(make_read(line));
      tick();
      w_todo.push_back(make_write(line, 3));
      a_todo.push_back(make_read(line));
      b_todo.push_back(make_read(line));
      drain();
    end
    if (errors_seen.size() != 0) fail("error event without an error");
    if (read_waits_seen == read_waits_start || write_waits_seen == write_waits_start) begin
      fail($sformatf("order test queued %0d reads behind a write and %0d writes behind reads of their line",
                     read_waits_seen - read_waits_start, write_waits_seen - write_waits_start));
    end
    $display("order: %0d reads queued behind a write, %0d writes behind reads of their line",
             read_waits_seen - read_waits_start, write_waits_seen - write_waits_start);
  endtask

  task automatic random_traffic(int unsigned ticks, int unsigned pool);
    int unsigned line;
    int unsigned choice;
    for (int unsigned count = 0; count < ticks; count++) begin
      choice = next_random() % 16;
      line   = next_random() % pool;
      // the small pool packs lines into few sets and banks
      if (pool < NumLines) line = (line % 4) * NumWays * 9 + line / 4;
      if (a_todo.size() < 2 && choice < 9) a_todo.push_back(make_read(line));
      line = next_random() % pool;
      if (pool < NumLines) line = (line % 4) * NumWays * 9 + line / 4;
      if (b_todo.size() < 2 && choice >= 6 && choice < 10) b_todo.push_back(make_read(line));
      line = next_random() % pool;
      if (pool < NumLines) line = (line % 4) * NumWays * 9 + line / 4;
      if (w_todo.size() < 2 && (choice % 3) == 0) begin
        w_todo.push_back(make_write(line, next_random() % 4));
        if (next_random() % 8 == 0) w_todo[w_todo.size()-1].poison = 2'(next_random());
      end
      tick();
    end
  endtask

  task automatic test_random(int unsigned ticks, int unsigned pool);
    int unsigned unhinted_start;

    unhinted_start    = unhinted_reads_seen;
    b_ready_percent   = 70;
    hint_drop_percent = 10;
    hint_spur_percent = 20;
    random_traffic(ticks, pool);
    b_ready_percent   = 100;
    hint_drop_percent = 0;
    hint_spur_percent = 0;
    drain();
    if (errors_seen.size() != 0) fail("error event without an error");
    if (unhinted_reads_seen == unhinted_start) fail("no port A read was accepted without the hint");
    $display("random: %0d port A reads accepted without the hint", unhinted_reads_seen - unhinted_start);
  endtask

  // Reset lands in the middle of a cycle under traffic. Open reads are
  // dropped; a line with a write not yet done has unknown contents and is
  // written again. Requests are presented in the first cycle after reset.
  task automatic test_reset_in_traffic();
    int unsigned lost[$];
    int unsigned clean_line;

    b_ready_percent = 70;
    for (int unsigned trial = 0; trial < 4; trial++) begin
      random_traffic(300 + 41 * trial, 24);
      @(posedge clk);
      #2;
      rst_n = 1'b0;
      @(negedge clk);
      a_valid = 1'b0;
      a_hint  = 1'b0;
      b_valid = 1'b0;
      w_valid = 1'b0;
      a_fire  = 1'b0;
      b_fire  = 1'b0;
      w_fire  = 1'b0;
      a_todo.delete();
      b_todo.delete();
      w_todo.delete();
      a_expect.delete();
      b_expect.delete();
      errors_seen.delete();
      lost.delete();
      clean_line = 0;
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (writes_open[line] != 0) begin
          lost.push_back(line);
          writes_open[line] = 0;
        end else if (clean_line == 0) begin
          clean_line = line;
        end
      end
      writes_open_total = 0;
      repeat (2) @(negedge clk);
      if (a_ready !== 1'b0 || b_ready !== 1'b0 || w_ready !== 1'b0) fail("ready high in reset");
      if (a_rsp_valid !== 1'b0 || b_rsp_valid !== 1'b0 || w_done !== 1'b0 || err.valid !== 1'b0)
        fail("output valid in reset");
      rst_n = 1'b1;
      a_todo.push_back(make_read(clean_line));
      b_todo.push_back(make_read(clean_line));
      foreach (lost[index]) w_todo.push_back(make_write(lost[index], 0));
      drain();
      if (errors_seen.size() != 0) fail("error event without an error");
    end
    b_ready_percent = 100;
  endtask

  task automatic test_errors();
    logic [LineCodeBits-1:0] stored;
    logic [LineCodeBits-1:0] flipped;
    dat_wr_req_t             write;
    int unsigned             line;
    int unsigned             word;
    int unsigned             position;

    b_ready_percent = 100;
    for (int unsigned trial = 0; trial < 16; trial++) begin
      line = next_random() % NumLines;
      word = next_random() % 4;
      drain();

      // single-bit error: corrected, reported, left in the macro
      stored  = peek_line(line);
      flipped = stored;
      // The position is drawn once; a compound assignment may evaluate its
      // index twice.
      case (trial % 3)
        0: position = data_bit(trial % 2, word, next_random() % 64);
        1: position = check_bit(trial % 2, word, next_random() % 8);
        default: position = poison_bit(trial % 2);
      endcase
      flipped[position] = ~flipped[position];
      poke_line(line, flipped);
      if (flipped === stored) fail("injection did not change the line");
      a_todo.push_back(make_read(line));
      b_todo.push_back(make_read(line));
      drain();
      expect_errors(ErrDataCorr, line, 2);
      if (peek_line(line) !== flipped) fail("a read rewrote the stored line");
      poke_line(line, stored);

      // double-bit error in one word: only its beat is poisoned
      flipped = stored;
      flipped[data_bit(1, word, 3)] ^= 1'b1;
      flipped[data_bit(1, word, 40)] ^= 1'b1;
      poke_line(line, flipped);
      model_poison[line][1] = 1'b1;
      model_known[line][1]  = 1'b0;
      a_todo.push_back(make_read(line));
      drain();
      expect_errors(ErrDataUncorr, line, 1);

      // a partial write to the other beat keeps the poison of this one
      // (the merge read reports it once, the stored beat then carries poison)
      write = make_write(line, 2);
      w_todo.push_back(write);
      tick();
      a_todo.push_back(make_read(line));
      drain();
      expect_errors(ErrDataUncorr, line, 1);
      b_todo.push_back(make_read(line));
      drain();
      expect_errors(ErrDataUncorr, line, 0);

      // a full write clears it; a poisoned write reads back as poison
      write = make_write(line, 0);
      write.poison = 2'(1 + trial % 3);
      w_todo.push_back(write);
      a_todo.push_back(make_read(line));
      drain();
      w_todo.push_back(make_write(line, 0));
      b_todo.push_back(make_read(line));
      drain();
      expect_errors(ErrDataUncorr, line, 0);
    end
  endtask

  // Correctable errors on two lanes in neighbouring cycles: every event is
  // counted, and each report names one of the two lines.
  task automatic test_error_burst();
    logic [LineCodeBits-1:0] stored_a;
    logic [LineCodeBits-1:0] stored_b;
    logic [LineCodeBits-1:0] flipped;
    int unsigned             line_a;
    int unsigned             line_b;
    int unsigned             count_a;
    int unsigned             count_b;

    b_ready_percent = 100;
    for (int unsigned trial = 0; trial < 8; trial++) begin
      drain();
      line_a   = (NumBanks * (trial + 1) + 1) * NumWays + trial;
      line_b   = (NumBanks * (trial + 1) + 2) * NumWays + trial;
      stored_a = peek_line(line_a);
      stored_b = peek_line(line_b);
      flipped  = stored_a;
      flipped[data_bit(trial % 2, trial % 4, 7 * trial)] = ~flipped[data_bit(trial % 2, trial % 4,
                                                                              7 * trial)];
      poke_line(line_a, flipped);
      flipped = stored_b;
      flipped[check_bit(trial % 2, 3, trial)] = ~flipped[check_bit(trial % 2, 3, trial)];
      poke_line(line_b, flipped);
      repeat (2) begin
        a_todo.push_back(make_read(line_a));
        b_todo.push_back(make_read(line_b));
        tick();
      end
      drain();
      count_a = 0;
      count_b = 0;
      foreach (errors_seen[index]) begin
        if (errors_seen[index].kind != ErrDataCorr) fail("wrong error kind in burst");
        if (line_of(errors_seen[index].set, errors_seen[index].way) == line_a) begin
          count_a += 1 + errors_seen[index].more;
        end
        if (line_of(errors_seen[index].set, errors_seen[index].way) == line_b) begin
          count_b += 1 + errors_seen[index].more;
        end
      end
      if (count_a + count_b != 4 || events_seen() != 4) begin
        fail($sformatf("burst reported %0d events naming one line and %0d the other of %0d, expected 4",
                       count_a, count_b, events_seen()));
      end
      errors_seen.delete();
      poke_line(line_a, stored_a);
      poke_line(line_b, stored_b);
    end
  endtask

  // Bit errors in the write data RAM, injected after the accept and before
  // the load read: one bit is corrected, two bits in one word poison the
  // beat. Each is logged once as a buffer error when the entry is written.
  task automatic flip_write_ram(int unsigned position);
    int unsigned entry;
    entry = 2;
    for (int unsigned index = 0; index < 2; index++) begin
      if (dut.u_sched.w_valid_q[index] && !dut.staged_q[index]) entry = index;
    end
    case (entry)
      0: dut.u_wbuf.gen_write_ram[0].u_ram.backdoor_flip(0, position);
      1: dut.u_wbuf.gen_write_ram[1].u_ram.backdoor_flip(0, position);
      default: fail("no write entry waits for its load");
    endcase
  endtask

  task automatic test_write_ram_errors();
    dat_wr_req_t write;
    int unsigned line;
    int unsigned word;
    int unsigned beat;
    int unsigned position;

    b_ready_percent = 100;
    for (int unsigned trial = 0; trial < 24; trial++) begin
      line = next_random() % NumLines;
      word = next_random() % 4;
      beat = trial % 2;
      drain();
      write = make_write(line, (trial % 4 == 1) ? 1 : 0);
      w_todo.push_back(write);
      w_fire = 1'b0;
      while (!w_fire) tick();

      case (trial % 4)
        0: position = data_bit(beat, word, next_random() % 64);
        1: position = check_bit(beat, word, next_random() % 8);
        2: position = poison_bit(beat);
        default: position = data_bit(beat, word, 5);
      endcase
      flip_write_ram(position);
      if (trial % 4 == 3) begin
        flip_write_ram(data_bit(beat, word, 50));
        model_poison[line][beat] = 1'b1;
      end

      a_todo.push_back(make_read(line));
      drain();
      expect_errors((trial % 4 == 3) ? ErrBufUncorr : ErrBufCorr, line, 1);
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    errors            = 0;
    a_checked         = 0;
    b_checked         = 0;
    writes_done       = 0;
    tick_count        = 0;
    next_tag          = 0;
    b_ready_percent   = 100;
    hint_drop_percent = 0;
    hint_spur_percent = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
    for (int unsigned line = 0; line < NumLines; line++) begin
      model_data[line]   = '0;
      model_poison[line] = '0;
      model_known[line]  = '0;
      writes_open[line]  = 0;
    end
    writes_open_total = 0;

    rst_n = 1'b0;
    @(negedge clk);
    reset_dut();
    prefill();
    test_latency();
    test_order();
    test_starvation();
    test_random(RandomCycles / 2, 24);
    test_random(RandomCycles / 2, NumLines);
    test_reset_in_traffic();
    test_errors();
    test_error_burst();
    test_write_ram_errors();

    $display("port A reads %0d, port B reads %0d, writes %0d, errors %0d", a_checked, b_checked,
             writes_done, errors);
    if (errors == 0 && a_checked > RandomCycles / 4 && b_checked > RandomCycles / 10) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
