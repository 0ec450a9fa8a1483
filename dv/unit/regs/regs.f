../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_retry_if.sv
../../../rtl/if/ndb_tbl_if.sv
../../../rtl/if/ndb_esc_rd_if.sv
-F ../../../rtl/regs/regs.f
-F ../../../rtl/regs/regs_sva.f
../../models/ndb_tb_harness.sv
tb_regs.sv
