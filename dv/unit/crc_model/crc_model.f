../../models/ndb_tb_crc_pkg.sv
tb_crc_model.sv
