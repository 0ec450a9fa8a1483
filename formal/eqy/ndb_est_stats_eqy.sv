// Estimator statistics in both builds for equivalence checks

module ndb_est_stats_eqy
  import ndb_pkg::*;
#(
    parameter int unsigned SMALL_JOBS = 16
) (
    input logic clk,
    input logic rst_n,

    // Shared inputs
    input logic                              upd_valid,
    input est_upd_e                          upd_event,
    input job_id_t                           upd_job,
    input page_kind_t                        upd_kind,
    input logic          [RETRY_INDEX_W-1:0] upd_retry,
    input read_offsets_t                     upd_offsets,
    input logic          [       ONES_W-1:0] upd_ones,
    input logic          [       SYND_W-1:0] upd_synd,
    input job_id_t                           qry_job,
    input logic          [       ONES_W-1:0] ones_margin,
    input retry_key_t    [RETRY_ENTRIES-1:1] keys,
    input read_offsets_t                     rd_offsets,

    // Large build
    output logic                              large_next_valid,
    output logic          [RETRY_INDEX_W-1:0] large_next_retry,
    output read_offsets_t                     large_next_offsets,
    output logic                              large_best_valid,
    output logic          [RETRY_INDEX_W-1:0] large_best_entry,
    output read_offsets_t                     large_best_offsets,
    output logic          [       SYND_W-1:0] large_best_synd,
    output page_kind_t                        large_key_kind,
    output page_kind_t                        large_rd_kind,
    output logic          [RETRY_INDEX_W-1:0] large_rd_entry,

    // Small build
    output logic                              small_next_valid,
    output logic          [RETRY_INDEX_W-1:0] small_next_retry,
    output read_offsets_t                     small_next_offsets,
    output logic                              small_best_valid,
    output logic          [RETRY_INDEX_W-1:0] small_best_entry,
    output read_offsets_t                     small_best_offsets,
    output logic          [       SYND_W-1:0] small_best_synd,
    output page_kind_t                        small_key_kind,
    output page_kind_t                        small_rd_kind,
    output logic          [RETRY_INDEX_W-1:0] small_rd_entry
);

  localparam int unsigned SmallJobW = $clog2(SMALL_JOBS);

  // Keep the small build's job numbers inside its job table, as the sequencer does
  job_id_t small_upd_job;
  job_id_t small_qry_job;

  assign small_upd_job = job_id_t'(upd_job[SmallJobW-1:0]);
  assign small_qry_job = job_id_t'(qry_job[SmallJobW-1:0]);

  ndb_est_stats #(
      .NUM_JOBS(MAX_JOBS)
  ) u_large (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd_valid       (upd_valid),
      .upd_event       (upd_event),
      .upd_job         (upd_job),
      .upd_kind        (upd_kind),
      .upd_retry       (upd_retry),
      .upd_offsets     (upd_offsets),
      .upd_ones        (upd_ones),
      .upd_synd        (upd_synd),
      .qry_job         (qry_job),
      .qry_next_valid  (large_next_valid),
      .qry_next_retry  (large_next_retry),
      .qry_next_offsets(large_next_offsets),
      .qry_best_valid  (large_best_valid),
      .qry_best_entry  (large_best_entry),
      .qry_best_offsets(large_best_offsets),
      .qry_best_synd   (large_best_synd),
      .ones_margin     (ones_margin),
      .key_kind        (large_key_kind),
      .keys            (keys),
      .rd_kind         (large_rd_kind),
      .rd_entry        (large_rd_entry),
      .rd_offsets      (rd_offsets)
  );

  ndb_est_stats #(
      .NUM_JOBS(SMALL_JOBS)
  ) u_small (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd_valid       (upd_valid),
      .upd_event       (upd_event),
      .upd_job         (small_upd_job),
      .upd_kind        (upd_kind),
      .upd_retry       (upd_retry),
      .upd_offsets     (upd_offsets),
      .upd_ones        (upd_ones),
      .upd_synd        (upd_synd),
      .qry_job         (small_qry_job),
      .qry_next_valid  (small_next_valid),
      .qry_next_retry  (small_next_retry),
      .qry_next_offsets(small_next_offsets),
      .qry_best_valid  (small_best_valid),
      .qry_best_entry  (small_best_entry),
      .qry_best_offsets(small_best_offsets),
      .qry_best_synd   (small_best_synd),
      .ones_margin     (ones_margin),
      .key_kind        (small_key_kind),
      .keys            (keys),
      .rd_kind         (small_rd_kind),
      .rd_entry        (small_rd_entry),
      .rd_offsets      (rd_offsets)
  );

endmodule
