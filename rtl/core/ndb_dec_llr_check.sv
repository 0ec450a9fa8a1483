// LLR word CRC check

module ndb_dec_llr_check
  import ndb_pkg::*;
#(
    parameter int STAGES = 3
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  in_expected,
    input  logic                  rsp_valid,
    input  logic [LLR_WORD_W-1:0] rsp_data,
    input  crc_t                  rsp_crc,
    output logic                  error
);

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] missing_q;
  crc_t              crc_q      [STAGES];
  logic              tree_valid;
  crc_t              tree_crc;

  ndb_crc32c_word #(
      .DATA_W(LLR_WORD_W),
      .STAGES(STAGES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_expected),
      .in_data  (rsp_data),
      .out_valid(tree_valid),
      .out_crc  (tree_crc)
  );

  // Carry the stored CRC and a missing response beside the tree
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q   <= '0;
      missing_q <= '0;
    end else begin
      valid_q   <= {valid_q[STAGES-2:0], in_expected};
      missing_q <= {missing_q[STAGES-2:0], in_expected && !rsp_valid};
    end
  end

  always_ff @(posedge clk) begin
    crc_q[0] <= rsp_crc;
    for (int s = 1; s < STAGES; s++) crc_q[s] <= crc_q[s-1];
  end

  assign error = valid_q[STAGES-1] && tree_valid
      && (missing_q[STAGES-1] || (tree_crc != crc_q[STAGES-1]));

endmodule
