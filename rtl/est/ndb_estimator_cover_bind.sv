// Cover point bind for the estimator

bind ndb_estimator ndb_estimator_cover u_estimator_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_valid(refit.valid),
    .table_ready(refit.ready),
    .table_sense(refit.sense),
    .table_nbr  (refit.nbr),
    .table_keep (refit.keep),
    .done_valid (est.done_valid),
    .done_ready (est.done_ready),
    .done_status(est.done_status),
    .refit_sense(sense_q),
    .refit_nbr  (nbr_q)
);

bind ndb_est_stats ndb_est_stats_cover u_stats_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_valid_q  (s2_valid_q),
    .s2_kind_q   (s2_kind_q),
    .s2_side_q   (s2_side_q),
    .s2_untried_q(s2_untried_q),
    .s2_below_q  (s2_below_q),
    .s2_above_q  (s2_above_q),
    .s2_pick     (s2_pick)
);
