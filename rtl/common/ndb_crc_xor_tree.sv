// Pipelined CRC XOR matrix

module ndb_crc_xor_tree #(
    parameter int CRC_W = 32,
    parameter logic [CRC_W-1:0] POLY = 32'h82F6_3B78,
    parameter bit REFLECT = 1'b1,
    parameter int DATA_W = 256,
    parameter int STAGES = 1,
    parameter int SIDE_W = 1,
    parameter bit SIDE = 1'b1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Clock and reset are left unused when STAGES is zero
    input  logic              clk,
    input  logic              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              in_valid,
    input  logic [DATA_W-1:0] in_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // The side band is left unused when SIDE is clear
    input  logic [SIDE_W-1:0] in_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              out_valid,
    output logic [ CRC_W-1:0] out_crc,
    output logic [SIDE_W-1:0] out_side
);

  // POLY is in processing order, so it is the reflected polynomial when
  // REFLECT is set. Byte k is data[8k+7:8k], taken LSB first when REFLECT is
  // set and MSB first otherwise. The result is the CRC register after the
  // word from a zero start, with no final inversion.

  // Split the depth of the tree evenly over the register stages
  localparam int Levels = (STAGES > 0) ? STAGES : 1;
  localparam int TreeDepth = (DATA_W > 1) ? $clog2(DATA_W) : 1;
  localparam int StageDepth = (TreeDepth + Levels - 1) / Levels;
  localparam int Fanin = 1 << StageDepth;
  localparam int Chunks = (DATA_W + Fanin - 1) / Fanin;
  localparam int PadW = Chunks * Fanin;

  function automatic logic [CRC_W-1:0] zero_step(logic [CRC_W-1:0] state);
    if (REFLECT) return state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
    return state[CRC_W-1] ? ((state << 1) ^ POLY) : (state << 1);
  endfunction

  // Data bit taken in position i
  function automatic int data_bit(int i);
    if (REFLECT) return i;
    return i - (i % 8) + 7 - (i % 8);
  endfunction

  // Build row o of the matrix backwards: a one taken in position i leaves
  // POLY, then runs through the zeros that follow it
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of the row number are read
  function automatic logic [PadW-1:0] matrix_row(int o);
    logic [ PadW-1:0] row = '0;
    logic [CRC_W-1:0] column = POLY;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      row[data_bit(i)] = column[o];
      column = zero_step(column);
    end
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int level_count(int level);
    int count = Chunks;
    for (int l = 0; l < level; l++) count = (count + Fanin - 1) / Fanin;
    return count;
  endfunction

  logic [PadW-1:0] data_pad;

  assign data_pad = PadW'(in_data);

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int Count = level_count(l);
    logic [CRC_W-1:0] sum[Count];
    logic [CRC_W-1:0] sum_q[Count];
    logic valid;
    logic valid_q;
    /* verilator lint_off UNUSEDSIGNAL */
    // The side band of a level is not read when SIDE is clear
    logic [SIDE_W-1:0] side;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SIDE_W-1:0] side_q;

    // Reduce the data chunks, then the partial sums of the level above
    if (l == 0) begin : g_leaf
      for (genvar o = 0; o < CRC_W; o++) begin : g_bit
        localparam logic [PadW-1:0] Row = matrix_row(o);
        for (genvar g = 0; g < Count; g++) begin : g_chunk
          assign sum[g][o] = ^(data_pad[g*Fanin+:Fanin] & Row[g*Fanin+:Fanin]);
        end
      end
      assign valid = in_valid;
      assign side  = in_side;
    end else begin : g_node
      localparam int Below = level_count(l - 1);
      for (genvar g = 0; g < Count; g++) begin : g_group
        always_comb begin
          sum[g] = '0;
          for (int k = 0; k < Fanin; k++) begin
            if (g * Fanin + k < Below) sum[g] = sum[g] ^ g_level[l-1].sum_q[g*Fanin+k];
          end
        end
      end
      assign valid = g_level[l-1].valid_q;
      assign side  = g_level[l-1].side_q;
    end

    // Register the level, or pass it through when there are no stages
    if (STAGES > 0) begin : g_reg
      always_ff @(posedge clk) begin
        if (!rst_n) valid_q <= 1'b0;
        else valid_q <= valid;
      end

      always_ff @(posedge clk) begin
        sum_q <= sum;
      end

      if (SIDE) begin : g_side
        always_ff @(posedge clk) begin
          side_q <= side;
        end
      end else begin : g_no_side
        assign side_q = '0;
      end
    end else begin : g_wire
      assign valid_q = valid;
      assign sum_q   = sum;
      assign side_q  = side;
    end
  end

  assign out_valid = g_level[Levels-1].valid_q;
  assign out_crc   = g_level[Levels-1].sum_q[0];
  assign out_side  = g_level[Levels-1].side_q;

endmodule
