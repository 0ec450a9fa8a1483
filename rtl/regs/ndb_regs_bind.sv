// Checker binds for the register block

bind ndb_regs ndb_regs_checker #(
    .NUM_DIES(NUM_DIES)
) u_regs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .irq_status      (irq_status_q),
    .irq_enable      (irq_enable_q),
    .retry_count     (retry_count_q),
    .tbl_req_valid   (tbl.req_valid),
    .tbl_req_ready   (tbl.req_ready),
    .tbl_req_write   (tbl.req_write),
    .tbl_req_table   (tbl.req_table),
    .tbl_req_wide    (tbl.req_wide),
    .tbl_req_nbr     (tbl.req_nbr),
    .tbl_req_cell    (tbl.req_cell),
    .tbl_req_word    (tbl.req_word),
    .tbl_req_wdata   (tbl.req_wdata),
    .tbl_commit_valid(tbl.commit_valid),
    .tbl_commit_wide (tbl.commit_wide),
    .tbl_commit_nbr  (tbl.commit_nbr),
    .tbl_commit_cell (tbl.commit_cell),
    .tbl_commit_table(tbl.commit_table),
    .esc_req_valid   (esc_rd.req_valid),
    .cell_type       (cfg.cell_type),
    .nbr_en          (cfg.nbr_en),
    .block_log2      (cfg.block_log2)
);

bind ndb_regs_retry ndb_regs_retry_checker u_retry_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .offsets   (offsets),
    .keys      (keys),
    .kind      (kind),
    .rdata     (rdata),
    .key_kind  (retry.key_kind),
    .kind_keys (retry.keys),
    .rd_kind   (retry.rd_kind),
    .rd_entry  (retry.rd_entry),
    .rd_offsets(retry.rd_offsets),
    .first     (retry.first)
);
