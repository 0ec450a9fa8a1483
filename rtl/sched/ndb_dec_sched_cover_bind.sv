// Cover point bind for the decode scheduler

bind ndb_dec_sched ndb_dec_sched_cover #(
    .NUM_CORES(NUM_CORES)
) u_dec_sched_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .map_cmd_valid (map.cmd_valid),
    .map_cmd_ready (map.cmd_ready),
    .map_cmd_core  (map.cmd_core),
    .map_cmd_bank  (map.cmd_bank),
    .map_cmd_sense (map.cmd_sense),
    .start_valid   (dec.start_valid),
    .start_ready   (dec.start_ready),
    .start_llr_bank(dec.start_llr_bank),
    .start_cfg     (dec.start_cfg),
    .done_valid    (dec.done_valid),
    .done_result   (dec.done_result)
);
