../../../rtl/common/ndb_ram_macro_pkg.sv
../../../rtl/common/ndb_ram_1r1w.sv
../../../rtl/common/ndb_fifo.sv
../../../rtl/common/ndb_fifo_checker.sv
../../../rtl/common/ndb_ram_1r1w_checker.sv
tb_fifo_lane.sv
../../models/ndb_tb_harness.sv
tb_ndb_fifo.sv
