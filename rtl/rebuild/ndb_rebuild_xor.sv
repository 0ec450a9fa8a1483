// Rebuild XOR engine

module ndb_rebuild_xor
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One member's pass over its hard-decision bank
    input logic       start,
    input core_id_t   start_core,
    input bank_id_t   start_bank,
    input word_addr_t start_addr,
    input logic       start_first,
    input logic       abort,

    output logic       busy,
    output logic       done,
    output logic       done_bank_error,
    output logic       done_buffer_error,
    output word_addr_t done_addr,
    input  logic       done_ack,

    // Member bank reads
    ndb_hd_rd_if.reader hd,

    // Rebuild buffer
    output logic                       buf_rd_en,
    output word_addr_t                 buf_rd_addr,
    input  logic       [HD_WORD_W-1:0] buf_rd_data,
    input  crc_t                       buf_rd_crc,
    output logic                       buf_wr_en,
    output word_addr_t                 buf_wr_addr,
    output logic       [HD_WORD_W-1:0] buf_wr_data,
    output crc_t                       buf_wr_crc
);

  localparam int unsigned CrcStages = 2;
  localparam word_addr_t LastWord = word_addr_t'(HD_WORDS - 1);

  // CRC-32C of the all-zero word. The CRC is affine, so the CRC of the XOR of
  // two words is the XOR of their CRCs and this constant.
  function automatic crc_t zero_word_crc();
    crc_t state = '1;
    for (int i = 0; i < HD_WORD_W; i++) begin
      state = state[0] ? ((state >> 1) ^ 32'h82F6_3B78) : (state >> 1);
    end
    return ~state;
  endfunction

  localparam crc_t ZeroCrc = zero_word_crc();

  typedef struct packed {
    word_addr_t           addr;
    logic [HD_WORD_W-1:0] bank_data;
    crc_t                 bank_crc;
    logic [HD_WORD_W-1:0] buf_data;
    crc_t                 buf_crc;
  } word_t;

  // Pass control
  logic                       running_q;
  logic                       issuing_q;
  logic                       first_q;
  logic                       stopped_q;
  logic                       done_q;
  logic                       bank_error_q;
  logic                       buffer_error_q;
  word_addr_t                 error_addr_q;
  word_addr_t                 next_addr_q;
  core_id_t                   core_q;
  bank_id_t                   bank_q;
  logic                       start_fire;
  logic                       conflict;
  logic                       req_fire;

  // Word pipeline: request, buffer read, answers, CRC stages, write
  logic                       read_valid_q;
  word_addr_t                 read_addr_q;
  logic                       answer_valid_q;
  word_addr_t                 answer_addr_q;
  logic                       check_in_valid_q;
  word_t                      check_in_q;
  logic                       check_valid_q    [CrcStages];
  word_t                      check_pipe_q     [CrcStages];
  logic                       check_out_valid;
  word_t                      check_out;
  logic                       bank_crc_valid;
  crc_t                       bank_crc_calc;
  logic                       buf_crc_valid;
  crc_t                       buf_crc_calc;
  logic                       write_valid_q;
  word_addr_t                 write_addr_q;
  logic       [HD_WORD_W-1:0] write_data_q;
  crc_t                       write_crc_q;
  logic                       write_bank_ok_q;
  logic                       write_buf_ok_q;
  logic                       write_error;
  logic                       pipe_empty;

  assign start_fire = start && !running_q;

  // Hold a word back when its buffer read would meet a write of the same
  // half. The word leaving the CRC stages now is written in the cycle of this
  // word's buffer read.
  assign check_out_valid = check_valid_q[CrcStages-1];
  assign check_out = check_pipe_q[CrcStages-1];
  assign conflict = !first_q && check_out_valid && (check_out.addr[0] == next_addr_q[0]);

  assign hd.req_valid = rst_n && issuing_q && !stopped_q && !abort && !conflict;
  assign hd.req_core = core_q;
  assign hd.req_bank = bank_q;
  assign hd.req_addr = next_addr_q;
  assign hd.req_source = SRC_HD_BANK;
  assign req_fire = hd.req_valid && hd.req_ready;

  // Step through the member's words from the start address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      issuing_q   <= 1'b0;
      first_q     <= 1'b0;
      next_addr_q <= '0;
      core_q      <= '0;
      bank_q      <= '0;
    end else if (start_fire) begin
      running_q   <= 1'b1;
      issuing_q   <= 1'b1;
      first_q     <= start_first;
      next_addr_q <= start_addr;
      core_q      <= start_core;
      bank_q      <= start_bank;
    end else begin
      if (req_fire) begin
        next_addr_q <= next_addr_q + 1'b1;
        if (next_addr_q == LastWord) issuing_q <= 1'b0;
      end
      if (done_q && done_ack) running_q <= 1'b0;
    end
  end

  // Carry each word to the cycle its answers arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      answer_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= req_fire;
      answer_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    read_addr_q   <= next_addr_q;
    answer_addr_q <= read_addr_q;
  end

  // Read the buffer word unless this member is the first
  assign buf_rd_en   = read_valid_q && !first_q;
  assign buf_rd_addr = read_addr_q;

  // Register both answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_in_valid_q <= 1'b0;
    end else begin
      check_in_valid_q <= answer_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    check_in_q.addr      <= answer_addr_q;
    check_in_q.bank_data <= hd.rsp_data;
    check_in_q.bank_crc  <= hd.rsp_crc;
    check_in_q.buf_data  <= buf_rd_data;
    check_in_q.buf_crc   <= buf_rd_crc;
  end

  // Recompute both CRCs while the words wait beside them
  ndb_crc32c_word #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_bank_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_in_valid_q),
      .in_data  (check_in_q.bank_data),
      .out_valid(bank_crc_valid),
      .out_crc  (bank_crc_calc)
  );

  ndb_crc32c_word #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_buf_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_in_valid_q),
      .in_data  (check_in_q.buf_data),
      .out_valid(buf_crc_valid),
      .out_crc  (buf_crc_calc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CrcStages; s++) check_valid_q[s] <= 1'b0;
    end else begin
      check_valid_q[0] <= check_in_valid_q;
      for (int s = 1; s < CrcStages; s++) check_valid_q[s] <= check_valid_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    check_pipe_q[0] <= check_in_q;
    for (int s = 1; s < CrcStages; s++) check_pipe_q[s] <= check_pipe_q[s-1];
  end

  // Compare, combine and register the word for the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= check_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_addr_q    <= check_out.addr;
    write_bank_ok_q <= (bank_crc_calc == check_out.bank_crc);
    write_buf_ok_q  <= first_q || (buf_crc_calc == check_out.buf_crc);
    if (first_q) begin
      write_data_q <= check_out.bank_data;
      write_crc_q  <= check_out.bank_crc;
    end else begin
      write_data_q <= check_out.bank_data ^ check_out.buf_data;
      write_crc_q  <= check_out.bank_crc ^ check_out.buf_crc ^ ZeroCrc;
    end
  end

  // Write good words until the first error or the abort
  assign write_error = write_valid_q && !stopped_q && !(write_bank_ok_q && write_buf_ok_q);
  assign buf_wr_en   = write_valid_q && !stopped_q && !abort && write_bank_ok_q && write_buf_ok_q;
  assign buf_wr_addr = write_addr_q;
  assign buf_wr_data = write_data_q;
  assign buf_wr_crc  = write_crc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q      <= 1'b0;
      bank_error_q   <= 1'b0;
      buffer_error_q <= 1'b0;
      error_addr_q   <= '0;
    end else if (start_fire) begin
      stopped_q      <= 1'b0;
      bank_error_q   <= 1'b0;
      buffer_error_q <= 1'b0;
      error_addr_q   <= '0;
    end else if (write_error) begin
      stopped_q      <= 1'b1;
      bank_error_q   <= !write_bank_ok_q;
      buffer_error_q <= !write_buf_ok_q;
      error_addr_q   <= write_addr_q;
    end else if (abort && running_q) begin
      stopped_q <= 1'b1;
    end
  end

  // Finish once every issued word has left the pipeline
  always_comb begin
    pipe_empty = !read_valid_q && !answer_valid_q && !check_in_valid_q && !write_valid_q;
    for (int s = 0; s < CrcStages; s++) pipe_empty = pipe_empty && !check_valid_q[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (done_q && done_ack) begin
      done_q <= 1'b0;
    end else if (running_q && !done_q && (!issuing_q || stopped_q) && pipe_empty) begin
      done_q <= 1'b1;
    end
  end

  assign busy              = running_q;
  assign done              = done_q;
  assign done_bank_error   = bank_error_q;
  assign done_buffer_error = buffer_error_q;
  assign done_addr         = error_addr_q;

  // The pipeline keeps its own valid flags, which the checker compares
  logic unused_valid;
  assign unused_valid = ^{bank_crc_valid, buf_crc_valid, hd.rsp_valid};

endmodule
