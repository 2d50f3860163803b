// Testbench of the SECDED codes used in the cache: (48,41), (72,64), (73,65).
module ia_secded_tb;

  logic [2:0] done;
  int         errors[3];
  int         checks[3];

  ia_secded_check #(
    .DataBits (41),
    .CheckBits(7)
  ) u_tag (
    .done_o  (done[0]),
    .errors_o(errors[0]),
    .checks_o(checks[0])
  );

  ia_secded_check #(
    .DataBits (64),
    .CheckBits(8)
  ) u_data (
    .done_o  (done[1]),
    .errors_o(errors[1]),
    .checks_o(checks[1])
  );

  ia_secded_check #(
    .DataBits (65),
    .CheckBits(8)
  ) u_poison (
    .done_o  (done[2]),
    .errors_o(errors[2]),
    .checks_o(checks[2])
  );

  initial begin
    int total_errors;
    wait (done == '1);
    total_errors = errors[0] + errors[1] + errors[2];
    if (total_errors == 0 && checks[0] > 0 && checks[1] > 0 && checks[2] > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #100000000;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
