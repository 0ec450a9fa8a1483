// Estimator log2 against real arithmetic

module tb_est_log2;
  import ndb_pkg::*;

  localparam int unsigned IndexW = 16;
  localparam int unsigned LogW = $clog2(ONES_W) + LOG2_FRAC_W;
  localparam int unsigned MaxValue = (1 << ONES_W) - 1;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [ONES_W-1:0] in_value;
  logic [IndexW-1:0] in_index;
  logic out_valid;
  logic [LogW-1:0] out_log;
  logic [IndexW-1:0] out_index;

  ndb_est_log2 #(
      .INDEX_W(IndexW)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_value (in_value),
      .in_index (in_index),
      .out_valid(out_valid),
      .out_log  (out_log),
      .out_index(out_index)
  );

  int unsigned cycle;
  int unsigned checked;
  int unsigned expected_next;

  // L(x) from the natural log, then floor
  function automatic int unsigned model_log(input int unsigned x);
    int unsigned lead;
    int unsigned fraction;
    real exact;
    lead = int'($floor($ln(real'(x)) / $ln(2.0) + 1.0e-9));
    if (lead >= LOG2_TABLE_BITS) fraction = (x >> (lead - LOG2_TABLE_BITS)) % 64;
    else fraction = (x << (LOG2_TABLE_BITS - lead)) % 64;
    exact = 256.0 * $log10(1.0 + real'(fraction) / 64.0) / $log10(2.0);
    return 256 * lead + int'($floor(exact + 0.5));
  endfunction

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // Compare every result in order
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      int unsigned expected;
      expected = model_log(expected_next);
      if (out_index !== IndexW'(expected_next))
        harness.fail($sformatf("result for %0d, expected %0d", out_index, expected_next));
      if (out_log !== LogW'(expected))
        harness.fail($sformatf("L(%0d) = %0d, expected %0d", expected_next, out_log, expected));
      checked++;
      expected_next++;
    end
  end

  initial begin
    checked = 0;
    expected_next = 1;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_value = '0;
    in_index = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Every input from 1 to 65,535, one a cycle with gaps now and then
    for (int unsigned x = 1; x <= MaxValue; x++) begin
      in_valid = 1'b1;
      in_value = ONES_W'(x);
      in_index = IndexW'(x);
      @(posedge clk);
      #1;
      if (x % 4093 == 0) begin
        in_valid = 1'b0;
        repeat (x % 3) @(posedge clk);
        #1;
      end
      if (x % 8192 == 0) $display("tb_est_log2: %0d inputs sent, %0d checked", x, checked);
    end
    in_valid = 1'b0;
    repeat (10) @(posedge clk);

    if (checked != MaxValue)
      harness.fail($sformatf("%0d results, expected %0d", checked, MaxValue));
    $display("tb_est_log2: %0d values checked, L(1) %0d, L(65535) %0d", checked, model_log(1),
             model_log(MaxValue));
    harness.finish("errors");
  end

endmodule
