ndb_fifo_checker.sv
ndb_arb_rr_checker.sv
ndb_arb_age_checker.sv
ndb_ram_sp_checker.sv
ndb_ram_1r1w_checker.sv
ndb_hd_rd_select_checker.sv
