../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_hd_rd_if.sv
../../../rtl/if/ndb_rb_if.sv
../../../rtl/common/ndb_crc_xor_tree.sv
../../../rtl/common/ndb_crc32c_word.sv
../../../rtl/common/ndb_ram_sp_macro.sv
../../../rtl/common/ndb_ram_macro_pkg.sv
../../../rtl/common/ndb_ram_sp.sv
../../../rtl/common/ndb_fifo.sv
../../../rtl/common/ndb_arb_rr.sv
../../../rtl/common/ndb_fifo_checker.sv
../../../rtl/common/ndb_arb_rr_checker.sv
../../../rtl/common/ndb_ram_sp_checker.sv
-F ../../../rtl/rebuild/rebuild.f
-F ../../../rtl/rebuild/rebuild_sva.f
../../models/ndb_tb_crc_pkg.sv
../../models/ndb_tb_harness.sv
tb_rebuild.sv
