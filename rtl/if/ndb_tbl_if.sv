// LLR table access from the register block
interface ndb_tbl_if;
  import ndb_pkg::*;

  localparam int unsigned TABLE_INDEX_W = 8;

  // Shadow table word access, two words a table
  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic [TABLE_INDEX_W-1:0] req_table;
  logic                     req_word;
  logic [   APB_DATA_W-1:0] req_wdata;

  logic                     rsp_valid;
  logic [   APB_DATA_W-1:0] rsp_rdata;

  // Copy a shadow table into the active set
  logic                     commit_valid;
  logic [TABLE_INDEX_W-1:0] commit_table;

  modport regs(
      output req_valid, req_write, req_table, req_word, req_wdata, commit_valid, commit_table,
      input req_ready, rsp_valid, rsp_rdata
  );
  modport mapper(
      input req_valid, req_write, req_table, req_word, req_wdata, commit_valid, commit_table,
      output req_ready, rsp_valid, rsp_rdata
  );
endinterface
