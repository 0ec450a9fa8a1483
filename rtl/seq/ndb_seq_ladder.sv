// Recovery ladder step logic
module ndb_seq_ladder
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
(
    input logic                             valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Payload fields that only the command builders read
    input seq_event_t                       ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input page_type_e                       page_type,
    input logic                             desc_ok,
    input job_ctrl_t                        ctrl,
    input logic                             ctrl_ok,
    input logic                             bank_owned,
    input logic         [RETRY_INDEX_W-1:0] retry_count,
    input retry_table_t                     retry_table,

    output job_ctrl_t   new_ctrl,
    output seq_action_t act
);

  // Retry table padded to every page code, so no select leaves it
  typedef logic [(1<<PAGE_TYPE_W)-1:0][RETRY_ENTRIES-1:0][OFFSET_W-1:0] page_table_t;

  phase_e                          expected;
  logic                            out_of_phase;
  logic                            table_bad;
  logic        [RETRY_INDEX_W-1:0] retry_limit;
  logic        [  PAGE_TYPE_W-1:0] page;
  logic                            do_start;
  logic                            do_retry;
  logic                            do_next;
  logic                            do_record;
  logic                            do_escalate;
  esc_reason_e                     reason;
  page_table_t                     page_table;

  // Phase that each event completes
  always_comb begin
    case (ev.kind)
      EV_REQ_SEND: expected = PH_REQ_WAIT;
      EV_ROUND:    expected = PH_READ;
      EV_MAP:      expected = PH_MAP;
      EV_DEC:      expected = PH_DEC;
      EV_CHK_SEND: expected = PH_CHK_WAIT;
      EV_CHECK:    expected = PH_CHK;
      EV_OUT_SEND: expected = PH_OUT_WAIT;
      EV_OUT:      expected = PH_OUT;
      EV_ESC_SEND: expected = PH_ESC_WAIT;
      EV_ESC_DONE: expected = PH_ESC;
      default:     expected = PH_NONE;
    endcase
  end

  // A control word that failed its check is rebuilt from the event kind
  assign out_of_phase = valid && (ev.kind != EV_ACCEPT) && ctrl_ok && (ctrl.phase != expected);
  assign table_bad = !desc_ok || !ctrl_ok || ctrl.table_err;
  assign retry_limit = (retry_count > RETRY_INDEX_W'(MAX_HARD_RETRIES)) ?
      RETRY_INDEX_W'(MAX_HARD_RETRIES) : retry_count;
  assign page = (page_type == PAGE_LOWER || page_type == PAGE_MIDDLE || page_type == PAGE_UPPER) ?
      page_type : PAGE_LOWER;
  assign page_table = page_table_t'(retry_table);

  always_comb begin
    new_ctrl    = ctrl;
    act         = '0;
    do_start    = 1'b0;
    do_retry    = 1'b0;
    do_next     = 1'b0;
    do_record   = 1'b0;
    do_escalate = 1'b0;
    reason      = ESC_LADDER_DONE;

    if (valid && !out_of_phase) begin
      act.ctrl_we = 1'b1;
      unique case (ev.kind)
        EV_ACCEPT: begin
          new_ctrl        = '0;
          new_ctrl.step   = STEP_HARD;
          new_ctrl.offset = read_offset_t'(page_table[page][0]);
          new_ctrl.sense  = SENSE_HARD;
          if (!desc_ok) begin
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
          end else begin
            do_start = 1'b1;
          end
        end

        EV_REQ_SEND: begin
          if (table_bad) begin
            act.req_cancel = 1'b1;
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
          end else begin
            act.req_send = 1'b1;
            new_ctrl.rounds = ctrl.rounds + 1'b1;
            new_ctrl.phase = PH_READ;
          end
        end

        EV_ROUND: begin
          new_ctrl.xfer   = ev.xfer;
          new_ctrl.ones   = ev.ones;
          new_ctrl.erased = ev.erased && (ev.xfer == XFER_OK);
          if (table_bad) begin
            act.pbuf_release = (ev.xfer == XFER_OK);
            do_record = 1'b1;
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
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
          act.pbuf_release = 1'b1;
          if (ev.dp_error) begin
            new_ctrl.xfer = XFER_DP_ERR;
            do_record = 1'b1;
            if (table_bad) begin
              new_ctrl.table_err = 1'b1;
              begin
                do_escalate = 1'b1;
                reason = ESC_DESC_ERR;
              end
            end else begin
              do_retry = 1'b1;
            end
          end else begin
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
          if (table_bad) begin
            act.bank_release = 1'b1;
            do_record = 1'b1;
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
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
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
          end else begin
            act.chk_load   = 1'b1;
            new_ctrl.phase = PH_CHK;
          end
        end

        EV_CHECK: begin
          new_ctrl.check = ev.check;
          do_record = 1'b1;
          if (table_bad) begin
            act.bank_release   = bank_owned;
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
          end else if (ev.check == CHK_PASS) begin
            new_ctrl.phase = PH_OUT_WAIT;
            act.out_push   = 1'b1;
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

        EV_OUT_SEND: begin
          if (table_bad) begin
            act.out_cancel = 1'b1;
            act.bank_release = bank_owned;
            new_ctrl.table_err = 1'b1;
            begin
              do_escalate = 1'b1;
              reason = ESC_DESC_ERR;
            end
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
      act.hist_rec.offset      = new_ctrl.offset;
    end

    // Every request on the own die counts, and a 13th is never sent
    if (do_retry) begin
      if (new_ctrl.rounds < round_t'(MAX_ROUNDS)) begin
        do_start = 1'b1;
      end else begin
        do_escalate = 1'b1;
        reason = ESC_LADDER_DONE;
      end
    end

    // Start a new offset only while two rounds stay free for the soft step.
    // Soft reads and rebuild are later steps, so the hard step ends in escalation.
    if (do_next) begin
      if ((ctrl.step == STEP_HARD) && (ctrl.retry < retry_limit)
          && (new_ctrl.rounds <= round_t'(MAX_ROUNDS - 3))) begin
        new_ctrl.retry = ctrl.retry + 1'b1;
        new_ctrl.offset = read_offset_t'(page_table[page][ctrl.retry+1'b1]);
        do_start = 1'b1;
      end else begin
        do_escalate = 1'b1;
        reason = ESC_LADDER_DONE;
      end
    end

    // Queue a read of the current offset
    if (do_start) begin
      new_ctrl.phase       = PH_REQ_WAIT;
      new_ctrl.xfer        = XFER_NONE;
      new_ctrl.ones        = '0;
      new_ctrl.erased      = 1'b0;
      new_ctrl.iterations  = '0;
      new_ctrl.synd_weight = '0;
      new_ctrl.converged   = 1'b0;
      new_ctrl.check       = CHK_NONE;
      act.req_push         = 1'b1;
    end

    // Queue the escalation and its rebuild summary
    if (do_escalate) begin
      new_ctrl.phase  = PH_ESC_WAIT;
      new_ctrl.reason = reason;
      act.esc_push    = 1'b1;
      act.sum_wr      = 1'b1;
    end
  end

endmodule
