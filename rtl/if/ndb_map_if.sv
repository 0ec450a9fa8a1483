// Mapping pass command and completion
interface ndb_map_if;
  import ndb_pkg::*;

  logic                          cmd_valid;
  logic                          cmd_ready;
  job_id_t                       cmd_job;
  sense_count_e                  cmd_sense;
  // Neighbor table, indexed by class XOR parity above the bin
  logic                          cmd_nbr;
  pbuf_id_t     [MAX_PLANES-1:0] cmd_pbuf;
  logic         [     DIE_W-1:0] cmd_die;
  page_type_e                    cmd_page_type;
  cell_type_e                    cmd_cell;
  core_id_t                      cmd_core;
  bank_id_t                      cmd_bank;

  logic                          done_valid;
  job_id_t                       done_job;
  core_id_t                      done_core;
  bank_id_t                      done_bank;
  logic                          done_dp_error;

  modport sched(
      output cmd_valid, cmd_job, cmd_sense, cmd_nbr, cmd_pbuf, cmd_die, cmd_page_type, cmd_cell, cmd_core,
      cmd_bank,
      input cmd_ready,
      input done_valid, done_job, done_core, done_bank, done_dp_error
  );
  modport mapper(
      input cmd_valid, cmd_job, cmd_sense, cmd_nbr, cmd_pbuf, cmd_die, cmd_page_type, cmd_cell, cmd_core,
      cmd_bank,
      output cmd_ready,
      output done_valid, done_job, done_core, done_bank, done_dp_error
  );
endinterface
