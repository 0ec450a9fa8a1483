// Fixed-point log2

module ndb_est_log2
  import ndb_pkg::*;
#(
    parameter  int unsigned INDEX_W = 5,
    localparam int unsigned ExpW    = $clog2(ONES_W),
    localparam int unsigned LogW    = ExpW + LOG2_FRAC_W
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [ ONES_W-1:0] in_value,
    input logic [INDEX_W-1:0] in_index,

    output logic               out_valid,
    output logic [   LogW-1:0] out_log,
    output logic [INDEX_W-1:0] out_index
);

  logic [           ExpW-1:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fraction bits below the leading one are kept
  logic [         ONES_W-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       lead_valid_q;
  logic [           ExpW-1:0] lead_q;
  logic [LOG2_TABLE_BITS-1:0] fraction_q;
  logic [        INDEX_W-1:0] lead_index_q;
  logic [    LOG2_FRAC_W-1:0] table_value;

  // Find the leading one, zero taken as one
  always_comb begin
    lead = '0;
    for (int i = 0; i < ONES_W; i++) begin
      if (in_value[i]) lead = ExpW'(i);
    end
  end

  // Move the leading one to the top, so the fraction bits sit below it
  assign aligned = in_value << (ExpW'(ONES_W - 1) - lead);

  always_ff @(posedge clk) begin
    if (!rst_n) lead_valid_q <= 1'b0;
    else lead_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    lead_q       <= lead;
    fraction_q   <= aligned[ONES_W-2-:LOG2_TABLE_BITS];
    lead_index_q <= in_index;
  end

  // Add the table fraction to the exponent
  ndb_est_log2_table u_table (
      .fraction(fraction_q),
      .value   (table_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= lead_valid_q;
  end

  always_ff @(posedge clk) begin
    out_log   <= {lead_q, table_value};
    out_index <= lead_index_q;
  end

endmodule
