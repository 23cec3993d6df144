// Clock, power-on reset and cycle watchdog of a formal simulation testbench
module tb_formal_clock #(
    parameter string       NAME            = "tb",
    parameter int unsigned WATCHDOG_CYCLES = 1000,
    // First cycle of a two-cycle reset in mid-run, counted from the power-on release, or 0
    parameter int unsigned RESET_AT        = 0
) (
    output logic clk_o,
    output logic rst_no
);

  logic power_on_n;

  initial clk_o = 1'b0;

  always #5 clk_o = !clk_o;

  // Power-on reset for three edges, released between edges
  initial begin
    power_on_n = 1'b0;
    repeat (3) @(posedge clk_o);
    @(negedge clk_o);
    power_on_n = 1'b1;
  end

  // Reset in mid-run, changed between edges like the stimulus
  int unsigned run_cycle;
  logic mid_reset;

  initial begin
    mid_reset = 1'b0;
    run_cycle = 0;
    wait (power_on_n);
    forever begin
      @(negedge clk_o);
      mid_reset = RESET_AT != 0 && run_cycle >= RESET_AT && run_cycle < RESET_AT + 2;
      run_cycle++;
    end
  end

  assign rst_no = power_on_n && !mid_reset;

  // Watchdog
  int unsigned cycle;

  initial cycle = 0;

  always @(posedge clk_o) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog expired after %0d cycles", NAME, cycle);
  end

endmodule
