// Output writer burst planner
module ndb_out_burst
  import ndb_pkg::*;
  import ndb_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job at the head of the job queue
    input  logic     job_valid,
    input  out_job_t job,
    output logic     job_pop,

    // Word check result of the head job
    input  logic        verify_valid,
    input  out_verify_t verify,
    output logic        verify_pop,

    // Checked word entering the word buffer
    input logic word_push,

    // Burst or discard offered to the address stage
    output logic                        burst_valid,
    input  logic                        burst_take,
    output logic                        burst_discard,
    output logic     [  AXI_ADDR_W-1:0] burst_addr,
    output logic     [BEAT_COUNT_W-1:0] burst_beats,
    output logic                        burst_short_last,
    output out_seq_t                    burst_seq,

    // Job whose bursts are all issued
    output logic     end_push,
    output out_end_t end_entry
);

  localparam int unsigned BoundaryBeats = AXI_MAX_BURST;
  localparam int unsigned BoundaryShift = $clog2(BoundaryBeats * BEAT_BYTES);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned TotalW = 8;

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_BURST,
    PLAN_DISCARD,
    PLAN_END
  } plan_state_e;

  plan_state_e                                state;
  logic        [              AXI_ADDR_W-1:0] addr;
  logic                                       in_meta;
  logic        [            BEAT_COUNT_W-1:0] region_left;
  logic        [            BEAT_COUNT_W-1:0] job_beats;
  logic        [              AW_COUNT_W-1:0] bursts;
  logic                                       dp_error;
  logic        [                  TotalW-1:0] beats_checked;
  logic        [                  TotalW-1:0] beats_committed;
  logic        [                  TotalW-1:0] beats_waiting;
  logic        [             BURST_LEN_W-1:0] to_boundary;
  logic        [             BURST_LEN_W-1:0] burst_len;
  logic                                       region_done;
  logic        [            BEAT_COUNT_W-1:0] discard_beats;
  logic                                       job_checked;
  logic        [AXI_ADDR_W-BoundaryShift-1:0] next_boundary;

  // Bursts end on 256-byte boundaries, so none can cross 4 KiB
  assign to_boundary = BURST_LEN_W'(BoundaryBeats) - BURST_LEN_W'(addr[BoundaryShift-1:BeatShift]);
  assign burst_len = (region_left < BEAT_COUNT_W'(to_boundary)) ? BURST_LEN_W'(region_left)
      : to_boundary;
  assign region_done = (region_left == BEAT_COUNT_W'(burst_len));

  // Start of the next 256-byte block, in units of blocks
  assign next_boundary = (AXI_ADDR_W - BoundaryShift)'(add_one(
      AXI_ADDR_W'(addr[AXI_ADDR_W-1:BoundaryShift])
  ));

  // Checked beats not yet given an address
  assign beats_waiting = beats_checked - beats_committed;
  assign job_checked = verify_valid && !verify.dp_error;
  assign discard_beats = {verify.good_words, 1'b0} - job_beats;

  // Offer the next burst once its beats are checked
  always_comb begin
    burst_valid      = 1'b0;
    burst_discard    = 1'b0;
    burst_addr       = addr;
    burst_beats      = BEAT_COUNT_W'(burst_len);
    burst_short_last = in_meta && region_done;
    burst_seq        = job.seq;
    if (state == PLAN_BURST) begin
      burst_valid = !(verify_valid && verify.dp_error)
          && (job_checked || (beats_waiting >= TotalW'(burst_len)));
    end
    if (state == PLAN_DISCARD) begin
      burst_valid      = 1'b1;
      burst_discard    = 1'b1;
      burst_beats      = discard_beats;
      burst_short_last = 1'b0;
    end
  end

  // Count checked and committed beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_checked   <= '0;
      beats_committed <= '0;
    end else begin
      if (word_push) beats_checked <= beats_checked + TotalW'(BEATS_PER_WORD);
      if (burst_take) beats_committed <= beats_committed + TotalW'(burst_beats);
    end
  end

  // Walk the job's bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= PLAN_IDLE;
      addr        <= '0;
      in_meta     <= 1'b0;
      region_left <= '0;
      job_beats   <= '0;
      bursts      <= '0;
      dp_error    <= 1'b0;
    end else begin
      case (state)
        PLAN_IDLE: begin
          if (job_valid) begin
            addr        <= job.data_addr;
            in_meta     <= 1'b0;
            region_left <= BEAT_COUNT_W'(DATA_BEATS);
            job_beats   <= '0;
            bursts      <= '0;
            dp_error    <= 1'b0;
            state       <= job.erased ? PLAN_END : PLAN_BURST;
          end
        end

        PLAN_BURST: begin
          if (verify_valid && verify.dp_error) begin
            dp_error <= 1'b1;
            state    <= (discard_beats != '0) ? PLAN_DISCARD : PLAN_END;
          end else if (burst_take) begin
            bursts      <= bursts + 1'b1;
            job_beats   <= job_beats + BEAT_COUNT_W'(burst_len);
            region_left <= region_left - BEAT_COUNT_W'(burst_len);
            addr        <= {next_boundary, BoundaryShift'(0)};
            if (region_done) begin
              if (in_meta) begin
                state <= PLAN_END;
              end else begin
                addr        <= job.meta_addr;
                in_meta     <= 1'b1;
                region_left <= BEAT_COUNT_W'(META_BEATS);
              end
            end
          end
        end

        PLAN_DISCARD: begin
          if (burst_take) state <= PLAN_END;
        end

        default: begin
          state <= PLAN_IDLE;
        end
      endcase
    end
  end

  // Hand the job to the completion stage
  assign end_push = (state == PLAN_END);
  assign job_pop = end_push;
  assign verify_pop = end_push && !job.erased;
  assign end_entry = '{info: job, dp_error: dp_error, bursts: bursts};

endmodule
