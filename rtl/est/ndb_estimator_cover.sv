// Estimator cover points

module ndb_estimator_cover
  import ndb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          table_valid,
    input logic          table_ready,
    input sense_count_e  table_sense,
    input logic          done_valid,
    input logic          done_ready,
    input refit_status_e done_status,
    input sense_count_e  refit_sense
);

  // Sixteen-entry table of a four-level read handed to the mapper
  cov_refit_wide_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_valid && table_ready && (table_sense == SENSE_SOFT4));

  // Refit of a four-level read left undone for too few zeros or ones
  cov_refit_wide_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready && (done_status == REFIT_SKIPPED) && (refit_sense == SENSE_SOFT4));

endmodule
