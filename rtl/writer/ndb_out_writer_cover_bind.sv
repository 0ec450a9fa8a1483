// Cover point bind for the output writer

bind ndb_out_writer ndb_out_writer_cover u_out_writer_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bresp   (m_axi_bresp),
    .dp_error_event(dp_error_event)
);
