ndb_ram_macro_pkg.sv
ndb_crc_xor_tree.sv
ndb_crc_step.sv
ndb_crc32c_word.sv
ndb_crc32c_step.sv
ndb_crc16_t10_step.sv
ndb_ram_sp_macro.sv
ndb_ram_1r1w_macro.sv
ndb_ram_sp.sv
ndb_ram_1r1w.sv
ndb_fifo.sv
ndb_arb_rr.sv
ndb_arb_age.sv
ndb_hd_rd_select.sv
