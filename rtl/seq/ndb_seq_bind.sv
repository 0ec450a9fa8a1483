// Checker binds for the recovery sequencer

bind ndb_seq_read_grant ndb_seq_grant_checker #(
    .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
) u_grant_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (take),
    .head_owner(head_owner),
    .busy_q    (busy_q),
    .owner_q   (owner_q),
    .take_mask (take_mask),
    .free_mask (free_mask),
    .credits_q (credits_q)
);

bind ndb_seq_read_ctx ndb_seq_ctx_checker #(
    .NUM_READ_CTX(NUM_READ_CTX)
) u_ctx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .free         (free),
    .reserve_valid(reserve_valid),
    .reserve_ctx  (reserve_ctx),
    .open_valid   (open_valid),
    .open_ctx     (open_ctx),
    .cancel_valid (cancel_valid),
    .cancel_ctx   (cancel_ctx),
    .close_valid  (close_valid),
    .close_ctx    (close_ctx),
    .report_valid (report_valid),
    .report_ready (report_ready)
);

bind ndb_sequencer ndb_sequencer_checker #(
    .NUM_PLANE_BUFS(NUM_PLANE_BUFS),
    .NUM_DIES      (NUM_DIES)
) u_sequencer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_ready       (job_ready),
    .accept          (accept),
    .alloc_job       (alloc_job),
    .job_desc        (job_desc),
    .cfg             (cfg),
    .retry_first     (retry.first),
    .rd_req_valid    (rd_req_valid),
    .rd_req_page_type(rd_req_page_type),
    .rd_req_qlc      (rd_req_qlc),
    .rd_req_offsets  (rd_req_offsets),
    .rd_rsp_ready    (rd_rsp_ready),
    .src_valid       (src_valid),
    .src_ready       (src_ready),
    .fire            (fire),
    .p3_event        (p3_event),
    .p3_desc_ok      (p3_desc_ok),
    .p3_desc         (p3_desc),
    .p3_cell         (p3_cell),
    .p3_ctrl_ok      (p3_ctrl_ok),
    .p3_ctrl         (p3_ctrl),
    .p3_soft4        (p3_soft4),
    .new_ctrl        (new_ctrl),
    .act             (act),
    .bank_owned      (bank_owned),
    .est_next_retry  (est_answer_q.next_retry),
    .est_next_offsets(est_answer_q.next_offsets),
    .est_upd         (est.upd_valid),
    .est_kind        (est.upd_event),
    .est_job         (est.upd_job),
    .est_upd_kind    (est.upd_kind),
    .dec_req_valid   (dec.req_valid),
    .dec_req_job     (dec.req_job),
    .dec_req_cell    (dec.req_cell),
    .esc_req_valid   (esc.req_valid),
    .esc_req_job     (esc.req_job),
    .esc_req_reason  (esc.req_reason),
    .esc_req_cell    (esc.req_cell),
    .refit_valid     (est.refit_valid),
    .refit_ready     (est.refit_ready),
    .refit_job       (est.refit_job),
    .refit_cell      (est.refit_cell),
    .refit_sense     (est.refit_sense),
    .refit_pbuf      (est.refit_pbuf[MAX_LEVELS-1:0]),
    .pbuf_busy       (u_grant.busy_q),
    .pbuf_owner      (u_grant.owner_q),
    .mrd_valid       (rb.mrd_valid),
    .mrd_ready       (rb.mrd_ready),
    .mrd_job         (rb.mrd_job),
    .mrd_die         (rb.mrd_die),
    .mres_valid      (rb.mres_valid),
    .mres_job        (rb.mres_job),
    .mres_die        (rb.mres_die),
    .start_valid     (rb.start_valid),
    .start_ready     (rb.start_ready),
    .start_job       (rb.start_job),
    .free_valid      (rb.free_valid)
);
