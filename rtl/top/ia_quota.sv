// Quota flags of every partition from the four slice occupancy counters.
module ia_quota
  import ia_llc_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // slice counters
  input  occ_count_t   [NumSlices-1:0][NumParts-1:0] occ_i,
  input  logic         [NumSlices-1:0]                occ_approx_i,

  // quota registers
  input  quota_t       [NumParts-1:0]                 quota_min_i,
  input  quota_t       [NumParts-1:0]                 quota_max_i,

  // broadcast to every slice
  output quota_flags_t                                flags_o
);

  `include "ia_assert.svh"

  // A slice counter moves at the edge after its decision and the flags at the
  // next edge, so a decision misses the lines moved in its own cycle and the
  // cycle before. Four slices move at most eight lines in those two cycles,
  // and the band is one less.
  localparam int unsigned FlagStages = 1;
  localparam int unsigned GuardBand  = NumSlices * (FlagStages + 1) - 1;  // 7 lines

  localparam int unsigned TotalBits  = $bits(occ_count_t) + SliceBits;
  localparam int unsigned LimitBits  = QuotaBits + 1;
  localparam int unsigned SliceLines = NumWays * FullSetsPerSlice;

  typedef logic [TotalBits-1:0] total_t;
  typedef logic [LimitBits-1:0] limit_t;

  // ===========================================================================
  // SUM
  // ===========================================================================
  // After an uncorrectable tag error a slice may have decremented a counter
  // that never counted the damaged way, so an approximate counter can wrap
  // below zero. A value above the lines of a slice is read as zero then.
  occ_count_t [NumSlices-1:0][NumParts-1:0] occ_used;
  total_t     [NumParts-1:0]                total;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        if (occ_approx_i[s] && (occ_i[s][p] > occ_count_t'(SliceLines))) begin
          occ_used[s][p] = '0;
        end else begin
          occ_used[s][p] = occ_i[s][p];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      total[p] = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        total[p] += total_t'(occ_used[s][p]);
      end
    end
  end

  // ===========================================================================
  // COMPARE
  // ===========================================================================
  // A minimum of zero needs no band, which keeps a block with reset quotas
  // free of protected partitions.
  quota_flags_t                flags_d;
  quota_flags_t                flags_q;
  limit_t       [NumParts-1:0] floor_limit;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      floor_limit[p]     = limit_t'(quota_min_i[p]) + limit_t'(GuardBand);
      flags_d.at_max[p]  = limit_t'(total[p]) >= limit_t'(quota_max_i[p]);
      flags_d.protect[p] = (quota_min_i[p] != '0) && (limit_t'(total[p]) <= floor_limit[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_d;
    end
  end

  assign flags_o = flags_q;

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================
  `IA_ASSERT_INIT(TotalFitsLimit, TotalBits <= LimitBits)
  `IA_ASSERT_INIT(SliceLinesFit, SliceLines < (1 << $bits(occ_count_t)))

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice_check
    for (genvar p = 0; p < NumParts; p++) begin : gen_part_check
      `IA_ASSERT(ExactCounterInRange,
                 !occ_approx_i[s] |-> occ_i[s][p] <= occ_count_t'(SliceLines))
    end
  end

  `IA_ASSERT_KNOWN(ApproxKnown, occ_approx_i)
  `IA_ASSERT_KNOWN(FlagsKnown, flags_o)

endmodule
