// Unit testbench of the comparator and the compare matrix
module tb;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic only_selftest;
  logic selftest_expect_fail;
  logic [2:0] start;
  logic [2:0] done;
  int unsigned passed[3];
  int unsigned failed[3];
  int unsigned cycles;
  string verdict;

  initial clk = 1'b0;

  always #5 clk = !clk;

  // Watchdog
  initial cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "tb: watchdog expired after %0d cycles", cycles);
  end

  // Small width: 17 data bits and their parity, in groups of three
  comparator_harness #(
      .WIDTH     (18),
      .GROUP_SIZE(3),
      .LABEL     ("comparator 18")
  ) u_small (
      .clk_i                 (clk),
      .start_i               (start[0]),
      .only_selftest_i       (only_selftest),
      .selftest_expect_fail_i(selftest_expect_fail),
      .done_o                (done[0]),
      .passed_o              (passed[0]),
      .failed_o              (failed[0])
  );

  comparator_harness #(
      .WIDTH(CMP_W),
      .LABEL("comparator CMP_W")
  ) u_full (
      .clk_i                 (clk),
      .start_i               (start[1]),
      .only_selftest_i       (only_selftest),
      .selftest_expect_fail_i(selftest_expect_fail),
      .done_o                (done[1]),
      .passed_o              (passed[1]),
      .failed_o              (failed[1])
  );

  matrix_harness u_matrix (
      .clk_i                 (clk),
      .start_i               (start[2]),
      .only_selftest_i       (only_selftest),
      .selftest_expect_fail_i(selftest_expect_fail),
      .done_o                (done[2]),
      .passed_o              (passed[2]),
      .failed_o              (failed[2])
  );

  // +only_selftest runs the reset and self-test cases alone, and +selftest_expect=fail
  // expects every self-test verdict to be FAIL (used on a copy with a planted fault).
  initial begin
    only_selftest = $test$plusargs("only_selftest");
    selftest_expect_fail = 1'b0;
    if ($value$plusargs("selftest_expect=%s", verdict)) selftest_expect_fail = verdict == "fail";
    start = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      start[i] = 1'b1;
      wait (done[i]);
    end
    $display("comparator: %0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    if (failed[0] + failed[1] + failed[2] != 0) $fatal(1, "tb: failures");
    $finish;
  end

endmodule
