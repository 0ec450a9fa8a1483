// Cover point bind for the escalation queue

bind ndb_escalation ndb_escalation_cover u_escalation_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (esc.req_valid),
    .ring_full    (ring_full),
    .ring_error   (read_error),
    .history_error(hist_error_pulse_q)
);
