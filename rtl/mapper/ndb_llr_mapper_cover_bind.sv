// Cover point bind for the LLR mapper

bind ndb_llr_mapper ndb_llr_mapper_cover #(
    .NUM_DIES(NUM_DIES),
    .SLOTS   (Slots),
    .INDEX_W (StoreIndexW)
) u_llr_mapper_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_install(u_tables.commit_install),
    .commit_refused(u_tables.u_engine.commit_refused),
    .commit_wide   (u_tables.op_wide),
    .commit_nbr    (u_tables.op_nbr),
    .commit_table  (u_tables.u_engine.op_table_q),
    .fetch_take    (fetch_valid && fetch_ready),
    .fetch_wide    (slot_wide_q[fetch_ptr_q]),
    .fetch_table   (slot_table_q[fetch_ptr_q]),
    .slot_busy     (slot_busy_q),
    .slot_fetched  (slot_fetched_q),
    .slot_wide     (slot_wide_q),
    .slot_nbr      (slot_nbr_q),
    .slot_table    (slot_table_q),
    .pass_end      (rec_q[6].valid && rec_q[6].last),
    .pass_wide     (slot_wide_q[rec_q[6].slot]),
    .pass_nbr      (slot_nbr_q[rec_q[6].slot]),
    .pass_error    (slot_error_q[rec_q[6].slot]),
    .refit_install (u_tables.u_engine.refit_install),
    .refit_wide    (u_tables.op_wide),
    .refit_keep_any(u_tables.u_engine.refit_keep_q != '0),
    .refit_refused (u_tables.u_engine.refit_refused),
    .read_refused  (u_tables.u_engine.read_refused),
    .write_repair  (u_tables.u_engine.write_repair),
    .plane_error   (mapper_error_q),
    .fetch_error   (fetch_rsp_valid && fetch_error),
    .register_error(table_error)
);
