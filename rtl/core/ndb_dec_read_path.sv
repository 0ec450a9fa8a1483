// Read-phase datapath

module ndb_dec_read_path
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
#(
    parameter int SHIFT_STAGES = 3
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         flush,
    // Circulant arriving with its memory data
    input  logic                                         in_valid,
    input  rd_ctl_t                                      in_ctl,
    input  logic       [  LLR_WORD_W-1:0]                llr_data,
    input  logic       [ POST_WORD_W-1:0]                post_data,
    input  logic       [       LANES-1:0]                sign_data,
    input  cn_stored_t [       LANES-1:0]                state_data,
    // Check pass hard decisions in layer alignment
    output logic                                         check_valid,
    output logic                                         check_first,
    output logic                                         check_last,
    output logic       [       LANES-1:0]                check_hd,
    // v2c messages towards the FIFO and the check-node units
    output logic                                         out_valid,
    output rd_ctl_t                                      out_ctl,
    output logic       [ FIFO_WORD_W-1:0]                out_fifo_word,
    output logic       [       LANES-1:0][RUNNING_W-1:0] out_mag,
    output logic       [       LANES-1:0]                out_sign,
    // Copies of the valid for each FIFO group, and of the valid, first flag
    // and edge for each check-node lane group
    output logic       [ FIFO_GROUPS-1:0]                out_push,
    output logic       [STATE_GROUPS-1:0]                out_group_valid,
    output logic       [STATE_GROUPS-1:0]                out_group_first,
    output edge_t      [STATE_GROUPS-1:0]                out_group_edge,
    // Saturation that the code never needs
    output logic                                         v2c_overrange
);

  typedef logic [POST_WORD_W-1:0] post_word_t;
  typedef logic [LANES*MSG_W-1:0] msg_word_t;

  post_word_t             source_word;
  cn_stored_t [LANES-1:0] old_state;
  logic       [LANES-1:0] sign_q;
  rd_ctl_t                ctl_q          [  SHIFT_STAGES];
  msg_word_t              c2v_old;
  msg_word_t              c2v_q          [SHIFT_STAGES-1];
  logic                   rotated_valid;
  post_word_t             rotated;
  logic       [LANES-1:0] lane_overrange;

  // Select the channel LLR or the stored posterior
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_ctl.from_llr) begin
        source_word[lane*POST_W+:POST_W] = POST_W'($signed(llr_data[lane*LLR_W+:LLR_W]));
      end else begin
        source_word[lane*POST_W+:POST_W] = post_data[lane*POST_W+:POST_W];
      end
    end
  end

  // Rotate into the alignment of this layer
  ndb_dec_rotator #(
      .LANES (LANES),
      .LANE_W(POST_W),
      .STAGES(SHIFT_STAGES)
  ) u_shifter (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_amount(in_ctl.rot),
      .in_data  (source_word),
      .out_valid(rotated_valid),
      .out_data (rotated)
  );

  // Carry the control beside the shifter
  always_ff @(posedge clk) begin
    ctl_q[0] <= in_ctl;
    for (int s = 1; s < SHIFT_STAGES; s++) ctl_q[s] <= ctl_q[s-1];
  end

  // Load the layer state once, as its first circulant arrives
  always_ff @(posedge clk) begin
    if (in_valid && in_ctl.layer_first && !in_ctl.iter0 && !in_ctl.check) old_state <= state_data;
    sign_q <= sign_data;
  end

  // Rebuild the old check-to-variable messages, zero in the first iteration
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mag_t magnitude;
      magnitude = (ctl_q[0].edge_index == old_state[lane].idx) ? old_state[lane].mag_idx :
          old_state[lane].mag_other;
      if (ctl_q[0].iter0) magnitude = '0;
      c2v_old[lane*MSG_W+:MSG_W] = sign_q[lane] ? -MSG_W'(magnitude) : MSG_W'(magnitude);
    end
  end

  always_ff @(posedge clk) begin
    c2v_q[0] <= c2v_old;
    for (int s = 1; s < SHIFT_STAGES - 1; s++) c2v_q[s] <= c2v_q[s-1];
  end

  // Form the v2c messages
  logic                                     v2c_valid_q;
  rd_ctl_t                                  v2c_ctl_q;
  logic    [FIFO_WORD_W-1:0]                v2c_word_q;
  logic    [      LANES-1:0][RUNNING_W-1:0] v2c_mag_q;
  logic    [      LANES-1:0]                v2c_sign_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [POST_W:0] difference;
      difference = $signed({rotated[lane*POST_W+POST_W-1], rotated[lane*POST_W+:POST_W]}) -
          $signed({{(POST_W + 1 - MSG_W) {c2v_q[SHIFT_STAGES-2][lane*MSG_W+MSG_W-1]}},
                     c2v_q[SHIFT_STAGES-2][lane*MSG_W+:MSG_W]});
      lane_overrange[lane] = (difference > $signed((POST_W + 1)'(V2C_LIMIT))) ||
          (difference < -$signed((POST_W + 1)'(V2C_LIMIT)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) v2c_valid_q <= 1'b0;
    else v2c_valid_q <= rotated_valid && !ctl_q[SHIFT_STAGES-1].check;
  end

  always_ff @(posedge clk) begin
    v2c_ctl_q <= ctl_q[SHIFT_STAGES-1];
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [POST_W:0] difference;
      v2c_t                   v2c;
      logic                   old_hd;
      difference = $signed({rotated[lane*POST_W+POST_W-1], rotated[lane*POST_W+:POST_W]}) -
          $signed({{(POST_W + 1 - MSG_W) {c2v_q[SHIFT_STAGES-2][lane*MSG_W+MSG_W-1]}},
                     c2v_q[SHIFT_STAGES-2][lane*MSG_W+:MSG_W]});
      v2c = sat_v2c(difference);
      old_hd = rotated[lane*POST_W+POST_W-1];
      v2c_word_q[lane*FIFO_LANE_W+:FIFO_LANE_W] <= {old_hd, v2c};
      v2c_sign_q[lane] <= v2c[V2C_W-1];
      if (v2c[V2C_W-1]) begin
        v2c_mag_q[lane] <= (-v2c > v2c_t'(RUNNING_MAX)) ? running_t'(RUNNING_MAX) : running_t'(-v2c);
      end else begin
        v2c_mag_q[lane] <= (v2c > v2c_t'(RUNNING_MAX)) ? running_t'(RUNNING_MAX) : running_t'(v2c);
      end
    end
  end

  // Copy the valid and the check-node controls for each lane group
  // One register cannot drive the FIFO tiles or the check-node registers of
  // every lane in time. The copies carry keep so that synthesis does not merge
  // them back.
  for (genvar g = 0; g < FIFO_GROUPS; g++) begin : g_push
    (* keep *) logic push_copy;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) push_copy <= 1'b0;
      else push_copy <= rotated_valid && !ctl_q[SHIFT_STAGES-1].check;
    end

    assign out_push[g] = push_copy;
  end

  for (genvar g = 0; g < STATE_GROUPS; g++) begin : g_group
    (* keep *)logic  valid_copy;
    (* keep *)logic  first_copy;
    (* keep *)edge_t edge_copy;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) valid_copy <= 1'b0;
      else valid_copy <= rotated_valid && !ctl_q[SHIFT_STAGES-1].check;
    end

    always_ff @(posedge clk) begin
      first_copy <= ctl_q[SHIFT_STAGES-1].layer_first;
      edge_copy  <= ctl_q[SHIFT_STAGES-1].edge_index;
    end

    assign out_group_valid[g] = valid_copy;
    assign out_group_first[g] = first_copy;
    assign out_group_edge[g]  = edge_copy;
  end

  assign v2c_overrange = rotated_valid && !ctl_q[SHIFT_STAGES-1].check && (|lane_overrange);

  // Hard decisions of the check pass
  assign check_valid = rotated_valid && ctl_q[SHIFT_STAGES-1].check;
  assign check_first = ctl_q[SHIFT_STAGES-1].layer_first;
  assign check_last = ctl_q[SHIFT_STAGES-1].layer_last;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check_hd
    assign check_hd[lane] = rotated[lane*POST_W+POST_W-1];
  end

  assign out_valid     = v2c_valid_q;
  assign out_ctl       = v2c_ctl_q;
  assign out_fifo_word = v2c_word_q;
  assign out_mag       = v2c_mag_q;
  assign out_sign      = v2c_sign_q;

endmodule
