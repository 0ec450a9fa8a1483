// LLR table access from the register block
interface ndb_tbl_if;
  import ndb_pkg::*;
  localparam int unsigned TABLE_INDEX_W = 8;
  localparam int unsigned TABLE_WORD_W = 3;
  // Shadow table register access
  // A short table (sense counts 1 to 3) has two registers, a wide table
  // (sense count 4) four. A neighbor table has four (sense count 3) or
  // eight (sense count 4).
  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic                     req_wide;
  logic                     req_nbr;
  cell_type_e               req_cell;
  logic [TABLE_INDEX_W-1:0] req_table;
  logic [ TABLE_WORD_W-1:0] req_word;
  logic [   APB_DATA_W-1:0] req_wdata;
  logic                     rsp_valid;
  logic                     rsp_error;
  logic [   APB_DATA_W-1:0] rsp_rdata;
  // Copy a shadow table into the active set
  logic                     commit_valid;
  logic                     commit_wide;
  logic                     commit_nbr;
  cell_type_e               commit_cell;
  logic [TABLE_INDEX_W-1:0] commit_table;
  // Registered, high while the commit queue has two free places. A commit
  // follows it by two cycles, and the register block sends no other commit in
  // between, so one of the two places is margin.
  logic                     commit_room;
  modport regs(
      output req_valid, req_write, req_wide, req_nbr, req_cell, req_table, req_word, req_wdata,
      output commit_valid, commit_wide, commit_nbr, commit_cell, commit_table,
      input req_ready, rsp_valid, rsp_error, rsp_rdata,
      input commit_room
  );
  modport mapper(
      input req_valid, req_write, req_wide, req_nbr, req_cell, req_table, req_word, req_wdata,
      input commit_valid, commit_wide, commit_nbr, commit_cell, commit_table,
      output req_ready, rsp_valid, rsp_error, rsp_rdata,
      output commit_room
  );
endinterface
