../../rtl/pkg/ndb_pkg.sv
../../rtl/pkg/ndb_code_pkg.sv
../../rtl/if/ndb_dec_if.sv
../../rtl/if/ndb_llr_rd_if.sv
../../rtl/if/ndb_hd_wr_if.sv
../../rtl/common/ndb_ram_macro_pkg.sv
../../rtl/common/ndb_ram_1r1w.sv
../../rtl/common/ndb_ram_1r1w_macro.sv
../../rtl/common/ndb_crc_xor_tree.sv
../../rtl/common/ndb_crc32c_word.sv
-F ../../rtl/core/core.f
-F ../../rtl/core/core_sva.f
../models/ndb_tb_crc_pkg.sv
../unit/dec_core/tb_dec_bench.sv
tb_acc_core.sv
