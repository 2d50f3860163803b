// Sequencing of ia_cfg_maint: one operation at a time, ended only after every slice, and without delay.
module ia_cfg_maint_props
  import ia_llc_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 select_i,
  input logic [6:0]           index_i,
  input logic                 write_i,
  input logic [31:0]          wdata_i,
  input logic [3:0]           strobe_i,
  input logic [NumSlices-1:0] done_i
);

  logic        mapped;
  logic [31:0] read_data;
  logic        start;
  maint_cmd_t  cmd;
  logic        irq;

  ia_cfg_maint #(
    .PaWidth(FullPaWidth)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .select_i   (select_i),
    .index_i    (index_i),
    .write_i    (write_i),
    .wdata_i    (wdata_i),
    .strobe_i   (strobe_i),
    .mapped_o   (mapped),
    .read_data_o(read_data),
    .start_o    (start),
    .cmd_o      (cmd),
    .done_i     (done_i),
    .irq_o      (irq)
  );

  // OPERATION MODEL
  // An operation is in flight from its start pulse until the sequencer
  // drops busy. Each slice reports once, after the pulse.
  logic                 in_flight_q;
  logic [NumSlices-1:0] reported_q;
  maint_cmd_t           cmd_q;
  logic                 busy;
  logic                 ended;
  logic                 reports_legal;

  assign busy          = u_dut.busy_q;
  assign ended         = in_flight_q && !busy;
  assign reports_legal = (done_i == '0) || (in_flight_q && !start && ((done_i & reported_q) == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      reported_q  <= '0;
      cmd_q       <= '0;
    end else if (start) begin
      in_flight_q <= 1'b1;
      reported_q  <= '0;
      cmd_q       <= cmd;
    end else if (ended) begin
      in_flight_q <= 1'b0;
      reported_q  <= '0;
    end else begin
      reported_q <= reported_q | done_i;
    end
  end

  // PROPERTIES
  logic one_at_a_time;
  logic end_after_all;
  logic end_without_delay;
  logic command_held;
  logic done_on_end;
  logic busy_matches;

  assign one_at_a_time     = !start || !in_flight_q || ended;
  assign end_after_all     = !ended || (&reported_q);
  assign end_without_delay = !(in_flight_q && (&reported_q)) || !busy;
  assign command_held      = !in_flight_q || ended || (cmd == cmd_q);
  assign done_on_end       = !ended || u_dut.done_q;
  assign busy_matches      = (busy == (in_flight_q && !ended)) || start;

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
  always_comb if (!init_q && rst_ni) assume (reports_legal);

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      assert (one_at_a_time);
      assert (end_after_all);
      assert (end_without_delay);
      assert (command_held);
      assert (done_on_end);
      assert (busy_matches);
    end
  end
`else
  ReportsLegal : assert property (@(posedge clk_i) disable iff (!rst_ni) reports_legal);
  OneAtATime : assert property (@(posedge clk_i) disable iff (!rst_ni) one_at_a_time);
  EndAfterAll : assert property (@(posedge clk_i) disable iff (!rst_ni) end_after_all);
  EndWithoutDelay : assert property (@(posedge clk_i) disable iff (!rst_ni) end_without_delay);
  CommandHeld : assert property (@(posedge clk_i) disable iff (!rst_ni) command_held);
  DoneOnEnd : assert property (@(posedge clk_i) disable iff (!rst_ni) done_on_end);
  BusyMatches : assert property (@(posedge clk_i) disable iff (!rst_ni) busy_matches);
  Ended : cover property (@(posedge clk_i) disable iff (!rst_ni) ended);
`endif

endmodule
