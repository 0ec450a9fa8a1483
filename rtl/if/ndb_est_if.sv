// Estimator statistics, per-job choices and refit commands
interface ndb_est_if;
  import ndb_pkg::*;

  // Round statistics, at most one a cycle, never refused. The kind is read at
  // START, and the entry index and offsets are those that the round sent.
  logic                              upd_valid;
  est_upd_e                          upd_event;
  job_id_t                           upd_job;
  page_kind_t                        upd_kind;
  logic          [RETRY_INDEX_W-1:0] upd_retry;
  read_offsets_t                     upd_offsets;
  logic          [       ONES_W-1:0] upd_ones;
  logic          [       SYND_W-1:0] upd_synd;

  // Per-job choice, a function of qry_job and registered state. An update is
  // seen by a query in the next cycle, and the next offset is settled at most
  // eight cycles after a START, ONES or TRIED update of the job. The next
  // and best offsets are whole entries, copied from the table or the round.
  job_id_t                           qry_job;
  logic                              qry_next_valid;
  logic          [RETRY_INDEX_W-1:0] qry_next_retry;
  read_offsets_t                     qry_next_offsets;
  logic                              qry_best_valid;
  logic          [RETRY_INDEX_W-1:0] qry_best_entry;
  read_offsets_t                     qry_best_offsets;
  logic          [       SYND_W-1:0] qry_best_synd;

  // Refit of a soft success
  logic                              refit_valid;
  logic                              refit_ready;
  job_id_t                           refit_job;
  logic          [        DIE_W-1:0] refit_die;
  page_type_e                        refit_page_type;
  cell_type_e                        refit_cell;
  sense_count_e                      refit_sense;
  logic                              refit_nbr;
  pbuf_id_t      [   MAX_PLANES-1:0] refit_pbuf;
  core_id_t                          refit_core;
  bank_id_t                          refit_bank;

  logic                              done_valid;
  logic                              done_ready;
  job_id_t                           done_job;
  refit_status_e                     done_status;

  modport seq(
      output upd_valid, upd_event, upd_job, upd_kind, upd_retry, upd_offsets, upd_ones, upd_synd,
      output qry_job,
      input qry_next_valid, qry_next_retry, qry_next_offsets, qry_best_valid, qry_best_entry,
      qry_best_offsets, qry_best_synd,
      output refit_valid, refit_job, refit_die, refit_page_type, refit_cell, refit_sense, refit_nbr, refit_pbuf, refit_core, refit_bank,
      input refit_ready,
      input done_valid, done_job, done_status,
      output done_ready
  );
  modport est(
      input upd_valid, upd_event, upd_job, upd_kind, upd_retry, upd_offsets, upd_ones, upd_synd,
      input qry_job,
      output qry_next_valid, qry_next_retry, qry_next_offsets, qry_best_valid, qry_best_entry,
      qry_best_offsets, qry_best_synd,
      input refit_valid, refit_job, refit_die, refit_page_type, refit_cell, refit_sense, refit_nbr, refit_pbuf, refit_core, refit_bank,
      output refit_ready,
      output done_valid, done_job, done_status,
      input done_ready
  );
endinterface
