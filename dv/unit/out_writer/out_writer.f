../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_out_if.sv
../../../rtl/if/ndb_hd_rd_if.sv
../../../rtl/common/ndb_fifo.sv
../../../rtl/common/ndb_crc_xor_tree.sv
../../../rtl/common/ndb_crc32c_word.sv
../../../rtl/common/ndb_crc_step.sv
../../../rtl/common/ndb_crc32c_step.sv
../../../rtl/common/ndb_crc16_t10_step.sv
-F ../../../rtl/writer/writer.f
../../../rtl/common/ndb_fifo_checker.sv
-F ../../../rtl/writer/writer_sva.f
../../models/ndb_tb_crc_pkg.sv
../checker/tb_payload_pkg.sv
+incdir+.
../../models/ndb_tb_harness.sv
tb_out_writer.sv
