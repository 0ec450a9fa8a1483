// Register block checker

module ndb_regs_checker
  import ndb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     irq,
    input logic [              6:0] irq_status,
    input logic [              6:0] irq_enable,
    input logic [RETRY_INDEX_W-1:0] retry_count,
    input logic                     tbl_req_valid,
    input logic                     tbl_req_ready,
    input logic                     tbl_req_write,
    input logic [              7:0] tbl_req_table,
    input logic                     tbl_req_wide,
    input logic [              1:0] tbl_req_word,
    input logic [   APB_DATA_W-1:0] tbl_req_wdata,
    input logic                     esc_req_valid
);

  // Bus outputs stay low in reset
  assert property (@(posedge clk) !rst_n |=> !pready && !irq && !tbl_req_valid && !esc_req_valid)
  else $error("ndb_regs: output active in reset");

  // A transfer completes only in its access phase
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("ndb_regs: PREADY outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("ndb_regs: PSLVERR without PREADY");

  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("ndb_regs: PREADY held for two cycles");

  // Table requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid && !tbl_req_ready |=>
      tbl_req_valid && $stable(
      {tbl_req_write, tbl_req_wide, tbl_req_table, tbl_req_word, tbl_req_wdata}
  ))
  else $error("ndb_regs: table request dropped or changed before it was taken");

  // Ring requests are single pulses
  assert property (@(posedge clk) disable iff (!rst_n) esc_req_valid |=> !esc_req_valid)
  else $error("ndb_regs: ring request longer than one cycle");

  // The interrupt is the OR of enabled status bits
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("ndb_regs: irq does not match status and enable");

  // The retry count never passes the clamp
  assert property (@(posedge clk) disable iff (!rst_n) int'(retry_count) <= MAX_HARD_RETRIES)
  else $error("ndb_regs: retry count %0d past the clamp", retry_count);

endmodule
