// Unit testbench of the retry queue against a slot model kept with allocation numbers.
module ia_retry_queue_tb;
  import ia_llc_pkg::*;

  localparam int unsigned Entries   = RetryEntries;
  localparam int unsigned SlotBits  = $clog2(Entries);
  localparam int unsigned SetBits   = 8;
  localparam int unsigned NumLines  = 6;
  localparam int unsigned TimerSpan = 64;
  localparam int unsigned Watchdog  = 200000;

  typedef enum int {
    SlotFree,
    SlotFlight,
    SlotWait,
    SlotReady
  } slot_state_e;

  logic clk;
  logic rst_n;

  // DUT PORTS
  logic                free_valid;
  logic [SlotBits-1:0] free_slot;
  logic                alloc;
  slice_req_t          alloc_req;
  logic                head_valid;
  logic [SlotBits-1:0] head_slot;
  slice_req_t          head_req;
  logic                head_take;
  logic                done_valid;
  logic [SlotBits-1:0] done_slot;
  logic                done_retry;
  logic                wake_now;
  logic                wake_line;
  logic                wake_release;
  logic                wake_pool;
  logic                wake_set;
  logic                wake_slot;
  logic [SlotBits-1:0] wake_behind;
  logic                release_ev;
  la_t                 release_line;
  logic                pool_freed;
  logic                row_write;
  set_t                row_set;
  logic                query_valid;
  la_t                 query_line;
  logic [SlotBits-1:0] query_slot;
  logic                query_write;
  logic                query_match;
  logic [SlotBits-1:0] query_behind;
  logic                query_waits;
  logic                turn_on;
  set_t                turn_set;
  tag_t                turn_tag;
  logic                turn_busy;
  logic                turn_asleep;
  logic                head_turn;
  logic                oldest_valid;
  logic [SlotBits-1:0] oldest_slot;
  logic [SlotBits:0]   count;

  ia_retry_queue #(
    .Entries(Entries),
    .SetBits(SetBits)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .free_valid_o   (free_valid),
    .free_slot_o    (free_slot),
    .alloc_i        (alloc),
    .alloc_req_i    (alloc_req),
    .head_valid_o   (head_valid),
    .head_slot_o    (head_slot),
    .head_req_o     (head_req),
    .head_take_i    (head_take),
    .done_valid_i   (done_valid),
    .done_slot_i    (done_slot),
    .done_retry_i   (done_retry),
    .wake_now_i     (wake_now),
    .wake_line_i    (wake_line),
    .wake_release_i (wake_release),
    .wake_pool_i    (wake_pool),
    .wake_set_i     (wake_set),
    .wake_slot_i    (wake_slot),
    .wake_behind_i  (wake_behind),
    .release_i      (release_ev),
    .release_line_i (release_line),
    .pool_freed_i   (pool_freed),
    .row_write_i    (row_write),
    .row_set_i      (row_set),
    .query_valid_i  (query_valid),
    .query_line_i   (query_line),
    .query_slot_i   (query_slot),
    .query_write_i  (query_write),
    .query_match_o  (query_match),
    .query_behind_o (query_behind),
    .query_waits_o  (query_waits),
    .turn_i         (turn_on),
    .turn_set_i     (turn_set),
    .turn_tag_i     (turn_tag),
    .turn_busy_o    (turn_busy),
    .turn_asleep_o  (turn_asleep),
    .head_turn_o    (head_turn),
    .oldest_valid_o (oldest_valid),
    .oldest_slot_o  (oldest_slot),
    .count_o        (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SLOT MODEL
  slot_state_e         m_state[Entries];
  longint              m_seq[Entries];
  slice_req_t          m_req[Entries];
  bit                  m_on_line[Entries];
  bit                  m_on_release[Entries];
  bit                  m_on_pool[Entries];
  bit                  m_on_set[Entries];
  bit                  m_on_slot[Entries];
  int                  m_behind[Entries];
  bit                  m_saw_line[Entries];
  bit                  m_saw_release[Entries];
  bit                  m_saw_pool[Entries];
  bit                  m_saw_set[Entries];
  bit                  m_stale[Entries];
  bit                  m_turn[Entries];     // on the turn's line in the last cycle
  longint              next_seq;
  longint              cycle;
  int                  errors;
  int                  completed;
  int                  issued;
  int                  waits_seen;
  int                  turn_passes;
  bit                  count_asleep;      // random phase, whose stimulus must reach the cases below
  int                  asleep_line;       // turn's line asleep on a line wake
  int                  asleep_set;        // turn's line asleep on a set wake only
  int                  asleep_off;        // turn's line asleep while turn_i is low
  int                  asleep_other;      // turn's line waits, but on no line or set wake
  bit                  id_live[4096];

  // passes in the two stages after acceptance
  bit                  st1_valid;
  int                  st1_slot;
  bit                  st2_valid;
  int                  st2_slot;
  bit                  st2_blocked;
  int                  st2_behind;

  la_t lines[NumLines];

  function automatic set_t line_set(la_t line);
    return set_of(line, SetBits);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int model_count();
    int n = 0;
    for (int e = 0; e < Entries; e++) if (m_state[e] != SlotFree) n++;
    return n;
  endfunction

  function automatic int model_lowest_free();
    for (int e = 0; e < Entries; e++) if (m_state[e] == SlotFree) return e;
    return -1;
  endfunction

  function automatic int model_oldest(bit ready_only, bit turn_only = 1'b0);
    int     best = -1;
    longint best_seq = 0;
    for (int e = 0; e < Entries; e++) begin
      if (m_state[e] == SlotFree) continue;
      if (ready_only && m_state[e] != SlotReady) continue;
      if (turn_only && !m_turn[e]) continue;
      if (best < 0 || m_seq[e] < best_seq) begin
        best     = e;
        best_seq = m_seq[e];
      end
    end
    return best;
  endfunction

  function automatic bit model_order_match(int slot, int k);
    return (k != slot) && (m_state[k] != SlotFree) && (m_seq[k] < m_seq[slot])
           && (m_req[k].line == m_req[slot].line)
           && ((m_req[slot].op != OpRead) || (m_req[k].op != OpRead)
               || (m_req[k].port == m_req[slot].port));
  endfunction

  // Woken entries of the turn's line go first.
  function automatic int model_head();
    int head;
    head = model_oldest(1'b1, 1'b1);
    if (head < 0) head = model_oldest(1'b1);
    return head;
  endfunction

  function automatic bit model_turn_busy();
    bit busy = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      busy |= m_turn[e] && (m_state[e] inside {SlotReady, SlotFlight});
    end
    return busy;
  endfunction

  function automatic bit on_turn_line(la_t line);
    return turn_on && (line_set(line) == turn_set) && (tag_of(line, SetBits) == turn_tag);
  endfunction

  // The line compare of turn_asleep_o is not gated by turn_i.
  function automatic bit same_turn_line(la_t line);
    return (line_set(line) == turn_set) && (tag_of(line, SetBits) == turn_tag);
  endfunction

  function automatic bit model_sleeps_on_line(int e);
    return (m_state[e] == SlotWait) && m_on_line[e] && same_turn_line(m_req[e].line);
  endfunction

  function automatic bit model_sleeps_on_set(int e);
    return (m_state[e] == SlotWait) && m_on_set[e] && same_turn_line(m_req[e].line);
  endfunction

  function automatic bit model_turn_asleep();
    bit asleep = 1'b0;
    for (int e = 0; e < Entries; e++) asleep |= model_sleeps_on_line(e) || model_sleeps_on_set(e);
    return asleep;
  endfunction

  // Counts what the random stimulus reached of turn_asleep_o.
  task automatic count_turn_asleep();
    bit on_line  = 1'b0;
    bit set_only = 1'b0;
    bit other    = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      on_line  |= model_sleeps_on_line(e);
      set_only |= model_sleeps_on_set(e) && !m_on_line[e];
      other    |= (m_state[e] == SlotWait) && same_turn_line(m_req[e].line) && !m_on_line[e] && !m_on_set[e];
    end
    if (on_line) asleep_line++;
    if (set_only) asleep_set++;
    if ((on_line || set_only) && !turn_on) asleep_off++;
    if (other && !on_line && !set_only) asleep_other++;
  endtask

  function automatic bit model_line_waits(la_t line);
    bit found = 1'b0;
    for (int k = 0; k < Entries; k++) begin
      found |= (m_state[k] != SlotFree) && (m_req[k].line == line);
    end
    return found;
  endfunction

  // CHECKS BEFORE THE EDGE
  task automatic check_outputs();
    int exp_free;
    int exp_head;
    int exp_oldest;
    exp_free   = model_lowest_free();
    exp_head   = model_head();
    exp_oldest = model_oldest(1'b0);
    if (free_valid !== (exp_free >= 0)) fail($sformatf("free_valid %0b", free_valid));
    if (exp_free >= 0 && free_slot !== SlotBits'(exp_free)) fail($sformatf("free_slot %0d expected %0d", free_slot, exp_free));
    if (head_valid !== (exp_head >= 0)) fail($sformatf("head_valid %0b expected %0b", head_valid, exp_head >= 0));
    if (exp_head >= 0 && head_slot !== SlotBits'(exp_head)) fail($sformatf("head_slot %0d expected %0d", head_slot, exp_head));
    if (exp_head >= 0 && head_req !== m_req[exp_head]) fail("head payload");
    if (oldest_valid !== (exp_oldest >= 0)) fail("oldest_valid");
    if (exp_oldest >= 0 && oldest_slot !== SlotBits'(exp_oldest)) fail($sformatf("oldest_slot %0d expected %0d", oldest_slot, exp_oldest));
    if (count !== (SlotBits + 1)'(model_count())) fail($sformatf("count %0d expected %0d", count, model_count()));
    if (query_waits !== model_line_waits(query_line)) fail($sformatf("query_waits %0b", query_waits));
    if (query_waits === 1'b1) waits_seen++;
    if (turn_busy !== model_turn_busy()) fail($sformatf("turn_busy %0b expected %0b", turn_busy, model_turn_busy()));
    if (turn_asleep !== model_turn_asleep()) begin
      fail($sformatf("turn_asleep %0b expected %0b", turn_asleep, model_turn_asleep()));
    end
    if (count_asleep) count_turn_asleep();
    if (head_turn !== (exp_head >= 0 && m_turn[exp_head] && m_state[exp_head] == SlotReady)) begin
      fail($sformatf("head_turn %0b", head_turn));
    end
    if (exp_head >= 0 && exp_head != model_oldest(1'b1)) turn_passes++;
  endtask

  task automatic check_query(int slot, output bit blocked, output int behind);
    bit exp_match = 1'b0;
    for (int k = 0; k < Entries; k++) exp_match |= model_order_match(slot, k);
    if (query_match !== exp_match) fail($sformatf("query_match %0b expected %0b slot %0d", query_match, exp_match, slot));
    if (query_match && !model_order_match(slot, int'(query_behind))) fail("query_behind is not an older entry of the line");
    blocked = query_match;
    behind  = int'(query_behind);
  endtask

  // MODEL UPDATE AT THE EDGE (from values before the edge)
  task automatic model_edge();
    bit tick;
    bit ev_line[Entries];
    bit ev_set[Entries];
    bit next_turn[Entries];
    tick = ((cycle % TimerSpan) == TimerSpan - 1);
    for (int e = 0; e < Entries; e++) begin
      next_turn[e] = (m_state[e] != SlotFree) && on_turn_line(m_req[e].line);
    end
    for (int e = 0; e < Entries; e++) begin
      ev_line[e] = release_ev && (m_req[e].line == release_line);
      ev_set[e]  = row_write && (line_set(m_req[e].line) == row_set);
    end
    for (int e = 0; e < Entries; e++) begin
      if (m_state[e] == SlotWait) begin
        if ((m_on_line[e] && ev_line[e]) || (m_on_release[e] && release_ev) || (m_on_pool[e] && pool_freed)
            || (m_on_set[e] && ev_set[e])
            || (m_on_slot[e] && done_valid && !done_retry && int'(done_slot) == m_behind[e])
            || (tick && m_stale[e])) begin
          m_state[e] = SlotReady;
        end
        if (tick) m_stale[e] = 1'b1;
      end
    end
    for (int e = 0; e < Entries; e++) begin
      if (m_state[e] == SlotFlight) begin
        m_saw_line[e]    |= ev_line[e];
        m_saw_release[e] |= release_ev;
        m_saw_pool[e]    |= pool_freed;
        m_saw_set[e]     |= ev_set[e];
      end
    end
    if (done_valid) begin
      int s = int'(done_slot);
      if (m_state[s] != SlotFlight) fail("done for a slot not in flight");
      if (done_retry) begin
        bit gone;
        bit now_ready;
        gone = (m_state[int'(wake_behind)] == SlotFree) || (m_seq[int'(wake_behind)] > m_seq[s])
               || (int'(wake_behind) == s);
        now_ready = wake_now || (wake_line && (m_saw_line[s] || ev_line[s]))
                    || (wake_release && (m_saw_release[s] || release_ev))
                    || (wake_pool && (m_saw_pool[s] || pool_freed))
                    || (wake_set && (m_saw_set[s] || ev_set[s]))
                    || (wake_slot && gone);
        m_state[s]      = now_ready ? SlotReady : SlotWait;
        m_stale[s]      = 1'b0;
        m_on_line[s]    = wake_line;
        m_on_release[s] = wake_release;
        m_on_pool[s]    = wake_pool;
        m_on_set[s]     = wake_set;
        m_on_slot[s]    = wake_slot;
        m_behind[s]     = int'(wake_behind);
      end else begin
        // same-line age order at success
        for (int k = 0; k < Entries; k++) begin
          if (model_order_match(s, k)) fail($sformatf("slot %0d succeeded ahead of older slot %0d", s, k));
        end
        if (!id_live[m_req[s].pool * 64 + m_req[s].tid]) fail("completed a request twice");
        id_live[m_req[s].pool * 64 + m_req[s].tid] = 1'b0;
        completed++;
        m_state[s] = SlotFree;
      end
    end
    if (head_take) begin
      int s = int'(head_slot);
      m_state[s]       = SlotFlight;
      m_saw_line[s]    = ev_line[s];
      m_saw_release[s] = release_ev;
      m_saw_pool[s]    = pool_freed;
      m_saw_set[s]     = ev_set[s];
    end
    if (alloc) begin
      int s = int'(free_slot);
      m_state[s]       = SlotFlight;
      m_seq[s]         = next_seq++;
      m_req[s]         = alloc_req;
      m_saw_line[s]    = release_ev && (alloc_req.line == release_line);
      m_saw_release[s] = release_ev;
      m_saw_pool[s]    = pool_freed;
      m_saw_set[s]     = row_write && (line_set(alloc_req.line) == row_set);
      id_live[alloc_req.pool * 64 + alloc_req.tid] = 1'b1;
      issued++;
    end
    for (int e = 0; e < Entries; e++) m_turn[e] = next_turn[e];
  endtask

  // STIMULUS
  int unsigned p_alloc;
  int unsigned p_take;
  int unsigned p_success;
  int unsigned p_event;
  int unsigned p_turn;
  bit          allow_alloc;
  int          next_id;

  task automatic drive_idle();
    alloc        = 1'b0;
    alloc_req    = '0;
    head_take    = 1'b0;
    done_valid   = 1'b0;
    done_slot    = '0;
    done_retry   = 1'b0;
    wake_now     = 1'b0;
    wake_line    = 1'b0;
    wake_release = 1'b0;
    wake_pool    = 1'b0;
    wake_set     = 1'b0;
    wake_slot    = 1'b0;
    wake_behind  = '0;
    release_ev   = 1'b0;
    release_line = '0;
    pool_freed   = 1'b0;
    row_write    = 1'b0;
    row_set      = '0;
    query_valid  = 1'b0;
    query_line   = '0;
    query_slot   = '0;
    query_write  = 1'b0;
  endtask

  // One cycle of a pipeline that accepts one pass, looks it up and decides it
  // two cycles later. force_retry makes every decision a retry with wake_now.
  task automatic step(bit force_retry, bit force_success);
    bit blocked;
    int behind;
    drive_idle();

    // decision of the pass in stage 2
    if (st2_valid) begin
      done_valid = 1'b1;
      done_slot  = SlotBits'(st2_slot);
      if (st2_blocked) begin
        done_retry  = 1'b1;
        wake_slot   = 1'b1;
        wake_behind = SlotBits'(st2_behind);
      end else if (force_success || (!force_retry && ($urandom_range(99) < p_success))) begin
        done_retry = 1'b0;
      end else begin
        int unsigned pick;
        done_retry = 1'b1;
        pick = force_retry ? 0 : $urandom_range(5);
        case (pick)
          0: wake_now = 1'b1;
          1: wake_line = 1'b1;
          2: wake_release = 1'b1;
          3: wake_pool = 1'b1;
          4: wake_set = 1'b1;
          default: begin
            wake_line = 1'b1;
            wake_pool = 1'b1;
          end
        endcase
      end
    end

    // events
    if ($urandom_range(99) < p_event) begin
      release_ev   = 1'b1;
      release_line = lines[$urandom_range(NumLines - 1)];
    end
    pool_freed = ($urandom_range(99) < p_event / 2);
    if ($urandom_range(99) < p_event) begin
      row_write = 1'b1;
      row_set   = line_set(lines[$urandom_range(NumLines - 1)]);
    end

    // the turn moves to another line now and then, mostly one in the queue
    if ($urandom_range(999) < p_turn) begin
      la_t line;
      int  pick;
      line = lines[$urandom_range(NumLines - 1)];
      pick = $urandom_range(Entries - 1);
      if (m_state[pick] != SlotFree && $urandom_range(3) != 0) line = m_req[pick].line;
      set_turn($urandom_range(3) != 0, line);
    end

    // one new pass: a replay or a new request
    #1;
    if (head_valid && ($urandom_range(99) < p_take)) begin
      head_take = 1'b1;
    end else if (allow_alloc && free_valid && ($urandom_range(99) < p_alloc)) begin
      alloc          = 1'b1;
      alloc_req      = '0;
      alloc_req.op   = client_op_e'($urandom_range(2));
      alloc_req.line = lines[$urandom_range(NumLines - 1)];
      alloc_req.full = (alloc_req.op == OpStash);
      alloc_req.port = port_t'($urandom_range(1));
      alloc_req.tid  = tid_t'(next_id % 64);
      alloc_req.pool = pool_idx_t'(next_id / 64);
      next_id        = (next_id + 1) % 4096;
    end

    // order query of the pass in stage 1
    if (st1_valid) begin
      query_valid = 1'b1;
      query_line  = m_req[st1_slot].line;
      query_slot  = SlotBits'(st1_slot);
      query_write = (m_req[st1_slot].op != OpRead);
    end else begin
      // host request pass, which asks only whether a slot holds its line
      query_line = lines[$urandom_range(NumLines - 1)];
    end
    #1;
    check_outputs();
    blocked = 1'b0;
    behind  = 0;
    if (st1_valid) check_query(st1_slot, blocked, behind);

    @(posedge clk);
    model_edge();
    cycle++;
    st2_valid   = st1_valid;
    st2_slot    = st1_slot;
    st2_blocked = blocked;
    st2_behind  = behind;
    st1_valid   = head_take || alloc;
    st1_slot    = head_take ? int'(head_slot) : int'(free_slot);
    #1;
  endtask

  task automatic set_turn(bit on, la_t line);
    turn_on  = on;
    turn_set = line_set(line);
    turn_tag = tag_of(line, SetBits);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    drive_idle();
    set_turn(1'b0, '0);
    p_turn = 0;
    for (int e = 0; e < Entries; e++) begin
      m_state[e]   = SlotFree;
      m_seq[e]     = 0;
      m_req[e]     = '0;
      m_stale[e]   = 1'b0;
      m_turn[e]    = 1'b0;
      m_on_line[e] = 1'b0;
      m_on_set[e]  = 1'b0;
    end
    for (int i = 0; i < 4096; i++) id_live[i] = 1'b0;
    st1_valid = 1'b0;
    st2_valid = 1'b0;
    next_seq  = 1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;
    @(posedge clk);
    #1;
    // the model timer starts with the first cycle out of reset
    cycle = 1;
  endtask

  task automatic drain(int limit);
    int waited = 0;
    allow_alloc = 1'b0;
    p_take      = 100;
    while ((model_count() != 0 || st1_valid || st2_valid) && waited < limit) begin
      step(1'b0, 1'b1);
      waited++;
    end
    if (model_count() != 0) fail($sformatf("queue did not drain, %0d entries left", model_count()));
  endtask

  // DIRECTED: FULL QUEUE
  task automatic test_full();
    int guard = 0;
    $display("directed: full queue");
    allow_alloc = 1'b1;
    p_alloc     = 100;
    p_take      = 0;
    p_event     = 0;
    while (model_count() < int'(Entries) && guard < 100) begin
      step(1'b1, 1'b0);
      guard++;
    end
    // every entry was retried with wake_now; with no takes they all wait ready
    repeat (3) step(1'b1, 1'b0);
    if (free_valid !== 1'b0) fail("queue full but free_valid high");
    if (count !== (SlotBits + 1)'(Entries)) fail("count not at the queue size");
    drain(2000);
  endtask

  // DIRECTED: OLDEST FIRST AND SAME-LINE ORDER
  task automatic test_order();
    $display("directed: oldest-first replay and same-line order");
    for (int l = 0; l < NumLines; l++) lines[l] = la_t'(l);
    // all requests go to one line, so every write waits behind older ones
    for (int l = 1; l < NumLines; l++) lines[l] = lines[0];
    allow_alloc = 1'b1;
    p_alloc     = 80;
    p_take      = 60;
    p_success   = 30;
    p_event     = 10;
    repeat (3000) step(1'b0, 1'b0);
    drain(4000);
  endtask

  // DIRECTED: TURN'S LINE FIRST
  // One cycle with the inputs given, checked against the model before the edge.
  task automatic tick_directed();
    #1;
    check_outputs();
    @(posedge clk);
    model_edge();
    cycle++;
    #1;
    drive_idle();
  endtask

  task automatic alloc_directed(la_t line, int tag);
    alloc          = 1'b1;
    alloc_req      = '0;
    alloc_req.op   = OpRead;
    alloc_req.line = line;
    alloc_req.port = port_t'(0);
    alloc_req.tid  = tid_t'(tag);
    alloc_req.pool = pool_idx_t'(63);
  endtask

  // An older entry of another line and a younger entry of the turn's line are
  // both woken; the younger one must be offered first, and turn_busy must
  // follow the younger one from woken through flight to success.
  task automatic test_turn();
    la_t other;
    la_t mine;
    int  older;
    int  younger;
    $display("directed: turn's line first");
    // same set, different tag, so only the tag tells them apart
    other = la_t'(34'h0_0000_0400);
    mine  = la_t'(34'h0_0000_0800);
    if (model_count() != 0 || st1_valid || st2_valid) fail("turn test needs an empty queue");
    drive_idle();
    set_turn(1'b0, '0);
    p_turn = 0;

    alloc_directed(other, 0);
    older = int'(free_slot);
    tick_directed();
    alloc_directed(mine, 1);
    younger = int'(free_slot);
    tick_directed();
    // the older one fails and is woken at once, the younger waits for its line
    done_valid = 1'b1;
    done_slot  = SlotBits'(older);
    done_retry = 1'b1;
    wake_now   = 1'b1;
    tick_directed();
    done_valid = 1'b1;
    done_slot  = SlotBits'(younger);
    done_retry = 1'b1;
    wake_line  = 1'b1;
    set_turn(1'b1, mine);
    tick_directed();

    // marked but asleep: the older one is offered, and the line is not busy
    #1;
    if (!(head_valid && head_slot == SlotBits'(older))) fail("older woken entry not offered while the turn's entry sleeps");
    if (turn_busy !== 1'b0) fail("turn_busy high while the turn's entry sleeps");
    if (turn_asleep !== 1'b1) fail("turn_asleep low while the turn's entry sleeps on its line");
    release_ev   = 1'b1;
    release_line = mine;
    tick_directed();

    // both woken: the younger entry of the turn's line goes first
    #1;
    if (!(head_valid && head_slot == SlotBits'(younger))) begin
      fail($sformatf("head slot %0d, expected the turn's younger entry in slot %0d", head_slot, younger));
    end
    if (turn_busy !== 1'b1) fail("turn_busy low while the turn's entry is woken");
    if (turn_asleep !== 1'b0) fail("turn_asleep high after the turn's entry was woken");
    head_take = 1'b1;
    tick_directed();

    // in flight for two cycles, the second one its success: busy, and the
    // older one is offered again
    for (int c = 0; c < 2; c++) begin
      #1;
      if (turn_busy !== 1'b1) fail("turn_busy low while the turn's entry is in flight");
      if (!(head_valid && head_slot == SlotBits'(older))) fail("older entry not offered while the turn's entry is in flight");
      if (c == 1) begin
        done_valid = 1'b1;
        done_slot  = SlotBits'(younger);
        done_retry = 1'b0;
      end
      tick_directed();
    end
    #1;
    if (turn_busy !== 1'b0) fail("turn_busy high after the turn's entry finished");

    // a turn on the other line marks the older one, whatever the tag of the first turn
    set_turn(1'b1, other);
    tick_directed();
    #1;
    if (turn_busy !== 1'b1) fail("turn_busy low for a woken entry of the new turn's line");
    set_turn(1'b0, '0);
    tick_directed();
    #1;
    if (turn_busy !== 1'b0) fail("turn_busy high one cycle after the turn ended");
    drain(100);
  endtask

  // RANDOM
  task automatic test_random(int cycles);
    $display("random: %0d cycles", cycles);
    count_asleep = 1'b1;
    for (int l = 0; l < NumLines; l++) begin
      lines[l] = la_t'({$urandom, $urandom});
    end
    // two lines share a set
    lines[1] = lines[0] ^ la_t'(1) << (SetBits + 2);
    allow_alloc = 1'b1;
    for (int c = 0; c < cycles; c += 1000) begin
      p_alloc   = $urandom_range(20, 100);
      p_take    = $urandom_range(20, 100);
      p_success = $urandom_range(10, 90);
      p_event   = $urandom_range(0, 40);
      p_turn    = $urandom_range(0, 60);
      repeat (1000) step(1'b0, 1'b0);
    end
    count_asleep = 1'b0;
    set_turn(1'b0, '0);
    p_turn = 0;
    drain(4000);
  endtask

  initial begin
    int seed;
    errors    = 0;
    completed = 0;
    issued    = 0;
    waits_seen = 0;
    turn_passes = 0;
    count_asleep = 1'b0;
    asleep_line  = 0;
    asleep_set   = 0;
    asleep_off   = 0;
    asleep_other = 0;
    next_id   = 0;
    // +seed=N reseeds; otherwise the simulator's own seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int l = 0; l < NumLines; l++) lines[l] = la_t'(l * 4 + 1);
    reset_all();
    test_full();
    test_order();
    test_turn();
    test_random(20000);
    $display("requests issued %0d, completed %0d", issued, completed);
    if (issued != completed) fail("issued and completed differ");
    $display("line queries that found a slot %0d", waits_seen);
    if (waits_seen == 0) fail("no line query found a slot");
    $display("cycles in which the turn's line went ahead of an older woken entry %0d", turn_passes);
    if (turn_passes == 0) fail("the turn's line never went ahead of an older woken entry");
    $display("random cycles with the turn's line asleep on a line wake %0d, on a set wake only %0d",
             asleep_line, asleep_set);
    $display("random cycles with it asleep while no turn runs %0d, waiting on another wake only %0d",
             asleep_off, asleep_other);
    if (asleep_line == 0) fail("the turn's line never slept on a line wake");
    if (asleep_set == 0) fail("the turn's line never slept on a set wake alone");
    if (asleep_off == 0) fail("the turn's line never slept while no turn ran");
    if (asleep_other == 0) fail("the turn's line never waited on another wake alone");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "retry queue test failed");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
