// Schedule walker checker bind

bind ndb_dec_sched_walk ndb_dec_sched_walk_checker u_walk_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .index          (index),
    .entry          (entry),
    .index_after    (index_after_q),
    .entry_following(entry_following)
);
