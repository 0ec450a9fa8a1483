// Estimator choice checker

module ndb_est_stats_checker
  import ndb_pkg::*;
#(
    parameter int unsigned CHOICE_SETTLE = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  upd_valid,
    input est_upd_e              upd_event,
    input job_id_t               upd_job,
    input logic     [ONES_W-1:0] ones_margin,

    input logic                           s1_valid_q,
    input page_kind_t                     s1_kind_q,
    input logic       [RETRY_ENTRIES-1:1] s1_untried_q,
    input logic                           s1_ones_valid_q,
    input logic       [       ONES_W-1:0] s1_ones_q,
    input retry_key_t                     s1_last_q,
    input retry_key_t [RETRY_ENTRIES-1:1] s1_keys_q,

    input logic                        s3_valid_q,
    input job_id_t                     s3_job_q,
    input logic                        s3_any_q,
    input logic    [RETRY_INDEX_W-1:0] s3_pick_q
);

  localparam int unsigned HalfCells = CW_BITS / 2;
  localparam int unsigned StoreDelay = 4;
  localparam int unsigned PipeDepth = 2;

  typedef logic [RETRY_ENTRIES-1:1] retry_mask_t;

  // A query sees the store one cycle after it
  if (StoreDelay + 1 > CHOICE_SETTLE) begin : g_settle
    $error(
        "ndb_est_stats_checker: choice settles %0d cycles after an update, past %0d",
        StoreDelay + 1,
        CHOICE_SETTLE
    );
  end

  retry_mask_t untried;
  retry_mask_t below;
  retry_mask_t above;
  logic        want_below;
  logic        want_above;
  retry_mask_t untried_q    [PipeDepth];
  retry_mask_t below_q      [PipeDepth];
  retry_mask_t above_q      [PipeDepth];
  logic        want_below_q [PipeDepth];
  logic        want_above_q [PipeDepth];
  logic        pick_untried;
  logic        pick_below;
  logic        pick_above;

  // Sort the untried entries against the last key
  always_comb begin
    untried = s1_untried_q;
    for (int e = 1; e < RETRY_ENTRIES; e++) begin
      below[e] = untried[e] && (int'(s1_keys_q[e]) < int'(s1_last_q));
      above[e] = untried[e] && (int'(s1_keys_q[e]) > int'(s1_last_q));
    end
    want_below = s1_ones_valid_q && (int'(s1_ones_q) > int'(HalfCells) + int'(ones_margin));
    want_above = s1_ones_valid_q && (int'(s1_ones_q) + int'(ones_margin) < int'(HalfCells));
  end

  // Carry them to the store
  always_ff @(posedge clk) begin
    untried_q[0]    <= untried;
    below_q[0]      <= below;
    above_q[0]      <= above;
    want_below_q[0] <= want_below;
    want_above_q[0] <= want_above;
    for (int s = 1; s < PipeDepth; s++) begin
      untried_q[s]    <= untried_q[s-1];
      below_q[s]      <= below_q[s-1];
      above_q[s]      <= above_q[s-1];
      want_below_q[s] <= want_below_q[s-1];
      want_above_q[s] <= want_above_q[s-1];
    end
  end

  assign pick_untried = (s3_pick_q != '0) && untried_q[PipeDepth-1][s3_pick_q];
  assign pick_below   = (s3_pick_q != '0) && below_q[PipeDepth-1][s3_pick_q];
  assign pick_above   = (s3_pick_q != '0) && above_q[PipeDepth-1][s3_pick_q];

  // An update reaches the store of its job in fixed time
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && (upd_event != EST_UPD_SYND) |-> ##StoreDelay s3_valid_q && (s3_job_q == $past(
      upd_job, StoreDelay
  )))
  else
    $error(
        "ndb_est_stats: update of job %0d not stored %0d cycles later",
        $past(
            upd_job, StoreDelay
        ),
        StoreDelay
    );

  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> $past(s1_valid_q, PipeDepth))
  else $error("ndb_est_stats: choice stored without its keys");

  // Keys are taken for a page kind that the table has
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> int'(s1_kind_q) < PAGE_KINDS)
  else $error("ndb_est_stats: keys of page kind %0d", s1_kind_q);

  // A stored choice is untried, and on its side unless the side is empty
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q |-> (s3_any_q == (untried_q[PipeDepth-1] != '0)) && (!s3_any_q || pick_untried))
  else $error("ndb_est_stats: job %0d offered entry %0d, tried or none", s3_job_q, s3_pick_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q && want_below_q[PipeDepth-1] && (below_q[PipeDepth-1] != '0) |-> pick_below)
  else
    $error("ndb_est_stats: job %0d offered entry %0d, not below the last key", s3_job_q, s3_pick_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q && want_above_q[PipeDepth-1] && (above_q[PipeDepth-1] != '0) |-> pick_above)
  else
    $error("ndb_est_stats: job %0d offered entry %0d, not above the last key", s3_job_q, s3_pick_q);

endmodule
