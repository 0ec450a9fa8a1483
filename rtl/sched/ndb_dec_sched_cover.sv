// Decode scheduler cover points

module ndb_dec_sched_cover
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = MAX_CORES
) (
    input logic clk,
    input logic rst_n,

    input logic         map_cmd_valid,
    input logic         map_cmd_ready,
    input core_id_t     map_cmd_core,
    input bank_id_t     map_cmd_bank,
    input sense_count_e map_cmd_sense,

    input logic        start_valid   [NUM_CORES],
    input logic        start_ready   [NUM_CORES],
    input bank_id_t    start_llr_bank[NUM_CORES],
    input dec_cfg_t    start_cfg     [NUM_CORES],
    input logic        done_valid    [NUM_CORES],
    input dec_result_t done_result   [NUM_CORES]
);

  localparam int unsigned Banks = BANKS_PER_CORE;

  typedef struct packed {
    cn_mode_e          mode;
    sense_count_e      sense;
    logic [ITER_W-1:0] cap;
  } start_rec_t;

  sense_count_e                 bank_sense_q          [NUM_CORES] [Banks];
  start_rec_t                   started_q             [NUM_CORES] [Banks];
  logic                         write_ptr_q           [NUM_CORES];
  logic                         read_ptr_q            [NUM_CORES];
  start_rec_t                   start_rec             [NUM_CORES];
  start_rec_t                   done_rec              [NUM_CORES];
  logic         [NUM_CORES-1:0] start_fire;
  logic         [NUM_CORES-1:0] result_valid;
  logic         [NUM_CORES-1:0] stop_early;
  logic         [NUM_CORES-1:0] stop_cap_converged;
  logic         [NUM_CORES-1:0] stop_cap_failed;
  logic         [NUM_CORES-1:0] llr_bank_error;
  logic         [NUM_CORES-1:0] start_soft2_offset;
  logic         [NUM_CORES-1:0] start_soft3_offset;
  logic         [NUM_CORES-1:0] start_soft2_corrected;
  logic         [NUM_CORES-1:0] start_soft3_corrected;
  logic         [NUM_CORES-1:0] start_soft4_offset;
  logic         [NUM_CORES-1:0] start_soft4_corrected;
  logic         [NUM_CORES-1:0] start_hard_offset;
  logic         [NUM_CORES-1:0] start_hard_corrected;

  // Track the sense count that each LLR bank was mapped with
  always_ff @(posedge clk) begin
    if (map_cmd_valid && map_cmd_ready) bank_sense_q[map_cmd_core][map_cmd_bank] <= map_cmd_sense;
  end

  // Keep each started decode's settings until its result, which come back in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        write_ptr_q[c] <= 1'b0;
        read_ptr_q[c]  <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (start_fire[c]) write_ptr_q[c] <= !write_ptr_q[c];
        if (done_valid[c]) read_ptr_q[c] <= !read_ptr_q[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (start_fire[c]) started_q[c][write_ptr_q[c]] <= start_rec[c];
    end
  end

  // Classify starts and results
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      start_fire[c] = start_valid[c] && start_ready[c];
      start_rec[c].mode = start_cfg[c].cn_mode;
      start_rec[c].sense = bank_sense_q[c][start_llr_bank[c]];
      start_rec[c].cap = start_cfg[c].iter_cap;
      done_rec[c] = started_q[c][read_ptr_q[c]];

      start_hard_offset[c] = start_fire[c] && (start_rec[c].mode == CN_OFFSET_MIN_SUM)
          && (start_rec[c].sense == SENSE_HARD);
      start_hard_corrected[c] = start_fire[c] && (start_rec[c].mode == CN_CORRECTED)
          && (start_rec[c].sense == SENSE_HARD);
      start_soft2_offset[c] = start_fire[c] && (start_rec[c].mode == CN_OFFSET_MIN_SUM)
          && (start_rec[c].sense == SENSE_SOFT2);
      start_soft2_corrected[c] = start_fire[c] && (start_rec[c].mode == CN_CORRECTED)
          && (start_rec[c].sense == SENSE_SOFT2);
      start_soft3_offset[c] = start_fire[c] && (start_rec[c].mode == CN_OFFSET_MIN_SUM)
          && (start_rec[c].sense == SENSE_SOFT3);
      start_soft3_corrected[c] = start_fire[c] && (start_rec[c].mode == CN_CORRECTED)
          && (start_rec[c].sense == SENSE_SOFT3);
      start_soft4_offset[c] = start_fire[c] && (start_rec[c].mode == CN_OFFSET_MIN_SUM)
          && (start_rec[c].sense == SENSE_SOFT4);
      start_soft4_corrected[c] = start_fire[c] && (start_rec[c].mode == CN_CORRECTED)
          && (start_rec[c].sense == SENSE_SOFT4);

      result_valid[c] = done_valid[c] && !done_result[c].dp_error;
      stop_early[c] = result_valid[c] && done_result[c].converged
          && (done_result[c].iterations < done_rec[c].cap);
      stop_cap_converged[c] = result_valid[c] && done_result[c].converged
          && (done_result[c].iterations == done_rec[c].cap);
      stop_cap_failed[c] = result_valid[c] && !done_result[c].converged
          && (done_result[c].iterations == done_rec[c].cap);
      llr_bank_error[c] = done_valid[c] && done_result[c].dp_error;
    end
  end

  // Check-node mode and input at the decode start
  cov_decode_hard_offset_min_sum :
  cover property (@(posedge clk) disable iff (!rst_n) |start_hard_offset);

  cov_decode_hard_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) |start_hard_corrected);

  cov_decode_soft2_offset_min_sum :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft2_offset);

  cov_decode_soft2_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft2_corrected);

  cov_decode_soft3_offset_min_sum :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft3_offset);

  cov_decode_soft3_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft3_corrected);

  cov_decode_soft4_offset_min_sum :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft4_offset);

  cov_decode_soft4_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) |start_soft4_corrected);

  // How a decode stops
  cov_decode_stop_early :
  cover property (@(posedge clk) disable iff (!rst_n) |stop_early);

  cov_decode_stop_cap_converged :
  cover property (@(posedge clk) disable iff (!rst_n) |stop_cap_converged);

  cov_decode_stop_cap_not_converged :
  cover property (@(posedge clk) disable iff (!rst_n) |stop_cap_failed);

  // LLR bank word that failed its check in the core
  cov_dp_error_llr_bank :
  cover property (@(posedge clk) disable iff (!rst_n) |llr_bank_error);

endmodule
