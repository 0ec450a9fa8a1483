// Plane buffer read port
interface ndb_pbuf_rd_if;
  import ndb_pkg::*;

  logic                                          req_valid;
  logic       [MAX_PLANES-1:0]                   req_level_en;
  pbuf_id_t   [MAX_PLANES-1:0]                   req_pbuf;
  word_addr_t                                    req_addr;

  logic                                          rsp_valid;
  logic       [MAX_PLANES-1:0][PLANE_WORD_W-1:0] rsp_data;
  crc_t       [MAX_PLANES-1:0]                   rsp_crc;

  modport reader(
      output req_valid, req_level_en, req_pbuf, req_addr,
      input rsp_valid, rsp_data, rsp_crc
  );
  modport store(
      input req_valid, req_level_en, req_pbuf, req_addr,
      output rsp_valid, rsp_data, rsp_crc
  );
endinterface
