// Bin counts against the decoded bits

module ndb_est_count
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    clear,
    input logic                                    in_valid,
    input logic [MAX_LEVELS-1:0]                   in_levels,
    input logic [MAX_LEVELS-1:0][PLANE_WORD_W-1:0] in_planes,
    input logic [ HD_WORD_W-1:0]                   in_decoded,

    output logic [ONES_W-1:0] zeros[LLR_TABLE_ENTRIES],
    output logic [ONES_W-1:0] ones [LLR_TABLE_ENTRIES],
    output logic              busy
);

  localparam int unsigned Bins = LLR_TABLE_ENTRIES;
  localparam int unsigned CountW = $clog2(LANES + 1);

  logic [LANES-1:0] zero_mask[Bins];
  logic [LANES-1:0] one_mask[Bins];
  logic [CountW-1:0] zero_count[Bins];
  logic [CountW-1:0] one_count[Bins];
  logic [1:0] valid_q;

  // Sort every lane into its bin and decoded value
  always_comb begin
    for (int b = 0; b < Bins; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [BIN_W-1:0] bin;
        for (int l = 0; l < BIN_W; l++) bin[l] = in_levels[l] & in_planes[l][lane];
        zero_mask[b][lane] = (bin == BIN_W'(b)) && !in_decoded[lane];
        one_mask[b][lane]  = (bin == BIN_W'(b)) && in_decoded[lane];
      end
    end
  end

  // Count the lanes of each bin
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
