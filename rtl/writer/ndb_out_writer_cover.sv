// Output writer cover points

module ndb_out_writer_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic       dp_error_event
);

  // Write responses with an error
  cov_axi_write_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && (m_axi_bresp == 2'b10));

  cov_axi_write_decode_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && (m_axi_bresp == 2'b11));

  // Bank word that failed the writer's own check
  cov_dp_error_out_writer :
  cover property (@(posedge clk) disable iff (!rst_n) dp_error_event);

endmodule
