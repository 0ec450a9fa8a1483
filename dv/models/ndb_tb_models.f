ndb_encoder_pkg.sv
ndb_dec_model_pkg.sv
ndb_tb_ifs.sv
ndb_tb_crc_pkg.sv
ndb_tb_common_pkg.sv
ndb_nand_model_pkg.sv
ndb_channel_model_pkg.sv
ndb_axi_mem_pkg.sv
ndb_ref_model_pkg.sv
ndb_ref_rebuild_pkg.sv
ndb_scoreboard_pkg.sv
ndb_apb_fw_pkg.sv
