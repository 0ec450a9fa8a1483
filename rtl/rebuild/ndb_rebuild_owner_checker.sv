// Rebuild buffer owner checker

module ndb_rebuild_owner_checker
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_DIES  = MAX_DIES,
    localparam int unsigned FlightW   = $clog2(NUM_DIES + 1),
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic    [          1:0] state,
    input logic                    grant,
    input job_id_t                 owner_job,
    input logic                    done_fire,
    input logic                    free_valid,
    input job_id_t                 free_job,
    input logic                    mrd_fire,
    input logic                    mres_valid,
    input logic    [  FlightW-1:0] in_flight,
    input logic                    combine_valid,
    input logic    [DieIndexW-1:0] combine_die,
    input logic    [ NUM_DIES-1:0] combined
);

  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Active = 2'd1;
  localparam logic [1:0] Held = 2'd2;

  logic owner_free;
  assign owner_free = free_valid && (free_job == owner_job);

  // Single-expression form, for the proof

  // One owner: the buffer is granted only while nobody holds it
  assert property (@(posedge clk) !rst_n || !grant || (state == Idle));

  assert property (@(posedge clk) !rst_n || (state != 2'd3));

  // The owner changes only through a grant or a release
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || $past(
      grant
  ) || (owner_job == $past(
      owner_job
  )));

  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || (state == $past(
      state
  )) || $past(
      grant
  ) || $past(
      done_fire
  ) || $past(
      owner_free
  ));

  // The member mask only grows during a rebuild, one member at a time
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || $past(
      grant
  ) || ((combined & $past(
      combined
  )) == $past(
      combined
  )));

  assert property (@(posedge clk)
      !rst_n || !combine_valid || (state != Active) || !combined[combine_die]);

  // In-flight count never underflows and starts every rebuild at zero
  assert property (@(posedge clk) !rst_n || !mres_valid || mrd_fire || (in_flight != '0));

  assert property (@(posedge clk) !rst_n || (int'(in_flight) <= NUM_DIES));

  assert property (@(posedge clk) !rst_n || !grant || (in_flight == '0));

  // Concurrent form

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> state == Idle)
  else $error("rebuild owner: grant while the buffer is owned");

  assert property (@(posedge clk) disable iff (!rst_n) !grant |=> $stable(owner_job))
  else $error("rebuild owner: owner changed without a grant");

  assert property (@(posedge clk) disable iff (!rst_n) state == Idle && !grant |=> state == Idle)
  else $error("rebuild owner: owned without a grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      state == Active && !done_fire |=> state == Active)
  else $error("rebuild owner: active rebuild left without its end");

  assert property (@(posedge clk) disable iff (!rst_n) state == Held && !owner_free |=> state == Held)
  else $error("rebuild owner: buffer released without a free of its owner");

  assert property (@(posedge clk) disable iff (!rst_n) !grant |=> (combined & $past(
      combined
  )) == $past(
      combined
  ))
  else $error("rebuild owner: member mask shrank during a rebuild");

  assert property (@(posedge clk) disable iff (!rst_n)
      combine_valid && state == Active |-> !combined[combine_die])
  else $error("rebuild owner: member %0d combined twice", combine_die);

  assert property (@(posedge clk) disable iff (!rst_n) mres_valid && !mrd_fire |-> in_flight != '0)
  else $error("rebuild owner: member result with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> in_flight == '0)
  else $error("rebuild owner: reads of the last owner still in flight at a grant");

endmodule
