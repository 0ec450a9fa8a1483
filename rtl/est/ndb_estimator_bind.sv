// Estimator checker bind

bind ndb_estimator ndb_estimator_checker #(
    .NUM_JOBS(NUM_JOBS)
) u_estimator_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .upd_valid        (est.upd_valid),
    .upd_event        (est.upd_event),
    .upd_job          (est.upd_job),
    .upd_kind         (est.upd_kind),
    .upd_offsets      (est.upd_offsets),
    .qry_next_valid   (est.qry_next_valid),
    .qry_next_retry   (est.qry_next_retry),
    .refit_valid      (est.refit_valid),
    .refit_ready      (est.refit_ready),
    .refit_job        (est.refit_job),
    .refit_cell       (est.refit_cell),
    .refit_sense      (est.refit_sense),
    .done_valid       (est.done_valid),
    .done_ready       (est.done_ready),
    .done_job         (est.done_job),
    .done_status      (est.done_status),
    .hd_req_valid     (hd.req_valid),
    .hd_req_ready     (hd.req_ready),
    .hd_req_addr      (hd.req_addr),
    .hd_rsp_valid     (hd.rsp_valid),
    .pbuf_req_valid   (pbuf.req_valid),
    .pbuf_req_level_en(pbuf.req_level_en[MAX_LEVELS-1:0]),
    .pbuf_req_addr    (pbuf.req_addr),
    .pbuf_rsp_valid   (pbuf.rsp_valid),
    .table_valid      (refit.valid),
    .table_ready      (refit.ready),
    .table_entries    (refit.entries[LLR_TABLE_ENTRIES-1:0]),
    .table_die        (refit.die),
    .table_page_type  (refit.page_type),
    .table_cell       (refit.cell_type),
    .table_sense      (refit.sense)
);

bind ndb_est_stats ndb_est_stats_checker u_stats_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .upd_valid      (upd_valid),
    .upd_event      (upd_event),
    .upd_job        (upd_job),
    .ones_margin    (ones_margin),
    .s1_valid_q     (s1_valid_q),
    .s1_kind_q      (s1_kind_q),
    .s1_untried_q   (s1_untried_q),
    .s1_ones_valid_q(s1_ones_valid_q),
    .s1_ones_q      (s1_ones_q),
    .s1_last_q      (s1_last_q),
    .s1_keys_q      (s1_keys_q),
    .s3_valid_q     (s3_valid_q),
    .s3_job_q       (s3_job_q),
    .s3_any_q       (s3_any_q),
    .s3_pick_q      (s3_pick_q)
);
