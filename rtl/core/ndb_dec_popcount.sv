// Pipelined 256-lane popcount

module ndb_dec_popcount #(
    parameter  int LANES   = 256,
    parameter  int GROUP   = 16,
    localparam int COUNT_W = $clog2(LANES + 1),
    localparam int GroupW  = $clog2(GROUP + 1),
    localparam int Groups  = LANES / GROUP
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    input  logic [  LANES-1:0] in_bits,
    output logic               out_valid,
    output logic [COUNT_W-1:0] out_count
);

  logic [ GroupW-1:0] group_count   [Groups];
  logic [ GroupW-1:0] group_count_q [Groups];
  logic [COUNT_W-1:0] total;
  logic               group_valid_q;

  // Count each group of lanes
  for (genvar g = 0; g < Groups; g++) begin : g_group
    always_comb begin
      group_count[g] = '0;
      for (int i = 0; i < GROUP; i++) group_count[g] = group_count[g] + GroupW'(in_bits[g*GROUP+i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) group_valid_q <= 1'b0;
    else group_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    group_count_q <= group_count;
  end

  // Add the group counts
  always_comb begin
    total = '0;
    for (int g = 0; g < Groups; g++) total = total + COUNT_W'(group_count_q[g]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= group_valid_q;
  end

  always_ff @(posedge clk) begin
    out_count <= total;
  end

endmodule
