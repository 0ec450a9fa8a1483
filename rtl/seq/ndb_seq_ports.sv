// Sequencer command ports and their results
module ndb_seq_ports
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 64,
    parameter int unsigned NUM_DIES = 16
) (
    input logic clk,
    input logic rst_n,

    // Ladder stage
    input  logic         fire,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each builder reads a few fields of the stage and its effects
    input  seq_action_t  act,
    input  seq_event_t   p3_event,
    input  job_desc_t    p3_desc,
    input  cell_type_e   p3_cell,
    input  job_ctrl_t    p3_ctrl,
    input  job_ctrl_t    new_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         bank_owned,
    output logic         rb_owned,
    output rebuild_sum_t rb_sum,

    // Events raised by the ports
    output logic       [EVENT_SOURCES-1:0] port_valid,
    output seq_event_t [EVENT_SOURCES-1:0] port_event,
    /* verilator lint_off UNUSEDSIGNAL */
    // The other sources belong to the sequencer
    input  logic       [EVENT_SOURCES-1:0] port_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    ndb_dec_req_if.seq dec,
    ndb_chk_if.seq     chk,
    ndb_out_if.seq     out,
    ndb_esc_if.seq     esc,
    ndb_est_if.seq     est,
    ndb_rb_if.seq      rb
);

  localparam int unsigned NumBanks = MAX_CORES * BANKS_PER_CORE;
  localparam int unsigned BankIdxW = CORE_ID_W + BANK_ID_W;
  localparam int unsigned QueueDepth = NUM_JOBS + NUM_DIES;

  // Hard-decision bank owners
  logic         [          NumBanks-1:0] bank_busy_q;
  owner_t                                bank_owner_q      [NumBanks];
  owner_t                                event_owner;
  logic         [          NumBanks-1:0] bank_match;
  logic         [          BankIdxW-1:0] bank_index;
  logic         [          BankIdxW-1:0] event_bank_index;
  logic         [          BankIdxW-1:0] release_index;
  logic                                  own_release;
  logic                                  member_rel_full;
  logic                                  member_rel_empty;
  logic         [          BankIdxW-1:0] member_rel_head;

  // Port queues
  logic                                  esc_done_empty;
  job_id_t                               esc_done_head;
  logic                                  chk_offer_valid;
  job_id_t                               chk_offer_job;
  member_t                               chk_offer_member;
  logic                                  out_offer_valid;
  job_id_t                               out_offer_job;
  logic                                  esc_offer_valid;
  job_id_t                               esc_offer_job;
  logic                                  refit_offer_valid;
  job_id_t                               refit_offer_job;

  // Commands
  chk_cmd_t                              chk_build;
  out_cmd_t                              out_build;
  esc_cmd_t                              esc_build;
  dec_cmd_t                              dec_build;
  refit_cmd_t                            refit_build;
  logic         [  $bits(chk_cmd_t)-1:0] chk_data;
  logic         [  $bits(out_cmd_t)-1:0] out_data;
  logic         [  $bits(esc_cmd_t)-1:0] esc_data;
  logic         [  $bits(dec_cmd_t)-1:0] dec_data;
  logic         [$bits(refit_cmd_t)-1:0] refit_data;
  chk_cmd_t                              chk_cmd;
  out_cmd_t                              out_cmd;
  esc_cmd_t                              esc_cmd;
  dec_cmd_t                              dec_cmd;
  refit_cmd_t                            refit_cmd;
  logic                                  dec_empty;

  // Rebuild engine side
  rb_start_t                             rb_start_build;
  logic                                  rb_start_push_q;
  rb_start_t                             rb_start_data_q;
  rb_start_t                             rb_start_head;
  logic                                  rb_start_empty;
  logic                                  rb_owner_q;
  job_id_t                               rb_owner_job_q;
  rebuild_sum_t                          rb_sum_q;
  logic                                  mres_valid_q;
  logic                                  free_valid_q;

  // Look up the bank that the job or member owns
  assign event_owner = owner_of(p3_event.job, p3_event.member);

  always_comb begin
    bank_index = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_match[b] = bank_busy_q[b] && (bank_owner_q[b] == event_owner);
      if (bank_match[b]) bank_index = BankIdxW'(b);
    end
  end

  assign bank_owned = (bank_match != '0);
  assign event_bank_index = {p3_event.core, p3_event.bank};

  // Track bank ownership. A bank given to the rebuild engine leaves without a release.
  assign release_index = act.bank_take ? event_bank_index : bank_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else if (fire) begin
      if (act.bank_take && !act.bank_release && !act.bank_give) begin
        bank_busy_q[event_bank_index] <= 1'b1;
      end
      if ((act.bank_release || act.bank_give) && !act.bank_take) bank_busy_q[bank_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && act.bank_take) bank_owner_q[event_bank_index] <= event_owner;
  end

  // Merge the engine's bank returns behind the sequencer's own, which have no ready
  assign own_release = fire && act.bank_release;

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(BankIdxW),
      .DEPTH(2)
  ) u_member_rel_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rb.rel_valid && rb.rel_ready),
      .push_data  ({rb.rel_core, rb.rel_bank}),
      .full       (member_rel_full),
      .almost_full(),
      .pop        (!own_release && !member_rel_empty),
      .pop_data   (member_rel_head),
      .empty      (member_rel_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rb.rel_ready = rst_n && !member_rel_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec.rel_valid <= 1'b0;
    end else begin
      dec.rel_valid <= own_release || !member_rel_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (own_release) begin
      dec.rel_core <= release_index[BankIdxW-1:BANK_ID_W];
      dec.rel_bank <= release_index[BANK_ID_W-1:0];
    end else begin
      dec.rel_core <= member_rel_head[BankIdxW-1:BANK_ID_W];
      dec.rel_bank <= member_rel_head[BANK_ID_W-1:0];
    end
  end

  // Settle member reads, never refused by the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mres_valid_q <= 1'b0;
    end else begin
      mres_valid_q <= fire && act.mres;
    end
  end

  // Gate the pulses with reset so the ports are quiet from the first reset cycle on
  assign rb.mres_valid = mres_valid_q && rst_n;

  always_ff @(posedge clk) begin
    if (fire) begin
      rb.mres_job  <= p3_event.job;
      rb.mres_die  <= p3_event.member.die;
      rb.mres_pass <= act.mres_pass;
      rb.mres_core <= release_index[BankIdxW-1:BANK_ID_W];
      rb.mres_bank <= release_index[BANK_ID_W-1:0];
    end
  end

  // Queue rebuild starts in the order the jobs asked
  always_comb begin
    rb_start_build             = '0;
    rb_start_build.job         = p3_event.job;
    rb_start_build.die         = p3_desc.die;
    rb_start_build.stripe_mask = p3_desc.stripe_mask;
    rb_start_build.parity_die  = p3_desc.parity_die;
  end

  // Register the push, as for the other queues, so the wide job fields reach
  // the queue's entries from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_start_push_q <= 1'b0;
    end else begin
      rb_start_push_q <= fire && act.rb_push;
    end
  end

  always_ff @(posedge clk) begin
    rb_start_data_q <= rb_start_build;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH($bits(rb_start_t)),
      .DEPTH(NUM_JOBS)
  ) u_rb_start_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rb_start_push_q),
      .push_data  (rb_start_data_q),
      .full       (),
      .almost_full(),
      .pop        (rb.start_valid && rb.start_ready),
      .pop_data   (rb_start_head),
      .empty      (rb_start_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rb.start_valid       = !rb_start_empty && rst_n;
  assign rb.start_job         = rb_start_head.job;
  assign rb.start_die         = rb_start_head.die;
  assign rb.start_stripe_mask = rb_start_head.stripe_mask;
  assign rb.start_parity_die  = rb_start_head.parity_die;

  // Owner of the rebuilt codeword from a good end until the buffer is freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_owner_q <= 1'b0;
    end else if (fire && act.rb_sum_load) begin
      rb_owner_q <= 1'b1;
    end else if (fire && act.rb_free) begin
      rb_owner_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && act.rb_sum_load) begin
      rb_owner_job_q <= p3_event.job;
      rb_sum_q       <= p3_event.rb_sum;
    end
  end

  assign rb_owned = rb_owner_q && (rb_owner_job_q == p3_event.job) && !p3_event.member.valid;
  assign rb_sum   = rb_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= fire && act.rb_free;
    end
  end

  assign rb.free_valid = free_valid_q && rst_n;

  always_ff @(posedge clk) begin
    if (fire) rb.free_job <= p3_event.job;
  end

  // Build the commands from the table entry
  always_comb begin
    chk_build             = '0;
    chk_build.job         = p3_event.job;
    chk_build.kind        = p3_event.member.valid ? CHECK_DATA : CHECK_FULL;
    chk_build.source      = rb_owned ? SRC_REBUILD : SRC_HD_BANK;
    chk_build.member      = p3_event.member;
    chk_build.core        = bank_index[BankIdxW-1:BANK_ID_W];
    chk_build.bank        = bank_index[BANK_ID_W-1:0];
    chk_build.ref_tag     = p3_desc.lba[REF_TAG_W-1:0];
    chk_build.app_tag     = p3_desc.app_tag;
    chk_build.app_mask    = p3_desc.app_mask;

    out_build             = '0;
    out_build.job         = p3_event.job;
    out_build.host_tag    = p3_desc.host_tag;
    out_build.data_addr   = p3_desc.data_addr;
    out_build.meta_addr   = p3_desc.meta_addr;
    out_build.lba         = p3_desc.lba;
    out_build.source      = rb_owned ? SRC_REBUILD : SRC_HD_BANK;
    out_build.core        = bank_index[BankIdxW-1:BANK_ID_W];
    out_build.bank        = bank_index[BANK_ID_W-1:0];
    out_build.erased      = p3_ctrl.erased && !rb_owned;
    out_build.soft_decode = !p3_ctrl.erased && (p3_ctrl.sense != SENSE_HARD) && !rb_owned;
    out_build.sense       = (p3_ctrl.erased || rb_owned) ? SENSE_NONE : p3_ctrl.sense;
    out_build.rebuilt     = rb_owned;
    out_build.rounds      = p3_ctrl.rounds;
    out_build.iterations  = rb_owned ? '0 : p3_ctrl.iterations;

    esc_build             = '0;
    esc_build.job         = p3_event.job;
    esc_build.reason      = new_ctrl.reason;
    esc_build.rounds      = new_ctrl.rounds;
    esc_build.cell_type   = p3_cell;
    esc_build.desc        = p3_desc;

    dec_build             = '0;
    dec_build.job         = p3_event.job;
    dec_build.round       = p3_ctrl.rounds - 1'b1;
    dec_build.sense       = p3_event.sense;
    dec_build.nbr         = p3_event.nbr && !p3_event.nbr_erased;
    dec_build.pbuf        = p3_event.pbuf;
    dec_build.die         = p3_event.member.valid ? p3_event.member.die : p3_desc.die;
    dec_build.page_type   = p3_desc.page_type;
    dec_build.cell_type   = p3_cell;
    dec_build.member      = p3_event.member;

    refit_build           = '0;
    refit_build.job       = p3_event.job;
    refit_build.die       = p3_desc.die;
    refit_build.page_type = p3_desc.page_type;
    refit_build.cell_type = p3_cell;
    refit_build.sense     = p3_ctrl.sense;
    refit_build.nbr       = (p3_ctrl.step == STEP_NBR);
    refit_build.pbuf      = p3_ctrl.pbuf;
    refit_build.core      = bank_index[BankIdxW-1:BANK_ID_W];
    refit_build.bank      = bank_index[BANK_ID_W-1:0];
  end

  // Decode requests, at most one a job or member
  assign dec_data = dec_build;

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH($bits(dec_cmd_t)),
      .DEPTH(QueueDepth)
  ) u_dec_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (fire && act.dec_push),
      .push_data  (dec_data),
      .full       (),
      .almost_full(),
      .pop        (dec.req_valid && dec.req_ready),
      .pop_data   (dec_cmd),
      .empty      (dec_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dec.req_valid     = !dec_empty;
  assign dec.req_job       = dec_cmd.job;
  assign dec.req_round     = dec_cmd.round;
  assign dec.req_sense     = dec_cmd.sense;
  assign dec.req_nbr       = dec_cmd.nbr;
  assign dec.req_pbuf      = dec_cmd.pbuf;
  assign dec.req_die       = dec_cmd.die;
  assign dec.req_page_type = dec_cmd.page_type;
  assign dec.req_cell      = dec_cmd.cell_type;
  assign dec.req_member    = dec_cmd.member;

  // Check command
  ndb_seq_port_queue #(
      .DEPTH  (QueueDepth),
      .CMD_W  ($bits(chk_cmd_t)),
      .MEMBERS(1'b1)
  ) u_chk_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.chk_push),
      .push_job    (p3_event.job),
      .push_member (p3_event.member),
      .offer_valid (chk_offer_valid),
      .offer_job   (chk_offer_job),
      .offer_member(chk_offer_member),
      .offer_ready (port_ready[EV_CHK_SEND]),
      .load_valid  (fire && act.chk_load),
      .load_cmd    (chk_build),
      .cancel_valid(fire && act.chk_cancel),
      .cmd_valid   (chk.cmd_valid),
      .cmd_data    (chk_data),
      .cmd_ready   (chk.cmd_ready)
  );

  assign chk_cmd          = chk_data;
  assign chk.cmd_job      = chk_cmd.job;
  assign chk.cmd_kind     = chk_cmd.kind;
  assign chk.cmd_source   = chk_cmd.source;
  assign chk.cmd_core     = chk_cmd.core;
  assign chk.cmd_bank     = chk_cmd.bank;
  assign chk.cmd_ref_tag  = chk_cmd.ref_tag;
  assign chk.cmd_app_tag  = chk_cmd.app_tag;
  assign chk.cmd_app_mask = chk_cmd.app_mask;
  assign chk.cmd_member   = chk_cmd.member;

  // Refit command
  /* verilator lint_off PINCONNECTEMPTY */
  // Only checks have members
  ndb_seq_port_queue #(
      .DEPTH  (NUM_JOBS),
      .CMD_W  ($bits(refit_cmd_t)),
      .MEMBERS(1'b0)
  ) u_refit_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.refit_push),
      .push_job    (p3_event.job),
      .push_member ('0),
      .offer_valid (refit_offer_valid),
      .offer_job   (refit_offer_job),
      .offer_member(),
      .offer_ready (port_ready[EV_REFIT_SEND]),
      .load_valid  (fire && act.refit_load),
      .load_cmd    (refit_build),
      .cancel_valid(fire && act.refit_cancel),
      .cmd_valid   (est.refit_valid),
      .cmd_data    (refit_data),
      .cmd_ready   (est.refit_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign refit_cmd           = refit_data;
  assign est.refit_job       = refit_cmd.job;
  assign est.refit_die       = refit_cmd.die;
  assign est.refit_page_type = refit_cmd.page_type;
  assign est.refit_cell      = refit_cmd.cell_type;
  assign est.refit_sense     = refit_cmd.sense;
  assign est.refit_nbr       = refit_cmd.nbr;
  assign est.refit_pbuf      = refit_cmd.pbuf;
  assign est.refit_core      = refit_cmd.core;
  assign est.refit_bank      = refit_cmd.bank;

  // Output command
  /* verilator lint_off PINCONNECTEMPTY */
  // Only checks have members
  ndb_seq_port_queue #(
      .DEPTH  (NUM_JOBS),
      .CMD_W  ($bits(out_cmd_t)),
      .MEMBERS(1'b0)
  ) u_out_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.out_push),
      .push_job    (p3_event.job),
      .push_member ('0),
      .offer_valid (out_offer_valid),
      .offer_job   (out_offer_job),
      .offer_member(),
      .offer_ready (port_ready[EV_OUT_SEND]),
      .load_valid  (fire && act.out_load),
      .load_cmd    (out_build),
      .cancel_valid(fire && act.out_cancel),
      .cmd_valid   (out.cmd_valid),
      .cmd_data    (out_data),
      .cmd_ready   (out.cmd_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_cmd            = out_data;
  assign out.cmd_job        = out_cmd.job;
  assign out.cmd_host_tag   = out_cmd.host_tag;
  assign out.cmd_data_addr  = out_cmd.data_addr;
  assign out.cmd_meta_addr  = out_cmd.meta_addr;
  assign out.cmd_lba        = out_cmd.lba;
  assign out.cmd_source     = out_cmd.source;
  assign out.cmd_core       = out_cmd.core;
  assign out.cmd_bank       = out_cmd.bank;
  assign out.cmd_erased     = out_cmd.erased;
  assign out.cmd_soft       = out_cmd.soft_decode;
  assign out.cmd_sense      = out_cmd.sense;
  assign out.cmd_rebuilt    = out_cmd.rebuilt;
  assign out.cmd_rounds     = out_cmd.rounds;
  assign out.cmd_iterations = out_cmd.iterations;

  // Escalation request
  /* verilator lint_off PINCONNECTEMPTY */
  // Only checks have members
  ndb_seq_port_queue #(
      .DEPTH  (NUM_JOBS),
      .CMD_W  ($bits(esc_cmd_t)),
      .MEMBERS(1'b0)
  ) u_esc_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.esc_push),
      .push_job    (p3_event.job),
      .push_member ('0),
      .offer_valid (esc_offer_valid),
      .offer_job   (esc_offer_job),
      .offer_member(),
      .offer_ready (port_ready[EV_ESC_SEND]),
      .load_valid  (fire && act.esc_load),
      .load_cmd    (esc_build),
      .cancel_valid(1'b0),
      .cmd_valid   (esc.req_valid),
      .cmd_data    (esc_data),
      .cmd_ready   (esc.req_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign esc_cmd        = esc_data;
  assign esc.req_job    = esc_cmd.job;
  assign esc.req_reason = esc_cmd.reason;
  assign esc.req_rounds = esc_cmd.rounds;
  assign esc.req_desc   = esc_cmd.desc;
  assign esc.req_cell   = esc_cmd.cell_type;

  // Escalation done has no ready, and each job escalates at most once
  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(JOB_ID_W),
      .DEPTH(NUM_JOBS)
  ) u_esc_done_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (esc.done_valid),
      .push_data  (esc.done_job),
      .full       (),
      .almost_full(),
      .pop        (port_ready[EV_ESC_DONE]),
      .pop_data   (esc_done_head),
      .empty      (esc_done_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Offer the results and the send slots as events
  always_comb begin
    port_valid = '0;
    port_event = '0;
    for (int i = 0; i < EVENT_SOURCES; i++) port_event[i].kind = event_kind_e'(i);

    port_valid[EV_MAP]                = dec.map_valid;
    port_event[EV_MAP].job            = dec.map_job;
    port_event[EV_MAP].dp_error       = dec.map_dp_error;
    port_event[EV_MAP].member         = dec.map_member;

    port_valid[EV_DEC]                = dec.dec_valid;
    port_event[EV_DEC].job            = dec.dec_job;
    port_event[EV_DEC].core           = dec.dec_core;
    port_event[EV_DEC].bank           = dec.dec_bank;
    port_event[EV_DEC].result         = dec.dec_result;
    port_event[EV_DEC].member         = dec.dec_member;

    port_valid[EV_CHECK]              = chk.res_valid;
    port_event[EV_CHECK].job          = chk.res_job;
    port_event[EV_CHECK].check        = chk.res_result;
    port_event[EV_CHECK].member       = chk.res_member;

    port_valid[EV_REFIT]              = est.done_valid;
    port_event[EV_REFIT].job          = est.done_job;
    port_event[EV_REFIT].refit_status = est.done_status;

    port_valid[EV_OUT]                = out.done_valid;
    port_event[EV_OUT].job            = out.done_job;
    port_event[EV_OUT].out_status     = out.done_status;

    port_valid[EV_ESC_DONE]           = !esc_done_empty;
    port_event[EV_ESC_DONE].job       = esc_done_head;

    port_valid[EV_CHK_SEND]           = chk_offer_valid;
    port_event[EV_CHK_SEND].job       = chk_offer_job;
    port_event[EV_CHK_SEND].member    = chk_offer_member;

    port_valid[EV_REFIT_SEND]         = refit_offer_valid;
    port_event[EV_REFIT_SEND].job     = refit_offer_job;

    port_valid[EV_OUT_SEND]           = out_offer_valid;
    port_event[EV_OUT_SEND].job       = out_offer_job;

    port_valid[EV_ESC_SEND]           = esc_offer_valid;
    port_event[EV_ESC_SEND].job       = esc_offer_job;

    port_valid[EV_MRD]                = rb.mrd_valid;
    port_event[EV_MRD].job            = rb.mrd_job;
    port_event[EV_MRD].sense          = rb.mrd_sense;
    port_event[EV_MRD].member.valid   = 1'b1;
    port_event[EV_MRD].member.die     = rb.mrd_die;

    port_valid[EV_RB_DONE]            = rb.done_valid;
    port_event[EV_RB_DONE].job        = rb.done_job;
    port_event[EV_RB_DONE].rb_ok      = rb.done_ok;
    port_event[EV_RB_DONE].rb_sum     = rb.done_sum;
  end

  assign dec.map_ready  = port_ready[EV_MAP];
  assign dec.dec_ready  = port_ready[EV_DEC];
  assign chk.res_ready  = port_ready[EV_CHECK];
  assign est.done_ready = port_ready[EV_REFIT];
  assign out.done_ready = port_ready[EV_OUT];
  assign rb.mrd_ready   = port_ready[EV_MRD];
  assign rb.done_ready  = port_ready[EV_RB_DONE];

endmodule
