../../../rtl/pkg/ndb_pkg.sv
../../../rtl/est/ndb_est_log2_table.sv
../../../rtl/est/ndb_est_log2.sv
../../models/ndb_tb_harness.sv
tb_est_log2.sv
