// Escalation queue

module ndb_escalation
  import ndb_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Job numbers are carried at the package width
    parameter int NUM_JOBS = 64,
    /* verilator lint_on UNUSEDPARAM */
    parameter int NUM_ESC_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

           ndb_esc_if.esc                  esc,
           ndb_hist_if.reader              hist,
           ndb_esc_rd_if.esc               esc_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring head is used here
    input  cfg_t                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [ESC_ID_W:0] esc_tail,
    output events_t                        events
);

  localparam int EntryW = $clog2(NUM_ESC_ENTRIES);
  localparam int IndexW = EntryW + 1;
  localparam int Pairs = ESC_PAIRS;
  localparam int PairIndexW = $clog2(Pairs);
  localparam int PairW = 64;
  localparam int OffsetsW = OFFSETS_W;
  localparam int HeaderSteps = 5;
  localparam int LastStep = HeaderSteps + MAX_ROUNDS;
  localparam int SummaryPair = 5;
  localparam int FirstRecordPair = ESC_HEADER_PAIRS;
  localparam int FirstOffsetPair = FirstRecordPair + MAX_ROUNDS;
  localparam int FirstNeighborPair = FirstOffsetPair + MAX_ROUNDS / 2;
  localparam int NeighborW = PairW / 2;
  localparam int NbrFieldsW = ONES_W + 2;
  localparam round_t SummaryRound = ROUND_W'(MAX_ROUNDS);

  // Pairs of one round: its record, then for an odd round the offset and
  // neighbor pairs that it shares with the even round before it
  typedef enum logic [1:0] {
    PART_RECORD   = 2'd0,
    PART_OFFSETS  = 2'd1,
    PART_NEIGHBOR = 2'd2
  } round_part_e;

  // Report fields of the job
  logic                          busy_q;
  logic                          finishing_q;
  job_id_t                       job_q;
  esc_reason_e                   reason_q;
  round_t                        rounds_q;
  job_desc_t                     desc_q;
  cell_type_e                    cell_q;
  round_t                        rounds_clamped;

  // Ring indexes
  logic         [    IndexW-1:0] tail_q;
  logic         [    IndexW-1:0] head;
  logic         [    IndexW-1:0] used;
  logic                          ring_full;
  logic         [    EntryW-1:0] entry;

  // History reads, one in flight at a time
  logic                          rd_valid_q;
  round_t                        rd_round_q;
  round_t                        rd_next_q;
  logic                          rd_outstanding_q;
  logic                          rd_all_issued_q;
  logic                          rd_issue;
  logic                          record_rsp;
  logic                          summary_rsp;
  logic                          hold_valid_q;
  round_rec_t                    hold_data_q;
  logic         [  OffsetsW-1:0] even_offsets_q;
  logic         [  OffsetsW-1:0] odd_offsets;
  logic         [NbrFieldsW-1:0] even_neighbor_q;
  logic         [NbrFieldsW-1:0] odd_neighbor;
  logic         [NbrFieldsW-1:0] hold_neighbor;
  logic                          summary_done_q;
  rebuild_sum_t                  summary_q;
  logic                          hist_error_q;

  // Report words in write order
  logic         [PairIndexW-1:0] step_q;
  logic         [PairIndexW-1:0] pair;
  logic         [     PairW-1:0] pair_data;
  logic                          pair_ready;
  logic                          record_range;
  logic                          record_step;
  round_t                        record_round;
  logic                          odd_round;
  round_part_e                   part_q;
  logic                          pair_written;
  logic                          step_advance;
  logic                          hold_release;
  logic                          wr_valid;
  logic                          wr_ready;
  logic                          wr_idle;
  logic                          report_done;
  logic                          done_valid_q;
  logic                          read_error;
  logic                          hist_error_pulse_q;

  // Accept a request while idle and the ring has room
  assign head = cfg.esc_head[IndexW-1:0];
  assign used = tail_q - head;
  assign ring_full = (used == IndexW'(NUM_ESC_ENTRIES));
  assign entry = tail_q[EntryW-1:0];
  assign esc.req_ready = rst_n && !busy_q && !ring_full;
  assign rounds_clamped = (esc.req_rounds > SummaryRound) ? SummaryRound : esc.req_rounds;

  always_ff @(posedge clk) begin
    if (esc.req_valid && esc.req_ready) begin
      job_q    <= esc.req_job;
      reason_q <= esc.req_reason;
      rounds_q <= rounds_clamped;
      desc_q   <= esc.req_desc;
      cell_q   <= esc.req_cell;
    end
  end

  // Walk the report: header pairs, round records, then the summary pair
  // An odd round takes two more steps that write the offset pair and the
  // neighbor pair of the round and of the even round before it, so each
  // record is read once and only the even round's words wait in flops.
  assign pair_written = wr_valid && wr_ready;
  assign step_advance = !(record_range && odd_round && (part_q != PART_NEIGHBOR));
  assign hold_release = record_step && ((part_q == PART_NEIGHBOR) || !odd_round);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      finishing_q  <= 1'b0;
      step_q       <= '0;
      part_q       <= PART_RECORD;
      tail_q       <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= report_done;
      if (esc.req_valid && esc.req_ready) begin
        busy_q <= 1'b1;
        step_q <= '0;
        part_q <= PART_RECORD;
      end
      if (pair_written) begin
        if (step_advance) begin
          step_q <= step_q + 1'b1;
          part_q <= PART_RECORD;
        end else begin
          part_q <= (part_q == PART_RECORD) ? PART_OFFSETS : PART_NEIGHBOR;
        end
        if (int'(step_q) == LastStep) finishing_q <= 1'b1;
      end
      if (report_done) begin
        busy_q      <= 1'b0;
        finishing_q <= 1'b0;
        tail_q      <= tail_q + 1'b1;
      end
    end
  end

  // The report is done once its last pair has left the write stage
  assign report_done = finishing_q && wr_idle;

  // Issue reads for rounds 0 to rounds - 1, then the rebuild summary
  assign rd_issue = busy_q && !rd_all_issued_q && !rd_outstanding_q && !hold_valid_q;
  assign record_rsp = hist.rsp_valid && rd_outstanding_q && (rd_round_q != SummaryRound);
  assign summary_rsp = hist.rsp_valid && rd_outstanding_q && (rd_round_q == SummaryRound);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q       <= 1'b0;
      rd_round_q       <= '0;
      rd_next_q        <= '0;
      rd_outstanding_q <= 1'b0;
      rd_all_issued_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_issue;
      if (esc.req_valid && esc.req_ready) begin
        rd_next_q       <= (rounds_clamped == '0) ? SummaryRound : '0;
        rd_all_issued_q <= 1'b0;
      end else if (rd_issue) begin
        rd_round_q       <= rd_next_q;
        rd_outstanding_q <= 1'b1;
        rd_next_q        <= (rd_next_q + 1'b1 == rounds_q) ? SummaryRound : rd_next_q + 1'b1;
        rd_all_issued_q  <= (rd_next_q == SummaryRound);
      end
      if (hist.rsp_valid) rd_outstanding_q <= 1'b0;
    end
  end

  assign hist.rd_valid = rd_valid_q;
  assign hist.rd_job   = job_q;
  assign hist.rd_round = rd_round_q;

  // Hold one round record until its pair is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q       <= 1'b0;
      summary_done_q     <= 1'b0;
      hist_error_q       <= 1'b0;
      hist_error_pulse_q <= 1'b0;
    end else begin
      hist_error_pulse_q <= hist.rsp_valid && rd_outstanding_q && hist.rsp_error;
      if (esc.req_valid && esc.req_ready) begin
        hold_valid_q   <= 1'b0;
        summary_done_q <= 1'b0;
        hist_error_q   <= 1'b0;
      end else begin
        if (record_rsp) hold_valid_q <= 1'b1;
        else if (hold_release && pair_written) hold_valid_q <= 1'b0;
        if (summary_rsp) summary_done_q <= 1'b1;
        if (hist.rsp_valid && rd_outstanding_q && hist.rsp_error) hist_error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_rsp) hold_data_q <= round_rec_t'(hist.rsp_data);
    if (summary_rsp) summary_q <= rebuild_sum_t'(hist.rsp_data[$bits(rebuild_sum_t)-1:0]);
  end

  // Form the neighbor word: zeros count, neighbor round, neighbor erased
  assign hold_neighbor = {hold_data_q.nbr_erased, hold_data_q.nbr_round, hold_data_q.nbr_zeros};

  // Keep the even round's offset and neighbor words, zero for an unused round
  always_ff @(posedge clk) begin
    if (record_range && !odd_round && pair_written) begin
      even_offsets_q  <= record_step ? hold_data_q.offsets : '0;
      even_neighbor_q <= record_step ? hold_neighbor : '0;
    end
  end

  // Pick the pair of this step and its contents
  assign record_round = round_t'(step_q - PairIndexW'(HeaderSteps));
  assign record_range = (int'(step_q) >= HeaderSteps) && (int'(step_q) < LastStep);
  assign record_step = record_range && (record_round < rounds_q);
  assign odd_round = record_round[0];
  assign odd_offsets = record_step ? hold_data_q.offsets : '0;
  assign odd_neighbor = record_step ? hold_neighbor : '0;

  always_comb begin
    pair       = step_q;
    pair_data  = '0;
    pair_ready = 1'b1;
    if (int'(step_q) == LastStep) begin
      pair = PairIndexW'(SummaryPair);
      pair_data = {
        summary_q.members_retried,
        12'd0,
        summary_q.end_reason,
        hist_error_q,
        summary_q.members_failed,
        summary_q.members_passed
      };
      pair_ready = summary_done_q;
    end else if (record_range && (part_q == PART_OFFSETS)) begin
      pair      = PairIndexW'(FirstOffsetPair) + PairIndexW'(record_round >> 1);
      pair_data = {odd_offsets, even_offsets_q};
      if (record_step) pair_ready = hold_valid_q;
    end else if (record_range && (part_q == PART_NEIGHBOR)) begin
      pair      = PairIndexW'(FirstNeighborPair) + PairIndexW'(record_round >> 1);
      pair_data = {NeighborW'(odd_neighbor), NeighborW'(even_neighbor_q)};
      if (record_step) pair_ready = hold_valid_q;
    end else if (record_range) begin
      pair = PairIndexW'(FirstRecordPair) + record_round;
      if (record_step) begin
        pair_data  = hold_data_q[PairW-1:0];
        pair_ready = hold_valid_q;
      end
    end else begin
      case (step_q)
        PairIndexW'(0): begin
          pair_data[15:0]  = desc_q.host_tag;
          pair_data[21:16] = job_q;
          pair_data[27:24] = reason_q;
          pair_data[31:28] = rounds_q;
          pair_data[35:32] = desc_q.die;
          pair_data[37:36] = desc_q.page_type;
          pair_data[39:38] = desc_q.cw_index;
          pair_data[40]    = desc_q.rebuild_en;
          pair_data[41]    = cell_q;
          pair_data[47:44] = desc_q.parity_die;
          pair_data[63:48] = desc_q.stripe_mask;
        end
        PairIndexW'(1): begin
          pair_data[23:0]  = desc_q.row;
          pair_data[63:32] = desc_q.lba[31:0];
        end
        PairIndexW'(2): begin
          pair_data[31:0]  = desc_q.lba[63:32];
          pair_data[47:32] = desc_q.app_tag;
          pair_data[63:48] = desc_q.app_mask;
        end
        PairIndexW'(3): pair_data = desc_q.data_addr;
        default: pair_data = desc_q.meta_addr;
      endcase
    end
  end

  assign wr_valid = busy_q && !finishing_q && pair_ready;

  ndb_esc_ring #(
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_entry  (entry),
      .wr_pair   (pair),
      .wr_data   (pair_data),
      .wr_idle   (wr_idle),
      .fill_valid(report_done),
      .fill_entry(entry),
      .esc_rd    (esc_rd),
      .read_error(read_error)
  );

  // Report the finished entry
  assign esc.done_valid = done_valid_q;
  assign esc.done_job = job_q;
  assign esc_tail = (ESC_ID_W + 1)'(tail_q);

  // Count reports and stored-word errors
  always_comb begin
    events                          = '0;
    events.job_escalated            = done_valid_q;
    events.dp_error[DP_SRC_HISTORY] = read_error || hist_error_pulse_q;
  end

endmodule
