// LLR bank write port
interface ndb_llr_wr_if;
  import ndb_pkg::*;

  logic                        valid;
  core_id_t                    core;
  bank_id_t                    bank;
  word_addr_t                  addr;
  logic       [LLR_WORD_W-1:0] data;
  crc_t                        crc;

  modport writer(output valid, core, bank, addr, data, crc);
  modport banks(input valid, core, bank, addr, data, crc);
endinterface
