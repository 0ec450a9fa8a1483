// Running CRC over a stream of words

module ndb_crc_step #(
    parameter  int               CRC_W   = 32,
    parameter  logic [CRC_W-1:0] POLY    = 32'h82F6_3B78,
    parameter  bit               REFLECT = 1'b1,
    parameter  logic [CRC_W-1:0] INIT    = '1,
    parameter  logic [CRC_W-1:0] XOR_OUT = '1,
    parameter  int               DATA_W  = 128,
    parameter  int               STAGES  = 1,
    parameter  bit               FULL    = 1'b0,
    localparam int               Bytes   = DATA_W / 8,
    localparam int               CountW  = $clog2(Bytes + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_start,
    input  logic              in_last,
    input  logic [DATA_W-1:0] in_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every word is whole when FULL is set, so the count is not read
    input  logic [CountW-1:0] in_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              out_valid,
    output logic              out_last,
    output logic [ CRC_W-1:0] out_crc
);

  // A word of fewer than Bytes bytes is moved to the top of the word, so the
  // zeros ahead of it pass through the shared data matrix without effect.
  // The state then only needs the transition for that many bytes.

  function automatic logic [CRC_W-1:0] zero_step(logic [CRC_W-1:0] state);
    if (REFLECT) return state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
    return state[CRC_W-1] ? ((state << 1) ^ POLY) : (state << 1);
  endfunction

  // Row o of the transition over n bytes holds the state bits that reach bit o
  function automatic logic [CRC_W-1:0][CRC_W-1:0] byte_transition(int n);
    logic [CRC_W-1:0][CRC_W-1:0] rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      logic [CRC_W-1:0] state = '0;
      state[j] = 1'b1;
      for (int b = 0; b < 8 * n; b++) state = zero_step(state);
      for (int o = 0; o < CRC_W; o++) rows[o][j] = state[o];
    end
    return rows;
  endfunction

  // Side band: start, last, a word present and, unless FULL, its byte count
  localparam int SideW = FULL ? 3 : 3 + CountW;

  logic [CountW-1:0] shift_bytes;
  logic [DATA_W-1:0] aligned_data;
  logic              tree_valid;
  logic [ CRC_W-1:0] tree_crc;
  logic [ SideW-1:0] tree_in_side;
  logic [ SideW-1:0] tree_side;
  logic              word_start;
  logic              word_last;
  logic              word_present;
  logic [CountW-1:0] word_bytes;
  logic [ CRC_W-1:0] base;
  logic [ CRC_W-1:0] advanced     [2**CountW];
  logic [ CRC_W-1:0] state_q;
  logic              out_valid_q;
  logic              out_last_q;

  // Move a short word to the top
  if (FULL) begin : g_full
    assign shift_bytes = '0;
    assign tree_in_side = {in_start, in_last, in_valid};
    assign {word_start, word_last, word_present} = tree_side;
    assign word_bytes = CountW'(Bytes);
  end else begin : g_counted
    assign shift_bytes = CountW'(Bytes) - in_bytes;
    assign tree_in_side = {in_start, in_last, in_valid, in_bytes};
    assign {word_start, word_last, word_present, word_bytes} = tree_side;
  end

  assign aligned_data = in_data << {shift_bytes, 3'b000};

  ndb_crc_xor_tree #(
      .CRC_W  (CRC_W),
      .POLY   (POLY),
      .REFLECT(REFLECT),
      .DATA_W (DATA_W),
      .STAGES (STAGES),
      .SIDE_W (SideW)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid || in_start),
      .in_data  (aligned_data),
      .in_side  (tree_in_side),
      .out_valid(tree_valid),
      .out_crc  (tree_crc),
      .out_side (tree_side)
  );

  // Advance the state by the byte count of the word
  assign base = word_start ? INIT : state_q;

  assign advanced[0] = base;

  // Fill the codes past a full word so the select never leaves the array
  for (genvar n = Bytes + 1; n < 2 ** CountW; n++) begin : g_unused_count
    assign advanced[n] = advanced[Bytes];
  end

  for (genvar n = 1; n <= Bytes; n++) begin : g_count
    localparam logic [CRC_W-1:0][CRC_W-1:0] Rows = byte_transition(n);
    for (genvar o = 0; o < CRC_W; o++) begin : g_bit
      assign advanced[n][o] = ^(base & Rows[o]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= INIT;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (tree_valid) begin
        state_q <= word_present ? (advanced[word_bytes] ^ tree_crc) : base;
      end
      out_valid_q <= tree_valid && word_present;
      out_last_q  <= tree_valid && word_present && word_last;
    end
  end

  assign out_valid = out_valid_q;
  assign out_last  = out_last_q;
  assign out_crc   = state_q ^ XOR_OUT;

endmodule
