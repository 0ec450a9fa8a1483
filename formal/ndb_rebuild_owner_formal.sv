// Rebuild buffer owner proof bench

module ndb_rebuild_owner_formal
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_JOBS  = 4,
    parameter  int unsigned NUM_DIES  = 4,
    localparam int unsigned FlightW   = $clog2(NUM_DIES + 1),
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_valid,
    input job_id_t                 start_job,
    input logic    [    DIE_W-1:0] start_die,
    input logic    [ STRIPE_W-1:0] start_stripe_mask,
    input logic                    done_fire,
    input logic                    done_ok,
    input logic                    free_valid,
    input job_id_t                 free_job,
    input logic                    mrd_fire,
    input logic                    mres_valid,
    input logic                    combine_valid,
    input logic    [DieIndexW-1:0] combine_die
);

  logic                   start_ready;
  logic                   grant;
  logic    [   DIE_W-1:0] grant_die;
  logic    [STRIPE_W-1:0] grant_stripe_mask;
  logic                   active;
  logic                   held;
  job_id_t                owner_job;
  logic    [   DIE_W-1:0] owner_die;
  logic    [STRIPE_W-1:0] owner_stripe_mask;
  logic    [ FlightW-1:0] in_flight;
  logic    [NUM_DIES-1:0] combined;

  logic    [NUM_JOBS-1:0] asked_q;
  logic    [ FlightW-1:0] sent_q;
  logic    [NUM_DIES-1:0] merged_q;
  logic                   granted_q;
  logic                   start_asked;
  logic                   start_owner;
  logic                   combine_merged;

  // The proof starts from an unknown state, so only this flag has an initial
  // value. It forces reset in the first cycle.
  logic                   first_q = 1'b1;

  ndb_rebuild_owner #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_owner (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start_job        (start_job),
      .start_die        (start_die),
      .start_stripe_mask(start_stripe_mask),
      .grant            (grant),
      .grant_die        (grant_die),
      .grant_stripe_mask(grant_stripe_mask),
      .active           (active),
      .held             (held),
      .owner_job        (owner_job),
      .owner_die        (owner_die),
      .owner_stripe_mask(owner_stripe_mask),
      .done_fire        (done_fire),
      .done_ok          (done_ok),
      .free_valid       (free_valid),
      .free_job         (free_job),
      .mrd_fire         (mrd_fire),
      .mres_valid       (mres_valid),
      .in_flight        (in_flight),
      .combine_valid    (combine_valid),
      .combine_die      (combine_die),
      .combined         (combined)
  );

  // Keep what the sequencer and the engine know
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (!rst_n) begin
      asked_q   <= '0;
      granted_q <= 1'b0;
      sent_q    <= '0;
      merged_q  <= '0;
    end else begin
      granted_q <= grant;
      sent_q    <= sent_q + FlightW'(mrd_fire) - FlightW'(mres_valid);
      for (int i = 0; i < NUM_JOBS; i++) begin
        if (granted_q && (owner_job == JOB_ID_W'(i))) asked_q[i] <= 1'b0;
        if (start_valid && start_ready && (start_job == JOB_ID_W'(i))) asked_q[i] <= 1'b1;
      end
      if (grant) begin
        merged_q <= '0;
      end else if (combine_valid && active) begin
        merged_q[combine_die] <= 1'b1;
      end
    end
  end

  always_comb begin
    start_asked = 1'b0;
    for (int i = 0; i < NUM_JOBS; i++) begin
      if (start_job == JOB_ID_W'(i)) start_asked = asked_q[i];
    end
  end

  assign start_owner    = (active || held) && (start_job == owner_job);
  assign combine_merged = merged_q[combine_die];

  // The engine and the sequencer are free inputs here, under these
  // assumptions:
  // - reset in the first cycle
  // - a job asks for the buffer only with a slot number of the build, and
  //   not while it waits or owns the buffer
  // - member reads are sent only during an active rebuild, and at most
  //   NUM_DIES are in flight
  // - a member result answers a read sent in an earlier cycle
  // - the end is reported only during an active rebuild, once every read
  //   has settled and none is being sent
  // - a member is combined at most once a rebuild, which the engine proof
  //   checks on the engine's own member table
  // Frees are left unconstrained, stray ones included.
  always_comb begin
    if (first_q) a_reset_first : assume (!rst_n);
    if (rst_n) begin
      if (start_valid) begin
        a_start_slot : assume (int'(start_job) < NUM_JOBS);
        a_start_once : assume (!start_asked && !start_owner);
      end
      if (mrd_fire) a_read_active : assume (active && (int'(sent_q) < NUM_DIES));
      if (mres_valid) a_result_sent : assume (sent_q != '0);
      if (done_fire) a_done_settled : assume (active && (sent_q == '0) && !mrd_fire);
      if (combine_valid && active) a_combine_once : assume (!combine_merged);
    end
  end

endmodule
