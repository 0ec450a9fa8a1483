// Decoder core trace

// Simulation-only record of every message, posterior and layer syndrome that
// the core produces. Every trace signal is a register, so a testbench that
// samples on the rising clock edge sees one record per cycle in which a valid
// is high. Iterations count from 0.
//
// post_valid    a column written in a write phase
// post_iter     iteration of the layer
// post_layer    layer, 0 to 12
// post_column   column, 0 to 144
// post_value    new posterior P' of every lane in natural order, lane i is
//               codeword bit 256 * column + i
//
// msg_valid     an edge of a write phase, in the same cycle as its post_valid
// msg_iter      iteration of the layer
// msg_layer     layer, 0 to 12
// msg_column    column of the edge
// msg_value     new check-to-variable message c' of every lane in the layer's
//               alignment, lane r is check r of the layer
//
// synd_valid    a layer processed, or a layer of the check pass
// synd_iter     iteration of the layer, the iteration cap for the check pass
// synd_layer    layer, 0 to 12
// synd_weight   number of unsatisfied checks of the layer, 0 to 256
// synd_flip     a hard decision of the layer changed, always 0 in the check pass

module ndb_dec_core_trace
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic       [     ITER_W-1:0] iter_cap,
    // Write phase, edge entering the write path
    /* verilator lint_off UNUSEDSIGNAL */
    // The trace takes only the tags of the control
    input logic                         msg_in_valid,
    input wr_ctl_t                      msg_in_ctl,
    input msg_t       [      LANES-1:0] msg_in_value,
    // Write phase, posterior towards the memory
    input logic                         post_in_valid,
    input wr_ctl_t                      post_in_ctl,
    input logic       [POST_WORD_W-1:0] post_in_word,
    // Layer syndrome and its stop-rule result
    input logic                         layer_synd_valid,
    input logic       [      LANES-1:0] layer_synd,
    input logic                         layer_valid,
    input logic                         layer_flip,
    input layer_tag_t                   layer_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    // Check pass weights
    input logic                         check_valid,
    input logic       [   WEIGHT_W-1:0] check_weight
);

  import ndb_code_pkg::*;

  typedef struct packed {
    logic [ITER_W-1:0]   iter;
    logic [LAYER_W-1:0]  layer;
    logic [WEIGHT_W-1:0] weight;
    logic                flip;
  } synd_record_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbench through the hierarchy
  logic                        post_valid;
  logic         [  ITER_W-1:0] post_iter;
  logic         [ LAYER_W-1:0] post_layer;
  logic         [   COL_W-1:0] post_column;
  post_t                       post_value      [LANES];
  logic                        msg_valid;
  logic         [  ITER_W-1:0] msg_iter;
  logic         [ LAYER_W-1:0] msg_layer;
  logic         [   COL_W-1:0] msg_column;
  msg_t                        msg_value       [LANES];
  logic                        synd_valid;
  logic         [  ITER_W-1:0] synd_iter;
  logic         [ LAYER_W-1:0] synd_layer;
  logic         [WEIGHT_W-1:0] synd_weight;
  logic                        synd_flip;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        msg_stage_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The trace takes only the tags of the control
  wr_ctl_t                     msg_stage_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  msg_t                        msg_stage_value [LANES];
  logic         [WEIGHT_W-1:0] layer_weight;
  logic         [ LAYER_W-1:0] check_layer;
  synd_record_t                synd_pending    [    $];

  // Split a layer sequence number into its layer
  function automatic logic [LAYER_W-1:0] layer_of(logic [SEQ_W-1:0] seq, logic [ITER_W-1:0] iter);
    return LAYER_W'(seq - SEQ_W'(iter) * SEQ_W'(CODE_LAYERS));
  endfunction

  // Delay the messages by one stage to meet their posteriors
  always_ff @(posedge clk) begin
    if (!rst_n) msg_stage_valid <= 1'b0;
    else msg_stage_valid <= msg_in_valid;
    msg_stage_ctl <= msg_in_ctl;
    for (int lane = 0; lane < LANES; lane++) msg_stage_value[lane] <= msg_in_value[lane];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) msg_valid <= 1'b0;
    else msg_valid <= msg_stage_valid;
    msg_iter   <= msg_stage_ctl.iter;
    msg_layer  <= layer_of(msg_stage_ctl.seq, msg_stage_ctl.iter);
    msg_column <= msg_stage_ctl.column;
    msg_value  <= msg_stage_value;
  end

  // Rotate the posteriors from the layer alignment to natural order
  always_ff @(posedge clk) begin
    if (!rst_n) post_valid <= 1'b0;
    else post_valid <= post_in_valid;
    post_iter   <= post_in_ctl.iter;
    post_layer  <= layer_of(post_in_ctl.seq, post_in_ctl.iter);
    post_column <= post_in_ctl.column;
    for (int lane = 0; lane < LANES; lane++) begin
      post_value[lane] <= post_in_word[((lane-int'(post_in_ctl.shift)+LANES)%LANES)*POST_W+:POST_W];
    end
  end

  // Count the unsatisfied checks of a layer
  always_ff @(posedge clk) begin
    if (layer_synd_valid) layer_weight <= WEIGHT_W'($countones(layer_synd));
  end

  // Queue the layer and check pass records, which can meet in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      check_layer <= '0;
      synd_valid  <= 1'b0;
      synd_pending.delete();
    end else begin
      if (layer_valid) begin
        synd_pending.push_back('{iter: layer_tag.iter,
                               layer: layer_of(layer_tag.seq, layer_tag.iter),
                               weight: layer_weight, flip: layer_flip});
      end
      if (check_valid) begin
        synd_pending.push_back('{iter: iter_cap, layer: check_layer, weight: check_weight,
                               flip: 1'b0});
        check_layer <= check_layer + 1'b1;
      end
      synd_valid <= 1'b0;
      if (synd_pending.size() != 0) begin
        synd_valid  <= 1'b1;
        synd_iter   <= synd_pending[0].iter;
        synd_layer  <= synd_pending[0].layer;
        synd_weight <= synd_pending[0].weight;
        synd_flip   <= synd_pending[0].flip;
        void'(synd_pending.pop_front());
      end
    end
  end

endmodule
