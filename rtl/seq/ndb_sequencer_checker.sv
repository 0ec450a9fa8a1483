// Recovery sequencer checker
module ndb_sequencer_checker
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_PLANE_BUFS = 16,
    parameter int unsigned NUM_DIES       = 16,
    parameter int unsigned NUM_READ_CTX   = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               job_ready,
    input logic                               accept,
    input job_id_t                            alloc_job,
    input job_desc_t                          job_desc,
    input cfg_t                               cfg,
    input read_offsets_t [    PAGE_KINDS-1:0] retry_first,
    input logic                               rd_req_valid,
    input logic          [   PAGE_TYPE_W-1:0] rd_req_page_type,
    input logic                               rd_req_qlc,
    input logic          [     OFFSETS_W-1:0] rd_req_offsets,
    input logic          [       SENSE_W-1:0] rd_req_sense_count,
    input logic                               rd_req_neighbor,
    input logic                               rd_rsp_valid,
    input logic                               rd_rsp_ready,
    input logic          [         TAG_W-1:0] rd_rsp_tag,
    input logic          [ EVENT_SOURCES-1:0] src_valid,
    input logic          [ EVENT_SOURCES-1:0] src_ready,
    input logic                               fire,
    input seq_event_t                         p3_event,
    input logic                               p3_desc_ok,
    input job_desc_t                          p3_desc,
    input cell_type_e                         p3_cell,
    input logic                               p3_ctrl_ok,
    input job_ctrl_t                          p3_ctrl,
    input logic                               p3_soft4,
    input job_ctrl_t                          new_ctrl,
    input seq_action_t                        act,
    input logic                               bank_owned,
    input logic          [ RETRY_INDEX_W-1:0] est_next_retry,
    input read_offsets_t                      est_next_offsets,
    input logic                               est_upd,
    input est_upd_e                           est_kind,
    input job_id_t                            est_job,
    input page_kind_t                         est_upd_kind,
    input logic                               dec_req_valid,
    input job_id_t                            dec_req_job,
    input cell_type_e                         dec_req_cell,
    input logic                               dec_req_nbr,
    input member_t                            dec_req_member,
    input logic                               esc_req_valid,
    input job_id_t                            esc_req_job,
    input esc_reason_e                        esc_req_reason,
    input cell_type_e                         esc_req_cell,
    input logic                               refit_valid,
    input logic                               refit_ready,
    input job_id_t                            refit_job,
    input cell_type_e                         refit_cell,
    input sense_count_e                       refit_sense,
    input logic                               refit_nbr,
    input pbuf_id_t      [    MAX_PLANES-1:0] refit_pbuf,
    input logic          [NUM_PLANE_BUFS-1:0] pbuf_busy,
    input owner_t                             pbuf_owner          [NUM_PLANE_BUFS],
    input logic                               mrd_valid,
    input logic                               mrd_ready,
    input job_id_t                            mrd_job,
    input logic          [         DIE_W-1:0] mrd_die,
    input logic                               mres_valid,
    input job_id_t                            mres_job,
    input logic          [         DIE_W-1:0] mres_die,
    input logic                               start_valid,
    input logic                               start_ready,
    input job_id_t                            start_job,
    input logic                               free_valid,
    input logic                               open_valid,
    input ctx_id_t                            open_ctx,
    input gen_t                               open_gen,
    input job_id_t                            open_job,
    input member_t                            open_member,
    input logic                               open_nbr,
    input logic                               evt_valid,
    input ctx_id_t                            evt_ctx,
    input gen_t                               evt_gen,
    input logic          [       LEVEL_W-1:0] evt_level,
    input xfer_status_e                       evt_status,
    input logic          [        ONES_W-1:0] evt_zeros,
    input logic                               evt_erased,
    input logic                               close_valid,
    input ctx_id_t                            close_ctx,
    input logic          [  MAX_READ_CTX-1:0] live,
    input gen_t          [  MAX_READ_CTX-1:0] live_gen,
    input logic          [  NUM_READ_CTX-1:0] ctx_free,
    input logic          [  NUM_READ_CTX-1:0] ctx_settled,
    input seq_event_t                         report_event,
    input logic                               stale_response_event,
    input logic                               hist_wr_valid,
    input round_rec_t                         hist_wr_rec
);

  localparam int unsigned NextSettle = 8;
  localparam int unsigned AgeW = 4;
  localparam int unsigned JobSlots = 2 ** JOB_ID_W;
  localparam int unsigned BufSlots = 2 ** PBUF_ID_W;
  localparam int unsigned DieSlots = 2 ** DIE_W;
  localparam int unsigned CtxSlots = 2 ** CTX_ID_W;
  localparam int unsigned Activities = 14;

  logic                                event_holds;
  logic                                refit_owned;
  logic                                load_owned;
  logic            [         AgeW-1:0] next_age_q       [JobSlots];
  logic            [     BufSlots-1:0] busy_all;
  owner_t                              owner_all        [BufSlots];
  owner_t                              event_owner;
  logic            [     DieSlots-1:0] member_busy_q;
  job_id_t                             member_job_q     [DieSlots];
  logic                                job_members;

  // Neighbor plane of each open read context, as the ingress reported it
  gen_t                                ctx_gen_q        [CtxSlots];
  job_id_t                             ctx_job_q        [CtxSlots];
  logic                                ctx_own_q        [CtxSlots];
  logic                                ctx_nbr_q        [CtxSlots];
  logic            [       ONES_W-1:0] ctx_zeros_q      [CtxSlots];
  logic                                ctx_erased_q     [CtxSlots];
  logic            [       ONES_W-1:0] round_zeros_q    [JobSlots];
  logic                                round_erased_q   [JobSlots];
  logic                                rec_check_q;
  logic            [       ONES_W-1:0] rec_zeros_q;
  logic                                rec_erased_q;

  // Ladder state of each job, kept from the events and actions alone
  event_kind_e                         awaited_q        [JobSlots];
  round_t                              sent_q           [JobSlots];
  sense_count_e                        asked_sense_q    [JobSlots];
  sense_count_e                        read_sense_q     [JobSlots];
  logic            [RETRY_INDEX_W-1:0] read_entry_q     [JobSlots];
  read_offsets_t                       read_offsets_q   [JobSlots];
  logic            [RETRY_INDEX_W-1:0] planned_entry_q  [JobSlots];
  read_offsets_t                       planned_offsets_q[JobSlots];
  logic            [RETRY_INDEX_W-1:0] retries_q        [JobSlots];
  logic            [RETRY_ENTRIES-1:0] tried_q          [JobSlots];
  logic                                best_valid_q     [JobSlots];
  logic            [       SYND_W-1:0] best_synd_q      [JobSlots];
  logic            [RETRY_INDEX_W-1:0] best_entry_q     [JobSlots];
  read_offsets_t                       best_offsets_q   [JobSlots];
  logic                                deep_q           [JobSlots];
  logic                                may_nbr_q        [JobSlots];
  logic                                asked_nbr_q      [JobSlots];
  logic                                read_nbr_q       [JobSlots];
  logic                                nbr_erased_q     [JobSlots];
  logic                                round_nbr_q      [JobSlots];
  cell_type_e                          cell_q           [JobSlots];
  logic                                rebuilding_q     [JobSlots];

  // The event's job as the checker sees it
  job_id_t                             job;
  logic                                own;
  logic                                clean;
  logic                                rebuilding;
  logic                                deep;
  logic                                may_nbr;
  logic                                read_nbr;
  logic                                next_nbr;
  logic                                round_owned;
  logic                                round_distinct;
  logic                                req_nbr_q;
  round_t                              used;
  sense_count_e                        read_sense;
  sense_count_e                        deepest;
  cell_type_e                          cell_type;
  page_kind_t                          kind;
  logic                                legal;
  read_offsets_t                       first_copy;
  page_kind_t                          req_kind_q;
  cell_type_e                          req_cell_q;
  page_kind_t                          upd_kind_q;
  threshold_mask_t                     req_mask;
  logic            [RETRY_INDEX_W-1:0] retry_limit;
  logic                                hard_room;
  logic                                failed;
  logic                                moved;
  logic                                read_left;
  sense_count_e                        next_sense;
  logic                                ladder_end;
  logic                                rebuild_allowed;
  logic                                decoded;
  logic            [       SYND_W-1:0] decode_weight;
  logic                                decode_best;
  logic            [RETRY_INDEX_W-1:0] best_entry_now;
  read_offsets_t                       best_offsets_now;
  logic                                hard_retry;
  logic                                req_sent_q;
  read_offsets_t                       upd_copy;
  read_offsets_t                       req_offsets_q;
  logic            [   Activities-1:0] started;
  event_kind_e                         next_kind;
  logic                                table_read_bad;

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
    refit_owned    = 1'b1;
    load_owned     = 1'b1;
    round_owned    = 1'b1;
    round_distinct = 1'b1;
    for (int l = 0; l < MAX_PLANES; l++) begin
      if ((l < MAX_LEVELS) ? (l < int'(refit_sense)) : refit_nbr) begin
        if (!busy_all[refit_pbuf[l]] || (owner_all[refit_pbuf[l]] != {1'b0, refit_job})) begin
          refit_owned = 1'b0;
        end
      end
      if ((l < MAX_LEVELS) ? (l < int'(p3_ctrl.sense)) : (p3_ctrl.step == STEP_NBR)) begin
        if (!busy_all[p3_ctrl.pbuf[l]] || (owner_all[p3_ctrl.pbuf[l]] != {1'b0, p3_event.job})) begin
          load_owned = 1'b0;
        end
      end
      if ((l < MAX_LEVELS) ? (l < int'(p3_event.sense)) : 1'b1) begin
        if (!busy_all[p3_event.pbuf[l]] || (owner_all[p3_event.pbuf[l]] != {1'b0, p3_event.job})) begin
          round_owned = 1'b0;
        end
        for (int m = 0; m < l; m++) begin
          if (((m < MAX_LEVELS) ? (m < int'(p3_event.sense)) : 1'b1)
              && (p3_event.pbuf[m] == p3_event.pbuf[l])) begin
            round_distinct = 1'b0;
          end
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

  // Follow each read context from its open, keeping the neighbor plane that
  // arrived while its tag was live
  always_ff @(posedge clk) begin
    if (evt_valid && live[evt_ctx] && (live_gen[evt_ctx] == evt_gen) && (evt_status == XFER_OK)
        && ctx_nbr_q[evt_ctx] && (evt_level == LEVEL_W'(PLANE_NEIGHBOR))) begin
      ctx_zeros_q[evt_ctx]  <= evt_zeros;
      ctx_erased_q[evt_ctx] <= evt_erased;
    end
    if (open_valid) begin
      ctx_gen_q[open_ctx]    <= open_gen;
      ctx_job_q[open_ctx]    <= open_job;
      ctx_own_q[open_ctx]    <= !open_member.valid;
      ctx_nbr_q[open_ctx]    <= open_nbr;
      ctx_zeros_q[open_ctx]  <= '0;
      ctx_erased_q[open_ctx] <= 1'b0;
    end
  end

  // Time each open round from its request, its age being 1 in the cycle after the request
  localparam int unsigned RoundAgeW = TIMEOUT_W + 2;
  localparam int unsigned JudgeDelay = 4;

  logic      [ CtxSlots-1:0] opened_q;
  logic      [RoundAgeW-1:0] age_q            [CtxSlots];
  logic      [RoundAgeW-1:0] limit_q          [CtxSlots];
  logic      [ CtxSlots-1:0] expect_timeout_q;
  logic      [ CtxSlots-1:0] free_all;
  logic      [ CtxSlots-1:0] settled_all;
  read_tag_t                 port_tag;
  logic                      rsp_late;

  assign free_all = CtxSlots'(ctx_free);
  assign settled_all = CtxSlots'(ctx_settled);
  assign port_tag = read_tag_t'(rd_rsp_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_q         <= '0;
      expect_timeout_q <= '0;
      for (int c = 0; c < CtxSlots; c++) begin
        age_q[c]   <= '0;
        limit_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CtxSlots; c++) begin
        if (age_q[c] != '1) age_q[c] <= age_q[c] + 1'b1;

        // A round still open when the table judges its first late port cycle must time out
        if (opened_q[c] && !free_all[c] && !settled_all[c]
            && (age_q[c] == limit_q[c] + RoundAgeW'(JudgeDelay + 1))) begin
          expect_timeout_q[c] <= 1'b1;
        end
      end
      if (open_valid) begin
        opened_q[open_ctx]         <= 1'b1;
        expect_timeout_q[open_ctx] <= 1'b0;
        age_q[open_ctx]            <= RoundAgeW'(1);
        limit_q[open_ctx]          <= RoundAgeW'(cfg.round_timeout);
      end
      if (close_valid) opened_q[close_ctx] <= 1'b0;
    end
  end

  // A response taken after its round's time-out
  assign rsp_late = rd_rsp_valid && rd_rsp_ready && opened_q[port_tag.ctx]
      && (ctx_gen_q[port_tag.ctx] == port_tag.gen) && (age_q[port_tag.ctx] > limit_q[port_tag.ctx]);

  // Show a context live only while its round is open, before its time-out, and only in the build
  for (genvar c = 0; c < MAX_READ_CTX; c++) begin : g_live
    if (c < NUM_READ_CTX) begin : g_ctx
      assert property (@(posedge clk) disable iff (!rst_n)
          live[c] |-> opened_q[c] && (live_gen[c] == ctx_gen_q[c]))
      else $error("ndb_sequencer: context %0d live while its round is not open", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          live[c] |-> (age_q[c] <= limit_q[c] + RoundAgeW'(JudgeDelay)))
      else $error("ndb_sequencer: context %0d live after its time-out", c);
    end else begin : g_none
      assert property (@(posedge clk) disable iff (!rst_n) !live[c] && (live_gen[c] == '0))
      else $error("ndb_sequencer: context %0d live beyond the build", c);
    end
  end

  // An item taken after the time-out never changes the round's outcome
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> ((report_event.xfer == XFER_TIMEOUT) == expect_timeout_q[close_ctx]))
  else
    $error(
        "ndb_sequencer: context %0d settled with status %0d against its time-out",
        close_ctx,
        report_event.xfer
    );

  assert property (@(posedge clk) disable iff (!rst_n) rsp_late |-> ##(JudgeDelay + 1) stale_response_event)
  else $error("ndb_sequencer: response taken after its time-out not dropped");

  // Plane statuses fit the three bits that a read context holds
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> (evt_status <= XFER_TIMEOUT))
  else $error("ndb_sequencer: plane event with transfer status %0d", evt_status);

  // Hand the neighbor plane to the job when its own round closes
  always_ff @(posedge clk) begin
    if (close_valid && ctx_own_q[close_ctx]) begin
      round_zeros_q[ctx_job_q[close_ctx]]  <= ctx_zeros_q[close_ctx];
      round_erased_q[ctx_job_q[close_ctx]] <= ctx_erased_q[close_ctx];
    end
  end

  // Cycles since the last update that moves the job's next entry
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

  // Classify the event by the ladder rules
  assign job = p3_event.job;
  assign own = fire && !p3_event.member.valid;
  assign clean = p3_desc_ok && p3_ctrl_ok && !p3_ctrl.table_err;
  assign rebuilding = rebuilding_q[job];
  assign deep = deep_q[job];
  assign may_nbr = may_nbr_q[job];
  assign read_nbr = read_nbr_q[job];
  assign used = sent_q[job];
  assign read_sense = read_sense_q[job];
  assign deepest = deep ? SENSE_SOFT4 : SENSE_SOFT3;
  assign cell_type = cell_q[job];
  assign kind = page_kind(cell_type, p3_desc.page_type);
  assign legal = page_legal(cell_type, p3_desc.page_type);
  assign first_copy = retry_first[kind];
  assign retry_limit = (cfg.retry_count > RETRY_INDEX_W'(MAX_HARD_RETRIES)) ?
      RETRY_INDEX_W'(MAX_HARD_RETRIES) : cfg.retry_count;

  // A new hard entry leaves a round for every soft read of step 2 and for step 3
  assign hard_room = (retries_q[job] < retry_limit)
      && (int'(used) + 1 + (deep ? 3 : 2) + (may_nbr ? 1 : 0) <= int'(MAX_ROUNDS));

  // Rounds that failed on the channel or the data path, and decodes that move the job on
  assign failed = own && clean && (((p3_event.kind == EV_ROUND) && (p3_event.xfer != XFER_OK))
      || ((p3_event.kind == EV_MAP) && p3_event.dp_error)
      || ((p3_event.kind == EV_DEC) && p3_event.result.dp_error)
      || ((p3_event.kind == EV_CHECK) && !rebuilding && (p3_event.check == CHK_DP_ERR)));
  assign moved = own && clean && (((p3_event.kind == EV_DEC) && !p3_event.result.dp_error
      && !p3_event.result.converged) || ((p3_event.kind == EV_CHECK) && !rebuilding
      && (p3_event.check != CHK_PASS) && (p3_event.check != CHK_DP_ERR)));

  // Pick the next read of a failed or moved round
  always_comb begin
    next_sense = SENSE_NONE;
    next_nbr   = 1'b0;
    if (failed) begin
      next_sense = read_sense;
      next_nbr   = read_nbr;
    end else if (!read_nbr) begin
      unique case (read_sense)
        SENSE_HARD: begin
          if (hard_room) next_sense = SENSE_HARD;
          else if (cfg.soft_en) next_sense = SENSE_SOFT2;
        end
        SENSE_SOFT2: next_sense = SENSE_SOFT3;
        SENSE_SOFT3: begin
          if (deep) next_sense = SENSE_SOFT4;
          else if (may_nbr) next_sense = SENSE_SOFT3;
          next_nbr = !deep && may_nbr;
        end
        SENSE_SOFT4: begin
          if (may_nbr) next_sense = SENSE_SOFT4;
          next_nbr = may_nbr;
        end
        default: next_sense = SENSE_NONE;
      endcase
    end
  end

  assign read_left = (next_sense != SENSE_NONE) && (used < round_t'(MAX_ROUNDS));
  assign ladder_end = (failed || moved) && !read_left;
  assign rebuild_allowed = cfg.rebuild_en && p3_desc.rebuild_en && !rebuilding;

  // Best decode so far, this event's included
  assign decoded = own && clean && (p3_event.kind == EV_DEC) && !p3_event.result.dp_error;
  assign decode_weight = p3_event.result.converged ? '0 : p3_event.result.synd_weight;
  assign decode_best = decoded && (!best_valid_q[job] || (decode_weight < best_synd_q[job]));
  assign best_entry_now = decode_best ? read_entry_q[job] : best_entry_q[job];
  assign best_offsets_now = decode_best ? read_offsets_q[job] : best_offsets_q[job];
  assign hard_retry = moved && act.req_push && (read_sense == SENSE_HARD)
      && (act.req_sense == SENSE_HARD);

  // Activity that the event starts, and the event that ends it
  assign started = {
    act.slot_release,
    act.req_push,
    act.req_send,
    act.dec_push,
    (p3_event.kind == EV_MAP) && !p3_event.dp_error,
    act.chk_push,
    act.chk_load,
    act.refit_push,
    act.refit_load,
    act.out_push,
    act.out_load,
    act.esc_push,
    act.esc_load,
    act.rb_push
  };

  always_comb begin
    next_kind = EV_ACCEPT;
    if (act.req_push) next_kind = EV_REQ_SEND;
    if (act.req_send) next_kind = EV_ROUND;
    if (act.dec_push) next_kind = EV_MAP;
    if ((p3_event.kind == EV_MAP) && !p3_event.dp_error) next_kind = EV_DEC;
    if (act.chk_push) next_kind = EV_CHK_SEND;
    if (act.chk_load) next_kind = EV_CHECK;
    if (act.refit_push) next_kind = EV_REFIT_SEND;
    if (act.refit_load) next_kind = EV_REFIT;
    if (act.out_push) next_kind = EV_OUT_SEND;
    if (act.out_load) next_kind = EV_OUT;
    if (act.esc_push) next_kind = EV_ESC_SEND;
    if (act.esc_load) next_kind = EV_ESC_DONE;
    if (act.rb_push) next_kind = EV_RB_DONE;
  end

  assign table_read_bad = own && !p3_desc_ok && (p3_event.kind != EV_OUT);

  // Sample the deepest soft read and the die's cell type at acceptance
  always_ff @(posedge clk) begin
    if (accept) begin
      deep_q[alloc_job] <= cfg.soft4_en;
      may_nbr_q[alloc_job] <= cfg.nbr_en && !last_block_row(job_desc.row, cfg.block_log2);
      cell_q[alloc_job] <= cell_type_e'(cfg.cell_type[job_desc.die]);
    end
  end

  // Follow each job through its activities and reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < JobSlots; j++) begin
        awaited_q[j]    <= EV_ACCEPT;
        sent_q[j]       <= '0;
        retries_q[j]    <= '0;
        best_valid_q[j] <= 1'b0;
        rebuilding_q[j] <= 1'b0;
        tried_q[j]      <= '0;
      end
    end else if (own) begin
      awaited_q[job] <= next_kind;

      // Plan the copy of every read: entry 0, the estimator's next entry, the best entry, or
      // the copy of the round before for a failed round and the deeper soft reads
      if (p3_event.kind == EV_ACCEPT) begin
        sent_q[job]            <= '0;
        retries_q[job]         <= '0;
        tried_q[job]           <= RETRY_ENTRIES'(1);
        best_valid_q[job]      <= 1'b0;
        best_entry_q[job]      <= '0;
        best_offsets_q[job]    <= first_copy;
        rebuilding_q[job]      <= 1'b0;
        planned_entry_q[job]   <= '0;
        planned_offsets_q[job] <= first_copy;
      end else if (act.req_push && failed) begin
        planned_entry_q[job]   <= read_entry_q[job];
        planned_offsets_q[job] <= read_offsets_q[job];
      end else if (hard_retry) begin
        retries_q[job]               <= retries_q[job] + 1'b1;
        tried_q[job][new_ctrl.entry] <= 1'b1;
        planned_entry_q[job]         <= est_next_retry;
        planned_offsets_q[job]       <= est_next_offsets;
      end else if (act.req_push && moved && (read_sense == SENSE_HARD)) begin
        planned_entry_q[job]   <= best_entry_now;
        planned_offsets_q[job] <= best_offsets_now;
      end else if (act.req_push) begin
        planned_entry_q[job]   <= read_entry_q[job];
        planned_offsets_q[job] <= read_offsets_q[job];
      end

      if (act.req_push) begin
        asked_sense_q[job] <= act.req_sense;
        asked_nbr_q[job]   <= act.req_nbr;
      end
      if (act.req_send) begin
        sent_q[job]         <= sent_q[job] + 1'b1;
        read_sense_q[job]   <= asked_sense_q[job];
        read_nbr_q[job]     <= asked_nbr_q[job];
        read_entry_q[job]   <= planned_entry_q[job];
        read_offsets_q[job] <= act.req_offsets;
      end
      if (decode_best) begin
        best_valid_q[job]   <= 1'b1;
        best_synd_q[job]    <= decode_weight;
        best_entry_q[job]   <= read_entry_q[job];
        best_offsets_q[job] <= read_offsets_q[job];
      end
      if (p3_event.kind == EV_ROUND) begin
        nbr_erased_q[job] <= p3_event.nbr_erased;
        round_nbr_q[job]  <= p3_event.nbr;
      end
      if (act.rb_push) rebuilding_q[job] <= 1'b1;
      if (act.slot_release) sent_q[job] <= '0;
    end
  end

  // Step order of the ladder, deeper soft reads only at depth 4
  function automatic logic step_follows(step_e from, step_e to, logic four);
    if (to == from || to == STEP_REBUILD) return 1'b1;
    unique case (from)
      STEP_HARD:  return to == STEP_SOFT2;
      STEP_SOFT2: return to == STEP_SOFT3;
      STEP_SOFT3: return (four && (to == STEP_SOFT4)) || (to == STEP_NBR);
      STEP_SOFT4: return to == STEP_NBR;
      default:    return 1'b0;
    endcase
  endfunction

  // No port accepts or offers during reset, once one edge of it has cleared the registers
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !job_ready && !rd_req_valid && !rd_rsp_ready)
  else $error("ndb_sequencer: port active during reset");

  // Only offered events are taken
  assert property (@(posedge clk) disable iff (!rst_n) (src_ready & ~src_valid) == '0)
  else $error("ndb_sequencer: event source %b taken while idle", src_ready & ~src_valid);

  // An event comes only for the activity that its job has in flight
  assert property (@(posedge clk) disable iff (!rst_n) own |-> (p3_event.kind == awaited_q[job]))
  else
    $error(
        "ndb_sequencer: event %s for job %0d, which waits for %s",
        p3_event.kind.name(),
        job,
        awaited_q[job].name()
    );

  // Every event ends its activity and starts exactly one more, or frees the slot
  assert property (@(posedge clk) disable iff (!rst_n) own |-> ($countones(started) == 1))
  else
    $error(
        "ndb_sequencer: event %s of job %0d starts activities %b",
        p3_event.kind.name(),
        job,
        started
    );

  // A slot is freed only at the end of an escalation or a host write that went through
  assert property (@(posedge clk) disable iff (!rst_n)
      own && ((p3_event.kind == EV_ESC_DONE)
      || ((p3_event.kind == EV_OUT) && (p3_event.out_status == OUT_OK))) |-> act.slot_release)
  else $error("ndb_sequencer: job %0d keeps its slot after its end", job);

  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.slot_release |-> (p3_event.kind == EV_ESC_DONE)
      || ((p3_event.kind == EV_OUT) && (p3_event.out_status == OUT_OK)))
  else $error("ndb_sequencer: job %0d freed at event %s", job, p3_event.kind.name());

  // A slot is freed only with no bank left
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.slot_release |-> (!bank_owned || act.bank_release))
  else $error("ndb_sequencer: job %0d freed while owning a bank", p3_event.job);

  // A slot is freed only with no member read of its rebuild in flight
  assert property (@(posedge clk) disable iff (!rst_n) fire && act.slot_release |-> !job_members)
  else $error("ndb_sequencer: job %0d freed with member reads in flight", p3_event.job);

  // A job starts with a hard read at retry-table entry 0
  assert property (@(posedge clk) disable iff (!rst_n)
      own && (p3_event.kind == EV_ACCEPT) && p3_desc_ok && legal
      |-> act.req_push && (act.req_sense == SENSE_HARD) && (new_ctrl.step == STEP_HARD))
  else $error("ndb_sequencer: job %0d does not start with a hard read", job);

  // A top page on a TLC die escalates at once with reason 6, no round and no estimator start
  assert property (@(posedge clk) disable iff (!rst_n)
      own && (p3_event.kind == EV_ACCEPT) && p3_desc_ok && !legal
      |-> act.esc_push && (new_ctrl.reason == ESC_PAGE_TYPE) && (new_ctrl.rounds == '0)
      && !act.req_push && !act.rb_push && !act.est_upd && !act.hist_wr)
  else $error("ndb_sequencer: job %0d with page type 3 on a TLC die goes on", job);

  // No read of any kind leaves for a page that the die does not have
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_desc_ok && (act.req_push || act.req_send) |-> legal)
  else $error("ndb_sequencer: job %0d reads page type 3 on a TLC die", job);

  // The stored cell type is the one sampled at acceptance
  assert property (@(posedge clk) disable iff (!rst_n) fire && p3_desc_ok |-> (p3_cell == cell_type))
  else
    $error("ndb_sequencer: job %0d reads cell type %0d, accepted as %0d", job, p3_cell, cell_type);

  // A read is asked only at the start, after a failed round or after a decode that moves on
  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.req_push |-> (p3_event.kind == EV_ACCEPT) || failed || moved)
  else $error("ndb_sequencer: job %0d asks for a read at event %s", job, p3_event.kind.name());

  // A failed round is retried at the same step while a round is left
  assert property (@(posedge clk) disable iff (!rst_n)
      failed && read_left |-> act.req_push && (act.req_sense == read_sense)
      && (act.req_nbr == read_nbr))
  else $error("ndb_sequencer: job %0d does not retry its failed %0d-level round", job, read_sense);

  // A failed decode or a miscorrection moves the job to its next read
  assert property (@(posedge clk) disable iff (!rst_n)
      moved && read_left |-> act.req_push && (act.req_sense == next_sense)
      && (act.req_nbr == next_nbr))
  else
    $error(
        "ndb_sequencer: job %0d after %0d rounds asks for sense %0d, the ladder's next is %0d",
        job,
        used,
        act.req_sense,
        next_sense
    );

  // A new hard entry is one that the job has not tried
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_retry |-> (new_ctrl.entry != '0) && !tried_q[job][new_ctrl.entry])
  else $error("ndb_sequencer: job %0d retries entry %0d again", job, new_ctrl.entry);

  // Every read of the job's own die sends the copy that the ladder planned for it
  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.req_send |-> (act.req_offsets == planned_offsets_q[job]))
  else
    $error(
        "ndb_sequencer: job %0d reads with offsets %h, the ladder's copy is %h",
        job,
        act.req_offsets,
        planned_offsets_q[job]
    );

  // A round's record names the entry and holds the offsets that its request sent, unless its
  // control word was lost
  assert property (@(posedge clk) disable iff (!rst_n)
      own && p3_ctrl_ok && !p3_ctrl.table_err && act.hist_wr |-> (act.hist_rec.offsets == read_offsets_q[job])
      && (act.hist_rec.entry == read_entry_q[job]) && (act.hist_rec.entry_pad == '0))
  else
    $error(
        "ndb_sequencer: job %0d records entry %0d offsets %h, the round sent entry %0d offsets %h",
        job,
        act.hist_rec.entry,
        act.hist_rec.offsets,
        read_entry_q[job],
        read_offsets_q[job]
    );

  // Round statistics carry the round's copy, the start that of entry 0 and a new entry the copy
  // that its first read sends
  always_comb begin
    upd_copy = read_offsets_q[job];
    if (p3_event.kind == EV_ACCEPT) upd_copy = first_copy;
    if (act.req_send) upd_copy = act.req_offsets;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.est_upd |-> (act.est_offsets == upd_copy))
  else $error("ndb_sequencer: job %0d reports offsets %h to the estimator", job, act.est_offsets);

  // Member reads: a hard read, then one soft read at the job's deepest sense count
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid && (p3_event.kind == EV_MRD)
      |-> act.req_push && (act.req_sense == ((p3_event.sense == SENSE_HARD) ? SENSE_HARD : deepest)))
  else $error("ndb_sequencer: member read of job %0d at sense %0d", job, act.req_sense);

  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid && act.req_send && p3_desc_ok |-> (act.req_offsets == first_copy))
  else $error("ndb_sequencer: member read of job %0d with offsets %h", job, act.req_offsets);

  // The port sends exactly the copy, 0 on thresholds that the job's page kind does not have,
  // and the job's cell type
  always_ff @(posedge clk) begin
    req_sent_q    <= rst_n && fire && act.req_send;
    req_offsets_q <= act.req_offsets;
    req_kind_q    <= kind;
    req_cell_q    <= cell_type;
  end

  assign req_mask = threshold_mask(req_kind_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> req_sent_q && (rd_req_offsets == req_offsets_q))
  else
    $error("ndb_sequencer: request offsets %h, the ladder sent %h", rd_req_offsets, req_offsets_q);

  for (genvar t = 0; t < THRESHOLDS; t++) begin : g_absent_threshold
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid && !req_mask[t] |-> (rd_req_offsets[t*OFFSET_W+:OFFSET_W] == '0))
    else $error("ndb_sequencer: request offset %0d set on a page without that threshold", t);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> (rd_req_qlc == req_cell_q))
  else $error("ndb_sequencer: request cell type %0d, the job sampled %0d", rd_req_qlc, req_cell_q);

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> page_legal(
      cell_type_e'(rd_req_qlc), page_type_e'(rd_req_page_type)
  ))
  else $error("ndb_sequencer: request for page type 3 of a TLC die");

  // Estimator updates name the job's page kind
  always_ff @(posedge clk) begin
    if (fire) upd_kind_q <= kind;
  end

  assert property (@(posedge clk) disable iff (!rst_n) est_upd |-> (est_upd_kind == upd_kind_q))
  else $error("ndb_sequencer: update of job %0d names page kind %0d", est_job, est_upd_kind);

  // Decode, refit and escalation requests carry the cell type that the job sampled. A report
  // with reason 5 carries whatever its corrupted descriptor word held.
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_req_valid |-> (dec_req_cell == cell_q[dec_req_job]))
  else
    $error(
        "ndb_sequencer: decode request of job %0d with cell type %0d", dec_req_job, dec_req_cell
    );

  // Neighbor tables only for a job's own neighbor round whose neighbor row is not erased
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_req_valid |-> (dec_req_nbr == (!dec_req_member.valid && round_nbr_q[dec_req_job]
          && !nbr_erased_q[dec_req_job])))
  else
    $error(
        "ndb_sequencer: decode request of job %0d with neighbor flag %0d", dec_req_job, dec_req_nbr
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      refit_valid |-> (refit_cell == cell_q[refit_job]))
  else $error("ndb_sequencer: refit of job %0d with cell type %0d", refit_job, refit_cell);

  assert property (@(posedge clk) disable iff (!rst_n)
      esc_req_valid && (esc_req_reason != ESC_DESC_ERR) |-> (esc_req_cell == cell_q[esc_req_job]))
  else $error("ndb_sequencer: escalation of job %0d with cell type %0d", esc_req_job, esc_req_cell);

  // A used-up ladder goes on to the rebuild when enabled, or escalates with reason 1
  assert property (@(posedge clk) disable iff (!rst_n)
      ladder_end |-> !act.req_push && (rebuild_allowed ? act.rb_push :
      (act.esc_push && (new_ctrl.reason == ESC_LADDER_DONE))))
  else $error("ndb_sequencer: job %0d leaves a used-up ladder wrongly", job);

  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.rb_push |-> ladder_end && rebuild_allowed)
  else $error("ndb_sequencer: job %0d asks for a rebuild that is not its turn", job);

  // Steps follow the ladder's order
  assert property (@(posedge clk) disable iff (!rst_n)
      own && act.ctrl_we && p3_ctrl_ok && (p3_event.kind != EV_ACCEPT)
      |-> step_follows(
      p3_ctrl.step, new_ctrl.step, deep
  ))
  else
    $error(
        "ndb_sequencer: job %0d moves from step %s to %s",
        job,
        p3_ctrl.step.name(),
        new_ctrl.step.name()
    );

  // An erased hard plane ends the job at once
  assert property (@(posedge clk) disable iff (!rst_n)
      own && clean && (p3_event.kind == EV_ROUND) && (p3_event.xfer == XFER_OK) && p3_event.erased
      |-> act.out_push)
  else $error("ndb_sequencer: job %0d goes on after an erased page", job);

  // A soft success is refitted before its output, a hard one goes out at once, and so does a
  // neighbor read of an erased neighbor row, with every plane returned
  assert property (@(posedge clk) disable iff (!rst_n)
      own && clean && (p3_event.kind == EV_CHECK) && !rebuilding && (p3_event.check == CHK_PASS)
      |-> (((read_sense == SENSE_HARD) || (read_nbr && nbr_erased_q[job])) ? act.out_push :
      act.refit_push))
  else $error("ndb_sequencer: job %0d after a %0d-level success", job, read_sense);

  assert property (@(posedge clk) disable iff (!rst_n)
      own && clean && (p3_event.kind == EV_CHECK) && !rebuilding && (p3_event.check == CHK_PASS)
      && read_nbr && nbr_erased_q[job] |-> act.pbuf_release)
  else $error("ndb_sequencer: job %0d keeps the planes of an erased-neighbor success", job);

  // Step 3 only for a job that may run it, never for a member read
  assert property (@(posedge clk) disable iff (!rst_n) own && act.req_push && act.req_nbr |-> may_nbr)
  else $error("ndb_sequencer: job %0d asks for a neighbor read that it may not run", job);

  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid |-> !act.req_nbr && !(act.req_send && p3_event.nbr))
  else $error("ndb_sequencer: neighbor read for a member of job %0d", job);

  // A neighbor read goes out at sense count 3 or 4, as the ladder asked
  always_ff @(posedge clk) begin
    req_nbr_q <= p3_event.nbr;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_neighbor == req_nbr_q))
  else $error("ndb_sequencer: request neighbor flag differs from the ladder's");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && rd_req_neighbor |-> (rd_req_sense_count == SENSE_W'(SENSE_SOFT3))
      || (rd_req_sense_count == SENSE_W'(SENSE_SOFT4)))
  else $error("ndb_sequencer: neighbor read with sense count %0d", rd_req_sense_count);

  // A neighbor round owns six distinct buffers, or five at sense count 3
  assert property (@(posedge clk) disable iff (!rst_n)
      own && (p3_event.kind == EV_ROUND) && p3_event.nbr && (p3_event.xfer == XFER_OK)
      |-> round_owned && round_distinct)
  else $error("ndb_sequencer: neighbor round of job %0d without its own plane buffers", job);

  // The round record marks a neighbor round
  assert property (@(posedge clk) disable iff (!rst_n)
      own && p3_ctrl_ok && !p3_ctrl.table_err && act.hist_wr |-> (act.hist_rec.nbr_round == read_nbr))
  else $error("ndb_sequencer: job %0d record neighbor flag differs from its round", job);

  // The record's neighbor word holds the zeros count and erased flag of the round's neighbor
  // plane, and 0 when the round was no neighbor round or its neighbor plane did not arrive
  // intact before the round ended
  always_ff @(posedge clk) begin
    rec_check_q  <= rst_n && own && p3_ctrl_ok && !p3_ctrl.table_err && act.hist_wr;
    rec_zeros_q  <= round_zeros_q[job];
    rec_erased_q <= round_erased_q[job];
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_check_q |-> hist_wr_valid && (hist_wr_rec.nbr_pad == '0)
      && (hist_wr_rec.nbr_zeros == rec_zeros_q) && (hist_wr_rec.nbr_erased == rec_erased_q))
  else
    $error(
        "ndb_sequencer: record neighbor word zeros %0d erased %0d, the neighbor plane had %0d and %0d",
        hist_wr_rec.nbr_zeros,
        hist_wr_rec.nbr_erased,
        rec_zeros_q,
        rec_erased_q
    );

  // Only a neighbor round refits a neighbor table
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_valid && refit_nbr |-> (refit_sense == SENSE_SOFT3) || (refit_sense == SENSE_SOFT4))
  else $error("ndb_sequencer: neighbor refit of job %0d at sense %0d", refit_job, refit_sense);

  // The rebuilt codeword is checked, and a failed rebuild escalates with reason 4
  assert property (@(posedge clk) disable iff (!rst_n)
      own && clean && (p3_event.kind == EV_RB_DONE)
      |-> (p3_event.rb_ok ? act.chk_push :
      (act.esc_push && (new_ctrl.reason == ESC_REBUILD_FAILED))))
  else $error("ndb_sequencer: job %0d after its rebuild ended", job);

  assert property (@(posedge clk) disable iff (!rst_n)
      own && clean && (p3_event.kind == EV_CHECK) && rebuilding
      |-> ((p3_event.check == CHK_PASS) ? act.out_push :
      (act.esc_push && (new_ctrl.reason == ESC_REBUILD_FAILED)
      && (act.miscorrection == (p3_event.check != CHK_DP_ERR)))))
  else $error("ndb_sequencer: job %0d after the check of its rebuilt codeword", job);

  // Only a failed check after a zero syndrome is a miscorrection
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.miscorrection |-> (p3_event.kind == EV_CHECK) && (p3_event.check != CHK_PASS)
      && (p3_event.check != CHK_DP_ERR))
  else $error("ndb_sequencer: job %0d counts a miscorrection at %s", job, p3_event.kind.name());

  assert property (@(posedge clk) disable iff (!rst_n)
      moved && (p3_event.kind == EV_CHECK) |-> act.miscorrection)
  else $error("ndb_sequencer: job %0d miscorrection not counted", job);

  // A failed host write escalates with reason 2 or 3
  assert property (@(posedge clk) disable iff (!rst_n)
      own && (p3_event.kind == EV_OUT) && (p3_event.out_status != OUT_OK)
      |-> act.esc_push && (new_ctrl.reason == ((p3_event.out_status == OUT_BUS_ERR) ?
      ESC_HOST_WRITE_ERR : ESC_OUT_DP_ERR)))
  else $error("ndb_sequencer: job %0d host write status %0d", job, p3_event.out_status);

  // A corrupted descriptor starts no read, refit, rebuild or host write, and escalates with reason 5
  assert property (@(posedge clk) disable iff (!rst_n)
      table_read_bad |-> !act.req_push && !act.req_send && !act.refit_push && !act.refit_load
      && !act.out_push && !act.out_load && !act.rb_push
      && (!act.esc_push || (new_ctrl.reason == ESC_DESC_ERR)))
  else $error("ndb_sequencer: job %0d goes on with a corrupted descriptor", job);

  // Member events never touch the job's control word or its round count
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && p3_event.member.valid |-> !act.ctrl_we && !act.hist_wr && !act.est_upd
      && !act.slot_release && !act.esc_push)
  else $error("ndb_sequencer: member event of job %0d changes the job", p3_event.job);

  // One member read a die at a time, and every result answers one
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_valid && mrd_ready |-> !member_busy_q[mrd_die])
  else $error("ndb_sequencer: second member read of die %0d", mrd_die);

  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid |-> member_busy_q[mres_die] && (member_job_q[mres_die] == mres_job))
  else $error("ndb_sequencer: result of member %0d that was not read", mres_die);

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

  // Every request on the own die is a round, and a job never issues a 13th
  assert property (@(posedge clk) disable iff (!rst_n)
      own && p3_ctrl_ok && (p3_event.kind != EV_ACCEPT) |-> (p3_ctrl.rounds == used))
  else
    $error(
        "ndb_sequencer: job %0d counts %0d rounds after %0d requests", job, p3_ctrl.rounds, used
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      own && (act.req_send || act.req_push) |-> (used < round_t'(MAX_ROUNDS)))
  else $error("ndb_sequencer: job %0d asks for round %0d", job, used + 1'b1);

  // Only a job accepted with four-level reads sends one, on its own die or a member's
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.req_send && (p3_event.sense == SENSE_SOFT4) |-> p3_soft4)
  else $error("ndb_sequencer: job %0d sends a four-level read at depth 3", p3_event.job);

  // The next entry was asked one cycle before the ladder stage, once it had settled
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && act.next_used |-> (next_age_q[p3_event.job] >= AgeW'(NextSettle)))
  else
    $error(
        "ndb_sequencer: job %0d took its next entry %0d cycles after an update",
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
  ) && $stable(
      refit_nbr
  ))
  else $error("ndb_sequencer: refit command withdrawn or changed");

endmodule
