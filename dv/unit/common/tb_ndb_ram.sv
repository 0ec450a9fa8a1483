// RAM wrappers against reference arrays

module tb_ndb_ram;

  localparam int WatchdogCycles = 100000;
  localparam int NumLanes = 16;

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
`ifdef NDB_RAM_MACROS
    $display("tb_ndb_ram: seed %0d, macro tiling", seed);
`else
    $display("tb_ndb_ram: seed %0d, behavioral arrays", seed);
`endif
  end

  tb_ram_sp_lane #(
      .WIDTH(288),
      .DEPTH(145)
  ) u_sp_145x288 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[0]),
      .errors(lane_errors[0])
  );

  tb_ram_sp_lane #(
      .WIDTH(1312),
      .DEPTH(132)
  ) u_sp_132x1312 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[1]),
      .errors(lane_errors[1])
  );

  tb_ram_sp_lane #(
      .WIDTH(160),
      .DEPTH(555)
  ) u_sp_555x160 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[2]),
      .errors(lane_errors[2])
  );

  tb_ram_sp_lane #(
      .WIDTH(40),
      .DEPTH(768)
  ) u_sp_768x40 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[3]),
      .errors(lane_errors[3])
  );

  tb_ram_sp_lane #(
      .WIDTH(3584),
      .DEPTH(13)
  ) u_sp_13x3584 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[4]),
      .errors(lane_errors[4])
  );

  tb_ram_sp_lane #(
      .WIDTH(256),
      .DEPTH(132)
  ) u_sp_132x256 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[5]),
      .errors(lane_errors[5])
  );

  tb_ram_sp_lane #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_sp_64x40 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[6]),
      .errors(lane_errors[6])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(2048),
      .DEPTH(145)
  ) u_1r1w_145x2048 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[7]),
      .errors(lane_errors[7])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(256),
      .DEPTH(555)
  ) u_1r1w_555x256 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[8]),
      .errors(lane_errors[8])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(2048),
      .DEPTH(64)
  ) u_1r1w_64x2048 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[9]),
      .errors(lane_errors[9])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(3584),
      .DEPTH(13)
  ) u_1r1w_13x3584 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[10]),
      .errors(lane_errors[10])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(160),
      .DEPTH(555)
  ) u_1r1w_555x160 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[11]),
      .errors(lane_errors[11])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(40),
      .DEPTH(768)
  ) u_1r1w_768x40 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[12]),
      .errors(lane_errors[12])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_1r1w_64x64 (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[13]),
      .errors(lane_errors[13])
  );

  // Tile the decoder core's sign and posterior shapes from a fixed kind
  tb_ram_1r1w_lane #(
      .WIDTH(64),
      .DEPTH(555),
      .KIND (ndb_ram_macro_pkg::R1W_64X64)
  ) u_1r1w_555x64_kind (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[14]),
      .errors(lane_errors[14])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(512),
      .DEPTH(145),
      .KIND (ndb_ram_macro_pkg::R1W_64X64)
  ) u_1r1w_145x512_kind (
      .clk   (clk),
      .seed  (seed),
      .done  (lane_done[15]),
      .errors(lane_errors[15])
  );

  // Collect the lanes
  initial begin
    wait (&lane_done);
    foreach (lane_errors[i]) harness.add_errors(lane_errors[i]);
    harness.finish("mismatches");
  end

endmodule
