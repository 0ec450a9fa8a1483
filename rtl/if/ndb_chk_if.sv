// Post-decode check command and verdict
interface ndb_chk_if;
  import ndb_pkg::*;

  logic                          cmd_valid;
  logic                          cmd_ready;
  job_id_t                       cmd_job;
  check_kind_e                   cmd_kind;
  data_source_e                  cmd_source;
  core_id_t                      cmd_core;
  bank_id_t                      cmd_bank;
  logic          [REF_TAG_W-1:0] cmd_ref_tag;
  logic          [APP_TAG_W-1:0] cmd_app_tag;
  logic          [APP_TAG_W-1:0] cmd_app_mask;
  member_t                       cmd_member;

  logic                          res_valid;
  logic                          res_ready;
  job_id_t                       res_job;
  check_result_e                 res_result;
  member_t                       res_member;

  modport seq(
      output cmd_valid, cmd_job, cmd_kind, cmd_source, cmd_core, cmd_bank, cmd_ref_tag, cmd_app_tag, cmd_app_mask, cmd_member,
      input cmd_ready,
      input res_valid, res_job, res_result, res_member,
      output res_ready
  );
  modport chk(
      input cmd_valid, cmd_job, cmd_kind, cmd_source, cmd_core, cmd_bank, cmd_ref_tag, cmd_app_tag, cmd_app_mask, cmd_member,
      output cmd_ready,
      output res_valid, res_job, res_result, res_member,
      input res_ready
  );
endinterface
