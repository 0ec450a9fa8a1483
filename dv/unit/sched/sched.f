../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_dec_req_if.sv
../../../rtl/if/ndb_map_if.sv
../../../rtl/if/ndb_llr_wr_if.sv
../../../rtl/if/ndb_llr_rd_if.sv
../../../rtl/if/ndb_dec_if.sv
../../../rtl/if/ndb_hd_wr_if.sv
../../../rtl/if/ndb_hd_rd_if.sv
../../../rtl/if/ndb_hist_if.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/common/common_sva.f
-F ../../../rtl/sched/sched.f
-F ../../../rtl/sched/sched_sva.f
../../models/ndb_tb_crc_pkg.sv
../../models/ndb_tb_harness.sv
tb_dec_sched.sv
