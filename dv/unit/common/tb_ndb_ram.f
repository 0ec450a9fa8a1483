../../../rtl/common/ndb_ram_macro_pkg.sv
../../../rtl/common/ndb_ram_sp.sv
../../../rtl/common/ndb_ram_1r1w.sv
../../../rtl/common/ndb_ram_sp_checker.sv
../../../rtl/common/ndb_ram_1r1w_checker.sv
tb_ram_sp_lane.sv
tb_ram_1r1w_lane.sv
../../models/ndb_tb_harness.sv
tb_ndb_ram.sv
