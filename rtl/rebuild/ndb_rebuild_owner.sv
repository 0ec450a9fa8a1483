// Rebuild buffer owner

module ndb_rebuild_owner
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_JOBS  = MAX_JOBS,
    parameter  int unsigned NUM_DIES  = MAX_DIES,
    localparam int unsigned FlightW   = $clog2(NUM_DIES + 1),
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Rebuilds waiting for the buffer
    input  logic                   start_valid,
    output logic                   start_ready,
    input  job_id_t                start_job,
    input  logic    [   DIE_W-1:0] start_die,
    input  logic    [STRIPE_W-1:0] start_stripe_mask,

    // Owner of the buffer
    output logic                   grant,
    output logic    [   DIE_W-1:0] grant_die,
    output logic    [STRIPE_W-1:0] grant_stripe_mask,
    output logic                   active,
    output logic                   held,
    output job_id_t                owner_job,
    output logic    [   DIE_W-1:0] owner_die,
    output logic    [STRIPE_W-1:0] owner_stripe_mask,

    // Release at the end or once the buffer is no longer read
    input logic    done_fire,
    input logic    done_ok,
    input logic    free_valid,
    input job_id_t free_job,

    // Member reads in flight
    input  logic               mrd_fire,
    input  logic               mres_valid,
    output logic [FlightW-1:0] in_flight,

    // Members combined into the buffer
    input  logic                 combine_valid,
    input  logic [DieIndexW-1:0] combine_die,
    output logic [ NUM_DIES-1:0] combined
);

  typedef enum logic [1:0] {
    OWN_IDLE,
    OWN_ACTIVE,
    OWN_HELD
  } own_state_e;

  typedef struct packed {
    job_id_t             job;
    logic [DIE_W-1:0]    die;
    logic [STRIPE_W-1:0] stripe_mask;
  } wait_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every job waits at most once, so the queue never fills past NUM_JOBS
  logic                                 wait_almost_full;
  logic        [$clog2(NUM_JOBS+1)-1:0] wait_count;
  /* verilator lint_on UNUSEDSIGNAL */

  own_state_e                           state_q;
  wait_entry_t                          new_entry;
  wait_entry_t                          wait_head;
  logic                                 wait_full;
  logic                                 wait_empty;
  logic                                 release_now;
  logic        [           FlightW-1:0] flight_q;
  logic        [          NUM_DIES-1:0] combined_q;
  job_id_t                              owner_job_q;
  logic        [             DIE_W-1:0] owner_die_q;
  logic        [          STRIPE_W-1:0] owner_stripe_q;

  // Queue the requests in the order they were accepted
  assign new_entry   = '{job: start_job, die: start_die, stripe_mask: start_stripe_mask};
  assign start_ready = rst_n && !wait_full;

  ndb_fifo #(
      .WIDTH($bits(wait_entry_t)),
      .DEPTH(NUM_JOBS)
  ) u_wait_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (start_valid && start_ready),
      .push_data  (new_entry),
      .full       (wait_full),
      .almost_full(wait_almost_full),
      .pop        (grant),
      .pop_data   (wait_head),
      .empty      (wait_empty),
      .count      (wait_count)
  );

  // Grant the oldest waiting job once the buffer is free
  assign grant = rst_n && (state_q == OWN_IDLE) && !wait_empty;
  assign release_now = ((state_q == OWN_ACTIVE) && done_fire && !done_ok)
                     || ((state_q == OWN_HELD) && free_valid && (free_job == owner_job_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= OWN_IDLE;
    end else if (grant) begin
      state_q <= OWN_ACTIVE;
    end else if (release_now) begin
      state_q <= OWN_IDLE;
    end else if ((state_q == OWN_ACTIVE) && done_fire) begin
      state_q <= OWN_HELD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_job_q    <= '0;
      owner_die_q    <= '0;
      owner_stripe_q <= '0;
    end else if (grant) begin
      owner_job_q    <= wait_head.job;
      owner_die_q    <= wait_head.die;
      owner_stripe_q <= wait_head.stripe_mask;
    end
  end

  // Count member reads between request and result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(mrd_fire) - FlightW'(mres_valid);
    end
  end

  // Start every rebuild with an empty member mask
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combined_q <= '0;
    end else if (grant) begin
      combined_q <= '0;
    end else if (combine_valid && (state_q == OWN_ACTIVE)) begin
      combined_q[combine_die] <= 1'b1;
    end
  end

  assign grant_die         = wait_head.die;
  assign grant_stripe_mask = wait_head.stripe_mask;
  assign active            = (state_q == OWN_ACTIVE);
  assign held              = (state_q == OWN_HELD);
  assign owner_job         = owner_job_q;
  assign owner_die         = owner_die_q;
  assign owner_stripe_mask = owner_stripe_q;
  assign in_flight         = flight_q;
  assign combined          = combined_q;

endmodule
