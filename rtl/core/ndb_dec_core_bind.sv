// Decoder core checker bind

bind ndb_dec_core ndb_dec_core_checker u_core_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (dec.start_valid[CORE_INDEX]),
    .start_ready    (dec.start_ready[CORE_INDEX]),
    .start          (start),
    .done_valid     (done_valid),
    .fifo_push      (fifo_push),
    .fifo_pop       (fifo_pop),
    .fifo_full      (fifo_full),
    .fifo_empty     (fifo_empty),
    .fifo_count     (fifo_count),
    .wr_issue       (wr_issue),
    .wr_phase_start (wr_phase_start),
    .wr_phase_active(wr_phase_active),
    .fin_valid      (fin_valid),
    .layers_ready   (layers_ready),
    .rd_layer_end   (rd_layer_end),
    .pending_hit    (pending_hit),
    .v2c_overrange  (v2c_overrange),
    .post_overrange (post_overrange),
    .llr_expected   (llr_expected),
    .llr_rsp_valid  (llr_rd.rsp_valid[CORE_INDEX]),
    .hd_valid       (hd_valid)
);
