// Recovery sequencer
module ndb_sequencer
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS       = 64,
    /* verilator lint_off UNUSEDPARAM */
    // The die count sizes stripe rebuild, which the hard step does not use
    parameter int unsigned NUM_DIES       = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_READ_CTX   = 16,
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic clk,
    input logic rst_n,

    // Job port
    input  logic      job_valid,
    output logic      job_ready,
    input  job_desc_t job_desc,

    // Read request, credited
    output logic                   rd_req_valid,
    output logic [      TAG_W-1:0] rd_req_tag,
    output logic [      DIE_W-1:0] rd_req_die,
    output logic [      ROW_W-1:0] rd_req_row,
    output logic [ CW_INDEX_W-1:0] rd_req_cw_index,
    output logic [PAGE_TYPE_W-1:0] rd_req_page_type,
    output logic [   OFFSET_W-1:0] rd_req_offset,
    output logic [    SENSE_W-1:0] rd_req_sense_count,
    input  logic                   rd_credit,

    // Read response
    input  logic             rd_rsp_valid,
    output logic             rd_rsp_ready,
    input  logic [TAG_W-1:0] rd_rsp_tag,
    input  logic [      1:0] rd_rsp_status,

    ndb_rd_ctx_if.seq  ctx,
    ndb_dec_req_if.seq dec,
    ndb_chk_if.seq     chk,
    ndb_out_if.seq     out,
    ndb_esc_if.seq     esc,
    ndb_hist_if.seq    hist,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the time-out and the retry count are used by the hard step
    input  cfg_t         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  retry_table_t retry_table,
    output events_t      events
);

  logic rd_req_valid_q;

  localparam int unsigned NumBanks = MAX_CORES * BANKS_PER_CORE;
  localparam int unsigned BankIdxW = CORE_ID_W + BANK_ID_W;

  // Job slots
  job_id_t                            alloc_job;
  logic                               accept;
  logic                               slot_release;

  // Event sources and the pipeline
  logic                               stored_valid;
  job_id_t                            stored_job;
  logic                               accept_empty;
  job_id_t                            accept_head;
  logic                               esc_done_empty;
  job_id_t                            esc_done_head;
  logic        [   EVENT_SOURCES-1:0] src_valid;
  seq_event_t  [   EVENT_SOURCES-1:0] src_event;
  logic        [   EVENT_SOURCES-1:0] src_ready;
  logic                               ev_valid;
  seq_event_t                         ev;

  // Ladder stage
  logic                               p3_valid;
  seq_event_t                         p3_event;
  job_desc_t                          p3_desc;
  logic                               p3_desc_ok;
  job_ctrl_t                          p3_ctrl;
  logic                               p3_ctrl_ok;
  job_ctrl_t                          new_ctrl;
  seq_action_t                        act;
  logic                               fire;

  // Read contexts and grant
  logic        [    NUM_READ_CTX-1:0] ctx_free;
  gen_t        [    NUM_READ_CTX-1:0] ctx_gen;
  logic                               reserve_valid;
  ctx_id_t                            reserve_ctx;
  logic                               report_valid;
  seq_event_t                         report_event;
  logic        [  NUM_PLANE_BUFS-1:0] ctx_release_mask;
  logic                               req_offer_valid;
  seq_event_t                         req_offer_event;
  logic                               timeout_event;
  logic                               nand_error_event;
  logic                               stale_response_event;

  // Command ports
  logic                               chk_offer_valid;
  job_id_t                            chk_offer_job;
  logic                               out_offer_valid;
  job_id_t                            out_offer_job;
  logic                               esc_offer_valid;
  job_id_t                            esc_offer_job;
  chk_cmd_t                           chk_build;
  out_cmd_t                           out_build;
  esc_cmd_t                           esc_build;
  dec_cmd_t                           dec_build;
  logic        [$bits(chk_cmd_t)-1:0] chk_data;
  logic        [$bits(out_cmd_t)-1:0] out_data;
  logic        [$bits(esc_cmd_t)-1:0] esc_data;
  logic        [$bits(dec_cmd_t)-1:0] dec_data;
  chk_cmd_t                           chk_cmd;
  out_cmd_t                           out_cmd;
  esc_cmd_t                           esc_cmd;
  dec_cmd_t                           dec_cmd;
  logic                               dec_empty;

  // Hard-decision bank owners
  logic        [        NumBanks-1:0] bank_busy_q;
  job_id_t                            bank_owner_q         [NumBanks];
  logic        [        NumBanks-1:0] bank_match;
  logic                               bank_owned;
  logic        [        BankIdxW-1:0] bank_index;
  logic        [        BankIdxW-1:0] event_bank_index;
  logic        [        BankIdxW-1:0] release_index;

  // Allocate slots
  ndb_job_tracker #(
      .NUM_JOBS(NUM_JOBS)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .alloc_job    (alloc_job),
      .release_valid(slot_release),
      .release_job  (p3_event.job)
  );

  assign accept = job_valid && job_ready;
  assign slot_release = fire && act.slot_release;

  // Store descriptors and queue the acceptance
  ndb_seq_job_table #(
      .NUM_JOBS(NUM_JOBS)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_valid(accept),
      .accept_job  (alloc_job),
      .accept_desc (job_desc),
      .stored_valid(stored_valid),
      .stored_job  (stored_job),
      .ev_valid    (ev_valid),
      .ev          (ev),
      .p3_valid    (p3_valid),
      .p3_event    (p3_event),
      .p3_desc     (p3_desc),
      .p3_desc_ok  (p3_desc_ok),
      .p3_ctrl     (p3_ctrl),
      .p3_ctrl_ok  (p3_ctrl_ok),
      .p3_we       (act.ctrl_we),
      .p3_new_ctrl (new_ctrl)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(JOB_ID_W),
      .DEPTH(NUM_JOBS)
  ) u_accept_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (stored_valid),
      .push_data  (stored_job),
      .full       (),
      .almost_full(),
      .pop        (src_ready[EV_ACCEPT]),
      .pop_data   (accept_head),
      .empty      (accept_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
      .pop        (src_ready[EV_ESC_DONE]),
      .pop_data   (esc_done_head),
      .empty      (esc_done_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Gather the event sources
  always_comb begin
    src_event = '0;
    for (int i = 0; i < EVENT_SOURCES; i++) src_event[i].kind = event_kind_e'(i);

    src_valid[EV_ACCEPT]         = !accept_empty;
    src_event[EV_ACCEPT].job     = accept_head;

    src_valid[EV_ROUND]          = report_valid;
    src_event[EV_ROUND]          = report_event;

    src_valid[EV_MAP]            = dec.map_valid;
    src_event[EV_MAP].job        = dec.map_job;
    src_event[EV_MAP].dp_error   = dec.map_dp_error;

    src_valid[EV_DEC]            = dec.dec_valid;
    src_event[EV_DEC].job        = dec.dec_job;
    src_event[EV_DEC].core       = dec.dec_core;
    src_event[EV_DEC].bank       = dec.dec_bank;
    src_event[EV_DEC].result     = dec.dec_result;

    src_valid[EV_CHECK]          = chk.res_valid;
    src_event[EV_CHECK].job      = chk.res_job;
    src_event[EV_CHECK].check    = chk.res_result;

    src_valid[EV_OUT]            = out.done_valid;
    src_event[EV_OUT].job        = out.done_job;
    src_event[EV_OUT].out_status = out.done_status;

    src_valid[EV_ESC_DONE]       = !esc_done_empty;
    src_event[EV_ESC_DONE].job   = esc_done_head;

    src_valid[EV_REQ_SEND]       = req_offer_valid;
    src_event[EV_REQ_SEND]       = req_offer_event;

    src_valid[EV_CHK_SEND]       = chk_offer_valid;
    src_event[EV_CHK_SEND].job   = chk_offer_job;

    src_valid[EV_OUT_SEND]       = out_offer_valid;
    src_event[EV_OUT_SEND].job   = out_offer_job;

    src_valid[EV_ESC_SEND]       = esc_offer_valid;
    src_event[EV_ESC_SEND].job   = esc_offer_job;
  end

  ndb_seq_event_queue u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (src_valid),
      .in_event (src_event),
      .in_ready (src_ready),
      .out_valid(ev_valid),
      .out_event(ev)
  );

  assign dec.map_ready  = src_ready[EV_MAP];
  assign dec.dec_ready  = src_ready[EV_DEC];
  assign chk.res_ready  = src_ready[EV_CHECK];
  assign out.done_ready = src_ready[EV_OUT];

  // Look up the bank that the job owns
  always_comb begin
    bank_index = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_match[b] = bank_busy_q[b] && (bank_owner_q[b] == p3_event.job);
      if (bank_match[b]) bank_index = BankIdxW'(b);
    end
  end

  assign bank_owned = (bank_match != '0);
  assign event_bank_index = {p3_event.core, p3_event.bank};

  // Apply the event
  ndb_seq_ladder u_ladder (
      .valid      (p3_valid),
      .ev         (p3_event),
      .page_type  (p3_desc.page_type),
      .desc_ok    (p3_desc_ok),
      .ctrl       (p3_ctrl),
      .ctrl_ok    (p3_ctrl_ok),
      .bank_owned (bank_owned),
      .retry_count(cfg.retry_count),
      .retry_table(retry_table),
      .new_ctrl   (new_ctrl),
      .act        (act)
  );

  assign fire = p3_valid;

  // Track bank ownership
  assign release_index = act.bank_take ? event_bank_index : bank_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else if (fire) begin
      if (act.bank_take && !act.bank_release) bank_busy_q[event_bank_index] <= 1'b1;
      if (act.bank_release && !act.bank_take) bank_busy_q[bank_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && act.bank_take) bank_owner_q[event_bank_index] <= p3_event.job;
  end

  // Build the commands from the table entry
  always_comb begin
    chk_build            = '0;
    chk_build.job        = p3_event.job;
    chk_build.core       = bank_index[BankIdxW-1:BANK_ID_W];
    chk_build.bank       = bank_index[BANK_ID_W-1:0];
    chk_build.ref_tag    = p3_desc.lba[REF_TAG_W-1:0];
    chk_build.app_tag    = p3_desc.app_tag;
    chk_build.app_mask   = p3_desc.app_mask;

    out_build            = '0;
    out_build.job        = p3_event.job;
    out_build.host_tag   = p3_desc.host_tag;
    out_build.data_addr  = p3_desc.data_addr;
    out_build.meta_addr  = p3_desc.meta_addr;
    out_build.lba        = p3_desc.lba;
    out_build.core       = bank_index[BankIdxW-1:BANK_ID_W];
    out_build.bank       = bank_index[BANK_ID_W-1:0];
    out_build.erased     = p3_ctrl.erased;
    out_build.rounds     = p3_ctrl.rounds;
    out_build.iterations = p3_ctrl.iterations;

    esc_build            = '0;
    esc_build.job        = p3_event.job;
    esc_build.reason     = new_ctrl.reason;
    esc_build.rounds     = new_ctrl.rounds;
    esc_build.desc       = p3_desc;

    dec_build            = '0;
    dec_build.job        = p3_event.job;
    dec_build.round      = p3_ctrl.rounds - 1'b1;
    dec_build.sense      = p3_event.sense;
    dec_build.pbuf       = p3_event.pbuf;
    dec_build.die        = p3_desc.die;
    dec_build.page_type  = p3_desc.page_type;
  end

  // Read contexts
  ndb_seq_read_ctx #(
      .NUM_READ_CTX  (NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .round_timeout       (cfg.round_timeout),
      .free                (ctx_free),
      .gen                 (ctx_gen),
      .reserve_valid       (reserve_valid),
      .reserve_ctx         (reserve_ctx),
      .cancel_valid        (fire && act.req_cancel),
      .cancel_ctx          (p3_event.ctx),
      .open_valid          (ctx.open_valid),
      .open_ctx            (ctx.open_ctx),
      .open_job            (ctx.open_job),
      .open_sense          (ctx.open_sense),
      .open_pbuf           (ctx.open_pbuf),
      .evt_valid           (ctx.evt_valid),
      .evt_ctx             (ctx.evt_ctx),
      .evt_gen             (ctx.evt_gen),
      .evt_level           (ctx.evt_level),
      .evt_status          (ctx.evt_status),
      .evt_ones            (ctx.evt_ones),
      .evt_erased          (ctx.evt_erased),
      .rsp_valid           (rd_rsp_valid && rd_rsp_ready),
      .rsp_tag             (read_tag_t'(rd_rsp_tag)),
      .rsp_status          (rsp_status_e'(rd_rsp_status)),
      .report_valid        (report_valid),
      .report_event        (report_event),
      .report_ready        (src_ready[EV_ROUND]),
      .close_valid         (ctx.close_valid),
      .close_ctx           (ctx.close_ctx),
      .release_mask        (ctx_release_mask),
      .timeout_event       (timeout_event),
      .nand_error_event    (nand_error_event),
      .stale_response_event(stale_response_event)
  );

  assign rd_rsp_ready = rst_n;

  // Grant reads in age order
  ndb_seq_read_grant #(
      .NUM_JOBS      (NUM_JOBS),
      .NUM_READ_CTX  (NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (fire && act.req_push),
      .push_job     (p3_event.job),
      .push_sense   (new_ctrl.sense),
      .ctx_free     (ctx_free),
      .ctx_gen      (ctx_gen),
      .reserve_valid(reserve_valid),
      .reserve_ctx  (reserve_ctx),
      .offer_valid  (req_offer_valid),
      .offer_event  (req_offer_event),
      .offer_ready  (src_ready[EV_REQ_SEND]),
      .rd_credit    (rd_credit),
      .cancel_valid (fire && act.req_cancel),
      .cancel_sense (p3_event.sense),
      .cancel_pbuf  (p3_event.pbuf),
      .release_valid(fire && act.pbuf_release),
      .release_job  (p3_event.job),
      .release_mask (ctx_release_mask)
  );

  // Send the request and open its context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid_q <= 1'b0;
      ctx.open_valid <= 1'b0;
    end else begin
      rd_req_valid_q <= fire && act.req_send;
      ctx.open_valid <= fire && act.req_send;
    end
  end

  // Gate with reset so the port is quiet from the first reset cycle on
  assign rd_req_valid = rd_req_valid_q && rst_n;

  always_ff @(posedge clk) begin
    if (fire && act.req_send) begin
      rd_req_tag         <= {p3_event.gen, p3_event.ctx};
      rd_req_die         <= p3_desc.die;
      rd_req_row         <= p3_desc.row;
      rd_req_cw_index    <= p3_desc.cw_index;
      rd_req_page_type   <= p3_desc.page_type;
      rd_req_offset      <= p3_ctrl.offset;
      rd_req_sense_count <= p3_event.sense;
      ctx.open_ctx       <= p3_event.ctx;
      ctx.open_gen       <= p3_event.gen;
      ctx.open_sense     <= p3_event.sense;
      ctx.open_pbuf      <= p3_event.pbuf;
      ctx.open_job       <= p3_event.job;
    end
  end

  // Decode requests, at most one a job
  assign dec_data = dec_build;

  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH($bits(dec_cmd_t)),
      .DEPTH(NUM_JOBS)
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
  assign dec.req_pbuf      = dec_cmd.pbuf;
  assign dec.req_die       = dec_cmd.die;
  assign dec.req_page_type = dec_cmd.page_type;
  assign dec.req_member    = '0;

  // Check, output and escalation ports
  ndb_seq_port_queue #(
      .NUM_JOBS(NUM_JOBS),
      .CMD_W   ($bits(chk_cmd_t))
  ) u_chk_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.chk_push),
      .push_job    (p3_event.job),
      .offer_valid (chk_offer_valid),
      .offer_job   (chk_offer_job),
      .offer_ready (src_ready[EV_CHK_SEND]),
      .load_valid  (fire && act.chk_load),
      .load_cmd    (chk_build),
      .cancel_valid(fire && act.chk_cancel),
      .cmd_valid   (chk.cmd_valid),
      .cmd_data    (chk_data),
      .cmd_ready   (chk.cmd_ready)
  );

  assign chk_cmd          = chk_data;
  assign chk.cmd_job      = chk_cmd.job;
  assign chk.cmd_kind     = CHECK_FULL;
  assign chk.cmd_source   = SRC_HD_BANK;
  assign chk.cmd_core     = chk_cmd.core;
  assign chk.cmd_bank     = chk_cmd.bank;
  assign chk.cmd_ref_tag  = chk_cmd.ref_tag;
  assign chk.cmd_app_tag  = chk_cmd.app_tag;
  assign chk.cmd_app_mask = chk_cmd.app_mask;
  assign chk.cmd_member   = '0;

  // Stripe members are not read back yet
  logic unused_members;
  assign unused_members = ^{dec.map_member, dec.dec_member, chk.res_member};

  ndb_seq_port_queue #(
      .NUM_JOBS(NUM_JOBS),
      .CMD_W   ($bits(out_cmd_t))
  ) u_out_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.out_push),
      .push_job    (p3_event.job),
      .offer_valid (out_offer_valid),
      .offer_job   (out_offer_job),
      .offer_ready (src_ready[EV_OUT_SEND]),
      .load_valid  (fire && act.out_load),
      .load_cmd    (out_build),
      .cancel_valid(fire && act.out_cancel),
      .cmd_valid   (out.cmd_valid),
      .cmd_data    (out_data),
      .cmd_ready   (out.cmd_ready)
  );

  assign out_cmd            = out_data;
  assign out.cmd_job        = out_cmd.job;
  assign out.cmd_host_tag   = out_cmd.host_tag;
  assign out.cmd_data_addr  = out_cmd.data_addr;
  assign out.cmd_meta_addr  = out_cmd.meta_addr;
  assign out.cmd_lba        = out_cmd.lba;
  assign out.cmd_source     = SRC_HD_BANK;
  assign out.cmd_core       = out_cmd.core;
  assign out.cmd_bank       = out_cmd.bank;
  assign out.cmd_erased     = out_cmd.erased;
  assign out.cmd_soft       = 1'b0;
  assign out.cmd_rebuilt    = 1'b0;
  assign out.cmd_rounds     = out_cmd.rounds;
  assign out.cmd_iterations = out_cmd.iterations;

  ndb_seq_port_queue #(
      .NUM_JOBS(NUM_JOBS),
      .CMD_W   ($bits(esc_cmd_t))
  ) u_esc_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (fire && act.esc_push),
      .push_job    (p3_event.job),
      .offer_valid (esc_offer_valid),
      .offer_job   (esc_offer_job),
      .offer_ready (src_ready[EV_ESC_SEND]),
      .load_valid  (fire && act.esc_load),
      .load_cmd    (esc_build),
      .cancel_valid(1'b0),
      .cmd_valid   (esc.req_valid),
      .cmd_data    (esc_data),
      .cmd_ready   (esc.req_ready)
  );

  assign esc_cmd        = esc_data;
  assign esc.req_job    = esc_cmd.job;
  assign esc.req_reason = esc_cmd.reason;
  assign esc.req_rounds = esc_cmd.rounds;
  assign esc.req_desc   = esc_cmd.desc;

  // History records and bank release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist.wr_valid  <= 1'b0;
      hist.sum_valid <= 1'b0;
      dec.rel_valid  <= 1'b0;
    end else begin
      hist.wr_valid  <= fire && act.hist_wr;
      hist.sum_valid <= fire && act.sum_wr;
      dec.rel_valid  <= fire && act.bank_release;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      hist.wr_job   <= p3_event.job;
      hist.wr_round <= act.hist_round;
      hist.wr_rec   <= act.hist_rec;
      hist.sum_job  <= p3_event.job;
      hist.sum_data <= '0;
      dec.rel_core  <= release_index[BankIdxW-1:BANK_ID_W];
      dec.rel_bank  <= release_index[BANK_ID_W-1:0];
    end
  end

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events                <= '0;
      events.job_accepted   <= accept;
      events.round_issued   <= fire && act.req_send;
      events.miscorrection  <= fire && act.miscorrection;
      events.job_completed  <= fire && act.completed;
      events.timeout        <= timeout_event;
      events.nand_error     <= nand_error_event;
      events.stale_response <= stale_response_event;
    end
  end

endmodule
