// Estimator cover points

module ndb_estimator_cover
  import ndb_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  table_valid,
    input logic                                  table_ready,
    input sense_count_e                          table_sense,
    input logic                                  table_nbr,
    input logic          [NBR_TABLE_ENTRIES-1:0] table_keep,
    input logic                                  done_valid,
    input logic                                  done_ready,
    input refit_status_e                         done_status,
    input sense_count_e                          refit_sense,
    input logic                                  refit_nbr
);

  logic [NBR_TABLE_ENTRIES-1:0] half_mask;
  logic [NBR_TABLE_ENTRIES-1:0] upper_keep;
  logic                         half_kept;

  // Find a half of the neighbor table that is kept whole. The whole table
  // cannot be kept in an applied refit, because 32 indexes of at most 63
  // cells hold fewer cells than the two totals of 1,024 need.
  assign half_mask = (table_sense == SENSE_SOFT4) ? NBR_TABLE_ENTRIES'({NBR_SHORT_ENTRIES{1'b1}})
                                                  : NBR_TABLE_ENTRIES'({SHORT_TABLE_ENTRIES{1'b1}});
  assign upper_keep = (table_sense == SENSE_SOFT4) ? (table_keep >> NBR_SHORT_ENTRIES)
                                                   : (table_keep >> SHORT_TABLE_ENTRIES);
  assign half_kept = ((table_keep & half_mask) == half_mask) || ((upper_keep & half_mask) == half_mask);

  // Sixteen-entry table of a four-level read handed to the mapper
  cov_refit_wide_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_valid && table_ready && (table_sense == SENSE_SOFT4));

  // Refit of a four-level read left undone for too few zeros or ones
  cov_refit_wide_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready && (done_status == REFIT_SKIPPED) && (refit_sense == SENSE_SOFT4));

  // Neighbor table handed to the mapper
  cov_nbr_refit_applied :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && table_ready && table_nbr);

  // Neighbor refit left undone for too few zeros or ones
  cov_nbr_refit_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready && (done_status == REFIT_SKIPPED) && refit_nbr);

  // Neighbor table that keeps some of the active entries
  cov_nbr_keep_some :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_valid && table_ready && table_nbr && (table_keep != '0) && !half_kept);

  // Neighbor table that keeps every active entry of one half, as a page of
  // nearly one class does
  cov_nbr_keep_half :
  cover property (@(posedge clk) disable iff (!rst_n) table_valid && table_ready && table_nbr && half_kept);

endmodule
