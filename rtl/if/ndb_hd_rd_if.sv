// Hard-decision bank read port
interface ndb_hd_rd_if;
  import ndb_pkg::*;

  logic                         req_valid;
  logic                         req_ready;
  core_id_t                     req_core;
  bank_id_t                     req_bank;
  word_addr_t                   req_addr;
  data_source_e                 req_source;

  logic                         rsp_valid;
  logic         [HD_WORD_W-1:0] rsp_data;
  crc_t                         rsp_crc;

  modport reader(
      output req_valid, req_core, req_bank, req_addr, req_source,
      input req_ready, rsp_valid, rsp_data, rsp_crc
  );
  modport banks(
      input req_valid, req_core, req_bank, req_addr, req_source,
      output req_ready, rsp_valid, rsp_data, rsp_crc
  );
endinterface
