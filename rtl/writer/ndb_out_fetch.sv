// Output writer word fetch and check
module ndb_out_fetch
  import ndb_pkg::*;
  import ndb_out_pkg::*;
#(
    parameter int unsigned WORD_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Start reading a job's words
    input  logic         start,
    input  core_id_t     start_core,
    input  bank_id_t     start_bank,
    input  data_source_e start_source,
    output logic         idle,

    // Hard-decision bank read port
    output logic                         req_valid,
    input  logic                         req_ready,
    output core_id_t                     req_core,
    output bank_id_t                     req_bank,
    output word_addr_t                   req_addr,
    output data_source_e                 req_source,
    input  logic                         rsp_valid,
    input  logic         [HD_WORD_W-1:0] rsp_data,
    input  crc_t                         rsp_crc,

    // Checked words into the word buffer
    output logic                 word_push,
    output logic [HD_WORD_W-1:0] word_data,
    input  logic                 word_pop,

    // Check outcome at the last word of a job
    output logic        verify_push,
    output out_verify_t verify_result,

    output logic dp_error_event
);

  localparam int unsigned CreditW = $clog2(WORD_DEPTH + 1);
  localparam int unsigned CrcStages = 2;
  localparam word_addr_t LastWord = word_addr_t'(JOB_WORDS - 1);

  typedef struct packed {
    logic first;
    logic last;
  } word_tag_t;

  typedef struct packed {
    logic [HD_WORD_W-1:0] data;
    crc_t                 crc;
    word_tag_t            tag;
  } word_side_t;

  logic                          reading;
  logic       [     CreditW-1:0] credits;
  logic                          req_fire;
  logic                          word_drop;
  word_tag_t                     flight_tag [HD_RD_LATENCY];
  logic                          in_valid;
  logic       [   HD_WORD_W-1:0] in_data;
  crc_t                          in_crc;
  word_tag_t                     in_tag;
  word_side_t                    in_side;
  logic                          chk_valid;
  crc_t                          chk_crc;
  word_side_t                    chk_side;
  word_side_t                    side_pipe  [    CrcStages];
  logic                          crc_match;
  logic                          job_bad;
  logic                          bad_q;
  logic       [WORD_COUNT_W-1:0] good_q;
  logic       [WORD_COUNT_W-1:0] good_count;

  // Issue the job's reads while the word buffer has room for each answer
  assign req_valid = rst_n && reading && (credits != '0);
  assign req_fire = req_valid && req_ready;
  assign idle = !reading;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      req_addr   <= '0;
      req_core   <= '0;
      req_bank   <= '0;
      req_source <= SRC_HD_BANK;
    end else if (start) begin
      reading    <= 1'b1;
      req_addr   <= '0;
      req_core   <= start_core;
      req_bank   <= start_bank;
      req_source <= start_source;
    end else if (req_fire) begin
      req_addr <= req_addr + 1'b1;
      if (req_addr == LastWord) reading <= 1'b0;
    end
  end

  // Return a credit for every word that leaves the buffer or is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CreditW'(WORD_DEPTH);
    end else begin
      credits <= credits - CreditW'(req_fire) + CreditW'(word_pop) + CreditW'(word_drop);
    end
  end

  // Carry each read's position through the fixed bank latency
  always_ff @(posedge clk) begin
    flight_tag[0] <= '{first: (req_addr == '0), last: (req_addr == LastWord)};
    for (int s = 1; s < HD_RD_LATENCY; s++) flight_tag[s] <= flight_tag[s-1];
  end

  // Register the answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      in_data <= rsp_data;
      in_crc  <= rsp_crc;
      in_tag  <= flight_tag[HD_RD_LATENCY-1];
    end
  end

  // Recompute the word's CRC-32C while the word waits beside it
  assign in_side = '{data: in_data, crc: in_crc, tag: in_tag};

  ndb_crc32c_word #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_word_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(chk_valid),
      .out_crc  (chk_crc)
  );

  always_ff @(posedge clk) begin
    side_pipe[0] <= in_side;
    for (int s = 1; s < CrcStages; s++) side_pipe[s] <= side_pipe[s-1];
  end

  assign chk_side = side_pipe[CrcStages-1];

  // Pass good words until the first bad one of the job, and drop the rest
  assign crc_match = (chk_crc == chk_side.crc);
  assign job_bad = !chk_side.tag.first && bad_q;
  assign word_push = chk_valid && crc_match && !job_bad;
  assign word_drop = chk_valid && !word_push;
  assign word_data = chk_side.data;
  assign good_count = (chk_side.tag.first ? '0 : good_q) + WORD_COUNT_W'(word_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_q          <= 1'b0;
      good_q         <= '0;
      dp_error_event <= 1'b0;
    end else begin
      if (chk_valid) begin
        bad_q  <= job_bad || !crc_match;
        good_q <= good_count;
      end
      dp_error_event <= chk_valid && !crc_match && !job_bad;
    end
  end

  assign verify_push   = chk_valid && chk_side.tag.last;
  assign verify_result = '{dp_error: job_bad || !crc_match, good_words: good_count};

endmodule
