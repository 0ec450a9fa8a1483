../../../rtl/common/ndb_crc_xor_tree.sv
../../../rtl/common/ndb_crc_step.sv
../../../rtl/common/ndb_crc32c_word.sv
../../../rtl/common/ndb_crc32c_step.sv
../../../rtl/common/ndb_crc16_t10_step.sv
../../models/ndb_tb_crc_pkg.sv
tb_crc32c_word_lane.sv
../../models/ndb_tb_harness.sv
tb_ndb_crc.sv
