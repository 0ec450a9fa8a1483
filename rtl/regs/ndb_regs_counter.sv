// Saturating event counter

module ndb_regs_counter #(
    parameter int WIDTH = 32,
    parameter int AMOUNT_W = 6
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [   WIDTH-1:0] value
);

  logic [   WIDTH-1:0] value_q;
  logic [AMOUNT_W-1:0] amount_q;
  logic [     WIDTH:0] sum;

  // Register the amount so the event fan-in and the add take a cycle each
  always_ff @(posedge clk) begin
    if (!rst_n || clear) amount_q <= '0;
    else amount_q <= amount;
  end

  // Add with carry out, then stick at all ones
  assign sum = {1'b0, value_q} + (WIDTH + 1)'(amount_q);

  // A clear wins over an event in the same cycle, which is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) value_q <= '0;
    else if (clear) value_q <= '0;
    else if (sum[WIDTH]) value_q <= '1;
    else value_q <= sum[WIDTH-1:0];
  end

  assign value = value_q;

endmodule
