// Post-decode checker assertion bind
bind ndb_checker ndb_checker_sva #(
    .PARITY_CHECKS(PARITY_CHECKS)
) u_checker_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (chk.cmd_valid),
    .cmd_ready   (chk.cmd_ready),
    .cmd_job     (chk.cmd_job),
    .cmd_kind    (chk.cmd_kind),
    .cmd_source  (chk.cmd_source),
    .cmd_core    (chk.cmd_core),
    .cmd_bank    (chk.cmd_bank),
    .cmd_ref_tag (chk.cmd_ref_tag),
    .cmd_app_tag (chk.cmd_app_tag),
    .cmd_app_mask(chk.cmd_app_mask),
    .res_valid   (chk.res_valid),
    .res_ready   (chk.res_ready),
    .res_job     (chk.res_job),
    .res_result  (chk.res_result),
    .req_valid   (hd_rd.req_valid),
    .req_ready   (hd_rd.req_ready),
    .req_core    (hd_rd.req_core),
    .req_bank    (hd_rd.req_bank),
    .req_addr    (hd_rd.req_addr),
    .rsp_valid   (hd_rd.rsp_valid),
    .sums_valid  (sums_valid),
    .ctx_empty   (ctx_empty)
);
