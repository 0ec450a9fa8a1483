// Read context table
module ndb_seq_read_ctx
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_READ_CTX   = 16,
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIMEOUT_W-1:0] round_timeout,

    // Context state for the grant logic
    output logic    [NUM_READ_CTX-1:0] free,
    output gen_t    [NUM_READ_CTX-1:0] gen,
    input  logic                       reserve_valid,
    input  ctx_id_t                    reserve_ctx,
    input  logic                       cancel_valid,
    input  ctx_id_t                    cancel_ctx,

    // Request sent
    input logic                          open_valid,
    input ctx_id_t                       open_ctx,
    input job_id_t                       open_job,
    input member_t                       open_member,
    input sense_count_e                  open_sense,
    input logic                          open_nbr,
    input pbuf_id_t     [MAX_PLANES-1:0] open_pbuf,

    // Plane events and responses
    input logic                       evt_valid,
    input ctx_id_t                    evt_ctx,
    input gen_t                       evt_gen,
    input logic         [LEVEL_W-1:0] evt_level,
    input xfer_status_e               evt_status,
    input logic         [ ONES_W-1:0] evt_ones,
    input logic         [ ONES_W-1:0] evt_zeros,
    input logic                       evt_erased,
    input logic                       rsp_valid,
    input read_tag_t                  rsp_tag,
    input rsp_status_e                rsp_status,

    // Rounds that take the items judged in this cycle
    output logic [NUM_READ_CTX-1:0] live,

    // Settled rounds, one at a time
    output logic                            report_valid,
    output seq_event_t                      report_event,
    input  logic                            report_ready,
    output logic                            close_valid,
    output ctx_id_t                         close_ctx,
    output logic       [NUM_PLANE_BUFS-1:0] release_mask,

    output logic timeout_event,
    output logic nand_error_event,
    output logic stale_response_event
);

  localparam int unsigned CtxIndexW = (NUM_READ_CTX > 1) ? $clog2(NUM_READ_CTX) : 1;

  // A round settles with no status above XFER_TIMEOUT, so its context and
  // report hold 3 bits
  localparam int unsigned RoundStatusW = 3;

  // Judge every item four cycles after its port cycle, so the timer runs
  // four cycles longer than the time-out and needs one more bit
  localparam int unsigned JudgeDelay = 4;
  localparam int unsigned TimerW = TIMEOUT_W + 1;

  typedef enum logic [1:0] {
    CTX_FREE     = 2'd0,
    CTX_RESERVED = 2'd1,
    CTX_OPEN     = 2'd2,
    CTX_SETTLED  = 2'd3
  } ctx_state_e;

  ctx_state_e                      state_q             [NUM_READ_CTX];
  gen_t                            gen_q               [NUM_READ_CTX];
  job_id_t                         job_q               [NUM_READ_CTX];
  member_t                         member_q            [NUM_READ_CTX];
  sense_count_e                    sense_q             [NUM_READ_CTX];
  logic                            nbr_q               [NUM_READ_CTX];
  pbuf_id_t     [  MAX_PLANES-1:0] pbuf_q              [NUM_READ_CTX];
  logic         [  MAX_PLANES-1:0] planes_q            [NUM_READ_CTX];
  logic                            rsp_got_q           [NUM_READ_CTX];
  logic         [      TimerW-1:0] timer_q             [NUM_READ_CTX];
  logic         [RoundStatusW-1:0] status_q            [NUM_READ_CTX];
  logic         [      ONES_W-1:0] ones_q              [NUM_READ_CTX];
  logic                            erased_q            [NUM_READ_CTX];
  logic         [      ONES_W-1:0] nbr_zeros_q         [NUM_READ_CTX];
  logic                            nbr_erased_q        [NUM_READ_CTX];

  logic         [NUM_READ_CTX-1:0] settled;
  logic         [NUM_READ_CTX-1:0] pick;
  logic                            load;
  ctx_id_t                         pick_ctx;
  logic         [   CtxIndexW-1:0] pick_index;
  logic                            report_valid_q;
  job_id_t                         report_job_q;
  member_t                         report_member_q;
  logic         [RoundStatusW-1:0] report_xfer_q;
  logic         [      ONES_W-1:0] report_ones_q;
  logic                            report_hard_ok_q;
  logic                            report_erased_q;
  sense_count_e                    report_sense_q;
  logic                            report_nbr_q;
  logic         [      ONES_W-1:0] report_nbr_zeros_q;
  logic                            report_nbr_erased_q;
  pbuf_id_t     [  MAX_PLANES-1:0] report_pbuf_q;
  gen_t                            report_gen_q;
  logic                            rsp_known;
  logic         [NUM_READ_CTX-1:0] open_live;
  logic         [NUM_READ_CTX-1:0] hit_evt;
  logic         [NUM_READ_CTX-1:0] hit_rsp;
  logic         [  MAX_PLANES-1:0] planes_next         [NUM_READ_CTX];
  logic         [NUM_READ_CTX-1:0] rsp_next;
  logic         [NUM_READ_CTX-1:0] done;
  logic         [NUM_READ_CTX-1:0] plane_err;
  logic         [NUM_READ_CTX-1:0] timeout_now;
  logic         [NUM_READ_CTX-1:0] nand_now;

  // Pick a settled context for the report register
  always_comb begin
    for (int c = 0; c < NUM_READ_CTX; c++) settled[c] = (state_q[c] == CTX_SETTLED);
  end

  // Load a settled round only into an empty report register, so that the
  // event arbiter's grant, which comes late in the cycle, never reaches the
  // contexts. Reports then leave at most one every second cycle.
  assign load = !report_valid_q && (settled != '0);

  ndb_arb_rr #(
      .N(NUM_READ_CTX)
  ) u_report_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (settled),
      .accept(load),
      .grant (pick)
  );

  always_comb begin
    pick_index = '0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (pick[c]) pick_index = CtxIndexW'(c);
    end
  end

  assign pick_ctx = CTX_ID_W'(pick_index);

  // Take items only for an open round whose time-out has not expired
  always_comb begin
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      open_live[c] = (state_q[c] == CTX_OPEN) && (timer_q[c] != '0);
    end
  end

  assign live = open_live;

  // Classify the response
  always_comb begin
    rsp_known = 1'b0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if ((rsp_tag.ctx == CTX_ID_W'(c)) && open_live[c] && (gen_q[c] == rsp_tag.gen)
          && !rsp_got_q[c]) begin
        rsp_known = 1'b1;
      end
    end
  end

  // Advance every context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_READ_CTX; c++) begin
        state_q[c]   <= CTX_FREE;
        gen_q[c]     <= '0;
        planes_q[c]  <= '0;
        rsp_got_q[c] <= 1'b0;
        timer_q[c]   <= '0;
        status_q[c]  <= RoundStatusW'(XFER_NONE);
      end
    end else begin
      for (int c = 0; c < NUM_READ_CTX; c++) begin
        case (state_q[c])
          CTX_FREE: begin
            if (reserve_valid && (reserve_ctx == CTX_ID_W'(c))) state_q[c] <= CTX_RESERVED;
          end
          CTX_RESERVED: begin
            if (cancel_valid && (cancel_ctx == CTX_ID_W'(c))) begin
              state_q[c] <= CTX_FREE;
            end else if (open_valid && (open_ctx == CTX_ID_W'(c))) begin
              state_q[c]   <= CTX_OPEN;
              planes_q[c]  <= '0;
              rsp_got_q[c] <= 1'b0;
              timer_q[c]   <= TimerW'(round_timeout) + TimerW'(JudgeDelay);
              status_q[c]  <= RoundStatusW'(XFER_NONE);
            end
          end
          CTX_OPEN: begin
            planes_q[c]  <= planes_next[c];
            rsp_got_q[c] <= rsp_next[c];
            if (timer_q[c] != '0) timer_q[c] <= timer_q[c] - 1'b1;
            if (timeout_now[c]) begin
              state_q[c]  <= CTX_SETTLED;
              status_q[c] <= RoundStatusW'(XFER_TIMEOUT);
            end else if (plane_err[c]) begin
              state_q[c]  <= CTX_SETTLED;
              status_q[c] <= RoundStatusW'(evt_status);
            end else if (nand_now[c]) begin
              state_q[c]  <= CTX_SETTLED;
              status_q[c] <= RoundStatusW'(XFER_NAND_ERR);
            end else if (done[c]) begin
              state_q[c]  <= CTX_SETTLED;
              status_q[c] <= RoundStatusW'(XFER_OK);
            end
          end
          default: begin
            // Close the round and advance the generation before reuse
            if (load && pick[c]) begin
              state_q[c] <= CTX_FREE;
              gen_q[c]   <= gen_q[c] + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Hold the round fields
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (state_q[c] == CTX_RESERVED && open_valid && (open_ctx == CTX_ID_W'(c))) begin
        job_q[c]        <= open_job;
        member_q[c]     <= open_member;
        sense_q[c]      <= open_sense;
        nbr_q[c]        <= open_nbr;
        pbuf_q[c]       <= open_pbuf;
        ones_q[c]       <= '0;
        erased_q[c]     <= 1'b0;
        nbr_zeros_q[c]  <= '0;
        nbr_erased_q[c] <= 1'b0;
      end else if (hit_evt[c] && (evt_status == XFER_OK)) begin
        if (evt_level == '0) begin
          ones_q[c]   <= evt_ones;
          erased_q[c] <= evt_erased;
        end
        if (nbr_q[c] && (evt_level == LEVEL_W'(PLANE_NEIGHBOR))) begin
          nbr_zeros_q[c]  <= evt_zeros;
          nbr_erased_q[c] <= evt_erased;
        end
      end
    end
  end

  // Classify what reaches each open context this cycle. The time-out comes
  // first, then a plane error, a NAND error and completion.
  always_comb begin
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      hit_evt[c] = evt_valid && (evt_ctx == CTX_ID_W'(c)) && (evt_gen == gen_q[c]) && open_live[c];
      hit_rsp[c] = rsp_valid && rsp_known && (rsp_tag.ctx == CTX_ID_W'(c));
      planes_next[c] = planes_q[c];
      if (hit_evt[c] && (evt_status == XFER_OK)) begin
        planes_next[c] = planes_q[c] |
            (round_planes(sense_q[c], nbr_q[c]) & (MAX_PLANES'(1) << evt_level));
      end
      rsp_next[c] = rsp_got_q[c] || (hit_rsp[c] && (rsp_status == RSP_OK));
      timeout_now[c] = (state_q[c] == CTX_OPEN) && (timer_q[c] == '0);
      plane_err[c] = hit_evt[c] && (evt_status != XFER_OK);
      nand_now[c] = hit_rsp[c] && (rsp_status != RSP_OK) && !plane_err[c];
      done[c] = open_live[c] && (planes_next[c] == round_planes(sense_q[c], nbr_q[c])) &&
          rsp_next[c] && !plane_err[c] && !nand_now[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_event        <= 1'b0;
      nand_error_event     <= 1'b0;
      stale_response_event <= 1'b0;
    end else begin
      timeout_event        <= (timeout_now != '0);
      nand_error_event     <= (nand_now != '0);
      stale_response_event <= rsp_valid && !rsp_known;
    end
  end

  // Report the picked round and close its context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      close_valid    <= 1'b0;
      release_mask   <= '0;
    end else begin
      if (load) report_valid_q <= 1'b1;
      else if (report_ready) report_valid_q <= 1'b0;
      close_valid  <= load;
      release_mask <= '0;
      if (load && (status_q[pick_index] != RoundStatusW'(XFER_OK))) begin
        for (int l = 0; l < MAX_PLANES; l++) begin
          for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
            if (round_planes(
                    sense_q[pick_index], nbr_q[pick_index]
                ) [l] && (pbuf_q[pick_index][l] == PBUF_ID_W'(b))) begin
              release_mask[b] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Hold only the fields that a round report carries, because the other
  // event fields would be constant flops
  always_ff @(posedge clk) begin
    if (load) begin
      close_ctx           <= pick_ctx;
      report_job_q        <= job_q[pick_index];
      report_member_q     <= member_q[pick_index];
      report_xfer_q       <= status_q[pick_index];
      report_ones_q       <= ones_q[pick_index];
      report_hard_ok_q    <= planes_q[pick_index][0];
      report_erased_q     <= erased_q[pick_index];
      report_sense_q      <= sense_q[pick_index];
      report_nbr_q        <= nbr_q[pick_index];
      report_nbr_zeros_q  <= nbr_zeros_q[pick_index];
      report_nbr_erased_q <= nbr_erased_q[pick_index];
      report_pbuf_q       <= pbuf_q[pick_index];
      report_gen_q        <= gen_q[pick_index];
    end
  end

  assign report_valid = report_valid_q;

  always_comb begin
    report_event            = '0;
    report_event.kind       = EV_ROUND;
    report_event.job        = report_job_q;
    report_event.member     = report_member_q;
    report_event.xfer       = xfer_status_e'(report_xfer_q);
    report_event.ones       = report_ones_q;
    report_event.hard_ok    = report_hard_ok_q;
    report_event.erased     = report_erased_q;
    report_event.sense      = report_sense_q;
    report_event.nbr        = report_nbr_q;
    report_event.nbr_zeros  = report_nbr_zeros_q;
    report_event.nbr_erased = report_nbr_erased_q;
    report_event.pbuf       = report_pbuf_q;
    report_event.ctx        = close_ctx;
    report_event.gen        = report_gen_q;
  end

  always_comb begin
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      free[c] = (state_q[c] == CTX_FREE);
      gen[c]  = gen_q[c];
    end
  end

endmodule
