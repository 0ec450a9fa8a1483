// Escalation queue cover points

module ndb_escalation_cover
  import ndb_pkg::*;
#(
    localparam int PairIndexW = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic                         req_ready,
    input logic                         ring_full,
    input logic                         ring_error,
    input logic                         history_error,
    input logic                         pair_written,
    input logic        [PairIndexW-1:0] pair,
    input round_t                       rounds,
    input esc_reason_e                  reason,
    input cell_type_e                   cell_type,
    input logic                         done_valid
);

  localparam int FirstOffsetPair = 6 + MAX_ROUNDS;
  localparam int OffsetPairs = MAX_ROUNDS / 2;
  localparam int FirstNeighborPair = FirstOffsetPair + OffsetPairs;
  localparam int NeighborPairs = MAX_ROUNDS / 2;

  // Count the offset and neighbor pairs written for the report under way
  int offset_pairs;
  int neighbor_pairs;

  always @(posedge clk) begin
    if (!rst_n || (req_valid && req_ready)) begin
      offset_pairs   <= 0;
      neighbor_pairs <= 0;
    end else if (pair_written && int'(pair) >= FirstNeighborPair) begin
      neighbor_pairs <= neighbor_pairs + 1;
    end else if (pair_written && int'(pair) >= FirstOffsetPair) begin
      offset_pairs <= offset_pairs + 1;
    end
  end

  // A report of every round with all of its offset words written
  cov_esc_all_offsets :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && int'(rounds) == MAX_ROUNDS && offset_pairs == OffsetPairs);

  // A report of every round with all of its neighbor words written
  cov_esc_all_neighbors :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && int'(rounds) == MAX_ROUNDS && neighbor_pairs == NeighborPairs);

  // A report of page type 3 on a TLC die, with no round
  cov_esc_page_type :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && (reason == ESC_PAGE_TYPE) && (rounds == '0));

  // A QLC job's report of every round
  cov_esc_qlc_all_rounds :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && (cell_type == CELL_QLC) && int'(rounds) == MAX_ROUNDS);

  // A job waits with its report while firmware has not drained the ring
  cov_esc_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && ring_full);

  // Data-path errors of the ring and of the history that fills it
  cov_dp_error_esc_ring :
  cover property (@(posedge clk) disable iff (!rst_n) ring_error);

  cov_dp_error_history :
  cover property (@(posedge clk) disable iff (!rst_n) history_error);

endmodule
