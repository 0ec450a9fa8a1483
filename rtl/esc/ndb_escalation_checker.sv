// Escalation queue checker

module ndb_escalation_checker
  import ndb_pkg::*;
#(
    parameter int NUM_ESC_ENTRIES = 16,
    localparam int IndexW = $clog2(NUM_ESC_ENTRIES) + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic              req_ready,
    input logic              done_valid,
    input logic              ring_full,
    input logic [IndexW-1:0] tail,
    input logic [IndexW-1:0] used,
    input logic              hist_rd_valid,
    input logic              hist_rsp_valid,
    input logic              rd_outstanding,
    input logic              window_req_valid,
    input logic              window_rsp_valid
);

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

  // Every window read is answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) window_req_valid |-> ##2 window_rsp_valid)
  else $error("ndb_escalation: window read not answered in two cycles");

endmodule
