// Hard-decision bank write ports, one a core
interface ndb_hd_wr_if #(
    parameter int unsigned NUM_CORES = ndb_pkg::MAX_CORES
);
  import ndb_pkg::*;

  logic                       valid[NUM_CORES];
  bank_id_t                   bank [NUM_CORES];
  word_addr_t                 addr [NUM_CORES];
  logic       [HD_WORD_W-1:0] data [NUM_CORES];
  crc_t                       crc  [NUM_CORES];

  modport core(output valid, bank, addr, data, crc);
  modport banks(input valid, bank, addr, data, crc);
endinterface
