// Miss status holding registers of one slice: locks, waiters, and the progress of every entry.
module ia_tracker #(
  parameter int unsigned SetsPerSlice = 2048,
  localparam int unsigned SetBits = $clog2(SetsPerSlice)
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // lookup
  input  logic                                        cam_valid_i,
  input  ia_llc_pkg::la_t                             cam_line_i,
  input  ia_llc_pkg::set_t                            cam_set_i,
  output ia_slice_pkg::trk_cam_rsp_t                  cam_rsp_o,

  // allocation and coalescing
  output logic [ia_llc_pkg::TrackerBits:0]            trk_free_o,
  output logic [ia_llc_pkg::TrackerEntries-1:0]       busy_o,        // entries in use
  output logic                                        host_free_o,   // reserved entry is free
  input  logic                                        alloc_host_i,  // host data may take it
  input  logic                                        alloc_valid_i,
  input  ia_slice_pkg::trk_alloc_t                    alloc_i,
  output ia_llc_pkg::trk_idx_t                        alloc_idx_o,
  input  logic                                        coal_valid_i,
  input  ia_llc_pkg::trk_idx_t                        coal_idx_i,
  input  ia_slice_pkg::trk_waiter_t                   coal_waiter_i,
  output logic                                        coal_accept_o,

  // install passes
  output logic                                        inst_valid_o,
  input  logic                                        inst_ready_i,
  output ia_slice_pkg::trk_install_t                  inst_o,
  input  logic                                        inst_done_i,
  input  ia_llc_pkg::trk_idx_t                        inst_done_idx_i,

  // release
  output logic                                        release_o,
  output ia_llc_pkg::la_t                             release_line_o,

  // victim reads on data array port B
  output logic                                        dat_b_valid_o,
  input  logic                                        dat_b_ready_i,
  output ia_slice_pkg::dat_rd_req_t                   dat_b_req_o,

  // data array write completion
  input  logic                                        dat_w_done_i,
  input  ia_slice_pkg::dat_wr_done_t                  dat_w_done_info_i,

  // entry fields seen by the memory interface
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::TrackerEntries-1:0] entry_fill_pool_o,
  output ia_llc_pkg::pool_idx_t [ia_llc_pkg::TrackerEntries-1:0] entry_victim_pool_o,
  output ia_llc_pkg::la_t [ia_llc_pkg::TrackerEntries-1:0]       entry_line_o,
  output ia_llc_pkg::la_t [ia_llc_pkg::TrackerEntries-1:0]       entry_mw_line_o,
  output ia_llc_pkg::port_t [ia_llc_pkg::TrackerEntries-1:0]     waiter_port_o,
  output ia_llc_pkg::tid_t [ia_llc_pkg::TrackerEntries-1:0]      waiter_tid_o,

  // fill requests
  output logic                                        ar_valid_o,
  input  logic                                        ar_ready_i,
  output ia_llc_pkg::trk_idx_t                        ar_idx_o,
  output ia_llc_pkg::la_t                             ar_line_o,

  // memory writes
  output logic                                        mw_valid_o,
  input  logic                                        mw_ready_i,
  output ia_llc_pkg::trk_idx_t                        mw_idx_o,
  output ia_llc_pkg::la_t                             mw_line_o,
  output ia_llc_pkg::pool_idx_t                       mw_pool_o,
  output logic                                        mw_strobed_o,  // write-through keeps client strobes

  // pool reads toward the data array and the response port
  output logic                                        job_valid_o,
  input  logic                                        job_ready_i,
  output ia_llc_pkg::trk_idx_t                        job_idx_o,
  output logic                                        job_rsp_o,
  output logic                                        job_write_o,
  output logic                                        job_merge_o,
  output logic                                        job_synth_o,     // fill is poison, no pool read
  output logic                                        job_full_strb_o,
  output ia_llc_pkg::pool_idx_t                       job_src_pool_o,  // fill rows, or client rows when plain
  output ia_llc_pkg::pool_idx_t                       job_data_pool_o, // client rows of a merge
  output ia_llc_pkg::set_t                            job_set_o,
  output ia_llc_pkg::way_t                            job_way_o,
  output ia_llc_pkg::port_t                           job_port_o,
  output ia_llc_pkg::tid_t                            job_tid_o,
  output logic [ia_llc_pkg::TrackerEntries-1:0]       job_waiters_o,

  // progress events from the memory interface
  input  logic                                        fill_done_i,
  input  ia_llc_pkg::trk_idx_t                        fill_done_idx_i,
  input  logic                                        victim_done_i,
  input  ia_llc_pkg::trk_idx_t                        victim_done_idx_i,
  input  logic                                        mw_done_i,
  input  ia_llc_pkg::trk_idx_t                        mw_done_idx_i,
  input  logic                                        answered_i,
  input  ia_llc_pkg::trk_idx_t                        answered_idx_i,
  input  logic                                        waiter_free_i,
  input  ia_llc_pkg::trk_idx_t                        waiter_free_idx_i,

  // pool entries given back at release
  output logic                                        pool_free_o,
  output ia_llc_pkg::pool_idx_t                       pool_free_idx_o
);

  import ia_llc_pkg::*;
  import ia_slice_pkg::*;

  `include "ia_assert.svh"

  localparam int unsigned Entries = TrackerEntries;
  localparam int unsigned Waiters = TrackerEntries;
  localparam int unsigned HostEntry = TrackerEntries - 1;
  localparam int unsigned CountBits = TrackerBits + 1;
  localparam set_t SetMask = set_t'((1 << SetBits) - 1);

  typedef logic [Entries-1:0] entry_vec_t;

  function automatic logic kind_fills(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkReadBypass, TrkWriteMiss, TrkHostFill};
  endfunction

  function automatic logic kind_answers(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkReadBypass};
  endfunction

  function automatic logic kind_writes_array(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc, TrkWriteHit, TrkHostFill};
  endfunction

  function automatic logic kind_installs(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc, TrkHostFill};
  endfunction

  function automatic logic kind_holds_way(trk_kind_e kind);
    return kind inside {TrkReadMiss, TrkWriteMiss, TrkWriteAlloc, TrkWriteHit, TrkHostFill, TrkMaintWb};
  endfunction

  // ENTRY STATE
  entry_vec_t      valid_q;
  trk_alloc_t      info_q     [Entries];
  entry_vec_t      ar_sent_q;
  entry_vec_t      fill_done_q;
  entry_vec_t      vrd_sent_q;
  entry_vec_t      vrd_done_q;
  entry_vec_t      mw_sent_q;
  entry_vec_t      mw_done_q;
  entry_vec_t      ans_sent_q;
  entry_vec_t      ans_done_q;
  entry_vec_t      wr_sent_q;
  entry_vec_t      wr_done_q;
  entry_vec_t      inst_sent_q;
  entry_vec_t      inst_done_q;
  logic [CountBits-1:0] free_count_q;

  // WAITER TABLE
  logic [Waiters-1:0] wt_valid_q;
  trk_idx_t           wt_owner_q [Waiters];
  port_t              wt_port_q  [Waiters];
  tid_t               wt_tid_q   [Waiters];

  // EVENTS
  entry_vec_t fill_ev;
  entry_vec_t victim_ev;
  entry_vec_t mw_ev;
  entry_vec_t ans_ev;
  entry_vec_t inst_ev;

  // REQUEST VECTORS
  entry_vec_t ar_req;
  entry_vec_t vrd_req;
  entry_vec_t mw_req;
  entry_vec_t rsp_part;
  entry_vec_t wr_part;
  entry_vec_t job_req;
  entry_vec_t inst_req;
  entry_vec_t rel_req;
  entry_vec_t wr_match;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ar_req[e]   = valid_q[e] && !ar_sent_q[e];
      vrd_req[e]  = valid_q[e] && !vrd_sent_q[e];
      mw_req[e]   = valid_q[e] && !mw_sent_q[e] && vrd_done_q[e];
      // A fill is dispatched in the cycle its last row is written, which is
      // why coalescing closes on the same event.
      rsp_part[e] = valid_q[e] && !ans_sent_q[e] && (fill_done_q[e] || fill_ev[e]);
      wr_part[e]  = valid_q[e] && !wr_sent_q[e] && (fill_done_q[e] || fill_ev[e]) &&
                    vrd_done_q[e];
      job_req[e]  = rsp_part[e] || wr_part[e];
      wr_match[e] = dat_w_done_i && valid_q[e] && wr_sent_q[e] && !wr_done_q[e] &&
                    ((info_q[e].set & SetMask) == (dat_w_done_info_i.set & SetMask)) &&
                    (info_q[e].way == dat_w_done_info_i.way);
      // The write and install completions are used in the cycle they arrive,
      // which takes a cycle off every miss at full load.
      inst_req[e] = valid_q[e] && !inst_sent_q[e] && (wr_done_q[e] || wr_match[e]);
      rel_req[e]  = valid_q[e] && fill_done_q[e] && vrd_done_q[e] && mw_done_q[e] &&
                    ans_done_q[e] && wr_done_q[e] && (inst_done_q[e] || inst_ev[e]);
    end
  end

  // ALLOCATION
  entry_vec_t free_vec;
  logic       alloc_found;
  logic       alloc_fire;

  // Host data takes its reserved entry first, so that it never takes a
  // common entry that the decision stage holds back for another pass.
  always_comb begin
    free_vec    = ~valid_q;
    free_vec[HostEntry] = !valid_q[HostEntry] && alloc_host_i;
    alloc_idx_o = '0;
    alloc_found = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free_vec[e]) begin
        alloc_idx_o = trk_idx_t'(e);
        alloc_found = 1'b1;
      end
    end
    if (free_vec[HostEntry]) alloc_idx_o = trk_idx_t'(HostEntry);
  end

  assign alloc_fire  = alloc_valid_i && alloc_found;
  assign trk_free_o  = free_count_q;
  assign busy_o      = valid_q;
  assign host_free_o = !valid_q[HostEntry];

  // COALESCING
  logic     wt_found;
  trk_idx_t wt_slot;

  always_comb begin
    wt_found = 1'b0;
    wt_slot  = '0;
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (!wt_valid_q[w]) begin
        wt_found = 1'b1;
        wt_slot  = trk_idx_t'(w);
      end
    end
  end

  // Coalescing closes in the cycle the fill completes, which is the first
  // cycle its answer can be dispatched, so the waiter snapshot taken there is
  // complete.
  assign coal_accept_o = coal_valid_i && valid_q[coal_idx_i] && wt_found &&
                         (info_q[coal_idx_i].kind == TrkReadMiss) &&
                         !fill_done_q[coal_idx_i] && !fill_ev[coal_idx_i] &&
                         !ans_sent_q[coal_idx_i];

  // CAM
  trk_cam_rsp_t cam_rsp_d;
  trk_cam_rsp_t cam_rsp_q;

  always_comb begin
    cam_rsp_d = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (valid_q[e]) begin
        if (info_q[e].line == cam_line_i) begin
          cam_rsp_d.match    = 1'b1;
          cam_rsp_d.idx      = trk_idx_t'(e);
          cam_rsp_d.coalesce = (info_q[e].kind == TrkReadMiss) && !fill_done_q[e] &&
                               !ans_sent_q[e];
        end else if (info_q[e].victim_valid && (info_q[e].victim_line == cam_line_i)) begin
          cam_rsp_d.match    = 1'b1;
          cam_rsp_d.idx      = trk_idx_t'(e);
          cam_rsp_d.coalesce = 1'b0;
        end
      end
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (valid_q[e] && ((info_q[e].set & SetMask) == (cam_set_i & SetMask))) begin
        if (kind_holds_way(info_q[e].kind)) cam_rsp_d.busy_ways[info_q[e].way] = 1'b1;
        if (info_q[e].kind == TrkMaintWb) cam_rsp_d.wb_ways[info_q[e].way] = 1'b1;
        if (info_q[e].victim_valid) cam_rsp_d.busy_ways[info_q[e].victim_way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_rsp_q <= '0;
    end else if (cam_valid_i) begin
      cam_rsp_q <= cam_rsp_d;
    end
  end

  assign cam_rsp_o = cam_rsp_q;

  // ISSUE ARBITERS
  entry_vec_t ar_grant;
  trk_idx_t   ar_pick;
  logic       ar_any;
  entry_vec_t vrd_grant;
  trk_idx_t   vrd_pick;
  logic       vrd_any;
  entry_vec_t mw_grant;
  trk_idx_t   mw_pick;
  logic       mw_any;
  entry_vec_t job_grant;
  trk_idx_t   job_pick;
  logic       job_any;
  entry_vec_t inst_grant;
  trk_idx_t   inst_pick;
  logic       inst_any;
  entry_vec_t rel_grant;
  trk_idx_t   rel_pick;
  logic       rel_any;

  logic ar_load;
  logic vrd_load;
  logic mw_load;
  logic job_load;
  logic inst_load;
  logic rel_load;

  ia_rr_arb #(
    .N(Entries)
  ) u_ar_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (ar_req),
    .take_i     (ar_load),
    .grant_o    (ar_grant),
    .grant_idx_o(ar_pick),
    .valid_o    (ar_any)
  );

  ia_rr_arb #(
    .N(Entries)
  ) u_vrd_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (vrd_req),
    .take_i     (vrd_load),
    .grant_o    (vrd_grant),
    .grant_idx_o(vrd_pick),
    .valid_o    (vrd_any)
  );

  ia_rr_arb #(
    .N(Entries)
  ) u_mw_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (mw_req),
    .take_i     (mw_load),
    .grant_o    (mw_grant),
    .grant_idx_o(mw_pick),
    .valid_o    (mw_any)
  );

  ia_rr_arb #(
    .N(Entries)
  ) u_job_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (job_req),
    .take_i     (job_load),
    .grant_o    (job_grant),
    .grant_idx_o(job_pick),
    .valid_o    (job_any)
  );

  ia_rr_arb #(
    .N(Entries)
  ) u_inst_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (inst_req),
    .take_i     (inst_load),
    .grant_o    (inst_grant),
    .grant_idx_o(inst_pick),
    .valid_o    (inst_any)
  );

  ia_rr_arb #(
    .N(Entries)
  ) u_rel_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rel_req),
    .take_i     (rel_load),
    .grant_o    (rel_grant),
    .grant_idx_o(rel_pick),
    .valid_o    (rel_any)
  );

  // OUTPUT REGISTERS
  logic        ar_valid_q;
  trk_idx_t    ar_idx_q;
  logic        vrd_valid_q;
  trk_idx_t    vrd_idx_q;
  logic        mw_valid_q;
  trk_idx_t    mw_idx_q;
  logic        job_valid_q;
  trk_idx_t    job_idx_q;
  logic        job_rsp_q;
  logic        job_write_q;
  entry_vec_t  job_waiters_q;
  logic        inst_valid_q;
  trk_idx_t    inst_idx_q;
  logic        rel_valid_q;
  la_t         rel_line_q;
  logic        rel_victim_q;   // victim line still to be announced
  la_t         rel_victim_line_q;

  // An allocation that needs a fill goes straight to AR when nothing older waits.
  logic ar_direct;

  assign ar_load   = ar_any && (!ar_valid_q || ar_ready_i);
  assign ar_direct = alloc_fire && kind_fills(alloc_i.kind) && !alloc_i.poison_fill && !ar_any &&
                     (!ar_valid_q || ar_ready_i);
  assign vrd_load  = vrd_any && (!vrd_valid_q || dat_b_ready_i);
  assign mw_load   = mw_any && (!mw_valid_q || mw_ready_i);
  assign job_load  = job_any && (!job_valid_q || job_ready_i);
  assign inst_load = inst_any && (!inst_valid_q || inst_ready_i);
  assign rel_load  = rel_any && !rel_victim_q;

  // waiters of the entry being dispatched
  entry_vec_t job_waiters_d;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      job_waiters_d[w] = wt_valid_q[w] && (wt_owner_q[w] == job_pick);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q        <= 1'b0;
      ar_idx_q          <= '0;
      vrd_valid_q       <= 1'b0;
      vrd_idx_q         <= '0;
      mw_valid_q        <= 1'b0;
      mw_idx_q          <= '0;
      job_valid_q       <= 1'b0;
      job_idx_q         <= '0;
      job_rsp_q         <= 1'b0;
      job_write_q       <= 1'b0;
      job_waiters_q     <= '0;
      inst_valid_q      <= 1'b0;
      inst_idx_q        <= '0;
      rel_valid_q       <= 1'b0;
      rel_line_q        <= '0;
      rel_victim_q      <= 1'b0;
      rel_victim_line_q <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_idx_q   <= ar_pick;
      end else if (ar_direct) begin
        ar_valid_q <= 1'b1;
        ar_idx_q   <= alloc_idx_o;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end

      if (vrd_load) begin
        vrd_valid_q <= 1'b1;
        vrd_idx_q   <= vrd_pick;
      end else if (dat_b_ready_i) begin
        vrd_valid_q <= 1'b0;
      end

      if (mw_load) begin
        mw_valid_q <= 1'b1;
        mw_idx_q   <= mw_pick;
      end else if (mw_ready_i) begin
        mw_valid_q <= 1'b0;
      end

      if (job_load) begin
        job_valid_q   <= 1'b1;
        job_idx_q     <= job_pick;
        job_rsp_q     <= rsp_part[job_pick];
        job_write_q   <= wr_part[job_pick];
        job_waiters_q <= rsp_part[job_pick] ? job_waiters_d : '0;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end

      if (inst_load) begin
        inst_valid_q <= 1'b1;
        inst_idx_q   <= inst_pick;
      end else if (inst_ready_i) begin
        inst_valid_q <= 1'b0;
      end

      // one lock announced per cycle
      if (rel_victim_q) begin
        rel_valid_q  <= 1'b1;
        rel_line_q   <= rel_victim_line_q;
        rel_victim_q <= 1'b0;
      end else if (rel_load) begin
        rel_valid_q       <= 1'b1;
        rel_line_q        <= info_q[rel_pick].line;
        rel_victim_q      <= info_q[rel_pick].victim_valid;
        rel_victim_line_q <= info_q[rel_pick].victim_line;
      end else begin
        rel_valid_q <= 1'b0;
      end
    end
  end

  // ENTRY UPDATE

  always_comb begin
    fill_ev   = '0;
    victim_ev = '0;
    mw_ev     = '0;
    ans_ev    = '0;
    inst_ev   = '0;
    if (fill_done_i) fill_ev[fill_done_idx_i] = 1'b1;
    if (victim_done_i) victim_ev[victim_done_idx_i] = 1'b1;
    if (mw_done_i) mw_ev[mw_done_idx_i] = 1'b1;
    if (answered_i) ans_ev[answered_idx_i] = 1'b1;
    if (inst_done_i) inst_ev[inst_done_idx_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      ar_sent_q   <= '0;
      fill_done_q <= '0;
      vrd_sent_q  <= '0;
      vrd_done_q  <= '0;
      mw_sent_q   <= '0;
      mw_done_q   <= '0;
      ans_sent_q  <= '0;
      ans_done_q  <= '0;
      wr_sent_q   <= '0;
      wr_done_q   <= '0;
      inst_sent_q <= '0;
      inst_done_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (alloc_fire && (alloc_idx_o == trk_idx_t'(e))) begin
          valid_q[e]     <= 1'b1;
          ar_sent_q[e]   <= !kind_fills(alloc_i.kind) || alloc_i.poison_fill || ar_direct;
          fill_done_q[e] <= !kind_fills(alloc_i.kind) || alloc_i.poison_fill;
          vrd_sent_q[e]  <= !alloc_i.victim_valid;
          vrd_done_q[e]  <= !alloc_i.victim_valid;
          mw_sent_q[e]   <= !alloc_i.victim_valid && (alloc_i.kind != TrkWriteThrough);
          mw_done_q[e]   <= !alloc_i.victim_valid && (alloc_i.kind != TrkWriteThrough);
          ans_sent_q[e]  <= !kind_answers(alloc_i.kind);
          ans_done_q[e]  <= !kind_answers(alloc_i.kind);
          wr_sent_q[e]   <= !kind_writes_array(alloc_i.kind);
          wr_done_q[e]   <= !kind_writes_array(alloc_i.kind);
          inst_sent_q[e] <= !kind_installs(alloc_i.kind);
          inst_done_q[e] <= !kind_installs(alloc_i.kind);
        end else begin
          if (rel_load && rel_grant[e]) valid_q[e] <= 1'b0;
          if (ar_load && ar_grant[e]) ar_sent_q[e] <= 1'b1;
          if (fill_ev[e]) fill_done_q[e] <= 1'b1;
          if (vrd_load && vrd_grant[e]) vrd_sent_q[e] <= 1'b1;
          if (victim_ev[e]) vrd_done_q[e] <= 1'b1;
          if (mw_load && mw_grant[e]) mw_sent_q[e] <= 1'b1;
          if (mw_ev[e]) mw_done_q[e] <= 1'b1;
          if (job_load && job_grant[e]) begin
            if (rsp_part[e]) ans_sent_q[e] <= 1'b1;
            if (wr_part[e]) wr_sent_q[e] <= 1'b1;
          end
          if (ans_ev[e]) ans_done_q[e] <= 1'b1;
          if (wr_match[e]) wr_done_q[e] <= 1'b1;
          if (inst_load && inst_grant[e]) inst_sent_q[e] <= 1'b1;
          if (inst_ev[e]) inst_done_q[e] <= 1'b1;
        end
      end
    end
  end

  // Entry fields are qualified by valid_q and need no reset.
  always_ff @(posedge clk_i) begin
    if (alloc_fire) info_q[alloc_idx_o] <= alloc_i;
  end

  // FREE COUNT
  logic rel_counts;
  logic alloc_counts;

  assign rel_counts   = rel_load && (rel_pick != trk_idx_t'(HostEntry));
  assign alloc_counts = alloc_fire && (alloc_idx_o != trk_idx_t'(HostEntry));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= CountBits'(Entries - 1);
    end else begin
      free_count_q <= free_count_q - CountBits'(alloc_counts) + CountBits'(rel_counts);
    end
  end

  // WAITER TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_valid_q <= '0;
    end else begin
      if (waiter_free_i) wt_valid_q[waiter_free_idx_i] <= 1'b0;
      if (coal_accept_o) wt_valid_q[wt_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coal_accept_o) begin
      wt_owner_q[wt_slot] <= coal_idx_i;
      wt_port_q[wt_slot]  <= coal_waiter_i.port;
      wt_tid_q[wt_slot]   <= coal_waiter_i.tid;
    end
  end

  // OUTPUTS
  // Each consumer reads only some fields of an entry.
  /* verilator lint_off UNUSEDSIGNAL */
  trk_alloc_t ar_info;
  trk_alloc_t vrd_info;
  trk_alloc_t mw_info;
  trk_alloc_t job_info;
  trk_alloc_t inst_info;
  trk_alloc_t rel_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_info   = info_q[ar_idx_q];
  assign vrd_info  = info_q[vrd_idx_q];
  assign mw_info   = info_q[mw_idx_q];
  assign job_info  = info_q[job_idx_q];
  assign inst_info = info_q[inst_idx_q];
  assign rel_info  = info_q[rel_pick];

  assign ar_valid_o = ar_valid_q;
  assign ar_idx_o   = ar_idx_q;
  assign ar_line_o  = ar_info.line;

  assign dat_b_valid_o   = vrd_valid_q;
  assign dat_b_req_o.set = vrd_info.set;
  assign dat_b_req_o.way = vrd_info.victim_way;
  assign dat_b_req_o.tag = dat_tag_t'(vrd_idx_q);

  assign mw_valid_o   = mw_valid_q;
  assign mw_idx_o     = mw_idx_q;
  assign mw_strobed_o = (mw_info.kind == TrkWriteThrough);
  assign mw_line_o    = mw_strobed_o ? mw_info.line : mw_info.victim_line;
  assign mw_pool_o    = mw_strobed_o ? mw_info.data_pool : mw_info.victim_pool;

  assign job_valid_o     = job_valid_q;
  assign job_idx_o       = job_idx_q;
  assign job_rsp_o       = job_rsp_q;
  assign job_write_o     = job_write_q;
  assign job_merge_o     = (job_info.kind == TrkWriteMiss);
  assign job_synth_o     = kind_fills(job_info.kind) && job_info.poison_fill;
  assign job_full_strb_o = kind_fills(job_info.kind);
  assign job_src_pool_o  = kind_fills(job_info.kind) ? job_info.fill_pool : job_info.data_pool;
  assign job_data_pool_o = job_info.data_pool;
  assign job_set_o       = job_info.set;
  assign job_way_o       = job_info.way;
  assign job_port_o      = job_info.port;
  assign job_tid_o       = job_info.tid;
  assign job_waiters_o   = job_waiters_q;

  assign inst_valid_o = inst_valid_q;
  assign inst_o.idx   = inst_idx_q;
  assign inst_o.line  = inst_info.line;
  assign inst_o.set   = inst_info.set;
  assign inst_o.way   = inst_info.way;
  assign inst_o.part  = inst_info.part;
  assign inst_o.dirty = !(inst_info.kind inside {TrkReadMiss, TrkHostFill});

  assign release_o      = rel_valid_q;
  assign release_line_o = rel_line_q;

  // The fill entry can be read by two jobs, so it lives until release. Victim
  // and client data entries are freed by their readers in the pool.
  assign pool_free_o     = rel_load && kind_fills(rel_info.kind);
  assign pool_free_idx_o = rel_info.fill_pool;

  for (genvar e = 0; e < Entries; e++) begin : gen_fields
    assign entry_fill_pool_o[e]   = info_q[e].fill_pool;
    assign entry_victim_pool_o[e] = info_q[e].victim_pool;
    assign entry_line_o[e]        = info_q[e].line;
    assign entry_mw_line_o[e]     = (info_q[e].kind == TrkWriteThrough) ? info_q[e].line :
                                                                          info_q[e].victim_line;
    assign waiter_port_o[e]       = wt_port_q[e];
    assign waiter_tid_o[e]        = wt_tid_q[e];
  end

  // ASSERTIONS
  logic [CountBits-1:0] free_recount;
  logic [Waiters-1:0]   waiter_orphans;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      waiter_orphans[w] = wt_valid_q[w] && !valid_q[wt_owner_q[w]];
    end
  end

  always_comb begin
    free_recount = '0;
    for (int unsigned e = 0; e < Entries - 1; e++) begin
      free_recount += CountBits'(!valid_q[e]);
    end
  end

  `IA_ASSERT(FreeCountMatches, free_count_q == free_recount)
  `IA_ASSERT(WalkerWriteBackHasVictim, alloc_valid_i && (alloc_i.kind == TrkMaintWb) |->
             alloc_i.victim_valid && (alloc_i.victim_line == alloc_i.line) &&
             (alloc_i.victim_way == alloc_i.way))
  `IA_ASSERT(AllocOnlyWhenFree, alloc_valid_i |->
             ((free_count_q != '0) || (alloc_host_i && host_free_o)) && alloc_found)
  `IA_ASSERT(HostEntryOnlyForHost, alloc_fire && (alloc_idx_o == trk_idx_t'(HostEntry)) |->
             alloc_host_i)
  `IA_ASSERT(CoalOnLiveEntry, coal_valid_i |-> valid_q[coal_idx_i])
  `IA_ASSERT(InstDoneExpected, inst_done_i |->
             valid_q[inst_done_idx_i] && inst_sent_q[inst_done_idx_i] &&
             !inst_done_q[inst_done_idx_i])
  `IA_ASSERT(WriteDoneMatchesOne, dat_w_done_i |-> $onehot(wr_match))
  `IA_ASSERT(FillDoneExpected, fill_done_i |->
             valid_q[fill_done_idx_i] && ar_sent_q[fill_done_idx_i] &&
             !fill_done_q[fill_done_idx_i])
  `IA_ASSERT(VictimDoneExpected, victim_done_i |->
             valid_q[victim_done_idx_i] && vrd_sent_q[victim_done_idx_i] &&
             !vrd_done_q[victim_done_idx_i])
  `IA_ASSERT(MemWriteDoneExpected, mw_done_i |->
             valid_q[mw_done_idx_i] && mw_sent_q[mw_done_idx_i] && !mw_done_q[mw_done_idx_i])
  `IA_ASSERT(AnsweredExpected, answered_i |->
             valid_q[answered_idx_i] && ans_sent_q[answered_idx_i] &&
             !ans_done_q[answered_idx_i])
  `IA_ASSERT(WaiterFreeLive, waiter_free_i |-> wt_valid_q[waiter_free_idx_i])
  `IA_ASSERT(WaiterOwnerLive, waiter_orphans == '0)
  `IA_ASSERT_HANDSHAKE(ArHandshake, ar_valid_o, ar_ready_i, {ar_idx_o, ar_line_o})
  `IA_ASSERT_HANDSHAKE(VictimReadHandshake, dat_b_valid_o, dat_b_ready_i, dat_b_req_o)
  `IA_ASSERT_HANDSHAKE(MemWriteHandshake, mw_valid_o, mw_ready_i, {mw_idx_o, mw_pool_o})
  `IA_ASSERT_HANDSHAKE(JobHandshake, job_valid_o, job_ready_i,
                       {job_idx_o, job_rsp_o, job_write_o, job_waiters_o})
  `IA_ASSERT_HANDSHAKE(InstallHandshake, inst_valid_o, inst_ready_i, inst_o)
  `IA_ASSERT_KNOWN(CamKnown, cam_rsp_o)
  `IA_ASSERT_KNOWN(InstValidKnown, inst_valid_o)

endmodule
