// Clock, reset, cycle count, watchdog and checks of the control-unit testbenches.
// The including module sets WATCHDOG_CYCLES.

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned passes = 0;
  int unsigned failures = 0;

  always #5 clk = ~clk;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passes++;
    end else begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // Summary line read by the unit runner
  task automatic finish_unit(input string name);
    $display("%s: %0d passed, %0d failed", name, passes, failures);
    if (failures != 0) $error("%s failed", name);
    $finish;
  endtask
