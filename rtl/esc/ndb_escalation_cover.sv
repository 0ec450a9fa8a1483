// Escalation queue cover points

module ndb_escalation_cover (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic ring_full,
    input logic ring_error,
    input logic history_error
);

  // A job waits with its report while firmware has not drained the ring
  cov_esc_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && ring_full);

  // Data-path errors of the ring and of the history that fills it
  cov_dp_error_esc_ring :
  cover property (@(posedge clk) disable iff (!rst_n) ring_error);

  cov_dp_error_history :
  cover property (@(posedge clk) disable iff (!rst_n) history_error);

endmodule
