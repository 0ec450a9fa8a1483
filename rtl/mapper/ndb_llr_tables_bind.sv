// LLR table store checker bind

bind ndb_llr_tables ndb_llr_tables_checker #(
    .NUM_DIES(NUM_DIES),
    .DEPTH   (CommitDepth),
    .COUNT_W (CommitCountW),
    .INDEX_W (StoreIndexW)
) u_llr_tables_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_push   (commit_push),
    .commit_full   (commit_full),
    .commit_room   (commit_room_q),
    .commit_count  (commit_count),
    .commits_early (commits_early_q),
    .commit_take   (commit_take),
    .commit_cell   (commit_head_cell),
    .commit_wide   (commit_head_wide),
    .refit_take    (refit_take),
    .refit_cell    (refit.cell_type),
    .refit_wide    (refit_wide),
    .commit_install(commit_install),
    .refit_install (refit_install),
    .op_table      (op_table_q)
);
