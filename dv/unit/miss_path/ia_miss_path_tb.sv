// Unit testbench of the miss path, driven as the slice pipeline would drive it.
module ia_miss_path_tb;
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;


  localparam int unsigned SetsPerSlice = ReducedSetsPerSlice;
  localparam int unsigned PaWidth = ReducedPaWidth;
  localparam int unsigned SetBits = $clog2(SetsPerSlice);
  localparam int unsigned HostTracker = TrackerEntries - 1;
  localparam int unsigned HostPool = PoolEntries - 1;

  // CONFIGURATION
  int unsigned seed;
  int unsigned run_cycles;
  int unsigned watchdog_cycles;
  bit          throughput_mode;
  int unsigned mem_latency;
  int unsigned mem_jitter;
  int unsigned ready_pct;       // ready probability of the testbench's own sinks
  int unsigned mem_err_pct;     // fills that come back with an error or poison
  int unsigned bresp_err_pct;
  int unsigned flip_interval;   // cycles between single-bit pool flips, 0 for none
  int unsigned num_sets_used;
  int unsigned lines_per_set;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  // DUT PORTS
  logic [WdLanes-1:0]             wd_valid;
  logic [WdLanes-1:0]             wd_ready;
  wd_beat_t [WdLanes-1:0]         wd;
  pool_idx_t [WdLanes-1:0]        wd_entry;
  logic                           cam_valid;
  la_t                            cam_line;
  set_t                           cam_set;
  trk_cam_rsp_t                   cam_rsp;
  logic [TrackerBits:0]           trk_free;
  logic                           alloc_valid;
  trk_alloc_t                     alloc;
  trk_idx_t                       alloc_idx;
  logic                           coal_valid;
  trk_idx_t                       coal_idx;
  trk_waiter_t                    coal_waiter;
  logic                           coal_accept;
  logic [1:0]                     pool_cand_valid;
  pool_idx_t [1:0]                pool_cand;
  logic [1:0]                     pool_take;
  logic                           inst_valid;
  logic                           inst_ready;
  trk_install_t                   inst;
  logic                           inst_done;
  trk_idx_t                       inst_done_idx;
  logic                           release_pulse;
  la_t                            release_line;
  logic                           pool_freed;
  logic                           dat_b_valid;
  logic                           dat_b_ready;
  dat_rd_req_t                    dat_b_req;
  logic                           dat_b_rsp_valid;
  logic                           dat_b_rsp_ready;
  dat_rd_rsp_t                    dat_b_rsp;
  logic                           dat_w_valid;
  logic                           dat_w_ready;
  dat_wr_req_t                    dat_w_req;
  logic                           dat_w_done;
  dat_wr_done_t                   dat_w_done_info;
  logic                           rsp_valid;
  logic                           rsp_ready;
  slice_rsp_t                     rsp;
  logic                           mem_aw_valid;
  logic                           mem_aw_ready;
  mem_ax_t                        mem_aw;
  logic                           mem_w_valid;
  logic                           mem_w_ready;
  mem_w_t                         mem_w;
  logic                           mem_b_valid;
  logic                           mem_b_ready;
  mem_b_t                         mem_b;
  logic                           mem_ar_valid;
  logic                           mem_ar_ready;
  mem_ax_t                        mem_ar;
  logic                           mem_r_valid;
  logic                           mem_r_ready;
  mem_r_t                         mem_r;
  err_event_t                     err;

  ia_miss_path #(
    .SliceId     (0),
    .SetsPerSlice(SetsPerSlice),
    .PaWidth     (PaWidth)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .wd_valid_i       (wd_valid),
    .wd_ready_o       (wd_ready),
    .wd_i             (wd),
    .wd_entry_o       (wd_entry),
    .cam_valid_i      (cam_valid),
    .cam_line_i       (cam_line),
    .cam_set_i        (cam_set),
    .cam_rsp_o        (cam_rsp),
    .trk_free_o       (trk_free),
    .trk_host_free_o  (),
    .alloc_host_i     (1'b0),
    .alloc_valid_i    (alloc_valid),
    .alloc_i          (alloc),
    .alloc_idx_o      (alloc_idx),
    .coal_valid_i     (coal_valid),
    .coal_idx_i       (coal_idx),
    .coal_waiter_i    (coal_waiter),
    .coal_accept_o    (coal_accept),
    .pool_cand_valid_o(pool_cand_valid),
    .pool_cand_o      (pool_cand),
    .pool_take_i      (pool_take),
    .inst_valid_o     (inst_valid),
    .inst_ready_i     (inst_ready),
    .inst_o           (inst),
    .inst_done_i      (inst_done),
    .inst_done_idx_i  (inst_done_idx),
    .release_o        (release_pulse),
    .release_line_o   (release_line),
    .pool_freed_o     (pool_freed),
    .pool_free_o      (),
    .pool_free_idx_o  (),
    .hb_next_bank_i   ('0),
    .hb_valid_i       (1'b0),
    .hb_entry_i       ('0),
    .hb_half_i        (1'b0),
    .hb_poison_i      (1'b0),
    .hb_data_i        ('0),
    .dat_b_valid_o    (dat_b_valid),
    .dat_b_ready_i    (dat_b_ready),
    .dat_b_req_o      (dat_b_req),
    .dat_b_rsp_valid_i(dat_b_rsp_valid),
    .dat_b_rsp_ready_o(dat_b_rsp_ready),
    .dat_b_rsp_i      (dat_b_rsp),
    .dat_w_valid_o    (dat_w_valid),
    .dat_w_ready_i    (dat_w_ready),
    .dat_w_req_o      (dat_w_req),
    .dat_w_done_i     (dat_w_done),
    .dat_w_done_info_i(dat_w_done_info),
    .rsp_valid_o      (rsp_valid),
    .rsp_ready_i      (rsp_ready),
    .rsp_o            (rsp),
    .mem_aw_valid_o   (mem_aw_valid),
    .mem_aw_ready_i   (mem_aw_ready),
    .mem_aw_o         (mem_aw),
    .mem_w_valid_o    (mem_w_valid),
    .mem_w_ready_i    (mem_w_ready),
    .mem_w_o          (mem_w),
    .mem_b_valid_i    (mem_b_valid),
    .mem_b_ready_o    (mem_b_ready),
    .mem_b_i          (mem_b),
    .mem_ar_valid_o   (mem_ar_valid),
    .mem_ar_ready_i   (mem_ar_ready),
    .mem_ar_o         (mem_ar),
    .mem_r_valid_i    (mem_r_valid),
    .mem_r_ready_o    (mem_r_ready),
    .mem_r_i          (mem_r),
    .err_o            (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ERROR COUNTING
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // LINES AND DATA
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;

  function automatic line_data_t initial_data(la_t line);
    line_data_t value;
    for (int unsigned word = 0; word < LineBits / 32; word++) begin
      value[word*32+:32] = 32'(line) * 32'h9e37_79b1 ^ (32'(word) << 24) ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old_value, line_data_t new_value,
                                             line_strb_t strb);
    line_data_t value = old_value;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (strb[byte_index]) value[byte_index*8+:8] = new_value[byte_index*8+:8];
    end
    return value;
  endfunction

  function automatic logic [1:0] full_halves(line_strb_t strb);
    return {&strb[63:32], &strb[31:0]};
  endfunction

  la_t        lines[$];
  line_data_t gold[la_t];
  bit         retired[la_t];
  line_data_t mem_data[la_t];
  logic [1:0] mem_poison[la_t];

  function automatic line_data_t gold_of(la_t line);
    if (!gold.exists(line)) gold[line] = initial_data(line);
    return gold[line];
  endfunction

  function automatic line_data_t mem_of(la_t line);
    if (!mem_data.exists(line)) begin
      mem_data[line]   = initial_data(line);
      mem_poison[line] = '0;
    end
    return mem_data[line];
  endfunction

  // CACHE MODEL
  typedef struct {
    bit  valid;
    bit  pending;
    bit  dirty;
    la_t line;
  } way_state_t;

  way_state_t cache[int];
  line_data_t arr_data[int];
  logic [1:0] arr_poison[int];

  function automatic int way_key(set_t set, way_t way);
    return int'(set) * NumWays + int'(way);
  endfunction

  function automatic way_state_t way_of(set_t set, way_t way);
    way_state_t empty;
    empty = '{default: '0};
    if (!cache.exists(way_key(set, way))) cache[way_key(set, way)] = empty;
    return cache[way_key(set, way)];
  endfunction

  // TRACKER ENTRY MODEL
  typedef struct {
    bit              live;
    trk_alloc_t      info;
    int unsigned alloc_cycle;
    int unsigned     readers;        // responses still owed
    bit              coalescable;
    bit              inst_sent;
    bit              inst_done;
    bit              write_done;
    bit              mem_write_done;
    bit              victim_freed;   // victim entry freed by the memory writer
    bit              data_freed;     // client data entry freed by its reader
    bit              fill_seen;
    bit              victim_in;
    logic [1:0]      fill_poison;
    bit              release_victim; // victim line pulse expected next
    line_strb_t      strb;           // client strobes of a write
    int unsigned t_ar;
    int unsigned t_fill;
    int unsigned t_write;
    int unsigned t_inst;
  } record_t;

  int unsigned stage_sum[5];
  int unsigned     stage_count;

  record_t rec[TrackerEntries];

  function automatic bit kind_holds_way(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc, TrkWriteHit};
  endfunction

  function automatic bit kind_fills(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkReadBypass, TrkWriteMiss};
  endfunction

  // EXPECTED RESPONSES
  typedef struct {
    la_t         line;
    line_data_t  data;
    int unsigned record;
    bit          synth;
  } expect_t;

  expect_t     expected[int];
  int unsigned free_keys[$];
  int unsigned answered;

  // OPERATIONS
  typedef struct {
    bit          write;
    la_t         line;
    int unsigned key;
    pool_idx_t   pool;
    line_data_t  data;
    line_strb_t  strb;
    int unsigned delay;
    bit          wait_entry;  // parked until a tracker entry is free
    bit          through;     // directed write-through with a double-bit pool error
  } op_t;

  op_t op_q[$];        // ready for the pipeline
  op_t wd_q[$];        // writes waiting for a write-data lane
  int unsigned ops_issued;
  int unsigned ops_done;

  // POOL ACCOUNTING
  bit          pool_busy[PoolEntries];
  int unsigned client_held;
  int unsigned client_held_max;
  int unsigned lane_pairs;
  int unsigned lane_stalls;

  function automatic void pool_claim(pool_idx_t entry, string who);
    expect_true(int'(entry) != HostPool, $sformatf("%s got the host pool entry", who));
    expect_true(!pool_busy[entry], $sformatf("%s got pool entry %0d that is in use", who, entry));
    pool_busy[entry] = 1'b1;
  endfunction

  // PIPELINE PASSES
  typedef struct {
    bit              valid;
    bit              install;
    op_t             op;
    int unsigned lookup_cycle;
    trk_cam_rsp_t    cam;
  } pass_t;

  pass_t s1;
  pass_t s1r;
  pass_t s2;

  // pending install completions
  typedef struct {
    int unsigned due;
    trk_idx_t        idx;
  } done_t;
  done_t inst_due[$];

  // data array model queues
  typedef struct {
    int unsigned due;
    dat_rd_rsp_t     rsp;
  } b_rsp_t;
  b_rsp_t       b_q[$];
  dat_rd_rsp_t  b_hold;
  bit           b_holding;
  typedef struct {
    int unsigned due;
    dat_wr_done_t    info;
  } w_done_t;
  w_done_t      w_done_q[$];

  // MEMORY MODEL
  typedef struct {
    int unsigned due;
    logic [MemIdWidth-1:0] id;
    la_t             line;
    line_data_t      data;
    logic [1:0]      poison;
    logic [1:0]      bad;
    int unsigned     beat;
  } rd_txn_t;
  rd_txn_t rd_q[$];
  mem_r_t  r_hold;
  bit      r_holding;
  int      r_txn;

  typedef struct {
    logic [MemIdWidth-1:0] id;
    la_t                   line;
  } aw_txn_t;
  aw_txn_t aw_q[$];
  mem_w_t  w_beats[$];
  typedef struct {
    int unsigned due;
    logic [MemIdWidth-1:0] id;
    bit              bad;
  } b_txn_t;
  b_txn_t  bq[$];
  mem_b_t  b_out;
  bit      b_out_valid;
  la_t     writes_out[$];   // lines with a write accepted and no B yet
  la_t     write_line_of_id[int];
  bit      tainted_read[la_t];
  bit      tainted_write[la_t];
  int unsigned read_errors_injected;
  int unsigned write_errors_injected;
  int unsigned err_mem_read;
  int unsigned err_mem_write;
  int unsigned read_error_beats;        // R beats with poison or an error response
  int unsigned window_error_beats;      // the same since the last reset
  int unsigned window_err_mem_read;     // ErrMemRead events since the last reset
  int unsigned err_data_corr;
  int unsigned err_data_uncorr;
  int unsigned flips;

  // THROUGHPUT
  int unsigned window_start;
  int unsigned window_end;
  int unsigned     window_fills;

  // TRACE
  longint trace_line;

  function automatic void trace(la_t line, string message);
    if (trace_line >= 0 && la_t'(trace_line) == line) $display("TRACE %0d %h: %s", cycle, line, message);
  endfunction

  // HELPERS
  function automatic la_t make_line(int unsigned set_index, int unsigned tag_index);
    return la_of(tag_t'(tag_index * 7 + 3), set_t'(set_index), slice_t'(0), SetBits);
  endfunction

  function automatic bit line_in_list(la_t line, la_t list[$]);
    foreach (list[i]) if (list[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Records the pipeline CAM would see for a lookup made in cycle lookup.
  function automatic bit record_visible(int unsigned idx, int unsigned lookup);
    return rec[idx].live && (rec[idx].alloc_cycle < lookup);
  endfunction

  function automatic void check_cam(pass_t pass);
    trk_cam_rsp_t want;
    bit           found;
    want  = '0;
    found = 1'b0;
    for (int unsigned idx = 0; idx < TrackerEntries; idx++) begin
      if (!record_visible(idx, pass.lookup_cycle)) continue;
      if (rec[idx].info.line == pass.op.line ||
          (rec[idx].info.victim_valid && rec[idx].info.victim_line == pass.op.line)) begin
        expect_true(!found, "two live entries lock one line");
        found        = 1'b1;
        want.match   = 1'b1;
        want.idx     = trk_idx_t'(idx);
      end
      if (rec[idx].info.set == set_of(pass.op.line, SetBits)) begin
        if (kind_holds_way(rec[idx].info.kind)) want.busy_ways[rec[idx].info.way] = 1'b1;
        if (rec[idx].info.victim_valid) want.busy_ways[rec[idx].info.victim_way] = 1'b1;
      end
    end
    expect_true(pass.cam.match == want.match,
                $sformatf("CAM match %0d, expected %0d for line %h", pass.cam.match, want.match,
                          pass.op.line));
    if (want.match && pass.cam.match) begin
      expect_true(pass.cam.idx == want.idx, "CAM index differs from the locking entry");
    end
    expect_true(pass.cam.busy_ways == want.busy_ways,
                $sformatf("busy ways %h, expected %h", pass.cam.busy_ways, want.busy_ways));
  endfunction

  // INPUT DEFAULTS
  task automatic clear_inputs();
    wd_valid        = '0;
    wd              = '0;
    cam_valid       = 1'b0;
    cam_line        = '0;
    cam_set         = '0;
    alloc_valid     = 1'b0;
    alloc           = '0;
    coal_valid      = 1'b0;
    coal_idx        = '0;
    coal_waiter     = '0;
    pool_take       = '0;
    inst_ready      = 1'b0;
    inst_done       = 1'b0;
    inst_done_idx   = '0;
    dat_b_ready     = 1'b0;
    dat_b_rsp_valid = 1'b0;
    dat_b_rsp       = '0;
    dat_w_ready     = 1'b0;
    dat_w_done      = 1'b0;
    dat_w_done_info = '0;
    rsp_ready       = 1'b0;
    mem_aw_ready    = 1'b0;
    mem_w_ready     = 1'b0;
    mem_b_valid     = 1'b0;
    mem_b           = '0;
    mem_ar_ready    = 1'b0;
    mem_r_valid     = 1'b0;
    mem_r           = '0;
  endtask

  // WRITE-DATA LANES
  typedef struct {
    bit          busy;
    op_t         op;
    int unsigned sent;
    bit          first_half;
    pool_idx_t   entry;
  } lane_t;
  lane_t lane[WdLanes];

  task automatic drive_lanes(bit stop);
    for (int unsigned index = 0; index < WdLanes; index++) begin
      // lane 1 only while lane 0 is inside a line
      if (!lane[index].busy && wd_q.size() != 0 && !stop &&
          (index == 0 || (lane[0].busy && lane[0].sent == 1))) begin
        lane[index].busy       = 1'b1;
        lane[index].op         = wd_q.pop_front();
        lane[index].sent       = 0;
        lane[index].first_half = lane[index].op.through ? 1'b0 : 1'($urandom_range(1));
      end
      if (lane[index].busy && (throughput_mode || chance(80))) begin
        logic half;
        half = (lane[index].sent == 0) ? lane[index].first_half : !lane[index].first_half;
        wd_valid[index]   = 1'b1;
        wd[index].data    = lane[index].op.data[half*BeatBits+:BeatBits];
        wd[index].strb    = lane[index].op.strb[half*BeatBytes+:BeatBytes];
        wd[index].half    = half;
        wd[index].last    = (lane[index].sent == 1);
      end
    end
  endtask

  // A beat is written when it leaves the lane register, and readers wait
  // for it, so the flip waits until no lane register holds the entry.
  bit        double_pending;
  pool_idx_t double_entry;

  task automatic flip_double();
    for (int unsigned index = 0; index < WdLanes; index++) begin
      if (u_dut.u_mem_if.lane_held_valid[index] &&
          u_dut.u_mem_if.lane_held_entry[index] == double_entry) begin
        return;
      end
    end
    // Two flipped bits in word 0 of the half written first.
    flip_row(32'(double_entry[1:0]), 32'({double_entry[5:2], 1'b0}), 3);
    flip_row(32'(double_entry[1:0]), 32'({double_entry[5:2], 1'b0}), 9);
    doubles_injected++;
    double_pending = 1'b0;
  endtask

  task automatic observe_lanes();
    bit both;
    both = 1'b1;
    if (double_pending) flip_double();
    for (int unsigned index = 0; index < WdLanes; index++) begin
      if (wd_valid[index] && !wd_ready[index]) lane_stalls++;
      if (!(wd_valid[index] && wd_ready[index])) begin
        both = 1'b0;
        continue;
      end
      if (lane[index].sent == 0) begin
        lane[index].entry = wd_entry[index];
        pool_claim(wd_entry[index], "a write-data lane");
        client_held++;
        if (client_held > client_held_max) client_held_max = client_held;
        expect_true(client_held <= PoolClientCap, "client share above its cap");
      end else begin
        expect_true(wd_entry[index] == lane[index].entry, "lane entry changed inside a line");
      end
      lane[index].sent++;
      if (lane[index].sent == 2 && lane[index].op.through) begin
        double_pending = 1'b1;
        double_entry   = lane[index].entry;
      end
      if (lane[index].sent == 2) begin
        lane[index].op.pool = lane[index].entry;
        op_q.push_back(lane[index].op);
        lane[index].busy = 1'b0;
      end
    end
    if (both) begin
      lane_pairs++;
      expect_true(wd_entry[0][1:0] != wd_entry[1][1:0],
                  "two lanes wrote the same pool bank in one cycle");
    end
  endtask

  // PIPELINE DECISION
  // Fills in the allocation for the pass in S2; returns 0 to retry it.
  function automatic bit choose_way(set_t set, logic [NumWays-1:0] busy, output way_t way);
    int unsigned candidates[$];
    int unsigned invalid[$];
    for (int unsigned index = 0; index < NumWays; index++) begin
      way_state_t state;
      if (busy[index]) continue;
      state = way_of(set, way_t'(index));
      if (state.pending) continue;
      candidates.push_back(index);
      if (!state.valid) invalid.push_back(index);
    end
    if (candidates.size() == 0) return 1'b0;
    if (invalid.size() != 0 && (throughput_mode || chance(70))) begin
      way = way_t'(invalid[$urandom_range(invalid.size() - 1)]);
    end else begin
      way = way_t'(candidates[$urandom_range(candidates.size() - 1)]);
    end
    return 1'b1;
  endfunction

  logic [1:0] cand_used;

  function automatic bit take_candidate(output pool_idx_t entry);
    for (int unsigned index = 0; index < 2; index++) begin
      if (pool_cand_valid[index] && !cand_used[index]) begin
        cand_used[index] = 1'b1;
        entry = pool_cand[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned candidates_left();
    int unsigned count = 0;
    for (int unsigned index = 0; index < 2; index++) begin
      if (pool_cand_valid[index] && !cand_used[index]) count++;
    end
    return count;
  endfunction

  bit          s2_coal;
  bit          s2_alloc;
  bit          s2_retry;
  int unsigned retries;
  int unsigned retry_no_entry;
  int unsigned retry_no_pool;
  int unsigned life_total;
  int unsigned     life_count;
  int unsigned coalesced;
  int unsigned hits;

  task automatic decide_s2();
    logic [NumWays-1:0] busy;
    set_t               set;
    way_t               way;
    way_state_t         state;
    bit                 resident;
    way_t               resident_way;
    bit                 hazard;
    trk_alloc_t         next;

    s2_coal  = 1'b0;
    s2_alloc = 1'b0;
    s2_retry = 1'b0;
    cand_used = 0;
    if (!s2.valid || s2.install) return;

    set  = set_of(s2.op.line, SetBits);
    busy = s2.cam.busy_ways;

    // older passes that allocated after this lookup
    hazard = 1'b0;
    for (int unsigned idx = 0; idx < TrackerEntries; idx++) begin
      if (!rec[idx].live || rec[idx].alloc_cycle < s2.lookup_cycle) continue;
      if (rec[idx].info.line == s2.op.line ||
          (rec[idx].info.victim_valid && rec[idx].info.victim_line == s2.op.line)) hazard = 1'b1;
      if (rec[idx].info.set == set) begin
        if (kind_holds_way(rec[idx].info.kind)) busy[rec[idx].info.way] = 1'b1;
        if (rec[idx].info.victim_valid) busy[rec[idx].info.victim_way] = 1'b1;
      end
    end
    if (hazard) begin
      s2_retry = 1'b1;
      return;
    end

    if (s2.cam.match) begin
      if (!s2.op.write && s2.cam.coalesce && !chance(5)) begin
        s2_coal           = 1'b1;
        coal_valid        = 1'b1;
        coal_idx          = s2.cam.idx;
        coal_waiter.port  = port_t'(s2.op.key >> TidBits);
        coal_waiter.tid   = tid_t'(s2.op.key);
      end else begin
        s2_retry = 1'b1;
      end
      return;
    end

    resident     = 1'b0;
    resident_way = '0;
    for (int unsigned index = 0; index < NumWays; index++) begin
      state = way_of(set, way_t'(index));
      if (state.valid && !state.pending && state.line == s2.op.line) begin
        resident     = 1'b1;
        resident_way = way_t'(index);
      end
    end

    // read hit: served by port A, not by the miss path
    if (resident && !s2.op.write) begin
      if (!retired.exists(s2.op.line)) begin
        expect_true(arr_data[way_key(set, resident_way)] == gold_of(s2.op.line),
                    $sformatf("resident line %h differs from the reference", s2.op.line));
        expect_true(arr_poison[way_key(set, resident_way)] == '0, "resident line poisoned");
      end
      hits++;
      free_keys.push_back(s2.op.key);
      ops_done++;
      s2.valid = 1'b0;
      return;
    end

    if (trk_free == '0) begin
      s2_retry = 1'b1;
      s2.op.wait_entry = 1'b1;
      retry_no_entry++;
      return;
    end

    next      = '0;
    next.line = s2.op.line;
    next.set  = set;
    next.part = part_t'(s2.op.line);
    next.port = port_t'(s2.op.key >> TidBits);
    next.tid  = tid_t'(s2.op.key);

    if (resident) begin
      next.kind      = TrkWriteHit;
      next.way       = resident_way;
      next.data_pool = s2.op.pool;
      next.data_full = &s2.op.strb;
    end else begin
      bit through;
      through = !choose_way(set, busy, way) || s2.op.through;
      if (!s2.op.write) begin
        next.kind = (through || (!throughput_mode && chance(8))) ? TrkReadBypass : TrkReadMiss;
      end else if (through || chance(12)) begin
        next.kind = TrkWriteThrough;
        way       = '0;
      end else begin
        next.kind = (&s2.op.strb) ? TrkWriteAlloc : TrkWriteMiss;
      end
      if (s2.op.write) begin
        next.data_pool = s2.op.pool;
        next.data_full = &s2.op.strb;
      end
      if (kind_holds_way(next.kind)) begin
        next.way = way;
        state    = way_of(set, way);
        if (state.valid && state.dirty) begin
          next.victim_valid = 1'b1;
          next.victim_line  = state.line;
          next.victim_way   = way;
        end
      end
      if (kind_fills(next.kind) && !throughput_mode && chance(2)) next.poison_fill = 1'b1;
      if (candidates_left() < (int'(kind_fills(next.kind)) + int'(next.victim_valid))) begin
        s2_retry = 1'b1;
        retry_no_pool++;
        return;
      end
      if (kind_fills(next.kind)) void'(take_candidate(next.fill_pool));
      if (next.victim_valid) void'(take_candidate(next.victim_pool));
    end

    s2_alloc    = 1'b1;
    alloc_valid = 1'b1;
    alloc       = next;
    pool_take   = cand_used[1:0];
  endtask

  task automatic observe_s2();
    int unsigned idx;
    if (!s2.valid || s2.install) return;
    if (s2_retry || (s2_coal && !coal_accept)) begin
      retries++;
      s2.op.delay = throughput_mode ? 0 : $urandom_range(4);
      op_q.push_back(s2.op);
      return;
    end
    if (s2_coal) begin
      coalesced++;
      idx = 32'(coal_idx);
      expect_true(rec[idx].live && rec[idx].info.kind == TrkReadMiss && rec[idx].coalescable,
                  "coalescing accepted on an entry that no longer takes waiters");
      rec[idx].readers++;
      expected[s2.op.key] = '{line: s2.op.line, data: gold_of(s2.op.line), record: idx,
                              synth: rec[idx].info.poison_fill};
      ops_done++;
      return;
    end
    if (!s2_alloc) return;

    idx = 32'(alloc_idx);
    trace(alloc.line, $sformatf("alloc %0d kind %s way %0d victim %0d %h fill %0d vic %0d data %0d pf %0d",
                               idx, alloc.kind.name(), alloc.way, alloc.victim_valid, alloc.victim_line,
                               alloc.fill_pool, alloc.victim_pool, alloc.data_pool, alloc.poison_fill));
    if (alloc.victim_valid) trace(alloc.victim_line, $sformatf("victim of entry %0d", idx));
    expect_true(idx != HostTracker, "allocation took the host tracker entry");
    expect_true(!rec[idx].live, "allocation index names a live entry");
    rec[idx]             = '{default: '0};
    rec[idx].live        = 1'b1;
    rec[idx].info        = alloc;
    rec[idx].alloc_cycle = cycle;
    rec[idx].coalescable = (alloc.kind == TrkReadMiss);
    rec[idx].strb        = s2.op.strb;
    if (kind_fills(alloc.kind)) pool_claim(alloc.fill_pool, "a fill buffer");
    if (alloc.victim_valid) pool_claim(alloc.victim_pool, "a victim buffer");

    if (kind_holds_way(alloc.kind) && alloc.kind != TrkWriteHit) begin
      cache[way_key(alloc.set, alloc.way)] = '{valid: 1'b1, pending: 1'b1, dirty: 1'b0,
                                              line: alloc.line};
    end
    // a write hit turns the resident line dirty in the same pass
    if (alloc.kind == TrkWriteHit) cache[way_key(alloc.set, alloc.way)].dirty = 1'b1;
    if (s2.op.write) begin
      gold[s2.op.line] = merge_bytes(gold_of(s2.op.line), s2.op.data, s2.op.strb);
      trace(s2.op.line, $sformatf("write gold %h strb %h", gold[s2.op.line], s2.op.strb));
    end else begin
      rec[idx].readers = 1;
      expected[s2.op.key] = '{line: s2.op.line, data: gold_of(s2.op.line), record: idx,
                              synth: alloc.poison_fill};
    end
    if (alloc.poison_fill) retired[alloc.line] = 1'b1;
    ops_done++;
  endtask

  // INSTALLS
  task automatic observe_install();
    trk_idx_t   idx;
    logic [1:0] want_poison;
    if (inst_valid && inst_ready) begin
      idx = inst.idx;
      expect_true(rec[idx].live && !rec[idx].inst_sent, "install for an unexpected entry");
      expect_true(rec[idx].write_done, "install before the data array write finished");
      expect_true(inst.line == rec[idx].info.line && inst.set == rec[idx].info.set &&
                  inst.way == rec[idx].info.way, "install fields differ from the entry");
      expect_true(inst.dirty == (rec[idx].info.kind != TrkReadMiss), "install dirty bit wrong");
      // poison the installed line must carry: the fill's, less halves the client rewrote
      want_poison = '0;
      if (kind_fills(rec[idx].info.kind)) begin
        want_poison = rec[idx].info.poison_fill ? 2'b11 : rec[idx].fill_poison;
        if (rec[idx].info.kind == TrkWriteMiss) want_poison &= ~full_halves(rec[idx].strb);
      end
      expect_true(arr_poison[way_key(inst.set, inst.way)] == want_poison,
                  $sformatf("installed line %h poison %b, expected %b", inst.line,
                            arr_poison[way_key(inst.set, inst.way)], want_poison));
      if (!retired.exists(inst.line)) begin
        expect_true(arr_data[way_key(inst.set, inst.way)] == gold_of(inst.line),
                    $sformatf("installed line %h holds the wrong data", inst.line));
      end
      rec[idx].inst_sent = 1'b1;
      rec[idx].t_inst    = cycle;
      trace(inst.line, "install handshake");
      inst_due.push_back('{due: cycle + 2, idx: idx});
    end
  endtask

  // DATA ARRAY MODEL
  task automatic drive_data_array();
    dat_b_ready = throughput_mode || chance(ready_pct);
    dat_w_ready = throughput_mode || chance(ready_pct);
    if (!b_holding && b_q.size() != 0 && b_q[0].due <= cycle) begin
      b_hold    = b_q.pop_front().rsp;
      b_holding = 1'b1;
    end
    dat_b_rsp_valid = b_holding;
    dat_b_rsp       = b_hold;
    if (w_done_q.size() != 0 && w_done_q[0].due <= cycle) begin
      dat_w_done      = 1'b1;
      dat_w_done_info = w_done_q.pop_front().info;
    end
  endtask

  task automatic observe_data_array();
    int key;
    if (dat_b_valid && dat_b_ready) begin
      trk_idx_t idx;
      dat_rd_rsp_t value;
      idx = trk_idx_t'(dat_b_req.tag);
      expect_true(rec[idx].live && rec[idx].info.victim_valid &&
                  dat_b_req.set == rec[idx].info.set && dat_b_req.way == rec[idx].info.victim_way,
                  "victim read does not match its entry");
      key          = way_key(dat_b_req.set, dat_b_req.way);
      value.tag    = dat_b_req.tag;
      value.data   = arr_data.exists(key) ? arr_data[key] : '0;
      value.poison = arr_poison.exists(key) ? arr_poison[key] : '0;
      b_q.push_back('{due: cycle + 3 + $urandom_range(throughput_mode ? 0 : 4), rsp: value});
    end
    if (dat_b_rsp_valid && dat_b_rsp_ready) begin
      b_holding = 1'b0;
      rec[trk_idx_t'(dat_b_rsp.tag)].victim_in = 1'b1;
    end

    if (dat_w_valid && dat_w_ready) begin
      bit owner;
      owner = 1'b0;
      for (int unsigned idx = 0; idx < TrackerEntries; idx++) begin
        if (rec[idx].live && kind_holds_way(rec[idx].info.kind) && !rec[idx].write_done &&
            rec[idx].info.set == dat_w_req.set && rec[idx].info.way == dat_w_req.way) begin
          owner = 1'b1;
          rec[idx].t_write = cycle;
          if (rec[idx].info.victim_valid) begin
            expect_true(rec[idx].victim_in, "data array write before its victim was read");
          end
        end
      end
      expect_true(owner, "data array write with no entry waiting for it");
      trace(cache[way_key(dat_w_req.set, dat_w_req.way)].line, "data array write");
      key = way_key(dat_w_req.set, dat_w_req.way);
      if (!arr_data.exists(key)) begin
        arr_data[key]   = '0;
        arr_poison[key] = '0;
      end
      if (&dat_w_req.strb) begin
        arr_data[key]   = dat_w_req.data;
        arr_poison[key] = dat_w_req.poison;
      end else begin
        arr_data[key]   = merge_bytes(arr_data[key], dat_w_req.data, dat_w_req.strb);
        arr_poison[key] = (arr_poison[key] & ~full_halves(dat_w_req.strb)) | dat_w_req.poison;
      end
      w_done_q.push_back('{due: cycle + 2 + $urandom_range(throughput_mode ? 0 : 3),
                           info: '{set: dat_w_req.set, way: dat_w_req.way}});
    end
    if (dat_w_done) begin
      trace(cache[way_key(dat_w_done_info.set, dat_w_done_info.way)].line, "w_done");
      for (int unsigned idx = 0; idx < TrackerEntries; idx++) begin
        if (rec[idx].live && kind_holds_way(rec[idx].info.kind) && !rec[idx].write_done &&
            rec[idx].info.set == dat_w_done_info.set && rec[idx].info.way == dat_w_done_info.way) begin
          rec[idx].write_done = 1'b1;
        end
      end
    end
  endtask

  // MEMORY MODEL
  task automatic drive_memory();
    mem_ar_ready = throughput_mode || chance(85);
    mem_aw_ready = throughput_mode || chance(80);
    mem_w_ready  = throughput_mode || chance(80);

    if (!r_holding) begin
      int due[$];
      foreach (rd_q[index]) if (rd_q[index].due <= cycle) due.push_back(index);
      if (due.size() != 0) begin
        int pick;
        pick = due[throughput_mode ? 0 : $urandom_range(due.size() - 1)];
        r_txn            = pick;
        r_hold.id        = rd_q[pick].id;
        r_hold.data      = rd_q[pick].data[rd_q[pick].beat*BeatBits+:BeatBits];
        r_hold.poison    = rd_q[pick].poison[rd_q[pick].beat];
        r_hold.resp      = rd_q[pick].bad[rd_q[pick].beat] ? AxiRespSlvErr : AxiRespOkay;
        r_hold.last      = (rd_q[pick].beat == 1);
        r_holding        = 1'b1;
      end
    end
    mem_r_valid = r_holding;
    mem_r       = r_hold;

    if (!b_out_valid) begin
      foreach (bq[index]) begin
        if (bq[index].due <= cycle) begin
          b_out.id    = bq[index].id;
          b_out.resp  = bq[index].bad ? AxiRespSlvErr : AxiRespOkay;
          b_out_valid = 1'b1;
          bq.delete(index);
          break;
        end
      end
    end
    mem_b_valid = b_out_valid;
    mem_b       = b_out;
  endtask

  task automatic observe_memory();
    if (mem_ar_valid && mem_ar_ready) begin
      rd_txn_t txn;
      la_t line;
      line = la_t'(mem_ar.addr >> LineOffsetBits);
      expect_true(mem_ar.len == 8'd1 && mem_ar.size == 3'd5 && mem_ar.burst == AxiBurstIncr &&
                  mem_ar.addr[LineOffsetBits-1:0] == '0, "AR is not one aligned two-beat burst");
      expect_true(!line_in_list(line, writes_out),
                  $sformatf("read of line %h went to memory while a write of it was open", line));
      foreach (rd_q[index]) expect_true(rd_q[index].id != mem_ar.id, "AR ID reused while open");
      txn.due    = cycle + mem_latency + $urandom_range(mem_jitter);
      txn.id     = mem_ar.id;
      txn.line   = line;
      txn.data   = mem_of(line);
      trace(line, $sformatf("memory read %h", txn.data));
      txn.poison = mem_poison[line];
      txn.bad    = '0;
      txn.beat   = 0;
      if (!throughput_mode && chance(mem_err_pct)) begin
        if (chance(50)) txn.bad = 2'($urandom_range(1, 3));
        else txn.poison |= 2'($urandom_range(1, 3));
        read_errors_injected++;
        tainted_read[line] = 1'b1;
      end
      rd_q.push_back(txn);
      rec[trk_idx_t'(mem_ar.id)].t_ar = cycle;
    end

    if (mem_r_valid && mem_r_ready) begin
      trk_idx_t idx;
      idx = trk_idx_t'(r_hold.id);
      trace(rd_q[r_txn].line, $sformatf("R beat %0d", rd_q[r_txn].beat));
      if (r_hold.poison || r_hold.resp inside {AxiRespSlvErr, AxiRespDecErr}) begin
        read_error_beats++;
        window_error_beats++;
      end
      if (rd_q[r_txn].beat == 1) begin
        rec[idx].fill_seen   = 1'b1;
        rec[idx].t_fill      = cycle;
        // a bad or poisoned beat poisons the whole line
        rec[idx].fill_poison = ((rd_q[r_txn].poison | rd_q[r_txn].bad) != '0) ? 2'b11 : 2'b00;
        if (rec[idx].fill_poison != '0) retired[rd_q[r_txn].line] = 1'b1;
        if (throughput_mode && cycle >= window_start && cycle < window_end) window_fills++;
        rd_q.delete(r_txn);
      end else begin
        rd_q[r_txn].beat = 1;
      end
      r_holding = 1'b0;
    end

    if (mem_aw_valid && mem_aw_ready) begin
      la_t line;
      line = la_t'(mem_aw.addr >> LineOffsetBits);
      expect_true(mem_aw.len == 8'd1 && mem_aw.size == 3'd5 && mem_aw.burst == AxiBurstIncr &&
                  mem_aw.addr[LineOffsetBits-1:0] == '0, "AW is not one aligned two-beat burst");
      expect_true(!line_in_list(line, writes_out),
                  $sformatf("second write of line %h while the first is open", line));
      writes_out.push_back(line);
      aw_q.push_back('{id: mem_aw.id, line: line});
    end
    if (mem_w_valid && mem_w_ready) w_beats.push_back(mem_w);

    // a write is performed once its address and both beats are in
    if (aw_q.size() != 0 && w_beats.size() >= 2) begin
      aw_txn_t    txn;
      mem_w_t     beat0;
      mem_w_t     beat1;
      line_data_t value;
      bit         bad;
      txn   = aw_q.pop_front();
      beat0 = w_beats.pop_front();
      beat1 = w_beats.pop_front();
      expect_true(!beat0.last && beat1.last, "W last flag misplaced");
      value = merge_bytes(mem_of(txn.line), {beat1.data, beat0.data}, {beat1.strb, beat0.strb});
      trace(txn.line, $sformatf("memory write %h strb %h", value, {beat1.strb, beat0.strb}));
      mem_data[txn.line]   = value;
      mem_poison[txn.line] = mem_poison[txn.line] | {beat1.poison, beat0.poison};
      bad = !throughput_mode && chance(bresp_err_pct);
      if (bad) begin
        write_errors_injected++;
        tainted_write[txn.line] = 1'b1;
        retired[txn.line] = 1'b1;
      end
      if ({beat1.poison, beat0.poison} != '0) retired[txn.line] = 1'b1;
      write_line_of_id[int'(txn.id)] = txn.line;
      bq.push_back('{due: cycle + 8 + $urandom_range(throughput_mode ? 0 : 30), id: txn.id, bad: bad});
    end

    if (mem_b_valid && mem_b_ready) begin
      la_t line;
      trk_idx_t idx;
      line = write_line_of_id[int'(b_out.id)];
      foreach (writes_out[index]) begin
        if (writes_out[index] == line) begin
          writes_out.delete(index);
          break;
        end
      end
      idx = trk_idx_t'(b_out.id);
      expect_true(rec[idx].live, "B for an entry that is not live");
      rec[idx].mem_write_done = 1'b1;
      b_out_valid = 1'b0;
    end
  endtask

  // RESPONSES AND RELEASES
  task automatic observe_responses();
    int key;
    if (rsp_valid && rsp_ready) begin
      key = int'({rsp.port, rsp.tid});
      if (!expected.exists(key)) begin
        fail($sformatf("response for port %0d tid %0d that nobody is waiting for", rsp.port, rsp.tid));
      end else begin
        expect_t want;
        int unsigned idx;
        want = expected[key];
        idx  = want.record;
        expect_true(rec[idx].live && rec[idx].readers != 0, "response for a finished entry");
        trace(want.line, $sformatf("response %h want %h", rsp.data, want.data));
        if (want.synth) begin
          expect_true(rsp.poison == 2'b11, "poisoned fill did not answer with poison");
        end else if (rec[idx].fill_seen) begin
          expect_true(rsp.poison == rec[idx].fill_poison,
                      $sformatf("response poison %b, memory sent %b", rsp.poison,
                                rec[idx].fill_poison));
          for (int unsigned half = 0; half < 2; half++) begin
            if (!rec[idx].fill_poison[half] && !tainted_write.exists(want.line)) begin
              expect_true(rsp.data[half*BeatBits+:BeatBits] == want.data[half*BeatBits+:BeatBits],
                          $sformatf("read of line %h returned wrong data in half %0d", want.line, half));
            end
          end
        end else begin
          fail("response before the fill arrived");
        end
        rec[idx].readers--;
        rec[idx].coalescable = 1'b0;
        expected.delete(key);
        free_keys.push_back(key);
        answered++;
      end
    end
  endtask

  la_t pending_victim_line;
  bit  pending_victim;

  // EARLY FREES
  // Victim and client data entries are freed by the pool reader that reads
  // them for the last time, ahead of the release. The free ports are sampled
  // at the clock edge, so they line up with the pool freed pulse.
  localparam int unsigned EarlyFreePorts = 3;

  logic [EarlyFreePorts-1:0]      early_free_q;
  pool_idx_t [EarlyFreePorts-1:0] early_idx_q;

  always @(posedge clk) begin
    early_free_q <= u_dut.u_mem_if.free_req[EarlyFreePorts:1];
    early_idx_q  <= u_dut.u_mem_if.free_idx[EarlyFreePorts:1];
  end

  function automatic bit kind_has_data(trk_kind_e kind);
    return kind inside {TrkWriteMiss, TrkWriteAlloc, TrkWriteHit, TrkWriteThrough};
  endfunction

  function automatic bit observe_early_frees();
    bit any;
    any = 1'b0;
    for (int unsigned port = 0; port < EarlyFreePorts; port++) begin
      bit owner_found;
      if (!early_free_q[port]) continue;
      any         = 1'b1;
      owner_found = 1'b0;
      expect_true(pool_busy[early_idx_q[port]],
                  $sformatf("pool entry %0d freed early while not in use", early_idx_q[port]));
      for (int unsigned idx = 0; idx < TrackerEntries && !owner_found; idx++) begin
        if (!rec[idx].live) continue;
        if (rec[idx].info.victim_valid && !rec[idx].victim_freed &&
            rec[idx].info.victim_pool == early_idx_q[port]) begin
          expect_true(port == EarlyFreePorts - 1, "victim entry freed by an out engine");
          expect_true(rec[idx].victim_in, "victim entry freed before its data arrived");
          rec[idx].victim_freed = 1'b1;
          owner_found           = 1'b1;
        end else if (kind_has_data(rec[idx].info.kind) && !rec[idx].data_freed &&
                     rec[idx].info.data_pool == early_idx_q[port]) begin
          expect_true((port == EarlyFreePorts - 1) == (rec[idx].info.kind == TrkWriteThrough),
                      "client data entry freed by the wrong reader");
          rec[idx].data_freed = 1'b1;
          client_held--;
          owner_found = 1'b1;
        end
      end
      expect_true(owner_found, $sformatf("pool entry %0d freed early by no victim or data owner",
                                         early_idx_q[port]));
      pool_busy[early_idx_q[port]] = 1'b0;
    end
    return any;
  endfunction

  task automatic observe_release();
    bit freed_expected;
    freed_expected = observe_early_frees();
    if (!release_pulse) begin
      expect_true(!pending_victim, "victim line release pulse missing");
      expect_true(pool_freed == freed_expected, "pool freed pulse does not match the early frees");
      return;
    end
    if (pending_victim) begin
      expect_true(release_line == pending_victim_line, "victim release names the wrong line");
      pending_victim = 1'b0;
      expect_true(pool_freed == freed_expected, "pool freed pulse on a victim announcement");
      return;
    end
    for (int unsigned idx = 0; idx < TrackerEntries; idx++) begin
      trk_alloc_t info;
      if (!rec[idx].live || rec[idx].info.line != release_line) continue;
      info = rec[idx].info;
      expect_true(rec[idx].readers == 0, "entry released with readers unanswered");
      if (kind_holds_way(info.kind)) expect_true(rec[idx].write_done, "released before w_done");
      if (info.kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc}) begin
        expect_true(rec[idx].inst_done, "released before its install");
      end
      if (info.victim_valid || info.kind == TrkWriteThrough) begin
        expect_true(rec[idx].mem_write_done, "released before its memory write was acknowledged");
      end
      if (kind_holds_way(info.kind) && !retired.exists(info.line)) begin
        expect_true(arr_data[way_key(info.set, info.way)] == gold_of(info.line),
                    $sformatf("line %h in the data array differs from the reference", info.line));
      end
      if (kind_fills(info.kind)) begin
        pool_busy[info.fill_pool] = 1'b0;
        freed_expected = 1'b1;
      end
      if (info.victim_valid) begin
        expect_true(rec[idx].victim_freed, "released before its victim entry was freed");
        pending_victim      = 1'b1;
        pending_victim_line = info.victim_line;
      end
      if (kind_has_data(info.kind)) begin
        expect_true(rec[idx].data_freed, "released before its client data entry was freed");
      end
      rec[idx].live = 1'b0;
      trace(info.line, "release");
      life_total += cycle - rec[idx].alloc_cycle;
      if (info.kind == TrkReadMiss && !info.victim_valid && !info.poison_fill) begin
        stage_sum[0] += rec[idx].t_ar - rec[idx].alloc_cycle;
        stage_sum[1] += rec[idx].t_fill - rec[idx].t_ar;
        stage_sum[2] += rec[idx].t_write - rec[idx].t_fill;
        stage_sum[3] += rec[idx].t_inst - rec[idx].t_write;
        stage_sum[4] += cycle - rec[idx].t_inst;
        stage_count++;
      end
      life_count++;
      expect_true(pool_freed == freed_expected, "pool freed pulse does not match the release");
      return;
    end
    fail($sformatf("release of line %h that no entry holds", release_line));
  endtask

  task automatic observe_errors();
    if (!err.valid) return;
    // an event may stand for several of its kind, and names the line of the first
    case (err.kind)
      ErrMemRead: begin
        err_mem_read += 1 + err.more;
        window_err_mem_read += 1 + err.more;
        expect_true(tainted_read.exists(err.line), "ErrMemRead for a line with no injected error");
      end
      ErrMemWrite: begin
        err_mem_write += 1 + err.more;
        expect_true(tainted_write.exists(err.line), "ErrMemWrite for a line with no injected error");
      end
      ErrBufCorr: err_data_corr += 1 + err.more;
      ErrBufUncorr: err_data_uncorr += 1 + err.more;
      default: fail("unexpected error kind from the miss path");
    endcase
  endtask

  // POOL BIT FLIPS
  int unsigned doubles_injected;

  task automatic flip_row(int unsigned bank, int unsigned row, int unsigned bit_index);
    case (bank)
      0: u_dut.u_mem_if.gen_bank[0].u_ram.backdoor_flip(row, bit_index);
      1: u_dut.u_mem_if.gen_bank[1].u_ram.backdoor_flip(row, bit_index);
      2: u_dut.u_mem_if.gen_bank[2].u_ram.backdoor_flip(row, bit_index);
      default: u_dut.u_mem_if.gen_bank[3].u_ram.backdoor_flip(row, bit_index);
    endcase
  endtask

  // Each row is flipped at most once, so every flip stays a single-bit error.
  bit flipped[int];

  task automatic flip_pool_bit();
    int unsigned bank;
    int unsigned row;
    int unsigned bit_index;
    bank      = $urandom_range(PoolBanks - 1);
    row       = $urandom_range(31);
    bit_index = $urandom_range(288);  // data, check and poison bits; strobes are not coded
    if (flipped.exists(int'(bank * 32 + row))) return;
    flipped[int'(bank * 32 + row)] = 1'b1;
    flips++;
    flip_row(bank, row, bit_index);
  endtask

  // RESET IN TRAFFIC
  // Everything in flight is dropped. The tag array comes back empty, so the
  // reference of every line becomes what memory holds.
  task automatic reset_models();
    // events still pending at the reset are lost with it
    expect_true(window_err_mem_read <= window_error_beats, "more ErrMemRead events than bad R beats");
    window_err_mem_read = 0;
    window_error_beats  = 0;
    foreach (rec[idx]) rec[idx].live = 1'b0;
    foreach (expected[key]) free_keys.push_back(key);
    expected.delete();
    op_q.delete();
    wd_q.delete();
    foreach (lane[index]) lane[index].busy = 1'b0;
    s1      = '{default: '0};
    s1r     = '{default: '0};
    s2      = '{default: '0};
    s1_seen = '{default: '0};
    foreach (pool_busy[entry]) pool_busy[entry] = 1'b0;
    client_held = 0;
    cache.delete();
    arr_data.delete();
    arr_poison.delete();
    inst_due.delete();
    b_q.delete();
    w_done_q.delete();
    b_holding = 1'b0;
    rd_q.delete();
    aw_q.delete();
    w_beats.delete();
    bq.delete();
    r_holding   = 1'b0;
    b_out_valid = 1'b0;
    writes_out.delete();
    pending_victim = 1'b0;
    foreach (lines[index]) gold[lines[index]] = mem_of(lines[index]);
  endtask

  // OPERATION SOURCE
  function automatic op_t new_op(bit stream, int unsigned stream_index);
    op_t op;
    op = '{default: '0};
    if (stream) begin
      op.line = make_line(stream_index % SetsPerSlice, stream_index / SetsPerSlice + 1);
    end else begin
      do op.line = lines[$urandom_range(lines.size() - 1)]; while (retired.exists(op.line));
    end
    op.write = !stream && chance(40);
    if (op.write) begin
      for (int unsigned word = 0; word < LineBits / 32; word++) op.data[word*32+:32] = $urandom;
      case ($urandom_range(3))
        0: op.strb = '1;
        1: op.strb = {{32{1'b0}}, {32{1'b1}}};
        2: op.strb = {$urandom, $urandom};
        default: op.strb = '1;
      endcase
    end else begin
      op.key = free_keys.pop_front();
    end
    return op;
  endfunction

  // MAIN LOOP
  int unsigned stream_next;
  bit          stop_new;
  int unsigned phase;
  bit          pipe_paused;   // requests held back so write data piles up in the pool
  bit          cap_reached;
  int unsigned resets;
  int unsigned reset_at;
  op_t         directed_op;

  task automatic drive_cycle();
    clear_inputs();

    // pipeline S2 first, so S0 can see its decision
    decide_s2();

    // S0: install passes go first
    inst_ready = 1'b0;
    s1.valid   = 1'b0;
    if (inst_valid && (throughput_mode || chance(ready_pct))) begin
      inst_ready = 1'b1;
    end else if (op_q.size() != 0 && op_q[0].delay == 0 && !pipe_paused &&
                 !(op_q[0].wait_entry && trk_free == '0)) begin
      s1.valid        = 1'b1;
      s1.install      = 1'b0;
      s1.op           = op_q.pop_front();
      s1.op.wait_entry = 1'b0;
      s1.lookup_cycle = cycle;
      cam_valid       = 1'b1;
      cam_line        = s1.op.line;
      cam_set         = set_of(s1.op.line, SetBits);
    end
    foreach (op_q[index]) if (op_q[index].delay != 0) op_q[index].delay--;
    if (op_q.size() != 0 && op_q[0].delay != 0 && op_q.size() > 1) begin
      op_q.push_back(op_q.pop_front());
    end

    if (inst_due.size() != 0 && inst_due[0].due <= cycle) begin
      inst_done     = 1'b1;
      inst_done_idx = inst_due.pop_front().idx;
    end

    drive_lanes(stop_new && phase == 0);
    drive_data_array();
    drive_memory();
    rsp_ready = throughput_mode || chance(ready_pct);
  endtask

  pass_t s1_seen;

  task automatic observe_cycle();
    expect_true(int'(alloc_idx) != HostTracker || !alloc_valid, "host tracker entry offered");
    for (int unsigned index = 0; index < 2; index++) begin
      if (pool_cand_valid[index]) begin
        expect_true(int'(pool_cand[index]) != HostPool, "host pool entry offered to the pipe");
        expect_true(!pool_busy[pool_cand[index]],
                    $sformatf("pool candidate %0d is in use", pool_cand[index]));
      end
    end
    // a release pulse shows an entry freed at the end of the previous cycle
    observe_release();
    observe_lanes();
    observe_s2();
    observe_install();
    if (inst_done) begin
      trk_idx_t idx;
      idx = inst_done_idx;
      rec[idx].inst_done = 1'b1;
      cache[way_key(rec[idx].info.set, rec[idx].info.way)] =
        '{valid: 1'b1, pending: 1'b0, dirty: rec[idx].info.kind != TrkReadMiss,
          line: rec[idx].info.line};
    end
    observe_data_array();
    observe_memory();
    observe_responses();
    observe_errors();
    expect_true(client_held <= PoolClientCap, "client share above its cap");
    if (cam_valid) s1_seen = s1;
  endtask

  task automatic advance_pipe();
    // the CAM result arrives in S1, the decision is taken in S2
    s2  = s1r;
    s1r = '{default: '0};
    if (s1_seen.valid) begin
      s1r     = s1_seen;
      s1r.cam = cam_rsp;
      check_cam(s1r);
    end
    s1_seen.valid = 1'b0;
  endtask

  function automatic bit idle();
    if (op_q.size() != 0 || wd_q.size() != 0 || expected.size() != 0) return 1'b0;
    if (lane[0].busy || lane[1].busy || s1_seen.valid || s1r.valid || s2.valid) return 1'b0;
    foreach (rec[idx]) if (rec[idx].live) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%h", trace_line)) trace_line = -1;
    void'($urandom(seed));
    throughput_mode = $test$plusargs("throughput");
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = throughput_mode ? 6000 : 20000;
    watchdog_cycles = run_cycles + 20000;
    mem_latency     = 45;
    mem_jitter      = throughput_mode ? 0 : 10;
    ready_pct       = 75;
    if (!$value$plusargs("flip_interval=%d", flip_interval)) flip_interval = throughput_mode ? 0 : 150;
    if (!$value$plusargs("mem_err_pct=%d", mem_err_pct)) mem_err_pct = 3;
    if (!$value$plusargs("bresp_err_pct=%d", bresp_err_pct)) bresp_err_pct = 2;
    num_sets_used   = 6;
    lines_per_set   = 24;
    window_start    = 1500;
    reset_at        = $test$plusargs("no_reset") ? 0 : run_cycles / 2;
    window_end      = run_cycles - 500;

    for (int unsigned set_index = 0; set_index < num_sets_used; set_index++) begin
      for (int unsigned tag_index = 0; tag_index < lines_per_set; tag_index++) begin
        lines.push_back(make_line(set_index * 37 % SetsPerSlice, tag_index));
      end
    end
    for (int unsigned key = 0; key < (1 << (PortBits + TidBits)); key++) free_keys.push_back(key);

    clear_inputs();
    rst_n = 1'b0;
    cycle = 0;
    s1 = '{default: '0};
    s1r = '{default: '0};
    s2 = '{default: '0};
    s1_seen = '{default: '0};
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    stop_new = 1'b0;
    phase    = 0;
    while (1) begin
      @(posedge clk);
      #1;
      cycle++;
      if (!throughput_mode && cycle == reset_at) begin
        rst_n = 1'b0;
        clear_inputs();
        repeat (3) @(posedge clk);
        reset_models();
        resets++;
        #1 rst_n = 1'b1;
        // a read in the first cycle after reset, with a key of its own
        directed_op = new_op(1'b0, 0);
        if (directed_op.write) begin
          directed_op.write = 1'b0;
          directed_op.key   = free_keys.pop_front();
        end
        op_q.push_back(directed_op);
        ops_issued++;
      end
      advance_pipe();
      if (cycle >= run_cycles) stop_new = 1'b1;
      if (!stop_new) begin
        if (throughput_mode) begin
          if (op_q.size() < 8) begin
            op_q.push_back(new_op(1'b1, stream_next));
            stream_next++;
            ops_issued++;
          end
        end else if (chance(45) && free_keys.size() > 64 &&
                     (op_q.size() + wd_q.size()) < (pipe_paused ? 60 : 24)) begin
          op_t op;
          op = new_op(1'b0, 0);
          ops_issued++;
          if (op.write) wd_q.push_back(op);
          else op_q.push_back(op);
        end
        if (flip_interval != 0 && cycle % flip_interval == 0) flip_pool_bit();
        pipe_paused = !throughput_mode && (cycle % 3000) >= 2700;
      end
      drive_cycle();
      @(negedge clk);
      observe_cycle();
      if (stop_new) pipe_paused = 1'b0;
      if (client_held == PoolClientCap) cap_reached = 1'b1;
      if (stop_new && idle()) begin
        if (throughput_mode || phase == 1) break;
        // directed: a write-through whose pool row takes a double-bit error
        phase = 1;
        directed_op         = new_op(1'b0, 0);
        directed_op.write   = 1'b1;
        directed_op.through = 1'b1;
        directed_op.line    = make_line(200, 500);
        directed_op.strb    = '1;
        wd_q.push_back(directed_op);
        ops_issued++;
      end
      if (cycle > watchdog_cycles) begin
        fail("watchdog: the miss path did not drain");
        $display("open: ops %0d wd %0d expected %0d", op_q.size(), wd_q.size(), expected.size());
        foreach (rec[idx]) begin
          if (rec[idx].live) begin
            $display("  entry %0d kind %s line %h readers %0d wdone %0d inst %0d/%0d b %0d fill %0d",
                     idx, rec[idx].info.kind.name(), rec[idx].info.line, rec[idx].readers,
                     rec[idx].write_done, rec[idx].inst_sent, rec[idx].inst_done,
                     rec[idx].mem_write_done, rec[idx].fill_seen);
          end
        end
        break;
      end
    end

    // FINAL STATE
    // Every line not hit by an injected error reads back its last written value.
    if (!throughput_mode && errors == 0) begin
      foreach (lines[index]) begin
        la_t        line;
        bit         resident;
        line_data_t value;
        line = lines[index];
        if (retired.exists(line)) continue;
        resident = 1'b0;
        for (int unsigned way = 0; way < NumWays; way++) begin
          way_state_t state;
          state = way_of(set_of(line, SetBits), way_t'(way));
          if (state.valid && state.line == line) begin
            resident = 1'b1;
            value    = arr_data[way_key(set_of(line, SetBits), way_t'(way))];
            if (!state.dirty) begin
              expect_true(mem_of(line) == value, $sformatf("clean line %h differs from memory", line));
            end
          end
        end
        if (!resident) value = mem_of(line);
        expect_true(value == gold_of(line), $sformatf("line %h lost its last write", line));
      end
    end

    $display("cycles %0d ops %0d done %0d answered %0d hits %0d coalesced %0d retries %0d",
             cycle, ops_issued, ops_done, answered, hits, coalesced, retries);
    $display("retries for lack of: tracker entry %0d pool entry %0d; mean entry life %0d cycles",
             retry_no_entry, retry_no_pool, life_count != 0 ? life_total / life_count : 0);
    if (stage_count != 0) begin
      $display("read miss stages (mean cycles): to AR %0d, AR to fill %0d, fill to array write %0d, write to install %0d, install to release %0d",
               stage_sum[0] / stage_count, stage_sum[1] / stage_count, stage_sum[2] / stage_count,
               stage_sum[3] / stage_count, stage_sum[4] / stage_count);
    end
    $display("lane pairs %0d lane stalls %0d client share peak %0d flips %0d",
             lane_pairs, lane_stalls, client_held_max, flips);
    $display("resets in traffic %0d, double-bit pool errors %0d", resets, doubles_injected);
    $display("errors injected: read %0d write %0d; bad R beats %0d; logged: read %0d write %0d corr %0d uncorr %0d",
             read_errors_injected, write_errors_injected, read_error_beats, err_mem_read, err_mem_write,
             err_data_corr, err_data_uncorr);
    if (!throughput_mode) begin
      expect_true((read_errors_injected == 0) == (err_mem_read == 0),
                  "memory read errors and their log events disagree");
      expect_true((write_errors_injected == 0) == (err_mem_write == 0),
                  "memory write errors and their log events disagree");
      // No event may be lost while the unit is out of reset.
      expect_true(window_err_mem_read == window_error_beats,
                  $sformatf("%0d ErrMemRead events for %0d bad R beats since the reset",
                            window_err_mem_read, window_error_beats));
      expect_true(err_data_uncorr == doubles_injected,
                  "uncorrectable pool errors logged differ from the double-bit errors injected");
      expect_true(doubles_injected == 1 && mem_poison.exists(directed_op.line) &&
                  mem_poison[directed_op.line] == 2'b01,
                  "double-bit pool error did not reach memory as WUSER poison on its beat");
      expect_true(resets == (reset_at != 0 ? 1 : 0), "reset in traffic did not run");
      expect_true(cap_reached, "write bursts never filled the client share");
      expect_true(answered > 100 && coalesced > 0 && lane_pairs > 0,
                  "random run covered too little");
    end else begin
      real rate;
      rate = real'(window_fills) / real'(window_end - window_start);
      $display("MEASURED miss throughput %0.4f lines per cycle per slice at %0d cycles memory latency (target 0.5)",
               rate, mem_latency);
      // the tracker is sized for one fill every two cycles
      if (2 * window_fills < window_end - window_start) fail("miss throughput below 0.5 lines per cycle");
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

endmodule
