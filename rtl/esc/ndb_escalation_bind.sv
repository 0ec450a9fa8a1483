// Checker binds for the escalation queue

bind ndb_escalation ndb_escalation_checker #(
    .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
) u_escalation_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       (esc.req_valid),
    .req_ready       (esc.req_ready),
    .req_reason      (esc.req_reason),
    .req_rounds      (esc.req_rounds),
    .req_cell        (esc.req_cell),
    .done_valid      (esc.done_valid),
    .ring_full       (ring_full),
    .tail            (tail_q),
    .used            (used),
    .hist_rd_valid   (hist.rd_valid),
    .hist_rd_round   (hist.rd_round),
    .hist_rsp_valid  (hist.rsp_valid),
    .rd_outstanding  (rd_outstanding_q),
    .window_req_valid(esc_rd.req_valid),
    .window_rsp_valid(esc_rd.rsp_valid),
    .pair_written    (pair_written),
    .pair            (pair),
    .pair_data       (pair_data),
    .rounds          (rounds_q),
    .window_req_word (esc_rd.req_word),
    .window_rsp_rdata(esc_rd.rsp_rdata)
);
