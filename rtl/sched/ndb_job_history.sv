// Job history store

module ndb_job_history
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = MAX_JOBS
) (
    input logic clk,
    input logic rst_n,

    ndb_hist_if.store hist
);

  localparam int unsigned RecordsPerJob = MAX_ROUNDS + 1;
  localparam int unsigned Depth = NUM_JOBS * RecordsPerJob;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RecordW = ROUND_REC_W;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned EntryW = RecordW + CRC_W;

  // Bits of a record that either kind of write can set; the rest are stored
  // as zeros
  localparam int unsigned SummaryW = $bits(rebuild_sum_t);
  localparam int unsigned DataW = (RecordW > SummaryW) ? RecordW : SummaryW;

  // One queued access, writes and reads in arrival order
  typedef struct packed {
    logic             read;
    job_id_t          job;
    round_t           round;
    logic [DataW-1:0] data;
  } hist_op_t;

  hist_op_t                   queue_q         [QueueDepth];
  logic     [  QueuePtrW-1:0] write_ptr_q;
  logic     [  QueuePtrW-1:0] read_ptr_q;
  logic     [QueueCountW-1:0] count_q;
  hist_op_t                   push_op         [         3];
  logic     [            2:0] push_en;
  logic     [            1:0] push_count;
  logic                       pop;

  // Access pipeline
  logic                       op_valid_q;
  hist_op_t                   op_q;
  logic                       ram_valid_q;
  logic                       ram_read_q;
  logic     [      AddrW-1:0] ram_addr_q;
  logic     [      DataW-1:0] ram_data_q;
  logic     [      AddrW-1:0] op_addr;
  crc_t                       write_crc;
  logic                       write_crc_valid;
  logic     [     EntryW-1:0] ram_rdata;
  logic                       read_back_q;
  logic                       check_valid;
  crc_t                       check_crc;
  crc_t                       stored_crc_q;
  logic     [    RecordW-1:0] stored_data_q;
  logic                       rsp_valid_q;
  logic     [    RecordW-1:0] rsp_data_q;
  logic                       rsp_error_q;

  // Queue the write, the summary and the read of one cycle in that order
  always_comb begin
    push_op[0] = '{
        read: 1'b0,
        job: hist.wr_job,
        round: hist.wr_round,
        data: DataW'(hist.wr_rec)
    };
    push_op[1] = '{
        read: 1'b0,
        job: hist.sum_job,
        round: round_t'(MAX_ROUNDS),
        data: DataW'(hist.sum_data)
    };
    push_op[2] = '{read: 1'b1, job: hist.rd_job, round: hist.rd_round, data: '0};
    push_en = {hist.rd_valid, hist.sum_valid, hist.wr_valid};
    push_count = 2'(push_en[0]) + 2'(push_en[1]) + 2'(push_en[2]);
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + QueuePtrW'(push_count);
      read_ptr_q  <= read_ptr_q + QueuePtrW'(pop);
      count_q     <= count_q + QueueCountW'(push_count) - QueueCountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [QueuePtrW-1:0] slot;
    slot = write_ptr_q;
    for (int k = 0; k < 3; k++) begin
      if (push_en[k]) begin
        queue_q[slot] <= push_op[k];
        slot = slot + 1'b1;
      end
    end
  end

  // Take the oldest access
  always_ff @(posedge clk) begin
    if (!rst_n) op_valid_q <= 1'b0;
    else op_valid_q <= pop;
  end

  always_ff @(posedge clk) begin
    op_q <= queue_q[read_ptr_q];
  end

  // Place record r of job j at j * 13 + r
  assign op_addr = (AddrW'(op_q.job) << 3) + (AddrW'(op_q.job) << 2) + AddrW'(op_q.job) + AddrW'(op_q.round);

  ndb_crc32c_word #(
      .DATA_W(RecordW),
      .STAGES(1)
  ) u_write_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_q),
      .in_data  (RecordW'(op_q.data)),
      .out_valid(write_crc_valid),
      .out_crc  (write_crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) ram_valid_q <= 1'b0;
    else ram_valid_q <= op_valid_q;
  end

  always_ff @(posedge clk) begin
    ram_read_q <= op_q.read;
    ram_addr_q <= op_addr;
    ram_data_q <= op_q.data;
  end

  ndb_ram_sp #(
      .WIDTH(EntryW),
      .DEPTH(Depth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_valid_q),
      .we   (!ram_read_q),
      .addr (ram_addr_q),
      .wdata({write_crc, RecordW'(ram_data_q)}),
      .rdata(ram_rdata)
  );

  // Check the stored CRC of a read
  always_ff @(posedge clk) begin
    if (!rst_n) read_back_q <= 1'b0;
    else read_back_q <= ram_valid_q && ram_read_q;
  end

  ndb_crc32c_word #(
      .DATA_W(RecordW),
      .STAGES(1)
  ) u_read_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_back_q),
      .in_data  (ram_rdata[RecordW-1:0]),
      .out_valid(check_valid),
      .out_crc  (check_crc)
  );

  always_ff @(posedge clk) begin
    stored_crc_q  <= ram_rdata[EntryW-1:RecordW];
    stored_data_q <= ram_rdata[RecordW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= check_valid;
  end

  always_ff @(posedge clk) begin
    rsp_data_q  <= stored_data_q;
    rsp_error_q <= (check_crc != stored_crc_q);
  end

  assign hist.rsp_valid = rsp_valid_q && rst_n;
  assign hist.rsp_data  = rsp_data_q;
  assign hist.rsp_error = rsp_error_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The write CRC follows the access pipeline exactly
  logic unused_write_crc_valid;
  assign unused_write_crc_valid = write_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
