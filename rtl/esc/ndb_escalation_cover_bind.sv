// Cover point bind for the escalation queue

bind ndb_escalation ndb_escalation_cover u_escalation_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (esc.req_valid),
    .req_ready    (esc.req_ready),
    .ring_full    (ring_full),
    .ring_error   (read_error),
    .history_error(hist_error_pulse_q),
    .pair_written (pair_written),
    .pair         (pair),
    .rounds       (rounds_q),
    .reason       (reason_q),
    .cell_type    (cell_q),
    .done_valid   (done_valid_q)
);
