// Inbound message store shared by the slices, offering each slice its oldest entry.
module ia_host_store
  import ia_llc_pkg::*;
#(
    parameter int unsigned Depth    = 8,
    parameter int unsigned DataBits = 32,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned TakeBits  = $clog2(NumSlices + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ARRIVALS
    input logic                  push_i,
    input slice_t                push_slice_i,
    input logic   [DataBits-1:0] push_data_i,

    // SLICES
    output logic [NumSlices-1:0]               valid_o,
    input  logic [NumSlices-1:0]               ready_i,
    output logic [NumSlices-1:0][DataBits-1:0] data_o,

    // OCCUPANCY
    output logic [ TakeBits-1:0] taken_o,  // entries freed this cycle
    output logic [CountBits-1:0] count_o
);

  `include "ia_assert.svh"

  // The rank of an entry is the number of older entries of its slice, so
  // the head of each slice is the one entry of that slice with rank zero.
  localparam int unsigned RankBits = $clog2(Depth);
  localparam int unsigned IdxBits = $clog2(Depth);

  typedef logic [RankBits-1:0] rank_t;

  logic   [    Depth-1:0]               valid_q;
  slice_t [    Depth-1:0]               slice_q;
  rank_t  [    Depth-1:0]               rank_q;
  logic   [    Depth-1:0][DataBits-1:0] data_q;

  logic   [    Depth-1:0]               valid_d;
  rank_t  [    Depth-1:0]               rank_d;

  logic   [NumSlices-1:0][   Depth-1:0] head;
  logic   [NumSlices-1:0]               take;
  logic   [    Depth-1:0]               same_slice;
  logic   [CountBits-1:0]               slice_count;
  rank_t                                push_rank;
  logic   [  IdxBits-1:0]               free_idx;
  logic                                 free_found;

  // HEADS
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        head[s][i] = valid_q[i] && (slice_q[i] == slice_t'(s)) && (rank_q[i] == '0);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      valid_o[s] = |head[s];
      data_o[s]  = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        data_o[s] |= {DataBits{head[s][i]}} & data_q[i];
      end
    end
  end

  assign take = valid_o & ready_i;

  always_comb begin
    taken_o = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      taken_o += TakeBits'(take[s]);
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      count_o += CountBits'(valid_q[i]);
    end
  end

  // ARRIVAL SLOT AND RANK
  always_comb begin
    slice_count = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      same_slice[i] = valid_q[i] && (slice_q[i] == push_slice_i);
      slice_count += CountBits'(same_slice[i]);
    end
    push_rank = rank_t'(slice_count - CountBits'(take[push_slice_i]));
  end

  always_comb begin
    free_idx   = '0;
    free_found = 1'b0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_idx   = IdxBits'(i);
        free_found = 1'b1;
      end
    end
  end

  // NEXT STATE
  always_comb begin
    valid_d = valid_q;
    rank_d  = rank_q;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i] && take[slice_q[i]]) begin
        if (rank_q[i] == '0) begin
          valid_d[i] = 1'b0;
        end else begin
          rank_d[i] = rank_q[i] - 1'b1;
        end
      end
    end
    if (push_i) begin
      valid_d[free_idx] = 1'b1;
      rank_d[free_idx]  = push_rank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rank_q  <= '0;
      slice_q <= '0;
    end else begin
      valid_q <= valid_d;
      rank_q  <= rank_d;
      if (push_i) slice_q[free_idx] <= push_slice_i;
    end
  end

  // Payload needs no reset; the valid bit qualifies every read.
  always_ff @(posedge clk_i) begin
    if (push_i) data_q[free_idx] <= push_data_i;
  end

  // ASSERTIONS
  `IA_ASSERT_INIT(DepthPowerOfTwo, Depth == (1 << IdxBits))
  `IA_ASSERT(NoOverflow, push_i |-> free_found)
  `IA_ASSERT_KNOWN(ValidKnown, valid_o)
  `IA_ASSERT_KNOWN(PushKnown, push_i)

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice_checks
    logic [Depth-1:0] of_slice;
    logic [CountBits-1:0] of_slice_count;

    always_comb begin
      of_slice_count = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        of_slice[i] = valid_q[i] && (slice_q[i] == slice_t'(s));
        of_slice_count += CountBits'(of_slice[i]);
      end
    end

    `IA_ASSERT(OneHead, $onehot0(head[s]))
    `IA_ASSERT(HeadPresent, (of_slice != '0) |-> valid_o[s])
    `IA_ASSERT_HANDSHAKE(SliceOffer, valid_o[s], ready_i[s], data_o[s])

    for (genvar i = 0; i < Depth; i++) begin : gen_rank_checks
      `IA_ASSERT(RankBelowCount, of_slice[i] |-> CountBits'(rank_q[i]) < of_slice_count)
    end
  end

endmodule
