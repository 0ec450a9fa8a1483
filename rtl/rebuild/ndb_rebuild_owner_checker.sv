// Rebuild buffer owner checker

module ndb_rebuild_owner_checker
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_JOBS  = MAX_JOBS,
    parameter  int unsigned NUM_DIES  = MAX_DIES,
    localparam int unsigned FlightW   = $clog2(NUM_DIES + 1),
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic    [          1:0] state,
    input logic                    start_valid,
    input logic                    start_ready,
    input job_id_t                 start_job,
    input logic                    grant,
    input job_id_t                 grant_job,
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

  // Number the waiting jobs modulo a power of two above NUM_JOBS, the most
  // that can wait. Keep a row for every job number, because a unit bench can
  // use numbers past the build's slots.
  localparam int unsigned TicketW = $clog2(NUM_JOBS + 1);
  localparam int unsigned JobSlots = 2 ** JOB_ID_W;

  logic                owner_free;
  logic                start_fire;
  logic [JobSlots-1:0] waiting_q;
  logic [ TicketW-1:0] ticket_q        [JobSlots];
  logic [ TicketW-1:0] issue_q;
  logic [ TicketW-1:0] serve_q;
  logic                granted_waiting;
  logic [NUM_DIES-1:0] added;
  logic [ TicketW-1:0] granted_ticket;

  assign owner_free = free_valid && (free_job == owner_job);
  assign start_fire = start_valid && start_ready;
  assign added = (combine_valid && (state == Active)) ? (NUM_DIES'(1) << combine_die) : '0;

  // Number the requests as they are taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      issue_q   <= '0;
      serve_q   <= '0;
    end else begin
      if (start_fire) issue_q <= issue_q + 1'b1;
      if (grant) serve_q <= serve_q + 1'b1;
      for (int i = 0; i < JobSlots; i++) begin
        if (grant && (grant_job == JOB_ID_W'(i))) waiting_q[i] <= 1'b0;
        if (start_fire && (start_job == JOB_ID_W'(i))) waiting_q[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < JobSlots; i++) begin
      if (start_fire && (start_job == JOB_ID_W'(i))) ticket_q[i] <= issue_q;
    end
  end

  // Look up the granted job
  always_comb begin
    granted_waiting = 1'b0;
    granted_ticket  = '0;
    for (int i = 0; i < JobSlots; i++) begin
      if (grant_job == JOB_ID_W'(i)) begin
        granted_waiting = waiting_q[i];
        granted_ticket  = ticket_q[i];
      end
    end
  end

  // Single-expression form, for the proof

  // One owner: the buffer is granted only while nobody holds it
  p_grant_when_free :
  assert property (@(posedge clk) !rst_n || !grant || (state == Idle));

  p_state_legal :
  assert property (@(posedge clk) !rst_n || (state != 2'd3));

  // Grants go to waiting jobs, oldest first, as soon as the buffer is free
  p_grant_waiting :
  assert property (@(posedge clk) !rst_n || !grant || granted_waiting);

  p_grant_in_order :
  assert property (@(posedge clk) !rst_n || !grant || !granted_waiting || (granted_ticket == serve_q));

  p_grant_at_once :
  assert property (@(posedge clk) !rst_n || (state != Idle) || grant || (waiting_q == '0));

  // The owner changes only through a grant or a release
  p_owner_by_grant :
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || $past(
      grant
  ) || (owner_job == $past(
      owner_job
  )));

  p_state_by_event :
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
  p_mask_grows :
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || $past(
      grant
  ) || ((combined & $past(
      combined
  )) == $past(
      combined
  )));

  p_mask_empty_at_grant :
  assert property (@(posedge clk) !rst_n || !$past(rst_n) || !$past(grant) || (combined == '0));

  p_mask_exact :
  assert property (@(posedge clk) !rst_n || !$past(
      rst_n
  ) || $past(
      grant
  ) || (combined == ($past(
      combined
  ) | $past(
      added
  ))));

  p_member_once :
  assert property (@(posedge clk)
      !rst_n || !combine_valid || (state != Active) || !combined[combine_die]);

  // In-flight count never underflows and starts every rebuild at zero
  p_flight_no_underflow :
  assert property (@(posedge clk) !rst_n || !mres_valid || mrd_fire || (in_flight != '0));

  p_flight_in_range :
  assert property (@(posedge clk) !rst_n || (int'(in_flight) <= NUM_DIES));

  p_flight_empty_at_grant :
  assert property (@(posedge clk) !rst_n || !grant || (in_flight == '0));

  // The proof front end takes only the forms above
`ifndef FORMAL

  // Concurrent form

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> state == Idle)
  else $error("rebuild owner: grant while the buffer is owned");

  assert property (@(posedge clk) disable iff (!rst_n) state != 2'd3)
  else $error("rebuild owner: state %0d is not a state", state);

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> granted_waiting)
  else $error("rebuild owner: job %0d granted without waiting", grant_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      grant && granted_waiting |-> granted_ticket == serve_q)
  else $error("rebuild owner: job %0d granted out of request order", grant_job);

  assert property (@(posedge clk) disable iff (!rst_n) state == Idle && waiting_q != '0 |-> grant)
  else $error("rebuild owner: free buffer not granted to a waiting job");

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

  assert property (@(posedge clk) disable iff (!rst_n) grant |=> combined == '0)
  else $error("rebuild owner: member mask not empty at the start of a rebuild");

  assert property (@(posedge clk) disable iff (!rst_n) !grant |=> combined == $past(
      combined | added
  ))
  else $error("rebuild owner: member mask %h differs from the members combined", combined);

  assert property (@(posedge clk) disable iff (!rst_n)
      combine_valid && state == Active |-> !combined[combine_die])
  else $error("rebuild owner: member %0d combined twice", combine_die);

  assert property (@(posedge clk) disable iff (!rst_n) mres_valid && !mrd_fire |-> in_flight != '0)
  else $error("rebuild owner: member result with no read in flight");

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> in_flight == '0)
  else $error("rebuild owner: reads of the last owner still in flight at a grant");

  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) <= NUM_DIES)
  else $error("rebuild owner: %0d member reads in flight", in_flight);

  // What the engine keeps for the owner
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_fire |-> state == Active && int'(in_flight) < NUM_DIES)
  else $error("rebuild owner: member read sent outside a rebuild or past the member count");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire |-> state == Active && in_flight == '0 && !mrd_fire)
  else $error("rebuild owner: end reported with member reads not settled");
`endif

endmodule
