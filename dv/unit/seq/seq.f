../../../rtl/pkg/ndb_pkg.sv
../../../rtl/if/ndb_rd_ctx_if.sv
../../../rtl/if/ndb_dec_req_if.sv
../../../rtl/if/ndb_chk_if.sv
../../../rtl/if/ndb_out_if.sv
../../../rtl/if/ndb_esc_if.sv
../../../rtl/if/ndb_hist_if.sv
../../../rtl/if/ndb_est_if.sv
../../../rtl/if/ndb_rb_if.sv
../../../rtl/if/ndb_retry_if.sv
../../../rtl/common/ndb_fifo.sv
../../../rtl/common/ndb_arb_rr.sv
../../../rtl/common/ndb_crc_xor_tree.sv
../../../rtl/common/ndb_crc32c_word.sv
../../../rtl/common/ndb_ram_macro_pkg.sv
../../../rtl/common/ndb_ram_1r1w.sv
../../../rtl/common/ndb_ram_1r1w_macro.sv
-F ../../../rtl/seq/seq.f
-F ../../../rtl/seq/seq_sva.f
+incdir+.
../../models/ndb_tb_harness.sv
tb_seq.sv
