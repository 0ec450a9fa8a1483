// Cover point bind for the recovery sequencer

bind ndb_sequencer ndb_seq_cover #(
    .NUM_JOBS      (NUM_JOBS),
    .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
) u_seq_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .fire             (fire),
    .p3_event         (p3_event),
    .p3_ctrl          (p3_ctrl),
    .p3_ctrl_ok       (p3_ctrl_ok),
    .p3_desc_ok       (p3_desc_ok),
    .new_ctrl         (new_ctrl),
    .act              (act),
    .first_copy       (u_ladder.first_copy),
    .rb_owned         (rb_owned),
    .p3_soft4         (p3_soft4),
    .p3_cell          (p3_cell),
    .p3_page_type     (p3_desc.page_type),
    .accept           (accept),
    .accept_job       (alloc_job),
    .accept_soft4     (cfg.soft4_en),
    .accept_nbr_en    (cfg.nbr_en),
    .accept_last_row  (ndb_pkg::last_block_row(job_desc.row, cfg.block_log2)),
    .accept_die       (job_desc.die),
    .cell_types       (cfg.cell_type),
    .jobs_allocated   (u_tracker.allocated_q),
    .pbuf_busy        (u_grant.busy_q),
    .grant_waiting    (!u_grant.fifo_empty),
    .grant_head_sense (u_grant.head_sense),
    .grant_head_nbr   (u_grant.head_nbr),
    .grant_head_enough(u_grant.enough),
    .grant_younger    (u_grant.u_queue.count > 1),
    .credits          (u_grant.credits_q)
);
