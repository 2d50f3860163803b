// Slice pipeline stage 1: tag compare, lock checks and the stage 2 registers.
module ia_slice_pipe_look
  import ia_llc_pkg::*;
  import ia_slice_pkg::*;
  import ia_host_pkg::*;
#(
  parameter int unsigned SliceId      = 0,
  parameter int unsigned SetsPerSlice = FullSetsPerSlice,
  parameter int unsigned PaWidth      = FullPaWidth,
  localparam int unsigned SetBits     = $clog2(SetsPerSlice),
  localparam int unsigned SlotBits    = $clog2(RetryEntries)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // pass in S1
  input  logic                                  p1_valid_i,
  input  pipe_src_e                             p1_src_i,
  input  set_t                                  p1_set_i,
  input  slice_req_t                            p1_req_i,
  input  logic          [SlotBits-1:0]          p1_slot_i,
  input  trk_install_t                          p1_inst_i,
  input  agent_t                                p1_agent_i,
  input  logic          [2:0]                   p1_hop_i,

  // lookups made in S0
  input  tag_code_row_t                         tag_rd_row_i,
  input  tag_row_t                              tag_rd_fixed_i,
  input  logic          [NumWays-1:0]           tag_rd_corr_i,
  input  logic          [NumWays-1:0]           tag_rd_uncorr_i,
  input  trk_cam_rsp_t                          cam_rsp_i,
  input  logic          [NumWays-1:0]           hold_busy_i,
  output logic                                  rq_query_valid_o,
  input  logic                                  rq_query_match_i,
  input  logic          [SlotBits-1:0]          rq_query_behind_i,
  input  logic                                  rq_query_waits_i,
  input  logic                                  errset_hit_i,
  input  maint_cmd_t                            maint_i,

  // allocation decided in S2
  input  logic                                  do_alloc_i,
  input  logic                                  miss_alloc_i,
  input  logic                                  maint_alloc_i,
  input  trk_alloc_t                            alloc_i,
  input  trk_idx_t                              alloc_idx_i,

  // pass in S2
  output logic                                  p2_valid_o,
  output pipe_src_e                             p2_src_o,
  output slice_req_t                            p2_req_o,
  output agent_t                                p2_agent_o,
  output logic          [2:0]                   p2_hop_o,
  output logic          [SlotBits-1:0]          p2_slot_o,
  output trk_install_t                          p2_inst_o,
  output set_t                                  p2_set_o,
  output tag_row_t                              p2_row_o,
  output logic                                  p2_err_o,
  output logic          [NumWays-1:0]           p2_corr_ways_o,
  output logic          [NumWays-1:0]           p2_unc_ways_o,
  output logic                                  p2_hit_o,
  output way_t                                  p2_hit_way_o,
  output logic                                  p2_pend_o,
  output way_t                                  p2_pend_way_o,
  output logic                                  p2_lock_o,
  output logic                                  p2_coal_ok_o,
  output trk_idx_t                              p2_coal_idx_o,
  output logic          [NumWays-1:0]           p2_excl_o,
  output logic                                  p2_order_o,
  output logic          [SlotBits-1:0]          p2_behind_o,
  output logic                                  p2_waits_o,     // client accesses of the line wait
  output logic                                  p2_poison_o,
  output logic          [NumWays-1:0]           p2_scope_o,
  output logic          [NumWays-1:0]           p2_held_o
);

  `include "ia_assert.svh"

  localparam int unsigned LineBitsUsed = PaWidth - LineOffsetBits;
  localparam la_t         LineMask     = la_t'((64'(1) << LineBitsUsed) - 1);

  // Pass decided in the previous cycle. Its tracker entry is not yet visible
  // to a lookup made in the cycle it allocated, so the pass two behind it
  // compares against it here.
  logic      d1_lock_q;
  la_t       d1_line_q;
  logic      d1_victim_valid_q;
  la_t       d1_victim_line_q;
  logic      d1_way_valid_q;
  set_t      d1_set_q;
  way_t      d1_way_q;
  logic      d1_coal_q;
  trk_idx_t  d1_idx_q;

  logic                p2_valid_q;
  pipe_src_e           p2_src_q;
  agent_t              p2_agent_q;
  logic [2:0]          p2_hop_q;
  slice_req_t          p2_req_q;
  logic [SlotBits-1:0] p2_slot_q;
  trk_install_t        p2_inst_q;
  set_t                p2_set_q;
  tag_row_t            p2_row_q;
  logic                p2_err_q;
  logic [NumWays-1:0]  p2_corr_ways_q;
  logic [NumWays-1:0]  p2_unc_ways_q;
  logic                p2_hit_q;
  way_t                p2_hit_way_q;
  logic                p2_pend_q;
  way_t                p2_pend_way_q;
  logic                p2_lock_q;
  logic                p2_coal_ok_q;
  trk_idx_t            p2_coal_idx_q;
  logic [NumWays-1:0]  p2_excl_q;
  logic                p2_order_q;
  logic [SlotBits-1:0] p2_behind_q;
  logic                p2_waits_q;
  logic                p2_poison_q;
  logic [NumWays-1:0]  p2_scope_q;
  logic [NumWays-1:0]  p2_held_q;

  tag_t               p1_tag;
  tag_row_t           raw_row;
  tag_row_t           fixed_row;
  logic [NumWays-1:0] hit_vec;
  logic [NumWays-1:0] pend_vec;
  logic [NumWays-1:0] err_vec;
  logic               err_any;
  way_t               hit_way;
  way_t               pend_way;
  logic               p1_client;
  logic               p1_maint;
  logic               d1_line_match;
  logic               d1_set_match;
  logic [NumWays-1:0] excl;
  logic [NumWays-1:0] scope;
  la_t                scope_first;
  la_t                scope_last;

  assign p1_tag    = tag_of(p1_req_i.line, SetBits);
  assign p1_client = p1_valid_i && (p1_src_i == SrcClient);
  assign p1_maint  = (p1_src_i == SrcMaint);
  assign err_vec   = tag_rd_corr_i | tag_rd_uncorr_i;
  assign err_any   = p1_valid_i && (err_vec != '0);

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      raw_row[w]   = tag_rd_row_i[w].entry;
      fixed_row[w] = tag_rd_fixed_i[w];
      if (tag_rd_uncorr_i[w]) fixed_row[w].disabled = 1'b1;
      hit_vec[w]  = (raw_row[w].tag == p1_tag) && !raw_row[w].disabled && !p1_maint
                    && ((raw_row[w].state == StC) || (raw_row[w].state == StD));
      pend_vec[w] = (raw_row[w].tag == p1_tag) && !raw_row[w].disabled && !p1_maint
                    && (raw_row[w].state == StP);
    end
  end

  // lowest hit way and lowest pending way
  always_comb begin
    hit_way  = '0;
    pend_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (hit_vec[w]) hit_way = way_t'(unsigned'(w));
      if (pend_vec[w]) pend_way = way_t'(unsigned'(w));
    end
  end

  assign d1_line_match = d1_lock_q && ((p1_req_i.line == d1_line_q)
                                       || (d1_victim_valid_q && (p1_req_i.line == d1_victim_line_q)));
  assign d1_set_match  = d1_way_valid_q && (d1_set_q == p1_set_i);

  always_comb begin
    excl = cam_rsp_i.busy_ways | hold_busy_i;
    if (d1_set_match) excl[d1_way_q] = 1'b1;
  end

  // Scope of a walker pass, per way. The line address of a way is its tag
  // and set above two bits rebuilt from the slice number. The upper part is
  // compared while the two bits are folded, and the two bits only break a
  // tie, which keeps the fold off the long compare.
  assign scope_first = maint_i.first & LineMask;
  assign scope_last  = maint_i.last & LineMask;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      la_t    way_upper;
      slice_t way_low;
      logic   from_first;
      logic   to_last;
      way_upper  = (la_t'(raw_row[w].tag) << SetBits) | la_t'(set_of(la_t'(p1_set_i) << 2, SetBits));
      way_low    = slice_t'(SliceId) ^ fold_slice(way_upper << 2);
      from_first = (way_upper > (scope_first >> 2))
                   || ((way_upper == (scope_first >> 2)) && (way_low >= scope_first[1:0]));
      to_last    = (way_upper < (scope_last >> 2))
                   || ((way_upper == (scope_last >> 2)) && (way_low <= scope_last[1:0]));
      if (maint_i.by_part) begin
        scope[w] = (raw_row[w].part == maint_i.part);
      end else begin
        scope[w] = from_first && to_last;
      end
    end
  end

  // S1 to S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_src_q   <= SrcClient;
      p2_err_q   <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_i;
      if (p1_valid_i) begin
        p2_src_q <= p1_src_i;
        p2_err_q <= err_any;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_i) begin
      p2_req_q         <= p1_req_i;
      p2_agent_q       <= p1_agent_i;
      p2_hop_q         <= p1_hop_i;
      p2_slot_q        <= p1_slot_i;
      p2_inst_q        <= p1_inst_i;
      p2_set_q         <= p1_set_i;
      p2_row_q         <= err_any ? fixed_row : raw_row;
      p2_corr_ways_q   <= tag_rd_corr_i;
      p2_unc_ways_q    <= tag_rd_uncorr_i;
      p2_hit_q         <= (hit_vec != '0);
      p2_hit_way_q     <= hit_way;
      p2_pend_q        <= (pend_vec != '0);
      p2_pend_way_q    <= pend_way;
      p2_lock_q        <= cam_rsp_i.match || d1_line_match;
      p2_coal_ok_q     <= cam_rsp_i.match ? cam_rsp_i.coalesce : (d1_line_match && d1_coal_q
                                                                   && (p1_req_i.line == d1_line_q));
      p2_coal_idx_q    <= cam_rsp_i.match ? cam_rsp_i.idx : d1_idx_q;
      p2_excl_q        <= excl;
      p2_order_q       <= rq_query_match_i;
      p2_behind_q      <= rq_query_behind_i;
      p2_waits_q       <= rq_query_waits_i;
      p2_poison_q      <= errset_hit_i;
      p2_scope_q       <= scope;
      p2_held_q        <= excl & ~cam_rsp_i.wb_ways;
    end
  end

  // pass record for the next lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_lock_q         <= 1'b0;
      d1_victim_valid_q <= 1'b0;
      d1_way_valid_q    <= 1'b0;
      d1_coal_q         <= 1'b0;
    end else begin
      d1_lock_q         <= do_alloc_i;
      d1_victim_valid_q <= do_alloc_i && alloc_i.victim_valid;
      d1_way_valid_q    <= do_alloc_i && (p2_hit_q || miss_alloc_i || maint_alloc_i);
      d1_coal_q         <= do_alloc_i && (alloc_i.kind == TrkReadMiss);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_alloc_i) begin
      d1_line_q        <= alloc_i.line;
      d1_victim_line_q <= alloc_i.victim_line;
      d1_set_q         <= p2_set_q;
      d1_way_q         <= alloc_i.way;
      d1_idx_q         <= alloc_idx_i;
    end
  end

  assign rq_query_valid_o = p1_client;

  assign p2_valid_o       = p2_valid_q;
  assign p2_src_o         = p2_src_q;
  assign p2_req_o         = p2_req_q;
  assign p2_agent_o       = p2_agent_q;
  assign p2_hop_o         = p2_hop_q;
  assign p2_slot_o        = p2_slot_q;
  assign p2_inst_o        = p2_inst_q;
  assign p2_set_o         = p2_set_q;
  assign p2_row_o         = p2_row_q;
  assign p2_err_o         = p2_err_q;
  assign p2_corr_ways_o   = p2_corr_ways_q;
  assign p2_unc_ways_o    = p2_unc_ways_q;
  assign p2_hit_o         = p2_hit_q;
  assign p2_hit_way_o     = p2_hit_way_q;
  assign p2_pend_o        = p2_pend_q;
  assign p2_pend_way_o    = p2_pend_way_q;
  assign p2_lock_o        = p2_lock_q;
  assign p2_coal_ok_o     = p2_coal_ok_q;
  assign p2_coal_idx_o    = p2_coal_idx_q;
  assign p2_excl_o        = p2_excl_q;
  assign p2_order_o       = p2_order_q;
  assign p2_behind_o      = p2_behind_q;
  assign p2_waits_o       = p2_waits_q;
  assign p2_poison_o      = p2_poison_q;
  assign p2_scope_o       = p2_scope_q;
  assign p2_held_o        = p2_held_q;

  wire unused_ok;

  assign unused_ok = ^{maint_i.op, alloc_i.set, alloc_i.part, alloc_i.victim_way, alloc_i.fill_pool, alloc_i.victim_pool,
                       alloc_i.data_pool, alloc_i.data_full, alloc_i.port, alloc_i.tid,
                       alloc_i.poison_fill};

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT(SingleHitWay, p2_valid_q && !p2_err_q |-> !(p2_hit_q && p2_pend_q))

endmodule
