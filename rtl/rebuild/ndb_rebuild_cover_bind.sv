// Cover point bind for the rebuild engine

bind ndb_rebuild ndb_rebuild_cover u_rebuild_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .xor_finish  (xor_finish),
    .bank_error  (xor_bank_error),
    .buffer_error(xor_buffer_error)
);
