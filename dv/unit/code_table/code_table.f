../../../rtl/pkg/ndb_code_pkg.sv
../../models/ndb_tb_harness.sv
tb_code_table.sv
