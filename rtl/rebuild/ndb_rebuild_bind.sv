// Rebuild checker binds

bind ndb_rebuild_owner ndb_rebuild_owner_checker #(
    .NUM_DIES(NUM_DIES)
) u_owner_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_q),
    .grant        (grant),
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

bind ndb_rebuild ndb_rebuild_checker #(
    .NUM_DIES(NUM_DIES)
) u_rebuild_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .held        (held),
    .owner_job   (owner_job),
    .members     (members_q),
    .flight      (flight_q),
    .combined    (combined),
    .ended       (ended_q),
    .start_ready (rb.start_ready),
    .mrd_valid   (rb.mrd_valid),
    .mrd_ready   (rb.mrd_ready),
    .mrd_job     (rb.mrd_job),
    .mrd_die     (rb.mrd_die),
    .mrd_sense   (rb.mrd_sense),
    .mres_valid  (rb.mres_valid),
    .mres_job    (rb.mres_job),
    .mres_die    (rb.mres_die),
    .rel_valid   (rb.rel_valid),
    .rel_ready   (rb.rel_ready),
    .rel_core    (rb.rel_core),
    .rel_bank    (rb.rel_bank),
    .done_valid  (rb.done_valid),
    .done_ready  (rb.done_ready),
    .done_job    (rb.done_job),
    .done_ok     (rb.done_ok),
    .done_sum    (rb.done_sum),
    .pass_push   (rb.mres_valid && rb.mres_pass),
    .pass_full   (pass_full),
    .hd_rsp_valid(hd.rsp_valid),
    .answer_valid(u_xor.answer_valid_q),
    .buf_rd_en   (buf_rd_en),
    .buf_rd_addr (buf_rd_addr),
    .buf_wr_en   (buf_wr_en),
    .buf_wr_addr (buf_wr_addr),
    .chk_take    (chk_rd.req_valid && chk_rd.req_ready),
    .out_take    (out_rd.req_valid && out_rd.req_ready),
    .xor_busy    (xor_busy)
);
