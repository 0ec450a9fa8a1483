// LLR table store checker bind

bind ndb_llr_tables ndb_llr_tables_checker #(
    .DEPTH  (CommitDepth),
    .COUNT_W(CommitCountW)
) u_llr_tables_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_push  (commit_push),
    .commit_full  (commit_full),
    .commit_room  (commit_room_q),
    .commit_count (commit_count),
    .commits_early(commits_early_q)
);
