// Running CRC-32C

module ndb_crc32c_step #(
    parameter  int DATA_W = 128,
    parameter  int STAGES = 1,
    parameter  bit FULL   = 1'b0,
    localparam int CountW = $clog2(DATA_W / 8 + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_start,
    input  logic              in_last,
    input  logic [DATA_W-1:0] in_data,
    input  logic [CountW-1:0] in_bytes,
    output logic              out_valid,
    output logic              out_last,
    output logic [      31:0] out_crc
);

  // Castagnoli polynomial, reflected, with inverted start and result
  ndb_crc_step #(
      .CRC_W  (32),
      .POLY   (32'h82F6_3B78),
      .REFLECT(1'b1),
      .INIT   (32'hFFFF_FFFF),
      .XOR_OUT(32'hFFFF_FFFF),
      .DATA_W (DATA_W),
      .STAGES (STAGES),
      .FULL   (FULL)
  ) u_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_start (in_start),
      .in_last  (in_last),
      .in_data  (in_data),
      .in_bytes (in_bytes),
      .out_valid(out_valid),
      .out_last (out_last),
      .out_crc  (out_crc)
  );

endmodule
