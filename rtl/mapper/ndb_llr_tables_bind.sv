// LLR table store checker bind

bind ndb_llr_tables ndb_llr_tables_checker #(
    .NUM_DIES     (NUM_DIES),
    .DEPTH        (CommitDepth),
    .COUNT_W      (CommitCountW),
    .INDEX_W      (StoreIndexW),
    .TABLE_INDEX_W(TableIndexW)
) u_llr_tables_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .commit_push     (commit_push),
    .commit_full     (commit_full),
    .commit_room     (commit_room_q),
    .commit_count    (commit_count),
    .commits_early   (commits_early_q),
    .tbl_req_valid   (tbl.req_valid),
    .tbl_req_cell    (tbl.req_cell),
    .tbl_req_wide    (tbl.req_wide),
    .tbl_req_table   (tbl.req_table),
    .tbl_commit_valid(tbl.commit_valid),
    .tbl_commit_cell (tbl.commit_cell),
    .tbl_commit_wide (tbl.commit_wide),
    .tbl_commit_table(tbl.commit_table),
    .commit_take     (commit_take),
    .commit_cell     (commit_head_cell),
    .commit_wide     (commit_head_wide),
    .refit_take      (refit_take),
    .refit_cell      (refit.cell_type),
    .refit_wide      (refit_wide),
    .commit_install  (commit_install),
    .refit_install   (refit_install),
    .op_table        (op_table_q)
);
