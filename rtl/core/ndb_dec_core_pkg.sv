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

  typedef logic signed [POST_W-1:0] post_t;
  typedef logic signed [V2C_W-1:0] v2c_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [EDGE_W-1:0] edge_t;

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

  // Correction table J(x) = round(4 ln(1 + exp(-x / 4))) in message units
  function automatic logic [1:0] jacobian(logic [MAG_W:0] x);
    case (x)
      5'd0: return 2'd3;
      5'd1, 5'd2, 5'd3: return 2'd2;
      5'd4, 5'd5, 5'd6, 5'd7, 5'd8: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // Offset subtraction clamped at zero
  function automatic mag_t sub_floor(mag_t value, logic [BETA_W-1:0] offset);
    return (value > mag_t'(offset)) ? value - mag_t'(offset) : '0;
  endfunction

  // Corrected magnitude of the edges off the minimum
  function automatic mag_t corrected_other(mag_t min1, mag_t min2, logic [BETA_W-1:0] beta_c);
    logic signed [MAG_W+2:0] sum;
    sum = $signed({3'b000, min1}) + $signed({5'b00000, jacobian({1'b0, min1} + {1'b0, min2})}) -
        $signed({5'b00000, jacobian({1'b0, min2} - {1'b0, min1})}) - $signed({3'b000, beta_c});
    if (sum < 0) return '0;
    if (sum > $signed((MAG_W + 3)'(MSG_MAX))) return mag_t'(MSG_MAX);
    return mag_t'(sum);
  endfunction

endpackage
