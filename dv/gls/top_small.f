+define+NDB_GATE_LEVEL
../../rtl/pkg/ndb_pkg.sv
../../rtl/pkg/ndb_code_pkg.sv
ndb_top.sv
-F ../models/ndb_tb_models.f
../top/ndb_top_env_pkg.sv
../top/ndb_top_tests_pkg.sv
../top/ndb_top_rebuild_tests_pkg.sv
../top/ndb_top_cover_tests_pkg.sv
../top/ndb_top_soft4_tests_pkg.sv
../top/tb_tbl_fault.sv
../top/tb_counter_fault.sv
../top/tb_dp_fault.sv
../top/ndb_top_table_tests_pkg.sv
../top/ndb_top_random_tests_pkg.sv
../top/ndb_top_misc_tests_pkg.sv
../top/ndb_top_offsets_tests_pkg.sv
../top/ndb_top_qlc_tests_pkg.sv
../top/ndb_top_qlc_tables_tests_pkg.sv
../top/ndb_top_nbr_tests_pkg.sv
../top/ndb_top_nbr_race_tests_pkg.sv
../top/ndb_top_nbr_random_tests_pkg.sv
../top/ndb_top_round_tests_pkg.sv
../top/ndb_top_bank_tests_pkg.sv
../top/tb_top.sv
