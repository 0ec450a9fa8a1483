// Job history write and read ports
interface ndb_hist_if;
  import ndb_pkg::*;

  // Whole round record, written once when the round is settled
  logic                wr_valid;
  job_id_t             wr_job;
  round_t              wr_round;
  round_rec_t          wr_rec;

  logic                sum_valid;
  job_id_t             sum_job;
  rebuild_sum_t        sum_data;

  // Read a record, or the rebuild summary at round MAX_ROUNDS
  logic                rd_valid;
  job_id_t             rd_job;
  round_t              rd_round;

  logic                rsp_valid;
  logic [ROUND_REC_W-1:0] rsp_data;
  logic                rsp_error;

  modport seq(output wr_valid, wr_job, wr_round, wr_rec, sum_valid, sum_job, sum_data);
  modport reader(output rd_valid, rd_job, rd_round, input rsp_valid, rsp_data, rsp_error);
  modport store(
      input wr_valid, wr_job, wr_round, wr_rec, sum_valid, sum_job, sum_data,
      input rd_valid, rd_job, rd_round,
      output rsp_valid, rsp_data, rsp_error
  );
endinterface
