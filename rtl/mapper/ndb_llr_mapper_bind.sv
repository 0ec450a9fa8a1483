// LLR mapper checker bind

bind ndb_llr_mapper ndb_llr_mapper_checker #(
    .NUM_DIES(NUM_DIES),
    .SLOTS   (Slots),
    .INDEX_W (StoreIndexW)
) u_llr_mapper_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .cmd_valid        (map.cmd_valid),
    .cmd_ready        (map.cmd_ready),
    .cmd_sense        (map.cmd_sense),
    .cmd_die          (map.cmd_die),
    .cmd_page_type    (map.cmd_page_type),
    .cmd_cell         (map.cmd_cell),
    .load_slot        (load_ptr_q),
    .slot_table       (slot_table_q),
    .done_valid       (map.done_valid),
    .pbuf_req_valid   (pbuf.req_valid),
    .pbuf_req_level_en(pbuf.req_level_en[MAX_LEVELS-1:0]),
    .llr_wr_valid     (llr_wr.valid),
    .llr_wr_addr      (llr_wr.addr),
    .tbl_req_valid    (tbl.req_valid),
    .tbl_req_ready    (tbl.req_ready),
    .tbl_rsp_valid    (tbl.rsp_valid),
    .tbl_rsp_error    (tbl.rsp_error),
    .tbl_req_write    (tbl.req_write),
    .refit_valid      (refit.valid),
    .refit_ready      (refit.ready),
    .refit_die        (refit.die),
    .refit_page_type  (refit.page_type),
    .refit_cell       (refit.cell_type),
    .refit_sense      (refit.sense)
);
