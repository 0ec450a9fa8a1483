// Stripe rebuild between the sequencer and the rebuild engine
interface ndb_rb_if;
  import ndb_pkg::*;

  // Rebuild wanted, granted the buffer in request order
  logic                      start_valid;
  logic                      start_ready;
  job_id_t                   start_job;
  logic       [   DIE_W-1:0] start_die;
  logic       [STRIPE_W-1:0] start_stripe_mask;
  logic       [   DIE_W-1:0] start_parity_die;

  // Member read wanted by the engine
  logic                      mrd_valid;
  logic                      mrd_ready;
  job_id_t                   mrd_job;
  logic       [   DIE_W-1:0] mrd_die;
  sense_count_e              mrd_sense;

  // Member read settled, never refused
  logic                      mres_valid;
  job_id_t                   mres_job;
  logic       [   DIE_W-1:0] mres_die;
  logic                      mres_pass;
  core_id_t                  mres_core;
  bank_id_t                  mres_bank;

  // Hard-decision bank of a passed member handed back
  logic                      rel_valid;
  logic                      rel_ready;
  core_id_t                  rel_core;
  bank_id_t                  rel_bank;

  // Rebuild ended, every member read settled
  logic                      done_valid;
  logic                      done_ready;
  job_id_t                   done_job;
  logic                      done_ok;
  rebuild_sum_t              done_sum;

  // Owner no longer reads the buffer
  logic                      free_valid;
  job_id_t                   free_job;

  modport seq(
      output start_valid, start_job, start_die, start_stripe_mask, start_parity_die,
      input start_ready,
      input mrd_valid, mrd_job, mrd_die, mrd_sense,
      output mrd_ready,
      output mres_valid, mres_job, mres_die, mres_pass, mres_core, mres_bank,
      input rel_valid, rel_core, rel_bank,
      output rel_ready,
      input done_valid, done_job, done_ok, done_sum,
      output done_ready,
      output free_valid, free_job
  );
  modport rebuild(
      input start_valid, start_job, start_die, start_stripe_mask, start_parity_die,
      output start_ready,
      output mrd_valid, mrd_job, mrd_die, mrd_sense,
      input mrd_ready,
      input mres_valid, mres_job, mres_die, mres_pass, mres_core, mres_bank,
      output rel_valid, rel_core, rel_bank,
      input rel_ready,
      output done_valid, done_job, done_ok, done_sum,
      input done_ready,
      input free_valid, free_job
  );
endinterface
