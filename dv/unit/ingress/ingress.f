../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_rd_ctx_if.sv
../../../rtl/if/ndb_pbuf_rd_if.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_sva.f
-F ../../../rtl/ingress/ingress.f
-F ../../../rtl/ingress/ingress_sva.f
../../models/ndb_tb_crc_pkg.sv
../../models/ndb_tb_harness.sv
tb_ingress.sv
