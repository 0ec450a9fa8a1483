// Checker bind for the job tracker

bind ndb_job_tracker ndb_job_tracker_checker #(
    .NUM_JOBS(NUM_JOBS)
) u_job_tracker_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .alloc_job    (alloc_job),
    .release_valid(release_valid),
    .release_job  (release_job),
    .allocated    (allocated_q)
);
