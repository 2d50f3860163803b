// Largest of a power-of-two number of values and its index, lowest index on a tie.
module ia_cfg_argmax #(
    parameter int unsigned Width = 6,
    parameter int unsigned Count = 32,
    localparam int unsigned IndexBits = $clog2(Count)
) (
    input  logic [    Count-1:0][Width-1:0] value_i,
    output logic [IndexBits-1:0]            index_o,
    output logic [    Width-1:0]            max_o
);

  `include "ia_assert.svh"

  // Node n of the tree has children 2n and 2n+1, and the leaves are nodes
  // Count to 2*Count-1.
  logic [2*Count-1:1][    Width-1:0] node_value;
  logic [2*Count-1:1][IndexBits-1:0] node_index;

  always_comb begin
    for (int unsigned leaf = 0; leaf < Count; leaf++) begin
      node_value[Count+leaf] = value_i[leaf];
      node_index[Count+leaf] = IndexBits'(leaf);
    end
    for (int unsigned node = Count - 1; node >= 1; node--) begin
      if (node_value[2*node] >= node_value[2*node+1]) begin
        node_value[node] = node_value[2*node];
        node_index[node] = node_index[2*node];
      end else begin
        node_value[node] = node_value[2*node+1];
        node_index[node] = node_index[2*node+1];
      end
    end
  end

  assign index_o = node_index[1];
  assign max_o   = node_value[1];

  `IA_ASSERT_INIT(CountPowerOfTwo, Count >= 2 && (Count & (Count - 1)) == 0)

endmodule
