// CRC-32C of one word

module ndb_crc32c_word #(
    parameter int DATA_W = 256,
    parameter int STAGES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [DATA_W-1:0] in_data,
    output logic              out_valid,
    output logic [      31:0] out_crc
);

  localparam logic [31:0] Poly = 32'h82F6_3B78;
  localparam logic [31:0] Init = 32'hFFFF_FFFF;
  localparam logic [31:0] XorOut = 32'hFFFF_FFFF;

  // Add the part that the start value and the final inversion give
  function automatic logic [31:0] zero_word_crc();
    logic [31:0] state = Init;
    for (int i = 0; i < DATA_W; i++) state = state[0] ? ((state >> 1) ^ Poly) : (state >> 1);
    return state ^ XorOut;
  endfunction

  localparam logic [31:0] Offset = zero_word_crc();

  logic [31:0] tree_crc;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tree carries no side band here
  logic        tree_side;
  /* verilator lint_on UNUSEDSIGNAL */

  ndb_crc_xor_tree #(
      .CRC_W  (32),
      .POLY   (Poly),
      .REFLECT(1'b1),
      .DATA_W (DATA_W),
      .STAGES (STAGES),
      .SIDE_W (1),
      .SIDE   (1'b0)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_side  (1'b0),
      .out_valid(out_valid),
      .out_crc  (tree_crc),
      .out_side (tree_side)
  );

  assign out_crc = tree_crc ^ Offset;

endmodule
