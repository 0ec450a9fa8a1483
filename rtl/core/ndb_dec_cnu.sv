// Check-node units, 256 lanes

module ndb_dec_cnu
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                                         clk,
    // Valid, first flag and edge, one copy for each lane group
    input  logic       [STATE_GROUPS-1:0]                in_valid,
    input  logic       [STATE_GROUPS-1:0]                in_first,
    input  edge_t      [STATE_GROUPS-1:0]                in_edge,
    input  logic       [       LANES-1:0][RUNNING_W-1:0] in_mag,
    input  logic       [       LANES-1:0]                in_sign,
    // Finalize strobe and held set, one copy for each lane group
    input  logic       [STATE_GROUPS-1:0]                fin_valid,
    input  logic       [STATE_GROUPS-1:0]                fin_set,
    input  cn_mode_e                                     cfg_mode,
    input  logic       [      BETA_W-1:0]                cfg_beta,
    input  logic       [      BETA_W-1:0]                cfg_beta_c,
    output cn_stored_t [       LANES-1:0]                fin_stored,
    input  logic       [STATE_GROUPS-1:0]                held_set,
    output cn_state_t  [       LANES-1:0]                held_state,
    // Running magnitude past its range, which box-plus never gives
    output logic                                         fine_overrange
);

  logic [LANES-1:0] lane_overrange;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int Group = lane / STATE_GROUP_LANES;

    mag_t      mag;
    fine_t     fine_mag;
    mag_t      min1;
    mag_t      min2;
    edge_t     min_idx;
    logic      parity;
    fine_t     total;
    fine_t     except_min;
    logic      except_empty;
    cn_state_t fin_state;
    cn_state_t held_q       [2];

    assign mag = to_mag(in_mag[lane]);
    assign fine_mag = to_fine(in_mag[lane]);

    // Track the two smallest magnitudes, the first edge at the minimum and the sign parity
    always_ff @(posedge clk) begin
      if (in_valid[Group]) begin
        if (in_first[Group]) begin
          min1    <= mag;
          min2    <= mag_t'(MSG_MAX);
          min_idx <= in_edge[Group];
          parity  <= in_sign[lane];
        end else begin
          if (mag < min1) begin
            min1    <= mag;
            min2    <= min1;
            min_idx <= in_edge[Group];
          end else if (mag < min2) begin
            min2 <= mag;
          end
          parity <= parity ^ in_sign[lane];
        end
      end
    end

    // Combine every edge into the total and every edge but the minimum's into the other sum
    // The other sum starts empty. Its register then holds the largest fine
    // magnitude, which only a layer of one edge would read.
    always_ff @(posedge clk) begin
      if (in_valid[Group]) begin
        if (in_first[Group]) begin
          total        <= fine_mag;
          except_min   <= fine_t'(FINE_MAX);
          except_empty <= 1'b1;
        end else begin
          total <= box_plus(total, fine_mag);
          if (mag < min1) except_min <= total;
          else if (except_empty) except_min <= fine_mag;
          else except_min <= box_plus(except_min, fine_mag);
          except_empty <= 1'b0;
        end
      end
    end

    // Finalize the output magnitudes of the layer
    always_comb begin
      fin_state.idx    = min_idx;
      fin_state.parity = parity;
      if (cfg_mode == CN_CORRECTED) begin
        fin_state.mag_idx   = fine_message(except_min, cfg_beta_c);
        fin_state.mag_other = fine_message(total, cfg_beta_c);
      end else begin
        fin_state.mag_idx   = sub_floor(min2, cfg_beta);
        fin_state.mag_other = sub_floor(min1, cfg_beta);
      end
    end

    assign fin_stored[lane] = '{
            mag_idx: fin_state.mag_idx,
            mag_other: fin_state.mag_other,
            idx: fin_state.idx
        };

    // Hold two finalized layers, one for the write phase and one waiting
    always_ff @(posedge clk) begin
      if (fin_valid[Group]) held_q[fin_set[Group]] <= fin_state;
    end

    assign held_state[lane] = held_q[held_set[Group]];

    // Check the running magnitudes when the finalize reads them
    assign lane_overrange[lane] = fin_valid[Group] &&
        ((total > fine_t'(FINE_MAX)) || (except_min > fine_t'(FINE_MAX)));
  end

  assign fine_overrange = |lane_overrange;

endmodule
