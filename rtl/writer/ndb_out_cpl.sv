// Output writer responses and completion records
module ndb_out_cpl
  import ndb_pkg::*;
  import ndb_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring registers
    input  logic [ HOST_ADDR_W-1:0] cpl_base,
    input  logic [RING_INDEX_W-1:0] cpl_size,
    input  logic [RING_INDEX_W-1:0] cpl_head,
    output logic [RING_INDEX_W-1:0] cpl_tail,

    // Jobs whose bursts are all issued
    input  logic     end_valid,
    input  out_end_t end_entry,
    output logic     end_pop,

    // Response owners in address order
    input  logic      btag_valid,
    input  out_btag_t btag,
    output logic      btag_pop,

    // AXI write response channel
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    // Record address and data
    output logic                  record_valid,
    output logic [AXI_ADDR_W-1:0] record_addr,
    input  logic                  record_take,
    output logic [AXI_DATA_W-1:0] record_data,

    // Job outcome
    output logic        done_valid,
    input  logic        done_ready,
    output job_id_t     done_job,
    output out_status_e done_status
);

  localparam int unsigned RecordShiftW = $clog2(CPL_BYTES);
  localparam int unsigned OffsetW = RING_INDEX_W + RecordShiftW;
  localparam int unsigned FlagPhase = 7;
  localparam int unsigned FlagRebuilt = 1;
  localparam int unsigned FlagSoft = 0;

  typedef enum logic [2:0] {
    CPL_IDLE,
    CPL_DATA_RESP,
    CPL_RING,
    CPL_ADDR,
    CPL_ISSUE,
    CPL_RECORD_RESP,
    CPL_DONE
  } cpl_state_e;

  // Record fields as held, without the zero padding of the record layout
  typedef struct packed {
    logic [LBA_W-1:0]      lba;
    sense_count_e          sense;
    job_id_t               job;
    logic                  phase;
    logic                  rebuilt;
    logic                  soft_read;
    logic [ITER_W-1:0]     iterations;
    round_t                rounds;
    logic                  erased;
    logic [HOST_TAG_W-1:0] host_tag;
  } record_fields_t;

  cpl_state_e                                 state;
  logic           [           AW_COUNT_W-1:0] responses      [OUT_JOBS];
  logic                                       resp_error     [OUT_JOBS];
  logic                                       b_fire;
  logic                                       b_error;
  logic                                       record_resp;
  logic           [         RING_INDEX_W-1:0] tail;
  logic           [         RING_INDEX_W-1:0] tail_next;
  logic                                       phase;
  logic                                       ring_full;
  logic           [     OffsetW:RecordShiftW] low_sum;
  logic           [AXI_ADDR_W-1:RecordShiftW] addr_q;
  record_fields_t                             record_q;
  out_job_t                                   info;
  logic           [                      7:0] flags;
  logic                                       done_q;
  logic           [   AXI_ADDR_W-OffsetW-1:0] base_high_next;

  assign info = end_entry.info;

  // Take every response; each one has an owner queued at its address
  assign m_axi_bready = rst_n && btag_valid;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign btag_pop = b_fire;
  assign b_error = m_axi_bresp[1];
  assign record_resp = b_fire && btag.record;

  // Count data and metadata responses per job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < OUT_JOBS; s++) begin
        responses[s]  <= '0;
        resp_error[s] <= 1'b0;
      end
    end else begin
      if (b_fire && !btag.record) begin
        responses[btag.seq] <= responses[btag.seq] + 1'b1;
        if (b_error) resp_error[btag.seq] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        responses[info.seq]  <= '0;
        resp_error[info.seq] <= 1'b0;
      end
    end
  end

  // Ring position of the next record
  assign tail_next = (tail + 1'b1 >= cpl_size) ? '0 : tail + 1'b1;
  assign ring_full = (tail_next == cpl_head);

  // Build the record
  always_comb begin
    flags = '0;
    flags[FlagPhase] = record_q.phase;
    flags[FlagRebuilt] = record_q.rebuilt;
    flags[FlagSoft] = record_q.soft_read;
  end

  // Step through the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= CPL_IDLE;
      tail        <= '0;
      phase       <= 1'b1;
      done_q      <= 1'b0;
      done_status <= OUT_OK;
    end else begin
      case (state)
        CPL_IDLE: begin
          if (end_valid) state <= CPL_DATA_RESP;
        end

        CPL_DATA_RESP: begin
          if (responses[info.seq] == end_entry.bursts) begin
            if (end_entry.dp_error) begin
              done_status <= OUT_DP_ERR;
              state       <= CPL_DONE;
            end else if (resp_error[info.seq]) begin
              done_status <= OUT_BUS_ERR;
              state       <= CPL_DONE;
            end else begin
              state <= CPL_RING;
            end
          end
        end

        CPL_RING: begin
          if (!ring_full) state <= CPL_ADDR;
        end

        CPL_ADDR: begin
          state <= CPL_ISSUE;
        end

        CPL_ISSUE: begin
          if (record_take) state <= CPL_RECORD_RESP;
        end

        CPL_RECORD_RESP: begin
          if (record_resp) begin
            if (b_error) begin
              done_status <= OUT_BUS_ERR;
            end else begin
              done_status <= OUT_OK;
              tail        <= tail_next;
              if (tail_next == '0) phase <= !phase;
            end
            state <= CPL_DONE;
          end
        end

        default: begin
          if (done_valid && done_ready) state <= CPL_IDLE;
        end
      endcase

      // Offer the outcome one cycle after it is known
      if (done_valid && done_ready) begin
        done_q <= 1'b0;
      end else if (state == CPL_DONE) begin
        done_q <= 1'b1;
      end
    end
  end

  // Split the address add so that the upper bits only increment
  assign base_high_next = (AXI_ADDR_W - OffsetW)'(add_one(
      AXI_ADDR_W'(cpl_base[AXI_ADDR_W-1:OffsetW])
  ));

  // Hold the record address above its 16-byte alignment, because the ring
  // base register has no lower bits and those flops would be constant
  always_ff @(posedge clk) begin
    if (state == CPL_RING) begin
      low_sum <= {1'b0, cpl_base[OffsetW-1:RecordShiftW]} + {1'b0, tail};
      record_q <= '{
          lba: info.lba,
          sense: info.sense,
          job: info.job,
          phase: phase,
          rebuilt: info.rebuilt,
          soft_read: info.soft_read,
          iterations: info.iterations,
          rounds: info.rounds,
          erased: info.erased,
          host_tag: info.host_tag
      };
    end
    if (state == CPL_ADDR) begin
      addr_q <= {
        low_sum[OffsetW] ? base_high_next : cpl_base[AXI_ADDR_W-1:OffsetW],
        low_sum[OffsetW-1:RecordShiftW]
      };
    end
  end

  assign done_valid = rst_n && done_q;
  assign record_valid = (state == CPL_ISSUE);
  assign record_addr = {addr_q, RecordShiftW'(0)};
  assign record_data = {
    record_q.lba,
    8'(record_q.sense),
    8'(record_q.job),
    flags,
    8'(record_q.iterations),
    8'(record_q.rounds),
    record_q.erased ? CPL_ERASED : CPL_OK,
    record_q.host_tag
  };
  assign end_pop = done_valid && done_ready;
  assign done_job = info.job;
  assign cpl_tail = tail;

  // The write ID is fixed at zero, so responses come back in address order
  logic unused_inputs;
  assign unused_inputs = ^{
    m_axi_bid, m_axi_bresp[0], info.data_addr, info.meta_addr, cpl_base[RecordShiftW-1:0]
  };

endmodule
