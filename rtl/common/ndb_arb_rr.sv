// Round-robin arbiter

module ndb_arb_rr #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         accept,
    output logic [N-1:0] grant
);

  // Requesters above the last winner come first
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req & mask_q;

  // Isolate the lowest set bit of each
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);

  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Move the priority past the accepted winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (accept && (grant != '0)) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
