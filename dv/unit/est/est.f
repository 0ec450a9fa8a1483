../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_est_if.sv
../../../rtl/if/ndb_pbuf_rd_if.sv
../../../rtl/if/ndb_hd_rd_if.sv
../../../rtl/if/ndb_refit_if.sv
../../../rtl/if/ndb_retry_if.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_sva.f
-F ../../../rtl/est/est.f
-F ../../../rtl/est/est_sva.f
../../models/ndb_tb_harness.sv
tb_estimator.sv
