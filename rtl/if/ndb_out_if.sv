// Host write command and its outcome
interface ndb_out_if;
  import ndb_pkg::*;

  logic                           cmd_valid;
  logic                           cmd_ready;
  job_id_t                        cmd_job;
  logic         [ HOST_TAG_W-1:0] cmd_host_tag;
  logic         [HOST_ADDR_W-1:0] cmd_data_addr;
  logic         [HOST_ADDR_W-1:0] cmd_meta_addr;
  logic         [      LBA_W-1:0] cmd_lba;
  data_source_e                   cmd_source;
  core_id_t                       cmd_core;
  bank_id_t                       cmd_bank;
  logic                           cmd_erased;
  logic                           cmd_soft;
  sense_count_e                   cmd_sense;
  logic                           cmd_rebuilt;
  round_t                         cmd_rounds;
  logic         [     ITER_W-1:0] cmd_iterations;

  logic                           done_valid;
  logic                           done_ready;
  job_id_t                        done_job;
  out_status_e                    done_status;

  modport seq(
      output cmd_valid, cmd_job, cmd_host_tag, cmd_data_addr, cmd_meta_addr, cmd_lba, cmd_source, cmd_core,
      output cmd_bank, cmd_erased, cmd_soft, cmd_sense, cmd_rebuilt, cmd_rounds, cmd_iterations,
      input cmd_ready,
      input done_valid, done_job, done_status,
      output done_ready
  );
  modport writer(
      input cmd_valid, cmd_job, cmd_host_tag, cmd_data_addr, cmd_meta_addr, cmd_lba, cmd_source, cmd_core,
      input cmd_bank, cmd_erased, cmd_soft, cmd_sense, cmd_rebuilt, cmd_rounds, cmd_iterations,
      output cmd_ready,
      output done_valid, done_job, done_status,
      input done_ready
  );
endinterface
