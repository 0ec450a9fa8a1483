// Recovery sequencer
module ndb_sequencer
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS       = 64,
    parameter int unsigned NUM_DIES       = 16,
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
    output logic                   rd_req_qlc,
    output logic [  OFFSETS_W-1:0] rd_req_offsets,
    output logic [    SENSE_W-1:0] rd_req_sense_count,
    output logic                   rd_req_neighbor,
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
    ndb_est_if.seq     est,
    ndb_rb_if.seq      rb,
    ndb_retry_if.seq   retry,

    /* verilator lint_off UNUSEDSIGNAL */
    // The decoder and output settings go to other units
    input  cfg_t    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output events_t events
);

  logic                              rd_req_valid_q;

  // Job slots
  job_id_t                           alloc_job;
  logic                              accept;
  logic                              slot_release;

  // Event sources and the pipeline
  logic                              stored_valid;
  job_id_t                           stored_job;
  logic                              accept_empty;
  job_id_t                           accept_head;
  logic         [ EVENT_SOURCES-1:0] port_valid;
  seq_event_t   [ EVENT_SOURCES-1:0] port_event;
  logic         [ EVENT_SOURCES-1:0] src_valid;
  seq_event_t   [ EVENT_SOURCES-1:0] src_event;
  logic         [ EVENT_SOURCES-1:0] src_ready;
  logic                              ev_valid;
  seq_event_t                        ev;

  // Ladder stage
  logic                              p3_valid;
  seq_event_t                        p3_event;
  job_desc_t                         p3_desc;
  logic                              p3_soft4;
  logic                              p3_nbr;
  logic                              accept_nbr;
  cell_type_e                        p3_cell;
  logic                              p3_desc_ok;
  job_ctrl_t                         p3_ctrl;
  logic                              p3_ctrl_ok;
  job_id_t                           p2_job;
  est_answer_t                       est_answer_q;
  logic                              bank_owned;
  logic                              rb_owned;
  rebuild_sum_t                      rb_sum;
  job_ctrl_t                         new_ctrl;
  seq_action_t                       act;
  logic                              fire;

  // Read contexts and grant
  logic         [  NUM_READ_CTX-1:0] ctx_free;
  gen_t         [  NUM_READ_CTX-1:0] ctx_gen;
  logic                              reserve_valid;
  ctx_id_t                           reserve_ctx;
  logic                              report_valid;
  seq_event_t                        report_event;
  logic         [NUM_PLANE_BUFS-1:0] ctx_release_mask;
  logic                              req_offer_valid;
  seq_event_t                        req_offer_event;
  logic                              timeout_event;
  logic                              nand_error_event;
  logic                              stale_response_event;
  member_t                           open_member;
  logic         [  NUM_READ_CTX-1:0] ctx_live;

  // Responses on their way to the context table
  localparam int unsigned RspDelay = 4;

  logic        [RspDelay-1:0] rsp_valid_q;
  read_tag_t   [RspDelay-1:0] rsp_tag_q;
  rsp_status_e [RspDelay-1:0] rsp_status_q;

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

  // The neighbor of a block's last row lies in the next block, so that row never runs step 3
  assign accept_nbr = cfg.nbr_en && !last_block_row(job_desc.row, cfg.block_log2);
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
      .accept_soft4(cfg.soft4_en),
      .accept_cell (cell_type_e'(cfg.cell_type[job_desc.die])),
      .accept_nbr  (accept_nbr),
      .stored_valid(stored_valid),
      .stored_job  (stored_job),
      .ev_valid    (ev_valid),
      .ev          (ev),
      .p2_job      (p2_job),
      .p3_valid    (p3_valid),
      .p3_event    (p3_event),
      .p3_desc     (p3_desc),
      .p3_soft4    (p3_soft4),
      .p3_cell     (p3_cell),
      .p3_nbr      (p3_nbr),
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

  // Gather the event sources
  always_comb begin
    src_valid                 = port_valid;
    src_event                 = port_event;

    src_valid[EV_ACCEPT]      = !accept_empty;
    src_event[EV_ACCEPT]      = '0;
    src_event[EV_ACCEPT].kind = EV_ACCEPT;
    src_event[EV_ACCEPT].job  = accept_head;

    src_valid[EV_ROUND]       = report_valid;
    src_event[EV_ROUND]       = report_event;

    src_valid[EV_REQ_SEND]    = req_offer_valid;
    src_event[EV_REQ_SEND]    = req_offer_event;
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

  // Ask the estimator about the job one stage ahead, because its answers come late in the cycle.
  // The next entry is asked only at a decode result or a check, and the mapping pass since the
  // round's ones update outlasts the 8 cycles that the estimator needs to settle its choice.
  assign est.qry_job = p2_job;

  always_ff @(posedge clk) begin
    est_answer_q.next_valid   <= est.qry_next_valid;
    est_answer_q.next_retry   <= est.qry_next_retry;
    est_answer_q.next_offsets <= est.qry_next_offsets;
    est_answer_q.best_valid   <= est.qry_best_valid;
    est_answer_q.best_entry   <= est.qry_best_entry;
    est_answer_q.best_offsets <= est.qry_best_offsets;
    est_answer_q.best_synd    <= est.qry_best_synd;
  end

  // Apply the event
  ndb_seq_ladder u_ladder (
      .valid          (p3_valid),
      .ev             (p3_event),
      .page_type      (p3_desc.page_type),
      .cell_type      (p3_cell),
      .desc_ok        (p3_desc_ok),
      .ctrl           (p3_ctrl),
      .ctrl_ok        (p3_ctrl_ok),
      .bank_owned     (bank_owned),
      .rb_owned       (rb_owned),
      .rb_sum         (rb_sum),
      .desc_rebuild_en(p3_desc.rebuild_en),
      .soft4          (p3_soft4),
      .nbr            (p3_nbr),
      .parity_die     (p3_desc.parity_die),
      .soft_en        (cfg.soft_en),
      .rebuild_en     (cfg.rebuild_en),
      .retry_count    (cfg.retry_count),
      .first          (retry.first),
      .est            (est_answer_q),
      .new_ctrl       (new_ctrl),
      .act            (act)
  );

  assign fire = p3_valid;

  // Command ports, bank owners and their events
  ndb_seq_ports #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_ports (
      .clk       (clk),
      .rst_n     (rst_n),
      .fire      (fire),
      .act       (act),
      .p3_event  (p3_event),
      .p3_desc   (p3_desc),
      .p3_cell   (p3_cell),
      .p3_ctrl   (p3_ctrl),
      .new_ctrl  (new_ctrl),
      .bank_owned(bank_owned),
      .rb_owned  (rb_owned),
      .rb_sum    (rb_sum),
      .port_valid(port_valid),
      .port_event(port_event),
      .port_ready(src_ready),
      .dec       (dec),
      .chk       (chk),
      .out       (out),
      .esc       (esc),
      .est       (est),
      .rb        (rb)
  );

  // Delay each response to the cycle in which the table judges the plane
  // events of its port cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[RspDelay-2:0], rd_rsp_valid && rd_rsp_ready};
    end
  end

  always_ff @(posedge clk) begin
    rsp_tag_q    <= {rsp_tag_q[RspDelay-2:0], read_tag_t'(rd_rsp_tag)};
    rsp_status_q <= {rsp_status_q[RspDelay-2:0], rsp_status_e'(rd_rsp_status)};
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
      .open_member         (open_member),
      .open_sense          (ctx.open_sense),
      .open_nbr            (ctx.open_nbr),
      .open_pbuf           (ctx.open_pbuf),
      .evt_valid           (ctx.evt_valid),
      .evt_ctx             (ctx.evt_ctx),
      .evt_gen             (ctx.evt_gen),
      .evt_level           (ctx.evt_level),
      .evt_status          (ctx.evt_status),
      .evt_ones            (ctx.evt_ones),
      .evt_zeros           (ctx.evt_zeros),
      .evt_erased          (ctx.evt_erased),
      .rsp_valid           (rsp_valid_q[RspDelay-1]),
      .rsp_tag             (rsp_tag_q[RspDelay-1]),
      .rsp_status          (rsp_status_q[RspDelay-1]),
      .live                (ctx_live),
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

  // Show the ingress the live contexts, with none above the build's count
  always_comb begin
    ctx.live     = '0;
    ctx.live_gen = '0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      ctx.live[c]     = ctx_live[c];
      ctx.live_gen[c] = ctx_gen[c];
    end
  end

  // Grant reads in age order
  ndb_seq_read_grant #(
      .NUM_JOBS      (NUM_JOBS),
      .NUM_DIES      (NUM_DIES),
      .NUM_READ_CTX  (NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (fire && act.req_push),
      .push_job     (p3_event.job),
      .push_member  (p3_event.member),
      .push_sense   (act.req_sense),
      .push_nbr     (act.req_nbr),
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
      .cancel_nbr   (p3_event.nbr),
      .cancel_pbuf  (p3_event.pbuf),
      .release_valid(fire && act.pbuf_release),
      .release_owner(owner_of(p3_event.job, p3_event.member)),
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
      rd_req_die         <= p3_event.member.valid ? p3_event.member.die : p3_desc.die;
      rd_req_row         <= p3_desc.row;
      rd_req_cw_index    <= p3_desc.cw_index;
      rd_req_page_type   <= p3_desc.page_type;
      rd_req_qlc         <= p3_cell;
      rd_req_offsets     <= act.req_offsets;
      rd_req_sense_count <= p3_event.sense;
      rd_req_neighbor    <= p3_event.nbr;
      ctx.open_ctx       <= p3_event.ctx;
      ctx.open_gen       <= p3_event.gen;
      ctx.open_sense     <= p3_event.sense;
      ctx.open_nbr       <= p3_event.nbr;
      ctx.open_pbuf      <= p3_event.pbuf;
      ctx.open_job       <= p3_event.job;
      open_member        <= p3_event.member;
    end
  end


  // Estimator statistics
  page_kind_t upd_kind;

  assign upd_kind = page_kind(p3_cell, p3_desc.page_type);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est.upd_valid <= 1'b0;
    end else begin
      est.upd_valid <= fire && act.est_upd;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      est.upd_event   <= act.est_kind;
      est.upd_job     <= p3_event.job;
      est.upd_kind    <= upd_kind;
      est.upd_retry   <= act.est_retry;
      est.upd_offsets <= act.est_offsets;
      est.upd_ones    <= act.est_ones;
      est.upd_synd    <= act.est_synd;
    end
  end

  // History records, held without their reserved and pad bits, which are always zero
  round_body_t                       hist_body_q;
  logic                              hist_nbr_round_q;
  logic                              hist_nbr_erased_q;
  logic          [       ONES_W-1:0] hist_nbr_zeros_q;
  logic          [RETRY_INDEX_W-1:0] hist_entry_q;
  read_offsets_t                     hist_offsets_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist.wr_valid  <= 1'b0;
      hist.sum_valid <= 1'b0;
    end else begin
      hist.wr_valid  <= fire && act.hist_wr;
      hist.sum_valid <= fire && act.sum_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      hist.wr_job             <= p3_event.job;
      hist.wr_round           <= act.hist_round;
      hist_body_q.valid       <= act.hist_rec.valid;
      hist_body_q.erased      <= act.hist_rec.erased;
      hist_body_q.check       <= act.hist_rec.check;
      hist_body_q.converged   <= act.hist_rec.converged;
      hist_body_q.synd_weight <= act.hist_rec.synd_weight;
      hist_body_q.iterations  <= act.hist_rec.iterations;
      hist_body_q.ones        <= act.hist_rec.ones;
      hist_body_q.xfer        <= act.hist_rec.xfer;
      hist_body_q.sense       <= act.hist_rec.sense;
      hist_entry_q            <= act.hist_rec.entry;
      hist_offsets_q          <= act.hist_rec.offsets;
      hist_nbr_round_q        <= act.hist_rec.nbr_round;
      hist_nbr_erased_q       <= act.hist_rec.nbr_erased;
      hist_nbr_zeros_q        <= act.hist_rec.nbr_zeros;
      hist.sum_job            <= p3_event.job;
      hist.sum_data           <= act.sum_data;
    end
  end

  always_comb begin
    hist.wr_rec             = '0;
    hist.wr_rec.offsets     = hist_offsets_q;
    hist.wr_rec.valid       = hist_body_q.valid;
    hist.wr_rec.erased      = hist_body_q.erased;
    hist.wr_rec.check       = hist_body_q.check;
    hist.wr_rec.converged   = hist_body_q.converged;
    hist.wr_rec.synd_weight = hist_body_q.synd_weight;
    hist.wr_rec.iterations  = hist_body_q.iterations;
    hist.wr_rec.ones        = hist_body_q.ones;
    hist.wr_rec.xfer        = hist_body_q.xfer;
    hist.wr_rec.sense       = hist_body_q.sense;
    hist.wr_rec.entry       = hist_entry_q;
    hist.wr_rec.nbr_round   = hist_nbr_round_q;
    hist.wr_rec.nbr_erased  = hist_nbr_erased_q;
    hist.wr_rec.nbr_zeros   = hist_nbr_zeros_q;
  end

  // Event flags
  logic accepted_q;
  logic issued_q;
  logic miscorrection_q;
  logic completed_q;
  logic timeout_q;
  logic nand_error_q;
  logic stale_response_q;
  logic dp_error_q;
  logic table_word_bad;

  // A job table word failed its check: the descriptor on any event, the
  // control word on a job's own events once it has one
  assign table_word_bad = !p3_desc_ok
      || (!p3_ctrl_ok && !p3_event.member.valid && (p3_event.kind != EV_ACCEPT));

  // Count events, holding only the fields that the sequencer raises, because
  // the others belong to other units and would be constant flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q       <= 1'b0;
      issued_q         <= 1'b0;
      miscorrection_q  <= 1'b0;
      completed_q      <= 1'b0;
      timeout_q        <= 1'b0;
      nand_error_q     <= 1'b0;
      stale_response_q <= 1'b0;
      dp_error_q       <= 1'b0;
    end else begin
      accepted_q       <= accept;
      issued_q         <= fire && act.req_send;
      miscorrection_q  <= fire && act.miscorrection;
      completed_q      <= fire && act.completed;
      timeout_q        <= timeout_event;
      nand_error_q     <= nand_error_event;
      stale_response_q <= stale_response_event;
      dp_error_q       <= fire && table_word_bad;
    end
  end

  always_comb begin
    events                            = '0;
    events.job_accepted               = accepted_q;
    events.round_issued               = issued_q;
    events.miscorrection              = miscorrection_q;
    events.job_completed              = completed_q;
    events.timeout                    = timeout_q;
    events.nand_error                 = nand_error_q;
    events.stale_response             = stale_response_q;

    events.dp_error[DP_SRC_SEQUENCER] = dp_error_q;
  end

endmodule
