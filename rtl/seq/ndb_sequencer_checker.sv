// Recovery sequencer checker
module ndb_sequencer_checker
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_ready,
    input logic                            rd_req_valid,
    input logic                            rd_rsp_ready,
    input logic        [EVENT_SOURCES-1:0] src_valid,
    input logic        [EVENT_SOURCES-1:0] src_ready,
    input logic                            fire,
    input seq_event_t                      p3_event,
    input logic                            p3_ctrl_ok,
    input job_ctrl_t                       p3_ctrl,
    input seq_action_t                     act,
    input logic                            bank_owned
);

  phase_e expected;

  always_comb begin
    case (p3_event.kind)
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

  // No port accepts or offers during reset, once one edge of it has cleared the registers
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !job_ready && !rd_req_valid && !rd_rsp_ready)
  else $error("ndb_sequencer: port active during reset");

  // Only offered events are taken
  assert property (@(posedge clk) disable iff (!rst_n) (src_ready & ~src_valid) == '0)
  else $error("ndb_sequencer: event source %b taken while idle", src_ready & ~src_valid);

  // Each event completes the one activity that the job has in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_ctrl_ok && (p3_event.kind != EV_ACCEPT) |-> (p3_ctrl.phase == expected))
  else
    $error(
        "ndb_sequencer: event %s for job %0d in phase %s",
        p3_event.kind.name(),
        p3_event.job,
        p3_ctrl.phase.name()
    );

  // A slot is freed only with no bank left
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.slot_release |-> (!bank_owned || act.bank_release))
  else $error("ndb_sequencer: job %0d freed while owning a bank", p3_event.job);

  // At most one request a cycle, and every request opens a context
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send |-> !act.req_cancel && !act.esc_push)
  else $error("ndb_sequencer: request both sent and cancelled");

  // Rounds never pass the recovery bound
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send |-> (p3_ctrl.rounds < round_t'(MAX_ROUNDS)))
  else $error("ndb_sequencer: job %0d sends round %0d", p3_event.job, p3_ctrl.rounds + 1);

endmodule
