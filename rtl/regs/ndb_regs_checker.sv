// Register block checker

module ndb_regs_checker
  import ndb_pkg::*;
#(
    parameter int NUM_DIES = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq,
    input logic       [              6:0] irq_status,
    input logic       [              6:0] irq_enable,
    input logic       [RETRY_INDEX_W-1:0] retry_count,
    input logic                           tbl_req_valid,
    input logic                           tbl_req_ready,
    input logic                           tbl_req_write,
    input logic       [              7:0] tbl_req_table,
    input logic                           tbl_req_wide,
    input cell_type_e                     tbl_req_cell,
    input logic       [              2:0] tbl_req_word,
    input logic       [   APB_DATA_W-1:0] tbl_req_wdata,
    input logic                           tbl_commit_valid,
    input logic                           tbl_commit_wide,
    input cell_type_e                     tbl_commit_cell,
    input logic       [              7:0] tbl_commit_table,
    input logic                           esc_req_valid,
    input logic       [     MAX_DIES-1:0] cell_type
);

  // Tables in each set of the build
  function automatic int set_tables(input cell_type_e set_cell, input logic wide);
    int pages;
    pages = (set_cell == CELL_QLC) ? QLC_PAGE_TYPES : PAGE_TYPES;
    return NUM_DIES * pages * (wide ? 1 : SHORT_TABLE_SENSES);
  endfunction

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
      {tbl_req_write, tbl_req_wide, tbl_req_cell, tbl_req_table, tbl_req_word, tbl_req_wdata}
  ))
  else $error("ndb_regs: table request dropped or changed before it was taken");

  // Table requests and commits name a table of the build's dies in their set
  logic req_in_set;
  logic commit_in_set;

  assign req_in_set    = int'(tbl_req_table) < set_tables(tbl_req_cell, tbl_req_wide);
  assign commit_in_set = int'(tbl_commit_table) < set_tables(tbl_commit_cell, tbl_commit_wide);

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> req_in_set)
  else $error("ndb_regs: table request for table %0d past its set", tbl_req_table);

  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && !tbl_req_wide |-> tbl_req_word <= 3'd1)
  else $error("ndb_regs: short table request for word %0d", tbl_req_word);

  assert property (@(posedge clk) disable iff (!rst_n) tbl_commit_valid |-> commit_in_set)
  else $error("ndb_regs: commit of table %0d past its set", tbl_commit_table);

  // Dies past the build are TLC
  localparam logic [MAX_DIES-1:0] BuildDies = MAX_DIES'({NUM_DIES{1'b1}});

  assert property (@(posedge clk) disable iff (!rst_n) (cell_type & ~BuildDies) == '0)
  else $error("ndb_regs: cell type 0x%04h names a die past the build", cell_type);

  // A cell type changes only in the cycle after the PREADY of a write, so a
  // job accepted in the PREADY cycle samples the old value
  logic [MAX_DIES-1:0] cell_type_q;
  logic                write_done_q;
  logic                rst_n_q;

  always_ff @(posedge clk) begin
    cell_type_q  <= cell_type;
    write_done_q <= pready && pwrite;
    rst_n_q      <= rst_n;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && (cell_type != cell_type_q) |-> write_done_q)
  else $error("ndb_regs: cell type changed outside a completed write");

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
