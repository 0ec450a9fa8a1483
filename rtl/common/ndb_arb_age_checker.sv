// Age-ordered arbiter checker

module ndb_arb_age_checker #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] grantable,
    input logic         strict,
    input logic         accept,
    input logic [N-1:0] grant
);

  // Grant at most one, and only a grantable requester
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ndb_arb_age: grant %b is not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~(req & grantable)) == '0)
  else $error("ndb_arb_age: grant %b outside the grantable requests", grant);

  // Out of strict order, some grantable request always wins
  assert property (@(posedge clk) disable iff (!rst_n)
      !strict && ((req & grantable) != '0) |-> (grant != '0))
  else $error("ndb_arb_age: grantable requests but no grant");

  // Accept only a grant
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (grant != '0))
  else $error("ndb_arb_age: accept without a grant");

endmodule

// Attach to every instance
bind ndb_arb_age ndb_arb_age_checker #(
    .N(N)
) u_arb_age_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .grantable(grantable),
    .strict   (strict),
    .accept   (accept),
    .grant    (grant)
);
