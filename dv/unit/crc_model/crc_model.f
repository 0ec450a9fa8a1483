../../models/ndb_tb_crc_pkg.sv
../../models/ndb_tb_harness.sv
tb_crc_model.sv
