// Pipelined cyclic rotator

module ndb_dec_rotator #(
    parameter  int LANES   = 256,
    parameter  int LANE_W  = 8,
    parameter  int STAGES  = 3,
    localparam int AmountW = $clog2(LANES)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    in_valid,
    input  logic [     AmountW-1:0] in_amount,
    input  logic [LANES*LANE_W-1:0] in_data,
    output logic                    out_valid,
    output logic [LANES*LANE_W-1:0] out_data
);

  // Split the log-shifter levels over the register stages, earliest first
  localparam int LevelsPerStage = (AmountW + STAGES - 1) / STAGES;

  typedef logic [LANES*LANE_W-1:0] word_t;

  // Rotate by 2^level when the amount bit is set: out[r] = in[(r + d) mod LANES]
  function automatic word_t rotate_level(word_t word, int level);
    word_t result;
    for (int r = 0; r < LANES; r++) begin
      result[r*LANE_W+:LANE_W] = word[((r+(1<<level))%LANES)*LANE_W+:LANE_W];
    end
    return result;
  endfunction

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int First = s * LevelsPerStage;
    localparam int Last = ((s + 1) * LevelsPerStage < AmountW) ? (s + 1) * LevelsPerStage : AmountW;

    word_t               data_in;
    logic  [AmountW-1:0] amount_in;
    logic                valid_in;
    word_t               data_out;
    word_t               data_q;
    /* verilator lint_off UNUSEDSIGNAL */
    // The last stage passes no amount on
    logic  [AmountW-1:0] amount_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                valid_q;

    if (s == 0) begin : g_head
      assign data_in   = in_data;
      assign amount_in = in_amount;
      assign valid_in  = in_valid;
    end else begin : g_tail
      assign data_in   = g_stage[s-1].data_q;
      assign amount_in = g_stage[s-1].amount_q;
      assign valid_in  = g_stage[s-1].valid_q;
    end

    // Apply this stage's levels
    always_comb begin
      data_out = data_in;
      for (int level = First; level < Last; level++) begin
        if (amount_in[level]) data_out = rotate_level(data_out, level);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) valid_q <= 1'b0;
      else valid_q <= valid_in;
    end

    always_ff @(posedge clk) begin
      data_q <= data_out;
    end

    // Pass the amount on to the stages that still use it
    if (s < STAGES - 1) begin : g_amount
      always_ff @(posedge clk) begin
        amount_q <= amount_in;
      end
    end else begin : g_no_amount
      assign amount_q = '0;
    end
  end

  assign out_valid = g_stage[STAGES-1].valid_q;
  assign out_data  = g_stage[STAGES-1].data_q;

endmodule
