// Rebuild buffer owner checker bind

bind ndb_rebuild_owner ndb_rebuild_owner_checker #(
    .NUM_JOBS(NUM_JOBS),
    .NUM_DIES(NUM_DIES)
) u_owner_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_q),
    .start_valid  (start_valid),
    .start_ready  (start_ready),
    .start_job    (start_job),
    .grant        (grant),
    .grant_job    (wait_head.job),
    .owner_job    (owner_job_q),
    .done_fire    (done_fire),
    .free_valid   (free_valid),
    .free_job     (free_job),
    .mrd_fire     (mrd_fire),
    .mres_valid   (mres_valid),
    .in_flight    (flight_q),
    .combine_valid(combine_valid),
    .combine_die  (combine_die),
    .combined     (combined_q)
);
