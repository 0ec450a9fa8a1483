// Read statistics estimator and LLR refit

module ndb_estimator
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = MAX_JOBS
) (
    input logic clk,
    input logic rst_n,

    ndb_est_if.est         est,
    ndb_pbuf_rd_if.reader  pbuf,
    ndb_hd_rd_if.reader    hd,
    ndb_refit_if.estimator refit,
    ndb_retry_if.est       retry,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ones-count margin is used here
    input  cfg_t    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output events_t events
);

  localparam int unsigned CrcStages = 2;
  localparam int unsigned Bins = NBR_TABLE_ENTRIES;

  typedef enum logic [2:0] {
    REFIT_IDLE = 3'd0,
    REFIT_READ = 3'd1,
    REFIT_LLR  = 3'd2,
    REFIT_SEND = 3'd3,
    REFIT_DONE = 3'd4
  } refit_state_e;

  // Refit command
  refit_state_e                          state_q;
  job_id_t                               job_q;
  logic          [            DIE_W-1:0] die_q;
  page_type_e                            page_type_q;
  cell_type_e                            cell_q;
  sense_count_e                          sense_q;
  logic                                  nbr_q;
  pbuf_id_t      [       MAX_PLANES-1:0] pbuf_q;
  core_id_t                              core_q;
  bank_id_t                              bank_q;
  logic          [       MAX_LEVELS-1:0] levels_q;
  logic          [       MAX_PLANES-1:0] planes_q;
  logic                                  wide_q;
  refit_status_e                         status_q;
  logic                                  accept;

  // Word reads
  word_addr_t                            issue_addr_q;
  word_addr_t                            checked_q;
  logic                                  issue_done;
  logic                                  hd_take;
  logic                                  pbuf_req_q;
  word_addr_t                            pbuf_addr_q;
  logic                                  hd_valid_q;
  logic          [        HD_WORD_W-1:0] hd_word_q;
  crc_t                                  hd_crc_q;
  logic                                  word_valid;
  logic                                  reads_drained;

  // Word checks
  crc_t          [         MAX_PLANES:0] stored_crc_q  [CrcStages];
  logic          [         MAX_PLANES:0] check_en_q    [CrcStages];
  logic          [         MAX_PLANES:0] crc_valid;
  crc_t          [         MAX_PLANES:0] crc_value;
  logic                                  mismatch;
  logic                                  error_q;
  logic                                  misaligned_q;
  logic                                  hd_wait_q;

  // Counts and the new table
  logic          [           ONES_W-1:0] zeros         [     Bins];
  logic          [           ONES_W-1:0] ones          [     Bins];
  logic                                  count_busy;
  logic                                  llr_start;
  logic                                  llr_done;
  logic                                  llr_skip;
  llr_t          [NBR_TABLE_ENTRIES-1:0] llr_entries;
  logic          [NBR_TABLE_ENTRIES-1:0] llr_keep;

  // Event pulses
  logic                                  applied_q;
  logic                                  skipped_q;
  logic                                  dp_error_q;

  // Statistics and choices
  ndb_est_stats #(
      .NUM_JOBS(NUM_JOBS)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd_valid       (est.upd_valid),
      .upd_event       (est.upd_event),
      .upd_job         (est.upd_job),
      .upd_kind        (est.upd_kind),
      .upd_retry       (est.upd_retry),
      .upd_offsets     (est.upd_offsets),
      .upd_ones        (est.upd_ones),
      .upd_synd        (est.upd_synd),
      .qry_job         (est.qry_job),
      .qry_next_valid  (est.qry_next_valid),
      .qry_next_retry  (est.qry_next_retry),
      .qry_next_offsets(est.qry_next_offsets),
      .qry_best_valid  (est.qry_best_valid),
      .qry_best_entry  (est.qry_best_entry),
      .qry_best_offsets(est.qry_best_offsets),
      .qry_best_synd   (est.qry_best_synd),
      .ones_margin     (cfg.ones_margin),
      .key_kind        (retry.key_kind),
      .keys            (retry.keys[RETRY_ENTRIES-1:1]),
      .rd_kind         (retry.rd_kind),
      .rd_entry        (retry.rd_entry),
      .rd_offsets      (retry.rd_offsets)
  );

  // Take one refit at a time
  assign est.refit_ready = (state_q == REFIT_IDLE) && rst_n;
  assign accept          = est.refit_valid && est.refit_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q       <= est.refit_job;
      die_q       <= est.refit_die;
      page_type_q <= est.refit_page_type;
      cell_q      <= est.refit_cell;
      sense_q     <= est.refit_sense;
      nbr_q       <= est.refit_nbr;
      pbuf_q      <= est.refit_pbuf;
      core_q      <= est.refit_core;
      bank_q      <= est.refit_bank;
      levels_q    <= MAX_LEVELS'(round_planes(est.refit_sense, 1'b0));
      planes_q    <= round_planes(est.refit_sense, est.refit_nbr);
      wide_q      <= (est.refit_sense == SENSE_SOFT4);
    end
  end

  // Request the information words of the bank, one a cycle while it takes them
  assign issue_done = (issue_addr_q == word_addr_t'(HD_WORDS));
  // Stop after a bad word, but keep a request that is waiting until it is taken
  assign hd.req_valid = (state_q == REFIT_READ) && !issue_done && (!error_q || hd_wait_q) && rst_n;
  assign hd.req_core = core_q;
  assign hd.req_bank = bank_q;
  assign hd.req_addr = issue_addr_q;
  assign hd.req_source = SRC_HD_BANK;
  assign hd_take = hd.req_valid && hd.req_ready;

  // Read the plane words a cycle later, so both arrive together
  always_ff @(posedge clk) begin
    if (!rst_n) pbuf_req_q <= 1'b0;
    else pbuf_req_q <= hd_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hd_wait_q <= 1'b0;
    else hd_wait_q <= hd.req_valid && !hd.req_ready;
  end

  always_ff @(posedge clk) begin
    pbuf_addr_q <= issue_addr_q;
  end

  assign pbuf.req_valid    = pbuf_req_q && rst_n;
  assign pbuf.req_level_en = planes_q;
  assign pbuf.req_pbuf     = pbuf_q;
  assign pbuf.req_addr     = pbuf_addr_q;

  // Delay the bank word to meet its plane words
  always_ff @(posedge clk) begin
    if (!rst_n) hd_valid_q <= 1'b0;
    else hd_valid_q <= hd.rsp_valid;
  end

  always_ff @(posedge clk) begin
    hd_word_q <= hd.rsp_data;
    hd_crc_q  <= hd.rsp_crc;
  end

  assign word_valid = hd_valid_q;

  // Check every word against its stored CRC
  ndb_crc32c_word #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_hd_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_data  (hd_word_q),
      .out_valid(crc_valid[MAX_PLANES]),
      .out_crc  (crc_value[MAX_PLANES])
  );

  for (genvar l = 0; l < MAX_PLANES; l++) begin : g_plane_crc
    ndb_crc32c_word #(
        .DATA_W(PLANE_WORD_W),
        .STAGES(CrcStages)
    ) u_crc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (word_valid && planes_q[l]),
        .in_data  (pbuf.rsp_data[l]),
        .out_valid(crc_valid[l]),
        .out_crc  (crc_value[l])
    );
  end

  always_ff @(posedge clk) begin
    stored_crc_q[0] <= {hd_crc_q, pbuf.rsp_crc};
    check_en_q[0]   <= {word_valid, planes_q & {MAX_PLANES{word_valid}}};
    for (int s = 1; s < CrcStages; s++) begin
      stored_crc_q[s] <= stored_crc_q[s-1];
      check_en_q[s]   <= check_en_q[s-1];
    end
  end

  // Take a plane word without its bank word, or the reverse, as a bad word
  always_ff @(posedge clk) begin
    if (!rst_n) misaligned_q <= 1'b0;
    else misaligned_q <= (hd_valid_q != pbuf.rsp_valid);
  end

  always_comb begin
    mismatch = misaligned_q;
    for (int l = 0; l <= MAX_PLANES; l++) begin
      if (crc_valid[l] && check_en_q[CrcStages-1][l] && (crc_value[l] != stored_crc_q[CrcStages-1][l])) begin
        mismatch = 1'b1;
      end
    end
  end

  // Count the bins against the decoded bits
  ndb_est_count u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (accept),
      .in_valid  (word_valid),
      .in_levels (levels_q),
      .in_nbr    (nbr_q),
      .in_wide   (wide_q),
      .in_planes (pbuf.rsp_data),
      .in_decoded(hd_word_q),
      .zeros     (zeros),
      .ones      (ones),
      .busy      (count_busy)
  );

  // Every requested word is checked and counted
  assign reads_drained = (issue_done || error_q) && !hd.req_valid && (checked_q == issue_addr_q) && !count_busy;

  assign llr_start = (state_q == REFIT_READ) && reads_drained && !error_q;

  ndb_est_llr u_llr (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (llr_start),
      .wide   (wide_q),
      .nbr    (nbr_q),
      .zeros  (zeros),
      .ones   (ones),
      .done   (llr_done),
      .skip   (llr_skip),
      .entries(llr_entries),
      .keep   (llr_keep)
  );

  // Refit steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= REFIT_IDLE;
      issue_addr_q <= '0;
      checked_q    <= '0;
      error_q      <= 1'b0;
      status_q     <= REFIT_APPLIED;
    end else begin
      case (state_q)
        REFIT_IDLE: begin
          if (accept) begin
            state_q      <= REFIT_READ;
            issue_addr_q <= '0;
            checked_q    <= '0;
            error_q      <= 1'b0;
          end
        end
        REFIT_READ: begin
          if (hd_take) issue_addr_q <= issue_addr_q + 1'b1;
          if (crc_valid[MAX_PLANES]) checked_q <= checked_q + 1'b1;
          if (mismatch) error_q <= 1'b1;
          if (reads_drained) begin
            if (error_q) begin
              state_q  <= REFIT_DONE;
              status_q <= REFIT_DP_ERROR;
            end else begin
              state_q <= REFIT_LLR;
            end
          end
        end
        REFIT_LLR: begin
          if (llr_done) begin
            if (llr_skip) begin
              state_q  <= REFIT_DONE;
              status_q <= REFIT_SKIPPED;
            end else begin
              state_q <= REFIT_SEND;
            end
          end
        end
        REFIT_SEND: begin
          if (refit.ready) begin
            state_q  <= REFIT_DONE;
            status_q <= refit.refused ? REFIT_DP_ERROR : REFIT_APPLIED;
          end
        end
        REFIT_DONE: begin
          if (est.done_ready) state_q <= REFIT_IDLE;
        end
        default: state_q <= REFIT_IDLE;
      endcase
    end
  end

  // Offer the table to the mapper
  assign refit.valid     = (state_q == REFIT_SEND) && rst_n;
  assign refit.die       = die_q;
  assign refit.page_type = page_type_q;
  assign refit.cell_type = cell_q;
  assign refit.sense     = sense_q;
  assign refit.nbr       = nbr_q;
  assign refit.entries   = llr_entries;
  assign refit.keep      = llr_keep;

  // Report the outcome
  assign est.done_valid  = (state_q == REFIT_DONE) && rst_n;
  assign est.done_job    = job_q;
  assign est.done_status = status_q;

  // Count applied and skipped refits and the first bad word of a refit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_q  <= 1'b0;
      skipped_q  <= 1'b0;
      dp_error_q <= 1'b0;
    end else begin
      applied_q  <= refit.valid && refit.ready && !refit.refused;
      skipped_q  <= (state_q == REFIT_LLR) && llr_done && llr_skip;
      dp_error_q <= (state_q == REFIT_READ) && mismatch && !error_q;
    end
  end

  always_comb begin
    events                            = '0;
    events.refit_applied              = applied_q;
    events.refit_skipped              = skipped_q;
    events.dp_error[DP_SRC_ESTIMATOR] = dp_error_q;
  end

endmodule
