../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_map_if.sv
../../../rtl/if/ndb_pbuf_rd_if.sv
../../../rtl/if/ndb_llr_wr_if.sv
../../../rtl/if/ndb_tbl_if.sv
../../../rtl/if/ndb_refit_if.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_sva.f
-F ../../../rtl/mapper/mapper.f
-F ../../../rtl/mapper/mapper_sva.f
../../models/ndb_tb_crc_pkg.sv
../../models/ndb_tb_harness.sv
tb_llr_mapper.sv
