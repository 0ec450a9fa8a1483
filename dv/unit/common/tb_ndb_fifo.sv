// FIFO against a reference queue

module tb_ndb_fifo;

  localparam int WatchdogCycles = 100000;
  localparam int NumLanes = 8;

  logic clk;
  int unsigned cycle;
  int seed = 1;
  logic [NumLanes-1:0] lane_done;
  int lane_errors[NumLanes];

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_ndb_fifo: seed %0d", seed);
  end

  tb_fifo_lane #(
      .WIDTH      (8),
      .DEPTH      (5),
      .ALMOST_FULL(5)
  ) u_fifo_5x8 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[0]),
      .errors(lane_errors[0])
  );

  tb_fifo_lane #(
      .WIDTH      (32),
      .DEPTH      (16),
      .ALMOST_FULL(12)
  ) u_fifo_16x32 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[1]),
      .errors(lane_errors[1])
  );

  tb_fifo_lane #(
      .WIDTH      (1),
      .DEPTH      (1),
      .ALMOST_FULL(1)
  ) u_fifo_1x1 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[2]),
      .errors(lane_errors[2])
  );

  tb_fifo_lane #(
      .WIDTH      (64),
      .DEPTH      (64),
      .ALMOST_FULL(48)
  ) u_fifo_64x64 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[3]),
      .errors(lane_errors[3])
  );

  tb_fifo_lane #(
      .WIDTH      (160),
      .DEPTH      (40),
      .ALMOST_FULL(30)
  ) u_fifo_40x160 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[4]),
      .errors(lane_errors[4])
  );

  tb_fifo_lane #(
      .WIDTH      (288),
      .DEPTH      (145),
      .ALMOST_FULL(140)
  ) u_fifo_145x288 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[5]),
      .errors(lane_errors[5])
  );

  tb_fifo_lane #(
      .WIDTH      (65),
      .DEPTH      (64),
      .ALMOST_FULL(64)
  ) u_fifo_64x65 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[6]),
      .errors(lane_errors[6])
  );

  tb_fifo_lane #(
      .WIDTH      (2048),
      .DEPTH      (3),
      .ALMOST_FULL(2)
  ) u_fifo_3x2048 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[7]),
      .errors(lane_errors[7])
  );

  // Collect the lanes
  initial begin
    wait (&lane_done);
    foreach (lane_errors[i]) harness.add_errors(lane_errors[i]);
    harness.finish("mismatches");
  end

endmodule
