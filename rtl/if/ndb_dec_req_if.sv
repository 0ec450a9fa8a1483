// Decode requests from the sequencer and their outcomes
interface ndb_dec_req_if;
  import ndb_pkg::*;

  logic                          req_valid;
  logic                          req_ready;
  job_id_t                       req_job;
  round_t                        req_round;
  sense_count_e                  req_sense;
  logic                          req_nbr;
  pbuf_id_t     [MAX_PLANES-1:0] req_pbuf;
  logic         [     DIE_W-1:0] req_die;
  page_type_e                    req_page_type;
  cell_type_e                    req_cell;
  member_t                       req_member;

  // Mapping pass finished: plane buffers no longer read by the mapper
  logic                          map_valid;
  logic                          map_ready;
  job_id_t                       map_job;
  logic                          map_dp_error;
  member_t                       map_member;

  // Decode finished: the hard-decision bank now belongs to the job
  logic                          dec_valid;
  logic                          dec_ready;
  job_id_t                       dec_job;
  core_id_t                      dec_core;
  bank_id_t                      dec_bank;
  dec_result_t                   dec_result;
  member_t                       dec_member;

  // Hard-decision bank handed back by its last reader
  logic                          rel_valid;
  core_id_t                      rel_core;
  bank_id_t                      rel_bank;

  modport seq(
      output req_valid, req_job, req_round, req_sense, req_nbr, req_pbuf, req_die, req_page_type, req_cell,
      req_member,
      input req_ready,
      input map_valid, map_job, map_dp_error, map_member,
      output map_ready,
      input dec_valid, dec_job, dec_core, dec_bank, dec_result, dec_member,
      output dec_ready,
      output rel_valid, rel_core, rel_bank
  );
  modport sched(
      input req_valid, req_job, req_round, req_sense, req_nbr, req_pbuf, req_die, req_page_type, req_cell,
      req_member,
      output req_ready,
      output map_valid, map_job, map_dp_error, map_member,
      input map_ready,
      output dec_valid, dec_job, dec_core, dec_bank, dec_result, dec_member,
      input dec_ready,
      input rel_valid, rel_core, rel_bank
  );
endinterface
