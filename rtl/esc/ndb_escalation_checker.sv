// Escalation queue checker

module ndb_escalation_checker
  import ndb_pkg::*;
#(
    parameter int NUM_ESC_ENTRIES = 16,
    localparam int IndexW = $clog2(NUM_ESC_ENTRIES) + 1,
    localparam int PairIndexW = 5,
    localparam int PairW = 64,
    localparam int WordIndexW = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     req_valid,
    input logic                     req_ready,
    input esc_reason_e              req_reason,
    input round_t                   req_rounds,
    input cell_type_e               req_cell,
    input logic                     done_valid,
    input logic                     ring_full,
    input logic        [IndexW-1:0] tail,
    input logic        [IndexW-1:0] used,
    input logic                     hist_rd_valid,
    input round_t                   hist_rd_round,
    input logic                     hist_rsp_valid,
    input logic                     rd_outstanding,
    input logic                     window_req_valid,
    input logic                     window_rsp_valid,

    // Report pairs on their way to the ring, and window answers
    input logic                    pair_written,
    input logic   [PairIndexW-1:0] pair,
    input logic   [     PairW-1:0] pair_data,
    input round_t                  rounds,
    input logic   [WordIndexW-1:0] window_req_word,
    input logic   [APB_DATA_W-1:0] window_rsp_rdata
);

  localparam int FirstRecordPair = 6;
  localparam int FirstOffsetPair = FirstRecordPair + MAX_ROUNDS;
  localparam int FirstNeighborPair = FirstOffsetPair + MAX_ROUNDS / 2;
  localparam int ReportPairs = FirstNeighborPair + MAX_ROUNDS / 2;
  localparam int NeighborUsedW = ONES_W + 2;
  localparam int ReportWords = 2 * ReportPairs;

  // Round of each half of a written pair, or MAX_ROUNDS past the rounds
  int         low_round;
  int         high_round;
  cell_type_e cell_q;

  always_comb begin
    low_round  = MAX_ROUNDS;
    high_round = MAX_ROUNDS;
    if (int'(pair) >= FirstNeighborPair) begin
      low_round  = 2 * (int'(pair) - FirstNeighborPair);
      high_round = low_round + 1;
    end else if (int'(pair) >= FirstOffsetPair) begin
      low_round  = 2 * (int'(pair) - FirstOffsetPair);
      high_round = low_round + 1;
    end else if (int'(pair) >= FirstRecordPair) begin
      low_round  = int'(pair) - FirstRecordPair;
      high_round = low_round;
    end
  end

  // Keep the cell type of the report under way
  always_ff @(posedge clk) begin
    if (req_valid && req_ready) cell_q <= req_cell;
  end

  // Nothing is offered or taken in reset
  assert property (@(posedge clk) !rst_n |-> !req_ready)
  else $error("ndb_escalation: request ready in reset");

  assert property (@(posedge clk) !rst_n |=> !done_valid && !hist_rd_valid && !window_rsp_valid)
  else $error("ndb_escalation: output valid in reset");

  // The sequencer holds a request until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid)
  else $error("ndb_escalation: request withdrawn before it was taken");

  // A full ring takes no request
  assert property (@(posedge clk) disable iff (!rst_n) ring_full |-> !req_ready)
  else $error("ndb_escalation: request taken while the ring is full");

  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= NUM_ESC_ENTRIES)
  else $error("ndb_escalation: %0d reports held in %0d entries", used, NUM_ESC_ENTRIES);

  // The tail moves by one, together with the done pulse
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> tail == $past(
      tail
  ) + IndexW'(done_valid))
  else $error("ndb_escalation: tail moved without a finished report");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("ndb_escalation: done held for two cycles");

  // One history read in flight, and no answer without a read
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_valid |=> !hist_rd_valid)
  else $error("ndb_escalation: history reads back to back");

  assert property (@(posedge clk) disable iff (!rst_n) hist_rsp_valid |-> rd_outstanding)
  else $error("ndb_escalation: history answer with no read in flight");

  // A page type report has no round
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && (req_reason == ESC_PAGE_TYPE) |-> req_rounds == '0)
  else $error("ndb_escalation: reason 6 report with %0d rounds", req_rounds);

  // History reads name a round of the report or the rebuild summary
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_rd_valid |-> (int'(hist_rd_round) == MAX_ROUNDS) || (hist_rd_round < rounds))
  else
    $error("ndb_escalation: history read of round %0d in a report of %0d", hist_rd_round, rounds);

  // Word 1 carries the cell type of the request
  assert property (@(posedge clk) disable iff (!rst_n) pair_written && (pair == '0) |-> pair_data[41] == cell_q)
  else $error("ndb_escalation: cell type %0d in word 1, request of %0d", pair_data[41], cell_q);

  // Record, offset and neighbor words of rounds the job did not use are written as 0
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_written && low_round < MAX_ROUNDS && low_round >= int'(rounds) |-> pair_data[APB_DATA_W-1:0] == '0)
  else $error("ndb_escalation: pair %0d low word of unused round %0d", pair, low_round);

  assert property (@(posedge clk) disable iff (!rst_n)
      pair_written && high_round < MAX_ROUNDS && high_round >= int'(rounds) |-> pair_data[2*APB_DATA_W-1:APB_DATA_W] == '0)
  else $error("ndb_escalation: pair %0d high word of unused round %0d", pair, high_round);

  // Neighbor words hold nothing above the erased flag
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_written && (int'(pair) >= FirstNeighborPair) |-> (pair_data[APB_DATA_W-1:NeighborUsedW] == '0)
                                                             && (pair_data[2*APB_DATA_W-1:APB_DATA_W+NeighborUsedW] == '0))
  else $error("ndb_escalation: neighbor pair %0d with bits set above the erased flag", pair);

  // No pair lands past the neighbor words
  assert property (@(posedge clk) disable iff (!rst_n) pair_written |-> int'(pair) < ReportPairs)
  else $error("ndb_escalation: pair %0d written past the report", pair);

  // Words past the report read 0
  assert property (@(posedge clk) disable iff (!rst_n)
      window_req_valid && int'(window_req_word) >= ReportWords |-> ##2 window_rsp_rdata == '0)
  else $error("ndb_escalation: word past the report read nonzero");

  // Every window read is answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) window_req_valid |-> ##2 window_rsp_valid)
  else $error("ndb_escalation: window read not answered in two cycles");

endmodule
