../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_tbl_if.sv
../../../rtl/if/ndb_esc_rd_if.sv
../../../rtl/if/ndb_esc_if.sv
../../../rtl/if/ndb_hist_if.sv
../../../rtl/if/ndb_retry_if.sv
../../../rtl/common/ndb_crc_xor_tree.sv
../../../rtl/common/ndb_crc32c_word.sv
../../../rtl/common/ndb_ram_macro_pkg.sv
../../../rtl/common/ndb_ram_sp.sv
../../../rtl/common/ndb_ram_sp_macro.sv
../../../rtl/common/ndb_ram_sp_checker.sv
-F ../../../rtl/regs/regs.f
-F ../../../rtl/regs/regs_sva.f
-F ../../../rtl/esc/esc.f
-F ../../../rtl/esc/esc_sva.f
../../models/ndb_tb_harness.sv
tb_escalation.sv
