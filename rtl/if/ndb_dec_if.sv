// Decode start and result, one set a core
interface ndb_dec_if #(
    parameter int unsigned NUM_CORES = ndb_pkg::MAX_CORES
);
  import ndb_pkg::*;

  logic        start_valid   [NUM_CORES];
  logic        start_ready   [NUM_CORES];
  bank_id_t    start_llr_bank[NUM_CORES];
  bank_id_t    start_hd_bank [NUM_CORES];
  dec_cfg_t    start_cfg     [NUM_CORES];
  job_id_t     start_job     [NUM_CORES];

  // Every LLR column has been read
  logic        llr_done      [NUM_CORES];

  logic        done_valid    [NUM_CORES];
  job_id_t     done_job      [NUM_CORES];
  dec_result_t done_result   [NUM_CORES];

  modport sched(
      output start_valid, start_llr_bank, start_hd_bank, start_cfg, start_job,
      input start_ready, llr_done, done_valid, done_job, done_result
  );
  modport core(
      input start_valid, start_llr_bank, start_hd_bank, start_cfg, start_job,
      output start_ready, llr_done, done_valid, done_job, done_result
  );
endinterface
