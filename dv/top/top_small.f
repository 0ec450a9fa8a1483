-F ../../rtl/ndb_small.f
-F ../../rtl/ndb_sva.f
-F ../models/ndb_tb_models.f
tb_tbl_fault.sv
tb_counter_fault.sv
tb_dp_fault.sv
ndb_top_env_pkg.sv
ndb_top_tests_pkg.sv
ndb_top_rebuild_tests_pkg.sv
ndb_top_cover_tests_pkg.sv
ndb_top_soft4_tests_pkg.sv
ndb_top_table_tests_pkg.sv
ndb_top_random_tests_pkg.sv
ndb_top_misc_tests_pkg.sv
ndb_top_offsets_tests_pkg.sv
ndb_top_qlc_tests_pkg.sv
ndb_top_qlc_tables_tests_pkg.sv
ndb_top_nbr_tests_pkg.sv
ndb_top_nbr_race_tests_pkg.sv
ndb_top_nbr_random_tests_pkg.sv
ndb_top_round_tests_pkg.sv
ndb_top_bank_tests_pkg.sv
tb_rb_fault.sv
tb_rb_buffer_fault.sv
tb_top.sv
