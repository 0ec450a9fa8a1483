// Recovery sequencer cover points
module ndb_seq_cover
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS       = 64,
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               fire,
    /* verilator lint_off UNUSEDSIGNAL */
    // Whole records are passed, and only a few of their fields are sampled
    input seq_event_t                         p3_event,
    input job_ctrl_t                          p3_ctrl,
    input logic                               p3_ctrl_ok,
    input logic                               p3_desc_ok,
    input job_ctrl_t                          new_ctrl,
    input seq_action_t                        act,
    input read_offsets_t                      first_copy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               rb_owned,
    input logic                               p3_soft4,
    input cell_type_e                         p3_cell,
    input page_type_e                         p3_page_type,
    input logic                               accept,
    input job_id_t                            accept_job,
    input logic                               accept_soft4,
    input logic                               accept_nbr_en,
    input logic                               accept_last_row,
    input logic          [         DIE_W-1:0] accept_die,
    input logic          [      MAX_DIES-1:0] cell_types,
    input logic          [      NUM_JOBS-1:0] jobs_allocated,
    input logic          [NUM_PLANE_BUFS-1:0] pbuf_busy,
    input logic                               grant_waiting,
    input sense_count_e                       grant_head_sense,
    input logic                               grant_head_nbr,
    input logic                               grant_head_enough,
    input logic                               grant_younger,
    input logic          [      CREDIT_W-1:0] credits
);

  localparam int unsigned SlotW = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  logic job_event;
  logic escalate;
  logic summary_written;
  logic decode_failed;
  logic ladder_done;
  logic [NUM_JOBS-1:0] depth4_q;
  logic [NUM_JOBS-1:0] nbr_en_q;
  logic [NUM_JOBS-1:0] last_row_q;
  logic nbr_skipped;
  logic accept_q;
  logic [DIE_W-1:0] accept_die_q;
  logic accept_cell_q;

  assign job_event = fire && !p3_event.member.valid;
  assign escalate = job_event && act.esc_push;
  assign summary_written = fire && act.sum_wr;

  // A decode that did not converge, or a converged codeword that failed its check
  assign decode_failed = ((p3_event.kind == EV_DEC) && !p3_event.result.dp_error
      && !p3_event.result.converged) || ((p3_event.kind == EV_CHECK) && !rb_owned
      && (p3_event.check != CHK_PASS) && (p3_event.check != CHK_DP_ERR));
  assign ladder_done = act.rb_push || (act.esc_push && (new_ctrl.reason == ESC_LADDER_DONE));

  // Deepest soft read and neighbor read setting of every slot, as sampled at acceptance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depth4_q   <= '0;
      nbr_en_q   <= '0;
      last_row_q <= '0;
    end else if (accept) begin
      depth4_q[SlotW'(accept_job)]   <= accept_soft4;
      nbr_en_q[SlotW'(accept_job)]   <= accept_nbr_en;
      last_row_q[SlotW'(accept_job)] <= accept_last_row;
    end
  end

  // Step 2 failed and the ladder went past step 3
  assign nbr_skipped = job_event && ((p3_ctrl.step == STEP_SOFT3) || (p3_ctrl.step == STEP_SOFT4))
      && decode_failed && ladder_done;

  // Cell type of the die as the job took it, to compare with the cycle after
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      accept_die_q  <= accept_die;
      accept_cell_q <= cell_types[accept_die];
    end
  end

  // Ladder steps
  cov_step_hard_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_HARD) && (p3_ctrl.retry == '0));

  cov_step_hard_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_HARD) && (p3_ctrl.retry != '0));

  cov_step_soft2_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_SOFT2));

  cov_step_soft3_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_SOFT3));

  cov_step_soft4_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_SOFT4));

  cov_step_nbr_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_NBR));

  cov_step_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) job_event && act.rb_push);

  cov_step_escalation :
  cover property (@(posedge clk) disable iff (!rst_n) escalate);

  // Retry entries: a hard retry away from entry 0 above threshold 0, and soft reads that take
  // the entry of an earlier round than the last hard one
  cov_hard_retry_upper_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_HARD) && (p3_ctrl.retry != '0)
      && (act.req_offsets[THRESHOLDS-1:1] != first_copy[THRESHOLDS-1:1]));

  cov_soft_best_earlier_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_push && (p3_ctrl.step == STEP_HARD) && (new_ctrl.step == STEP_SOFT2)
      && (new_ctrl.entry != p3_ctrl.entry));

  // Four-level reads
  cov_ladder_soft4_success :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.refit_push && (p3_ctrl.sense == SENSE_SOFT4));

  cov_ladder_soft4_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_ctrl.step == STEP_SOFT4) && decode_failed && ladder_done);

  cov_soft4_xfer_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind != EV_ACCEPT) && (p3_ctrl.step == STEP_SOFT4) && act.req_push);

  cov_soft4_round_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && p3_soft4 && (p3_ctrl.rounds == round_t'(MAX_ROUNDS - 1)));

  // Neighbor reads
  cov_nbr_skipped_last_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      nbr_skipped && nbr_en_q[SlotW'(p3_event.job)] && last_row_q[SlotW'(p3_event.job)]);

  cov_nbr_skipped_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      nbr_skipped && !nbr_en_q[SlotW'(p3_event.job)]);

  cov_nbr_erased_neighbor :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind == EV_ROUND) && p3_event.nbr && (p3_event.xfer == XFER_OK)
      && p3_event.nbr_erased);

  cov_nbr_xfer_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind != EV_ACCEPT) && (p3_ctrl.step == STEP_NBR) && act.req_push);

  cov_nbr_success_refit :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.refit_push && (p3_ctrl.step == STEP_NBR));

  cov_nbr_success_erased_neighbor :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind == EV_CHECK) && act.out_push && (p3_ctrl.step == STEP_NBR));

  cov_nbr_failed_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_ctrl.step == STEP_NBR) && decode_failed && act.rb_push);

  cov_nbr_failed_escalation :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_ctrl.step == STEP_NBR) && decode_failed && act.esc_push
      && (new_ctrl.reason == ESC_LADDER_DONE));

  cov_nbr_round_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && act.req_send && (p3_ctrl.step == STEP_NBR)
      && (p3_ctrl.rounds == round_t'(MAX_ROUNDS - 1)));

  cov_grant_six_plane_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_waiting && grant_head_nbr && (grant_head_sense == SENSE_SOFT4) && !grant_head_enough
      && grant_younger);

  cov_grant_four_plane_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_waiting && (grant_head_sense == SENSE_SOFT4) && !grant_head_enough && grant_younger);

  cov_member_soft4_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid && act.req_send && (p3_event.sense == SENSE_SOFT4));

  cov_soft4_depth_mixed :
  cover property (@(posedge clk) disable iff (!rst_n)
      ((jobs_allocated & depth4_q) != '0) && ((jobs_allocated & ~depth4_q) != '0));

  // Escalation reasons
  cov_esc_ladder_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_LADDER_DONE));

  cov_esc_host_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_HOST_WRITE_ERR));

  cov_esc_output_data_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_OUT_DP_ERR));

  cov_esc_rebuild_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_REBUILD_FAILED));

  cov_esc_descriptor_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_DESC_ERR));

  cov_esc_page_type :
  cover property (@(posedge clk) disable iff (!rst_n)
      escalate && (new_ctrl.reason == ESC_PAGE_TYPE));

  // QLC dies: a read of every page type, a retried transfer, a member read, and a cell type
  // written in the cycle that a job of the die was accepted
  for (genvar p = 0; p < QLC_PAGE_TYPES; p++) begin : g_qlc_page
    cov_qlc_read :
    cover property (@(posedge clk) disable iff (!rst_n)
        job_event && act.req_send && (p3_cell == CELL_QLC) && (p3_page_type == page_type_e'(p)));
  end

  cov_qlc_xfer_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_cell == CELL_QLC) && (p3_event.kind == EV_ROUND)
      && (p3_event.xfer != XFER_OK) && act.req_push);

  cov_qlc_member_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid && act.req_send && (p3_cell == CELL_QLC));

  cov_cell_type_write_at_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept_q && (cell_types[accept_die_q] != accept_cell_q));

  // Rebuild ends, the first as the rebuilt codeword goes to its check
  cov_rebuild_end_rebuilt :
  cover property (@(posedge clk) disable iff (!rst_n)
      fire && act.rb_sum_load && (p3_event.rb_sum.end_reason == RB_END_REBUILT));

  cov_rebuild_end_member_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_written && (act.sum_data.end_reason == RB_END_MEMBER_FAILED));

  cov_rebuild_end_buffer_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_written && (act.sum_data.end_reason == RB_END_BUFFER_ERROR));

  cov_rebuild_end_check_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_written && (act.sum_data.end_reason == RB_END_CHECK_FAILED));

  cov_rebuild_end_no_members :
  cover property (@(posedge clk) disable iff (!rst_n)
      summary_written && (act.sum_data.end_reason == RB_END_NO_MEMBERS));

  // Refit outcomes
  cov_refit_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind == EV_REFIT) && (p3_event.refit_status == REFIT_APPLIED));

  cov_refit_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind == EV_REFIT) && (p3_event.refit_status == REFIT_SKIPPED));

  // Data-path errors seen by the sequencer
  cov_dp_error_job_table :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (!p3_desc_ok || (!p3_ctrl_ok && (p3_event.kind != EV_ACCEPT))));

  cov_dp_error_hd_bank_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      fire && (p3_event.kind == EV_CHECK) && (p3_event.check == CHK_DP_ERR)
      && (p3_event.member.valid || !rb_owned));

  cov_dp_error_rebuild_buffer_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_event && (p3_event.kind == EV_CHECK) && (p3_event.check == CHK_DP_ERR) && rb_owned);

  // Full resources and credit exhaustion
  cov_job_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) &jobs_allocated);

  cov_plane_buffers_full :
  cover property (@(posedge clk) disable iff (!rst_n) &pbuf_busy);

  cov_read_credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) grant_waiting && (credits == '0));

endmodule
