// Testbench of the RAM wrapper in flop and macro builds of several shapes.
module ia_ram_tb;

  localparam int unsigned NumConfigs = 12;
  localparam int unsigned WatchdogCycles = 200000;

  logic                  clk;
  logic [NumConfigs-1:0] done;
  int                    errors[NumConfigs];
  int                    checks[NumConfigs];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expected tilings are worked out by hand from the macro list.
  ia_ram_check #(.Depth(16), .Width(32)) u_flop_small (
    .clk_i(clk), .done_o(done[0]), .errors_o(errors[0]), .checks_o(checks[0]));
  ia_ram_check #(.Depth(64), .Width(64)) u_flop_limit (
    .clk_i(clk), .done_o(done[1]), .errors_o(errors[1]), .checks_o(checks[1]));
  ia_ram_check #(.Depth(32), .Width(289), .ExpectedColumns(3), .ExpectedPadded(296)) u_pool (
    .clk_i(clk), .done_o(done[2]), .errors_o(errors[2]), .checks_o(checks[2]));
  ia_ram_check #(.Depth(64), .Width(578), .ExpectedColumns(5), .ExpectedPadded(578)) u_line64 (
    .clk_i(clk), .done_o(done[3]), .errors_o(errors[3]), .checks_o(checks[3]));
  ia_ram_check #(.Depth(128), .Width(100), .ExpectedColumns(2), .ExpectedPadded(128)) u_deep128 (
    .clk_i(clk), .done_o(done[4]), .errors_o(errors[4]), .checks_o(checks[4]));
  ia_ram_check #(.Depth(256), .Width(768), .ExpectedColumns(3), .ExpectedPadded(768)) u_tag_row (
    .clk_i(clk), .done_o(done[5]), .errors_o(errors[5]), .checks_o(checks[5]));
  ia_ram_check #(.Depth(1024), .Width(321), .ExpectedColumns(3), .ExpectedPadded(322)) u_groups (
    .clk_i(clk), .done_o(done[6]), .errors_o(errors[6]), .checks_o(checks[6]));
  ia_ram_check #(.Depth(4096), .Width(578), .ExpectedColumns(4), .ExpectedPadded(578)) u_data (
    .clk_i(clk), .done_o(done[7]), .errors_o(errors[7]), .checks_o(checks[7]));
  ia_ram_check #(.Depth(2048), .Width(10), .ExpectedColumns(1), .ExpectedPadded(32)) u_narrow (
    .clk_i(clk), .done_o(done[8]), .errors_o(errors[8]), .checks_o(checks[8]));
  ia_ram_check #(.Depth(100), .Width(50), .ExpectedColumns(1), .ExpectedPadded(64)) u_odd_depth (
    .clk_i(clk), .done_o(done[9]), .errors_o(errors[9]), .checks_o(checks[9]));
  ia_ram_check #(.Depth(300), .Width(20), .ExpectedColumns(1), .ExpectedPadded(32)) u_odd_groups (
    .clk_i(clk), .done_o(done[10]), .errors_o(errors[10]), .checks_o(checks[10]));
  // A data array write entry: eight rows, just over the flop limit.
  ia_ram_check #(.Depth(8), .Width(578), .ExpectedColumns(5), .ExpectedPadded(578)) u_write_entry (
    .clk_i(clk), .done_o(done[11]), .errors_o(errors[11]), .checks_o(checks[11]));

  initial begin
    int total_errors;
    bit all_checked;
    wait (done == '1);
    total_errors = 0;
    all_checked  = 1'b1;
    for (int unsigned config_index = 0; config_index < NumConfigs; config_index++) begin
      total_errors += errors[config_index];
      if (checks[config_index] == 0) all_checked = 1'b0;
    end
    if (total_errors == 0 && all_checked) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
