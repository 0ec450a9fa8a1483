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
    input logic                           tbl_req_nbr,
    input cell_type_e                     tbl_req_cell,
    input logic       [              2:0] tbl_req_word,
    input logic       [   APB_DATA_W-1:0] tbl_req_wdata,
    input logic                           tbl_commit_valid,
    input logic                           tbl_commit_wide,
    input logic                           tbl_commit_nbr,
    input cell_type_e                     tbl_commit_cell,
    input logic       [              7:0] tbl_commit_table,
    input logic                           esc_req_valid,
    input logic       [     MAX_DIES-1:0] cell_type,
    input logic                           nbr_en,
    input logic       [ BLOCK_LOG2_W-1:0] block_log2
);

  // Tables in each set of the build
  function automatic int set_tables(input cell_type_e set_cell, input logic wide, input logic nbr);
    int pages;
    if (nbr) return NUM_DIES * PAGE_KINDS;
    pages = (set_cell == CELL_QLC) ? QLC_PAGE_TYPES : PAGE_TYPES;
    return NUM_DIES * pages * (wide ? 1 : SHORT_TABLE_SENSES);
  endfunction

  // Registers of a table of each set, four entries a register
  function automatic int set_words(input logic wide, input logic nbr);
    int entries;
    if (nbr) entries = wide ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES;
    else entries = wide ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
    return entries / 4;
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
      {tbl_req_write, tbl_req_wide, tbl_req_nbr, tbl_req_cell, tbl_req_table, tbl_req_word,
       tbl_req_wdata}
  ))
  else $error("ndb_regs: table request dropped or changed before it was taken");

  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // Table requests and commits name a table of the build's dies in their set
  logic req_in_set;
  logic commit_in_set;

  assign req_in_set = int'(tbl_req_table) < set_tables(tbl_req_cell, tbl_req_wide, tbl_req_nbr);
  assign commit_in_set = int'(tbl_commit_table) < set_tables(
      tbl_commit_cell, tbl_commit_wide, tbl_commit_nbr
  );

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> req_in_set)
  else $error("ndb_regs: table request for table %0d past its set", tbl_req_table);

  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid |-> int'(tbl_req_word) < set_words(
      tbl_req_wide, tbl_req_nbr
  ))
  else
    $error(
        "ndb_regs: request for word %0d of a table (wide %0d, neighbor %0d)",
        tbl_req_word,
        tbl_req_wide,
        tbl_req_nbr
    );

  // Neighbor tables carry no cell type of their own
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && tbl_req_nbr |-> tbl_req_cell == CELL_TLC)
  else $error("ndb_regs: neighbor table request with a QLC cell type");

  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_commit_valid && tbl_commit_nbr |-> tbl_commit_cell == CELL_TLC)
  else $error("ndb_regs: neighbor commit with a QLC cell type");

  assert property (@(posedge clk) disable iff (!rst_n) tbl_commit_valid |-> commit_in_set)
  else $error("ndb_regs: commit of table %0d past its set", tbl_commit_table);

  // Commits are single pulses at least three cycles apart, and their fields
  // hold in between
  assert property (@(posedge clk) disable iff (!rst_n) tbl_commit_valid |=> !tbl_commit_valid [* 2])
  else $error("ndb_regs: commits closer than three cycles");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && !tbl_commit_valid |-> $stable(
      {tbl_commit_wide, tbl_commit_nbr, tbl_commit_cell, tbl_commit_table}
  ))
  else $error("ndb_regs: commit fields changed without a commit");

  // The block size never passes the clamp
  assert property (@(posedge clk) disable iff (!rst_n) int'(block_log2) <= BLOCK_LOG2_MAX)
  else $error("ndb_regs: block size %0d past the clamp", block_log2);

  // Dies past the build are TLC
  localparam logic [MAX_DIES-1:0] BuildDies = MAX_DIES'({NUM_DIES{1'b1}});

  assert property (@(posedge clk) disable iff (!rst_n) (cell_type & ~BuildDies) == '0)
  else $error("ndb_regs: cell type 0x%04h names a die past the build", cell_type);

  // Settings sampled at job acceptance change only in the cycle after the
  // PREADY of a write, so a job accepted in the PREADY cycle samples the old
  // value
  logic [    MAX_DIES-1:0] cell_type_q;
  logic                    nbr_en_q;
  logic [BLOCK_LOG2_W-1:0] block_log2_q;
  logic                    write_done_q;

  always_ff @(posedge clk) begin
    cell_type_q  <= cell_type;
    nbr_en_q     <= nbr_en;
    block_log2_q <= block_log2;
    write_done_q <= pready && pwrite;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && (cell_type != cell_type_q) |-> write_done_q)
  else $error("ndb_regs: cell type changed outside a completed write");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && (nbr_en != nbr_en_q || block_log2 != block_log2_q) |-> write_done_q)
  else $error("ndb_regs: neighbor read setting changed outside a completed write");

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
