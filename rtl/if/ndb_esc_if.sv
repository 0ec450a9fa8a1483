// Escalation request and report written
interface ndb_esc_if;
  import ndb_pkg::*;

  logic        req_valid;
  logic        req_ready;
  job_id_t     req_job;
  esc_reason_e req_reason;
  round_t      req_rounds;
  job_desc_t   req_desc;
  cell_type_e  req_cell;

  logic        done_valid;
  job_id_t     done_job;

  modport seq(
      output req_valid, req_job, req_reason, req_rounds, req_desc, req_cell,
      input req_ready, done_valid, done_job
  );
  modport esc(
      input req_valid, req_job, req_reason, req_rounds, req_desc, req_cell,
      output req_ready, done_valid, done_job
  );
endinterface
