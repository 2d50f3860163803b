// Slice smoke test: directed reads and writes through one slice against a golden line memory.
module ia_slice_tb;
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;

  localparam int unsigned SliceId      = 0;
  localparam int unsigned SetsPerSlice = ReducedSetsPerSlice;
  localparam int unsigned PaWidth      = ReducedPaWidth;
  localparam int unsigned SetBits      = $clog2(SetsPerSlice);
  localparam int unsigned MemLatency   = 24;
  localparam int unsigned OpTimeout    = 3000;
  localparam int unsigned Watchdog     = 400000;

  typedef logic [LineBits-1:0]  line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic                                init_done;
  logic                                req_valid;
  logic                                req_ready;
  slice_req_t                          req;
  logic         [WdLanes-1:0]          wd_valid;
  logic         [WdLanes-1:0]          wd_ready;
  wd_beat_t     [WdLanes-1:0]          wd;
  pool_idx_t    [WdLanes-1:0]          wd_entry;
  logic                                rsp_valid;
  logic                                rsp_ready;
  slice_rsp_t                          rsp;
  logic                                ack_valid;
  logic                                ack_ready;
  slice_ack_t                          ack;
  logic                                mem_aw_valid;
  logic                                mem_aw_ready;
  mem_ax_t                             mem_aw;
  logic                                mem_w_valid;
  logic                                mem_w_ready;
  mem_w_t                              mem_w;
  logic                                mem_b_valid;
  logic                                mem_b_ready;
  mem_b_t                              mem_b;
  logic                                mem_ar_valid;
  logic                                mem_ar_ready;
  mem_ax_t                             mem_ar;
  logic                                mem_r_valid;
  logic                                mem_r_ready;
  mem_r_t                              mem_r;
  slice_cfg_t                          cfg;
  quota_flags_t                        quota;
  occ_count_t   [NumParts-1:0]         occ;
  logic                                occ_approx;
  slice_stat_t                         stat;
  logic                                maint_done;
  err_event_t   [SliceErrSources-1:0]  err;
  logic                                hreq_valid;
  logic                                hreq_ready;
  hreq_msg_t                           hreq;
  logic                                hwb_valid;
  logic                                hwb_ready;
  hwb_msg_t                            hwb;
  logic                                hrsp_valid;
  logic                                hrsp_ready;
  hrsp_msg_t                           hrsp;
  logic                                dbi_valid;
  logic                                dbi_ready;
  dbi_msg_t                            dbi;
  logic                                drsp_valid;
  logic                                drsp_ready;
  drsp_msg_t                           drsp;
  logic                                ddat_valid;
  logic                                ddat_ready;
  ddat_msg_t                           ddat;
  logic [NumAgents-1:0][PartBits-1:0]  agent_part;

  ia_slice #(
    .SliceId     (SliceId),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .init_done_o   (init_done),
    .req_valid_i   (req_valid),
    .req_ready_o   (req_ready),
    .req_i         (req),
    .hreq_valid_i  (hreq_valid),
    .hreq_ready_o  (hreq_ready),
    .hreq_i        (hreq),
    .hwb_valid_i   (hwb_valid),
    .hwb_ready_o   (hwb_ready),
    .hwb_i         (hwb),
    .hrsp_valid_i  (hrsp_valid),
    .hrsp_ready_o  (hrsp_ready),
    .hrsp_i        (hrsp),
    .hdat_valid_i  (hdat_valid),
    .hdat_i        (hdat),
    .hdat_free_o   (hdat_free),
    .dbi_valid_o   (dbi_valid),
    .dbi_ready_i   (dbi_ready),
    .dbi_o         (dbi),
    .drsp_valid_o  (drsp_valid),
    .drsp_ready_i  (drsp_ready),
    .drsp_o        (drsp),
    .ddat_valid_o  (ddat_valid),
    .ddat_ready_i  (ddat_ready),
    .ddat_o        (ddat),
    .agent_part_i  (agent_part),
    .wd_valid_i    (wd_valid),
    .wd_ready_o    (wd_ready),
    .wd_i          (wd),
    .wd_entry_o    (wd_entry),
    .rsp_valid_o   (rsp_valid),
    .rsp_ready_i   (rsp_ready),
    .rsp_o         (rsp),
    .ack_valid_o   (ack_valid),
    .ack_ready_i   (ack_ready),
    .ack_o         (ack),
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
    .cfg_i         (cfg),
    .quota_i       (quota),
    .occ_o         (occ),
    .occ_approx_o  (occ_approx),
    .stat_o        (stat),
    .maint_done_o  (maint_done),
    .err_o         (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  int     errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ===========================================================================
  // HIT AND MISS EVENTS
  // ===========================================================================
  // Every accepted client request and every granted host request gives one
  // event in the cycle after the pass that decides it. Retried and replayed
  // passes give none. A host request is a miss if one of its passes
  // allocated the line.
  longint count_requests;
  longint count_hits;
  longint count_misses;
  longint count_failed;  // client passes retried, host request passes before the grant
  longint count_overrides;
  bit     event_due_q;
  bit     event_miss_q;
  bit     host_allocated;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_due_q    <= 1'b0;
      event_miss_q   <= 1'b0;
      host_allocated = 1'b0;
    end else begin
      bit client_pass;
      bit host_pass;
      bit granted;
      client_pass = dut.u_pipe.p2_valid && (dut.u_pipe.p2_src == SrcClient);
      host_pass   = dut.u_pipe.p2_valid && (dut.u_pipe.p2_src == SrcHreq);
      granted     = hreq_valid && hreq_ready;

      if (stat.hit && stat.miss) fail("one pass counted as a hit and a miss");
      if ((stat.hit || stat.miss) && !event_due_q) fail("hit or miss counted for a pass that decided nothing");
      if (!(stat.hit || stat.miss) && event_due_q) fail("deciding pass not counted");
      if (event_due_q && (stat.miss != event_miss_q)) begin
        fail($sformatf("pass counted as a %s", stat.miss ? "miss" : "hit"));
      end
      if (stat.hit) count_hits++;
      if (stat.miss) count_misses++;
      if (stat.quota_override) count_overrides++;
      if (req_valid && req_ready) count_requests++;
      if (granted) count_requests++;

      event_due_q  <= 1'b0;
      event_miss_q <= 1'b0;
      if (client_pass && dut.u_pipe.rq_done_retry) count_failed++;
      if (client_pass && !dut.u_pipe.rq_done_retry) begin
        event_due_q  <= 1'b1;
        event_miss_q <= dut.u_pipe.do_alloc && !dut.u_pipe.p2_hit;
      end
      if (host_pass && !granted) count_failed++;
      if (host_pass && granted) begin
        event_due_q  <= 1'b1;
        event_miss_q <= host_allocated || dut.u_pipe.do_alloc;
      end
      if (granted) begin
        host_allocated = 1'b0;
      end else if (host_pass && dut.u_pipe.do_alloc) begin
        host_allocated = 1'b1;
      end
    end
  end

  task automatic check_counts(string what);
    $display("  %s: %0d requests, %0d hits, %0d misses, %0d passes retried", what, count_requests,
             count_hits, count_misses, count_failed);
    if (count_hits + count_misses != count_requests) begin
      fail($sformatf("%s: %0d hits and %0d misses for %0d requests", what, count_hits, count_misses,
                     count_requests));
    end
  endtask

  // ===========================================================================
  // MEMORY MODEL
  // ===========================================================================
  line_data_t mem[la_t];
  int         mem_writes[la_t];

  function automatic line_data_t initial_data(la_t line);
    line_data_t d;
    for (int k = 0; k < LineBits / 32; k++) begin
      d[k*32+:32] = 32'(line) * 32'd2654435761 + 32'(k) * 32'h01010101;
    end
    return d;
  endfunction

  function automatic line_data_t mem_read(la_t line);
    return mem.exists(line) ? mem[line] : initial_data(line);
  endfunction

  // reads: in order, each burst due a fixed latency after its address
  int unsigned mem_latency = MemLatency;
  mem_ax_t     ar_queue[$];
  longint      ar_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_queue.delete();
      ar_due.delete();
      mem_ar_ready <= 1'b0;
    end else begin
      if (mem_ar_valid && mem_ar_ready) begin
        if (mem_ar.len != 8'd1 || mem_ar.burst != AxiBurstIncr || mem_ar.addr[LineOffsetBits-1:0] != '0)
          fail("memory read is not one aligned line");
        ar_queue.push_back(mem_ar);
        ar_due.push_back(cycle + longint'(mem_latency));
      end
      // registered, so it never changes at the edge that updates the queue
      mem_ar_ready <= (ar_queue.size() < 30);
    end
  end

  // Bursts that are due go back to back, so R can carry a line every two cycles.
  initial begin
    mem_r_valid = 1'b0;
    mem_r       = '0;
    forever begin
      @(posedge clk);
      while (rst_n && ar_queue.size() != 0 && ar_due[0] <= cycle) begin
        mem_ax_t    ar;
        line_data_t d;
        la_t        line;
        ar   = ar_queue.pop_front();
        void'(ar_due.pop_front());
        line = la_t'(ar.addr >> LineOffsetBits);
        d    = mem_read(line);
        for (int beat = 0; beat < BeatsPerLine; beat++) begin
          mem_r_valid  <= 1'b1;
          mem_r.id     <= ar.id;
          mem_r.data   <= d[beat*BeatBits+:BeatBits];
          mem_r.resp   <= AxiRespOkay;
          mem_r.last   <= (beat == BeatsPerLine - 1);
          mem_r.poison <= 1'b0;
          @(posedge clk);
          while (!mem_r_ready) @(posedge clk);
        end
      end
      mem_r_valid <= 1'b0;
    end
  end

  // writes: address and data in order, one response per burst
  mem_ax_t aw_queue[$];
  mem_b_t  b_queue[$];
  int      w_beat;
  bit      mem_b_hold;  // write responses held back

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      w_beat = 0;
      mem_aw_ready <= 1'b0;
      mem_w_ready  <= 1'b0;
      mem_b_valid  <= 1'b0;
      mem_b        <= '0;
    end else begin
      if (mem_w_valid && mem_w_ready) begin
        mem_ax_t    aw;
        la_t        line;
        line_data_t d;
        aw   = aw_queue[0];
        line = la_t'(aw.addr >> LineOffsetBits);
        d    = mem_read(line);
        for (int b = 0; b < BeatBytes; b++) begin
          if (mem_w.strb[b]) d[(w_beat*BeatBytes+b)*8+:8] = mem_w.data[b*8+:8];
        end
        if (mem_w.poison) fail($sformatf("memory write of line %h carries poison", line));
        mem[line] = d;
        if (mem_w.last != (w_beat == BeatsPerLine - 1)) fail("memory write last flag");
        if (mem_w.last) begin
          mem_b_t b;
          b.id   = aw.id;
          b.resp = AxiRespOkay;
          b_queue.push_back(b);
          void'(aw_queue.pop_front());
          w_beat = 0;
          mem_writes[line] = mem_writes.exists(line) ? mem_writes[line] + 1 : 1;
        end else begin
          w_beat++;
        end
      end
      if (mem_aw_valid && mem_aw_ready) begin
        if (mem_aw.len != 8'd1 || mem_aw.addr[LineOffsetBits-1:0] != '0) fail("memory write is not one aligned line");
        aw_queue.push_back(mem_aw);
      end
      if (mem_b_valid && mem_b_ready) void'(b_queue.pop_front());
      mem_aw_ready <= (aw_queue.size() < 7);
      mem_w_ready  <= (aw_queue.size() != 0);
      mem_b_valid  <= (b_queue.size() != 0) && !mem_b_hold;
      mem_b        <= (b_queue.size() != 0) ? b_queue[0] : '0;
    end
  end

  // ===========================================================================
  // CLIENT SIDE
  // ===========================================================================
  line_data_t golden[la_t];
  line_data_t rsp_data[int];
  logic [1:0] rsp_poison[int];
  int         rsp_count[int];
  int         ack_count[int];
  longint     rsp_cycle[int];

  function automatic line_data_t golden_read(la_t line);
    return golden.exists(line) ? golden[line] : initial_data(line);
  endfunction

  function automatic int key(port_t port, tid_t tid);
    return int'(port) * 64 + int'(tid);
  endfunction

  // output backpressure, on during the random phase
  int unsigned stall_pct;

  initial begin
    stall_pct = 0;
    rsp_ready = 1'b1;
    ack_ready = 1'b1;
    forever begin
      @(posedge clk);
      rsp_ready <= ($urandom_range(99) >= stall_pct);
      ack_ready <= ($urandom_range(99) >= stall_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      int k;
      k = key(rsp.port, rsp.tid);
      rsp_data[k]   = rsp.data;
      rsp_poison[k] = rsp.poison;
      rsp_count[k]  = rsp_count.exists(k) ? rsp_count[k] + 1 : 1;
      rsp_cycle[k]  = cycle;
    end
    if (rst_n && ack_valid && ack_ready) begin
      int k;
      k = key(ack.port, ack.tid);
      ack_count[k] = ack_count.exists(k) ? ack_count[k] + 1 : 1;
    end
  end

  // Addresses of this slice: the two low line bits are set from the fold of
  // the others, as the front end's hash would route them.
  function automatic la_t make_line(int unsigned tag, int unsigned set);
    la_t upper;
    upper = (la_t'(tag) << (2 + SetBits)) | (la_t'(set) << 2);
    upper &= la_t'((64'(1) << (PaWidth - LineOffsetBits)) - 1);
    return upper | la_t'(slice_t'(SliceId) ^ fold_slice(upper));
  endfunction

  // One driver per channel takes items from a queue, so several client
  // processes can share the request channel and the write-data lanes.
  typedef struct {
    slice_req_t r;
    int         id;
    bit         at_accept;  // golden updated and read value captured at acceptance
    line_data_t data;
    line_strb_t strb;
  } req_item_t;

  typedef struct {
    line_data_t data;
    line_strb_t strb;
    int         id;
  } line_item_t;

  req_item_t  req_items[$];
  line_item_t lane_items[WdLanes][$];
  bit         req_taken[int];
  line_data_t req_expected[int];
  pool_idx_t  lane_entry[int];
  int         next_item;

  // The slice orders requests to one line in acceptance order (reads may
  // pass reads), so the golden line at acceptance is what a read returns.
  function automatic void accepted(req_item_t item);
    req_taken[item.id] = 1'b1;
    if (item.at_accept) begin
      if (item.r.op == OpRead) begin
        req_expected[item.id] = golden_read(item.r.line);
      end else begin
        golden[item.r.line] = merge(golden_read(item.r.line), item.data, item.strb);
      end
    end
  endfunction

  initial begin
    req_valid = 1'b0;
    req       = '0;
    forever begin
      @(posedge clk);
      if (req_items.size() != 0 && rst_n) begin
        req       <= req_items[0].r;
        req_valid <= 1'b1;
        @(posedge clk);
        while (!req_ready) @(posedge clk);
        accepted(req_items[0]);
        void'(req_items.pop_front());
        while (req_items.size() != 0) begin
          req <= req_items[0].r;
          @(posedge clk);
          while (!req_ready) @(posedge clk);
          accepted(req_items[0]);
          void'(req_items.pop_front());
        end
        req_valid <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < WdLanes; lane++) begin : g_lane_driver
    initial begin
      wd_valid[lane] = 1'b0;
      wd[lane]       = '0;
      forever begin
        @(posedge clk);
        while (lane_items[lane].size() != 0 && rst_n) begin
          line_item_t item;
          item = lane_items[lane][0];
          for (int half = 0; half < BeatsPerLine; half++) begin
            wd[lane].data  <= item.data[half*BeatBits+:BeatBits];
            wd[lane].strb  <= item.strb[half*BeatBytes+:BeatBytes];
            wd[lane].half  <= 1'(half);
            wd[lane].last  <= (half == BeatsPerLine - 1);
            wd_valid[lane] <= 1'b1;
            @(posedge clk);
            while (!wd_ready[lane]) @(posedge clk);
            lane_entry[item.id] = wd_entry[lane];
          end
          void'(lane_items[lane].pop_front());
          if (lane_items[lane].size() == 0) wd_valid[lane] <= 1'b0;
        end
      end
    end
  end

  function automatic int queue_req(client_op_e op, la_t line, port_t port, tid_t tid, pool_idx_t pool,
                                   logic full, part_t part, bit at_accept = 1'b0,
                                   line_data_t data = '0, line_strb_t strb = '0);
    req_item_t item;
    item.at_accept = at_accept;
    item.data      = data;
    item.strb      = strb;
    item.r      = '0;
    item.r.op   = op;
    item.r.full = full;
    item.r.line = line;
    item.r.part = part;
    item.r.port = port;
    item.r.tid  = tid;
    item.r.pool = pool;
    item.id     = next_item++;
    req_items.push_back(item);
    return item.id;
  endfunction

  task automatic send_req(client_op_e op, la_t line, port_t port, tid_t tid, pool_idx_t pool, logic full,
                          part_t part = '0);
    int id;
    id = queue_req(op, line, port, tid, pool, full, part);
    while (!req_taken.exists(id)) @(posedge clk);
  endtask

  // Both beats of a write line on one lane; returns the pool entry.
  task automatic send_data(int lane, line_data_t data, line_strb_t strb, output pool_idx_t entry);
    line_item_t item;
    item.data = data;
    item.strb = strb;
    item.id   = next_item++;
    lane_items[lane].push_back(item);
    while (!lane_entry.exists(item.id)) @(posedge clk);
    // the entry is known once the second beat is taken
    while (lane_items[lane].size() != 0 && lane_items[lane][0].id == item.id) @(posedge clk);
    entry = lane_entry[item.id];
  endtask

  function automatic line_data_t merge(line_data_t old, line_data_t data, line_strb_t strb);
    line_data_t d = old;
    for (int b = 0; b < LineBytes; b++) if (strb[b]) d[b*8+:8] = data[b*8+:8];
    return d;
  endfunction

  int next_tid;

  function automatic tid_t new_tid();
    next_tid = (next_tid + 1) % 32;
    return tid_t'(next_tid);
  endfunction

  task automatic wait_rsp(port_t port, tid_t tid, int expected, string what);
    int waited = 0;
    int k = key(port, tid);
    while ((!rsp_count.exists(k) || rsp_count[k] < expected) && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= OpTimeout) fail($sformatf("%s: no response", what));
  endtask

  task automatic wait_ack(port_t port, tid_t tid, int expected, string what);
    int waited = 0;
    int k = key(port, tid);
    while ((!ack_count.exists(k) || ack_count[k] < expected) && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= OpTimeout) fail($sformatf("%s: no ack", what));
  endtask

  // One read, checked against the golden line; returns its latency in cycles
  // from the request handshake to the response.
  task automatic do_read(la_t line, string what, output int latency, input port_t port = 3'd4,
                         input part_t part = '0);
    tid_t   tid;
    int     k;
    int     prior;
    longint start;
    tid    = new_tid();
    k      = key(port, tid);
    prior = rsp_count.exists(k) ? rsp_count[k] : 0;
    send_req(OpRead, line, port, tid, '0, 1'b0, part);
    start = cycle;
    wait_rsp(port, tid, prior + 1, what);
    latency = int'(rsp_cycle[k] - start);
    if (rsp_data[k] !== golden_read(line)) begin
      fail($sformatf("%s: line %h data mismatch", what, line));
    end
    if (rsp_poison[k] !== 2'b00) fail($sformatf("%s: unexpected poison", what));
  endtask

  task automatic do_write(la_t line, line_data_t data, line_strb_t strb, string what, client_op_e op = OpWrite,
                          input port_t port = 3'd1, input part_t part = '0);
    tid_t      tid;
    pool_idx_t entry;
    int        k;
    int        prior;
    tid    = new_tid();
    k      = key(port, tid);
    prior = ack_count.exists(k) ? ack_count[k] : 0;
    send_data(0, data, strb, entry);
    send_req(op, line, port, tid, entry, strb == '1, part);
    golden[line] = merge(golden_read(line), data, strb);
    wait_ack(port, tid, prior + 1, what);
  endtask

  function automatic line_data_t random_line();
    line_data_t d;
    for (int k = 0; k < LineBits / 32; k++) d[k*32+:32] = $urandom;
    return d;
  endfunction

  function automatic line_strb_t random_strb();
    return {$urandom, $urandom};
  endfunction

  // ===========================================================================
  // CASES
  // ===========================================================================
  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  int lat;

  task automatic case_miss_fill_hit();
    la_t a;
    $display("case: read miss, fill, read hit");
    a = make_line(5, 10);
    do_read(a, "read miss", lat);
    $display("  miss latency %0d cycles", lat);
    settle(20);
    do_read(a, "read hit", lat);
    $display("MEASURED slice read-hit latency, request accepted to response: %0d cycles", lat);
    if (lat > 6) fail($sformatf("read hit took %0d cycles", lat));
  endtask

  task automatic case_write_hit();
    la_t a;
    $display("case: partial write hit, then read");
    a = make_line(5, 10);
    do_write(a, random_line(), random_strb(), "write hit");
    settle(10);
    do_read(a, "read after write hit", lat);
  endtask

  task automatic case_write_miss();
    la_t b;
    la_t c;
    $display("case: partial write miss, full write miss, stash");
    b = make_line(6, 11);
    do_write(b, random_line(), random_strb(), "partial write miss");
    settle(40);
    do_read(b, "read after partial write miss", lat);
    c = make_line(7, 12);
    do_write(c, random_line(), '1, "full write miss");
    settle(20);
    do_read(c, "read after full write miss", lat);
    c = make_line(8, 12);
    do_write(c, random_line(), '1, "stash miss", OpStash, 3'd0);
    settle(20);
    do_read(c, "read after stash", lat);
  endtask

  // Fill one set past its ways so that the dirty line is evicted and
  // written back; then read it again from memory.
  task automatic case_dirty_eviction();
    la_t d;
    la_t other;
    $display("case: eviction of a dirty line");
    d = make_line(100, 20);
    do_write(d, random_line(), '1, "dirty line");
    settle(20);
    for (int t = 0; t < 24; t++) begin
      other = make_line(200 + t, 20);
      do_read(other, "set filler", lat);
    end
    settle(100);
    if (!mem_writes.exists(d)) fail("dirty line was never written back");
    else if (mem[d] !== golden[d]) fail("written-back data differs");
    do_read(d, "read of evicted dirty line", lat);
  endtask

  // DR3: two partial writes of one resident line in consecutive cycles.
  task automatic case_two_partial_writes();
    la_t        e;
    line_data_t d0;
    line_data_t d1;
    line_strb_t s0;
    line_strb_t s1;
    pool_idx_t  entry0;
    pool_idx_t  entry1;
    tid_t       t0;
    tid_t       t1;
    $display("case: two partial writes of one line in consecutive cycles");
    e = make_line(300, 30);
    do_read(e, "make resident", lat);
    settle(20);
    d0 = random_line();
    d1 = random_line();
    s0 = random_strb();
    s1 = random_strb();
    send_data(0, d0, s0, entry0);
    send_data(0, d1, s1, entry1);
    t0 = new_tid();
    t1 = new_tid();
    void'(queue_req(OpWrite, e, 3'd2, t0, entry0, 1'b0, '0));
    void'(queue_req(OpWrite, e, 3'd2, t1, entry1, 1'b0, '0));
    golden[e] = merge(merge(golden_read(e), d0, s0), d1, s1);
    wait_ack(3'd2, t0, 1, "first partial write");
    wait_ack(3'd2, t1, 1, "second partial write");
    do_read(e, "read after two partial writes", lat);
  endtask

  // A read of a line in the cycle after the miss that evicts it: the read
  // must wait for the write-back and then see the written data.
  task automatic case_read_after_writeback();
    la_t  f;
    la_t  other;
    tid_t tid_filler;
    tid_t tid_read;
    int   k;
    $display("case: read right after the write-back of the same line");
    f = make_line(400, 40);
    do_write(f, random_line(), '1, "dirty line");
    settle(20);
    // every other way is read twice, so the dirty line has the highest RRPV
    for (int t = 0; t < NumWays - 1; t++) begin
      other = make_line(500 + t, 40);
      do_read(other, "set filler", lat);
      settle(10);
      do_read(other, "set filler hit", lat);
    end
    other      = make_line(600, 40);
    tid_filler = new_tid();
    tid_read   = new_tid();
    send_req(OpRead, other, 3'd5, tid_filler, '0, 1'b0);
    send_req(OpRead, f, 3'd6, tid_read, '0, 1'b0);
    wait_rsp(3'd5, tid_filler, 1, "evicting read");
    wait_rsp(3'd6, tid_read, 1, "read of the evicted line");
    k = key(3'd6, tid_read);
    if (!mem_writes.exists(f)) fail("dirty line was not written back");
    if (rsp_data.exists(k) && rsp_data[k] !== golden[f]) begin
      fail($sformatf("read of line %h right after its eviction returned stale data", f));
    end
    settle(50);
    do_read(f, "read after write-back", lat);
  endtask

  // Random traffic from all eight ports over a few sets. A line has either
  // one write or any number of reads in flight, so the golden line at issue
  // time is the expected value.
  int  line_readers[la_t];
  bit  line_writer[la_t];
  la_t random_lines[$];
  int  random_reads;
  int  random_writes;

  // A write that meets the line's pending fill and is retried until the
  // install is counted once.
  task automatic case_counted_once();
    la_t    b;
    tid_t   tid;
    longint hits;
    longint misses;
    longint failed;
    int     prior;
    $display("case: hit and miss events of a retried write");
    b      = make_line(9, 31);
    settle(20);
    hits   = count_hits;
    misses = count_misses;
    failed = count_failed;
    mem_latency = 80;
    begin
      pool_idx_t entry;
      line_data_t data;
      int k;
      data = random_line();
      send_data(0, data, '1, entry);
      tid = new_tid();
      k   = key(3'd1, tid);
      prior = ack_count.exists(k) ? ack_count[k] : 0;
      fork
        do_read(b, "read miss", lat, 3'd5);
        begin
          repeat (2) @(posedge clk);
          send_req(OpWrite, b, 3'd1, tid, entry, 1'b1);
        end
      join
      wait_ack(3'd1, tid, prior + 1, "write behind the fill");
      golden[b] = data;
    end
    mem_latency = MemLatency;
    settle(20);
    if (count_misses - misses != 1 || count_hits - hits != 1) begin
      fail($sformatf("write behind a fill: %0d hits and %0d misses, expected one of each",
                     count_hits - hits, count_misses - misses));
    end
    if (count_failed == failed) fail("write behind a fill was never retried");
    check_counts("after the retried write");
  endtask

  function automatic bit line_free(la_t line, bit write);
    if (line_writer.exists(line) && line_writer[line]) return 1'b0;
    if (write && line_readers.exists(line) && line_readers[line] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic random_agent(int port, int agent, int ops);
    for (int n = 0; n < ops; n++) begin
      la_t         line;
      int unsigned pick;
      int          k;
      int          prior;
      tid_t        tid;
      pool_idx_t   entry;
      line_data_t  data;
      line_strb_t  strb;
      client_op_e  op;
      bit          write;
      pick  = $urandom_range(99);
      write = (pick >= 50);
      line  = random_lines[$urandom_range(random_lines.size() - 1)];
      while (!line_free(line, write)) begin
        @(posedge clk);
        line = random_lines[$urandom_range(random_lines.size() - 1)];
      end
      tid = tid_t'(agent * 8 + n % 8);
      k   = key(port_t'(port), tid);
      if (!write) begin
        line_data_t expected;
        line_readers[line] = line_readers.exists(line) ? line_readers[line] + 1 : 1;
        expected = golden_read(line);
        prior    = rsp_count.exists(k) ? rsp_count[k] : 0;
        send_req(OpRead, line, port_t'(port), tid, '0, 1'b0, part_t'($urandom_range(3)));
        wait_rsp(port_t'(port), tid, prior + 1, "random read");
        if (rsp_data[k] !== expected) fail($sformatf("random read of line %h by port %0d: data mismatch", line, port));
        if (rsp_poison[k] !== 2'b00) fail("random read: unexpected poison");
        line_readers[line]--;
        random_reads++;
      end else begin
        line_writer[line] = 1'b1;
        data = random_line();
        strb = (pick < 75) ? random_strb() : '1;
        op   = (pick >= 90 && port < 2) ? OpStash : OpWrite;
        if (op == OpStash) strb = '1;
        prior = ack_count.exists(k) ? ack_count[k] : 0;
        send_data(port % 2, data, strb, entry);
        golden[line] = merge(golden_read(line), data, strb);
        send_req(op, line, port_t'(port), tid, entry, strb == '1, part_t'($urandom_range(3)));
        wait_ack(port_t'(port), tid, prior + 1, "random write");
        line_writer[line] = 1'b0;
        random_writes++;
      end
      repeat ($urandom_range(2)) @(posedge clk);
    end
  endtask

  // pipeline statistics, read through the hierarchy
  int stat_retry;
  int stat_coal;
  int stat_bypass;
  int stat_through;
  int stat_victim;
  int stat_rq_peak;
  int stat_rq_full;
  int stat_withhold;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pipe.rq_done_valid && dut.u_pipe.rq_done_retry) stat_retry++;
      if (dut.coal_valid && dut.coal_accept) stat_coal++;
      if (dut.alloc_valid && dut.alloc.kind == TrkReadBypass) stat_bypass++;
      if (dut.alloc_valid && dut.alloc.kind == TrkWriteThrough) stat_through++;
      if (dut.alloc_valid && dut.alloc.victim_valid) stat_victim++;
      if (int'(dut.u_pipe.rq_count) > stat_rq_peak) stat_rq_peak = int'(dut.u_pipe.rq_count);
      if (!dut.u_pipe.rq_free_valid) stat_rq_full++;
      if (dut.u_pipe.u_dec.wh_trk_q || dut.u_pipe.u_dec.wh_pool_q) stat_withhold++;
    end
  end

  // Operations on one line overlap freely here: every request is checked
  // against the golden line as it stood when the slice accepted it.
  task automatic shared_agent(int port, int agent, int ops);
    for (int n = 0; n < ops; n++) begin
      la_t         line;
      int unsigned pick;
      int          k;
      int          prior;
      int          id;
      tid_t        tid;
      pool_idx_t   entry;
      line_data_t  data;
      line_strb_t  strb;
      client_op_e  op;
      pick = $urandom_range(99);
      line = random_lines[$urandom_range(random_lines.size() - 1)];
      tid  = tid_t'(agent * 8 + n % 8);
      k    = key(port_t'(port), tid);
      if (pick < 50) begin
        prior = rsp_count.exists(k) ? rsp_count[k] : 0;
        id    = queue_req(OpRead, line, port_t'(port), tid, '0, 1'b0, part_t'($urandom_range(3)), 1'b1);
        while (!req_taken.exists(id)) @(posedge clk);
        wait_rsp(port_t'(port), tid, prior + 1, "shared read");
        if (rsp_data[k] !== req_expected[id]) fail($sformatf("shared read of line %h by port %0d: data mismatch", line, port));
        if (rsp_poison[k] !== 2'b00) fail("shared read: unexpected poison");
        random_reads++;
      end else begin
        data = random_line();
        strb = (pick < 80) ? random_strb() : '1;
        op   = (pick >= 90 && port < 2) ? OpStash : OpWrite;
        if (op == OpStash) strb = '1;
        prior = ack_count.exists(k) ? ack_count[k] : 0;
        send_data(port % 2, data, strb, entry);
        id = queue_req(op, line, port_t'(port), tid, entry, strb == '1, part_t'($urandom_range(3)), 1'b1, data, strb);
        while (!req_taken.exists(id)) @(posedge clk);
        wait_ack(port_t'(port), tid, prior + 1, "shared write");
        random_writes++;
      end
      repeat ($urandom_range(2)) @(posedge clk);
    end
  endtask

  task automatic case_shared(int ops_per_port, int lines, int unsigned latency, int agents);
    $display("case: overlapping traffic, 8 ports x %0d streams, %0d operations per port, %0d lines in 2 sets, memory latency %0d",
             agents, ops_per_port, lines, latency);
    random_lines.delete();
    for (int t = 0; t < lines; t++) random_lines.push_back(make_line(2000 + t, 90 + (t % 2) * 8));
    random_reads  = 0;
    random_writes = 0;
    stall_pct     = 20;
    mem_latency   = latency;
    for (int port = 0; port < NumPorts; port++) begin
      for (int agent = 0; agent < agents; agent++) begin
        fork
          automatic int p = port;
          automatic int a = agent;
          shared_agent(p, a, ops_per_port / agents);
        join_none
      end
    end
    wait fork;
    stall_pct = 0;
    settle(300);
    foreach (random_lines[i]) do_read(random_lines[i], "final read-back", lat);
    $display("  reads %0d, writes %0d", random_reads, random_writes);
  endtask

  task automatic case_random(int ops_per_port, int sets, int lines_per_set, int unsigned latency, int agents);
    $display("case: random traffic, 8 ports x %0d streams, %0d operations per port, %0d sets of %0d lines, memory latency %0d",
             agents, ops_per_port, sets, lines_per_set, latency);
    random_lines.delete();
    for (int set = 0; set < sets; set++) begin
      for (int t = 0; t < lines_per_set; t++) random_lines.push_back(make_line(1000 + t, 60 + set * 8 + (set % 2)));
    end
    random_reads  = 0;
    random_writes = 0;
    stat_retry    = 0;
    stat_coal     = 0;
    stat_bypass   = 0;
    stat_through  = 0;
    stat_victim   = 0;
    stat_rq_peak  = 0;
    stat_rq_full  = 0;
    stat_withhold = 0;
    stall_pct     = 20;
    mem_latency   = latency;
    for (int port = 0; port < NumPorts; port++) begin
      for (int agent = 0; agent < agents; agent++) begin
        fork
          automatic int p = port;
          automatic int a = agent;
          random_agent(p, a, ops_per_port / agents);
        join_none
      end
    end
    wait fork;
    stall_pct = 0;
    settle(300);
    // every line read back once more
    foreach (random_lines[i]) do_read(random_lines[i], "final read-back", lat);
    $display("  random reads %0d, writes %0d", random_reads, random_writes);
    $display("  passes retried %0d, coalesced %0d, bypass reads %0d, write-throughs %0d, dirty victims %0d",
             stat_retry, stat_coal, stat_bypass, stat_through, stat_victim);
    $display("  retry queue peak %0d, cycles with the queue full %0d, withhold cycles %0d",
             stat_rq_peak, stat_rq_full, stat_withhold);
  endtask

  // Back-to-back hit reads to resident lines in consecutive sets, so every
  // tag and data bank is used in turn.
  task automatic case_hit_rate();
    la_t    lines[64];
    int     ids[256];
    longint first;
    longint last;
    $display("case: back-to-back read hits");
    for (int i = 0; i < 64; i++) begin
      lines[i] = make_line(800, 128 + i);
      do_read(lines[i], "make resident", lat);
    end
    settle(50);
    for (int i = 0; i < 256; i++) begin
      ids[i] = queue_req(OpRead, lines[i % 64], port_t'(i / 32), tid_t'(i % 32), '0, 1'b0, '0, 1'b1);
    end
    while (!req_taken.exists(ids[0])) @(posedge clk);
    first = cycle;
    while (!req_taken.exists(ids[255])) @(posedge clk);
    last = cycle;
    settle(50);
    for (int i = 0; i < 256; i++) begin
      int k = key(port_t'(i / 32), tid_t'(i % 32));
      if (!rsp_data.exists(k) || rsp_data[k] !== req_expected[ids[i]]) fail("back-to-back hit data mismatch");
    end
    $display("MEASURED slice hit-read acceptance: 256 requests in %0d cycles (%0.2f per cycle)",
             last - first + 1, 256.0 / real'(last - first + 1));
  endtask

  // Tag errors injected through the tag RAM backdoor. The sets used here are
  // in bank 0, where the row is set / 8, and the line sits in way 0.
  localparam int unsigned TagEntryTagBit = TagEntryBits - TagBits;  // lowest tag bit in a word

  task automatic flip_tag_bit(int unsigned set, int unsigned way, int unsigned bit_index);
    dut.u_tag_array.gen_bank[0].u_ram.backdoor_flip(set / 8, way * TagWordBits + bit_index);
  endtask

  function automatic bit saw_event(err_kind_e kind, int unsigned set);
    foreach (tag_events[i]) begin
      if (tag_events[i].kind == kind && int'(tag_events[i].set) == int'(set)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic case_tag_errors();
    la_t  l;
    la_t  m;
    la_t  n;
    tid_t tid;
    int   k;
    int   prior;
    $display("case: correctable tag error, uncorrectable tag error on a dirty line, patrol scrub");
    errors_expected = 1'b1;
    tag_events.delete();

    // correctable: the hit is cancelled, the row corrected and the read replayed
    l = make_line(700, 16);
    do_read(l, "line for a correctable error", lat);
    settle(20);
    flip_tag_bit(16, 0, TagEntryTagBit + 3);
    do_read(l, "read over a correctable tag error", lat);
    settle(5);
    if (!saw_event(ErrTagCorr, 16)) fail("no corrected tag error reported");
    do_read(l, "read after the correction", lat);

    // uncorrectable on a dirty line: the way is disabled and a later miss to
    // the set returns poison
    m = make_line(701, 24);
    do_write(m, random_line(), '1, "dirty line for an uncorrectable error");
    settle(20);
    flip_tag_bit(24, 0, TagEntryTagBit + 1);
    flip_tag_bit(24, 0, TagEntryTagBit + 5);
    tid   = new_tid();
    k     = key(3'd4, tid);
    prior = rsp_count.exists(k) ? rsp_count[k] : 0;
    send_req(OpRead, m, 3'd4, tid, '0, 1'b0);
    wait_rsp(3'd4, tid, prior + 1, "read over an uncorrectable tag error");
    if (!saw_event(ErrTagUncorr, 24)) fail("no uncorrectable tag error reported");
    if (rsp_poison.exists(k) && rsp_poison[k] !== 2'b11) fail("miss to a listed set was not poisoned");
    if (!occ_approx) fail("occupancy not marked approximate");
    golden.delete(m);

    // patrol scrub finds a flipped bit in a set nobody reads
    n = make_line(702, 32);
    do_read(n, "line for the scrubber", lat);
    settle(20);
    flip_tag_bit(32, 0, TagEntryTagBit + 7);
    cfg.scrub_interval = 16'd4;
    cfg.scrub_enable   = 1'b1;
    begin
      int waited = 0;
      while (!saw_event(ErrTagCorr, 32) && waited < 4 * SetsPerSlice * 4) begin
        @(posedge clk);
        waited++;
      end
      if (!saw_event(ErrTagCorr, 32)) fail("patrol scrub did not find the flipped bit");
      else $display("  scrub reached the set after %0d cycles", waited);
    end
    cfg.scrub_enable = 1'b0;
    do_read(n, "read after the scrub", lat);

    // clearing the table ends the poison on the set
    cfg.errset_clear = 1'b1;
    @(posedge clk);
    cfg.errset_clear = 1'b0;
    settle(5);
    errors_expected = 1'b0;
  endtask

  function automatic int count_events(err_kind_e kind);
    int found = 0;
    foreach (tag_events[i]) if (tag_events[i].kind == kind) found++;
    return found;
  endfunction

  // Uncorrectable tag errors in more sets than a small error-set table holds.
  // A set that did not fit is reported as a full table, and every set that
  // did fit must poison its misses until the clear.
  task automatic case_errset_full();
    localparam int unsigned NumSets = 8;
    int unsigned sets[NumSets] = '{48, 56, 64, 72, 80, 88, 104, 112};
    bit          listed[NumSets];
    int          listed_count;
    la_t         l;
    tid_t        tid;
    int          k;
    int          prior;
    int          full_before;
    $display("case: uncorrectable tag errors beyond the error-set table");
    errors_expected = 1'b1;
    tag_events.delete();
    listed_count = 0;

    foreach (sets[i]) begin
      l = make_line(710 + i, sets[i]);
      do_read(l, "line for an uncorrectable error", lat);
      settle(20);
      flip_tag_bit(sets[i], 0, TagEntryTagBit + 2);
      flip_tag_bit(sets[i], 0, TagEntryTagBit + 6);
      full_before = count_events(ErrErrsetFull);
      tid   = new_tid();
      k     = key(3'd4, tid);
      prior = rsp_count.exists(k) ? rsp_count[k] : 0;
      send_req(OpRead, l, 3'd4, tid, '0, 1'b0);
      wait_rsp(3'd4, tid, prior + 1, "read over an uncorrectable tag error");
      settle(5);
      if (!saw_event(ErrTagUncorr, sets[i])) fail($sformatf("set %0d: no uncorrectable error", sets[i]));
      listed[i] = (count_events(ErrErrsetFull) == full_before);
      if (listed[i]) listed_count++;
    end
    if (!listed[0]) fail("an empty error-set table did not take a set");
    if (listed_count == NumSets) $display("  all %0d sets fit in the table", NumSets);
    else $display("  %0d of %0d sets listed, the rest reported full", listed_count, NumSets);

    // a miss to each set: poison where listed, memory data elsewhere
    foreach (sets[i]) begin
      l = make_line(720 + i, sets[i]);
      if (listed[i]) begin
        tid   = new_tid();
        k     = key(3'd4, tid);
        prior = rsp_count.exists(k) ? rsp_count[k] : 0;
        send_req(OpRead, l, 3'd4, tid, '0, 1'b0);
        wait_rsp(3'd4, tid, prior + 1, "miss to a listed set");
        if (rsp_poison[k] !== 2'b11) fail($sformatf("miss to listed set %0d was not poisoned", sets[i]));
      end else begin
        do_read(l, "miss to a set left out of the table", lat);
      end
    end

    cfg.errset_clear = 1'b1;
    @(posedge clk);
    cfg.errset_clear = 1'b0;
    settle(5);
    do_read(make_line(730, sets[0]), "miss after the clear", lat);
    errors_expected = 1'b0;
  endtask

  // Read misses to new lines offered at one every two cycles with 45-cycle
  // memory. Every response is checked, and the slice must send the misses to
  // memory at the offered rate.
  localparam int unsigned TputLines  = 2000;
  localparam int unsigned TputWarm   = 300;
  localparam real         TputTarget = 0.5;

  bit         tput_on;
  la_t        tput_line[int][$];
  int         tput_rsps;
  longint     tput_ar;

  always @(posedge clk) begin
    if (rst_n && tput_on && rsp_valid && rsp_ready) begin
      int k;
      k = key(rsp.port, rsp.tid);
      if (!tput_line.exists(k) || tput_line[k].size() == 0) begin
        fail($sformatf("throughput: response to port %0d tid %0d with no read outstanding", rsp.port, rsp.tid));
      end else begin
        la_t line;
        line = tput_line[k].pop_front();
        if (rsp.data !== golden_read(line)) fail($sformatf("throughput: line %h data mismatch", line));
        if (rsp.poison !== 2'b00) fail($sformatf("throughput: line %h unexpected poison", line));
        tput_rsps++;
      end
    end
    if (rst_n && mem_ar_valid && mem_ar_ready) tput_ar++;
  end

  task automatic case_miss_throughput();
    longint start;
    longint window_start;
    longint window_end;
    longint ar_start;
    longint ar_end;
    int     waited;
    real    rate;
    $display("case: read misses offered at %0.2f per cycle, memory latency 45", TputTarget);
    mem_latency = 45;
    stall_pct   = 0;
    tput_rsps   = 0;
    tput_line.delete();
    tput_on = 1'b1;
    start        = cycle;
    window_start = start + TputWarm;
    ar_start     = 0;
    for (int i = 0; i < TputLines; i++) begin
      la_t   line;
      port_t port;
      tid_t  tid;
      int    k;
      line = make_line(3000 + i / SetsPerSlice, i % SetsPerSlice);
      port = port_t'(i % NumPorts);
      tid  = tid_t'((i / NumPorts) % 32);
      k    = key(port, tid);
      if (tput_line.exists(k) && tput_line[k].size() != 0) fail("throughput: port and tid reused while outstanding");
      tput_line[k].push_back(line);
      void'(queue_req(OpRead, line, port, tid, '0, 1'b0, '0));
      repeat (2) begin
        @(posedge clk);
        if (cycle == window_start) ar_start = tput_ar;
      end
    end
    window_end = cycle;
    ar_end     = tput_ar;
    waited     = 0;
    while (tput_rsps < int'(TputLines) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    tput_on = 1'b0;
    if (tput_rsps != int'(TputLines)) fail($sformatf("throughput: %0d of %0d reads answered", tput_rsps, TputLines));
    rate = real'(ar_end - ar_start) / real'(window_end - window_start);
    $display("MEASURED slice miss throughput: %0.3f lines per cycle to memory of %0.2f offered, memory latency 45",
             rate, TputTarget);
    if (rate < 0.95 * TputTarget) fail($sformatf("slice sustains %0.3f read misses per cycle", rate));
    mem_latency = MemLatency;
  endtask

  // ===========================================================================
  // HOST AGENTS
  // ===========================================================================
  // Eight agents that follow the host agent rules. Each inbound channel is a
  // queue whose head waits at the slice until it is taken; data beats go out
  // on their own, at most 16 beats ahead of the slice's frees.
  localparam int HostI = 0;
  localparam int HostS = 1;
  localparam int HostE = 2;
  localparam int HostM = 3;
  localparam int HdatCreditsTb = 16;

  typedef struct {
    int         st;
    line_data_t val;
    bit         req_out;
    bit         go_seen;
    bit         wb_out;
    bit         bi_held;
    bit         bi_data;
    int         bi_count;
  } host_line_t;

  host_line_t hl[NumAgents][la_t];
  hreq_msg_t  hreq_q[$];
  hwb_msg_t   hwb_q[$];
  hrsp_msg_t  hrsp_q[$];
  la_t        host_lines[$];
  hdat_msg_t  beat_q[$];
  int         hdat_credit;
  logic       hdat_valid;
  hdat_msg_t  hdat;
  logic       hdat_free;
  line_data_t history[la_t][$];  // values each line took, in order
  bit         host_on;
  bit         host_write_open[la_t];  // a client write of the line is in flight
  line_data_t host_write_old[la_t];
  int         host_go_count;
  int         host_bi_count;
  int         host_wbcmp_count;
  int         host_fill_count;
  int         host_victim_count;
  int         host_reserved_count;
  way_t       host_fill_way[la_t];
  int         host_full_cycles;
  bit         client_done;

  always @(posedge clk) begin
    if (rst_n && dut.alloc_valid && dut.alloc.kind == TrkHostFill) host_fill_count++;
    if (rst_n && dut.u_pipe.evict_valid) host_victim_count++;
    if (rst_n && dut.alloc_valid && dut.alloc.kind == TrkHostFill) host_fill_way[dut.alloc.line] = dut.alloc.way;
    if (rst_n && dut.alloc_valid && dut.alloc_host && dut.alloc_idx == trk_idx_t'(TrackerEntries - 1))
      host_reserved_count++;
    if (rst_n && host_on && dut.trk_free == '0) host_full_cycles++;
  end

  // a GO whose beats are still arriving
  bit         go_open;
  drsp_msg_t  go_msg;
  line_data_t go_data;
  int         go_beats;

  function automatic host_line_t hget(int a, la_t line);
    host_line_t e;
    if (hl[a].exists(line)) return hl[a][line];
    e = '{default: 0};
    return e;
  endfunction

  initial begin
    hreq_valid = 1'b0;
    hwb_valid  = 1'b0;
    hrsp_valid = 1'b0;
    hreq       = '0;
    hwb        = '0;
    hrsp       = '0;
    dbi_ready  = 1'b1;
    drsp_ready = 1'b1;
    ddat_ready = 1'b1;
    agent_part = '0;
    host_on    = 1'b0;
    hdat_valid = 1'b0;
    hdat       = '0;
    hdat_credit = HdatCreditsTb;
  end

  // data beats, one a cycle with gaps, within the credits. The host port
  // returns a beat's credit when the beat arrives, and the slice reports each
  // data slot it frees, one per data-carrying message.
  int host_data_msgs;
  int host_slots_freed;

  always @(posedge clk) begin
    if (rst_n) begin
      int give;
      give = 0;
      if (hdat_valid) give = 1;
      if (hdat_free) host_slots_freed++;
      if (host_slots_freed > host_data_msgs) fail("more host data slots freed than messages sent");
      if (beat_q.size() != 0 && hdat_credit + give > 0 && ($urandom_range(2) != 0)) begin
        int pick;
        pick = (beat_q.size() > 1 && $urandom_range(3) == 0) ? 1 : 0;
        hdat        <= beat_q[pick];
        hdat_valid  <= 1'b1;
        beat_q.delete(pick);
        hdat_credit = hdat_credit + give - 1;
      end else begin
        hdat_valid  <= 1'b0;
        hdat_credit = hdat_credit + give;
      end
      if (hdat_credit > HdatCreditsTb) fail("more HDAT space freed than used");
    end
  end

  task automatic send_beats(int a, la_t line, line_data_t data);
    hdat_msg_t b0;
    hdat_msg_t b1;
    host_data_msgs++;
    b0.agent  = agent_t'(a);
    b0.line   = line;
    b0.half   = 1'b0;
    b0.poison = 1'b0;
    b0.data   = data[BeatBits-1:0];
    b1        = b0;
    b1.half   = 1'b1;
    b1.data   = data[LineBits-1:BeatBits];
    if ($urandom_range(1) == 1) begin
      beat_q.push_back(b1);
      beat_q.push_back(b0);
    end else begin
      beat_q.push_back(b0);
      beat_q.push_back(b1);
    end
  endtask

  function automatic void note_value(la_t line, line_data_t value);
    golden[line] = value;
    history[line].push_back(value);
  endfunction

  // channel heads, held until taken
  always @(posedge clk) begin
    if (rst_n) begin
      if (hreq_valid && hreq_ready) void'(hreq_q.pop_front());
      if (hwb_valid && hwb_ready) void'(hwb_q.pop_front());
      if (hrsp_valid && hrsp_ready) void'(hrsp_q.pop_front());
      hreq_valid <= (hreq_q.size() != 0);
      hwb_valid  <= (hwb_q.size() != 0);
      hrsp_valid <= (hrsp_q.size() != 0);
      if (hreq_q.size() != 0) hreq <= hreq_q[0];
      if (hwb_q.size() != 0) hwb <= hwb_q[0];
      if (hrsp_q.size() != 0) hrsp <= hrsp_q[0];
      dbi_ready  <= !host_on || ($urandom_range(99) >= 20);
      drsp_ready <= !host_on || ($urandom_range(99) >= 20);
      ddat_ready <= !host_on || ($urandom_range(99) >= 20);
    end
  end

  task automatic host_answer(int a, la_t line, bit data_snoop);
    host_line_t e;
    hrsp_msg_t  m;
    e       = hget(a, line);
    m.agent = agent_t'(a);
    m.line  = line;
    if (e.st == HostM) begin
      m.op = (data_snoop && ($urandom_range(1) == 1)) ? HrspRspSFwdM : HrspRspIFwdM;
      send_beats(a, line, e.val);
      e.st = (m.op == HrspRspSFwdM) ? HostS : HostI;
    end else if (data_snoop && e.st != HostI && ($urandom_range(1) == 1)) begin
      m.op = HrspRspS;
      e.st = HostS;
    end else begin
      m.op = HrspRspI;
      e.st = HostI;
    end
    hl[a][line] = e;
    hrsp_q.push_back(m);
  endtask

  // outbound messages
  always @(posedge clk) begin
    if (rst_n && dbi_valid && dbi_ready) begin
      host_line_t e;
      e = hget(dbi.agent, dbi.line);
      e.bi_count++;
      if (e.bi_count > 1) fail($sformatf("second back-invalidate to agent %0d line %h", dbi.agent, dbi.line));
      host_bi_count++;
      if (e.wb_out) begin
        e.bi_held = 1'b1;
        e.bi_data = (dbi.op == DbiSnpData);
        hl[dbi.agent][dbi.line] = e;
      end else begin
        hl[dbi.agent][dbi.line] = e;
        host_answer(dbi.agent, dbi.line, dbi.op == DbiSnpData);
      end
    end
    if (rst_n && drsp_valid && drsp_ready) begin
      host_line_t e;
      e = hget(drsp.agent, drsp.line);
      if (drsp.op == DrspWbCmp) begin
        if (!e.wb_out) fail($sformatf("WbCmp to agent %0d line %h with no writeback", drsp.agent, drsp.line));
        e.wb_out = 1'b0;
        host_wbcmp_count++;
        hl[drsp.agent][drsp.line] = e;
        if (e.bi_held) begin
          e.bi_held = 1'b0;
          hl[drsp.agent][drsp.line] = e;
          host_answer(drsp.agent, drsp.line, e.bi_data);
        end
      end else begin
        if (!e.req_out) fail($sformatf("GO to agent %0d line %h with no request", drsp.agent, drsp.line));
        if (go_open) fail("GO before the beats of the previous one");
        go_open  = 1'b1;
        go_msg   = drsp;
        go_beats = 0;
      end
    end
    if (rst_n && ddat_valid && ddat_ready) begin
      if (!go_open) fail("DDAT beat with no GO");
      if (ddat.agent != go_msg.agent || ddat.line != go_msg.line) fail("DDAT beat of another GO");
      if (ddat.half != 1'(go_beats)) fail("DDAT beats out of order");
      if (ddat.poison) fail("GO data poisoned");
      go_data[ddat.half*BeatBits+:BeatBits] = ddat.data;
      go_beats++;
      if (go_beats == 2) begin
        host_line_t e;
        la_t        l;
        l = go_msg.line;
        e = hget(go_msg.agent, l);
        if (go_data !== golden_read(l)
            && !(host_write_open.exists(l) && host_write_open[l] && go_data === host_write_old[l]))
          fail($sformatf("GO data of line %h differs from the last write", l));
        e.req_out = 1'b0;
        e.go_seen = 1'b1;
        e.st      = (go_msg.op == DrspGoE) ? HostE : HostS;
        e.val     = go_data;
        hl[go_msg.agent][l] = e;
        go_open = 1'b0;
        host_go_count++;
      end
    end
  end

  // responses taken: the back-invalidate is answered
  always @(posedge clk) begin
    if (rst_n && hrsp_valid && hrsp_ready && hrsp.op != HrspGoAck) begin
      host_line_t e;
      e = hget(hrsp.agent, hrsp.line);
      e.bi_count--;
      hl[hrsp.agent][hrsp.line] = e;
    end
  end

  task automatic host_agent_step(bit may_request);
    int         a;
    la_t        l;
    host_line_t e;
    a = $urandom_range(NumAgents - 1);
    l = host_lines[$urandom_range(host_lines.size() - 1)];
    e = hget(a, l);
    if (e.go_seen) begin
      hrsp_msg_t m;
      m.agent   = agent_t'(a);
      m.op      = HrspGoAck;
      m.line    = l;
      e.go_seen = 1'b0;
      hrsp_q.push_back(m);
    end else if (e.req_out || e.wb_out) begin
      return;
    end else if (may_request && (e.st == HostI || ($urandom_range(2) == 0))) begin
      hreq_msg_t m;
      m.agent   = agent_t'(a);
      m.op      = (e.st == HostS || $urandom_range(1) == 1) ? HreqRdOwn : HreqRdShared;
      m.line    = l;
      e.req_out = 1'b1;
      hreq_q.push_back(m);
    end else if ((e.st == HostE || e.st == HostM) && ($urandom_range(1) == 1)
                 && !(host_write_open.exists(l) && host_write_open[l])) begin
      e.st  = HostM;
      e.val = random_line();
      note_value(l, e.val);
    end else if (e.st != HostI) begin
      if (e.st == HostM || $urandom_range(1) == 1) begin
        hwb_msg_t m;
        m.agent  = agent_t'(a);
        m.op     = (e.st == HostM) ? HwbDirtyEvict : HwbCleanEvict;
        m.line   = l;
        e.wb_out = 1'b1;
        hwb_q.push_back(m);
        if (e.st == HostM) send_beats(a, l, e.val);
      end
      e.st = HostI;
    end
    hl[a][l] = e;
  endtask

  // A read beside modifying agents may return any value the line took from
  // its issue to its response.
  task automatic host_read(la_t l);
    tid_t tid;
    int   k;
    int   prior;
    int   first;
    bit   found;
    tid   = new_tid();
    k     = key(3'd5, tid);
    prior = rsp_count.exists(k) ? rsp_count[k] : 0;
    if (!history.exists(l)) history[l].push_back(golden_read(l));
    first = history[l].size() - 1;
    send_req(OpRead, l, 3'd5, tid, '0, 1'b0);
    wait_rsp(3'd5, tid, prior + 1, "read beside host agents");
    found = 1'b0;
    for (int i = first; i < history[l].size(); i++) if (rsp_data[k] === history[l][i]) found = 1'b1;
    if (!found) fail($sformatf("read of line %h beside host agents returned a value it never held", l));
    if (rsp_poison[k] !== 2'b00) fail("read beside host agents: unexpected poison");
  endtask

  // no agent may keep a copy older than a completed client write
  task automatic host_check_copies(la_t l);
    for (int a = 0; a < NumAgents; a++) begin
      host_line_t e;
      e = hget(a, l);
      if (e.st != HostI && e.val !== golden_read(l))
        fail($sformatf("agent %0d keeps a stale copy of line %h after a client write", a, l));
    end
  endtask

  task automatic host_client(int ops);
    for (int n = 0; n < ops; n++) begin
      la_t l;
      l = host_lines[$urandom_range(host_lines.size() - 1)];
      if ($urandom_range(99) < 55) begin
        host_read(l);
      end else begin
        line_data_t data;
        line_strb_t strb;
        client_op_e op;
        data = random_line();
        strb = ($urandom_range(1) == 1) ? line_strb_t'('1) : random_strb();
        op   = (strb == '1 && $urandom_range(2) == 0) ? OpStash : OpWrite;
        host_write_open[l] = 1'b1;
        host_write_old[l]  = golden_read(l);
        do_write(l, data, strb, "write beside host agents", op, 3'd0);
        history[l].push_back(golden_read(l));
        host_write_open[l] = 1'b0;
        host_check_copies(l);
      end
      repeat ($urandom_range(6)) @(posedge clk);
    end
  endtask

  // Thirty-two client read misses to other sets under a slow memory fill the
  // tracker, so host data must take the entry reserved for it.
  task automatic host_pressure(int rounds);
    int unsigned saved;
    saved       = mem_latency;
    mem_latency = 400;
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < 32; i++) begin
        fork
          automatic int n = i;
          automatic int round = r;
          begin
            la_t  l;
            tid_t tid;
            int   k;
            int   prior;
            l     = make_line(5000 + round * 32 + n, 200 + n % 16);
            tid   = tid_t'(32 + n);
            k     = key(3'd6, tid);
            prior = rsp_count.exists(k) ? rsp_count[k] : 0;
            send_req(OpRead, l, 3'd6, tid, '0, 1'b0);
            wait_rsp(3'd6, tid, prior + 1, "read under tracker pressure");
            if (rsp_data[k] !== golden_read(l)) fail($sformatf("read of line %h under tracker pressure: data mismatch", l));
          end
        join_none
      end
      wait fork;
    end
    mem_latency = saved;
  endtask

  // An agent holds a line modified when its tag entry is lost to an
  // uncorrectable error. Its DirtyEvict then finds the line neither resident
  // nor held: the data goes to memory, WbCmp answers it and ErrOrphanWb is
  // logged.
  task automatic case_host_tag_error();
    la_t        h;
    hreq_msg_t  rq;
    hwb_msg_t   wb;
    host_line_t e;
    line_data_t value;
    int         waited;
    $display("case: uncorrectable tag error on a line a host agent holds modified");
    h = make_line(3900, 48);
    errors_expected = 1'b1;
    host_errors_expected = 1'b1;
    tag_events.delete();
    host_events.delete();

    rq.agent = 3'd2;
    rq.op    = HreqRdOwn;
    rq.line  = h;
    e        = hget(2, h);
    e.req_out = 1'b1;
    hl[2][h]  = e;
    hreq_q.push_back(rq);
    waited = 0;
    while (!hget(2, h).go_seen && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (!hget(2, h).go_seen) fail("RdOwn of the line was not granted");
    e         = hget(2, h);
    e.go_seen = 1'b0;
    e.st      = HostM;
    value     = random_line();
    e.val     = value;
    hl[2][h]  = e;
    note_value(h, value);
    begin
      hrsp_msg_t ack;
      ack.agent = 3'd2;
      ack.op    = HrspGoAck;
      ack.line  = h;
      hrsp_q.push_back(ack);
    end
    settle(20);

    if (!host_fill_way.exists(h)) fail("RdOwn of the line did not fill it");
    flip_tag_bit(48, host_fill_way[h], TagEntryTagBit + 2);
    flip_tag_bit(48, host_fill_way[h], TagEntryTagBit + 6);

    wb.agent = 3'd2;
    wb.op    = HwbDirtyEvict;
    wb.line  = h;
    e        = hget(2, h);
    e.wb_out = 1'b1;
    e.st     = HostI;
    hl[2][h] = e;
    hwb_q.push_back(wb);
    send_beats(2, h, value);
    waited = 0;
    while (hget(2, h).wb_out && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (hget(2, h).wb_out) fail("orphan DirtyEvict was not answered with WbCmp");
    settle(200);
    if (!saw_event(ErrTagUncorr, 48)) fail("no uncorrectable tag error reported");
    begin
      bit found;
      found = 1'b0;
      foreach (host_events[i]) if (host_events[i].kind == ErrOrphanWb && host_events[i].line == h) found = 1'b1;
      if (!found) fail("no ErrOrphanWb for the writeback of the lost line");
    end
    if (mem_read(h) !== value) fail("orphan writeback data did not reach memory");
    if (host_slots_freed != host_data_msgs) fail("orphan writeback slot not freed");

    cfg.errset_clear = 1'b1;
    @(posedge clk);
    cfg.errset_clear = 1'b0;
    settle(10);
    errors_expected      = 1'b0;
    host_errors_expected = 1'b0;
  endtask

  // A RdShared at its partition's maximum takes a way outside the quota
  // rules. Its line is lost to an uncorrectable tag error while the fill is
  // in flight, so the request allocates a second time before its grant. It
  // is one host request, so QUOTA_OVERRIDE counts it once.
  task automatic case_host_override_once();
    la_t        h;
    hreq_msg_t  rq;
    host_line_t e;
    int         waited;
    int         fills;
    longint     overrides;
    int unsigned saved;
    $display("case: host request at its partition maximum that allocates twice");
    h = make_line(3950, 56);
    errors_expected = 1'b1;
    tag_events.delete();
    agent_part[1]    = part_t'(5);
    quota.at_max[5]  = 1'b1;
    saved            = mem_latency;
    mem_latency      = 300;
    fills            = host_fill_count;
    overrides        = count_overrides;
    host_fill_way.delete(h);

    rq.agent  = 3'd1;
    rq.op     = HreqRdShared;
    rq.line   = h;
    e         = hget(1, h);
    e.req_out = 1'b1;
    hl[1][h]  = e;
    hreq_q.push_back(rq);
    waited = 0;
    while (!host_fill_way.exists(h) && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (!host_fill_way.exists(h)) fail("RdShared of the line did not allocate it");
    settle(20);
    flip_tag_bit(56, host_fill_way[h], TagEntryTagBit + 3);
    flip_tag_bit(56, host_fill_way[h], TagEntryTagBit + 9);
    // The set leaves the error-set table before the second fill, which would
    // otherwise be poisoned.
    waited = 0;
    while (!saw_event(ErrTagUncorr, 56) && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    cfg.errset_clear = 1'b1;
    @(posedge clk);
    cfg.errset_clear = 1'b0;
    waited = 0;
    while (!hget(1, h).go_seen && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (!hget(1, h).go_seen) fail("RdShared of the line was not granted");
    e         = hget(1, h);
    e.go_seen = 1'b0;
    hl[1][h]  = e;
    begin
      hrsp_msg_t ack;
      ack.agent = 3'd1;
      ack.op    = HrspGoAck;
      ack.line  = h;
      hrsp_q.push_back(ack);
    end
    settle(20);
    $display("  %0d allocations, %0d quota overrides counted", host_fill_count - fills,
             count_overrides - overrides);
    if (!saw_event(ErrTagUncorr, 56)) fail("no uncorrectable tag error on the pending line");
    if (host_fill_count - fills != 2) begin
      fail($sformatf("the request allocated %0d times, the case needs two", host_fill_count - fills));
    end
    if (count_overrides - overrides != 1) begin
      fail($sformatf("one host request counted %0d times as a quota override", count_overrides - overrides));
    end

    quota            = '0;
    agent_part       = '0;
    mem_latency      = saved;
    cfg.errset_clear = 1'b1;
    @(posedge clk);
    cfg.errset_clear = 1'b0;
    settle(10);
    errors_expected = 1'b0;
  endtask

  function automatic bit host_quiet();
    if (hreq_q.size() != 0 || hwb_q.size() != 0 || hrsp_q.size() != 0 || go_open
        || beat_q.size() != 0)
      return 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      foreach (hl[a][l]) begin
        if (hl[a][l].req_out || hl[a][l].wb_out || hl[a][l].go_seen || hl[a][l].bi_count != 0)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Agents and one client share a few lines of one set, with more lines
  // than ways so that host-held lines are evicted.
  task automatic case_host(int steps, int lines);
    int waited;
    $display("case: eight host agents and a client on %0d lines of one set", lines);
    host_lines.delete();
    for (int t = 0; t < lines; t++) host_lines.push_back(make_line(3000 + t, 120));
    for (int a = 0; a < NumAgents; a++) agent_part[a] = part_t'(a % 4);
    host_go_count    = 0;
    host_bi_count    = 0;
    host_wbcmp_count = 0;
    host_fill_count  = 0;
    host_victim_count = 0;
    host_data_msgs   = 0;
    host_slots_freed = 0;
    host_reserved_count = 0;
    host_full_cycles    = 0;
    host_on          = 1'b1;
    stall_pct        = 10;
    client_done = 1'b0;
    fork
      begin
        // agents keep acknowledging and answering while the client runs
        for (int n = 0; n < steps || !client_done; n++) begin
          host_agent_step(1'b1);
          @(posedge clk);
        end
      end
      begin
        fork
          host_client(steps / 8);
          begin
            settle(steps / 2);
            host_pressure(6);
          end
        join
        client_done = 1'b1;
      end
    join
    // drain: agents only acknowledge and write back
    waited = 0;
    while (!host_quiet() && waited < 20000) begin
      host_agent_step(1'b0);
      @(posedge clk);
      waited++;
    end
    settle(50);
    if (host_slots_freed != host_data_msgs)
      fail($sformatf("%0d host data slots not freed", host_data_msgs - host_slots_freed));
    if (!host_quiet()) begin
      fail("host traffic did not drain");
      for (int a = 0; a < NumAgents; a++) begin
        foreach (hl[a][l]) begin
          if (hl[a][l].req_out || hl[a][l].wb_out || hl[a][l].go_seen || hl[a][l].bi_count != 0)
            $display("  agent %0d line %h: request %0b writeback %0b GO seen %0b back-invalidates %0d",
                     a, l, hl[a][l].req_out, hl[a][l].wb_out, hl[a][l].go_seen, hl[a][l].bi_count);
        end
      end
      $display("  queues: HREQ %0d HWB %0d HRSP %0d, GO open %0b", hreq_q.size(), hwb_q.size(),
               hrsp_q.size(), go_open);
    end
    host_on   = 1'b0;
    stall_pct = 0;
    settle(100);
    foreach (host_lines[i]) do_read(host_lines[i], "read-back after host traffic", lat);
    $display("  GO %0d, back-invalidates %0d, WbCmp %0d, host fills %0d, host-held victims %0d, data messages %0d",
             host_go_count, host_bi_count, host_wbcmp_count, host_fill_count, host_victim_count,
             host_data_msgs);
    $display("  host data in the reserved tracker entry %0d, cycles with the tracker full %0d",
             host_reserved_count, host_full_cycles);
    if (host_go_count == 0 || host_bi_count == 0 || host_wbcmp_count == 0 || host_fill_count == 0
        || host_victim_count == 0 || host_data_msgs == 0)
      fail("host traffic missed a GO, back-invalidate, WbCmp, host fill or host-held victim");
  endtask


  // ===========================================================================
  // MAINTENANCE
  // ===========================================================================
  int     maint_done_count;
  int     maint_stat_count;
  bit     maint_running;
  longint maint_start_cycle;

  always @(posedge clk) begin
    if (rst_n && maint_done) begin
      maint_done_count++;
      if (!maint_running) fail("maintenance done with no operation running");
    end
    if (rst_n && maint_running && (stat.hit || stat.miss)) maint_stat_count++;
  end

  function automatic la_t line_floor(int unsigned tag);
    return la_t'(tag) << (2 + SetBits);
  endfunction

  function automatic la_t line_ceiling(int unsigned tag);
    return (la_t'(tag + 1) << (2 + SetBits)) - la_t'(1);
  endfunction

  // Starts one operation through the configuration inputs and waits for
  // the slice's done pulse; returns the cycles from start to done.
  task automatic run_maint(maint_op_e op, bit by_part, part_t part, la_t first, la_t last, string what,
                           output int cycles, input int limit = 200000);
    int done_before;
    int waited;
    done_before = maint_done_count;
    @(posedge clk);
    cfg.maint.op      <= op;
    cfg.maint.by_part <= by_part;
    cfg.maint.part    <= part;
    cfg.maint.first   <= first;
    cfg.maint.last    <= last;
    cfg.maint_start   <= 1'b1;
    maint_running     = 1'b1;
    maint_start_cycle = cycle;
    @(posedge clk);
    cfg.maint_start <= 1'b0;
    waited = 0;
    while (maint_done_count == done_before && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    cycles = int'(cycle - maint_start_cycle);
    maint_running = 1'b0;
    if (maint_done_count == done_before) fail($sformatf("%s: no done after %0d cycles", what, limit));
    if (maint_done_count > done_before + 1) fail($sformatf("%s: more than one done", what));
    // the scope is held until done, and changes freely afterwards
    cfg.maint <= '0;
  endtask

  // Tag row as stored in the RAM, read through the backdoor once the write
  // buffers have drained.
  function automatic tag_row_t tag_row_model(int unsigned set);
    tag_code_row_t code;
    tag_row_t      row;
    code = '0;
    case (set % NumBanks)
      0: code = dut.u_tag_array.gen_bank[0].u_ram.backdoor_read(set / NumBanks);
      1: code = dut.u_tag_array.gen_bank[1].u_ram.backdoor_read(set / NumBanks);
      2: code = dut.u_tag_array.gen_bank[2].u_ram.backdoor_read(set / NumBanks);
      3: code = dut.u_tag_array.gen_bank[3].u_ram.backdoor_read(set / NumBanks);
      4: code = dut.u_tag_array.gen_bank[4].u_ram.backdoor_read(set / NumBanks);
      5: code = dut.u_tag_array.gen_bank[5].u_ram.backdoor_read(set / NumBanks);
      6: code = dut.u_tag_array.gen_bank[6].u_ram.backdoor_read(set / NumBanks);
      7: code = dut.u_tag_array.gen_bank[7].u_ram.backdoor_read(set / NumBanks);
      default: code = '0;
    endcase
    for (int w = 0; w < NumWays; w++) row[w] = code[w].entry;
    return row;
  endfunction

  // Occupancy recount from the tag RAMs: every valid way in state C, D or P
  // counts for its partition.
  task automatic check_occupancy(string what);
    int unsigned recount[NumParts];
    foreach (recount[p]) recount[p] = 0;
    for (int unsigned set = 0; set < SetsPerSlice; set++) begin
      tag_row_t row;
      row = tag_row_model(set);
      for (int w = 0; w < NumWays; w++) begin
        if (!row[w].disabled && row[w].state != StI) recount[row[w].part]++;
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      if (occ[p] != occ_count_t'(recount[p]))
        fail($sformatf("%s: partition %0d occupancy %0d, recount %0d", what, p, occ[p], recount[p]));
    end
  endtask

  function automatic bit memory_holds(la_t line);
    return mem_read(line) === golden_read(line);
  endfunction

  int unsigned ar_count;

  always @(posedge clk) if (rst_n && mem_ar_valid && mem_ar_ready) ar_count++;

  // CLEAN by range: dirty lines in the range reach memory and stay
  // resident, lines out_range are left alone.
  task automatic case_maint_clean_range();
    la_t         in_range[$];
    la_t         out_range[$];
    int          cycles;
    int unsigned reads;
    $display("case: clean by address range");
    for (int t = 0; t < 6; t++) begin
      for (int set = 40; set < 44; set++) begin
        la_t l;
        l = make_line(500 + t, set);
        do_write(l, random_line(), random_strb(), "dirty line for clean");
        if (t >= 1 && t <= 4) in_range.push_back(l);
        else out_range.push_back(l);
      end
    end
    settle(100);
    foreach (out_range[i]) mem_writes.delete(out_range[i]);
    maint_stat_count = 0;
    run_maint(MaintClean, 1'b0, '0, line_floor(501), line_ceiling(504), "clean by range", cycles);
    $display("  clean by range done after %0d cycles", cycles);
    foreach (in_range[i]) begin
      if (!memory_holds(in_range[i])) fail($sformatf("clean: line %h not in memory", in_range[i]));
    end
    foreach (out_range[i]) begin
      if (mem_writes.exists(out_range[i])) fail($sformatf("clean: line %h out_range the range written", out_range[i]));
    end
    if (maint_stat_count != 0) fail("walker passes counted as hits or misses");
    check_occupancy("after clean");
    reads = ar_count;
    foreach (in_range[i]) do_read(in_range[i], "read after clean", lat);
    if (ar_count != reads) fail("clean took lines out of the cache");
    // a second clean finds nothing dirty
    foreach (in_range[i]) mem_writes.delete(in_range[i]);
    run_maint(MaintClean, 1'b0, '0, line_floor(501), line_ceiling(504), "second clean", cycles);
    foreach (in_range[i]) begin
      if (mem_writes.exists(in_range[i])) fail($sformatf("clean: clean line %h written again", in_range[i]));
    end
  endtask

  // INVAL by partition: the partition's lines leave the cache with their
  // dirty data written back, and its occupancy falls to zero.
  task automatic case_maint_inval_part();
    la_t         mine[$];
    la_t         others[$];
    int          cycles;
    int unsigned reads;
    occ_count_t  others_before;
    $display("case: invalidate by partition");
    for (int t = 0; t < 5; t++) begin
      for (int set = 60; set < 63; set++) begin
        la_t l;
        l = make_line(700 + t, set);
        if (t % 2 == 0) begin
          do_write(l, random_line(), random_strb(), "dirty line of partition 3", OpWrite, 3'd1, 5'd3);
        end else begin
          do_read(l, "clean line of partition 3", lat, 3'd4, 5'd3);
        end
        mine.push_back(l);
        l = make_line(800 + t, set);
        do_write(l, random_line(), '1, "line of partition 4", OpWrite, 3'd1, 5'd4);
        others.push_back(l);
      end
    end
    settle(100);
    check_occupancy("done_before invalidate");
    others_before = occ[4];
    run_maint(MaintInval, 1'b1, 5'd3, '0, '0, "invalidate partition 3", cycles);
    $display("  invalidate by partition done after %0d cycles", cycles);
    if (occ[3] != '0) fail($sformatf("partition 3 still counts %0d lines", occ[3]));
    if (occ[4] != others_before) fail("partition 4 lost lines");
    check_occupancy("after invalidate");
    foreach (mine[i]) begin
      if (!memory_holds(mine[i])) fail($sformatf("invalidate: dirty data of line %h lost", mine[i]));
    end
    reads = ar_count;
    foreach (mine[i]) do_read(mine[i], "read after invalidate", lat, 3'd4, 5'd3);
    if (ar_count - reads != mine.size()) fail("invalidated lines were still resident");
    reads = ar_count;
    foreach (others[i]) do_read(others[i], "read of the other partition", lat, 3'd4, 5'd4);
    if (ar_count != reads) fail("lines of another partition were invalidated");
  endtask

  // DR8: a dirty line evicted just done_before the walk still waits for its
  // write response, so done must wait for it.
  task automatic case_maint_drain();
    la_t d;
    int  cycles;
    int  done_before;
    $display("case: done waits for a write-back in flight");
    d = make_line(900, 70);
    do_write(d, random_line(), '1, "dirty line to evict", OpWrite, 3'd1, 5'd5);
    settle(50);
    mem_b_hold = 1'b1;
    for (int t = 0; t < 20; t++) do_read(make_line(950 + t, 70), "set filler", lat, 3'd4, 5'd6);
    settle(20);
    done_before = maint_done_count;
    fork
      run_maint(MaintClean, 1'b1, 5'd5, '0, '0, "clean with a write-back in flight", cycles);
      begin
        settle(4 * SetsPerSlice + 200);
        if (maint_done_count != done_before) fail("done done_before the write-back in flight completed");
        mem_b_hold = 1'b0;
      end
    join
    $display("  done %0d cycles after the start, with write responses held for %0d", cycles,
             4 * SetsPerSlice + 200);
    if (!memory_holds(d)) fail("evicted dirty line not in memory at done");
  endtask

  // CLEAN_INV over everything empties the cache; operations that then find
  // nothing to do finish within the stated bound.
  task automatic case_maint_flush();
    int cycles;
    $display("case: clean and invalidate everything, then the idle bound");
    run_maint(MaintCleanInv, 1'b0, '0, '0, '1, "flush", cycles);
    $display("  flush done after %0d cycles", cycles);
    foreach (golden[l]) begin
      if (!memory_holds(l)) fail($sformatf("flush: line %h not in memory", l));
    end
    for (int p = 0; p < NumParts; p++) begin
      if (occ[p] != '0) fail($sformatf("flush: partition %0d still counts %0d lines", p, occ[p]));
    end
    check_occupancy("after flush");
    settle(20);
    run_maint(MaintInval, 1'b0, '0, '0, '1, "invalidate on an empty cache", cycles);
    $display("MEASURED idle invalidate over the whole range: %0d cycles (bound %0d)", cycles,
             2 * SetsPerSlice + 64);
    if (cycles > 2 * SetsPerSlice + 64) fail("idle operation beyond its bound");
    for (int t = 0; t < 32; t++) do_read(make_line(1100 + t, t), "clean line", lat);
    settle(50);
    run_maint(MaintClean, 1'b1, '0, '0, '0, "clean of clean lines", cycles);
    $display("MEASURED idle clean by partition with 32 clean lines: %0d cycles (bound %0d)", cycles,
             2 * SetsPerSlice + 64);
    if (cycles > 2 * SetsPerSlice + 64) fail("idle operation beyond its bound");
    run_maint(MaintInval, 1'b1, '0, '0, '0, "invalidate of clean lines", cycles);
    $display("MEASURED invalidate by partition of 32 clean lines: %0d cycles (bound %0d)", cycles,
             2 * SetsPerSlice + 64);
    if (cycles > 2 * SetsPerSlice + 64) fail("idle operation beyond its bound");
    if (occ[0] != '0) fail("clean lines of partition 0 not invalidated");
  endtask

  // The walker gets its share while client hits take every slot they can.
  task automatic case_maint_loaded();
    int cycles;
    bit stop;
    $display("case: walk under a stream of client reads");
    for (int t = 0; t < 8; t++) do_write(make_line(1200 + t, 90), random_line(), '1, "line to clean");
    for (int t = 0; t < 8; t++) do_read(make_line(1300 + t, 91), "hot line", lat);
    stop = 1'b0;
    fork
      run_maint(MaintClean, 1'b0, '0, '0, '1, "clean under load", cycles, 80 * SetsPerSlice);
      begin
        while (!stop) begin
          int unsigned ids[$];
          for (int n = 0; n < 8; n++) begin
            ids.push_back(queue_req(OpRead, make_line(1300 + n, 91), 3'd6, new_tid(), '0, 1'b0, '0));
          end
          while (!req_taken.exists(ids[$])) @(posedge clk);
          stop = maint_done_count != 0 && !maint_running;
        end
      end
    join
    settle(200);
    $display("MEASURED clean over the whole range under client reads: %0d cycles", cycles);
    for (int t = 0; t < 8; t++) begin
      if (!memory_holds(make_line(1200 + t, 90))) fail("clean under load missed a dirty line");
    end
  endtask

  // One request granted and acknowledged; the agent ends in E or S.
  task automatic host_grant(int a, la_t l, hreq_op_e op);
    hreq_msg_t  rq;
    hrsp_msg_t  ack;
    host_line_t e;
    int         waited;
    rq.agent  = agent_t'(a);
    rq.op     = op;
    rq.line   = l;
    e         = hget(a, l);
    e.req_out = 1'b1;
    hl[a][l]  = e;
    hreq_q.push_back(rq);
    waited = 0;
    while (!hget(a, l).go_seen && waited < OpTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (!hget(a, l).go_seen) fail($sformatf("request of agent %0d for line %h not granted", a, l));
    e         = hget(a, l);
    e.go_seen = 1'b0;
    hl[a][l]  = e;
    ack.agent = agent_t'(a);
    ack.op    = HrspGoAck;
    ack.line  = l;
    hrsp_q.push_back(ack);
    settle(10);
  endtask

  // CLEAN downgrades owners and writes their data to memory; CLEAN_INV then
  // takes every copy away.
  task automatic case_maint_host();
    la_t lines[$];
    int  cycles;
    $display("case: clean and invalidate lines that host agents hold");
    for (int t = 0; t < 5; t++) lines.push_back(make_line(4000 + t, 130));
    host_on = 1'b1;
    // modified in an agent
    host_grant(1, lines[0], HreqRdOwn);
    begin
      host_line_t e;
      e        = hget(1, lines[0]);
      e.st     = HostM;
      e.val    = random_line();
      hl[1][lines[0]] = e;
      note_value(lines[0], e.val);
    end
    // shared by two agents
    host_grant(2, lines[1], HreqRdShared);
    host_grant(3, lines[1], HreqRdShared);
    // exclusive and clean
    host_grant(4, lines[2], HreqRdOwn);
    // dirty in the cache and shared
    do_write(lines[3], random_line(), random_strb(), "dirty line shared later");
    host_grant(5, lines[3], HreqRdShared);
    // dirty in the cache only
    do_write(lines[4], random_line(), '1, "dirty line");
    settle(50);
    host_bi_count = 0;
    run_maint(MaintClean, 1'b0, '0, line_floor(4000), line_ceiling(4004), "clean of host-held lines", cycles);
    $display("  clean done after %0d cycles, %0d back-invalidates", cycles, host_bi_count);
    foreach (lines[i]) begin
      if (!memory_holds(lines[i])) fail($sformatf("clean: line %h not in memory", lines[i]));
      for (int a = 0; a < NumAgents; a++) begin
        if (hget(a, lines[i]).st inside {HostE, HostM})
          fail($sformatf("clean: agent %0d still owns line %h", a, lines[i]));
      end
    end
    if (host_bi_count < 2) fail("clean sent fewer back-invalidates than there were owners");
    run_maint(MaintCleanInv, 1'b0, '0, line_floor(4000), line_ceiling(4004), "clean and invalidate", cycles);
    $display("  clean and invalidate done after %0d cycles", cycles);
    foreach (lines[i]) begin
      if (!memory_holds(lines[i])) fail($sformatf("clean and invalidate: line %h not in memory", lines[i]));
      for (int a = 0; a < NumAgents; a++) begin
        if (hget(a, lines[i]).st != HostI)
          fail($sformatf("clean and invalidate: agent %0d still holds line %h", a, lines[i]));
      end
    end
    host_on = 1'b0;
    settle(100);
    if (!host_quiet()) fail("host traffic of the maintenance case did not drain");
    check_occupancy("after host-held lines left");
    foreach (lines[i]) do_read(lines[i], "read after clean and invalidate", lat);
  endtask

  // ===========================================================================
  // MAIN
  // ===========================================================================
  initial begin
    int seed;
    errors   = 0;
    cycle    = 0;
    next_tid = 0;
    // +seed=N reseeds; otherwise the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n     = 1'b0;
    cfg       = '0;
    quota     = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (req_ready || wd_ready != '0) fail("ready before initialization");
    begin
      int waited = 0;
      while (!init_done && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (!init_done) fail("tag array never initialized");
      $display("tag array initialized after %0d cycles", waited);
    end

    if ($test$plusargs("maint_only")) begin
      case_maint_clean_range();
      case_maint_inval_part();
      case_maint_drain();
      case_maint_flush();
      case_maint_loaded();
      case_maint_host();
      settle(200);
    end else if ($test$plusargs("host_only")) begin
      case_host_tag_error();
      case_host_override_once();
      case_host(20000, 24);
      settle(200);
    end else begin
    case_miss_fill_hit();
    case_write_hit();
    case_write_miss();
    case_dirty_eviction();
    case_two_partial_writes();
    case_read_after_writeback();
    case_counted_once();
    case_tag_errors();
    case_errset_full();
    case_hit_rate();
    case_random(300, 4, 24, 12, 3);
    case_random(300, 1, 40, 40, 3);
    case_random(480, 8, 40, 60, 4);
    case_random(240, 2, 40, 200, 4);
    case_shared(240, 4, 30, 3);
    case_shared(240, 24, 60, 3);
    settle(200);
    case_miss_throughput();
    settle(200);
    case_maint_clean_range();
    case_maint_inval_part();
    case_maint_drain();
    case_maint_flush();
    case_maint_loaded();
    case_maint_host();
    settle(200);
    case_host_tag_error();
    case_host_override_once();
    case_host(20000, 24);
    settle(200);
    end

    for (int s = 0; s < SliceErrSources; s++) begin
      if (err[s].valid) fail($sformatf("error event on source %0d", s));
    end
    check_counts("whole run");
    if (count_failed == 0) fail("no pass was retried, so the event check saw no retry");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "slice smoke test failed");
    end
    $finish;
  end

  // error events are expected only inside the error cases
  bit         errors_expected;
  bit         host_errors_expected;
  err_event_t tag_events[$];
  err_event_t host_events[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SliceErrSources; s++) begin
        if (err[s].valid && !(errors_expected && s == 0) && !(host_errors_expected && s == 3)) begin
          fail($sformatf("error event kind %0d on source %0d", err[s].kind, s));
        end
      end
      if (err[0].valid && errors_expected) tag_events.push_back(err[0]);
      if (err[3].valid && host_errors_expected) host_events.push_back(err[3]);
    end
  end

  // pass trace, with +trace
  bit trace_on;

  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (dut.u_pipe.tag_rd_valid_o)
        $display("%0d S0 set %0d client %0b retry %0b inst %0b scrub %0b line %h", cycle,
                 dut.u_pipe.tag_rd_set_o, dut.u_pipe.u_arb.sel_client, dut.u_pipe.u_arb.sel_retry,
                 dut.u_pipe.u_arb.sel_inst, dut.u_pipe.u_arb.sel_scrub, dut.u_pipe.u_arb.s0_req.line);
      if (dut.u_pipe.p2_valid)
        $display("%0d S2 src %0d hit %0b lock %0b order %0b pend %0b err %0b success %0b alloc %0b kind %0d coal %0b wake now/line/rel/pool %0b%0b%0b%0b",
                 cycle, dut.u_pipe.p2_src, dut.u_pipe.p2_hit, dut.u_pipe.p2_lock, dut.u_pipe.p2_order,
                 dut.u_pipe.p2_pend, dut.u_pipe.p2_err, dut.u_pipe.u_dec.success, dut.u_pipe.do_alloc,
                 dut.u_pipe.u_dec.kind, dut.u_pipe.u_dec.do_coal, dut.u_pipe.rq_wake_now, dut.u_pipe.rq_wake_line,
                 dut.u_pipe.rq_wake_release, dut.u_pipe.rq_wake_pool);
      if (mem_ar_valid) $display("%0d AR %h id %0d ready %0b", cycle, mem_ar.addr, mem_ar.id, mem_ar_ready);
      if (hreq_valid && hreq_ready) $display("%0d HREQ agent %0d op %0d line %h", cycle, hreq.agent, hreq.op, hreq.line);
      if (hwb_valid && hwb_ready) $display("%0d HWB agent %0d op %0d line %h", cycle, hwb.agent, hwb.op, hwb.line);
      if (hrsp_valid && hrsp_ready) $display("%0d HRSP agent %0d op %0d line %h", cycle, hrsp.agent, hrsp.op, hrsp.line);
      if (dbi_valid && dbi_ready) $display("%0d DBI agent %0d op %0d line %h", cycle, dbi.agent, dbi.op, dbi.line);
      if (drsp_valid && drsp_ready) $display("%0d DRSP agent %0d op %0d line %h", cycle, drsp.agent, drsp.op, drsp.line);
      if (ddat_valid && ddat_ready) $display("%0d DDAT agent %0d half %0d line %h", cycle, ddat.agent, ddat.half, ddat.line);
      if (dut.alloc_valid)
        $display("%0d ALLOC idx %0d kind %0d set %0d way %0d line %h victim %0b %h", cycle, dut.alloc_idx,
                 dut.alloc.kind, dut.alloc.set, dut.alloc.way, dut.alloc.line, dut.alloc.victim_valid,
                 dut.alloc.victim_line);
      if (mem_aw_valid && mem_aw_ready) $display("%0d AW %h", cycle, mem_aw.addr);
      if (mem_r_valid) $display("%0d R valid ready %0b last %0b", cycle, mem_r_ready, mem_r.last);
      if (dut.inst_valid && dut.inst_ready) $display("%0d INST idx %0d way %0d", cycle, dut.inst.idx, dut.inst.way);
      if (dut.release_event) $display("%0d RELEASE %h", cycle, dut.release_line);
      if (dut.pool_freed) $display("%0d POOL FREED", cycle);
      for (int l = 0; l < WdLanes; l++) begin
        if (wd_valid[l] && wd_ready[l]) $display("%0d WD lane %0d entry %0d half %0d last %0b", cycle, l, wd_entry[l], wd[l].half, wd[l].last);
      end
      if (req_valid && req_ready) $display("%0d REQ op %0d line %h port %0d tid %0d pool %0d full %0b", cycle, req.op, req.line, req.port, req.tid, req.pool, req.full);
      if (rsp_valid && rsp_ready) $display("%0d RSP port %0d tid %0d", cycle, rsp.port, rsp.tid);
      if (ack_valid && ack_ready) $display("%0d ACK port %0d tid %0d", cycle, ack.port, ack.tid);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
