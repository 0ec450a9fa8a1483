// Cover point bind for the LLR mapper

bind ndb_llr_mapper ndb_llr_mapper_cover #(
    .SLOTS(Slots)
) u_llr_mapper_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_take   (u_tables.commit_take),
    .commit_table  (u_tables.commit_head),
    .slot_busy     (slot_busy_q),
    .slot_fetched  (slot_fetched_q),
    .slot_table    (slot_table_q),
    .plane_error   (mapper_error_q),
    .fetch_error   (fetch_rsp_valid && u_tables.merged_bad_q),
    .register_error(table_error)
);
