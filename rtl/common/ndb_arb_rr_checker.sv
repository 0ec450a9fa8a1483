// Round-robin arbiter checker

module ndb_arb_rr_checker #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         accept,
    input logic [N-1:0] grant
);

  // Grant at most one, and only a requester
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ndb_arb_rr: grant %b is not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("ndb_arb_rr: grant %b to a requester that is idle (%b)", grant, req);

  // Never leave a request waiting with nothing granted
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("ndb_arb_rr: requests %b but no grant", req);

  // Accept only a grant
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (grant != '0))
  else $error("ndb_arb_rr: accept without a grant");

endmodule

// Attach to every instance
bind ndb_arb_rr ndb_arb_rr_checker #(
    .N(N)
) u_arb_rr_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .req   (req),
    .accept(accept),
    .grant (grant)
);
