// Ingress checker bind

bind ndb_ingress ndb_ingress_checker #(
    .NUM_READ_CTX  (NUM_READ_CTX),
    .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
) u_ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sense_tvalid    (sense_tvalid),
    .sense_tready    (sense_tready),
    .open_valid      (ctx.open_valid),
    .open_ctx        (ctx.open_ctx),
    .open_sense      (ctx.open_sense),
    .open_pbuf       (ctx.open_pbuf),
    .close_valid     (ctx.close_valid),
    .close_ctx       (ctx.close_ctx),
    .evt_valid       (ctx.evt_valid),
    .evt_ctx         (ctx.evt_ctx),
    .evt_level       (ctx.evt_level),
    .evt_status      (ctx.evt_status),
    .evt_ones        (ctx.evt_ones),
    .evt_erased      (ctx.evt_erased),
    .map_req_valid   (map_rd.req_valid),
    .map_req_level_en(map_rd.req_level_en),
    .map_req_pbuf    (map_rd.req_pbuf),
    .map_rsp_valid   (map_rd.rsp_valid),
    .est_req_valid   (est_rd.req_valid),
    .est_req_level_en(est_rd.req_level_en),
    .est_req_pbuf    (est_rd.req_pbuf),
    .est_rsp_valid   (est_rd.rsp_valid),
    .wr_valid        (wr_valid),
    .wr_pbuf         (word_pbuf_q[1]),
    .wr_addr         (word_addr_q[1]),
    .first_valid     (accept_first),
    .first_pbuf      (rec1.pbuf),
    .end_valid       (rec4_valid_q && rec4_last_q),
    .end_pbuf        (rec4_pbuf_q)
);
