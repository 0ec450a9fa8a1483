// Schedule walker checker

module ndb_dec_sched_walk_checker
  import ndb_dec_core_pkg::*;
  import ndb_code_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic         [SCHED_W-1:0] index,
    input sched_entry_t               entry,
    input logic         [SCHED_W-1:0] index_after,
    input sched_entry_t               entry_following
);

  localparam int unsigned LastIndex = CODE_CIRCULANTS - 1;

  function automatic logic [SCHED_W-1:0] step(logic [SCHED_W-1:0] value);
    return (value == SCHED_W'(LastIndex)) ? '0 : value + 1'b1;
  endfunction

  // Index in the schedule
  assert property (@(posedge clk) disable iff (!rst_n) int'(index) <= int'(LastIndex))
  else $error("ndb_dec_sched_walk: index %0d past the schedule", index);

  // Entry and look-ahead against the table
  assert property (@(posedge clk) disable iff (!rst_n) entry == SCHEDULE[index])
  else $error("ndb_dec_sched_walk: entry at index %0d is not the schedule's", index);

  assert property (@(posedge clk) disable iff (!rst_n) entry_following == SCHEDULE[step(index)])
  else $error("ndb_dec_sched_walk: following entry at index %0d is not the schedule's", index);

  // Look-ahead two circulants on, which needs both advances to agree
  assert property (@(posedge clk) disable iff (!rst_n) index_after == step(step(index)))
  else $error("ndb_dec_sched_walk: look-ahead index %0d is not two past %0d", index_after, index);

endmodule
