// Escalation ring window on the register bus
interface ndb_esc_rd_if;
  import ndb_pkg::*;

  localparam int unsigned WORD_INDEX_W = 6;

  logic                    req_valid;
  logic [    ESC_ID_W-1:0] req_entry;
  logic [WORD_INDEX_W-1:0] req_word;

  logic                    rsp_valid;
  logic [  APB_DATA_W-1:0] rsp_rdata;
  logic                    rsp_error;

  modport regs(output req_valid, req_entry, req_word, input rsp_valid, rsp_rdata, rsp_error);
  modport esc(input req_valid, req_entry, req_word, output rsp_valid, rsp_rdata, rsp_error);
endinterface
