// Two-stage lane popcount

module ndb_est_popcount #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned GROUP   = 16,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input logic clk,

    input  logic [  WIDTH-1:0] in_bits,
    output logic [COUNT_W-1:0] out_count
);

  localparam int unsigned Groups = WIDTH / GROUP;
  localparam int unsigned GroupW = $clog2(GROUP + 1);

  logic [ GroupW-1:0] group_count  [Groups];
  logic [ GroupW-1:0] group_count_q[Groups];
  logic [COUNT_W-1:0] total;

  // Count each group
  for (genvar g = 0; g < Groups; g++) begin : g_group
    always_comb begin
      group_count[g] = '0;
      for (int i = 0; i < GROUP; i++) group_count[g] = group_count[g] + GroupW'(in_bits[g*GROUP+i]);
    end
  end

  always_ff @(posedge clk) begin
    group_count_q <= group_count;
  end

  // Add the groups
  always_comb begin
    total = '0;
    for (int g = 0; g < Groups; g++) total = total + COUNT_W'(group_count_q[g]);
  end

  always_ff @(posedge clk) begin
    out_count <= total;
  end

endmodule
