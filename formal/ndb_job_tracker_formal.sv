// Job tracker proof bench

module ndb_job_tracker_formal
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 4
) (
    input logic    clk,
    input logic    rst_n,
    input logic    job_valid,
    input logic    release_valid,
    input job_id_t release_job
);

  logic                   job_ready;
  job_id_t                alloc_job;
  logic    [NUM_JOBS-1:0] held_q;
  logic    [NUM_JOBS-1:0] release_onehot;
  logic                   release_held;

  // The proof starts from an unknown state, so only this flag has an initial
  // value. It forces reset in the first cycle.
  logic                   first_q = 1'b1;

  ndb_job_tracker #(
      .NUM_JOBS(NUM_JOBS)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .alloc_job    (alloc_job),
      .release_valid(release_valid),
      .release_job  (release_job)
  );

  // Keep the slots the requester holds
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < NUM_JOBS; i++) begin
        if (job_valid && job_ready && (alloc_job == JOB_ID_W'(i))) held_q[i] <= 1'b1;
        if (release_valid && (release_job == JOB_ID_W'(i))) held_q[i] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_JOBS; i++) release_onehot[i] = (release_job == JOB_ID_W'(i));
  end

  assign release_held = (held_q & release_onehot) != '0;

  // Assume a reset first and releases of held slots only
  always_comb begin
    if (first_q) a_reset_first : assume (!rst_n);
    if (rst_n && release_valid) a_release_held : assume (release_held);
  end

endmodule
