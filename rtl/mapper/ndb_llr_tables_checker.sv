// LLR table store checker

module ndb_llr_tables_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic               commit_push,
    input logic               commit_full,
    input logic               commit_room,
    input logic [COUNT_W-1:0] commit_count,
    input logic [COUNT_W-1:0] commits_early
);

  // Every commit finds a free place in the queue
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> !commit_full)
  else $error("ndb_llr_tables: commit pushed into a full queue");

  // Room is offered only with two places free
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_room |-> int'(commit_count) <= int'(DEPTH) - 2)
  else $error("ndb_llr_tables: commit room offered with %0d commits queued", commit_count);

  // The commits counted ahead of a refit are all in the queue
  assert property (@(posedge clk) disable iff (!rst_n) commits_early <= commit_count)
  else
    $error(
        "ndb_llr_tables: %0d commits ahead of the refit, %0d queued", commits_early, commit_count
    );

endmodule
