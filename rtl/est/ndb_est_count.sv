// Bin counts against the decoded bits

module ndb_est_count
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    clear,
    input logic                                    in_valid,
    input logic [MAX_LEVELS-1:0]                   in_levels,
    input logic                                    in_nbr,
    input logic                                    in_wide,
    input logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] in_planes,
    input logic [ HD_WORD_W-1:0]                   in_decoded,

    output logic [ONES_W-1:0] zeros[NBR_TABLE_ENTRIES],
    output logic [ONES_W-1:0] ones [NBR_TABLE_ENTRIES],
    output logic              busy
);

  localparam int unsigned Bins = NBR_TABLE_ENTRIES;
  localparam int unsigned IndexW = $clog2(Bins);
  localparam int unsigned CountW = $clog2(LANES + 1);

  logic [LANES-1:0] zero_mask[Bins];
  logic [LANES-1:0] one_mask[Bins];
  logic [CountW-1:0] zero_count[Bins];
  logic [CountW-1:0] one_count[Bins];
  logic [1:0] valid_q;

  // Sort every lane into its table index and decoded value
  always_comb begin
    for (int b = 0; b < Bins; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [IndexW-1:0] index;
        logic              flip;
        index = '0;
        for (int l = 0; l < BIN_W; l++) index[l] = in_levels[l] & in_planes[l][lane];
        // Class XOR parity goes above the bin, at 8 or 16
        flip = in_nbr & (in_planes[PLANE_NEIGHBOR][lane] ^ in_planes[PLANE_PARITY][lane]);
        if (in_wide) index[BIN_W] = flip;
        else index[BIN_W-1] = flip;
        zero_mask[b][lane] = (index == IndexW'(b)) && !in_decoded[lane];
        one_mask[b][lane]  = (index == IndexW'(b)) && in_decoded[lane];
      end
    end
  end

  // Count the lanes of each index
  for (genvar b = 0; b < Bins; b++) begin : g_bin
    ndb_est_popcount #(
        .WIDTH(LANES)
    ) u_zeros (
        .clk      (clk),
        .in_bits  (zero_mask[b]),
        .out_count(zero_count[b])
    );

    ndb_est_popcount #(
        .WIDTH(LANES)
    ) u_ones (
        .clk      (clk),
        .in_bits  (one_mask[b]),
        .out_count(one_count[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[0], in_valid};
  end

  assign busy = (valid_q != '0);

  // Accumulate over the words
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int b = 0; b < Bins; b++) begin
        zeros[b] <= '0;
        ones[b]  <= '0;
      end
    end else if (valid_q[1]) begin
      for (int b = 0; b < Bins; b++) begin
        zeros[b] <= zeros[b] + ONES_W'(zero_count[b]);
        ones[b]  <= ones[b] + ONES_W'(one_count[b]);
      end
    end
  end

endmodule
