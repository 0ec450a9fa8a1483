// Write-phase datapath

module ndb_dec_write_path
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         in_valid,
    input  wr_ctl_t                      in_ctl,
    // Copies of the edge index, one for each check-node lane group
    input  edge_t     [STATE_GROUPS-1:0] in_group_edge,
    input  logic      [ FIFO_WORD_W-1:0] fifo_word,
    input  cn_state_t [       LANES-1:0] held_state,
    output logic                         out_valid,
    output wr_ctl_t                      out_ctl,
    output logic      [ POST_WORD_W-1:0] out_post,
    output logic      [       LANES-1:0] out_c2v_sign,
    output logic      [       LANES-1:0] out_hd,
    output logic      [       LANES-1:0] out_flip,
    // New messages of the edge at the input, for the simulation trace
    output msg_t      [       LANES-1:0] c2v_message,
    // Saturation that the code never needs
    output logic                         post_overrange
);

  logic [LANES-1:0] lane_overrange;
  logic [POST_WORD_W-1:0] post_next;
  logic [LANES-1:0] c2v_sign_next;

  // Add the new check-to-variable message to the v2c message
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      v2c_t                   v2c;
      logic                   sign;
      mag_t                   magnitude;
      logic signed [POST_W:0] sum;
      v2c = v2c_t'(fifo_word[lane*FIFO_LANE_W+:V2C_W]);
      sign = held_state[lane].parity ^ v2c[V2C_W-1];
      magnitude = (in_group_edge[lane/STATE_GROUP_LANES] == held_state[lane].idx) ?
          held_state[lane].mag_idx :
          held_state[lane].mag_other;
      sum = (POST_W + 1)'(v2c) +
          (sign ? -$signed({5'b00000, magnitude}) : $signed({5'b00000, magnitude}));
      lane_overrange[lane] = (sum > $signed((POST_W + 1)'(POST_MAX))) ||
          (sum < -$signed((POST_W + 1)'(POST_MAX)));
      post_next[lane*POST_W+:POST_W] = sat_post(sum);
      c2v_sign_next[lane] = sign;
      c2v_message[lane] = sign ? -msg_t'({1'b0, magnitude}) : msg_t'({1'b0, magnitude});
    end
  end

  assign post_overrange = in_valid && (|lane_overrange);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    out_ctl      <= in_ctl;
    out_post     <= post_next;
    out_c2v_sign <= c2v_sign_next;
    for (int lane = 0; lane < LANES; lane++) begin
      out_hd[lane]   <= post_next[lane*POST_W+POST_W-1];
      out_flip[lane] <= post_next[lane*POST_W+POST_W-1] ^ fifo_word[lane*FIFO_LANE_W+V2C_W];
    end
  end

endmodule
