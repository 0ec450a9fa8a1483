// Estimator job statistics and retry choices

module ndb_est_stats
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = MAX_JOBS
) (
    input logic clk,
    input logic rst_n,

    // Round statistics
    input logic                              upd_valid,
    input est_upd_e                          upd_event,
    input job_id_t                           upd_job,
    input page_kind_t                        upd_kind,
    input logic          [RETRY_INDEX_W-1:0] upd_retry,
    input read_offsets_t                     upd_offsets,
    input logic          [       ONES_W-1:0] upd_ones,
    input logic          [       SYND_W-1:0] upd_synd,

    // Choices of one job
    input  job_id_t                           qry_job,
    output logic                              qry_next_valid,
    output logic          [RETRY_INDEX_W-1:0] qry_next_retry,
    output read_offsets_t                     qry_next_offsets,
    output logic                              qry_best_valid,
    output logic          [RETRY_INDEX_W-1:0] qry_best_entry,
    output read_offsets_t                     qry_best_offsets,
    output logic          [       SYND_W-1:0] qry_best_synd,

    input logic [ONES_W-1:0] ones_margin,

    // Retry table reads
    output page_kind_t                        key_kind,
    input  retry_key_t    [RETRY_ENTRIES-1:1] keys,
    output page_kind_t                        rd_kind,
    output logic          [RETRY_INDEX_W-1:0] rd_entry,
    input  read_offsets_t                     rd_offsets
);

  localparam int unsigned HalfCells = CW_BITS / 2;
  localparam int unsigned SumW = ONES_W + 2;
  localparam int unsigned SweepW = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  typedef logic [RETRY_ENTRIES-1:0] entry_mask_t;

  // Entry 0 is the first hard read and never a retry, so the choice masks
  // leave it out rather than hold a constant bit
  typedef logic [RETRY_ENTRIES-1:1] retry_mask_t;
  typedef retry_key_t [RETRY_ENTRIES-1:1] key_row_t;

  // Which side of the last key the next read goes to
  typedef enum logic [1:0] {
    SIDE_ANY   = 2'd0,
    SIDE_BELOW = 2'd1,
    SIDE_ABOVE = 2'd2
  } side_e;

  // Job state
  entry_mask_t                       tried_q         [NUM_JOBS];
  page_kind_t                        kind_q          [NUM_JOBS];
  logic                              ones_valid_q    [NUM_JOBS];
  logic          [       ONES_W-1:0] ones_q          [NUM_JOBS];
  retry_key_t                        last_key_q      [NUM_JOBS];
  logic                              best_valid_q    [NUM_JOBS];
  logic          [RETRY_INDEX_W-1:0] best_entry_q    [NUM_JOBS];
  read_offsets_t                     best_offsets_q  [NUM_JOBS];
  logic          [       SYND_W-1:0] best_synd_q     [NUM_JOBS];
  logic                              next_valid_q    [NUM_JOBS];
  logic          [RETRY_INDEX_W-1:0] next_retry_q    [NUM_JOBS];
  read_offsets_t                     next_offsets_q  [NUM_JOBS];

  // Update
  logic                              upd_best_valid;
  logic          [       SYND_W-1:0] upd_best_synd;
  logic                              upd_better;
  logic                              upd_keyed;
  retry_key_t                        upd_key;

  // Job under evaluation
  logic                              changed_q;
  job_id_t                           changed_job_q;
  logic          [       SweepW-1:0] sweep_q;
  job_id_t                           eval_job;
  retry_mask_t                       eval_tried;
  page_kind_t                        eval_kind;
  logic                              eval_ones_valid;
  logic          [       ONES_W-1:0] eval_ones;
  retry_key_t                        eval_last;

  // Stage 1: keys of the job's kind
  logic                              s1_valid_q;
  job_id_t                           s1_job_q;
  page_kind_t                        s1_kind_q;
  retry_mask_t                       s1_untried_q;
  logic                              s1_ones_valid_q;
  logic          [       ONES_W-1:0] s1_ones_q;
  retry_key_t                        s1_last_q;
  key_row_t                          s1_keys_q;
  side_e                             s1_side;
  retry_mask_t                       s1_below;
  retry_mask_t                       s1_above;

  // Stage 2: side masks
  logic                              s2_valid_q;
  job_id_t                           s2_job_q;
  page_kind_t                        s2_kind_q;
  side_e                             s2_side_q;
  retry_mask_t                       s2_untried_q;
  retry_mask_t                       s2_below_q;
  retry_mask_t                       s2_above_q;
  retry_mask_t                       s2_pick_mask;
  logic          [RETRY_INDEX_W-1:0] s2_pick;

  // Stage 3: entry read
  logic                              s3_valid_q;
  job_id_t                           s3_job_q;
  page_kind_t                        s3_kind_q;
  logic                              s3_any_q;
  logic          [RETRY_INDEX_W-1:0] s3_pick_q;

  function automatic logic [RETRY_INDEX_W-1:0] first_set(input retry_mask_t mask);
    logic [RETRY_INDEX_W-1:0] index;
    index = '0;
    for (int i = RETRY_ENTRIES - 1; i >= 1; i--) begin
      if (mask[i]) index = RETRY_INDEX_W'(i);
    end
    return index;
  endfunction

  // Look up the updated job
  always_comb begin
    upd_best_valid = 1'b0;
    upd_best_synd  = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (upd_job == JOB_ID_W'(j)) begin
        upd_best_valid = best_valid_q[j];
        upd_best_synd  = best_synd_q[j];
      end
    end
  end

  assign upd_better = !upd_best_valid || (upd_synd < upd_best_synd);

  // Key the sent offsets as they arrive. They are not masked by kind here:
  // the sequencer sends 0 on every threshold that the page lacks.
  assign upd_keyed  = upd_valid && ((upd_event == EST_UPD_START) || (upd_event == EST_UPD_ONES));
  assign upd_key    = retry_key(upd_offsets);

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (upd_keyed && (upd_job == JOB_ID_W'(j))) last_key_q[j] <= upd_key;
    end
  end

  // Apply the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        tried_q[j]      <= '0;
        kind_q[j]       <= '0;
        ones_valid_q[j] <= 1'b0;
        best_valid_q[j] <= 1'b0;
      end
    end else if (upd_valid) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (upd_job == JOB_ID_W'(j)) begin
          case (upd_event)
            EST_UPD_START: begin
              tried_q[j]      <= entry_mask_t'(1);
              kind_q[j]       <= upd_kind;
              ones_valid_q[j] <= 1'b0;
              best_valid_q[j] <= 1'b0;
            end
            EST_UPD_ONES: ones_valid_q[j] <= 1'b1;
            EST_UPD_SYND: begin
              if (upd_better) best_valid_q[j] <= 1'b1;
            end
            default: tried_q[j][upd_retry] <= 1'b1;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (upd_job == JOB_ID_W'(j)) begin
          case (upd_event)
            EST_UPD_START: begin
              best_entry_q[j]   <= upd_retry;
              best_offsets_q[j] <= upd_offsets;
              best_synd_q[j]    <= '1;
            end
            EST_UPD_ONES: ones_q[j] <= upd_ones;
            EST_UPD_SYND: begin
              if (upd_better) begin
                best_entry_q[j]   <= upd_retry;
                best_offsets_q[j] <= upd_offsets;
                best_synd_q[j]    <= upd_synd;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Evaluate the job updated in the cycle before, otherwise the next job in
  // turn, so that a retry-table write reaches every job's choice without an
  // update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed_q <= 1'b0;
      sweep_q   <= '0;
    end else begin
      changed_q <= upd_valid && (upd_event != EST_UPD_SYND);
      if (!changed_q) sweep_q <= (sweep_q == SweepW'(NUM_JOBS - 1)) ? '0 : sweep_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    changed_job_q <= upd_job;
  end

  assign eval_job = changed_q ? changed_job_q : JOB_ID_W'(sweep_q);

  always_comb begin
    eval_tried      = '0;
    eval_kind       = '0;
    eval_ones_valid = 1'b0;
    eval_ones       = '0;
    eval_last       = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (eval_job == JOB_ID_W'(j)) begin
        eval_tried      = tried_q[j][RETRY_ENTRIES-1:1];
        eval_kind       = kind_q[j];
        eval_ones_valid = ones_valid_q[j];
        eval_ones       = ones_q[j];
        eval_last       = last_key_q[j];
      end
    end
  end

  // Take the job's state and the keys of its kind
  assign key_kind = eval_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    s1_job_q        <= eval_job;
    s1_kind_q       <= eval_kind;
    s1_untried_q    <= ~eval_tried;
    s1_ones_valid_q <= eval_ones_valid;
    s1_ones_q       <= eval_ones;
    s1_last_q       <= eval_last;
    s1_keys_q       <= keys;
  end

  // Compare against the half-plane window and the last key
  always_comb begin
    s1_side = SIDE_ANY;
    if (s1_ones_valid_q) begin
      if (SumW'(s1_ones_q) > SumW'(HalfCells) + SumW'(ones_margin)) s1_side = SIDE_BELOW;
      else if (SumW'(s1_ones_q) + SumW'(ones_margin) < SumW'(HalfCells)) s1_side = SIDE_ABOVE;
    end
    for (int e = 1; e < RETRY_ENTRIES; e++) begin
      s1_below[e] = s1_untried_q[e] && (s1_keys_q[e] < s1_last_q);
      s1_above[e] = s1_untried_q[e] && (s1_keys_q[e] > s1_last_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk) begin
    s2_job_q     <= s1_job_q;
    s2_kind_q    <= s1_kind_q;
    s2_side_q    <= s1_side;
    s2_untried_q <= s1_untried_q;
    s2_below_q   <= s1_below;
    s2_above_q   <= s1_above;
  end

  // Take the first entry of the side, or of the table when that side is empty
  always_comb begin
    case (s2_side_q)
      SIDE_BELOW: s2_pick_mask = s2_below_q;
      SIDE_ABOVE: s2_pick_mask = s2_above_q;
      default:    s2_pick_mask = s2_untried_q;
    endcase
    if (s2_pick_mask == '0) s2_pick_mask = s2_untried_q;
  end

  assign s2_pick = first_set(s2_pick_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) s3_valid_q <= 1'b0;
    else s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk) begin
    s3_job_q  <= s2_job_q;
    s3_kind_q <= s2_kind_q;
    s3_any_q  <= (s2_untried_q != '0);
    s3_pick_q <= s2_pick;
  end

  // Read the picked entry, whole, and store the choice
  assign rd_kind  = s3_kind_q;
  assign rd_entry = s3_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) next_valid_q[j] <= 1'b0;
    end else if (s3_valid_q) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (s3_job_q == JOB_ID_W'(j)) next_valid_q[j] <= s3_any_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (s3_job_q == JOB_ID_W'(j)) begin
          next_retry_q[j]   <= s3_pick_q;
          next_offsets_q[j] <= rd_offsets;
        end
      end
    end
  end

  // Answer the query from the stored state
  always_comb begin
    qry_next_valid   = 1'b0;
    qry_next_retry   = '0;
    qry_next_offsets = '0;
    qry_best_valid   = 1'b0;
    qry_best_entry   = '0;
    qry_best_offsets = '0;
    qry_best_synd    = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (qry_job == JOB_ID_W'(j)) begin
        qry_next_valid   = next_valid_q[j];
        qry_next_retry   = next_retry_q[j];
        qry_next_offsets = next_offsets_q[j];
        qry_best_valid   = best_valid_q[j];
        qry_best_entry   = best_entry_q[j];
        qry_best_offsets = best_offsets_q[j];
        qry_best_synd    = best_synd_q[j];
      end
    end
  end

endmodule
