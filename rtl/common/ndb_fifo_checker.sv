// FIFO checker

module ndb_fifo_checker #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 16,
    parameter  int ALMOST_FULL = DEPTH,
    localparam int CountW      = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              full,
    input logic              almost_full,
    input logic              pop,
    input logic [ WIDTH-1:0] pop_data,
    input logic              empty,
    input logic [CountW-1:0] count
);

  // Handshake rules on both sides
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("ndb_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("ndb_fifo: pop while empty");

  // Occupancy and flags, on the sampled reset because the flags are gated by
  // the live one and would disagree with the count at the edge that ends reset
  // Skip the range check where the count width cannot exceed the depth
  if ((2 ** CountW) - 1 > DEPTH) begin : g_count_range
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(DEPTH))
    else $error("ndb_fifo: count %0d past depth", count);
  end

  assert property (@(posedge clk) rst_n |-> full == (count == CountW'(DEPTH)))
  else $error("ndb_fifo: full flag does not match count");

  assert property (@(posedge clk) rst_n |-> empty == (count == '0))
  else $error("ndb_fifo: empty flag does not match count");

  assert property (@(posedge clk) rst_n |-> almost_full == (count >= CountW'(ALMOST_FULL)))
  else $error("ndb_fifo: almost-full flag does not match count");

  // Count moves by the accepted push and pop
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CountW'($past(
      push && !full
  )) - CountW'($past(
      pop && !empty
  )))
  else $error("ndb_fifo: count moved by more than the accepted push and pop");

  // The head word holds until it is popped
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> $stable(pop_data))
  else $error("ndb_fifo: head word changed without a pop");

endmodule

// Attach to every instance
bind ndb_fifo ndb_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .ALMOST_FULL(ALMOST_FULL)
) u_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .full       (full),
    .almost_full(almost_full),
    .pop        (pop),
    .pop_data   (pop_data),
    .empty      (empty),
    .count      (count)
);
