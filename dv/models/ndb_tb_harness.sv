// Unit testbench harness

// Clock, cycle count, cycle watchdog, error count and verdict of a unit
// testbench. The testbench instantiates it as harness, takes clk and cycle
// from its ports, reports mismatches with harness.fail() and ends with
// harness.finish().
module ndb_tb_harness #(
    parameter int unsigned WATCHDOG_CYCLES = 100_000,
    parameter int unsigned HALF_PERIOD = 5,
    parameter int unsigned PRINT_LIMIT = 20
) (
    output logic        clk,
    output int unsigned cycle
);
  int unsigned errors;

  initial begin
    clk = 1'b0;
    cycle = 0;
    errors = 0;
  end

  // Run the clock
  always #(HALF_PERIOD) clk = !clk;

  // Count cycles and end a hung run as a failure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Count one mismatch and print the first few
  function automatic void fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  // Add mismatches that a checker module counted on its own
  function automatic void add_errors(input int unsigned count);
    errors += count;
  endfunction

  // Print the verdict and end the run
  task automatic finish(input string what = "mismatches");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d %s", errors, what);
      $fatal(1, what);
    end
  endtask

endmodule
