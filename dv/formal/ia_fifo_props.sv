// Order and integrity of ia_fifo: every value leaves once, in the order it entered.
module ia_fifo_props #(
  parameter int unsigned Depth = 3
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       clear_i,
  input logic       in_valid_i,
  input logic [3:0] in_data_i,
  input logic       out_ready_i,
  input logic       track_i  // picks the pushed value to follow
);

  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                 in_ready;
  logic                 out_valid;
  logic [3:0]           out_data;
  logic [CountBits-1:0] count;

  ia_fifo #(
    .Depth(Depth),
    .T    (logic [3:0])
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // SHADOW
  // One pushed value is followed with the number of entries ahead of it. It
  // must reach the head exactly when that number is zero, with its data.
  logic                 push;
  logic                 pop;
  logic                 tracked_q;
  logic [3:0]           value_q;
  logic [CountBits-1:0] ahead_q;
  logic [CountBits-1:0] shadow_count_q;
  logic                 start;

  assign push  = in_valid_i && in_ready;
  assign pop   = out_valid && out_ready_i;
  assign start = push && track_i && !tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= 1'b0;
      value_q        <= '0;
      ahead_q        <= '0;
      shadow_count_q <= '0;
    end else if (clear_i) begin
      tracked_q      <= 1'b0;
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + CountBits'(push) - CountBits'(pop);
      if (start) begin
        tracked_q <= 1'b1;
        value_q   <= in_data_i;
        ahead_q   <= count - CountBits'(pop);
      end else if (tracked_q && pop) begin
        if (ahead_q == '0) tracked_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  logic count_matches;
  logic head_is_tracked;
  logic ahead_in_range;

  assign count_matches   = (count == shadow_count_q) && (count <= CountBits'(Depth));
  assign head_is_tracked = !(tracked_q && (ahead_q == '0)) || (out_valid && (out_data == value_q));
  assign ahead_in_range  = !tracked_q || (ahead_q < count);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (count_matches);
      assert (head_is_tracked);
      assert (ahead_in_range);
    end
  end
`else
  CountMatches : assert property (@(posedge clk_i) disable iff (!rst_ni) count_matches);
  HeadIsTracked : assert property (@(posedge clk_i) disable iff (!rst_ni) head_is_tracked);
  AheadInRange : assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_in_range);
  TrackedReachesHead : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                       tracked_q && (ahead_q == '0) && pop && (count == CountBits'(Depth)));
`endif

endmodule
