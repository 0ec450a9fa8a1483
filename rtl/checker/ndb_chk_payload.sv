// Checker payload datapath
module ndb_chk_payload
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bank answers, with the word address of each read
    input logic                       rsp_valid,
    input logic       [HD_WORD_W-1:0] rsp_data,
    input crc_t                       rsp_crc,
    input word_addr_t                 rsp_addr,

    // Sums and fields of the payload, once its last word is in
    output logic                 sums_valid,
    output logic                 word_error,
    output logic                 crc_mismatch,
    output logic                 guard_mismatch,
    output logic [REF_TAG_W-1:0] ref_tag,
    output logic [APP_TAG_W-1:0] app_tag
);

  localparam int unsigned CrcStages = 2;
  localparam int unsigned WordBytes = HD_WORD_W / 8;
  localparam int unsigned ByteCountW = $clog2(WordBytes + 1);
  localparam word_addr_t LastWord = word_addr_t'(HD_WORDS - 1);
  localparam word_addr_t LastUserWord = word_addr_t'(USER_BYTES / WordBytes - 1);
  localparam word_addr_t PiWord = word_addr_t'(PI_OFFSET / WordBytes);
  localparam int unsigned PiByte = PI_OFFSET % WordBytes;
  localparam int unsigned CrcByte = CRC_OFFSET % WordBytes;
  localparam int unsigned GuardW = 16;

  typedef struct packed {
    logic first;
    logic last;
    crc_t crc;
  } word_tag_t;

  logic                       in_valid;
  logic       [HD_WORD_W-1:0] in_data;
  crc_t                       in_crc;
  word_addr_t                 in_addr;
  logic                       in_first;
  logic                       in_last;
  logic                       in_user;
  logic                       in_user_last;
  logic                       word_valid;
  crc_t                       word_crc;
  word_tag_t                  tag_pipe      [CrcStages];
  word_tag_t                  word_tag;
  logic                       word_bad;
  logic                       bad_q;
  logic                       payload_valid;
  logic                       payload_last;
  crc_t                       payload_crc;
  logic                       guard_valid;
  logic                       guard_last;
  logic       [   GuardW-1:0] guard_crc;
  logic       [   GuardW-1:0] guard_q;
  logic       [   GuardW-1:0] stored_guard;
  crc_t                       stored_crc;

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
      in_addr <= rsp_addr;
    end
  end

  assign in_first = (in_addr == '0);
  assign in_last = (in_addr == LastWord);
  assign in_user = (in_addr <= LastUserWord);
  assign in_user_last = (in_addr == LastUserWord);

  // Check each word against its stored CRC-32C
  ndb_crc32c_word #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_word_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(word_valid),
      .out_crc  (word_crc)
  );

  always_ff @(posedge clk) begin
    tag_pipe[0] <= '{first: in_first, last: in_last, crc: in_crc};
    for (int s = 1; s < CrcStages; s++) tag_pipe[s] <= tag_pipe[s-1];
  end

  assign word_tag = tag_pipe[CrcStages-1];
  assign word_bad = word_valid && (word_crc != word_tag.crc);

  // Collect the payload's word errors, and hold them at its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_q      <= 1'b0;
      word_error <= 1'b0;
    end else if (word_valid) begin
      bad_q <= (!word_tag.first && bad_q) || word_bad;
      if (word_tag.last) word_error <= (!word_tag.first && bad_q) || word_bad;
    end
  end

  // Run the CRC-32C over bytes 0 to 4219, leaving out the stored CRC
  ndb_crc32c_step #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages)
  ) u_payload_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_start (in_valid && in_first),
      .in_last  (in_last),
      .in_data  (in_data),
      .in_bytes (in_last ? ByteCountW'(CrcByte) : ByteCountW'(WordBytes)),
      .out_valid(payload_valid),
      .out_last (payload_last),
      .out_crc  (payload_crc)
  );

  // Run the guard over the user data
  ndb_crc16_t10_step #(
      .DATA_W(HD_WORD_W),
      .STAGES(CrcStages),
      .FULL  (1'b1)
  ) u_guard (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && in_user),
      .in_start (in_valid && in_first),
      .in_last  (in_user_last),
      .in_data  (in_data),
      .in_bytes (ByteCountW'(WordBytes)),
      .out_valid(guard_valid),
      .out_last (guard_last),
      .out_crc  (guard_crc)
  );

  always_ff @(posedge clk) begin
    if (guard_valid && guard_last) guard_q <= guard_crc;
  end

  // Capture the protection information and the stored CRC. The fields are
  // big-endian and the CRC is little-endian.
  always_ff @(posedge clk) begin
    if (in_valid && in_addr == PiWord) begin
      stored_guard <= {in_data[8*PiByte+:8], in_data[8*(PiByte+1)+:8]};
      app_tag <= {in_data[8*(PiByte+2)+:8], in_data[8*(PiByte+3)+:8]};
      ref_tag <= {
        in_data[8*(PiByte+4)+:8],
        in_data[8*(PiByte+5)+:8],
        in_data[8*(PiByte+6)+:8],
        in_data[8*(PiByte+7)+:8]
      };
    end
    if (in_valid && in_last) stored_crc <= in_data[8*CrcByte+:CRC_W];
  end

  // The payload CRC is the last sum to finish
  assign sums_valid = payload_valid && payload_last;
  assign crc_mismatch = (payload_crc != stored_crc);
  assign guard_mismatch = (guard_q != stored_guard);

endmodule
