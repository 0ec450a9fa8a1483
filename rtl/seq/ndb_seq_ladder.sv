// Recovery ladder step logic
module ndb_seq_ladder
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
(
    input logic                              valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Payload fields that only the command builders read
    input seq_event_t                        ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input page_type_e                        page_type,
    input cell_type_e                        cell_type,
    input logic                              desc_ok,
    input job_ctrl_t                         ctrl,
    input logic                              ctrl_ok,
    input logic                              bank_owned,
    input logic                              rb_owned,
    input rebuild_sum_t                      rb_sum,
    input logic                              desc_rebuild_en,
    input logic                              soft4,
    input logic                              nbr,
    input logic          [        DIE_W-1:0] parity_die,
    input logic                              soft_en,
    input logic                              rebuild_en,
    input logic          [RETRY_INDEX_W-1:0] retry_count,
    input read_offsets_t [   PAGE_KINDS-1:0] first,
    input est_answer_t                       est,

    output job_ctrl_t   new_ctrl,
    output seq_action_t act
);

  phase_e                            expected;
  logic                              out_of_phase;
  logic                              table_bad;
  logic                              soft_round;
  logic                              nbr_round;
  logic                              refit_round;
  sense_count_e                      deepest;
  logic          [RETRY_INDEX_W-1:0] retry_limit;
  round_t                            hard_rounds;
  page_kind_t                        kind;
  read_offsets_t                     first_copy;
  logic          [       SYND_W-1:0] decode_synd;
  logic                              round_best;
  logic          [RETRY_INDEX_W-1:0] best_entry;
  read_offsets_t                     best_offsets;
  logic                              do_start;
  logic                              do_retry;
  logic                              do_next;
  logic                              do_leave_hard;
  logic                              do_neighbor;
  logic                              do_record;
  logic                              do_escalate;
  logic                              do_rebuild;
  esc_reason_e                       reason;
  rebuild_sum_t                      summary;

  // Phase that each event completes
  always_comb begin
    case (ev.kind)
      EV_REQ_SEND:   expected = PH_REQ_WAIT;
      EV_ROUND:      expected = PH_READ;
      EV_MAP:        expected = PH_MAP;
      EV_DEC:        expected = PH_DEC;
      EV_CHK_SEND:   expected = PH_CHK_WAIT;
      EV_CHECK:      expected = PH_CHK;
      EV_REFIT_SEND: expected = PH_REFIT_WAIT;
      EV_REFIT:      expected = PH_REFIT;
      EV_OUT_SEND:   expected = PH_OUT_WAIT;
      EV_OUT:        expected = PH_OUT;
      EV_ESC_SEND:   expected = PH_ESC_WAIT;
      EV_ESC_DONE:   expected = PH_ESC;
      EV_RB_DONE:    expected = PH_REBUILD;
      default:       expected = PH_NONE;
    endcase
  end

  // A control word that failed its check is rebuilt from the event kind
  assign out_of_phase = valid && !ev.member.valid && (ev.kind != EV_ACCEPT) && ctrl_ok
      && (ctrl.phase != expected);
  assign table_bad = !desc_ok || !ctrl_ok || ctrl.table_err;
  assign soft_round = (ctrl.sense != SENSE_HARD);
  assign nbr_round = (ctrl.step == STEP_NBR);
  assign deepest = soft4 ? SENSE_SOFT4 : SENSE_SOFT3;

  // A neighbor read of an erased neighbor row maps with the plain table and is not refitted
  assign refit_round = soft_round && !(nbr_round && ctrl.nbr_erased);
  assign retry_limit = (retry_count > RETRY_INDEX_W'(MAX_HARD_RETRIES)) ?
      RETRY_INDEX_W'(MAX_HARD_RETRIES) : retry_count;

  // Most rounds used before a new hard entry, one round kept for every soft
  // read and one for the neighbor read
  assign hard_rounds = round_t'(MAX_ROUNDS - 3) - round_t'(soft4) - round_t'(nbr);

  // Entry 0 of the job's page kind, the compare only bounding the select for synthesis
  assign kind = page_kind(cell_type, page_type);
  assign first_copy = (kind < page_kind_t'(PAGE_KINDS)) ? first[kind] : '0;

  // The estimator's best has not seen this event's decode yet, so compare with it here
  assign decode_synd = (ev.kind == EV_DEC) ? ev.result.synd_weight : '0;
  assign round_best = !est.best_valid || (decode_synd < est.best_synd);
  assign best_entry = round_best ? ctrl.entry : est.best_entry;
  assign best_offsets = round_best ? ctrl.offsets : est.best_offsets;

  always_comb begin
    new_ctrl      = ctrl;
    act           = '0;
    do_start      = 1'b0;
    do_retry      = 1'b0;
    do_next       = 1'b0;
    do_leave_hard = 1'b0;
    do_neighbor   = 1'b0;
    do_record     = 1'b0;
    do_escalate   = 1'b0;
    do_rebuild    = 1'b0;
    reason        = ESC_LADDER_DONE;
    summary       = (ev.kind == EV_RB_DONE) ? ev.rb_sum : rb_sum;

    // Member reads of a rebuild leave the job's control word alone
    if (valid && ev.member.valid) begin
      unique case (ev.kind)
        // A member's soft read goes out at the job's deepest sense count
        EV_MRD: begin
          act.req_push  = 1'b1;
          act.req_sense = (soft4 && (ev.sense == SENSE_SOFT3)) ? SENSE_SOFT4 : ev.sense;
        end

        EV_REQ_SEND: begin
          if (!desc_ok) begin
            act.req_cancel = 1'b1;
            act.mres       = 1'b1;
          end else begin
            act.req_send    = 1'b1;
            act.req_offsets = first_copy;
          end
        end

        EV_ROUND: begin
          if (ev.xfer != XFER_OK) act.mres = 1'b1;
          else act.dec_push = 1'b1;
        end

        EV_MAP: begin
          act.pbuf_release = 1'b1;
          act.mres         = ev.dp_error;
        end

        // A parity member passes on its syndrome, a data member goes to the checker
        EV_DEC: begin
          act.bank_take = 1'b1;
          if (!desc_ok || ev.result.dp_error || !ev.result.converged) begin
            act.bank_release = 1'b1;
            act.mres         = 1'b1;
          end else if (parity_die == ev.member.die) begin
            act.bank_give = 1'b1;
            act.mres      = 1'b1;
            act.mres_pass = 1'b1;
          end else begin
            act.chk_push = 1'b1;
          end
        end

        EV_CHK_SEND: act.chk_load = 1'b1;

        EV_CHECK: begin
          act.mres = 1'b1;
          if (ev.check == CHK_PASS) begin
            act.bank_give = 1'b1;
            act.mres_pass = 1'b1;
          end else begin
            act.bank_release  = 1'b1;
            act.miscorrection = (ev.check != CHK_DP_ERR);
          end
        end

        default: ;
      endcase
    end else if (valid && !out_of_phase) begin
      act.ctrl_we = 1'b1;
      unique case (ev.kind)
        EV_ACCEPT: begin
          new_ctrl         = '0;
          new_ctrl.step    = STEP_HARD;
          new_ctrl.offsets = first_copy;
          new_ctrl.sense   = SENSE_HARD;
          if (!desc_ok) begin
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (!page_legal(cell_type, page_type)) begin
            // A top page on a TLC die is never read, and the estimator never hears of it
            do_escalate = 1'b1;
            reason = ESC_PAGE_TYPE;
          end else begin
            act.est_upd     = 1'b1;
            act.est_kind    = EST_UPD_START;
            act.est_offsets = new_ctrl.offsets;
            do_start        = 1'b1;
          end
        end

        EV_REQ_SEND: begin
          if (table_bad) begin
            act.req_cancel = 1'b1;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else begin
            act.req_send = 1'b1;
            act.req_offsets = ctrl.offsets;
            new_ctrl.rounds = ctrl.rounds + 1'b1;
            new_ctrl.phase = PH_READ;
            new_ctrl.pbuf_held = 1'b1;
            new_ctrl.pbuf = ev.pbuf;
            // A new entry counts as tried once its first read goes out
            if (ctrl.tried_pending) begin
              new_ctrl.tried_pending = 1'b0;
              act.est_upd            = 1'b1;
              act.est_kind           = EST_UPD_TRIED;
              act.est_retry          = ctrl.entry;
              act.est_offsets        = ctrl.offsets;
            end
          end
        end

        EV_ROUND: begin
          new_ctrl.xfer = ev.xfer;
          new_ctrl.ones = ev.ones;
          new_ctrl.erased = ev.erased && (ev.xfer == XFER_OK);
          new_ctrl.nbr_erased = ev.nbr_erased;
          new_ctrl.nbr_zeros = ev.nbr_zeros;
          // The context has already returned the buffers of a failed round
          if (ev.xfer != XFER_OK) new_ctrl.pbuf_held = 1'b0;
          if (ev.hard_ok && !table_bad) begin
            act.est_upd     = 1'b1;
            act.est_kind    = EST_UPD_ONES;
            act.est_retry   = ctrl.entry;
            act.est_offsets = ctrl.offsets;
            act.est_ones    = ev.ones;
          end
          if (table_bad) begin
            do_record = 1'b1;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (ev.xfer != XFER_OK) begin
            do_record = 1'b1;
            do_retry  = 1'b1;
          end else if (ev.erased) begin
            act.pbuf_release = 1'b1;
            do_record = 1'b1;
            new_ctrl.phase = PH_OUT_WAIT;
            act.out_push = 1'b1;
          end else begin
            act.dec_push   = 1'b1;
            new_ctrl.phase = PH_MAP;
          end
        end

        EV_MAP: begin
          if (ev.dp_error) begin
            new_ctrl.xfer = XFER_DP_ERR;
            do_record = 1'b1;
            if (table_bad) begin
              new_ctrl.table_err = 1'b1;
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end else begin
              do_retry = 1'b1;
            end
          end else begin
            // A soft round keeps its planes for the refit
            act.pbuf_release = !soft_round;
            // A decode follows the pass, so a table error waits for its result
            new_ctrl.table_err = table_bad;
            new_ctrl.phase = PH_DEC;
          end
        end

        EV_DEC: begin
          act.bank_take = 1'b1;
          new_ctrl.iterations = ev.result.iterations;
          new_ctrl.synd_weight = ev.result.synd_weight;
          new_ctrl.converged = ev.result.converged && !ev.result.dp_error;
          if (ev.result.dp_error) new_ctrl.xfer = XFER_DP_ERR;
          if (!table_bad && !ev.result.dp_error) begin
            act.est_upd     = 1'b1;
            act.est_kind    = EST_UPD_SYND;
            act.est_retry   = ctrl.entry;
            act.est_offsets = ctrl.offsets;
            act.est_synd    = ev.result.converged ? '0 : ev.result.synd_weight;
          end
          if (table_bad) begin
            act.bank_release = 1'b1;
            do_record = 1'b1;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (ev.result.dp_error) begin
            act.bank_release = 1'b1;
            do_record = 1'b1;
            do_retry = 1'b1;
          end else if (ev.result.converged) begin
            new_ctrl.phase = PH_CHK_WAIT;
            act.chk_push   = 1'b1;
          end else begin
            act.bank_release = 1'b1;
            do_record = 1'b1;
            do_next = 1'b1;
          end
        end

        EV_CHK_SEND: begin
          if (table_bad) begin
            act.chk_cancel = 1'b1;
            act.bank_release = bank_owned;
            do_record = 1'b1;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else begin
            act.chk_load   = 1'b1;
            new_ctrl.phase = PH_CHK;
          end
        end

        // The rebuilt codeword is checked in the rebuild buffer and has no round record
        EV_CHECK: begin
          new_ctrl.check = ev.check;
          do_record = !rb_owned;
          if (rb_owned && table_bad) begin
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (rb_owned && (ev.check == CHK_PASS)) begin
            new_ctrl.phase = PH_OUT_WAIT;
            act.out_push   = 1'b1;
          end else if (rb_owned) begin
            act.miscorrection = (ev.check != CHK_DP_ERR);
            summary.end_reason = (ev.check == CHK_DP_ERR) ? RB_END_BUFFER_ERROR :
                RB_END_CHECK_FAILED;
            do_escalate = 1'b1;
            reason = ESC_REBUILD_FAILED;
          end else if (table_bad) begin
            act.bank_release = bank_owned;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (ev.check == CHK_PASS && refit_round) begin
            new_ctrl.phase = PH_REFIT_WAIT;
            act.refit_push = 1'b1;
          end else if (ev.check == CHK_PASS) begin
            // A round with an erased neighbor has no refit, so its planes go back now
            act.pbuf_release = nbr_round;
            new_ctrl.phase = PH_OUT_WAIT;
            act.out_push = 1'b1;
          end else if (ev.check == CHK_DP_ERR) begin
            // A data-path error is no verdict on the data, so retry the step
            act.bank_release = bank_owned;
            do_retry = 1'b1;
          end else begin
            act.miscorrection = 1'b1;
            act.bank_release = bank_owned;
            do_next = 1'b1;
          end
        end

        EV_REFIT_SEND: begin
          if (table_bad) begin
            act.refit_cancel = 1'b1;
            act.bank_release = bank_owned;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else begin
            act.refit_load = 1'b1;
            new_ctrl.phase = PH_REFIT;
          end
        end

        // The data was checked before the refit, so its status changes nothing
        EV_REFIT: begin
          act.pbuf_release = 1'b1;
          if (table_bad) begin
            act.bank_release = bank_owned;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else begin
            new_ctrl.phase = PH_OUT_WAIT;
            act.out_push   = 1'b1;
          end
        end

        EV_OUT_SEND: begin
          if (table_bad) begin
            act.out_cancel = 1'b1;
            act.bank_release = bank_owned;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else begin
            act.out_load   = 1'b1;
            new_ctrl.phase = PH_OUT;
          end
        end

        // The host write has run, so a table error no longer changes the outcome
        EV_OUT: begin
          act.bank_release = bank_owned;
          case (ev.out_status)
            OUT_OK: begin
              act.completed = 1'b1;
              act.slot_release = 1'b1;
              new_ctrl.phase = PH_NONE;
            end
            OUT_BUS_ERR: begin
              do_escalate = 1'b1;
              reason = ESC_HOST_WRITE_ERR;
            end
            default: begin
              do_escalate = 1'b1;
              reason = ESC_OUT_DP_ERR;
            end
          endcase
        end

        EV_ESC_SEND: begin
          act.esc_load = 1'b1;
          if (!ctrl_ok) new_ctrl.reason = ESC_DESC_ERR;
          new_ctrl.phase = PH_ESC;
        end

        EV_ESC_DONE: begin
          act.slot_release = 1'b1;
          new_ctrl.phase   = PH_NONE;
        end

        // Check the rebuilt codeword, or escalate with the engine's account
        EV_RB_DONE: begin
          if (table_bad) begin
            act.rb_free = ev.rb_ok;
            new_ctrl.table_err = 1'b1;
            do_escalate = 1'b1;
            reason = ESC_DESC_ERR;
          end else if (ev.rb_ok) begin
            act.rb_sum_load = 1'b1;
            new_ctrl.phase  = PH_CHK_WAIT;
            act.chk_push    = 1'b1;
          end else begin
            do_escalate = 1'b1;
            reason = ESC_REBUILD_FAILED;
          end
        end

        default: act.ctrl_we = 1'b0;
      endcase
    end

    // Record the settled round
    if (do_record) begin
      act.hist_wr              = 1'b1;
      act.hist_round           = new_ctrl.rounds - 1'b1;
      act.hist_rec             = '0;
      act.hist_rec.valid       = 1'b1;
      act.hist_rec.erased      = new_ctrl.erased;
      act.hist_rec.check       = new_ctrl.check;
      act.hist_rec.converged   = new_ctrl.converged;
      act.hist_rec.synd_weight = new_ctrl.synd_weight;
      act.hist_rec.iterations  = new_ctrl.iterations;
      act.hist_rec.ones        = new_ctrl.ones;
      act.hist_rec.xfer        = new_ctrl.xfer;
      act.hist_rec.sense       = new_ctrl.sense;
      act.hist_rec.entry       = new_ctrl.entry;
      act.hist_rec.offsets     = new_ctrl.offsets;
      act.hist_rec.nbr_round   = nbr_round;
      act.hist_rec.nbr_erased  = new_ctrl.nbr_erased;
      act.hist_rec.nbr_zeros   = new_ctrl.nbr_zeros;
    end

    // Every request on the own die counts, and a 13th is never sent
    if (do_retry) begin
      if (new_ctrl.rounds < round_t'(MAX_ROUNDS)) do_start = 1'b1;
      else do_escalate = 1'b1;
    end

    // Start a new entry only while the soft step keeps its rounds
    if (do_next) begin
      unique case (ctrl.step)
        STEP_HARD: begin
          act.next_used = (ctrl.retry < retry_limit) && (new_ctrl.rounds <= hard_rounds);
          if (act.next_used && est.next_valid) begin
            new_ctrl.retry         = ctrl.retry + 1'b1;
            new_ctrl.entry         = est.next_retry;
            new_ctrl.offsets       = est.next_offsets;
            new_ctrl.tried_pending = 1'b1;
            do_start               = 1'b1;
          end else begin
            do_leave_hard = 1'b1;
          end
        end
        STEP_SOFT2: begin
          if (new_ctrl.rounds < round_t'(MAX_ROUNDS)) begin
            new_ctrl.step  = STEP_SOFT3;
            new_ctrl.sense = SENSE_SOFT3;
            do_start       = 1'b1;
          end else begin
            do_escalate = 1'b1;
          end
        end
        STEP_SOFT3: begin
          if (soft4 && (new_ctrl.rounds < round_t'(MAX_ROUNDS))) begin
            new_ctrl.step  = STEP_SOFT4;
            new_ctrl.sense = SENSE_SOFT4;
            do_start       = 1'b1;
          end else begin
            do_neighbor = 1'b1;
          end
        end
        STEP_SOFT4: do_neighbor = 1'b1;
        default: do_escalate = 1'b1;
      endcase
    end

    // Neighbor read with step 2's copy of the best entry, when the job may run it
    if (do_neighbor) begin
      if (nbr && (new_ctrl.rounds < round_t'(MAX_ROUNDS))) begin
        new_ctrl.step  = STEP_NBR;
        new_ctrl.sense = deepest;
        do_start       = 1'b1;
      end else begin
        do_escalate = 1'b1;
      end
    end

    // Soft reads with the best entry when enabled and a round is left
    if (do_leave_hard) begin
      if (soft_en && (new_ctrl.rounds < round_t'(MAX_ROUNDS))) begin
        new_ctrl.step    = STEP_SOFT2;
        new_ctrl.sense   = SENSE_SOFT2;
        new_ctrl.entry   = best_entry;
        new_ctrl.offsets = best_offsets;
        do_start         = 1'b1;
      end else begin
        do_escalate = 1'b1;
      end
    end

    // Queue a read of the current copy
    if (do_start) begin
      new_ctrl.phase       = PH_REQ_WAIT;
      new_ctrl.xfer        = XFER_NONE;
      new_ctrl.ones        = '0;
      new_ctrl.erased      = 1'b0;
      new_ctrl.iterations  = '0;
      new_ctrl.synd_weight = '0;
      new_ctrl.converged   = 1'b0;
      new_ctrl.check       = CHK_NONE;
      new_ctrl.nbr_erased  = 1'b0;
      new_ctrl.nbr_zeros   = '0;
      act.req_push         = 1'b1;
      act.req_sense        = new_ctrl.sense;
      act.req_nbr          = (new_ctrl.step == STEP_NBR);
    end

    // Go on to the stripe rebuild when the job and the control register allow it
    if (do_escalate && (reason == ESC_LADDER_DONE) && !table_bad && (ctrl.step != STEP_REBUILD)
        && rebuild_en && desc_rebuild_en) begin
      do_escalate    = 1'b0;
      do_rebuild     = 1'b1;
      new_ctrl.step  = STEP_REBUILD;
      new_ctrl.phase = PH_REBUILD;
      act.rb_push    = 1'b1;
    end

    // A round that ends without a refit returns its planes, and so does a job
    // whose control word is lost, because its holdings are then unknown
    if ((do_start || do_escalate || do_rebuild)
        && (new_ctrl.pbuf_held || (!ctrl_ok && (ev.kind != EV_ACCEPT)))) begin
      act.pbuf_release = 1'b1;
    end
    if (act.pbuf_release) new_ctrl.pbuf_held = 1'b0;

    // The buffer goes back once its owner no longer reads it
    if (rb_owned && (do_escalate || act.slot_release)) act.rb_free = 1'b1;

    // Queue the escalation and its rebuild summary
    if (do_escalate) begin
      new_ctrl.phase  = PH_ESC_WAIT;
      new_ctrl.reason = reason;
      act.esc_push    = 1'b1;
      act.sum_wr      = 1'b1;
      if ((ev.kind == EV_RB_DONE) || rb_owned) act.sum_data = summary;
    end
  end

endmodule
