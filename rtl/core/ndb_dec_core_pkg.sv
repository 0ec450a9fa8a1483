// Decoder core types and lane arithmetic
package ndb_dec_core_pkg;

  import ndb_pkg::*;

  // Geometry of the schedule and the held state
  localparam int unsigned SCHED_W = 10;
  localparam int unsigned EDGE_W = 6;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned ROT_W = 8;
  localparam int unsigned MAG_W = 4;
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned STATE_LANE_W = 2 * MAG_W + EDGE_W;
  localparam int unsigned POST_WORD_W = LANES * POST_W;
  localparam int unsigned FIFO_LANE_W = V2C_W + 1;
  localparam int unsigned FIFO_WORD_W = LANES * FIFO_LANE_W;
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_PTR_W = 6;

  // Lane groups of the state and posterior memories, each with its own control registers
  // A group of 46 lanes of state fills 14 register-file tiles of 46 bits exactly, so the split
  // adds no tile. A posterior group of 64 lanes fills 8 tiles of 64 bits.
  localparam int unsigned STATE_GROUP_LANES = 46;
  localparam int unsigned STATE_GROUPS = (LANES + STATE_GROUP_LANES - 1) / STATE_GROUP_LANES;
  localparam int unsigned POST_GROUP_LANES = 64;
  localparam int unsigned POST_GROUPS = LANES / POST_GROUP_LANES;

  // Lane groups of the v2c FIFO, 8 register-file tiles of 64 bits each
  localparam int unsigned FIFO_GROUP_LANES = 64;
  localparam int unsigned FIFO_GROUPS = LANES / FIFO_GROUP_LANES;
  localparam int unsigned FIFO_GROUP_W = FIFO_GROUP_LANES * FIFO_LANE_W;

  // Copies of the write sequencer's advance: the schedule entry, the look-ahead
  // entry, the sequencer state, the core's counters, then one for each FIFO group
  localparam int unsigned WR_GO_ENTRY = 0;
  localparam int unsigned WR_GO_AHEAD = 1;
  localparam int unsigned WR_GO_STATE = 2;
  localparam int unsigned WR_GO_COUNT = 3;
  localparam int unsigned WR_GO_FIFO = 4;
  localparam int unsigned WR_GO_COPIES = WR_GO_FIFO + FIFO_GROUPS;

  // Largest v2c magnitude the code allows, four messages on a channel LLR
  localparam int unsigned V2C_LIMIT = LLR_MAX + 3 * MSG_MAX;
  localparam int unsigned V2C_SAT = (1 << (V2C_W - 1)) - 1;

  // Largest v2c magnitude that the corrected mode's running sums take
  // A check whose other edges all sit at the 15 of a saturated channel LLR
  // would otherwise return less than 15, and a parity column of two checks
  // with a wrong channel LLR of 15 could never be turned.
  localparam int unsigned RUNNING_MAX = 31;
  localparam int unsigned RUNNING_W = 5;

  // Fine bits of the corrected mode's running magnitudes, and the width of the
  // Jacobian table, whose largest entry is J(0)
  localparam int unsigned FINE_W = 2;
  localparam int unsigned FINE_MAG_W = RUNNING_W + FINE_W;
  localparam int unsigned FINE_SUM_W = FINE_MAG_W + 1;
  localparam int unsigned FINE_HALF = (FINE_W == 0) ? 0 : 1 << (FINE_W - 1);
  localparam int unsigned FINE_MAX = RUNNING_MAX << FINE_W;
  localparam int unsigned JACOBIAN_W = 4;

  typedef logic signed [POST_W-1:0] post_t;
  typedef logic signed [V2C_W-1:0] v2c_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [RUNNING_W-1:0] running_t;
  typedef logic [EDGE_W-1:0] edge_t;
  typedef logic [FINE_MAG_W-1:0] fine_t;
  typedef logic [FINE_SUM_W-1:0] fine_sum_t;
  typedef logic [JACOBIAN_W-1:0] jacobian_t;

  // Held check-node state of one lane
  typedef struct packed {
    mag_t  mag_idx;
    mag_t  mag_other;
    edge_t idx;
    logic  parity;
  } cn_state_t;

  // Stored compressed state of one lane
  typedef struct packed {
    mag_t  mag_idx;
    mag_t  mag_other;
    edge_t idx;
  } cn_stored_t;

  // Control of one circulant on the read path
  typedef struct packed {
    logic [COL_W-1:0]   column;
    logic [ROT_W-1:0]   rot;
    logic               from_llr;
    logic               check;
    logic               iter0;
    logic               layer_first;
    logic               layer_last;
    edge_t              edge_index;
    logic [SCHED_W-1:0] sched;
    logic [LAYER_W-1:0] layer;
  } rd_ctl_t;

  // Control of one circulant on the write path
  typedef struct packed {
    logic [COL_W-1:0]   column;
    logic [ROT_W-1:0]   shift;
    logic               layer_first;
    logic               layer_last;
    edge_t              edge_index;
    logic [SCHED_W-1:0] sched;
    logic               set;
    logic [SEQ_W-1:0]   seq;
    logic [ITER_W-1:0]  iter;
    logic               iter_end;
  } wr_ctl_t;

  // Layer result on the write path
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [ITER_W-1:0] iter;
    logic              iter_end;
  } layer_tag_t;

  // Saturate a 9-bit difference to the v2c range
  function automatic v2c_t sat_v2c(logic signed [POST_W:0] value);
    if (value > $signed((POST_W + 1)'(V2C_SAT))) return v2c_t'(V2C_SAT);
    if (value < -$signed((POST_W + 1)'(V2C_SAT))) return -v2c_t'(V2C_SAT);
    return v2c_t'(value);
  endfunction

  // Saturate a 9-bit sum to the posterior range
  function automatic post_t sat_post(logic signed [POST_W:0] value);
    if (value > $signed((POST_W + 1)'(POST_MAX))) return post_t'(POST_MAX);
    if (value < -$signed((POST_W + 1)'(POST_MAX))) return -post_t'(POST_MAX);
    return post_t'(value);
  endfunction

  // Offset subtraction clamped at zero
  function automatic mag_t sub_floor(mag_t value, logic [BETA_W-1:0] offset);
    return (value > mag_t'(offset)) ? value - mag_t'(offset) : '0;
  endfunction

  // Jacobian correction in fine units, J(x) = round(2^F / u ln(1 + exp(-x u / 2^F)))
  // The entries are for F = 2 and u = 0.625 nat, so x = 17 and above give zero.
  function automatic jacobian_t jacobian(fine_sum_t x);
    case (x)
      FINE_SUM_W'(0), FINE_SUM_W'(1), FINE_SUM_W'(2): return JACOBIAN_W'(4);
      FINE_SUM_W'(3), FINE_SUM_W'(4): return JACOBIAN_W'(3);
      FINE_SUM_W'(5), FINE_SUM_W'(6), FINE_SUM_W'(7), FINE_SUM_W'(8): return JACOBIAN_W'(2);
      FINE_SUM_W'(9), FINE_SUM_W'(10), FINE_SUM_W'(11), FINE_SUM_W'(12), FINE_SUM_W'(13),
      FINE_SUM_W'(14), FINE_SUM_W'(15), FINE_SUM_W'(16):
      return JACOBIAN_W'(1);
      default: return '0;
    endcase
  endfunction

  // Box-plus of two fine magnitudes, min(x, y) + J(x + y) - J(|x - y|) clamped at zero
  // J never rises with its argument, so the result never exceeds min(x, y).
  function automatic fine_t box_plus(fine_t x, fine_t y);
    logic                         x_smaller;
    fine_t                        smaller;
    fine_t                        difference;
    logic signed [FINE_MAG_W+1:0] result;
    x_smaller = x < y;
    smaller = x_smaller ? x : y;
    difference = x_smaller ? y - x : x - y;
    result = $signed({2'b00, smaller}) +
        $signed({{(FINE_MAG_W + 2 - JACOBIAN_W) {1'b0}}, jacobian({1'b0, x} + {1'b0, y})}) -
        $signed({{(FINE_MAG_W + 2 - JACOBIAN_W) {1'b0}}, jacobian({1'b0, difference})});
    return (result < 0) ? '0 : fine_t'(result);
  endfunction

  // Fine magnitude of a running-sum input
  function automatic fine_t to_fine(running_t value);
    return fine_t'(value) << FINE_W;
  endfunction

  // Message magnitude of a running-sum input, clamped at 15
  function automatic mag_t to_mag(running_t value);
    return (value > running_t'(MSG_MAX)) ? mag_t'(MSG_MAX) : mag_t'(value);
  endfunction

  // Round a fine magnitude to message units, halves up, take off the offset and clamp at 15
  // A rounded sum can pass 15, so the offset comes off before the clamp.
  function automatic mag_t fine_message(fine_t value, logic [BETA_W-1:0] offset);
    logic [FINE_MAG_W:0] rounded;
    rounded = ({1'b0, value} + (FINE_MAG_W + 1)'(FINE_HALF)) >> FINE_W;
    rounded = (rounded > (FINE_MAG_W + 1)'(offset)) ? rounded - (FINE_MAG_W + 1)'(offset) : '0;
    return (rounded > (FINE_MAG_W + 1)'(MSG_MAX)) ? mag_t'(MSG_MAX) : mag_t'(rounded);
  endfunction

endpackage
