// Line reads out of the pool toward the data array write port and the response port.
module ia_pool_out #(
  parameter int unsigned Slots   = 3,
  parameter int unsigned Engines = 2
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // jobs from the tracker
  input  logic                                   job_valid_i,
  output logic                                   job_ready_o,
  input  ia_llc_pkg::trk_idx_t                   job_idx_i,
  input  logic                                   job_rsp_i,
  input  logic                                   job_write_i,
  input  logic                                   job_merge_i,
  input  logic                                   job_synth_i,
  input  logic                                   job_full_strb_i,
  input  ia_llc_pkg::pool_idx_t                  job_src_pool_i,
  input  ia_llc_pkg::pool_idx_t                  job_data_pool_i,
  input  ia_llc_pkg::set_t                       job_set_i,
  input  ia_llc_pkg::way_t                       job_way_i,
  input  ia_llc_pkg::port_t                      job_port_i,
  input  ia_llc_pkg::tid_t                       job_tid_i,
  input  logic [ia_llc_pkg::TrackerEntries-1:0]  job_waiters_i,

  // row reads, one port per engine
  output logic [Engines-1:0]                     rd_req_o,
  output ia_llc_pkg::pool_idx_t [Engines-1:0]    rd_entry_o,
  output logic [Engines-1:0]                     rd_half_o,
  input  logic [Engines-1:0]                     rd_gnt_i,
  output ia_llc_pkg::trk_idx_t [Engines-1:0]     land_idx_o,  // entry of the row landing this cycle
  input  logic [Engines-1:0][ia_llc_pkg::BeatBits-1:0]  land_data_i,
  input  logic [Engines-1:0][ia_llc_pkg::BeatBytes-1:0] land_strb_i,
  input  logic [Engines-1:0]                     land_poison_i,

  // client data entries read for the last time
  output logic [Engines-1:0]                     data_free_o,
  output ia_llc_pkg::pool_idx_t [Engines-1:0]    data_free_idx_o,

  // coalesced waiters
  input  ia_llc_pkg::port_t [ia_llc_pkg::TrackerEntries-1:0] waiter_port_i,
  input  ia_llc_pkg::tid_t [ia_llc_pkg::TrackerEntries-1:0]  waiter_tid_i,
  output logic                                   answered_o,
  output ia_llc_pkg::trk_idx_t                   answered_idx_o,
  output logic                                   waiter_free_o,
  output ia_llc_pkg::trk_idx_t                   waiter_free_idx_o,

  // response port
  output logic                                   rsp_valid_o,
  input  logic                                   rsp_ready_i,
  output ia_llc_pkg::slice_rsp_t                 rsp_o,

  // data array write port
  output logic                                   dat_w_valid_o,
  input  logic                                   dat_w_ready_i,
  output ia_slice_pkg::dat_wr_req_t              dat_w_req_o
);

  import ia_llc_pkg::*;

  `include "ia_assert.svh"

  localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned Waiters = TrackerEntries;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [Waiters-1:0] waiter_vec_t;

  // Steps: source half 0, source half 1, client half 0, client half 1.
  typedef logic [3:0] step_vec_t;

  // SLOTS
  logic [Slots-1:0]                    s_valid_q;
  logic [Slots-1:0][2:0]               s_rows_q;     // rows still to land
  logic [Slots-1:0]                    s_rsp_q;
  logic [Slots-1:0]                    s_write_q;
  logic [Slots-1:0]                    s_first_q;    // waiter from the allocation still to answer
  waiter_vec_t [Slots-1:0]             s_waiters_q;
  logic [Slots-1:0]                    s_full_strb_q;
  trk_idx_t [Slots-1:0]                s_idx_q;
  set_t [Slots-1:0]                    s_set_q;
  way_t [Slots-1:0]                    s_way_q;
  port_t [Slots-1:0]                   s_port_q;
  tid_t [Slots-1:0]                    s_tid_q;
  logic [Slots-1:0][LineBits-1:0]      s_data_q;
  logic [Slots-1:0][LineBytes-1:0]     s_strb_q;
  logic [Slots-1:0][BeatsPerLine-1:0]  s_poison_q;

  // Slot reads see SlotSpace entries, and those past Slots read as zero, so
  // an index of slot_t never passes the end of an array.
  localparam int unsigned SlotSpace = 1 << SlotBits;

  trk_idx_t [SlotSpace-1:0]            s_idx_rd;
  set_t [SlotSpace-1:0]                s_set_rd;
  way_t [SlotSpace-1:0]                s_way_rd;
  logic [SlotSpace-1:0][LineBits-1:0]  s_data_rd;
  logic [SlotSpace-1:0]                s_full_strb_rd;
  logic [SlotSpace-1:0][LineBytes-1:0] s_strb_rd;
  logic [SlotSpace-1:0][BeatsPerLine-1:0] s_poison_rd;
  waiter_vec_t [SlotSpace-1:0]         s_waiters_rd;
  logic [SlotSpace-1:0]                s_first_rd;
  port_t [SlotSpace-1:0]               s_port_rd;
  tid_t [SlotSpace-1:0]                s_tid_rd;

  assign s_idx_rd       = $bits(s_idx_rd)'(s_idx_q);
  assign s_set_rd       = $bits(s_set_rd)'(s_set_q);
  assign s_way_rd       = $bits(s_way_rd)'(s_way_q);
  assign s_data_rd      = $bits(s_data_rd)'(s_data_q);
  assign s_full_strb_rd = $bits(s_full_strb_rd)'(s_full_strb_q);
  assign s_strb_rd      = $bits(s_strb_rd)'(s_strb_q);
  assign s_poison_rd    = $bits(s_poison_rd)'(s_poison_q);
  assign s_waiters_rd   = $bits(s_waiters_rd)'(s_waiters_q);
  assign s_first_rd     = $bits(s_first_rd)'(s_first_q);
  assign s_port_rd      = $bits(s_port_rd)'(s_port_q);
  assign s_tid_rd       = $bits(s_tid_rd)'(s_tid_q);

  // READ ENGINES
  // Two engines read two lines at once from different banks, so the pool
  // keeps up with one line per cycle of fills.
  logic [Engines-1:0]            r_active_q;
  slot_t [Engines-1:0]           r_slot_q;
  step_vec_t [Engines-1:0]       r_steps_q;
  pool_idx_t [Engines-1:0]       r_src_q;
  pool_idx_t [Engines-1:0]       r_data_q;
  logic [Engines-1:0]            r_client_q;  // the job's last row is client data
  logic [Engines-1:0]            land_valid_q;
  slot_t [Engines-1:0]           land_slot_q;
  logic [Engines-1:0][1:0]       land_step_q;

  logic [Engines-1:0][1:0]       step_now;
  step_vec_t [Engines-1:0]       steps_left;
  logic [Engines-1:0]            engine_free;

  always_comb begin
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      casez (r_steps_q[engine])
        4'b???1: step_now[engine] = 2'd0;
        4'b??10: step_now[engine] = 2'd1;
        4'b?100: step_now[engine] = 2'd2;
        default: step_now[engine] = 2'd3;
      endcase
      rd_req_o[engine]    = r_active_q[engine];
      rd_entry_o[engine]  = step_now[engine][1] ? r_data_q[engine] : r_src_q[engine];
      rd_half_o[engine]   = step_now[engine][0];
      steps_left[engine]  = r_steps_q[engine] &
                            ~(step_vec_t'(rd_gnt_i[engine]) << step_now[engine]);
      engine_free[engine] = (steps_left[engine] == '0);
      data_free_o[engine] = r_active_q[engine] && r_client_q[engine] && rd_gnt_i[engine] &&
                            (steps_left[engine] == '0);
      data_free_idx_o[engine] = rd_entry_o[engine];
    end
  end

  // JOB ACCEPT
  logic      slot_found;
  slot_t     slot_free;
  logic      job_take;
  step_vec_t job_steps;
  logic      job_engine;

  always_comb begin
    slot_found = 1'b0;
    slot_free  = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!s_valid_q[slot] && !slot_found) begin
        slot_found = 1'b1;
        slot_free  = slot_t'(slot);
      end
    end
    if (job_synth_i) job_steps = job_merge_i ? 4'b1100 : 4'b0000;
    else job_steps = job_merge_i ? 4'b1111 : 4'b0011;
  end

  assign job_engine  = !engine_free[0];
  assign job_ready_o = slot_found && (engine_free != '0);
  assign job_take    = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_active_q   <= '0;
      r_slot_q     <= '0;
      r_steps_q    <= '0;
      r_src_q      <= '0;
      r_data_q     <= '0;
      r_client_q   <= '0;
      land_valid_q <= '0;
      land_slot_q  <= '0;
      land_step_q  <= '0;
    end else begin
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        land_valid_q[engine] <= rd_req_o[engine] && rd_gnt_i[engine];
        land_slot_q[engine]  <= r_slot_q[engine];
        land_step_q[engine]  <= step_now[engine];
        if (job_take && (job_engine == engine[0])) begin
          r_active_q[engine] <= (job_steps != '0);
          r_slot_q[engine]   <= slot_free;
          r_steps_q[engine]  <= job_steps;
          r_src_q[engine]    <= job_src_pool_i;
          r_data_q[engine]   <= job_data_pool_i;
          // Only fills have full strobes, so any other job reads client data
          // as its source, and a merge reads it in its last two steps.
          r_client_q[engine] <= job_merge_i || !job_full_strb_i;
        end else begin
          r_steps_q[engine]  <= steps_left[engine];
          r_active_q[engine] <= (steps_left[engine] != '0);
        end
      end
    end
  end

  for (genvar engine = 0; engine < Engines; engine++) begin : gen_land_idx
    assign land_idx_o[engine] = s_idx_rd[land_slot_q[engine]];
  end

  // OUTPUT SELECTION
  // A presented slot stays selected until it is taken.
  logic  w_lock_q;
  slot_t w_lock_slot_q;

  logic [Slots-1:0] s_ready;
  logic             w_any;
  slot_t            w_pick;
  slot_t            w_sel;
  logic             rsp_any;
  slot_t            rsp_pick;
  slot_t            rsp_sel;

  always_comb begin
    w_any    = 1'b0;
    w_pick   = '0;
    rsp_any  = 1'b0;
    rsp_pick = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      s_ready[slot] = s_valid_q[slot] && (s_rows_q[slot] == '0);
      if (s_ready[slot] && s_write_q[slot]) begin
        w_any  = 1'b1;
        w_pick = slot_t'(slot);
      end
      if (s_ready[slot] && s_rsp_q[slot]) begin
        rsp_any  = 1'b1;
        rsp_pick = slot_t'(slot);
      end
    end
  end

  assign w_sel   = w_lock_q ? w_lock_slot_q : w_pick;
  assign rsp_sel = rsp_pick;

  // DATA ARRAY WRITE
  logic w_fire;

  assign dat_w_valid_o      = w_any;
  assign dat_w_req_o.set    = s_set_rd[w_sel];
  assign dat_w_req_o.way    = s_way_rd[w_sel];
  assign dat_w_req_o.data   = s_data_rd[w_sel];
  assign dat_w_req_o.strb   = s_full_strb_rd[w_sel] ? '1 : s_strb_rd[w_sel];
  assign dat_w_req_o.poison = s_poison_rd[w_sel];
  assign w_fire             = dat_w_valid_o && dat_w_ready_i;

  // RESPONSES
  // A response moves from its slot into the output register, so the front end
  // sees only register outputs. The tracker hears of the answer when the
  // register is taken.
  logic        rsp_take;
  logic        out_valid_q;
  slice_rsp_t  out_q;
  trk_idx_t    out_idx_q;
  logic        out_last_q;
  slice_rsp_t  rsp_next;
  waiter_vec_t rsp_waiters;
  waiter_vec_t waiter_low;
  trk_idx_t    waiter_idx;
  logic        rsp_first;
  logic        rsp_last;

  assign rsp_waiters = s_waiters_rd[rsp_sel];
  assign waiter_low  = rsp_waiters & ~(rsp_waiters - 1'b1);
  assign rsp_first   = s_first_rd[rsp_sel];

  always_comb begin
    waiter_idx = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      if (waiter_low[w]) waiter_idx = trk_idx_t'(w);
    end
  end

  assign rsp_last = rsp_first ? (rsp_waiters == '0) : ((rsp_waiters & ~waiter_low) == '0);

  assign rsp_next.port   = rsp_first ? s_port_rd[rsp_sel] : waiter_port_i[waiter_idx];
  assign rsp_next.tid    = rsp_first ? s_tid_rd[rsp_sel] : waiter_tid_i[waiter_idx];
  assign rsp_next.poison = s_poison_rd[rsp_sel];
  assign rsp_next.data   = s_data_rd[rsp_sel];
  assign rsp_take        = rsp_any && (!out_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      out_last_q  <= 1'b0;
    end else if (rsp_take) begin
      out_valid_q <= 1'b1;
      out_idx_q   <= s_idx_rd[rsp_sel];
      out_last_q  <= rsp_last;
    end else if (rsp_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  // The payload is qualified by the valid bit and needs no reset.
  always_ff @(posedge clk_i) begin
    if (rsp_take) out_q <= rsp_next;
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_o       = out_q;

  assign answered_o        = out_valid_q && rsp_ready_i && out_last_q;
  assign answered_idx_o    = out_idx_q;
  assign waiter_free_o     = rsp_take && !rsp_first;
  assign waiter_free_idx_o = waiter_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_lock_q      <= 1'b0;
      w_lock_slot_q <= '0;
    end else begin
      w_lock_q      <= dat_w_valid_o && !dat_w_ready_i;
      w_lock_slot_q <= w_sel;
    end
  end

  function automatic logic [2:0] landings(slot_t slot);
    logic [2:0] count = '0;
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (land_valid_q[engine] && (land_slot_q[engine] == slot)) count += 3'd1;
    end
    return count;
  endfunction

  // SLOT UPDATE
  logic [Engines-1:0][BeatBits-1:0] land_merged;
  logic [Engines-1:0]               land_client;
  logic [Engines-1:0]               land_half;
  logic [Engines-1:0]               land_poison_kept;

  always_comb begin
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      land_client[engine]      = land_step_q[engine][1];
      land_half[engine]        = land_step_q[engine][0];
      land_poison_kept[engine] = s_poison_rd[land_slot_q[engine]][land_half[engine]] &&
                                 !(&land_strb_i[engine]);
      land_merged[engine] = land_half[engine] ? s_data_rd[land_slot_q[engine]][BeatBits+:BeatBits] :
                                                s_data_rd[land_slot_q[engine]][0+:BeatBits];
      for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        if (land_strb_i[engine][byte_index]) begin
          land_merged[engine][byte_index*8+:8] = land_data_i[engine][byte_index*8+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
      s_rows_q  <= '0;
      s_rsp_q   <= '0;
      s_write_q <= '0;
      s_first_q <= '0;
      s_waiters_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        s_rows_q[slot] <= s_rows_q[slot] - landings(slot_t'(slot));
        if (w_fire && (w_sel == slot_t'(slot))) s_write_q[slot] <= 1'b0;
        if (rsp_take && (rsp_sel == slot_t'(slot))) begin
          if (rsp_last) s_rsp_q[slot] <= 1'b0;
          if (rsp_first) s_first_q[slot] <= 1'b0;
          else s_waiters_q[slot] <= rsp_waiters & ~waiter_low;
        end
        if (s_valid_q[slot] && (s_rows_q[slot] == '0) &&
            !(s_write_q[slot] && !(w_fire && (w_sel == slot_t'(slot)))) &&
            !(s_rsp_q[slot] && !(rsp_take && rsp_last && (rsp_sel == slot_t'(slot))))) begin
          s_valid_q[slot] <= 1'b0;
        end
        if (job_take && (slot_free == slot_t'(slot))) begin
          s_valid_q[slot]   <= 1'b1;
          s_rows_q[slot]    <= 3'(job_steps[3]) + 3'(job_steps[2]) + 3'(job_steps[1]) +
                               3'(job_steps[0]);
          s_rsp_q[slot]     <= job_rsp_i;
          s_write_q[slot]   <= job_write_i;
          s_first_q[slot]   <= job_rsp_i;
          s_waiters_q[slot] <= job_waiters_i;
        end
      end
    end
  end

  // Line contents are qualified by the slot flags and need no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      if (land_valid_q[engine]) begin
        if (land_half[engine]) begin
          s_data_q[land_slot_q[engine]][BeatBits+:BeatBits] <=
              land_client[engine] ? land_merged[engine] : land_data_i[engine];
        end else begin
          s_data_q[land_slot_q[engine]][0+:BeatBits] <=
              land_client[engine] ? land_merged[engine] : land_data_i[engine];
        end
        if (!land_client[engine]) begin
          if (land_half[engine]) begin
            s_strb_q[land_slot_q[engine]][BeatBytes+:BeatBytes] <= land_strb_i[engine];
          end else begin
            s_strb_q[land_slot_q[engine]][0+:BeatBytes] <= land_strb_i[engine];
          end
        end
        s_poison_q[land_slot_q[engine]][land_half[engine]] <=
            land_poison_i[engine] || (land_client[engine] && land_poison_kept[engine]);
      end
    end
    if (job_take) begin
      s_idx_q[slot_free]       <= job_idx_i;
      s_set_q[slot_free]       <= job_set_i;
      s_way_q[slot_free]       <= job_way_i;
      s_port_q[slot_free]      <= job_port_i;
      s_tid_q[slot_free]       <= job_tid_i;
      s_full_strb_q[slot_free] <= job_full_strb_i;
      if (job_synth_i) begin
        s_data_q[slot_free]   <= '0;
        s_strb_q[slot_free]   <= '1;
        s_poison_q[slot_free] <= '1;
      end
    end
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(TwoEngines, Engines == 2)
  `IA_ASSERT_HANDSHAKE(RspHandshake, rsp_valid_o, rsp_ready_i, rsp_o)
  `IA_ASSERT_HANDSHAKE(DatWriteHandshake, dat_w_valid_o, dat_w_ready_i, dat_w_req_o)
  `IA_ASSERT(LandOnBusySlot, land_valid_q[0] |->
             s_valid_q[land_slot_q[0]] && (s_rows_q[land_slot_q[0]] != '0))
  `IA_ASSERT(SecondLandOnBusySlot, land_valid_q[1] |->
             s_valid_q[land_slot_q[1]] && (s_rows_q[land_slot_q[1]] != '0))
  `IA_ASSERT(EnginesOnDifferentSlots, &r_active_q |-> r_slot_q[0] != r_slot_q[1])
  `IA_ASSERT(JobHasWork, job_take |-> job_rsp_i || job_write_i)
  `IA_ASSERT(ReaderOnBusySlot, r_active_q[0] |-> s_valid_q[r_slot_q[0]])
  `IA_ASSERT(SecondReaderOnBusySlot, r_active_q[1] |-> s_valid_q[r_slot_q[1]])
  `IA_ASSERT(RspHasWaiter, rsp_any |-> rsp_first || (rsp_waiters != '0))
  `IA_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `IA_ASSERT_KNOWN(DatWriteValidKnown, dat_w_valid_o)

endmodule
