// Victim choice for a miss and the occupancy counters of the slice partitions.
module ia_part_repl
  import ia_llc_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // victim choice, combinational
  input  tag_row_t                     row_i,
  input  part_t                        part_i,
  input  logic         [NumWays-1:0]   excl_i,         // busy or used by an older pass
  input  quota_flags_t                 quota_i,
  input  logic                         host_req_i,     // host request pass
  output logic                         victim_valid_o,
  output logic                         override_o,     // host victim taken outside the quota rules
  output way_t                         victim_way_o,
  output logic         [NumWays-1:0]   age_mask_o,     // ways whose RRPV is aged by the row write
  output logic         [RrpvBits-1:0]  age_amount_o,
  output logic                         own_wait_o,     // host request at its maximum waits for its own lines
  output logic         [NumWays-1:0]   own_ways_o,

  // counter updates from the row write
  input  logic                         inc_valid_i,
  input  part_t                        inc_part_i,
  input  logic                         dec_valid_i,
  input  part_t                        dec_part_i,
  input  logic         [NumWays-1:0]   drop_i,         // ways of row_i lost to tag errors
  input  logic         [WayBits:0]     dec_count_i,    // lines leaving, one but for a walker pass
  output occ_count_t   [NumParts-1:0]  occ_o
);

  `include "ia_assert.svh"

  localparam logic [RrpvBits-1:0] RrpvTop = RrpvBits'(RrpvMax);

  // PER-WAY CLASSES
  logic [NumWays-1:0] base_ok;
  logic [NumWays-1:0] invalid;
  logic [NumWays-1:0] own;
  logic [NumWays-1:0] over_max;
  logic [NumWays-1:0] above_min;
  logic [NumWays-1:0] not_held;
  logic [NumWays-1:0] shielded;
  logic [NumWays-1:0] eligible;
  logic [NumWays-1:0] disabled;
  logic               below_max;

  assign below_max = !quota_i.at_max[part_i];

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      disabled[w]  = row_i[w].disabled;
      base_ok[w]   = !excl_i[w] && !disabled[w] && (row_i[w].state != StP);
      invalid[w]   = (row_i[w].state == StI);
      own[w]       = (row_i[w].part == part_i);
      over_max[w]  = quota_i.at_max[row_i[w].part];
      above_min[w] = !quota_i.protect[row_i[w].part];
      not_held[w]  = (row_i[w].sharers == '0);
      shielded[w]  = !invalid[w] && !above_min[w];
      if (invalid[w]) begin
        eligible[w] = base_ok[w] && below_max;
      end else begin
        eligible[w] = base_ok[w] && (own[w] || (below_max && above_min[w]));
      end
    end
  end

  // HOST OVERRIDE
  // Inclusion needs the allocation of a host request, so a host request
  // with no eligible way takes a usable way all the same: below its maximum
  // when the usable ways all hold protected lines, and at its maximum when
  // the set holds no line of its partition. At its maximum it prefers ways
  // that are not protected. A partition at its maximum with a line in the
  // set waits until that line is usable and then replaces it.
  logic [NumWays-1:0] candidate;
  logic [NumWays-1:0] unshielded;
  logic [NumWays-1:0] own_line;
  logic               override;

  assign own_line   = own & ~invalid & ~disabled;
  assign unshielded = base_ok & ~shielded;
  assign override   = host_req_i && (eligible == '0) && (base_ok != '0)
                      && (below_max || (own_line == '0));

  // RANKING
  // A way ranks by its class (invalid, then over its partition's maximum,
  // then the rest), then by having no holder, then by RRPV, and the lower
  // way wins a tie. Every pair of ways is ranked at once and a way wins when
  // it outranks every other candidate, so the quota flags pass through one
  // pair term and one AND across the ways instead of a chain of narrowing
  // steps.
  typedef logic [RrpvBits:0] rank_t;

  rank_t [NumWays-1:0]               rank;
  logic  [NumWays-1:0][NumWays-1:0] rank_above;  // [a][b]: a before b without the classes
  logic  [NumWays-1:0][NumWays-1:0] above;       // [a][b]: a before b

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      rank[w] = {not_held[w], row_i[w].rrpv};
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NumWays; a++) begin
      for (int unsigned b = 0; b < NumWays; b++) begin
        rank_above[a][b] = (rank[a] > rank[b]) || ((rank[a] == rank[b]) && (a < b));
        above[a][b]      = (invalid[a] && !invalid[b])
                           || ((invalid[a] == invalid[b])
                               && ((!invalid[a] && over_max[a] && !over_max[b])
                                   || ((invalid[a] || (over_max[a] == over_max[b]))
                                       && rank_above[a][b])));
      end
    end
  end

  function automatic logic [NumWays-1:0] best(input logic [NumWays-1:0]              cand,
                                              input logic [NumWays-1:0][NumWays-1:0] order);
    logic [NumWays-1:0] wins;
    for (int unsigned a = 0; a < NumWays; a++) begin
      wins[a] = cand[a];
      for (int unsigned b = 0; b < NumWays; b++) begin
        if (a != b) wins[a] = wins[a] && (!cand[b] || order[a][b]);
      end
    end
    return wins;
  endfunction

  // The override choice is ranked beside the quota choice and selected
  // last, so the override decision is not in series with the ranking.
  logic [NumWays-1:0] override_candidate;
  logic [NumWays-1:0] pick_quota;
  logic [NumWays-1:0] pick_override;
  logic [NumWays-1:0] pick;

  assign override_candidate = (unshielded != '0) ? unshielded : base_ok;
  assign pick_quota         = best(eligible, above);
  assign pick_override      = best(override_candidate, above);
  assign candidate          = override ? override_candidate : eligible;
  assign pick               = override ? pick_override : pick_quota;

  always_comb begin
    victim_way_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (pick[w]) victim_way_o |= way_t'(w);
    end
  end

  assign victim_valid_o = (candidate != '0);
  assign override_o     = override;
  assign own_wait_o     = host_req_i && !below_max && (own_line != '0) && ((own_line & base_ok) == '0);
  assign own_ways_o     = own_line;

  // RRIP AGEING
  // The candidates that hold a line all move up by the distance of the
  // oldest of them to the top value, so none moves while one is at the top.
  // The oldest is taken over every candidate, the victim included, so the
  // amount does not wait for the ranking. An invalid candidate is always
  // the victim, and then nothing ages.
  logic [RrpvBits-1:0] distance_quota;
  logic [RrpvBits-1:0] distance_override;
  logic                invalid_candidate;

  // One OR across the ways per value, then a count of the values missed.
  function automatic logic [RrpvBits-1:0] distance_to_top(input tag_row_t           row,
                                                          input logic [NumWays-1:0] held);
    logic [RrpvBits-1:0] distance;
    logic                reached;
    distance = '0;
    for (int unsigned level = 1; level <= RrpvMax; level++) begin
      reached = 1'b0;
      for (int unsigned w = 0; w < NumWays; w++) begin
        reached |= held[w] && (row[w].rrpv >= RrpvBits'(level));
      end
      distance += RrpvBits'(!reached);
    end
    return distance;
  endfunction

  assign distance_quota    = distance_to_top(row_i, eligible & ~invalid);
  assign distance_override = distance_to_top(row_i, override_candidate & ~invalid);
  assign invalid_candidate = (candidate & invalid) != '0;

  assign age_amount_o = (victim_valid_o && !invalid_candidate)
                        ? (override ? distance_override : distance_quota) : '0;
  assign age_mask_o   = candidate & ~invalid & ~pick;

  // OCCUPANCY COUNTERS
  // Several entries of one row can be lost to tag errors at once, each
  // counted against the partition found in it.
  localparam int unsigned DropBits = $clog2(NumWays + 1);

  occ_count_t [NumParts-1:0]               occ_q;
  logic       [NumParts-1:0][DropBits-1:0] drop_count;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      drop_count[p] = '0;
      for (int unsigned w = 0; w < NumWays; w++) begin
        drop_count[p] += DropBits'(drop_i[w] && (row_i[w].part == part_t'(p)));
      end
    end
  end

  // The four possible counts are formed ahead of the choice, so the late
  // allocation decision and victim partition only select among them.
  occ_count_t [NumParts-1:0] occ_d;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      occ_count_t kept;
      occ_count_t plus;
      occ_count_t minus;
      occ_count_t swap;
      logic       inc_here;
      logic       dec_here;
      kept     = occ_q[p] - occ_count_t'(drop_count[p]);
      plus     = kept + 1'b1;
      minus    = kept - occ_count_t'(dec_count_i);
      swap     = plus - occ_count_t'(dec_count_i);
      inc_here = inc_valid_i && (inc_part_i == part_t'(p));
      dec_here = dec_valid_i && (dec_part_i == part_t'(p));
      occ_d[p] = ({$bits(occ_count_t){inc_here && !dec_here}} & plus)
               | ({$bits(occ_count_t){dec_here && !inc_here}} & minus)
               | ({$bits(occ_count_t){inc_here && dec_here}} & swap)
               | ({$bits(occ_count_t){!inc_here && !dec_here}} & kept);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else begin
      occ_q <= occ_d;
    end
  end

  assign occ_o = occ_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The pipe presents a row only with a pass in S2; checks skip idle cycles.
  logic choice_known;

  assign choice_known = !$isunknown({row_i, part_i, excl_i, quota_i, host_req_i});

  // aged values of the candidates that hold a line
  logic age_reaches_top;
  logic age_passes_top;

  always_comb begin
    age_reaches_top = 1'b0;
    age_passes_top  = 1'b0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (candidate[w] && !invalid[w]) begin
        age_reaches_top |= ({1'b0, row_i[w].rrpv} + {1'b0, age_amount_o}) == {1'b0, RrpvTop};
        age_passes_top  |= ({1'b0, row_i[w].rrpv} + {1'b0, age_amount_o}) > {1'b0, RrpvTop};
      end
    end
  end

  `IA_ASSERT(PickOneHot, choice_known |-> $onehot0(pick))
  `IA_ASSERT(PickWhenCandidate, choice_known |-> (candidate != '0) == (pick != '0))
  `IA_ASSERT(PickIsCandidate, choice_known |-> (pick & ~candidate) == '0)
  `IA_ASSERT(OverrideOnlyForHost, choice_known && override_o |-> host_req_i)
  `IA_ASSERT(OverrideBelowMaximumTakesProtected, choice_known && override_o && below_max |-> (pick & ~shielded) == '0)
  `IA_ASSERT(OverrideProtectedLast, choice_known && override_o && (unshielded != '0) |-> (pick & shielded) == '0)
  `IA_ASSERT(OverrideAtMaximumWithoutOwnLine, choice_known && override_o && !below_max |-> own_line == '0)
  `IA_ASSERT(HostAllocatesWithoutOwnLine, choice_known && host_req_i && (base_ok != '0) && (own_line == '0) |-> pick != '0)
  `IA_ASSERT(ClientKeepsMinimum, choice_known && !host_req_i |-> (pick & shielded & ~own) == '0)
  `IA_ASSERT(OwnWaitHasNoVictim, choice_known && own_wait_o |-> !victim_valid_o)
  `IA_ASSERT(NoInvalidAtMaximum, choice_known && !below_max && !override_o |-> (pick & invalid) == '0)
  `IA_ASSERT(InvalidCandidateIsVictim, choice_known && invalid_candidate |-> (pick & invalid) != '0)
  `IA_ASSERT(InvalidVictimAgesNothing, choice_known && ((pick & invalid) != '0) |-> age_amount_o == '0)
  `IA_ASSERT(AgeOldestToTop, choice_known && victim_valid_o && ((pick & invalid) == '0)
                             |-> age_reaches_top && !age_passes_top)
`endif
  `IA_ASSERT(NoCounterUnderflow,
             dec_valid_i && !(inc_valid_i && inc_part_i == dec_part_i)
             |-> occ_q[dec_part_i] >= occ_count_t'(dec_count_i))
  `IA_ASSERT(DecrementCounted, dec_valid_i |-> dec_count_i != '0)
  `IA_ASSERT(NoCounterOverflow,
             inc_valid_i && !(dec_valid_i && inc_part_i == dec_part_i) |-> occ_q[inc_part_i] != '1)
  `IA_ASSERT_KNOWN(IncKnown, inc_valid_i)
  `IA_ASSERT_KNOWN(DecKnown, dec_valid_i)
  `IA_ASSERT_KNOWN(DropKnown, drop_i)

endmodule
