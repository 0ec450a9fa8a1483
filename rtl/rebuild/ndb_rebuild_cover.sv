// Rebuild engine cover points

module ndb_rebuild_cover (
    input logic clk,
    input logic rst_n,
    input logic xor_finish,
    input logic bank_error,
    input logic buffer_error
);

  // Member pass ended by a word that failed its check
  cov_dp_error_rebuild_hd_bank :
  cover property (@(posedge clk) disable iff (!rst_n) xor_finish && bank_error && !buffer_error);

  cov_dp_error_rebuild_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) xor_finish && buffer_error);

endmodule
