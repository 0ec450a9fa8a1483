// LLR bank read ports, one a core
interface ndb_llr_rd_if #(
    parameter int unsigned NUM_CORES = ndb_pkg::MAX_CORES
);
  import ndb_pkg::*;

  logic                        req_valid[NUM_CORES];
  bank_id_t                    req_bank [NUM_CORES];
  word_addr_t                  req_addr [NUM_CORES];

  logic                        rsp_valid[NUM_CORES];
  logic       [LLR_WORD_W-1:0] rsp_data [NUM_CORES];
  crc_t                        rsp_crc  [NUM_CORES];

  modport core(output req_valid, req_bank, req_addr, input rsp_valid, rsp_data, rsp_crc);
  modport banks(input req_valid, req_bank, req_addr, output rsp_valid, rsp_data, rsp_crc);
endinterface
