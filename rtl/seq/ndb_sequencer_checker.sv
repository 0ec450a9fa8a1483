// Recovery sequencer checker
module ndb_sequencer_checker
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_PLANE_BUFS = 16,
    parameter int unsigned NUM_DIES       = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              job_ready,
    input logic                              rd_req_valid,
    input logic                              rd_rsp_ready,
    input logic         [ EVENT_SOURCES-1:0] src_valid,
    input logic         [ EVENT_SOURCES-1:0] src_ready,
    input logic                              fire,
    input seq_event_t                        p3_event,
    input logic                              p3_ctrl_ok,
    input job_ctrl_t                         p3_ctrl,
    input logic                              p3_soft4,
    input seq_action_t                       act,
    input logic                              bank_owned,
    input logic                              est_upd,
    input est_upd_e                          est_kind,
    input job_id_t                           est_job,
    input logic                              refit_valid,
    input logic                              refit_ready,
    input job_id_t                           refit_job,
    input sense_count_e                      refit_sense,
    input pbuf_id_t     [    MAX_LEVELS-1:0] refit_pbuf,
    input logic         [NUM_PLANE_BUFS-1:0] pbuf_busy,
    input owner_t                            pbuf_owner  [NUM_PLANE_BUFS],
    input logic                              mrd_valid,
    input logic                              mrd_ready,
    input job_id_t                           mrd_job,
    input logic         [         DIE_W-1:0] mrd_die,
    input logic                              mres_valid,
    input job_id_t                           mres_job,
    input logic         [         DIE_W-1:0] mres_die,
    input logic                              start_valid,
    input logic                              start_ready,
    input job_id_t                           start_job,
    input logic                              free_valid
);

  localparam int unsigned NextSettle = 8;
  localparam int unsigned AgeW = 4;
  localparam int unsigned JobSlots = 2 ** JOB_ID_W;
  localparam int unsigned BufSlots = 2 ** PBUF_ID_W;

  phase_e            expected;
  logic              event_holds;
  logic              refit_owned;
  logic              load_owned;
  logic   [AgeW-1:0] next_age_q  [JobSlots];
  localparam int unsigned DieSlots = 2 ** DIE_W;

  logic    [BufSlots-1:0] busy_all;
  owner_t                 owner_all     [BufSlots];
  owner_t                 event_owner;
  logic    [DieSlots-1:0] member_busy_q;
  job_id_t                member_job_q  [DieSlots];
  logic                   job_members;

  always_comb begin
    case (p3_event.kind)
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

  // Plane buffers that the event's job or member owns, and those that a refit names
  assign event_owner = owner_of(p3_event.job, p3_event.member);

  always_comb begin
    busy_all = '0;
    for (int b = 0; b < BufSlots; b++) owner_all[b] = '0;
    for (int b = 0; b < int'(NUM_PLANE_BUFS); b++) begin
      busy_all[b]  = pbuf_busy[b];
      owner_all[b] = pbuf_owner[b];
    end
    event_holds = 1'b0;
    for (int b = 0; b < int'(NUM_PLANE_BUFS); b++) begin
      if (pbuf_busy[b] && (pbuf_owner[b] == event_owner)) event_holds = 1'b1;
    end
    refit_owned = 1'b1;
    load_owned  = 1'b1;
    for (int l = 0; l < MAX_LEVELS; l++) begin
      if (l < int'(refit_sense)) begin
        if (!busy_all[refit_pbuf[l]] || (owner_all[refit_pbuf[l]] != {1'b0, refit_job})) begin
          refit_owned = 1'b0;
        end
      end
      if (l < int'(p3_ctrl.sense)) begin
        if (!busy_all[p3_ctrl.pbuf[l]] || (owner_all[p3_ctrl.pbuf[l]] != {1'b0, p3_event.job})) begin
          load_owned = 1'b0;
        end
      end
    end
  end

  // Member reads between the engine's request and their result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_busy_q <= '0;
    end else begin
      if (mrd_valid && mrd_ready) member_busy_q[mrd_die] <= 1'b1;
      if (mres_valid) member_busy_q[mres_die] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mrd_valid && mrd_ready) member_job_q[mrd_die] <= mrd_job;
  end

  always_comb begin
    job_members = 1'b0;
    for (int d = 0; d < int'(NUM_DIES); d++) begin
      if (member_busy_q[d] && (member_job_q[d] == p3_event.job)) job_members = 1'b1;
    end
  end

  // Cycles since the last update that moves the job's next offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < JobSlots; j++) next_age_q[j] <= '1;
    end else begin
      for (int j = 0; j < JobSlots; j++) begin
        if (est_upd && (est_kind != EST_UPD_SYND) && (est_job == JOB_ID_W'(j))) begin
          next_age_q[j] <= '0;
        end else if (next_age_q[j] != '1) begin
          next_age_q[j] <= next_age_q[j] + 1'b1;
        end
      end
    end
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
      fire && p3_ctrl_ok && !p3_event.member.valid && (p3_event.kind != EV_ACCEPT)
      |-> (p3_ctrl.phase == expected))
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

  // A slot is freed only with no member read of its rebuild in flight
  assert property (@(posedge clk) disable iff (!rst_n) fire && act.slot_release |-> !job_members)
  else $error("ndb_sequencer: job %0d freed with member reads in flight", p3_event.job);

  // One member read a die at a time, and every result answers one
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_valid && mrd_ready |-> !member_busy_q[mrd_die])
  else $error("ndb_sequencer: second member read of die %0d", mrd_die);

  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid |-> member_busy_q[mres_die] && (member_job_q[mres_die] == mres_job))
  else $error("ndb_sequencer: result of member %0d that was not read", mres_die);

  // Member events never touch the job's control word or its round count
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid |-> !act.ctrl_we && !act.hist_wr && !act.est_upd
      && !act.slot_release && !act.esc_push)
  else $error("ndb_sequencer: member event of job %0d changes the job", p3_event.job);

  // A job waiting for or holding the rebuild buffer owns no bank or plane buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.rb_push |-> (!bank_owned || act.bank_release) && (!event_holds || act.pbuf_release))
  else $error("ndb_sequencer: job %0d asks for a rebuild while holding resources", p3_event.job);

  // Rebuild ports are quiet during reset
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !mrd_ready && !mres_valid && !start_valid && !free_valid)
  else $error("ndb_sequencer: rebuild port active during reset");

  // A rebuild start waits for its handshake unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_job
  ))
  else $error("ndb_sequencer: rebuild start withdrawn or changed");

  // At most one request a cycle, and every request opens a context
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send |-> !act.req_cancel && !act.esc_push)
  else $error("ndb_sequencer: request both sent and cancelled");

  // Rounds never pass the recovery bound
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send && !p3_event.member.valid |-> (p3_ctrl.rounds < round_t'(MAX_ROUNDS)))
  else $error("ndb_sequencer: job %0d sends round %0d", p3_event.job, p3_ctrl.rounds + 1);

  // Only a job accepted with four-level reads sends one, on its own die or a member's
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send && (p3_event.sense == SENSE_SOFT4) |-> p3_soft4)
  else $error("ndb_sequencer: job %0d sends a four-level read at depth 3", p3_event.job);

  // The next offset was asked one cycle before the ladder stage, once it had settled
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.next_used |-> (next_age_q[p3_event.job] >= AgeW'(NextSettle)))
  else
    $error(
        "ndb_sequencer: job %0d took its next offset %0d cycles after an update",
        p3_event.job,
        next_age_q[p3_event.job]
    );

  // Plane buffers are returned exactly once, and never kept past the round
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.pbuf_release && p3_ctrl_ok && (p3_event.kind != EV_ACCEPT) |-> event_holds)
  else $error("ndb_sequencer: job %0d returns plane buffers that it does not own", p3_event.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      fire && (act.slot_release || act.esc_push || act.req_push) |-> !event_holds || act.pbuf_release)
  else $error("ndb_sequencer: job %0d moves on while holding plane buffers", p3_event.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_ctrl_ok && (p3_event.kind == EV_MAP) && !p3_event.dp_error
      |-> (act.pbuf_release == ((p3_ctrl.sense == SENSE_HARD) || p3_event.member.valid)))
  else $error("ndb_sequencer: job %0d mapping end with sense %0d", p3_event.job, p3_ctrl.sense);

  // A soft round keeps its planes through the refit
  assert property (@(posedge clk) disable iff (!rst_n) fire && act.refit_load |-> load_owned)
  else $error("ndb_sequencer: job %0d refit of planes it does not own", p3_event.job);

  assert property (@(posedge clk) disable iff (!rst_n) refit_valid && refit_ready |-> refit_owned)
  else $error("ndb_sequencer: refit of job %0d names planes it does not own", refit_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      refit_valid && !refit_ready |=> refit_valid && $stable(
      refit_job
  ) && $stable(
      refit_pbuf
  ))
  else $error("ndb_sequencer: refit command withdrawn or changed");

endmodule
